=============
Design review
=============

The architecture was reviewed before design work by readers who had only the
requirements and the plan. A second review of the plan added cases R1 to R6.
Each row gives the failing case, its severity, the fix and the test or run
that covers it. "Open" in the last column means that no test covers the row
yet, and the row is also in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - After reset a sensor record is calibrated with a random RAM word and
       latches the critical trip, and unwritten coefficient and P-state
       RAMs are used.
     - high
     - Global enable and table valid flags reset to zero, calibration in
       flops reset to unity, a valid bit per sensor history row.
     - open
   * - 2
     - A P-state commit that moves the applied frequency to a higher VID
       leaves the rail too low, and the mirror mixes old and new entries.
     - high
     - The commit runs as a sequenced transition with a staged mirror that
       flips with the bank.
     - open
   * - 3
     - A budget cut leaves the old grants in force for a whole pass, and
       inputs change during a pass.
     - high
     - Inputs latched at pass start, grants dropped to the floors in the
       cycle the budget falls.
     - open
   * - 4
     - Floors above a lowered minimum budget cannot be granted, and a hot
       domain falls below its floor.
     - high
     - Effective minimum is the larger of the minimum register and the
       floor sum, and the floor always wins.
     - open
   * - 5
     - A record sent just before a boundary is counted in the wrong
       interval.
     - medium-high
     - Interval broadcast and numbered records, sums one interval late by
       parity.
     - open
   * - 6
     - A droop on the dwell-expiry cycle lets the skip ratio step down.
     - medium
     - Same-cycle block from the input flops against a registered raw
       threshold.
     - open
   * - 7
     - The lock refuses error clears and snapshots, so a blocked domain
       stays blocked until reset.
     - high
     - The lock covers configuration only.
     - open
   * - 8
     - A late acknowledge of an older request is taken for a newer one.
     - high
     - Newest-only acknowledges, echoed divider value, tracked rail range.
     - open
   * - 9
     - After a controller reset the sequencer assumes entry 0 and lowers
       the rail under a running frequency.
     - high
     - Operating point unknown after reset, first step to the lowest
       frequency.
     - open
   * - 10
     - A domain blocked by a timeout ignores lower grants.
     - medium
     - Divider decreases still run, fallback skip on a divider failure.
     - open
   * - 11
     - A change of N converts one interval with the wrong reciprocal.
     - medium
     - N and its reciprocal adopted as a pair at a boundary.
     - open
   * - 12
     - An alert late in a short interval pushes the chain past the next
       boundary.
     - medium
     - A tick pass aborts a running alert pass.
     - open
   * - 13
     - A 32-bit power word misses the accuracy target at low power.
     - medium
     - 52-bit domain power, U12.40 W.
     - open
   * - 14
     - Short thermal periods cannot see every sensor, and a second record
       for one sensor loses a sample.
     - low
     - Latest filtered value per sensor in flops, forwarding in the
       read-modify-write.
     - open
   * - 15
     - After a tenfold cut no controller meets the short-window bound at
       once.
     - note
     - Target 3 measured for held limits, the step tested separately.
     - open
   * - R1
     - A lower grant waits behind a voltage raise or a pending commit for
       the regulator acknowledge.
     - high
     - A lower grant cancels a pending divider raise and lowers the divider
       in every sequencer state.
     - open
   * - R2
     - An interval is scaled by the V squared of a later interval.
     - high
     - V squared, VID and 1/V recorded per interval by parity.
     - open
   * - R3
     - A P-state commit that times out has no end and blocks its own
       repair.
     - high
     - A failed commit state that reopens the shadow.
     - open
   * - R4
     - A floor commit between the limiter and the allocator lets grants
       exceed the budget.
     - high
     - Budget commits applied at a tick boundary before the limiter reads
       the floor sum.
     - open
   * - R5
     - The regulator timeout has no defined start.
     - medium
     - Acknowledge timer from acceptance and a separate ready timeout.
     - open
   * - R6
     - An unselected slow loop tracked down to another loop's budget holds
       the budget low for a minute.
     - medium
     - A loop below its own limit is not pulled down by tracking.
     - open
