Test plan
=========

The block is verified in cocotb on Verilator at two levels. Unit benches
drive one unit, or a short chain of units, against its Python reference
model. Top-level tests drive ``pmc_top`` through its ports with the shared
environment (APB4 host, telemetry and thermal stream sources, monitor-code
and alert drivers, regulator and clock generator models) and check every
result against the reference model. A test passes only when its results file
lists at least one test and no failure. Every concurrent assertion of the RTL
is compiled into every simulation.

Each distinct simulator is built once per run, and every test that uses it
runs from that build in its own process. ``make test COVERAGE=1`` builds the
simulators with line and branch coverage and records the cover points, and
``make ci`` runs the tests that way once and then reports from the data they
left. Mutant runs are built without coverage.

Code coverage
-------------

Line and branch coverage is collected by Verilator (``--coverage-line``) on
the RTL in ``rtl/`` only, over every unit and top-level test. Each test
process writes its own data file. ``make coverage-report`` merges them with
``verilator_coverage``, writes annotated sources to
``build/coverage/annotated`` and computes the figures below. A point of a
module that has several instances counts as covered when any instance
covers it.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Figure
     - Required
     - Counted over
   * - Line coverage
     - 90 % or more
     - every line of ``rtl/`` that holds a coverage point, including every
       ``case`` item, less the exclusions
   * - Branch coverage
     - 90 % or more
     - both arms of every ``if`` and of every conditional operator in
       ``rtl/``, counted once per source position, less the exclusions

The report step fails when a data file is missing or a line of the merged
report cannot be parsed, when either figure is under 90 %, and when an
exclusion matches no coverage point. Holes are closed with tests. Code is
excluded only when no input sequence at the ports of ``pmc_top`` can reach
it, or when the tool cannot count it. Every exclusion is listed in
``dv/coverage/exclusions.txt`` with its reason and in the table below. The
file names each excluded line by its text, not its number, so an edit that
moves a line keeps its exclusion, and the report fails when a text is no
longer found.

Verilator 5.052 never counts the taken arm of an ``if`` whose body returns
from a function. The else count of the same ``if`` is lower than the call
count whenever the arm is taken, so such arms are excluded where the counts
show them taken, and a test checks the result of the arm where one is named.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - File
     - Excluded
     - Reason
   * - ``rtl/cpm/pmc_cpm_pkg.sv``
     - both saturating arms of the offset calibration
     - arms return from a function (not counted), the code below zero is
       checked by ``coverage_monitor_offset_below_zero``
   * - ``rtl/lim/pmc_lim_pi.sv``
     - both arms of the loop clamp
     - arms return from a function (not counted), taken by the limiter
       tests and checked against the model
   * - ``rtl/reg/pmc_reg_cfg.sv``
     - both arms of the period clamp
     - arms return from a function (not counted), checked by
       ``coverage_periods_written_zero``
   * - ``rtl/vtr/pmc_vtr_cluster.sv``
     - the clear and step arms of the trim counts
     - arms return from a function (not counted), the counts and their
       clear are checked against the model by the trimming tests
   * - ``rtl/ldo/pmc_ldo_cluster.sv``
     - the clear, no-carry and saturation arms of the LDO counts
     - arms return from a function (not counted), the counts are driven
       across the carry and to their maximum, with clears, and checked
       against the model by the ``saturation_ldo`` tests
   * - ``rtl/pwe/pmc_pwe_timer.sv``
     - the clamps of T, H and N
     - the values arrive already clamped by the register block
   * - ``rtl/reg/pmc_reg_cfg.sv``
     - the default arm of the droop write decode
     - a droop register write is decoded only for DRP_LEVEL to
       DRP_THROTTLE_STEP, and any other word of the group ends in PSLVERR
       (checked by ``corners_droop_group_holes``)
   * - ``rtl/seq/pmc_seq_store.sv``
     - the skipped table read
     - P-state addresses of domains 9 and above end in PSLVERR at the
       register block and never reach the table bus
   * - ``rtl/tsn/pmc_tsn_filter.sv``
     - the floor of the calibrated sample
     - the scaled code is never negative and the offset is at least -2048,
       so the calibrated sum never falls below -2048
   * - ``rtl/reg/pmc_reg.sv``
     - saturation of the table wait counter
     - assertion counter, saturates at 127 only after TableWaitBound (96
       cycles) has fired
   * - ``rtl/pwe/pmc_pwe_coef.sv``
     - saturation of the table wait counter
     - assertion counter, saturates at 31 only after TableAnsweredInTime
       (10 cycles) has fired
   * - ``rtl/pwe/pmc_pwe_coef.sv``
     - saturation of the copy wait counter
     - assertion counter, saturates at 31 only after CopyGrantedInTime
       (5 cycles) has fired
   * - ``rtl/seq/pmc_seq_store.sv``
     - the stop of the table wait counter
     - assertion counter, stops at the bound that TableAnswerBound forbids
       reaching

Cover points
------------

The cover points are recorded with cocotb-coverage by a passive monitor in
the top-level environment. It never drives a port. Port events are sampled
on value changes of the port, and register events are sampled from every
APB completion, so a register event counts once a test has read it. Each
test process exports its points, and the report step merges them. Every bin
must be hit at least once, or be listed as unreachable with its reason in
``dv/coverage/exclusions.txt`` and in the last table of this section.

The telemetry, thermal and limiter points are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Point
     - Bin
     - Hit when
   * - top.telemetry.outcome
     - accepted, duplicate, late, gap, malformed
     - a read of EVT_ACCEPTED, EVT_DUPLICATE, EVT_LATE, EVT_GAP or
       EVT_MALFORMED returns a nonzero count
   * -
     - stale
     - a read of EVT_STALE_LO or EVT_STALE_HI is nonzero
   * - top.thermal.event
     - record
     - a read of a TSN_DOMAIN_TEMP register is nonzero
   * -
     - bad_index
     - a read of TSN_BAD_INDEX is nonzero
   * -
     - hot_set
     - a read of TSN_STATUS shows a domain in the hot set
   * -
     - hot_change
     - a read of INT_STATUS shows HOT_CHANGE
   * -
     - trip
     - ``crit_trip_o`` rises, or a read of TSN_STATUS shows the trip
   * - top.limiter.reason
     - none, pl1, pl2, current, thermal, alert, floor
     - a read of LIM_STATUS returns the reason code
   * - top.limiter.flag
     - floors_bind, alert_active
     - a read of LIM_STATUS shows bit 3 or bit 4
   * - top.alert.event
     - asserted, released
     - ``vr_alert_i`` rises or falls
   * - top.allocator.event
     - publish
     - a read of BUD_BUDGET differs from the previous read since reset
   * -
     - drop
     - a read of BUD_BUDGET is below the previous read since reset

