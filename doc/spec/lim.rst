Limiter (pmc_lim)
=================

The limiter turns the package power, the domain currents and the hottest
predicted temperature into one package budget. It keeps two exponentially
weighted averages of package power, the long-window PL1 average and the
short-window PL2 average, and computes the current of the last interval. On
each control tick four PI loops (PL1, PL2, current and thermal) each propose a
budget, and a min-select picks the package budget and a reason code. The PL2
loop acts on a forecast of its own average over the estimate's dead time, and
both power loops bind at their limit when their measurement first crosses it
from below, so the budget is already cut when the average arrives. The
regulator alert clamps the budget at once and starts a budget pass of its own.
Every budget the unit requests is at least the effective minimum, so it always
covers the committed floors of the allocator.

Cycle t below is a cycle of ``clk_i``. A value "in cycle t" is the value held
by a flop between the rising edge that starts cycle t and the rising edge that
ends it. Cycle e is the cycle in which ``estimate_i.valid`` is high. In the
formulas, ``>>`` is a logical right shift that drops the bits shifted out,
``>>>`` is an arithmetic right shift (rounding toward minus infinity), and
sat16(x) is min(x, 65535). All arithmetic is exact at the widths given, so
nothing wraps.

Ports
-----

The unit's ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 8 16 56

   * - Port
     - Dir
     - Type
     - Description
   * - ``enable_i``
     - in
     - 1
     - global enable (CTRL.ENABLE)
   * - ``cfg_i``
     - in
     - ``cfg_lim_t``
     - limits, levels, alphas and gains (LIM_PL1 to LIM_THERMAL_KI)
   * - ``estimate_i``
     - in
     - ``estimate_t``
     - estimator result, ``valid`` for one cycle per interval, other fields
       held until the next ``valid``
   * - ``thermal_i``
     - in
     - ``thermal_t``
     - ``hottest`` is the hottest predicted domain temperature, S9.3
   * - ``alert_i``
     - in
     - 1
     - regulator alert pin, asynchronous, active high
   * - ``floor_sum_i``
     - in
     - U13.7
     - sum of the allocator's committed floors (``floor_sum_o`` of pmc_bud)
   * - ``vid_falling_i``
     - in
     - 9
     - one bit per domain, high while a VID decrease requested by the
       sequencer is in flight and not yet acknowledged
   * - ``ceiling_i``
     - in
     - U9.7
     - PL1 ceiling C_in of the socket (``ceiling_o`` of pmc_sbx)
   * - ``ceiling_active_i``
     - in
     - 1
     - the ceiling is in use, high while the socket count strap is above
       one (``active_o`` of pmc_sbx)
   * - ``budget_o``
     - out
     - ``budget_req_t``
     - budget pass request toward pmc_bud
   * - ``status_o``
     - out
     - ``lim_status_t``
     - reason, floor bind, alert level, averages, current, events

The fields of ``budget_o`` are listed below. All of them come from flops.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Format
     - Meaning
   * - ``start``
     - 1
     - one-cycle pulse that starts a budget pass
   * - ``alert``
     - 1
     - the pass is an alert pass (section `Regulator alert`_)
   * - ``budget``
     - U9.7 W
     - requested package budget, held until the next ``start``
   * - ``reason``
     - ``reason_e``
     - reason of the requested budget, held until the next ``start``

Processing of an estimate
-------------------------

While ``enable_i`` is high, every ``estimate_i.valid`` starts one run of the
pipeline below. The unit samples ``cfg_i``, ``estimate_i.package_power``,
``estimate_i.tick``, ``thermal_i.hottest`` and the PL1 limit P1 (section
`PL1 limit in force`_) in cycle e, and forms the hold
flag of the current loop (section `PI loops`_) from ``vid_falling_i`` of
cycle e. Every later step
of that run uses the sampled copies, except the issue step, which uses
``cfg_i.alert_level``, ``cfg_i.min_budget`` and ``floor_sum_i`` of the cycle
before it. ``estimate_i.power`` and ``estimate_i.vinv`` are read in cycles e
to e+8 and must be held, as the estimator does. The averages and the current
are updated on every estimate. The PI loops, the min-select and a budget pass
follow only when ``estimate_i.tick`` was high.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Cycle
   * - PL1 and PL2 averages updated (accumulators)
     - e+6
   * - ``status_o.pl1_average``, ``pl2_average``
     - e+7
   * - loop averages and PL2 forecast input registered
     - e+7
   * - PL2 forecast
     - e+11
   * - ``status_o.current``, loop errors formed
     - e+12
   * - integrator step (section `PI loops`_)
     - e+16
   * - min-select
     - e+18
   * - issue step
     - e+19
   * - ``budget_o.start`` of a tick pass, with ``status_o`` budget, reason
       and floor bind
     - e+20
   * - integrators hold the tracked value
     - e+21

