Critical-path monitors (pmc_cpm)
================================

The unit captures the 128 timing-margin monitor codes, calibrates them and
compares them with the warning and emergency thresholds of their cluster. It
feeds the droop response unit (section `Droop response (pmc_drp)`_) with one
emergency and one warning flag per monitor and with a same-cycle emergency
signal per cluster, and it keeps the minimum calibrated code per core and per
cluster for software. Monitor m belongs to core m / 2 and to cluster m / 16.

Cycle t below is a cycle of ``clk_i``. A value "in cycle t" is the value held
by a flop between the rising edge that starts cycle t and the rising edge that
ends it.

Ports
-----

The unit's ports are listed below. ``cfg_i`` and the table bus come from the
register block.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Type
     - Description
   * - ``mon_code_i``
     - in
     - 128 x U8
     - monitor codes, captured every cycle
   * - ``cfg_i``
     - in
     - 8 x ``cpm_threshold_t``
     - warning and emergency threshold per cluster (CPM_THRESHOLD), in the
       layout of ``cfg_cpm_t``
   * - ``table_i``, ``table_o``
     - in, out
     - table bus
     - offset table access (MON_OFFSET)
   * - ``min_clear_i``
     - in
     - 1
     - one-cycle pulse from a write of CPM_MIN_CLEAR
   * - ``emergency_o``
     - out
     - 128
     - registered emergency flag per monitor
   * - ``warning_o``
     - out
     - 128
     - registered warning flag per monitor
   * - ``emergency_now_o``
     - out
     - 8
     - emergency of any input-flop code of the cluster, same cycle
   * - ``core_emergency_now_o``
     - out
     - 64
     - emergency of either input-flop code of the core, same cycle
   * - ``status_o``
     - out
     - 144 x U8
     - live and lowest minima per core and per cluster, in the layout of
       ``cpm_status_t``

Monitor parameters
------------------

The unit is sized by the two parameters below, whose defaults give the chip.
Every array of the unit and every port width above follows from them, with
two monitors per core, so a core count per cluster of ``MonitorsPerCluster``
/ 2. That count must be a power of two. The widths above are those of the
defaults. The droop path proof builds the unit with one cluster of two
monitors (section `Droop path proof`_).

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Parameter
     - Default
     - Meaning
   * - ``NumClusters``
     - 8
     - clusters, each with its own thresholds
   * - ``MonitorsPerCluster``
     - 16
     - monitors per cluster

Input flops and calibration
---------------------------

Every cycle each code is captured in its input flop. In cycle t the input flop
``code[m]`` holds the value of ``mon_code_i[m]`` at the rising edge that ended
cycle t-1. The input flops reset to 255, so in cycle 0 every code reads 255
(full margin) and no droop is seen at reset release.

The unit keeps a copy of the thresholds, ``thr[c]``, that follows ``cfg_i``
one cycle late. In cycle t it holds the value of ``cfg_i.threshold[c]`` in
cycle t-1, and it resets to zero. A write to CPM_THRESHOLD[c] therefore
applies to the codes one cycle after the register block presents the new
value.

The calibrated code of monitor m in cycle t is computed from the input flop
and the monitor's offset ``offset[m]`` (S8) as follows. The sum is formed
without overflow and then clamped to the U8 range.

.. code-block:: text

   cal[m]       = min(255, max(0, code[m] + offset[m]))
   emergency[m] = cal[m] <= thr[m / 16].emergency
   warning[m]   = cal[m] <= thr[m / 16].warning

A code exactly at a threshold crosses it. The flags are registered, so
``emergency_o[m]`` and ``warning_o[m]`` in cycle t+1 are ``emergency[m]`` and
``warning[m]`` of cycle t. Both reset to zero. Note that with an emergency
threshold of 255 every monitor of the cluster is always in emergency, and that
the warning and emergency thresholds are independent (a warning threshold
below the emergency threshold is allowed).

Same-cycle emergency
--------------------

``emergency_now_o[c]`` in cycle t is the OR of ``emergency[m]`` of cycle t
over the sixteen monitors of cluster c. It is taken straight from the input
flops, so it leads the registered flags by exactly one cycle:
``emergency_now_o[c]`` in cycle t equals the OR of ``emergency_o`` of the
cluster in cycle t+1. The droop response unit uses it to block a step-down in
the same cycle (section `Release staircase`_).

