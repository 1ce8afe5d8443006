Di/dt plant bench
=================

The bench closes ``pmc_top`` on a power-delivery plant of the eight clusters.
Cores drive their issue-rate hints, the plant turns the issue that the
controller lets through into rail voltage, and the voltage drives every
monitor code, so the droop path and the di/dt predictor act on the same rail.
The capping loop stays disabled. Registers are written over APB from cocotb,
and the plant measures the figures in SystemVerilog.

Plant
-----

Each cluster is fed from a shared package node through a series resistance
and inductance into its own die capacitance, and its load current is drawn
from that capacitance. The package node is fed from the regulator the same
way. Both stages are integrated in 32 semi-implicit Euler steps per
controller cycle. The cluster stage keeps its impedance and quality factor
when the resonance is changed, so only the timing moves. The parameters are
listed below, and the element values are derived in the parameter block of
the plant model.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Cluster stage
     - Package stage
   * - Resonance period
     - 20 cycles (50 ns), 10 and 40 in the sweep
     - 150 cycles
   * - Characteristic impedance
     - 3 mOhm
     - 0.1 mOhm
   * - Quality factor
     - 3
     - 1.5
   * - L, C, R at the default
     - 23.9 pH, 2.65 uF, 1.00 mOhm
     - 5.97 pH, 597 uF, 66.7 uOhm

The regulator holds 0.80 V. An idle cluster draws 6 A and every issue slot
draws 0.2 A, so a cluster at full issue (120 slots) draws 30 A.

Issue
-----

The wanted issue of core k in cycle t is its hint pin in cycle t - 4, the
lead that the predictor specification assumes. The issue let through in
cycle t is

.. code-block:: text

    issue = wanted x (8 - throttle_o[k]) / 8 x (16 - skip_ratio_o[c]) / 16

with the outputs of cycle t. The throttle scales the issue and does not
round it, so the issue is exact in 1/128 slot. The slots withheld in a cycle
are the wanted issue less the issue let through.

Monitors and settings
---------------------

The code of monitor m in cluster c is 160 + 1000 x (V - 0.80 V) plus a fixed
spread of ((5 m) mod 7) - 3 codes, rounded and clamped to 0 to 255, driven on
``mon_code_i`` in the cycle after the voltage is reached. The offsets stay at
zero. The thresholds below are written to every CPM_THRESHOLD. The droop
response and predictor registers keep the reset values of the register
header, and the test checks them. The only exception is the limit cycle run
with the old release, which writes DRP_THROTTLE_STEP to 0.

.. list-table::
   :header-rows: 1

   * - Threshold
     - Code
     - Voltage at zero spread
   * - Warning
     - 100
     - -60 mV
   * - Emergency
     - 90
     - -70 mV

A cluster at full issue settles at -35 mV, or -46 mV when all eight are at
full issue, so the thresholds are met only in a transient.

Runs
----

Each run resets the controller and the plant, programs the registers, waits
300 cycles at the idle hint and then steps the hints of the chosen clusters
from 0 to 15 in one cycle. The figures are taken over the 1,024 cycles that
follow, over the stepped clusters.

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - Deepest droop
     - lowest rail voltage below 0.80 V, in mV, and the lowest monitor code
   * - Cycles at or below emergency
     - cycles in which any monitor is at or below the emergency code
   * - Slots withheld
     - wanted issue less the issue let through, summed over cycles and cores
   * - Crossings per 10,000 cycles
     - cycles in which the lowest code of a cluster reaches the emergency code
       after a cycle above it, counted after the first such cycle of the
       cluster, for the worst stepped cluster
   * - Largest one-cycle rise
     - largest increase of the issue let through by one cluster from one
       cycle to the next, in slots, from the first crossing of that cluster

Every run also checks the following against the specification:

* DDT_EVENTS of every cluster equals the count that the predictor rules give
  for the hint sequence (WINDOW events for a step that qualifies, else zero).
* With prediction on, the throttle and skip ratio in force in the first
  cycle of the rise are at least THROTTLE and SKIP.
