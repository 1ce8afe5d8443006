Di/dt predictor (pmc_ddt)
=========================

The predictor raises a pre-skip ratio and a pre-throttle level for a cluster
before a rise in issue rate reaches the rail. Every core reports the number
of issue slots it expects to use, a fixed lead ahead of its issue. Each
cluster sums the hints of its eight cores, compares the sum with the sum of a
few cycles earlier, and on a steep rise to a high rate holds its programmed
levels for a while and then steps them down. The levels are merged into the
skip ratio and throttle outputs of the droop response (section `Merge with
the predictor`_). Each cluster has its own sum, delay line, event register,
response state machine and event counter, and no stage is shared between
clusters.

Ports
-----

The unit's ports are listed below. The settings come from the predictor
registers (DDT_CTRL to DDT_TIMING) through ``cfg_i`` and are used in the
cycle in which they are presented.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Type
     - Description
   * - ``issue_hint_i``
     - in
     - 64 x U4
     - issue-rate hint per core, from the top-level port
   * - ``cfg_i``
     - in
     - 8 x ``ddt_cluster_t``
     - ENABLE, WINDOW, RISE, LEVEL, THROTTLE, SKIP, HOLD and DWELL per
       cluster, in the layout of ``cfg_ddt_t``
   * - ``emergency_now_i``
     - in
     - 8
     - same-cycle emergency per cluster (EM), the signal that blocks the
       step-down of pmc_drp
   * - ``clear_i``
     - in
     - 8
     - event count clear per cluster, a one-cycle pulse from DDT_CLEAR
   * - ``pre_skip_o``
     - out
     - 8 x U4
     - next pre-skip ratio PS' per cluster, to the merge in pmc_drp
   * - ``pre_throttle_o``
     - out
     - 8 x U3
     - next pre-throttle level PT' per cluster, to the merge in pmc_drp
   * - ``active_o``
     - out
     - 8
     - state of the cluster is hold or release, to pmc_acc
   * - ``hint_o``
     - out
     - 64 x U4
     - captured hint per core, the input flops H_t, to pmc_ldo
   * - ``pre_skip_in_force_o``
     - out
     - 8 x U4
     - pre-skip ratio PS in force per cluster, to the emergency load in
       pmc_drp
   * - ``status_o``
     - out
     - 328
     - state, pre-skip, pre-throttle and event count per cluster, in the
       layout of ``ddt_status_t``

``pre_skip_o`` and ``pre_throttle_o`` are the values that the level registers
take at the end of the cycle. They are not registered again, because pmc_drp
registers the merged result on the same edge. ``pre_skip_in_force_o`` is the
pre-skip level register itself, the value that DDT_LEVEL reads.

Predictor parameters
--------------------

The unit is sized by the two parameters below. Every array and port width
above follows from them, and the widths given are those of the defaults.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Parameter
     - Default
     - Meaning
   * - ``NumClusters``
     - 8
     - clusters, each with its own predictor and settings
   * - ``CoresPerCluster``
     - 8
     - cores per cluster, each with one hint

Issue-rate hints
----------------

Core k drives ``issue_hint_i[k]`` on the controller clock with the number of
issue slots (0 to 15) that it expects to use per cycle, a fixed lead L of
cycles ahead of its issue. A core that is off or in reset drives zero. The
design assumes L >= 4, the three edges of the predictor plus the input edge,
so that the throttle is in force in the first cycle of the rise.

Every cycle each hint is captured in an input flop, which resets to zero.
H_t[k] is the value of the input flop of core k in cycle t, which is the pin
value of cycle t-1.

Predictor
---------

Each cluster c forms the sum of the hints of its cores in a register, keeps
the eight previous sums in a delay line and registers an event when the sum
has risen by at least RISE over the last WINDOW cycles and has reached LEVEL.
All of these registers reset to zero. The sum and the delay line run in every
cycle, whether or not ENABLE is set.

.. code-block:: text

   S_{t+1}  = H_t[8c] + H_t[8c+1] + ... + H_t[8c+7]       0 to 120, 7 bits
   D_t[i]   = S_{t-i}                                      i = 1 to 8
   R_t      = S_t - S_{t-W}                                signed, W = WINDOW in cycle t
   E_{t+1}  = ENABLE and (R_t >= RISE) and (S_t >= LEVEL)  settings of cycle t

ENABLE, WINDOW (1 to 8), RISE (1 to 120) and LEVEL (0 to 127) are the fields
of DDT_CTRL[c] and DDT_DETECT[c]. A falling sum gives a negative R_t, which
never qualifies. A LEVEL above 120 is never met.