The sequencer and droop points are listed below. A voltage or frequency
change is judged against the last request of the same rail or divider since
reset, so the first request after reset is not counted. The droop monitor
decodes a droop from equal nonzero throttles on the eight cores of a
cluster, which a cluster in hold gives unless a warning raises some cores
above the emergency throttle. The throttle steps of the release lower that
throttle to zero before the last skip step, so these bins see the release by
its skip ratio alone. The fallback bin therefore assumes a nonzero emergency
throttle (DRP_THROTTLE bits [2:0]), and it also counts a skip ratio that
rises in release after the throttle has reached zero.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Point
     - Bin
     - Hit when
   * - top.sequencer.event
     - voltage_raise, voltage_lower
     - a regulator request is accepted with a VID above or below the last
       accepted VID of its rail
   * -
     - frequency_raise, frequency_lower
     - ``div_req_o`` of a domain rises with a divider below or above the
       last one requested for that domain
   * -
     - commit
     - a read of PST_DONE is nonzero
   * -
     - ack_timeout, ready_timeout, div_timeout
     - a read of SEQ_ERROR shows a bit of the field
   * -
     - bad_ack
     - a read of SEQ_BAD_ACK is nonzero
   * - top.droop.event
     - emergency
     - the skip ratio of a cluster rises from 0 with the cluster in hold or
       release
   * -
     - escalation
     - the skip ratio of a cluster rises from a nonzero value with the
       cluster in hold or release
   * -
     - release_step, release_end
     - the skip ratio of a cluster falls to a nonzero value, or to 0
   * -
     - warning
     - the throttle of a core rises from 0 while its cluster is idle
   * -
     - fallback
     - the skip ratio of an idle cluster rises

The raise point follows the selection inputs of every domain through the
APB completions. The nominal powers are taken from the writes and reads of
PST word 0, and they become a domain's table when a read of PST_DONE shows
its commit done after a read of PST_COMMIT showed it answered. The request
and the margin shift S come from SEQ_REQUEST and SEQ_HYSTERESIS, and the
previous entry P from the last SEQ_STATE read of the domain (0 after reset).
A read of SEQ_STATE[d] is judged with the last BUD_GRANT[d] read since the
previous SEQ_STATE[d] read, when the grant read was set up at least 4 cycles
before it, ENABLE is set, the domain's table is known and no commit of the
domain is pending. A
goal entry that differs from the selection rule on these inputs is not
judged, because a pass between the reads can explain it.
``allocation_held_pl1`` reaches held and released, ``capping_pstate_selection``
reaches held, and ``coverage_raise_to_request`` reaches request with two
raises from reset to entry 5 and then to entry 8 on grants equal to the
request's nominal power. ``test_selection_monitor.py`` checks the point
against the selection example of the sequencer section.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Point
     - Bin
     - Hit when
   * - top.sequencer.raise
     - held
     - the goal entry is the selection with the margin and lies below the
       highest entry at or below the request whose nominal power fits the
       grant
   * -
     - released
     - the goal entry rises above P, and the domain's previous judged read
       was held
   * -
     - request
     - the goal entry rises above P to the request, whose nominal power fits
       the grant but not the grant less grant >> S

The register and interrupt points are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Point
     - Bin
     - Hit when
   * - top.register.access
     - read, write
     - an access completes without an error
   * -
     - table_wait
     - an access completes after one or more wait states
   * -
     - lock
     - a write sets CTRL.LOCK
   * - top.register.error
     - unmapped_read
     - a read completes with ``pslverr_o``
   * -
     - strobe
     - a write with ``pstrb_i`` other than ``4'b1111`` completes with
       ``pslverr_o``
   * -
     - unmapped_write, read_only, locked, pending
     - another write completes with ``pslverr_o``, and its address is
       unmapped, read-only, marked Lock while the lock is set, or none of
       these (a pending shadow)
   * - top.commit.status
     - pst_done, pst_refused, pst_failed, coef_done, tbl_done, tbl_refused
     - a read of the commit status register is nonzero
   * - top.interrupt.status
     - one bin per INT_STATUS bit from pst_done to floor_bind
     - a read of INT_STATUS shows the bit
   * -
     - ldo_fault
     - a read of INT_STATUS shows LDO_FAULT (``bad_codes_and_faults`` and
       ``saturation_ldo_dropout``)
   * -
     - irq
     - ``irq_o`` rises

No cover point is unreachable.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin
     - Reason
   * - none
     -

Held PL1 limit
--------------

``allocation_held_pl1`` holds PL1 at 30 W for 210 ticks and compares every
published pair, goal entry and divider and regulator request with the
reference model. The PL1 average runs at alpha 1/2 so that it reaches the
limit within the run, and LIM_PL1_KP is 0x000B4000 (0.125 W per W) so that
kp x alpha keeps its recommended value of 256 W per W x 2^-12. Every other
gain and alpha keeps its reset value.

From tick 50 every goal entry must stay within two adjacent entries, and the
settled ticks must average at most one regulator request, which the test
reports as ``allocation_held_pl1: N regulator requests per tick over M
ticks``. Ticks from an alert drop until the budget regains its level before
the drop are left out, and no goal entry may fall during them. No ordinary
budget decrease may leave a domain at its floor entry.

Droop release
-------------

The release of the droop response, with its throttle steps, is checked at
the top level by the tests of ``top_droop_tests.py`` listed below. Every
test compares ``skip_ratio_o`` and ``throttle_o`` in every cycle with the
reference model, and every droop test also checks in every cycle that no
skip ratio or throttle of a cluster falls in the cycle after its same-cycle
compare was set. ``test_droop_model.py`` checks the model itself against
the release sequences of the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - throttle_release_steps
     - one droop per setting, from the reset values to DRP_THROTTLE_STEP 2,
       3 and 7, a throttle that outlasts the level and a LEVEL of 0, with a
       DRP_STATUS read during the last throttle steps. The throttles must
       step from the emergency throttle to 0 by DRP_THROTTLE_STEP
   * - emergency_at_throttle_step
     - a code at emergency in the input flop in the cycle of throttle steps
       1 to 4, a flag in that cycle, and a code one cycle after it. The
       throttle never falls around the blocked step, and the escalation
       restores the emergency throttle
   * - warning_during_throttle_release
     - warnings on three cores over the hold and the throttle steps, with a
       warning throttle below, above and equal to the emergency throttle.
       A warned core never falls below the warning throttle
   * - write_during_release
     - DRP_THROTTLE_STEP, DRP_DWELL and DRP_THROTTLE written at every cycle
       from five cycles before the second step to one cycle after it, then
       lower settings written while a monitor stays at emergency
   * - reset_in_mid_release
     - reset while the throttles of every cluster step down, with
       DRP_THROTTLE_STEP at 0, 1 and 2, then an access set up in cycle 0 (a
       read of the reset value, a write, a DRP_STATUS read) and a droop
   * - throttle_step_zero_old_release
     - DRP_THROTTLE_STEP 0 against the old release, the emergency throttle at
       every skip level and both to 0 together, and the same droops at 1,
       which must differ unless the emergency throttle is 0

``droop_storm`` writes DRP_THROTTLE_STEP among the other settings, and its
model must see a throttle step, a warning in release, a release ended by the
throttle and a throttle held under the compare. The release points are
sampled by the test bench from the reference model at the edge of the case
and are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Point
     - Bin
     - Hit when
   * - top.droop.throttle
     - step
     - a release step is taken while the droop throttle is above 0 and
       DRP_THROTTLE_STEP is not 0
   * -
     - step_blocked
     - such a step is due in a cycle with the same-cycle compare set
   * -
     - warning_in_release
     - a warned core of a cluster in release after its first throttle step
       gets the warning throttle above the droop throttle
   * -
     - idle_from_throttle
     - the step that ends a release finds the level already at 0 and the
       droop throttle above 0
   * -
     - held
     - a throttle is held in a cycle with the same-cycle compare set