* The lowest code in CPM_CLUSTER_MIN equals the lowest code the plant drove.
* Skip ratios and throttles are zero at the idle point before the step.

``make test`` runs the one cluster step with prediction off and on and a
short limit cycle check (``test_didt_short.py``). ``make didt`` runs both
steps, the sweeps of the hint step (0 to 3, 4, 8 and 12) and of the
resonance (10 and 40 cycles), and the full limit cycle check. A step fails
unless prediction lowers the deepest droop, and a sweep point fails if
prediction deepens it. `build/venv/bin/python dv/loops/didt/didt_tune.py`
prints the predictor settings table of section 7.

Limit cycle
-----------

All eight clusters are stepped to full issue with prediction off and held
there, once with DRP_THROTTLE_STEP at 0 (the release of versions 1.0 and
1.1) and once at its reset value of 1. The runs and the bound are given
below. Crossings after settling are counted from the given number of cycles
after the first crossing of each cluster.

.. list-table::
   :header-rows: 1

   * - Run
     - Window after the step
     - Settling
     - Bound after settling
   * - ``make didt``
     - 12,500 cycles
     - 2,000 cycles
     - 1 crossing per 10,000 cycles per cluster
   * - ``make test``
     - 6,000 cycles
     - 1,000 cycles
     - 1 crossing per 10,000 cycles per cluster

The check fails if the run at the reset value exceeds the bound. It also
fails if the run with DRP_THROTTLE_STEP at 0 stays within it, because the
bench would then not see the known limit cycle of the old release.

LDO plant
---------

The LDO bench (``dv/tests/env/ldo_plant.py``) feeds each of the 64 cores from its
cluster rail through its own digital LDO and closes ``pmc_top`` on it through
``ldo_legs_o``, ``ldo_vref_o`` and ``ldo_cmp_i``. The rail of a cluster is the
regulator's VID less the droop of the cluster stage of the rail plant above,
and the rail plant draws the sum of the eight core currents. The legs are
conductances from the rail into the core capacitance, and the core load is a
conductance that draws the core's current at its own supply and clock. With
both as conductances one cycle at a held rail and leg count is an exact
exponential step. The parameters are listed below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Leg conductance
     - 1/255 of the full conductance, which passes the full-load current at
       20 mV drop (0.735 S)
   * - Core capacitance
     - 20 nF
   * - Core load at the reference point
     - 0.75 A idle and 0.2 A per issue slot, 3.75 A at 15 slots
   * - Load scaling
     - in proportion to the core supply and the applied divider
   * - Comparators
     - reference less 20 mV and 5 mV, plus 5 mV and 20 mV

The reference point of a cluster is the table VID and divider of the entry
that the tests run at, so the full conductance drops 20 mV at full load
there. The comparators are sampled at the end of every cycle and driven on
``ldo_cmp_i`` for the edge that ends it, and bit i is 1 when the supply is
above comparator i. The monitors of core k (2k and 2k+1) read that core's own
supply in the margin model, with a critical VID a per-core spread below the
cluster's. The tests rank the cores of a cluster 3/4 of a step apart, core 0
the weakest.

The time constant of a core, C over the sum of the leg and load
conductances, is below 1 ns for every count above FLOOR, so the supply is
close to its static value within each cycle. The loop therefore walks the
count down from 255 and stops at the first code in the band, and the supply
of a regulating core rests near the top of the near band. An idle core
regulates above FLOOR (32) up to u = 7, and a core at full load needs u of at
least 4 to stay out of dropout.

Load step bound
~~~~~~~~~~~~~~~

An idle-to-full step of a regulating core meets the idle count n0 in the
cycle of the step and the next, because a comparator code takes two edges
from the pin to the legs. With the supply settled within the cycle the
deepest point is the static supply at n0 legs and full load on the lowest
rail of those cycles, and the undershoot bound is

.. code-block:: text

   U = V_ref - V_rail,min x n0 g / (n0 g + G_full)

with g the leg conductance and G_full the full-load conductance. From there
the count rises by COARSE per cycle while the supply is more than 20 mV
below the reference and by one per cycle between 20 and 5 mV below, which
bounds the cycles until the core is back in the band. An emergency of the
core's monitors puts it at 255 legs sooner. The bound at 0.95 V and the
reset COARSE of 4 is given below, with the plant run on its own.