``core_emergency_now_o[k]`` in cycle t is the OR of ``emergency[2k]`` and
``emergency[2k+1]`` of cycle t, taken from the same compares, so the OR of
the eight core signals of a cluster equals ``emergency_now_o`` of the
cluster. The LDO control unit uses it to switch every leg of the core on
(section `Fast loop`_).

To keep the adder out of this path, the unit holds a raw threshold per
monitor, ``raw[m]``, and compares the input flop with it directly. The raw
threshold is the largest code that crosses the emergency threshold, or
"never" when no code does.

.. code-block:: text

   E = thr[m / 16].emergency
   if E == 255              raw[m] = 255 (every code crosses)
   else if E - offset[m] < 0 raw[m] = never
   else                     raw[m] = min(255, E - offset[m])

   emergency[m] = (raw[m] != never) and (code[m] <= raw[m])

The clamped sum is monotonic in the code, so this compare equals the
saturating compare of the previous section for every code, offset and
threshold. ``raw[m]`` is registered from the next values of ``offset[m]`` and
``thr[m / 16]``, so it changes on the same edge as they do and the two
compares agree in every cycle, including the cycles around a threshold or
offset write. The equality is checked by an assertion in every simulation and
proved for every cycle (section `Droop path proof`_).

Offset table
------------

The 128 offsets are flops that reset to zero. Software reaches them as
MON_OFFSET[m] over the internal table bus, where the word address is the
monitor index and the data is bits [7:0] (S8). A read returns the offset in
bits [7:0] and zero in bits [31:8]. An address of 128 or more is answered
like any other, its write is ignored and its read returns zero.

A request is taken in the first cycle v in which ``table_i.valid`` is high and
``table_o.ready`` is low. ``table_o.ready`` is then high for exactly one
cycle, cycle v+1, with the read data. A write takes effect in cycle v+1, so
every compare from cycle v+1 on uses the new offset and the raw threshold
that matches it. The unit ignores ``table_i`` in the cycle in which ready is
high, so the register block may drop the request in that cycle or hold it
one cycle longer. A request presented in the cycle after the ready cycle is
a new request. The answer never waits, so a table access to this unit takes
two cycles of the table bus.

The answer bound of the offset table bus is one cycle: a request whose first
cycle is v is answered in cycle v+1, for reads and writes alike. The unit
carries this bound as an assertion.

Minima
------

The minima run in their own pipeline behind the flags and never delay the
droop path. The calibrated code of cycle t is registered in cycle t+1. The
live minimum of core k is the smaller calibrated code of its two monitors,
and the live minimum of cluster c is the smallest of its eight core minima.

.. code-block:: text

   core_live[k]     (cycle t+2) = min(cal[2k], cal[2k+1])        of cycle t
   cluster_live[c]  (cycle t+3) = min(core_live[8c .. 8c+7])     of cycle t+2

Each lowest-since-cleared minimum is registered on the same edge as its live
minimum. A pulse on ``min_clear_i`` in cycle w restarts every lowest minimum,
core and cluster, with the live value written on the same edge.

.. code-block:: text

   lowest (cycle u+1) = live (cycle u+1)                    if min_clear_i in cycle u
                      = min(lowest (cycle u), live (cycle u+1))  otherwise

The registered calibrated codes and all four minima reset to 255, and the
input flops read 255 in cycle 0, so the first monitor code that reaches the
minima is the one captured at the edge that ends cycle 0. It shows in the
core minima from cycle 3 and in the cluster minima from cycle 4, and before
that every minimum reads 255. The minima appear on ``status_o`` and are read
as CPM_CORE_MIN[k] and CPM_CLUSTER_MIN[c] (live minimum in bits [7:0], lowest
in bits [15:8]).

Reset
-----

While reset is asserted the input flops, the registered calibrated codes and
the minima hold 255, the offsets, thresholds, flags and the table answer are
zero, and ``emergency_now_o`` and ``core_emergency_now_o`` are low. The unit
accepts a table request in cycle 0.