Di/dt predictor
---------------

The predictor is checked at the top level by ``top_ddt_tests.py``. Every
test drives the hints and monitor codes through the ports and compares
``skip_ratio_o`` and ``throttle_o`` in every cycle, and every read of a
predictor, droop or residency register, with the reference model. Each
access is also checked against the register model for its error and, for a
setting, its read data. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ddt_storm
     - hint steps, drops, ramps and noise on every cluster with droop storms,
       random settings, refused DETECT writes and clears, in five phases. The
       latency from the hint input flop of every event in force to the
       output flops must be at most 3 cycles over at least 1,000 events on
       every cluster, reported as ``ddt: worst latency N cycles over M
       events (make test)``
   * - merge_same_cycle
     - an event in force and a droop flag in one cycle, droops in the
       pre-throttle hold and release, events in the droop hold and release
   * - step_down_meets_emergency
     - a crossing in the input flop in the cycle of a predictor step-down,
       for one to four cycles. The skip ratio never falls after a cycle with
       EM
   * - write_during_release
     - response, timing, detect and enable writes during release and hold,
       then a lower SKIP and a disable while a monitor is at emergency
   * - clear_meets_event
     - DDT_CLEAR completing in the cycle of an event in force, from a low
       count and from 2^32 - 2. The count reads 1
   * - emergency_at_pre_skip_step
     - SKIP 7 stepping down with DWELL 2, droop LEVEL 4 and the droop unit
       idle, a monitor at emergency from cycle t for 25 cycles, with t from
       four cycles before the first step to the step itself. The merged skip
       never falls below 7 from t until one cycle after the last crossing
   * - disable_in_emergency
     - a disable, and then a write of a lower SKIP, during an emergency with
       the output at 8 and the droop LEVEL at 4. The skip never falls below 8
       while the monitor is at emergency
   * - register_rules
     - reset values, read-back, WINDOW 0 and 9 and RISE 0 and 121 refused,
       writes of RO words refused, settings refused under lock, DDT_CLEAR
       under lock, also of a count preloaded to 2^32 - 1 that then saturates
   * - flat_hints_quiet
     - every cluster enabled with RISE 1 and LEVEL 0 and every hint held at
       one value per cluster. No event is counted and every state is idle
   * - reset_in_mid_storm
     - reset during hint and droop storms with the predictor active, then a
       new step
   * - first_cycle_after_reset
     - an APB access set up in cycle 0 and a hint step driven in cycle 0,
       with high hints ignored through reset. The reset pre-throttle is on
       the outputs in cycle 4 and not before
   * - residency_pre_throttle
     - residency 8 through SNAPSHOT against the active cycles of the model,
       and no count with CTRL.ENABLE low

``test_top_droop_ddt.py`` runs every droop test twice more, once with the
predictor enabled on every cluster and every hint at zero, and once with the
predictor disabled and random hints. The outputs must equal those of the
model with the predictor inert and those of the released droop model. The
event count flop used by the preload is found by name below the predictor
instance, or named by ``PMC_DDT_COUNT_FLOP``.

The predictor points are sampled by the test bench from the reference model
in the cycle of the case and from the APB completions. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Point
     - Bin
     - Hit when
   * - top.ddt.event
     - raised, hold_entry, rehold
     - an event register rises, or an event in force finds the cluster idle,
       or in hold or release
   * -
     - expiry, release_step, release_end
     - the hold expires, a release step is taken, or the last step ends in
       idle
   * -
     - count_saturated
     - an event in force finds the count at 2^32 - 1
   * -
     - flat_quiet
     - flat_hints_quiet ends without a failure
   * - top.ddt.merge
     - event_with_droop
     - an event in force and a droop flag of the same cluster in one cycle
   * -
     - droop_in_hold, droop_in_release
     - a droop flag while the predictor is in hold or release
   * -
     - event_in_droop_hold, event_in_droop_release
     - an event in force while the droop response is in hold or release
   * -
     - step_with_emergency
     - a predictor step is due in a cycle with EM
   * -
     - write_in_release
     - a predictor setting takes effect during release
   * -
     - clear_with_event
     - a clear and an event in force of the cluster in one cycle
   * - top.ddt.emergency
     - step_blocked
     - a predictor step waits for EM
   * -
     - disable_held, write_held
     - EM keeps PS or PT from falling with ENABLE low, or with ENABLE high
       after a setting change
   * -
     - skip_held_at_seven
     - emergency_at_pre_skip_step keeps the merged skip at 7 or above
   * - top.ddt.register
     - enable, disable_in_hold, disable_in_release, write_in_hold
     - ENABLE written to 1, ENABLE written to 0 in hold or release, a
       setting written in hold
   * -
     - refused_window, refused_rise
     - a DDT_DETECT write is refused for its WINDOW or for its RISE
   * -
     - locked, clear_locked
     - a setting write is refused under lock, a DDT_CLEAR completes under
       lock
   * - top.ddt.reset
     - mid_storm
     - reset is asserted while a cluster is in hold or release
   * -
     - first_cycle_access, first_cycle_hint
     - an access completes in cycle 1, the hints change in cycle 0
   * - top.ddt.residency
     - snapshot
     - a read of ACC_RESIDENCY_LO[8] is nonzero and matches the model

Voltage trimming cases
----------------------