.. list-table::
   :header-rows: 1

   * - u
     - Idle count
     - Bound
     - Undershoot
     - Cycles to the band, bound
   * - 5
     - 48
     - 70.6 mV
     - 70.6 mV
     - 70, 74
   * - 7
     - 32
     - 101.5 mV
     - 101.4 mV
     - 47, 51
   * - 9
     - 32
     - 91.5 mV
     - 91.4 mV
     - 30, 34

The fast loop can add only one leg per cycle inside the far threshold, so
it follows a rail droop of tens of cycles poorly. A 15 mV raised-cosine droop
of the rail lowers a core at u = 5 by 13.3 mV over 40 cycles and by 9.8 mV
over 200 cycles, against 14.9 mV for a bypassed core.

LDO loop tests
~~~~~~~~~~~~~~

``dv/tests/test_top_ldo_loop.py`` runs the tests below on ``pmc_top`` with
the LDO plant, and checks in every cycle the rules of pmc_ldo that its ports
show (count steps against the codes driven two edges before, the emergency to
255 legs, bypass at 255, the floor, the ramp, the reference against R_low and
u, and the transfer flag) as well as every check of the trimming bench.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``band_and_load_step``
     - cluster 0 idle at VTR_LIMIT 0, LDO LIMIT 7, then one core from idle
       to full issue
     - every u within one step of the margin model, every regulating core in
       the near band for 2,048 cycles, no dropout, the undershoot within U
       and the core back in the band or at 255 legs within the bound
   * - ``rail_droop_within_headroom``
     - as above with core 1 masked, then a 200-cycle rail droop 5 mV less
       than the smallest headroom
     - every regulating core falls less than the bypassed core
   * - ``converge_and_transfer``
     - cluster 0 idle at VTR_LIMIT 31 with the reset VTR targets, LDO LIMIT
       15
     - t and every u within one step of the margin model, core 0 in bypass,
       LDO_TRANSFERS and VTR_LOWERED equal to t, and LDO_LOWERED less
       LDO_RAISED equal to the sum of the u plus eight per transfer
   * - ``power_ldo_off_and_on``
     - cluster 0 with the same records in every interval, LDO control off
       and then converged
     - PWE_POWER equal to the estimator model's value both times

The figures of these tests on the merged design are given below.

.. list-table::
   :header-rows: 1

   * - Test
     - Figures
   * - ``band_and_load_step``
     - u of 3, 5, 7, 3, 6, 7, 5 and 6 on cores 0 to 7, each as predicted;
       every core in the band in 2,047 of 2,047 cycles, 4.0 to 4.9 mV above
       its reference; no dropout. Core 5 (u 7, idle count 32) falls 102.6 mV
       below its reference against a bound of 107.0 mV on a lowest rail of
       0.9435 V, and its emergency puts it at 255 legs 2 cycles after the
       step
   * - ``rail_droop_within_headroom``
     - a 10.0 mV droop (the smallest headroom is 15 mV) lowers the
       regulating cores by 9.13 to 9.82 mV and the bypassed core by 9.88 mV
   * - ``converge_and_transfer``
     - t 5 as predicted, core 0 in bypass, u of 4, 7, 2, 5, 7, 4 and 5 on
       cores 1 to 7, each as predicted; LDO_LOWERED 74, LDO_TRANSFERS 5,
       VTR_LOWERED 5, no raise or back-off
   * - ``power_ldo_off_and_on``
     - 33.6206 W with every core bypassed and 32.6911 W with the cores
       regulating, ratio 0.9724, both equal to the model

A regulating supply rests near the top of the band, so a rail droop moves
the count only once it has taken the supply more than 5 mV below the
reference. A droop that stays within the headroom is therefore met mostly
by the small loss of the legs' share of the supply, and the regulating core
falls less than a bypassed core by tenths of a millivolt, not by the depth
of the droop.

Target 3 with LDO control
~~~~~~~~~~~~~~~~~~~~~~~~~

