Droop response (pmc_drp)
========================

The unit turns the monitor flags of section `Critical-path monitors
(pmc_cpm)`_ into a clock-skip ratio per cluster and an issue throttle per
core. Each cluster has its own state machine with three states (idle, hold and
release), a hold timer and a staircase release, and no logic is shared between
clusters. The skip ratio removes n of every 16 clocks of the cluster, from 0
to 15. The pre-skip and pre-throttle levels of the di/dt predictor are merged
into both outputs on the same edge (section `Merge with the predictor`_).

Ports
-----

The unit's ports are listed below. All settings come from the droop response
registers (DRP_LEVEL to DRP_THROTTLE_STEP) through ``cfg_i`` and are used in the
cycle in which they are presented, without a copy.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - ``cfg_drp_t``
     - emergency level, hold, release step, dwell, escalation step,
       throttle levels, throttle release step, fallback ratio
   * - ``emergency_i``, ``warning_i``
     - in
     - 128 each
     - registered flags per monitor from pmc_cpm
   * - ``emergency_now_i``
     - in
     - 8
     - same-cycle emergency per cluster from pmc_cpm
   * - ``div_failed_i``
     - in
     - 8
     - divider handshake of the cluster has failed (from pmc_seq, held until
       software clears the error)
   * - ``pre_skip_i``
     - in
     - 8 x U4
     - next pre-skip ratio PS' per cluster from pmc_ddt
   * - ``pre_throttle_i``
     - in
     - 8 x U3
     - next pre-throttle level PT' per cluster from pmc_ddt
   * - ``pre_skip_in_force_i``
     - in
     - 8 x U4
     - pre-skip ratio PS in force per cluster from pmc_ddt, for the
       emergency load
   * - ``skip_ratio_o``
     - out
     - 8 x U4
     - skip ratio per cluster, from flops
   * - ``throttle_o``
     - out
     - 64 x U3
     - issue throttle per core, from flops
   * - ``busy_o``
     - out
     - 8
     - cluster not idle, to pmc_seq
   * - ``status_o``
     - out
     - 49
     - state and skip ratio per cluster, droop event pulse, in the layout
       of ``drp_status_t``

Response parameters
-------------------

The unit takes the same two size parameters as the monitor unit (section
`Monitor parameters`_), ``NumClusters`` (default 8) and
``MonitorsPerCluster`` (default 16). Every array and port width follows from
them, with one throttle per two monitors. The widths above are those of the
defaults.

State per cluster
-----------------

Each cluster c keeps the registers below. All reset to zero, and the state
resets to idle.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Register
     - Width
     - Meaning
   * - ``state``
     - 2
     - idle (0), hold (1) or release (2), as ``droop_state_e``
   * - ``level``
     - 4
     - droop level set by the state machine
   * - ``peak``
     - 4
     - level before any step-down of the current droop
   * - ``timer``
     - 16
     - hold or dwell time left, in cycles
   * - ``eased``
     - 3
     - throttle levels released since the last emergency, saturating at 7
   * - ``skip``
     - 4
     - merged skip ratio, drives ``skip_ratio_o[c]``
   * - ``throttle``
     - 8 x 3
     - merged throttle per core, drives ``throttle_o``

In cycle t the unit forms two inputs per cluster: ``E``, the OR of
``emergency_i`` over the cluster's sixteen monitors, and ``N``, which is
``emergency_now_i[c]``. E reflects the input flops of cycle t-1 and N those of
cycle t. Every register is updated on the edge that ends cycle t from the
values of cycle t, so its new value is seen in cycle t+1.

Emergency and hold
------------------

An emergency flag (E high) moves the cluster to hold from any state. The
level becomes at least the emergency level and at least the predictor's
pre-skip ratio PS in force in cycle t (``pre_skip_in_force_i[c]``, the value
that DDT_LEVEL reads), the peak takes the new level and the hold timer
restarts.

.. code-block:: text

   base  = min(15, peak + ESCALATE)   if state == release
         = level                      otherwise (0 in idle)
   level = max(base, LEVEL, PS)
   peak  = level
   eased = 0
   timer = HOLD
   state = hold