The design review cases of voltage trimming, its registers and its reset are
checked at the top level by ``top_vtr_cases_tests.py``. The tests drive the
monitor codes of each cluster directly, so every window minimum is known, and
use a table with entry 12 at VID 90 and entry 11 at VID 80. Expected trims,
back-off steps and implied trims come from the trim rules of the reference
model, and every register access is checked for its error. A port log keeps
the range of every rail from the acceptances and matching acknowledges and
the highest divider that may be applied. In every cycle in which the point
of a cluster is known it checks that each divider raise meets the untrimmed
table minimum of the new divider, and that the low end of the range is at or
above the table minimum of the highest divider less L. The sequencer's own
assertions of section `Assertions`_ run in every test as well. The tests are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - vtr_cut_on_trimmed_rail
     - a budget cut from entry 12 to entry 11 at t = 31 and at t = 5. No
       regulator request of the domain is above the rail before the cut, the
       divider of entry 11 is the only divider request, and TRIM and IMPLIED
       read max(0, t - 10). Restoring the budget requests the untrimmed VID
       90, and its acknowledge comes before the divider request of entry 12.
       The domain then climbs back to the trim of entry 12 by one request
       of one step per acknowledge, and TRIM and IMPLIED read t again
   * - vtr_warning_phases
     - a warning while a trim decrease waits behind a regulator that is not
       ready, while it is on the channel, after its acceptance and after its
       acknowledge. The waiting decrease is dropped, its back-off raise is
       accepted ahead of another cluster's decrease that the round robin
       would take first, every back-off raise goes B steps above the high
       end of the range, and each warning counts one back-off. A warning
       edge in the cycle after a TrimRaise with B = 1 lowers t by two steps
       in all, one for the TrimRaise and one for the back-off. A held
       warning then walks the rail to VID 90 by one raise per acknowledge
   * - vtr_backoff_raise_timeout
     - a back-off raise from t = 20 with B = 4 whose acknowledge is withheld.
       After the timeout no rail request follows, the divider goes to entry
       9, TRIM reads 0 and IMPLIED 20 with the goal still at entry 12. After
       the error clear the rail is acknowledged at VID 90 before the divider
       of entry 12 is requested
   * - vtr_divider_timeout
     - a cut from entry 12 at t = 15 whose divider acknowledge is withheld
       until the divider timeout. TRIM reads 0, the rail is raised to the
       untrimmed VID 80 of entry 11, the cluster runs at its fallback skip
       ratio, and after the clear the domain settles untrimmed on entry 11
       with no divider raise
   * - vtr_cut_with_slow_divider, vtr_cut_with_slow_divider_emergency
     - a cut from entry 12 at t = 15 with the divider acknowledge 300 cycles
       late, and trimming disabled, or an emergency of the cluster, while it
       is awaited. The rail is raised once, to the untrimmed VID 80, and the
       voltage safety assertions hold
   * - vtr_trim_move_timeout
     - a trim decrease from VID 90 to 89 whose acknowledge is withheld. The
       divider goes to entry 11, IMPLIED reads 1, and the error clear resumes
       as above
   * - vtr_reset_mid_trim
     - controller reset while a trim decrease ramps, with the regulator and
       clock generator models keeping the rail and divider. A read of
       VTR_STATUS set up in cycle 0 completes in cycle 1 with 0, every VTR
       register reads its reset value, and the first transition after enable
       requests the divider of entry 0 first, then the untrimmed VID, whose
       acknowledge comes before the divider of the goal entry
   * - vtr_window_restart
     - a transition, a commit and an emergency in the third interval of a
       window of K = 4. The window in progress ends without a decision, and
       the next TrimLower comes at the K-th strobe after the cluster is quiet
       again. The commit requests the untrimmed VID and leaves t at 0, and
       the emergency clears t
   * - vtr_window_decisions
     - codes above UPPER, at UPPER, inside the band, at LOWER and below LOWER,
       each held for four windows of K = 1. Only the codes outside the band
       move t and the counts
   * - vtr_narrow_band
     - codes that follow the newest accepted VID of the rail at 4 codes per
       step, with LOWER 170 and UPPER 171. t alternates between 6 and 7 at
       every window end, and both counts grow together
   * - vtr_register_rules
     - reset values, RO writes, VTR_WINDOW with K of 0, 257 and 511 or B of 0
       and VTR_TARGET with LOWER above UPPER refused and unchanged, VTR_LIMIT
       refused while enabled, in the cycle of a TrimLower, while disabled
       with the raise back to the table VID not yet acknowledged and under
       lock, and accepted once disabled and untrimmed. VTR_CLEAR completing
       in the cycle of a count, one cycle before and one cycle after it
       leaves 1, 1 and 0, and VTR_CLEAR works under lock
   * - vtr_limit_at_untrimmed_edge
     - a disabled cluster whose raise back to the table VID is acknowledged
       in cycle a. A VTR_LIMIT write set up in cycle a is refused, and one
       set up in cycle a + 1 is accepted
   * - vtr_count_saturation
     - VTR_LOWERED preloaded to 2^32 - 2 and saturating, then a clear in the
       cycle of a count, which leaves 1

The count flop used by the preload of ``vtr_count_saturation`` is found by
name below the pmc_vtr instance, because 2^32 windows cannot be simulated.

The trimming points are sampled by the test bench when a case has been
checked. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Point
     - Bin
     - Hit when
   * - top.vtr.warning
     - waiting, raised, accepted, acknowledged
     - a warning meets a trim decrease in that phase and the back-off raise
       is the expected one
   * -
     - raise_pending
     - a warning edge comes in the cycle after a TrimRaise
   * -
     - persisting
     - a held warning walks the rail to the table VID
   * - top.vtr.window
     - lower, raise, keep
     - a window ends with TrimLower, TrimRaise or TrimKeep
   * -
     - keep_at_upper, keep_at_lower
     - a window minimum exactly at UPPER or at LOWER keeps t
   * -
     - hunting
     - t alternates between two values with a band narrower than one step
   * - top.vtr.restart
     - transition, commit, emergency
     - the event cuts a window, which ends without a decision
   * - top.vtr.transition
     - slower_carry, slower_lowered
     - a move to a slower entry keeps the rail with a carried trim, or
       lowers it to the untrimmed VID
   * -
     - slower_slow_divider
     - trimming is disabled while the divider of a move to a slower entry
       on a trimmed rail waits for its acknowledge
   * -
     - faster_untrimmed, first_after_reset
     - a move to a faster entry, or the first transition after reset, sets
       the untrimmed VID before the divider
   * - top.vtr.backoff
     - ahead_of_decrease, dropped_decrease
     - a back-off raise is accepted ahead of a queued trim decrease of
       another cluster, and the warned cluster's queued decrease never goes
       out
   * - top.vtr.limit
     - enabled, disabled_trimmed, disabled_untrimmed, locked,
       with_trim_request
     - VTR_LIMIT is written in that state, or in the cycle of a TrimLower
   * -
     - at_untrimmed_edge
     - VTR_LIMIT writes set up in the cycle of the acknowledge that ends the
       trim in force and in the cycle after it
   * - top.vtr.register
     - refused_target, refused_window
     - a VTR_TARGET or VTR_WINDOW write is refused
   * -
     - clear_locked, clear_with_count, saturated
     - VTR_CLEAR works under lock, completes in the cycle of a count, or a
       count stays at 2^32 - 1
   * - top.vtr.error
     - backoff_timeout, trim_timeout, resumed
     - a back-off raise or a trim decrease times out, and the error clear
       resumes with the rail ahead of the divider
   * -
     - divider_timeout
     - a divider timeout on a trimmed rail clears t and the domain settles
       untrimmed after the clear
   * - top.vtr.reset
     - mid_trim, first_cycle_access
     - reset is asserted with a trim decrease in flight, an access completes
       in cycle 1

Trim memory cases
-----------------