An event is in force in cycle t when E_t and ENABLE in cycle t are both set.
Only an event in force acts on the response or is counted, so an event
register set in the cycle in which ENABLE is cleared has no effect.

Response
--------

Each cluster keeps the registers below. All reset to zero, and the state
resets to idle.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Register
     - Width
     - Meaning
   * - ``state``
     - 2
     - idle (0), hold (1) or release (2), as ``ddt_state_e``
   * - ``timer``
     - 16
     - hold or dwell time left, in cycles
   * - ``step``
     - 4
     - step count n of the release, saturating at 15
   * - ``pre_skip``
     - 4
     - pre-skip ratio PS
   * - ``pre_throttle``
     - 3
     - pre-throttle level PT

Each cycle t computes the next values from the registers, the event in force,
EM and the settings SKIP, THROTTLE, HOLD and DWELL of cycle t (fields of
DDT_RESPONSE[c] and DDT_TIMING[c]). ps and pt are the levels before the
emergency rule. A register not named keeps its value.

.. code-block:: text

   if not ENABLE:            state = idle, timer = 0, n = 0, ps = 0, pt = 0
   else if event in force:   state = hold, timer = HOLD, n = 0, ps = SKIP, pt = THROTTLE
   else if state == idle:    ps = 0, pt = 0
   else if state == hold:    ps = SKIP, pt = THROTTLE
                             if timer <= 1   state = release, timer = DWELL
                             else            timer = timer - 1
   else (release):           if timer > 1    timer = timer - 1
                             else if EM      no change (the step waits)
                             else            n = min(15, n + 1)
                                             if SKIP <= n and THROTTLE <= n
                                                 state = idle, timer = 0, n = 0
                                             else
                                                 timer = DWELL
                             ps = max(0, SKIP - n_new), pt = max(0, THROTTLE - n_new)

n_new is the new step count, so the levels of a cluster that moves to idle
are zero. A cluster therefore holds SKIP and THROTTLE for max(HOLD, 1) cycles
after the last event in force, then lowers both by one every max(DWELL, 1)
cycles and is idle once both reach zero.

The emergency rule then forms the new level registers. In a cycle with EM
set neither level falls by any means (a step-down, a disable or a register
write).

.. code-block:: text

   PS' = PS if (EM and ps < PS) else ps
   PT' = PT if (EM and pt < PT) else pt

PS' and PT' are ``pre_skip_o`` and ``pre_throttle_o``. Note that a cluster can
be idle with nonzero levels while EM holds them, and that its levels fall to
zero in the first cycle without EM.

Latency
-------

An event register set in cycle t (with ENABLE set) gives a skip ratio of at
least PS' and a throttle of at least PT' on the outputs in cycle t+1. A hint
in the input flops in cycle t that makes an event is therefore answered on
``skip_ratio_o`` and ``throttle_o`` in cycle t+3, three edges from input flop
to output flop. The unit carries this as an assertion.

Emergency load
--------------

On an emergency flag of cluster c in cycle t, pmc_drp loads its droop level
with at least the pre-skip ratio PS of cycle t (``pre_skip_in_force_o[c]``),
as given in section `Emergency and hold`_. The architecture's merged ratio in
force is taken as the pre-skip in force, because the merged ratio includes
the fallback ratio and would change the released behaviour of a cluster
whose divider handshake failed.

Event counters
--------------

Each cluster counts its events in force in a 32-bit counter that saturates at
2^32 - 1 and is read as DDT_EVENTS[c]. An event in force in cycle t increments
the count at the end of cycle t, so the new count is visible from cycle t+1.
A pulse on ``clear_i[c]`` in cycle A (the completion cycle of a DDT_CLEAR
write with bit c set) restarts the count, and an event in force in the same
cycle counts after the clear.

.. code-block:: text

   count' = (1 if event in force else 0)     if clear_i[c]
          = min(2^32 - 1, count + 1)         else if event in force
          = count                            otherwise

Same-cycle cases
----------------