LEVEL, HOLD and ESCALATE are ``cfg_i.emergency_level``, ``cfg_i.hold`` and
``cfg_i.escalate_step`` (DRP_LEVEL, DRP_HOLD and DRP_ESCALATE). A second
emergency in hold only restarts the timer, because the level already is at
least LEVEL. An emergency during release is escalation: the new level is the
peak of the droop (the level it had before any step-down) plus the
escalation step, saturating at 15, and never below LEVEL. Loading PS means
that a droop that arrives during a pre-skip is answered from the pre-skip
that failed to prevent it, so the skip ratio does not fall when the
predictor releases, and a later escalation builds on it. The fallback ratio
of section `Skip ratio and fallback`_ is never loaded into the level. With
FALLBACK at 6 in force and LEVEL at 3, for example, a droop loads 3, and the
skip ratio falls to 3 when the divider error is cleared during the hold. With
PS at zero the load is that of release 1.0.

In hold with no emergency the timer counts down. In the first cycle in which
the timer is 0 or 1 the hold expires, the state becomes release and the timer
takes DWELL (``cfg_i.dwell``, DRP_DWELL). The level does not change at hold
expiry. A cluster therefore stays in hold for max(HOLD, 1) cycles after the
last cycle with an emergency flag.

.. code-block:: text

   hold, E low:   if timer <= 1   state = release, timer = DWELL
                  else            timer = timer - 1

Release staircase
-----------------

In release with no emergency the timer counts down the dwell. In a cycle in
which the timer is 0 or 1 the dwell expires. The level then steps down by
STEP (``cfg_i.release_step``, DRP_RELEASE), saturating at 0, and the
cluster's throttle is eased by TSTEP more levels (``cfg_i.throttle_step``,
DRP_THROTTLE_STEP), saturating at 7. Both steps are blocked in any cycle in
which N is high. A blocked step leaves every register unchanged and is taken
in the first cycle in which N is low (by then E is high, because N leads E by
one cycle, so the cluster escalates instead). The cluster returns to idle at
the step that leaves the level at 0 and the eased count at or above the
emergency throttle, which is the droop throttle of section `Throttle`_ at 0.
With TSTEP at 0 in the cycle of the step it returns to idle at the step that
leaves the level at 0, whatever the eased count.

.. code-block:: text

   release, E low:  if timer > 1       timer = timer - 1
                    else if N          no change (blocked)
                    else               level = max(0, level - STEP)
                                       eased = min(7, eased + TSTEP)
                                       if level == 0 and (TSTEP == 0 or eased >= ETHROTTLE)
                                                       state = idle, peak = 0, eased = 0, timer = 0
                                       else            timer = DWELL

The staircase takes one step every max(DWELL, 1) cycles. With the reset
settings (LEVEL 8, STEP 1, DWELL 16, an emergency throttle of 4 and TSTEP 1)
the throttle eases from 4 to 0 over the first four steps while the skip ratio
falls from 8 to 4, and the skip ratio reaches 0 four steps later. A STEP of 0
keeps the cluster in release at its level until the next emergency, while
the throttle still eases. A TSTEP of 0 keeps the emergency throttle through
the whole staircase and drops it to zero with the last step of the skip
ratio, which is the release of versions 1.0 and 1.1 (section `Release of the
throttle`_). An idle cluster with no emergency keeps level, peak, eased and
timer at zero.

Skip ratio and fallback
-----------------------

The skip ratio follows the new level, raised to the fallback ratio FALLBACK
(``cfg_i.fallback``, DRP_FALLBACK) while ``div_failed_i[c]`` is high in cycle
t, and raised again to the next pre-skip ratio PS' of the cluster. In a cycle
in which N is high the ratio never decreases. The level never falls while N
is high and PS' never falls while N is high, so this last rule matters in the
cycle after ``div_failed_i`` falls.