The trim memory of the sequencer is checked at the top level by
``top_vtr_memory_tests.py``, on the bench of the closed-loop trimming tests.
The codes of every cluster come from the margin model of the rail, the entry
in force and the temperature, and the table has entry 20 at VID 100 and entry
16 at VID 88. In every cycle the bench compares ``cmd_o`` of pmc_vtr with the
decision model, memory steps included, the next t of every cluster with the
trim rules, and ``deeper`` and ``memory`` of ``seq_i`` with a model of the
memory of every entry. The model applies the forget causes and the write rule
of the sequencer from the state at the ports. A commit is checked and waits
for its flip at cycles that the ports do not show, so while it is pending
the model takes a memory that reads 0 as the commit's clear, and every memory
must be 0 once it is done. Every read of VTR_STATUS, MEMORY included, and of
the counts is compared with the models, and the port log of the trimming
cases checks the voltage safety rule. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - vtr_memory_faster_move
     - cluster 2 rests at entry 20, then at entry 16, and moves back. The
       rail is acknowledged at VID 100 before the divider raise, and the
       climb to the trim of entry 20 goes one step per request, each raised
       within 8 cycles of the acknowledge before it, by memory steps alone.
       VTR_LOWERED counts each step, and MEMORY reads each entry's trim at
       rest
   * - vtr_memory_slower_move
     - cluster 3 rests at entry 16, moves up and rests at entry 20, and moves
       back with a carried trim below the memory of entry 16. The divider
       goes down first, no rail request rises, and the descent to the memory
       goes one step per acknowledged request
   * - vtr_memory_up_down_up
     - design review R29. Cluster 4 goes down, up, down and up between
       entries 16 and 20 and lands at the trim each entry had when the
       domain left it, by memory steps alone. A VTR_CLEAR in one climb
       restarts the lowered count and leaves the memory
   * - vtr_memory_stale_hot_busy_channel
     - design review R30. Cluster 0 rests at entry 16 at -40 degC, moves up
       and is heated to 100 degC without a warning, so the memory of entry 16
       would take the rail below the emergency code. Back at entry 16 the
       steps stop at the first warning, while clusters 1 and 2 move between
       entries and the regulator holds ready low for 300 cycles from the
       back-off. The back-off raise waits, no request goes below the rail of
       the warning, no emergency occurs and the memory is cleared
   * - vtr_memory_backoff_emergency
     - a warning at entry 16 clears every memory, MEMORY then reads the
       backed-off t, the move to entry 20 finds no memory and the return to
       entry 16 climbs only to the lowered value. An emergency at entry 16
       clears every memory and leaves TRIM and MEMORY at 0
   * - vtr_memory_commit_timeouts
     - a commit of the unchanged table at entry 16, an acknowledge timeout
       on the untrimmed raise of a move up and a divider timeout on its
       divider raise. MEMORY of the goal entry reads its trim before each
       timeout and 0 after it, and after the error clear the domain settles
       with no memory step
   * - vtr_memory_disable_limit
     - a VTR_LIMIT write while enabled is refused and the memory still
       climbs. Disabling clears every memory, and so does a VTR_LIMIT write
       accepted while disabled
   * - vtr_memory_droop_busy_at_return
     - an emergency while the untrimmed raise of a return to a remembered
       entry ramps. No TrimLower, rail decrease or divider raise while the
       droop response is busy, and after it is idle t rises only at window
       ends
   * - vtr_memory_reset_mid_climb
     - controller reset with the second climb request on the rail. A read of
       VTR_STATUS set up in cycle 0 completes in cycle 1 with 0, and after
       the bring-up neither entry climbs

A busy droop response always starts with an emergency of the cluster, whose
TrimClear clears the memory, so from the ports no memory step can be due
while the droop response is busy. The rule that a step waits for the droop
response is checked on the decision model by ``test_vtr_model.py``.

The memory points are listed below. Each bin is hit when its case has been
checked.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Point
     - Bin
     - Hit when
   * - top.vtr.memory
     - faster_climb, slower_climb
     - a move to a faster or a slower entry lands at the memory by steps
   * -
     - up_down_up, clear_in_climb
     - four moves land at the memory, and a VTR_CLEAR completes in a climb
   * -
     - stale_hot_busy
     - a stale memory on a hot cluster backs off behind a busy channel
       without an emergency
   * -
     - forget_backoff, forget_emergency, forget_commit, forget_rail_timeout,
       forget_divider_timeout, forget_disable, forget_limit, forget_reset
     - the cause clears the memory of every entry
   * -
     - lowered_by_backoff, lowered_by_emergency
     - MEMORY reads the t left by a back-off or an emergency
   * -
     - busy_at_return
     - an emergency meets a return to a remembered entry
   * -
     - reset_mid_climb, first_cycle_access
     - reset is asserted in a climb, an access completes in cycle 1
   * -
     - status_readback, lowered_counts_steps
     - MEMORY reads the memory at rest, and VTR_LOWERED counts the steps

LDO control cases
-----------------

Per-core LDO control is checked at the top level by ``top_ldo_tests.py``, on
the bench of the closed-loop trimming tests. The bench gives every core a
supply below its cluster's rail, by a drop that grows with the core's load
and shrinks as legs are switched on, drives ``ldo_cmp_i`` with the
comparator zone of that supply around ``ldo_vref_o``, and lowers the codes of
the core's two monitors by the supply's distance below the rail. A test can
also force a comparator code on a core or drive random codes. The LDO model
takes the core minima, warning flags and same-cycle emergencies of the
monitor model, the windows of the trim model, R_low and ``ldo_hold_o`` of the
sequencer and the comparator codes driven at the pins, and the trim model
takes the transfer flag from the LDO model. In every cycle ``ldo_legs_o``
and ``ldo_vref_o`` must equal the model, and so must the monitor, window,
hold and clear inputs of pmc_ldo, its ``transfer_ok_o``, ``bypass_o`` and
``core_o``, and the six counts of every cluster in its ``status_o``. The
unit is found by name below ``pmc_top``, or named by ``PMC_LDO_UNIT``.

The bench also checks the rules below in every cycle of every test.

* ``ldo_hold_o`` of a cluster is high in the cycle after one in which its
  point was not known, a commit or a timeout was pending or the goal entry
  was above the applied entry, and low after a settled cycle without these.
* A divider raise is requested only after a cycle in which every count of
  the cluster was 255 and the model had the cluster in bypass.
* Every emergency of a core puts its count at 255 at most two edges after
  the edge that captures the monitor code.
* While reset is asserted every count is 255 and every reference 0.
* Every read of an LDO register, and the LDO_FAULT bit of every INT_STATUS
  read, equals the LDO model or the register model, and every LDO register
  write ends with PSLVERR exactly when the register model refuses it.