Estimates are at least 256 cycles apart, so two runs never overlap.

PL1 limit in force
------------------

The PL1 loop works to the PL1 limit P1, which the unit forms in cycle e:

.. code-block:: text

   P1 = min(LIM_PL1, ceiling_i)    if ceiling_active_i is high
        LIM_PL1                    otherwise

The ceiling is the socket's share of the board power from the exchange
(section `Socket budget exchange (pmc_sbx)`_). While the socket count strap
is one, ``ceiling_active_i`` is low and P1 is LIM_PL1 exactly, so the loops
behave as in a part without the exchange. With a count above one the ceiling
applies whether the exchange is enabled or not. A change of the ceiling
takes effect from the next estimate, like a write of LIM_PL1. The PL2,
current and thermal loops, the alert clamp and the budget bounds do not use
the ceiling.

Averages
--------

Each average is a 64-bit unsigned accumulator A in U16.48 W. The input is
x = ``package_power`` x 2^8, also U16.48. With the alpha register as frac
(16 bits) and shift (5 bits), one update is:

.. code-block:: text

   d    = |x - A|                                   64 bits
   q    = (d * frac) >> (16 + shift)                d * frac is 80 bits
   r    = 1 if (d * frac) mod 2^(16 + shift) != 0, else 0
   step = q + r
   A'   = A + step   if x >= A
          A - step   if x <  A

The step rounds away from A, toward the input, so any nonzero difference
moves the average by at least one LSB (2^-48 W) while frac is nonzero. The
step never exceeds d, so A' lies between A and x and the accumulator cannot
overflow. PL1 uses LIM_PL1_ALPHA and PL2 uses LIM_PL2_ALPHA. The alpha of a
window of W seconds at an interval of N cycles is about N / (400 MHz x W).
The 21 bits of alpha cover 2^-47 to almost 1, so every window from 1 µs to
60 s is reachable at every N from 256 to 65,536. The published average is
avg = sat16(A >> 41), in U9.7 W.

The loops use a finer copy of each average and of the latest package power,
both U9.17 W in 26 bits, registered in cycle e+7 (the same cycle as the
published averages):

.. code-block:: text

   sat26(v) = min(v, 2^26 - 1)
   af1      = sat26(A1 >> 31)                       PL1 accumulator of e+6
   af2      = sat26(A2 >> 31)                       PL2 accumulator of e+6
   xf       = sat26(package_power >> 23)            sampled in cycle e

PL2 forecast
------------

The PL2 loop regulates F, the PL2 average that the plant will reach if the
latest interval's power holds for D more intervals. D is the LEAD field of
LIM_PL2_ALPHA (4 bits) and should be set to the number of intervals between
the end of a measured interval and the first interval that runs under the
budget computed from it. With the PL2 alpha as frac and shift, the weight is
k = D x frac / 2^(16 + shift), the first-order value of 1 - (1 - alpha)^D:

.. code-block:: text

   kq   = D * frac                                  20 bits
   d    = xf - af2                                  27 bits signed
   F    = xf                                        if kq >= 2^(16 + shift)
          af2 + ((kq * d) >>> (16 + shift))         otherwise

kq * d is exact (47 bits signed). The first case caps k at one, so F always
lies between af2 and xf and fits in 26 bits unsigned. With D = 0 the loop
acts on the average alone (F = af2).

F drives the integrator and the bind rule of the PL2 loop, while its
proportional term acts on af2 (section `Loop errors`_) and never raises the
budget while F is above the limit. One interval's power thus moves the PL2
proposal by kp x alpha times its own deviation at once and by ki x k through
the integrator, both small against one. A proportional term on F would answer
it with kp x k, which is 0.75 at the recommended settings.
With a plant dead time of an odd number of intervals, interval power that
alternates by 20 % then drives the budget between the minimum and 1.6 times
the limit every interval.