The target 3 bench through ``pmc_top`` (``dv/loops/top``) carries the same
regulator in SystemVerilog (``pmc_loop_ldo.sv``) for its LDO run set (runs
``ldo_held_<percent>`` and ``ldo_tenfold``). There the load conductance of a
core is its activity times the energy per core cycle at one volt squared
times the core clock let through, the full conductance passes the top
entry's full-load current at 20 mV, and the rail is the regulator model's
VID without droop. Each monitor reads its own core's supply, the true power
charges each core at the rail times its own supply, and a core's leakage is
taken at its own mean supply and scaled by the rail over the core voltage.
The runs add, on every cluster, LDO control with LIMIT 6, the trim band of
68 to 76, COARSE 4, RAMP 8, FLOOR 8 and HOLDOFF 4 to the trimmed set, and the
cores of a cluster are ranked 3/4 of a step of margin apart. The other run
sets keep the cores on the rail, with the monitor codes and true power of
before.

The figures of the LDO run set on the merged design are given below, PL1
settled error and PL2 overshoot in % of the limit on the block's estimate
and, in parentheses, on the true power.

.. list-table::
   :header-rows: 1

   * - Run
     - PL1 settled error
     - PL2 overshoot
     - Entries
     - Result
   * - held 5 %
     - -0.51 (-0.33)
     - 1.72 (2.61), the burst from idle
     - adjacent
     - fails, true PL2 above 2 %
   * - held 10 %
     - -0.51 (-0.53)
     - 1.63 (2.04), the burst from idle
     - adjacent
     - fails, true PL2 above 2 %
   * - held 25 %
     - -0.53 (-0.63)
     - 0.34 (0.37)
     - adjacent
     - met
   * - held 50 %
     - -0.55 (-0.74)
     - 0.32 (0.30)
     - adjacent
     - met
   * - held 75 %
     - -0.59 (-0.87)
     - 0.02 (-0.15)
     - adjacent
     - met
   * - held 100 %
     - -0.68 (-0.99)
     - 0.02 (-0.26)
     - adjacent
     - met
   * - tenfold 250 W to 25 W and back
     - -0.05 and -0.49 (true -0.68)
     - 0.01 (0.22)
     - domain 4 at entries 4, 5 and 6 after the step down
     - fails, entries not adjacent

In every held run the vtr trims of the weakest cores match the trimmed set
within a step, and the other cores regulate with u of up to 6. A burst from
idle meets cores at or near FLOOR and takes their supply far below the
reference until the emergency puts them at 255 legs, so every cluster reads a
lowest code of 0 and the droop response runs for 195 cycles in each held run.
The estimate charges a core at its core sample for the whole interval, so in
an interval in which cores leave regulation it falls short of the true power,
which at 5 % and 10 % is what lifts the true PL2 overshoot of the burst to
2.61 % and 2.04 %.

Figures
-------

The figures of ``make didt`` on the current design are given below, at the
reset values of the predictor.

.. list-table::
   :header-rows: 1

   * - Step
     - Resonance
     - Off: droop, code
     - Off: cycles, slots
     - On: droop, code
     - On: cycles, slots
   * - One cluster
     - 20
     - 86.5 mV, 71
     - 4, 11,700
     - 47.8 mV, 109
     - 0, 3,300
   * - All eight
     - 20
     - 86.8 mV, 70
     - 4, 93,600
     - 52.9 mV, 104
     - 0, 26,400
   * - One cluster
     - 10
     - 86.4 mV, 71
     - 3, 11,610
     - 47.8 mV, 109
     - 0, 3,300
   * - All eight
     - 10
     - 86.5 mV, 70
     - 3, 92,880
     - 54.2 mV, 103
     - 0, 26,400
   * - One cluster
     - 40
     - 81.0 mV, 76
     - 6, 11,906
     - 48.0 mV, 109
     - 0, 3,300
   * - All eight
     - 40
     - 81.6 mV, 75
     - 6, 95,246
     - 53.8 mV, 103
     - 0, 26,400

The hint step sweep of one cluster is given below.