Unless a test states otherwise, its clusters settle at entry 20 and run
trimming with VTR_LIMIT 0, targets 0 and 255, windows of K = 1 and no
hold-off, and LDO control with L_ldo 15, LOWER 100, UPPER 118, MASK 0xFF and
the loop settings at reset. Most tests end by reading LDO_CORE of every core
and the counts and LDO_FAULT of every cluster they used.
``test_top_ldo.py`` runs each test in its own process and fails it when it
reports no figure line or a line that does not parse. The tests are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - emergency_latency
     - every core regulates, with H 0. Emergency codes on one monitor of
       four random cores of one cluster at a time, one to four cycles long
       and 100 to 300 cycles apart. At least 200 emergencies must meet a
       regulating core, and the worst latency to 255 legs must be one or two
       edges, reported as ``ldo emergency latency: worst N edges over M
       emergencies on regulating cores``
   * - bad_codes_and_faults
     - non-thermometer codes on cluster 2 with RAMP 2, first on a regulating
       core, whose fault must read in LDO_CORE, LDO_FAULT and INT_STATUS,
       then on a core ramping out after a warning, and then in the cycles of
       an LDO_FAULT write that clears the same core, whose fault stays set.
       W1C writes of LDO_FAULT and INT_STATUS clear both. On cluster 5,
       enabled with L_ldo 0, a bad code on a core in bypass sets its fault.
       A run of random comparator codes on every core follows
   * - limit_writes
     - cluster 3 with L_ldo 6 and RAMP 1, once its counts have fallen to
       200 legs or fewer. LDO_LIMIT writes are refused while ENABLE is 1 and
       just after the disable while a core still ramps, accepted once every
       core is in bypass, and refused under the lock, as is an LDO_CTRL
       write. LDO_LIMIT reads the accepted value after both
   * - faster_transition_waits_for_bypass
     - clusters 1 and 4 regulate at entry 16, cluster 4 with RAMP 1, and
       both are sent to entry 20. Each cluster makes a divider raise, the
       first of cluster 4 no sooner after the request than a ramp of RAMP 1
       from its lowest count takes, and the cores regulate again at the new
       entry
   * - timeouts_commits_and_reset
     - with clusters 0 and 6 regulating, a withheld rail acknowledge on a
       move of cluster 0 and a withheld divider acknowledge on a cut of
       cluster 6, with SEQ_ACK_TIMEOUT and SEQ_DIV_TIMEOUT at 64, leave
       every u of the cluster at 0 after the timeout. A commit of the
       unchanged table of cluster 6 zeroes its u by the hold. A reset while
       every core regulates is followed by a read of LDO_CORE set up in
       cycle 0, which returns its reset value, and of LDO_LOWERED, which
       returns 0, and ``ldo_legs_o`` reads 255 on every core
   * - transfer_blocked_by_masked_core, transfer_blocked_by_faulted_core,
       transfer_blocked_by_mask_zero, transfer_blocked_by_low_minimum
     - cluster 0 with VTR_LIMIT 31 and H 0, for 20 windows with at least 10
       window ends, and with MASK 0x7F, a fault set on core 5, MASK 0, or
       both monitors of core 4 held between the warning threshold and LOWER.
       No transfer is issued
   * - plain_transfer
     - the same run with every core regulating. Transfers are issued, a rail
       fall meets a regulating core, and no ``ldo_vref_o`` falls with the
       rail. After an LDO_CLEAR, LDO_TRANSFERS reads less than the number of
       transfers before it
   * - deep_cut
     - cluster 7 with the LDO targets at 100 regulates with every u at 7 or
       more, and entry 18, several VID steps lower, is requested. R_low falls
       by two or more steps in one cycle, and no reference of a core whose u
       covers the fall falls. Both monitors of core 58 are then held below
       LOWER for three windows, and its u must fall and LDO_RAISED rise
   * - lowest_entry
     - cluster 5 at entry 0 with VTR_LIMIT 31 and LDO targets 0 and 60, run
       until t reaches 20 and for 30 windows more. The clamp of the
       reference never acts, no u is above R_low, and the largest u equals
       the lower of R_low and L_ldo
   * - events_in_motion
     - cluster 1 with VTR_LIMIT 31, RAMP 1, H 1 and a regulator of 40 cycles
       per VID step. Warnings and emergencies are put on cores while the
       rail moves, just after a transfer and while cores ramp, and each of
       the three situations must be met at least once, as the model
       classifies it in the cycle in which the core sees the event
   * - disabled_busy_run
     - every LDO_CTRL at reset on every cluster, trimming with VTR_LIMIT 31,
       random comparator codes with non-thermometer codes among them,
       warnings, emergencies and entry requests. No count leaves 255, no
       fault is set and every LDO count reads 0, while the outputs of the
       other units follow their models
   * - random_soak, random_extremes
     - every cluster with random LDO settings and MASK, VTR_LIMIT 0 or 31
       and random core loads, then 40,000 cycles of random actions: setting
       writes, refused COARSE, RAMP and target writes, LDO_LIMIT writes in
       any state, clears, bad codes, fault clears, warnings and emergencies,
       load changes, margins held just above the warning, enables and
       disables, and entry requests. random_extremes puts the loop settings
       at their ends and the actions closer together. The model must see at
       least one u rise, u fall, regulation entry, ramp start, ramp end and
       bad code, and a u zeroed by an emergency and by a warning edge

The LDO counts LDO_LOWERED to LDO_DROPOUT are taken across their carry and
to their maximum by ``top_saturation_tests.py``, run by
``test_top_saturation.py``, on the same bench. LDO_BOOSTS is preloaded and
cleared with them in the last phase, and its counting is checked by the
boost tests (section `LDO boost and charged supply cases`_). Because 2^31 events cannot be simulated, a test preloads one count of
its cluster through the simulator, on the flop named after the count
(``lowered_q`` to ``dropout_q``) below the cluster instance of pmc_ldo, and
loads the same value into the LDO model for that cycle. Every event after
a preload is made at the ports, and every read is compared with the model.
The value 2^31 ends a carry out of the low part of the count wherever the
count is split, so each test runs the same phases on its count.

1. The count is preloaded 3 below 2^31 and stepped across it, and one read
   below 2^31 and one above must be seen.
2. The count is preloaded 3 below 2^32 - 1 and driven on until the model
   has clipped 4 events at the maximum. The last read returns 2^32 - 1.
3. An LDO_CLEAR of every other cluster leaves the count at 2^32 - 1, an
   LDO_CLEAR of its own cluster restarts it, and one more event counts
   from there.
4. With CTRL.LOCK set, all six counts of the cluster are preloaded to
   2^32 - 1 and an LDO_CLEAR restarts them. They are preloaded again, and
   every one reads 0 after a reset.

The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - saturation_ldo_lowered
     - core 8 alone enabled (MASK 0x01) with L_ldo 6 and LOWER and UPPER at
       0, so u rises by one at every window end. Once u is at L_ldo, a
       disable and an enable start it again from 0
   * - saturation_ldo_raised
     - core 16 alone enabled with L_ldo 6. Targets at 0 raise u to L_ldo,
       and targets at 255 then lower it by one at every window end
   * - saturation_ldo_backoffs
     - every core of cluster 3 regulates, and a code 2 below the warning
       threshold on one monitor at a time, for 3 cycles, is one warning edge
   * - saturation_ldo_transfers
     - every core of cluster 4 regulates with VTR_LIMIT 31, and each
       transfer is one event. The phases start 1 below 2^31 and 2^32 - 1
       and clip 2 events
   * - saturation_ldo_dropout
     - core 40 alone enabled, regulating at 255 legs with its comparator
       code held in band, so a below code for one cycle is one dropout
       cycle. A last non-thermometer code is dropout as well, and
       INT_STATUS.LDO_FAULT and LDO_FAULT must read set before both are
       cleared

``test_ldo_model.py`` checks the LDO model itself against the rules of the
specification, the transfer rule of the trim decisions and the register
rules.