Current
-------

The current of the interval is the sum over the nine domains of power times
1/V, from a truncated copy of each domain's power:

.. code-block:: text

   p[d]    = power[d] >> 24                          U12.16, 28 bits
   sum     = sum over d of p[d] * vinv[d]            U18.30, 48 bits
   current = sat16(sum >> 24)                        U10.6 A

Loop errors
-----------

On a tick each loop forms a signed error in cycle e+12, positive while its
measurement is below its limit, and a proportional error, which is the same
except in the PL2 loop. The averages, the forecast and the current
are those of the same estimate, and the temperature is ``thermal_i.hottest``
as sampled in cycle e. Each error is scaled by a fixed power of two, so a
gain of one means 1024 W per W in the power loops, 8 W per ampere in the
current loop and 8 W per degree Celsius in the thermal loop. Every error fits
in 28 signed bits.

.. list-table::
   :header-rows: 1
   :widths: 12 36 26 26

   * - Loop
     - Error err (signed)
     - Proportional error perr (signed)
     - Unit of one error LSB
   * - PL1
     - P1 x 2^10 - af1
     - err
     - 2^-17 W
   * - PL2
     - LIM_PL2 x 2^10 - F
     - LIM_PL2 x 2^10 - af2, or 0 if that is positive and err is negative
     - 2^-17 W
   * - Current
     - (LIM_CURRENT - current) x 2^4
     - err
     - 2^-10 A
   * - Thermal
     - (LIM_TEMP - ``thermal_i.hottest``) x 2^7, both S9.3
     - err
     - 2^-10 degC

PI loops
--------

Each loop keeps an integrator I, a 32-bit unsigned value in U9.23 W (the
budget format with 16 more fraction bits). Below, a value "in fine units" has
that LSB. The clamp bounds of a tick are

.. code-block:: text

   emin = max(min_budget, sat16(floor_sum_i))        U9.7, floor_sum_i of cycle e+12
   hi   = max(max_budget, emin)
   lo_f = emin x 2^16,  hi_f = hi x 2^16             fine units

and clamp(v) = max(lo_f, min(v, hi_f)). For a gain register with fraction
frac and shift s, gain(err) = (frac x err) >>> s, a signed value in fine
units (frac is unsigned, the product is exact in 45 bits). Each loop then
computes, with I as stored before the tick,

.. code-block:: text

   bind = err < 0 and I >= hi_f                      PL1 and PL2 only
   p    = gain_kp(err)                               if bind
          gain_kp(perr)                              otherwise
   hold = err < 0 and the hold flag of the run       current loop only
   I1   = clamp(L x 2^16)                            if bind
          clamp(I)                                   if hold
          clamp(I + gain_ki(err))                    otherwise
   u    = clamp(p + I1)                              proposed budget, fine

where L is P1 for the PL1 loop and LIM_PL2 for the PL2 loop, as sampled
in cycle e. I1 is formed in cycle e+16 and u in cycle e+17. The sums are
signed and wide enough not to wrap. Integrator clamping stops windup at both
bounds, so a tenfold limit step in one write moves u by at most the clamp
range and never overflows.

A power loop whose integrator sits at the upper bound is open, which is the
state after enable and after any period with the measurement below the limit.
The bind rule starts such a loop from its limit on the first tick at which its
measurement (the forecast for PL2) is above the limit. On that tick p acts on
err, so the budget is cut below the limit at once, and afterwards the
negative p and the integrator take it further down while the forecast still
exceeds the limit. A
loop already regulating has its integrator below hi_f and is never rebound,
so the rule does not ratchet the budget at an activity below the one the
nominal powers assume.

The hold flag is set when any bit of ``vid_falling_i`` is high in cycle e
and the current loop gave the result of the last issue step of a tick run,
that is, sel was the current loop and m < max_budget x 2^16 in that step.
Every issue step of a tick run sets this condition, including one whose pass
is an alert pass because an alert edge falls in the same cycle (section
`Regulator alert`_), since that pass publishes the run's result and the
integrators track it. An alert pass started by an edge alone leaves the
condition unchanged. The condition holds whatever reason the pass published,
so a cut that the current loop started stays held when an alert or the
floors take over the reason. Reset and a low ``enable_i`` clear it.
While a VID decrease is in flight, the current estimate shows only part of
the cut, so the current loop then stops integrating downward and acts
through p alone. Integration upward and tracking are not affected.