.. list-table::
   :header-rows: 1

   * - Hint step
     - Off: droop, cycles, slots
     - On: droop, cycles, slots
   * - 0 to 3
     - 24.6 mV, 0, 0
     - 24.6 mV, 0, 0
   * - 0 to 4
     - 29.8 mV, 0, 0
     - 19.5 mV, 0, 880
   * - 0 to 8
     - 50.4 mV, 0, 0
     - 29.8 mV, 0, 1,760
   * - 0 to 12
     - 71.0 mV, 3, 9,312
     - 40.1 mV, 0, 2,640

A step to 3 slots per core sums to 24, below LEVEL, so no event is raised.

The limit cycle runs of ``make didt`` are given below.

.. list-table::
   :header-rows: 1

   * - DRP_THROTTLE_STEP
     - Crossings per 10,000 cycles after the first droop
     - After settling
     - Largest one-cycle rise (slots)
     - Cycles at or below emergency, slots withheld
   * - 0
     - 49.6
     - 50.5
     - 63.75
     - 128, 7,825,162
   * - 1 (reset)
     - 0.0
     - 0.0
     - 17.81
     - 4, 93,600

With DRP_THROTTLE_STEP at 0 the droop response does not settle. It leaves
the emergency throttle in force down the whole skip staircase and drops it
together with the last skip step, so the issue jumps from 56.25 to 120 slots
per cluster in one cycle. On top of the package droop that jump crosses the
emergency threshold again, about every 200 cycles. At the reset value the
throttle eases over the first four steps, the largest jump is from 72.19 to
90 slots (the last throttle step, from throttle 1 and skip 5 to throttle 0
and skip 4), and no cluster crosses emergency after the first droop. The
short run of ``make test`` gives 50.1 and 0.0 crossings per 10,000 cycles
after settling.

Predictor settings
------------------

The reset values lower the deepest droop in every step. The table below gives
the other settings tried, with prediction on (droop in mV, cycles at or
below emergency, slots withheld).

.. list-table::
   :header-rows: 1

   * - Settings
     - One cluster
     - All eight
   * - Reset values
     - 47.8, 0, 3,300
     - 52.9, 0, 26,400
   * - WINDOW 1
     - 47.8, 0, 3,120
     - 54.1, 0, 24,960
   * - WINDOW 8
     - 47.8, 0, 3,540
     - 52.1, 0, 28,320
   * - RISE 8 to 48, LEVEL 16 to 64
     - 47.8, 0, 3,300
     - 52.9, 0, 26,400
   * - THROTTLE 2
     - 67.1, 2, 11,760
     - 67.4, 2, 94,080
   * - THROTTLE 6
     - 39.8, 0, 5,670
     - 53.1, 0, 45,360
   * - THROTTLE 7
     - 39.5, 0, 7,035
     - 53.7, 0, 56,280
   * - SKIP 4
     - 42.2, 0, 4,200
     - 53.4, 0, 33,600
   * - SKIP 8
     - 36.9, 0, 5,985
     - 51.6, 0, 47,880
   * - HOLD 8
     - 47.8, 0, 1,860
     - 57.0, 0, 15,128
   * - HOLD 64
     - 47.8, 0, 5,220
     - 49.8, 0, 41,760
   * - HOLD 128
     - 47.8, 0, 9,060
     - 51.6, 0, 72,480
   * - DWELL 2
     - 58.5, 0, 2,441
     - 68.5, 2, 111,739
   * - DWELL 4
     - 47.8, 0, 2,700
     - 54.2, 0, 21,600
   * - DWELL 32
     - 47.8, 0, 6,900
     - 51.7, 0, 55,200
   * - SKIP 8, HOLD 64
     - 36.8, 0, 8,865
     - 51.6, 0, 70,920
   * - SKIP 4, HOLD 64
     - 41.9, 0, 6,600
     - 51.6, 0, 52,800

A single step of one cluster is met by the first pre-throttle level, so
THROTTLE and SKIP set its droop. With all eight stepped the deepest point
comes at the end of the release, on top of the package droop, so HOLD and
DWELL set it. The tests use the reset values.