The LDO points are sampled by the test bench when the case has been
checked, unless the table says otherwise. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Point
     - Bin
     - Hit when
   * - top.ldo.event
     - emergency_regulating
     - an emergency meets a regulating core in ``emergency_latency``
   * -
     - during_ramp, during_transfer, during_rail_move
     - a warning edge or an emergency of an enabled core in
       ``events_in_motion`` meets the core in ramp, its cluster within 16
       cycles of a transfer, or its cluster's rail moving
   * - top.ldo.fault
     - bad_in_bypass, bad_in_regulate, bad_in_ramp
     - a non-thermometer code meets an enabled core in that mode in
       ``bad_codes_and_faults``
   * -
     - cleared
     - the fault reads, the set that meets a clear and the W1C clears of
       ``bad_codes_and_faults`` are as expected
   * - top.ldo.limit
     - enabled, ramping, bypass, locked
     - an LDO_LIMIT write is refused while enabled, refused while disabled
       with a core not yet in bypass, accepted with every core in bypass,
       or refused under the lock
   * - top.ldo.hold
     - faster_transition
     - both clusters of ``faster_transition_waits_for_bypass`` have settled
       at the faster entry, with every divider raise checked
   * -
     - rail_timeout, divider_timeout, commit
     - every u of the cluster is 0 under a rail or a divider timeout, or a
       commit zeroes a u
   * - top.ldo.reset
     - mid_regulation, first_cycle_access
     - reset is asserted while the cores regulate, with the outputs checked
       in reset, and a read set up in cycle 0 after it completes
   * - top.ldo.transfer
     - plain
     - transfers are issued, a rail fall meets a regulating core and no
       reference falls with the rail
   * -
     - blocked_masked, blocked_faulted, blocked_mask_zero, blocked_below
     - the case of the same name issues no transfer
   * - top.ldo.rail
     - deep_cut
     - no reference falls with the rail in ``deep_cut``
   * -
     - lowest_entry
     - the largest u at entry 0 equals the lower of R_low and L_ldo
   * - top.ldo.disabled
     - busy_run
     - every leg word sampled in ``disabled_busy_run`` reads 255 on every
       core

LDO closed-loop cases
---------------------

The regulators are closed around ``pmc_top`` by ``top_ldo_loop_tests.py``,
run by ``test_top_ldo_loop.py``, on the bench of the closed-loop trimming
tests. In every cycle the LDO plant of the bench takes ``ldo_legs_o`` and
``ldo_vref_o``, steps the supply of every core on its cluster's rail (the
regulator model's VID less the droop of the rail plant and any droop that
the test adds) and drives ``ldo_cmp_i`` for the edge that ends the cycle.
Each core's monitor codes come from the margin model at the core's own
supply, and the cores of a cluster are ranked 3/4 of a step of margin apart.
The trim decision model applies the transfer rule with ``transfer_ok_i`` of
pmc_vtr in the same cycle.

The bench has no model of pmc_ldo. It checks in every cycle the rules of the
unit that its ports and ``status_o`` show, at the loop settings of reset.
``ldo_legs_o`` and ``ldo_vref_o`` equal the outputs of pmc_ldo, and
``transfer_ok_i`` of pmc_vtr equals ``transfer_ok_o``. A core in Bypass has
255 legs, a core in Regulate has u of one or more and at least FLOOR legs,
no u is above L_ldo, and a core of a disabled cluster has u = 0 and 255
legs. ``bypass_o`` is high when every core of the cluster is in Bypass and
only then, and ``transfer_ok_o`` is high only for an enabled cluster whose u
are all one or more. From one cycle to the next the reference equals R_low
of the cycle before less u, and an emergency gives 255 legs and Bypass. A
count in regulation moves by the step of the comparator code driven two
edges before, between FLOOR and 255. A core leaving regulation rises by RAMP
per cycle and is in Bypass once it reaches 255, a core enters regulation
from Bypass only at 255 legs, and a ramping core never returns to
regulation directly.

Three tests first converge cluster 0 at idle. Its guard is four steps
smaller than in the trimming tests, trimming runs with VTR_LIMIT 0 and
K = 1 so that the rail stays at the table VID, and LDO control runs with
L_ldo 7, LOWER 110, UPPER 118 and the loop settings at reset for eleven
windows. Every enabled core must then rest within one step of the u that the
margin model predicts for it, a masked core must rest at 0, and LDO_CORE.U
must equal the u of pmc_ldo. ``test_top_ldo_loop.py`` fails a test when a
figure line does not parse or a line that the test must report is missing.
The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - band_and_load_step
     - the idle convergence, then the targets opened to 0 and 255. Every
       regulating core keeps its comparator code in band in every one of
       2,048 cycles, and LDO_DROPOUT does not change. The regulating core
       with the largest u then steps from idle to full issue. Its undershoot
       below the reference stays within the bound that the plant and COARSE
       give for its idle count and the lowest rail of the step, and it is
       back in band or at 255 legs within the recovery time of that bound
   * - rail_droop_within_headroom
     - the idle convergence with core 1 masked, which stays in bypass with
       u = 0, then the targets opened. A raised-cosine droop of 200 cycles
       is added to the rail, 5 mV shallower than the smallest headroom of
       the cores regulating with u of 2 or more and at most 15 mV deep. The
       lowest supply of each of those cores falls less than that of the
       masked core
   * - converge_and_transfer
     - cluster 0 from reset with VTR_LIMIT 31, VTR targets 0 and 255, L_ldo
       15 and the band of 110 to 118. t rests at 1 or more and within one
       step of the predicted depth of the weakest core, which is in bypass
       at 255 legs, and every other core rests within one step of its
       predicted depth less t, in Regulate when its u is not 0 and in Bypass
       otherwise. LDO_TRANSFERS and VTR_LOWERED equal t, VTR_RAISED,
       VTR_BACKOFFS and LDO_BACKOFFS read 0, LDO_LOWERED less LDO_RAISED
       equals the sum of u plus eight per transfer, and a fall of R_low
       under a regulating core is seen
   * - power_ldo_off_and_on
     - cluster 0 at entry 20 with every event coefficient set and the same
       records in every interval. With LDO control off, PWE_POWER equals the
       model's estimate at the rail voltage in three intervals. After the
       idle convergence, with the targets opened, PWE_POWER equals in three
       intervals the model's estimate with each regulating core charged at
       the mean of its per-cycle charged supply. The charge of each cycle is
       formed by the model's rule from the mode, count and reference of
       pmc_ldo and the comparator code in its flop, and it must not move
       during the measurement. No LDO_CORE read changes during the
       measurement, and at least one core regulates

``test_ldo_plant.py`` checks the bench's LDO plant on its own, without the
controller, including the band at steady load, the undershoot bound of a
load step and a rail droop within the headroom.

The target 3 set through ``pmc_top`` (``dv/loops/top``, ``make target3``)
holds an LDO run for each of its runs, ``ldo_tenfold`` and
``ldo_held_<percent>`` with the limits at 5, 10, 25, 50, 75 and 100 % of
500 W, which ``LOOP_TOP_TRIM`` selects with the other sets. On top of the
trimmed set these runs enable LDO control on every cluster with L_ldo 6,
LOWER 68, UPPER 76, COARSE 4, RAMP 8, FLOOR 8 and H 4, and feed every core
through its own regulator in the bench (``pmc_loop_ldo.sv``), whose supply
the core's monitors read. Each run must meet target 3 as every other run
does. Its PL1 settled error must be within 1 % and its PL2 overshoot at
most 2 %, on the estimate and on the true power, and every domain must stay
between two adjacent entries when settled. The run keeps the interface and
trimming checks of the trimmed runs. LDO_LIMIT must read back 6 after it is
written, and at the end of the run no fault may be set in LDO_FAULT or
LDO_CORE and LDO_LOWERED must be nonzero on every cluster.

