Errors, collisions and reset
============================

Errors
------

Every error below sets a status bit, and its interrupt can be enabled in
INT_ENABLE. The unit sections give the exact cycle of each action.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Error
     - Action
     - Status
   * - Telemetry duplicate or late record
     - dropped, counted, last value held
     - TLM_ERROR
   * - Telemetry interval gap
     - record accepted, gap counted
     - TLM_GAP
   * - Telemetry malformed record
     - dropped, counted, resynchronized on TLAST
     - TLM_ERROR
   * - No record from a core for an interval
     - stale flag set, last energy held, interrupt raised only when a
       core's stale flag goes from clear to set
     - TLM_STALE
   * - Sensor index out of range
     - dropped, counted
     - SENSOR_ERROR
   * - Regulator acknowledge missing past the timeout
     - transition aborted, rail range widened, voltage changes blocked until
       software clears the error, divider decreases still run
     - VR_TIMEOUT, SEQ_ERROR
   * - Regulator ready missing past the ready timeout
     - as above for the request waiting on the channel
     - VR_TIMEOUT, SEQ_ERROR
   * - Regulator or divider acknowledge with no matching request
     - dropped, counted
     - VR_BAD_ACK, SEQ_BAD_ACK
   * - Divider acknowledge missing past the timeout
     - transition aborted, cluster held at the fallback skip ratio until
       software clears the error, then the request is made again unless its
       acknowledge has arrived
     - DIV_TIMEOUT, SEQ_ERROR
   * - Budget commit with a floor above its cap
     - refused, old table kept
     - TBL_REFUSED
   * - P-state commit of a non-monotonic table
     - refused, old table kept
     - PST_REFUSED
   * - P-state commit whose transition times out
     - failed, handled as in the sequencer section
     - PST_FAILED
   * - Unmapped, read-only, locked or pending-shadow write, bad strobes
     - PSLVERR, no effect
     - none

Requests that meet
------------------

The table below gives the outcome wherever two requests can meet on one
register or resource in the same cycle. Cases inside one unit are given in
that unit's section.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - hardware set and W1C clear of one status bit
     - the bit stays set
   * - commit answer and a commit write to the same bit
     - the commit completes, the write has no effect
   * - APB write of a configuration register and its use by a unit
     - the unit uses the old value in that cycle and the new value from the
       cycle after
   * - table bus access and datapath read of the same RAM
     - the datapath goes first, the table access waits within its bound
   * - snapshot and a counter update
     - the snapshot holds the value before the update
   * - regulator alert edge and a tick pass request
     - the limiter starts one pass with the tick result clamped to the alert
       level, marked as an alert pass, so every grant drops to its floor in
       the next cycle

Reset
-----

Reset of the block is the reset of its only clock domain. What it clears and
what it keeps is listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State
     - After reset
   * - registers, status, counters, commits
     - reset values of the register tables
   * - lock and enable
     - clear
   * - RAM contents (coefficients, P-state tables, sensor history)
     - kept but unused, because every table valid flag is clear
   * - allocator budget
     - none in force, so an alert pass starts from the limiter's alert
       budget until the first grant publication
   * - operating point of each domain
     - unknown, the first transition starts from the lowest table
       frequency
   * - records and sensor samples in flight
     - dropped, and telemetry records for old intervals are dropped as
       late
   * - critical trip
     - clear
   * - outstanding regulator and divider requests
     - forgotten, and their acknowledges are dropped and counted