.. code-block:: text

   candidate = max(level_new, FALLBACK if div_failed_i[c] else 0)
   merged    = max(candidate, PS')
   skip      = skip if (N and merged < skip) else merged

The results are the following two rules, which hold for every cluster and
every mix of simultaneous droops:

* A code at or below the emergency threshold in the input flop in cycle t
  (``emergency_now_o`` high) gives a skip ratio of at least the emergency
  level presented in cycle t+1 on ``skip_ratio_o`` in cycle t+2. This is two
  edges from input flop to output flop, one inside the three cycles allowed.
* The skip ratio in cycle t+1 is never below that of cycle t when any
  monitor of the cluster is at or below emergency at its input flop in cycle
  t.

Throttle
--------

The throttle of core k in cluster c = k / 8 is registered on the same edge
as the skip ratio. It depends on the new state and eased count of the
cluster and on the warning flags of the core's two monitors in cycle t. The
droop throttle of the cluster is the emergency throttle less the levels
already eased, and a core whose monitors cross the warning threshold gets at
least the warning throttle in every state.

.. code-block:: text

   droop       = max(0, ETHROTTLE - eased)   if new state != idle
               = 0                           otherwise
   throttle[k] = max(droop, WTHROTTLE if warning_i[2k] or warning_i[2k+1] else 0)

ETHROTTLE and WTHROTTLE are ``cfg_i.emergency_throttle`` and
``cfg_i.warning_throttle`` (DRP_THROTTLE bits [2:0] and [6:4]). In hold the
eased count is zero, so every core of the cluster gets the emergency
throttle. In release the droop throttle falls by TSTEP at each step of the
staircase, and a warning during release keeps at least the warning throttle
on the cores that see it. An emergency during release loads the eased count
with zero, so the throttle returns to the emergency throttle with the
escalation.

The throttle driven on ``throttle_o[k]`` is the larger of that value and the
next pre-throttle level PT' of the cluster, held in a cycle in which N is
high, as the skip ratio is.

.. code-block:: text

   merged[k]     = max(throttle[k], PT')
   throttle_o[k] = throttle_o[k] if (N and merged[k] < throttle_o[k]) else merged[k]

So the throttle of a core in cycle t+1 is never below that of cycle t when
any monitor of its cluster is at or below emergency at its input flop in
cycle t, whatever is written to DRP_THROTTLE or DRP_THROTTLE_STEP in that
cycle, and the eased count rises only at an unblocked step of the staircase.

Release of the throttle
-----------------------

Versions 1.0 and 1.1 held the emergency throttle through the whole skip
staircase and dropped every core of the cluster from it to zero in the cycle
of the last skip step. On the rail plant of the di/dt plant bench, with all eight clusters stepped to full issue and prediction off,
issue then rose from 56 to 120 slots per cluster in one cycle, which is
itself a current step, and every cluster crossed emergency again about every
200 cycles under steady full load. The release of the droop response
therefore eases the throttle down the staircase as well, and the reset value
of DRP_THROTTLE_STEP is 1. The old release is kept as DRP_THROTTLE_STEP = 0.
With TSTEP above 0 the cluster stays in release until its droop throttle has
reached zero. Two further rules changed with it, and apply for every TSTEP, 0
included: a warned core keeps at least the warning throttle in hold and
release (before, the emergency throttle applied even where it was the lower
of the two), and a core's throttle is held in a cycle in which N is high
(before, a write of a lower emergency throttle or a warning flag that fell in
such a cycle lowered it).

Busy and status
---------------

``busy_o[c]`` is high while the state of cluster c is hold or release. It
follows the droop state machine alone, because a pre-throttle is not a droop. While
it is high the sequencer starts no frequency raise and no voltage decrease
for that cluster's domain, and a handshake already in flight completes. Skip ratios take effect at once and have no
handshake, so a droop during a voltage ramp or a frequency change in flight
is handled by the skip ratio alone.

``status_o`` gives the droop state and the merged skip ratio of each cluster
(DRP_STATUS and DRP_SKIP[c]) as the registers hold them in that cycle, and
``droop_event``,
a one-cycle pulse in the first cycle in which any cluster is in hold after
being idle. It sets the DROOP interrupt. Several clusters leaving idle in the
same cycle give one pulse.

Merge with the predictor
------------------------

The predictor (section `Di/dt predictor (pmc_ddt)`_) hands the next values of
its levels, PS' and PT', to this unit, which merges them in the logic that
feeds its output flops as given above. The droop state machine is unchanged
except for the emergency load, which also takes the pre-skip in force PS
(section `Emergency and hold`_). The path from the predictor's event register
to the output flops is one edge, so an event register set in cycle t gives
``skip_ratio_o[c]`` >= PS' and ``throttle_o[k]`` >= PT' in cycle t+1, which
the assertion ``PredictOneEdge`` checks. PS comes from a flop, so the droop
path keeps its two edges.

The rules of the previous sections hold for every PS' and PT', because
the merge only raises the candidate and the holds of the ratio and the
throttle under N act on the merged values. With every PS', PT' and PS at zero
the outputs are those of the droop state machine alone, with or without a
failed divider handshake.

Reset
-----

While reset is asserted every cluster is idle and every skip ratio, throttle,
busy bit and status output is zero. A flag presented in cycle 0 is acted on
like any other.

Droop path proof
----------------

The two rules of section `Skip ratio and fallback`_ are proved with
SymbiYosys in one job over the whole path, from the monitor input flops of
pmc_cpm to the skip ratio flop of pmc_drp. The job builds both units at a
reduced size of one cluster with two monitors (``NumClusters`` = 1 and
``MonitorsPerCluster`` = 2, section `Response parameters`_) and wires them as
the top level does. The harness forms its own crossing from the ports, from
the codes, the thresholds and the offset writes of the table bus, with the
saturating compare of section `Input flops and calibration`_, and checks the
two rules against that crossing. The predictor levels PS', PT' and PS are
free and independent inputs of this harness, so the rules are proved for
every pre-skip and pre-throttle. The full-size response job ties them to
zero, because free levels make its cycles take about three times as long.
The proof is unbounded (``abc pdr``) and ends in about two to three minutes.

The throttle rule of section `Throttle`_ is proved by the same two jobs.
Across a cycle in which the crossing of a cluster is set, the throttle of
each of its cores does not fall (``ThrottleNeverFalls``). The eased count of
the cluster rises only across a cycle in release in which the dwell expires
with neither the crossing nor the flag E set (``EasedOnlyOnStep``). The path
harness takes E as its own crossing of the cycle before, and reads the eased
count, state and timer from the cluster instance, because they have no port.
The response job checks the same two properties against ``emergency_now_i``
and the flags (``throttle_never_falls`` and ``eased_only_on_step``). The
response job is bounded to 24 cycles from reset. Its settings are free, and a
hold or dwell of one cycle takes a cluster from idle through hold, several
release steps and an escalation back to idle well inside that bound, while
each further cycle of the bound adds about a minute to the job at full size.
The four jobs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 20 22 44

   * - Job
     - Design
     - Kind
     - Property
   * - path
     - pmc_cpm and pmc_drp, one cluster of two monitors
     - unbounded, property-directed reachability
     - the two rules and the throttle rule, with the crossing formed from
       the ports
   * - compare
     - raw threshold helpers
     - exhaustive, every code, offset and threshold
     - ``code <= raw`` (with "never") equals ``cal <= E``
   * - monitors
     - pmc_cpm at full size
     - unbounded, k-induction of depth 2
     - ``raw[m]`` equals the raw threshold of the current offset and
       threshold in every cycle
   * - response
     - pmc_drp at full size, predictor levels at zero
     - bounded, 24 cycles from reset
     - the two rules and the throttle rule, with ``emergency_now_i``
       standing for the crossing

The path job replaces the argument that joined the other three. Every
cluster is its own copy of the same logic, and every monitor of a cluster
enters the response through the same OR, so the reduced size has the logic of
the full one per cluster and per monitor. The step from one cluster of two
monitors to the full size rests on that replication and is not itself
proved, so the three full-size jobs are kept. The same rules run as
concurrent assertions (``DroopPathTwoEdges``, ``SkipHoldsInEmergency``,
``NowLeadsFlags``, ``FastCompareExact`` and ``ThrottleHoldsInEmergency``) in
every simulation.

Each cluster also states the throttle rule on its next values, in the
single-expression form that the formal builds keep, so every job that
contains pmc_drp proves it. The assertions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``ThrottleHoldsOnCompare``
     - while N is set, the next throttle of no core is below its current one
   * - ``EasedRisesOnStep``
     - the next eased count is above the current one only in release, at a
       dwell expiry with N and E low
   * - ``IdleEasedZero``, ``HoldEasedZero``
     - the eased count is zero in idle and in hold
   * - ``MergeCoversOwnThrottle``
     - the next throttle of a core is at least the droop throttle, and at
       least WTHROTTLE when the core is warned