LDO boost and charged supply cases
----------------------------------

The boost is checked at the top level by ``top_ldo_boost_tests.py``, run by
``test_top_ldo_boost.py``, on the bench of the LDO control cases with the
issue-rate hints driven at the pins. The LDO model takes the captured hints
and gives the boost, the hold and LDO_BOOSTS, and ``ldo_legs_o``,
``ldo_vref_o`` and every LDO read must equal it in every cycle. Each test
reports figure lines, and the pytest file fails a test that reports none or
one that does not parse. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - boost_load_step
     - the deepest regulating core of cluster 0 steps its hint from 0 to 15
       with LDO_BOOST at 0x20040201, then again with the boost off. With
       the boost, its legs read 255 from two cycles after the pin to the end
       of the hold, and its supply stays above the reference less the hold
       bound. It returns to the band or to 255 legs within the bench's
       recovery time
   * - boost_in_motion
     - bursts of sawtooth hints on cluster 1 while it transfers into the
       rail, ramps with RAMP 1, backs off and changes entry, with WINDOW 4,
       THRESHOLD 4 and HOLD 16. Every boost case of the model must be seen
   * - boost_settings
     - hint steps on regulating cores of cluster 2 under every WINDOW, at
       the THRESHOLD edges, with HOLD 0 and with a hold restart. The boosts
       must fall exactly in the cycles of the rule
   * - boost_registers
     - LDO_BOOST written in bypass, regulation and ramp acts from the cycle
       after the write. Out-of-range writes and writes under the lock end
       with PSLVERR, and LDO_BOOSTS restarts on LDO_CLEAR
   * - boost_disabled_released
     - with every LDO_BOOST at reset and random hints, a second model without
       the boost gives the same legs and references, and every LDO_BOOSTS
       reads 0

The charged supply is checked where pmc_pwe uses it. The estimator harness
of ``top_estimator_ldo_tests.py`` models pmc_ldo cycle by cycle from its
ports, with the comparator codes and hints driven by the bench. In every
cycle ``core_o`` of pmc_ldo and ``ldo_core_i`` of pmc_pwe must equal the
regulating flag and the charge of the model, and every published estimate
field must equal the estimator model fed with them. On a plant core of
cluster 0, the charge of every cycle charged at the level of its zone must
lie above or below the supply that the comparators judged by no more than
the zone's bounds of pmc_pwe. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - estimator_ldo_charge_inside_intervals
     - comparator codes that move the charge inside intervals, on every
       cluster with its own mask, run by ``test_top_estimator.py``. Part-time
       regulation, varying charges, and boosted or held, dropout, floor,
       far-zone and ramp cycles must all be seen
   * - target2_regulating_sweep
     - accuracy with regulating cores over the P-state table from 0.45 V to
       1.2 V, run by ``test_target2.py``
   * - target2_regulating_low_middle_high
     - accuracy with regulating cores whose charges move, on rails at low,
       middle and high VIDs, run by ``test_target2.py``

``test_charge_model.py`` checks the charged-supply rule, the interval sums
and the mean code of the model, and the largest over-charge and
under-charge of each zone and of the interval means on the bench's LDO
plant. The LDO unit bench (``dv/unit/ldo``) drives pmc_ldo
alone against the LDO model and compares ``core_o``, with its charge, and
``status_o`` with its six counts in every cycle. Its ``boost_from_hints``
test steps the hint of every core under each WINDOW and checks the count at
255 through the hold, the charge at R_low in every boosted or held cycle,
LDO_BOOSTS and the end of a ramp by a boost, and ``random_traffic`` drives
random hints and boost settings.

Netlist tests
-------------

``dv/gate/run_gate.py`` (``make gatesim``) simulates the netlist of
``pmc_top`` that synthesis writes, or the one that ``PMC_NETLIST`` names. The
reset test needs four-state values and runs in Icarus on the ASAP7 cell
models. The functional tests run in Verilator on a copy of the netlist in
which every cell is replaced by its Liberty function, and each expanded cell
type is first proved equal to its Liberty model over 16 cycles. Only the
ports of ``pmc_top`` are public in the netlist model, so every check is made
at the ports or through APB reads. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - gate_reset_from_x
     - Icarus, every flop unknown at the start. The inputs are held idle,
       with every monitor code at 255 and ``ldo_cmp_i`` in band on every
       core, and reset is asserted for 8 cycles. Every control output must
       be known and at its reset value in each reset cycle, and known in
       each of the 600 cycles after release. ``ldo_legs_o`` and
       ``ldo_vref_o`` are among them, with 255 legs and reference 0 on every
       core in reset
   * - gate_telemetry_estimate
     - records of cluster 0, with three published intervals checked against
       the estimator model
   * - gate_budget_and_pstate
     - a budget pass of domains 0 and 1 and the P-state transitions that it
       selects from the unknown point
   * - code_at_threshold
     - the top-level droop test of that name, unchanged
   * - gate_trim_steps_and_backoff
     - cluster 3 trims to L = 3, one warning code gives a back-off, and t
       climbs back after the hold-off. The rail requests, the windows before
       them, VTR_STATUS and the counts follow the trim rules, and the skip
       ratios and throttles follow the droop path model
   * - gate_ldo_regulate
     - cluster 1 at entry 20 with trimming at VTR_LIMIT 0, K = 1 and no
       hold-off, and LDO control with L_ldo 2, LOWER 100, UPPER 118, H 0 and
       the other loop settings at reset. Once every core regulates, the
       comparator codes walk the five zones on every core for 900 cycles (8
       cycles above, 10 far above, 4 in band, 4 below and 3 far below, offset
       by 5 cycles from one core to the next), and each zone must give at
       least 20 count moves in regulation that the port shows. Every core
       must then be at u = 2. An emergency code on one monitor of core 10
       must put its count at 255 at most two edges after the edge that
       captures the code, and LDO_BACKOFFS must count it. A code of 0101 for
       one cycle on core 13 must set its fault in LDO_CORE and LDO_FAULT and
       INT_STATUS.LDO_FAULT and leave the core in Bypass after the ramp, and
       W1C writes clear both. LDO_LOWERED must read at least 16

The LDO test rebuilds at the ports the inputs of the LDO model that the
top-level bench probes. R_low of a rail is 0 from reset and takes the VID of
a request from the cycle after its acknowledge. This holds because no
request of the test lowers a rail, and the bench fails on one that does. The
windows come from the trim model, and the cluster is taken as settled and
free of ``ldo_hold_o`` from the cycle after SEQ_STATE reads it idle at its
entry, before trimming and LDO control are enabled. Trimming is enabled just
after an interval strobe, so the first window counts the same strobes
whichever cycle the unit starts it in, and LDO control is enabled only after
that window has ended. In every cycle ``ldo_legs_o`` and ``ldo_vref_o`` must
equal the model on every core. Every read of an LDO register and the
LDO_FAULT bit of every INT_STATUS read must equal the model, and every LDO
register write must end with PSLVERR exactly when the register model
refuses it.