Min-select and reason
---------------------

The tick result is the smallest u of the four loops. On a tie the loop with
the higher reason code is selected (thermal, then current, PL2, PL1). Let m
be that smallest u and ``sel`` the selected loop (cycle e+18). The issue
step (cycle e+19) then forms the budget, in fine units, from ``cfg_i`` and
``floor_sum_i`` of cycle e+18:

.. code-block:: text

   emin_now = max(cfg_i.min_budget, sat16(floor_sum_i))
   aeff     = max(cfg_i.alert_level, emin_now)
   b        = min(m, aeff x 2^16)   if the synchronized alert is high
              m                     otherwise
   b        = max(b, emin_now x 2^16)
   budget   = b >> 16                                U9.7

The reason code is chosen by fixed priority, highest code first, so a tie
between two causes goes to the higher code:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reason
     - Condition, first match
   * - 6 floor
     - b = emin_now x 2^16 and sat16(floor_sum_i) > cfg_i.min_budget
   * - 5 alert
     - the synchronized alert is high and aeff x 2^16 <= m
   * - ``sel``
     - m < max_budget x 2^16 (max_budget as sampled in cycle e)
   * - 0 none
     - otherwise

``status_o.floor_bind`` is the first condition of the table, held until the
next pass.

Tracking
--------

In cycle e+20 every loop stores its integrator, which holds the new value
from cycle e+21:

.. code-block:: text

   I = min(I1, b - p)   if err < 0
       I1               otherwise

A loop whose measurement is above its limit is pulled down to the issued
budget, so when it becomes the binding loop the budget changes without a
jump. A loop at or below its own limit is never pulled down by another loop's
budget. Tracking follows the bind and hold rules, so a bound loop is tracked
from I1 = clamp(L x 2^16). It integrates its own error up to hi, and the
minimum of the four proposals still moves smoothly when the binding limit
changes. The value b - p is at least b because p is not positive when err
is negative.

Regulator alert
---------------

``alert_i`` passes a two-flop synchronizer (pmc_sync). A rising edge of the
synchronized level starts an alert pass in the next cycle, with

.. code-block:: text

   budget = max(min(last, aeff), emin_now)           U9.7

where last is the budget of the previous pass, or ``cfg_i.max_budget`` of
cycle 0 below if no pass has started since reset or since ``enable_i`` was
last low. aeff and emin_now are formed as in the issue step, from ``cfg_i``
and ``floor_sum_i`` of cycle 0 below. Its reason is floor if
budget = emin_now and sat16(floor_sum_i) > cfg_i.min_budget, else alert if
aeff <= last, else the previous reason. While the synchronized alert stays
high, every tick result is clamped to aeff as shown above. An alert pass
started by an edge alone does not touch the integrators.

If vr_alert_i is first high at rising edge 0 of ``clk_i``, the synchronized
level is high from cycle 1, and ``budget_o.start`` with ``budget_o.alert`` is
high in cycle 2. With pmc_bud's timing this gives the following latency from
the pin to the grants at the top level.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event after the pin is sampled high at edge 0
     - Cycle
   * - synchronized alert high (``status_o.alert_active``)
     - 1
   * - ``budget_o.start`` (alert pass), ``status_o.alert_event``, and
       the new ``status_o`` budget, reason and floor bind (LIM_STATUS,
       LIM_BUDGET)
     - 2
   * - ``grant_drop_o``, new budget with every grant at its floor
     - 3
   * - ``grant_valid_o``, new grants, unless a start in cycles 3 to 101
       aborts the pass
     - 102

The status fields of a pass (budget, reason and floor bind) change in the
cycle of its ``budget_o.start``, for alert passes and tick passes alike, and
hold until the next start. An alert pass that starts while the allocator
still runs a tick pass (section `Pass`_) replaces it, and its budget already
includes the tick result through last.
The next tick pass in turn aborts a running alert pass, so no pass is still
running when the next tick pass starts. A tick pass that is not replaced
publishes within 48 + 20 + 100 = 168 cycles of its interval boundary.