The outcome wherever two actions meet on one cluster in the same cycle t is
given below. "Droop" is the response of pmc_drp, and cycle A is the
completion cycle of a register write.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - an event in force and a droop emergency flag
     - both act, the predictor enters hold with SKIP and THROTTLE, the droop
       response loads its level from the PS of cycle t, before the event,
       and the outputs take the larger of each pair
   * - an event in force in hold or release
     - hold restarts with timer HOLD and n = 0, and the levels return to SKIP
       and THROTTLE
   * - a dwell expiry in release and EM
     - the step waits, every register keeps its value, and the step is taken
       in the first cycle without EM
   * - a droop step-down (pmc_drp) and EM
     - neither the droop level nor PS and PT fall, and the merged outputs do
       not fall
   * - a write of DDT_RESPONSE or DDT_TIMING in cycle A during release
     - the step of cycle A uses the old values and the new ones apply from
       cycle A+1, so a lower SKIP or THROTTLE lowers the level at once unless
       EM is set, a running timer keeps its count and the new DWELL is taken
       at the next reload
   * - a write of DDT_DETECT in cycle A
     - the compare of cycle A uses the old WINDOW, RISE and LEVEL, and the
       new ones from cycle A+1
   * - a clear of cluster c and an event in force of cluster c in cycle A
     - the count is 1 in cycle A+1
   * - ENABLE written to zero in cycle A during hold or release
     - from cycle A+1 the state is idle, timer and n are zero, and the levels
       fall to zero in the first cycle without EM
   * - ENABLE written to one in cycle A
     - the first event register that can be set is that of cycle A+2, from
       the sum and delay line of cycle A+1, which already hold the recent
       hints

Reset
-----

While reset is asserted every register of the unit is zero, the states are
idle and ``pre_skip_o``, ``pre_throttle_o`` and ``pre_skip_in_force_o`` are
zero, so the skip ratios and throttles are exactly those of the droop
response. The same holds after reset with every ENABLE at zero, or with every
hint at zero (a rise never reaches RISE >= 1), whether or not a divider
handshake has failed.

Predictor checks
----------------

The rules above run as assertions in every simulation. Each rule that a proof
of the unit needs is also written as a single-expression clocked assertion on
the next values, which the formal build keeps, and the concurrent forms are
left out of it. The single-expression assertions of the unit are proved
unbounded with SymbiYosys (k-induction of depth 4) on one cluster of eight
cores, with WINDOW and RISE assumed in their ranges because the register block
refuses other values. The assertions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Assertion
     - Form
     - Rule
   * - ``ThreeEdges``
     - concurrent
     - an event in force in cycle t (hints in the input flops in cycle t-2)
       gives PS >= SKIP and PT >= THROTTLE of cycle t in cycle t+1
   * - ``EventLevels``
     - single
     - with an event in force, PS' >= SKIP and PT' >= THROTTLE
   * - ``MergeCoversPreSkip``, ``MergeCoversPreThrottle``, ``PredictOneEdge``
     - single, concurrent
     - pmc_drp registers at least PS' and PT' on its outputs on the same
       edge
   * - ``PreSkipInForce``, ``PreThrottleInForce``
     - single
     - ``pmc_top`` outputs are at least PS and PT of their cluster in every
       cycle
   * - ``LevelsHoldInEmergency``, ``NoFallInEmergency``
     - single, concurrent
     - with EM set, PS and PT do not fall
   * - ``HoldLevels``, ``HoldAtLeastProgrammed``
     - single, concurrent
     - in hold, PS and PT are at least the SKIP and THROTTLE of the cycle
       before
   * - ``LevelCoversRatio``
     - single
     - in pmc_drp, an emergency flag loads a level of at least the pre-skip
       PS in force
   * - ``ThrottleHoldsOnCompare``, ``ThrottleHoldsInEmergency``
     - single, concurrent
     - in pmc_drp, with EM set no core's throttle falls, whatever PT' and
       the droop settings do
   * - ``EasedOnlyOnStep``, ``EasedRisesOnStep``
     - single
     - in pmc_drp, the eased count rises only at a dwell expiry in release
       with EM and the droop emergency flag low
   * - ``IdleQuiet``, ``HoldStepZero``, ``QuietWhenDisabled``
     - single
     - in idle the timer and n are zero, in hold n is zero, and with ENABLE
       clear and EM low both next levels are zero
   * - ``SumOfHints``, ``SumInRange``
     - concurrent, single
     - the sum register holds the sum of the input flops of the cycle
       before, at most 120
   * - ``CountsEvents``, ``ClearCountsAfter``
     - concurrent
     - the event count rules of section `Event counters`_
   * - ``WindowInRange``
     - single
     - WINDOW is 1 to 8 and RISE is 1 to 120 in every cycle

The rows of pmc_drp are proved unbounded (``abc pdr``) by the path job of
the predictor proof, which joins pmc_cpm, pmc_ddt and pmc_drp at one cluster
with free hints, codes and settings. Its disabled and tied jobs compare the
skip ratio, throttles and busy with a separate droop state machine, written
from sections `Release staircase`_ and `Throttle`_ with the eased count and
the held throttle, while every ENABLE or every hint is zero.