An alert edge and a tick issue in the same cycle start one pass only, and
it is an alert pass. Its budget, reason and floor bind are those of the issue
step, with the budget clamped to aeff because the synchronized alert is high,
and tracking and the hold condition of the current loop (section `PI loops`_)
follow that issue step as after any tick pass. ``budget_o.alert`` is
high, so the allocator drops every grant to its floor in the next cycle, from
the lower of this budget and the budget in force. ``status_o.alert_event``
pulses as for any edge.

Status
------

The status fields are listed below. All of them come from flops.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``reason``
     - reason of the last pass (LIM_STATUS)
   * - ``floor_bind``
     - the floor condition of the last pass
   * - ``alert_active``
     - synchronized alert level
   * - ``budget``
     - budget of the last pass (LIM_BUDGET)
   * - ``pl1_average``, ``pl2_average``
     - avg of each accumulator, one cycle after it changes
   * - ``current``
     - current of the last estimate
   * - ``alert_event``
     - one-cycle pulse in the cycle after the first cycle of the synchronized
       alert's high level, also while ``enable_i`` is low
   * - ``floor_event``
     - one-cycle pulse in the first cycle of a pass that sets ``floor_bind``
       while it was clear

Enable and reset
----------------

Reset clears the accumulators, the last budget, the reason, the status and
the synchronizer, and sets every integrator to 2^32 - 1, so the loops start
open and the power loops bind on the first tick at which their measurement
exceeds the limit. While ``enable_i`` is low the accumulators are held at
zero, every integrator is loaded with ``cfg_i.max_budget`` x 2^16 each cycle,
no estimate is processed and no pass is requested, a run already in progress
is dropped, and the next alert pass starts from the maximum budget. Limit, level, alpha
and gain registers are written directly. A write takes effect at the next
estimate, and the alert level and minimum also at the next alert pass.

Loop settings
-------------

The recommended settings are listed below, and every alpha and gain register
resets to them. At N = 256 and T = 1 they meet target 3 against the
testbench's activity and thermal plants, with a PL2 window of 1,024
intervals and a PL1 window of 4,096. At the reset interval (N = 400, T = 1)
the same codes give windows of 1.02 ms and 4.1 ms, because alpha and the
gains act per interval. The limits reset to 500 W and 1,000 A, so the loops
stay open until software lowers a limit. A shorter PL2 window leaves less
room for the power that is already in flight when a burst starts, so other
windows need their own gains.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Register
     - Value
     - Meaning
   * - LIM_PL1_ALPHA
     - 0x000B8000
     - alpha 2^-12
   * - LIM_PL2_ALPHA
     - 0x00698000
     - alpha 2^-10, D = 3
   * - LIM_PL1_KP
     - 0x00004000
     - 256 W per W
   * - LIM_PL1_KI
     - 0x00098000
     - 1 W per W and tick
   * - LIM_PL2_KP
     - 0x00004000
     - 256 W per W, on af2
   * - LIM_PL2_KI
     - 0x00058000
     - 16 W per W and tick, on F
   * - LIM_CURRENT_KP
     - 0x00058000
     - 0.125 W per A
   * - LIM_CURRENT_KI
     - 0x00068000
     - 0.0625 W per A and tick
   * - LIM_THERMAL_KP
     - 0x00028000
     - 1 W per degC
   * - LIM_THERMAL_KI
     - 0x00068000
     - 0.0625 W per degC and tick

The current gains keep the loop stable for a plant dead time of up to four
intervals at 0.45 V, where one watt draws 2.2 A.

Checks
------

The following concurrent assertions run in every simulation:

* every ``budget_o.start`` carries a budget at least emin_now of its issue
  step;
* ``budget_o.budget`` changes only with ``budget_o.start``;
* no estimate arrives while a run is in progress;
* in the select step every proposal u lies within the clamp bounds of its
  tick;
* a forecast lies between the PL2 loop average and the latest power;
* the sampled P1 is never above the sampled LIM_PL1, and equals it on every
  estimate with ``ceiling_active_i`` low;
* tracking never raises an integrator, and a tracked integrator is not
  below the issued budget.
