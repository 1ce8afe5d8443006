Power estimator (pmc_pwe)
=========================

The unit runs the interval timer and the time base of the whole block. It
turns every accepted telemetry record into a core energy with eight 16x16 MAC
lanes and a coefficient RAM, keeps the core energies by interval parity, and
one interval later sums them per domain in the domain pass. The pass scales
each cluster's energy by the V squared of the interval, adds leakage from an
8x8 table over temperature and VID, converts energy to power with the
reciprocal of the interval's own length and publishes a power and an energy
per domain and the package power.

Cycle t below is a cycle of ``clk_i``, counted as in the telemetry section.
Every product and sum below is formed exactly, without overflow, unless a
rounding, truncation or saturation is written. ``>>`` is a logical right
shift of a non-negative integer, and ``round(x / 2^s)`` means
``(x + 2^(s-1)) >> s`` (round half up).

Ports
-----

The unit's ports are listed below. ``cfg_i``, the commits, the leakage table
and the table bus come from the register block.

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Type
     - Description
   * - ``enable_i``
     - in
     - 1
     - CTRL.ENABLE, gates ``estimate_o.valid``
   * - ``cfg_i``
     - in
     - ``cfg_pwe_t``
     - PWE_INTERVAL, PWE_TICK, PWE_THERMAL, PWE_UNCORE_DYN, PWE_LEAK_AXIS,
       PWE_LEAK_SCALE
   * - ``record_valid_i``, ``record_ready_o``
     - in, out
     - 1 each
     - record handshake from pmc_evt
   * - ``record_i``
     - in
     - ``record_t``
     - accepted record
   * - ``oppoint_i``
     - in
     - 9 x ``oppoint_t``
     - rail range per domain from pmc_seq, both ends with VID, V squared
       and 1/V
   * - ``ldo_core_i``
     - in
     - 64 x ``ldo_core_t``
     - regulating flag of the current cycle and charged supply of the cycle
       before per core from pmc_ldo, from flops (``vid`` is not used)
   * - ``thermal_i``
     - in
     - ``thermal_t``
     - hottest filtered temperature per domain (``temp``)
   * - ``leak_table_i``
     - in
     - ``leak_table_t``
     - leakage table shadow
   * - ``leak_commit_i``, ``leak_commit_o``
     - in, out
     - 1, ``commit_rsp_t``
     - leakage commit pending, answer
   * - ``coef_commit_i``, ``coef_commit_o``
     - in, out
     - 8, 8 x ``commit_rsp_t``
     - coefficient commit pending per cluster, answer
   * - ``table_i``, ``table_o``
     - in, out
     - table bus
     - coefficient table access (COEF)
   * - ``timebase_o``
     - out
     - ``timebase_t``
     - boundary, tick and thermal strobes and interval number
   * - ``estimate_o``
     - out
     - ``estimate_t``
     - published power, energy and 1/V per domain and package power
   * - ``status_o``
     - out
     - ``pwe_status_t``
     - N in force, last interval summed, valid flags

Constants
---------

The unit uses the constants below. The clock is 400 MHz exactly.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Name
     - Value
     - Meaning
   * - RecipNumerator
     - 819,200,000,000
     - 400e6 x 2^11, numerator of the reciprocal
   * - PeriodConst
     - 11,258,999
     - round(2^52 / 400e6), the clock period in units of 2^-52 s
   * - VsqUnknown
     - 47,186
     - V squared of 1.2 V, U1.15
   * - VidUnknown
     - 150
     - VID of 1.2 V
   * - VinvUnknown
     - 36,409
     - 1/V of 0.45 V, U2.14

Interval timer
--------------

The timer counts the cycles of the interval in force, of length N. The last
cycle of an interval is its boundary cycle, in which ``timebase_o.boundary``
is high (``interval_strobe_o`` at the top level). The timer reloads at the
end of the boundary cycle, so the next interval starts in the cycle after it
and lasts its own N cycles. After reset N = 400, and the first interval is
cycles 0 to 399, so its boundary cycle is cycle 399 with number 0. The
interval number counts up modulo 256.

``timebase_o.number`` is zero after reset. From the boundary cycle of
interval n on it holds n, until the next boundary cycle. ``timebase_o.tick``
and ``timebase_o.thermal`` are high only in boundary cycles.

Every decision about the next interval is taken in the cycle before a
boundary cycle, called the decision cycle (cycle b-1 for boundary cycle b).

The tick count TC and the thermal count HC reset to zero, and the tick length
T and thermal length H in force reset to 1. In the decision cycle the unit
reads T' = ``cfg_i.tick_len`` clamped to 1 to 256. If T' differs from T, T
takes T', the boundary is a tick and TC becomes zero. Otherwise the boundary
is a tick when TC = T - 1, and then TC becomes zero, else TC counts up by one.
The thermal flag follows the same rule with ``cfg_i.thermal_len``, H and HC.
With T = 1 every boundary is a tick.

The first boundary after reset is therefore always a tick and a thermal
boundary, whatever PWE_TICK and PWE_THERMAL hold. While T stays unchanged
the ticks then fall on every T-th boundary. If PWE_TICK is set to 4 by a
write that completes in cycle 397 or earlier, the ticks are the first, fifth
and ninth boundary after reset and so on, the first one being cycle 399.

A write of PWE_TICK that completes in cycle A is first seen by the decision
cycle A+1. If the new value T' differs from T, the first boundary b >= A+2
is a tick and the count restarts there, so the next ticks are the T'-th,
2T'-th and later boundaries after b. A write of the value already in force
changes nothing. PWE_THERMAL acts on H and HC in the same way.

Interval length and reciprocal
------------------------------

Every interval is converted with its own reciprocal and averaged with its own
factor

.. code-block:: text

   R(N) = floor(RecipNumerator / N)       32 bits, N in cycles
   Q(N) = floor(2^47 / N)                 40 bits

R(N) is 2^11 times the interval rate in Hz, and Q(N) turns a sum over the
interval into its mean (section `Operating point per interval`_). Both are
computed without a divide operator by a restoring divider that produces one
bit of each quotient per cycle. The divider holds the triple (NC, RC, QC)
that it computed last, and the timer holds the triple (N, R, Q) in force.
After reset NC = N = 400, RC = R = R(400) = 2,048,000,000 and
QC = Q = Q(400) = 351,843,720,888.

In any cycle w in which the divider is idle and N' = ``cfg_i.interval_len``
clamped to 256 to 65,536 differs from NC, the divider takes NC = N' and is
busy from cycle w+1 to cycle w+40. It is idle again from cycle w+41 with
RC = R(N') and QC = Q(N'). A change of ``cfg_i.interval_len`` while the
divider is busy is picked up in its first idle cycle.

In a decision cycle in which the divider is idle and NC differs from N, the
triple (NC, RC, QC) is adopted and is in force from the next interval on. A
new N presented in cycle w therefore applies to the first interval that starts
after a boundary cycle at or after cycle w+42, provided the divider was idle
in cycle w. For a write of PWE_INTERVAL that completes in cycle A, w = A+1.

``status_o.interval_len`` (PWE_STATUS bits [24:8]) is the N in force. In the
boundary cycle b that adopts a new N it still shows the old N, the length of
the interval that ends in b, and it shows the new N from cycle b+1, the first
cycle of the first interval of the new length.

Operating point per interval
----------------------------

Every interval is charged at the mean over its cycles of the rail range that
``oppoint_i`` shows. In every cycle of interval n, from its first cycle to its
boundary cycle inclusive, the unit takes for every domain d the sums of the
two ends of the range given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Sum
     - ``oppoint_i[d].known`` high
     - ``oppoint_i[d].known`` low
   * - v2
     - ``vsq_low`` + ``vsq_high``
     - 2 x VsqUnknown
   * - i2
     - ``vid_low`` + ``vid_high``
     - 2 x VidUnknown
   * - r2
     - ``vinv_low`` + ``vinv_high``
     - 2 x VinvUnknown

Over the N cycles of interval n the sums add up to

.. code-block:: text

   SV[d]   = sum of v2                        33 bits
   SI[d]   = sum of i2                        25 bits
   SR[d]   = sum of r2                        33 bits

and the values of the interval are, with the Q in force during interval n,

.. code-block:: text

   VSQ[d]  = (SV[d] * Q + 2^47) >> 48         U1.15
   VID[d]  = (SI[d] * Q + 2^47) >> 48         U8
   VINV[d] = (SR[d] * Q + 2^47) >> 48         U2.14

A rail that is settled at one point for the whole interval is charged at
exactly that point's values. With the value v at both ends in every cycle the
sum is S = 2Nv, and because Q is less than 1 below 2^47 / N, S * Q falls
short of v * 2^48 by less than 2Nv. That is below 2^47 (half an LSB)
because Nv < 2^46 for N <= 65,536 and v < 2^16. A rail in a move, with a request queued or waiting or after a
timeout until the range collapses, is charged at the midpoint of its range
for those cycles.

At the boundary cycle of interval n the unit stores N and R in force during
interval n in the slot of parity n mod 2. The pass for interval n reads that
slot and VSQ[d], VID[d] and VINV[d] of interval n, so every interval is
scaled with its own voltage values and its own reciprocal. The 27 products of
an interval are formed on one shared multiplier after the pass of the
interval before has started, and are ready long before the pass that uses
them.

Coefficient RAM
---------------

The 1,024 coefficients (U16, 2^-40 J per event at V squared of one) sit in
one 256 x 128 single-port RAM with two banks. The coefficient of event e of
core k (cluster c = k / 8, core j = k mod 8 in the cluster) is in row

.. code-block:: text

   row = {bank, c[2:0], j[2:0], e[3]}     8 bits
   bits [16 * e[2:0] + 15 : 16 * e[2:0]]

Every cluster has a bank bit A[c], which reset clears. Bank A[c] is the
active bank that the MAC lanes read, and bank 1 - A[c] is the shadow that
the table bus writes. The table bus reads the shadow too, except from a
commit's bank flip to its done answer (section `Coefficient table bus`_).
The RAM contents are not reset. Each cluster has a coefficient valid bit
CV[c], which reset clears, and a core energy is zero while CV of its cluster
is clear.

The RAM port serves the MAC lanes first. A record occupies the port in the
cycle in which it is taken and the next (below), and records are at least
three cycles apart, so at least one of any three consecutive cycles is free
of records. The table bus and the background copy share the free cycles. The
table bus wins a free cycle that both want, except when the copy lost the
port to the table bus in an earlier cycle and has not been served since, in
which case the copy wins. A copy access therefore waits behind at most one
table access, and is issued at the latest five cycles after the first cycle
in which it could be issued (two record cycles, one table access and two more
record cycles). A table access waits behind at most one copy access and is
issued at the latest four cycles after the first cycle in which it could be
issued (section `Coefficient table bus`_).

Core energy
-----------

A record of core k for interval u taken from pmc_evt in cycle s (the cycle of
``record_valid_i`` and ``record_ready_o`` high) uses the bank A[c] and the
valid bit CV[c] held in cycle s. ``record_ready_o`` is low during reset and
in the cycle after a record is taken, and high otherwise, so the unit takes
at most one record every two cycles, and never stalls a record that arrives
at least three cycles after the previous one. Its core energy is

.. code-block:: text

   E[k] = CV[c] ? sum over e = 0..15 of coef[16k + e] * delta[e] : 0

as a 32-bit value (it never overflows) in units of 2^-40 J at V squared of
one. Lane l multiplies event l in the first cycle and event l + 8 in the
second, and an adder tree adds the eight lanes. E[k] is written into the slot
of parity u mod 2 of core k at the end of cycle s+7 and marks that slot
fresh.

Per-core energy
---------------

Every core has two energy slots, one per interval parity, and a fresh bit per
slot. Reset clears the slots to zero and the fresh bits. Records of interval
n+1 arrive while interval n is being summed, and they go to the other slot,
so the sum of interval n never waits for ingest.

Records that pmc_evt accepts for interval m have their third beat in or
before the boundary cycle b that ends interval m+1, are taken by cycle b+1 and
are written by the end of cycle b+8. Records of interval m+1 are written at
the end of cycle b+9 at the earliest. The pass for m therefore starts in cycle
P = b+9. In cycle P, for every core k whose slot of parity m mod 2 is not
fresh, that slot takes the value of the other slot, which holds the energy
used for interval m-1. The energy of a stale core is therefore held at its
last value, and a core that has sent nothing since reset counts zero. The
fresh bits of parity m mod 2 are cleared at the end of cycle P.

Domain pass
-----------

The pass for interval m starts at the boundary cycle b that ends interval
m+1, for every boundary after the first one after reset. The first boundary
after reset starts no pass, because no interval was collected before it. In
cycle P = b+9 the unit samples ``thermal_i.temp``, ``cfg_i.uncore_dyn``,
``cfg_i.leak_axis`` and ``cfg_i.leak_scale``. The core energies are those of
the slots of parity m mod 2 after the fill of cycle P. N, R, VSQ[d], VID[d] and
VINV[d] are the values stored for interval m. LT is the leakage table in
force in cycle P.

The pass computes, for every domain d, with c the cluster of domain d < 8:

.. code-block:: text

   S[d]     = sum over the eight cores k of cluster d of E[k]     35 bits
   S[8]     = uncore_dyn * N                                       40 bits
   D[d]     = S[d] * VSQ[d]                      2^-55 J,          56 bits
   Pdyn[d]  = round(D[d] * R / 2^26)             2^-40 W
   Edyn[d]  = round(D[d] / 2^23)                 2^-32 J,          34 bits

The leakage power of domain d comes from the temperature point i and VID
point j of the table as follows. T = ``thermal_i.temp[d]`` (S9.3). The axis
fields of ``cfg_i.leak_axis`` are given below, with their bits in
PWE_LEAK_AXIS.

.. list-table::
   :header-rows: 1
   :widths: 18 14 16 52

   * - Field
     - Bits
     - Format
     - Meaning
   * - temp_base
     - [11:0]
     - S9.3
     - temperature of point 0, signed (``12'hF80`` is -16 degC)
   * - temp_shift
     - [15:12]
     - U4
     - point spacing, 2^temp_shift temperature LSBs
   * - vid_base
     - [23:16]
     - U8
     - VID of point 0
   * - vid_shift
     - [26:24]
     - U3
     - point spacing, 2^vid_shift VID codes

The difference T - temp_base is formed as a signed value of 13 bits, so a
temperature below a negative base also gives pt = 0.

.. code-block:: text

   pt  = max(T - temp_base, 0)                   0 to 4095
   it  = pt >> temp_shift
   ft  = pt mod 2^temp_shift
   if it >= 7:  i0 = i1 = 7, wt = 0
   else:        i0 = it, i1 = it + 1, wt = ft << (16 - temp_shift)

   pv  = max(VID[d] - vid_base, 0)               0 to 255
   iv  = pv >> vid_shift
   fv  = pv mod 2^vid_shift
   if iv >= 7:  j0 = j1 = 7, wv = 0
   else:        j0 = iv, j1 = iv + 1, wv = fv << (16 - vid_shift)

   L(i, j) = LT entry 8i + j                     U6.10
   A(i)    = L(i, j0) * 2^16 - L(i, j0) * wv + L(i, j1) * wv     32 bits
   B       = A(i0) * 2^16 - A(i0) * wt + A(i1) * wt              48 bits
   Pleak   = round(B * leak_scale[d] / 2^14)     2^-40 W,          51 bits
   Pleak   = 0 while the leakage table has never been committed

wt and wv are U0.16 weights, A is in units of 2^-26 W and B in units of
2^-42 W. The leakage energy uses the interval's length in units of 2^-40 s:

.. code-block:: text

   TN       = round(N * PeriodConst / 2^12)      28 bits
   Eleak[d] = round((Pleak >> 16) * TN / 2^32)   2^-32 J

The published results are:

.. code-block:: text

   power[d]      = min(Pdyn[d] + Pleak[d], 2^52 - 1)         U12.40 W
   energy[d]     = Edyn[d] + Eleak[d]                        U8.32 J, < 2^40
   package_power = power[0] + ... + power[8]                 U16.40 W
   vinv[d]       = VINV[d]                                   U2.14

For domains 0 to 7 the dynamic and leakage terms above are those of bypassed
cores only, and the terms of regulating cores are added as section
`Regulating cores`_ gives. The power and energy of domain d are then formed
from D[d] and PL[d] of that section in place of the D[d] and Pleak above.

Results are published together in cycle b+39, so the pass ends 39 cycles
after its boundary, inside the 48 allowed. In that cycle ``estimate_o.valid``
is high for one cycle if ``enable_i`` was high in cycle b+38, and
``estimate_o.tick`` is the tick flag of boundary b, ``estimate_o.number`` is
m, and every other field takes its new value. All fields hold until the next
pass. ``status_o.number`` takes m in the same cycle. Reset clears every
field of ``estimate_o`` and ``status_o.number``.

Regulating cores
----------------

A core that pmc_ldo reports as regulating runs at its own supply V_core below
the rail V_rail and draws its current from the rail. Its dynamic energy is
therefore charged at V_rail x V_core instead of V_rail squared, that is at the
rail's V squared times the ratio V_core / V_rail, and its leakage is the
domain table's value at its own VID, divided by eight, drawn from the rail at
V_rail / V_core. V_core is the mean over the interval of the supply that
pmc_ldo charges in each cycle. A bypassed core is charged exactly as in the
sections above. With every regulating flag low every result equals that of
release 1.0, the estimator without LDO control, bit for bit.

Charged supply
~~~~~~~~~~~~~~

``ldo_core_i[k].charge`` is the supply charged to core k in the cycle before,
as a VID code, as pmc_ldo defines it. The charge of cycle t is therefore seen
in cycle t+1, while ``ldo_core_i[k].regulating`` shows the mode of the cycle
itself. For interval n, with first cycle f and boundary cycle b, the unit
forms for every core k

.. code-block:: text

   SC[k]  = sum of ldo_core_i[k].charge over cycles f+1 to b+1     24 bits
   G[k]   = OR of ldo_core_i[k].regulating over cycles f to b
   vk     = (SC[k] * Q + 2^46) >> 47                              U8, VID

so SC[k] holds the charges of the N cycles f to b of the interval and G[k]
is set if the core regulated in at least one of them. Q is the factor in
force during interval n (section `Interval length and reciprocal`_), the
same that gives the rail means, and vk is the mean charged code rounded to
the nearest code. A mean exactly halfway between two codes gives the upper
code when N is a power of two and the lower code otherwise, because Q is
then below 2^47 / N. Every other mean is at least 1 / 2N of a code away from
a half, far more than the error of Q, which is below 2^-23 of a code. A core
charged at the same code v in all N cycles has SC = Nv and vk = v exactly,
because Nv < 2^46. The charge seen in cycle 0 after reset belongs to no
interval and is dropped, so the first interval also sums exactly N charges.

Core k is regulating in interval n if G[k] is set, with its mean code vk, and
bypassed otherwise. A bypassed core is charged as in release 1.0 whatever
its charges were. ``ldo_core_i[k].vid`` is not used. The rail itself is
charged at the means VSQ[d], VID[d] and VINV[d] of the interval as before.

pmc_ldo charges the rail's low end R_low in every cycle out of regulation,
boosted, in dropout or at the count floor with the supply above the band,
and otherwise the middle of the band for a cycle in band and the upper edge
of the comparator zone for any other cycle, never more than R_low. A core that leaves regulation or is forced to 255 legs for part
of an interval is therefore charged at R_low for those cycles only.

Sums, flags and means
~~~~~~~~~~~~~~~~~~~~~

SC and G are kept per core in two sets, one per interval parity, like the
core energies. The first charge of an interval (cycle f+1) replaces the sum
of its parity, and its first flag (cycle f) replaces the flag, so the sum and
flag of interval n are held until interval n+2 begins.

A mean unit reads the set of interval n one core per cycle, core k in cycle
b+2+k, and writes vk and G[k] into a result slot of parity n mod 2, where
they are valid from cycle b+8+k. Every result of interval n is therefore in
its slot from cycle b+71, and it is held until the mean unit of interval n+2
overwrites it, more than 2 x 256 cycles later. The domain pass and the core
leakage run read the result slots only. The pass of interval n runs after the
next boundary and reads the slot of parity n mod 2, and the core leakage run
of interval n reads the same slot in cycles b+21 to b+95.

Largest charge error
~~~~~~~~~~~~~~~~~~~~

The table below gives the charge that pmc_ldo uses in each comparator zone of
a cycle in regulation, in VID steps of 5 mV from the reference vref, with
the near threshold of 1 step and the far threshold of 4 steps. The supply is
the core's true supply in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 24 16 23 23

   * - Zone
     - Supply
     - Charge
     - Largest over-charge
     - Largest under-charge
   * - far below
     - below vref - 4
     - vref - 4
     - vref - 4 less the supply, not bounded by the comparators
     - none
   * - below
     - vref - 4 to vref - 1
     - vref - 1
     - 3 steps (15 mV)
     - none
   * - in band
     - vref - 1 to vref + 1
     - vref
     - 1 step (5 mV)
     - 1 step (5 mV)
   * - above
     - vref + 1 to vref + 4
     - vref + 4
     - 3 steps (15 mV)
     - none
   * - far above
     - above vref + 4
     - R_low
     - less than R_low - vref - 4 steps (u - 4)
     - none

Every charge is then limited to R_low, which can only lower it. While the
rail falls to a new R_low the supply can still be above R_low, so a charge
held down at R_low can be below the supply by more than the table gives. A
cycle charged at R_low for another reason is over-charged by R_low less the
supply. The comparators judge the supply against the reference of the cycle
before the charged one, so a reference that rose by m steps between the two
cycles adds m steps to the largest over-charge of the table, and one that
fell by m steps adds m steps to the largest under-charge.

The mean code vk errs on the interval by at most the mean of the errors of
its cycles plus half a step from the rounding. A core that stays in band
for a whole interval, with a steady reference, is therefore charged within
1.5 steps (7.5 mV) of its true mean supply either way, and one that stays
within the below and above zones at most 3.5 steps (17.5 mV) above it and
1.5 steps below it. At 0.45 V, 1.5 steps is 1.7 % of its dynamic energy and
3.5 steps 3.9 %.

These bounds hold only when every cycle of the interval is charged at the
level of its zone. A cycle charged at R_low, such as a boosted or held
cycle, a dropout cycle at 255 legs below the band or a cycle at the count
floor above the band, is over-charged by R_low less the supply, and an
interval that contains one can exceed the bound above. The band is charged
at its middle rather than its upper edge for the reason given in the
charged-supply section of pmc_ldo, so a core in band can be charged up to
one step below its supply.

Voltage tables
~~~~~~~~~~~~~~

The unit uses two constant tables over the VID, in which a VID above 150
reads as VID 150.

.. code-block:: text

   VV(v)   = round((0.45 + 0.005 v) * 2^15)        U1.15, V
   VT(v)   = vid_vinv(v) of pmc_seq_vid_pkg        U2.14, 1/V

VV is generated by ``scripts/gen_pwe_volt_table.py`` with the same rounding
as the table of pmc_seq_vid_pkg.

Dynamic energy
~~~~~~~~~~~~~~

For domain d < 8 of cluster c, interval m and its flags and mean codes:

.. code-block:: text

   SB[d]  = sum over bypassed cores k of c of E[k]              35 bits
   SG[d]  = sum over regulating cores k of c of E[k] * VV(vk)   51 bits
   Z[d]   = VSQ[d] * VINV[d]                                    32 bits
   D[d]   = SB[d] * VSQ[d] + round(SG[d] * Z[d] / 2^29)         2^-55 J, 56 bits

SG is in units of 2^-55 J V and Z in units of 2^-29 V, so the second term is
E x V_core x V_rail in the units of D, with V_rail x V_core formed as the
rail's V squared times V_core times the rail's 1/V. D[8] is unchanged.
Pdyn[d] and Edyn[d] follow from D[d] as in section `Domain pass`_.

Leakage
~~~~~~~

The leakage of the regulating cores of interval n is computed once by a core
leakage run, which starts in cycle b+9 of the boundary b that ends interval
n and uses the interpolator while the pass leaves it free. The run starts
after every boundary, the first one after reset included. It uses the
temperature, ``cfg_i.leak_axis`` and ``cfg_i.leak_scale`` sampled in cycle
b+9 and the leakage table and its valid bit in force in cycle b+9, which are
those of the pass that starts in cycle b+9 when there is one. The pass of
interval n then uses the result. The core leakage therefore lags the rail
leakage by one interval in temperature, scale, axis and table, and the first
pass after a leakage commit still charges regulating cores with the old
table. The run takes the flags G and mean codes vk of interval n itself. It
reads core k's code in cycle b+21+k and its flag and VT(vk) in cycle b+32+k,
thirteen cycles after the mean unit has written them.

For every regulating core k of cluster c, PK[k] is Pleak of section `Domain
pass`_ evaluated with the temperature and scale of domain c and with VID vk
in place of VID[d], and the cluster total is

.. code-block:: text

   LR[c]  = sum over regulating cores k of c of PK[k] * VT(vk)   2^-54 W/V, 70 bits

In the pass of interval n, for domain d < 8 of cluster c, with nb[d] the
number of bypassed cores of c in interval n (0 to 8) and
Pleak[d] the released leakage of the domain at VID[d]:

.. code-block:: text

   PB[d]  = round(Pleak[d] * nb[d] / 2^3)           2^-40 W, 51 bits
   PC[d]  = round(LR[c] * VV(VID[d]) / 2^32)        2^-40 W, 53 bits
   PL[d]  = PB[d] + PC[d]                           2^-40 W, 53 bits

PC[d] is the sum of PK[k] / 8 x V_rail / V_core over the regulating cores,
with V_rail taken at the rail VID of the interval. PL[8] = Pleak[8]. The
published results use PL[d] in place of Pleak[d]:

.. code-block:: text

   power[d]  = min(Pdyn[d] + PL[d], 2^52 - 1)
   Eleak[d]  = round((PL[d] >> 16) * TN / 2^32)

pmc_lim's current, the power times ``estimate_o.vinv``, is unchanged.

Pass timing
~~~~~~~~~~~

Regulating cores add no cycle to the pass. The products E[k] * VV(vk) are
formed for one cluster per cycle on eight lanes from cycle P+1, cluster 0
first, while the released datapath forms SB[d] * VSQ[d]. The lanes read the
flags and mean codes of cluster c in cycle P+1+c, and the flags of interval m
also select the cores of SB[d] in cycle P. The regulating term
is added in the stage that registers D[d], four cycles after the product
SB[d] * VSQ[d] and inside the slack of the dynamic power ahead of the power
sum. PB[d] and PC[d] are added in one stage before the power sum, and the
rounding of Eleak[d] is the carry into the energy sum. Every result is
therefore published in cycle b+39, as without LDO control, and
``status_o.number`` changes in the same cycle. The core leakage
run uses the interpolator from cycle P+14, after the last domain, and its
totals LR are complete from cycle b+102, long before the pass that uses
them. Interval lengths of 256 cycles and more keep every run and pass apart.

Accuracy
--------

Before its last rounding every result above is exact except for R, whose
relative error is below 2^-23. Power is therefore within 1 LSB (2^-40 W) plus
10^-7 of its value of the exact real-number formula

.. code-block:: text

   P = 2^-40 * sum E * VSQ / 2^15 * 400e6 / N
       + bilinear(LT / 2^10, temperature, VID) * leak_scale / 2^12

in which the bilinear interpolation and clamping use the same points and
weights as above. The smallest nonzero dynamic estimate, one coefficient LSB
times one event at 0.45 V (VSQ = 6,636) and N = 65,536, is 1,236 LSB, so the
error there is below 0.09 %. Values from there up to the saturation at
4,096 W meet the 0.25 % target. The float64 reference model evaluates the
formula above with the same integer inputs.

For a regulating core k the two terms of the formula become the ones below,
with V_core = 0.45 + 0.005 vk and V_rail = 0.45 + 0.005 VID[d] exactly and
with the temperature, scale and table of the core leakage run. vk is the mean
code of section `Charged supply`_, whose rounding is part of the charging
rule and is not counted as an error here.

.. code-block:: text

   2^-40 * E * VSQ / 2^15 * V_core * VINV / 2^14 * 400e6 / N
   bilinear(LT / 2^10, temperature, vk) * leak_scale / 2^12 / 8 * V_rail / V_core

VV and VT add a relative error below 4 x 10^-5 each, so the 0.25 % target
holds with regulating cores over the whole VID range.

Commits
-------

A coefficient commit of cluster c is pending while ``coef_commit_i[c]`` is
high. It is applied at the first boundary cycle b in which
``coef_commit_i[c]`` is high, so a COEF_COMMIT write that completes in cycle
A is applied at the first boundary b >= A+1. A[c] is inverted and CV[c] set
from cycle b+2, so the records of interval m+1 and later use the new
coefficients and those of interval m and earlier use the old ones. The unit
then copies the 16 rows of cluster c from the new active bank into the new
shadow bank. ``coef_commit_o[c].done`` is high for one cycle, in the cycle
after the last row write of cluster c. ``refused`` and ``failed`` are never
raised.

The copy runs one cluster at a time. When no copy is running, the copy of
the first waiting cluster after the cluster copied last starts, in the order
0 to 7 and back to 0. While no copy runs or waits, the order restarts at
cluster 0, so clusters committed at the same boundary with no copy running
or waiting are copied in rising order. A row takes a read, a data
cycle and a write, and the read and the write each need a free cycle of the
RAM port. With the port free, the first read is in cycle b+3 (or two cycles
after the last row write of the copy before), a copy lasts 48 cycles, and the
done answers of k clusters committed at the same boundary b, with no copy
running or waiting at b and no commit applied at a later boundary before the
last of them answers, come in the cycles below, counting the clusters from 0.

.. code-block:: text

   done of cluster number i in rising order = b + 51 + 49 i     i = 0 .. k-1

With eight clusters the last answer comes in cycle b+394, which can be after
the next boundary. Every cycle in which the copy needs the port and a record
or a table access takes it delays the answer, and every later answer, by
exactly one cycle. A copy has 32 port accesses, and each is delayed by at
most five cycles, so under any mix of records and back-to-back table
accesses the answers of the same k clusters come no later than the cycles
below. Records at the maximum rate and table requests timed against them can
delay every access by five cycles, so the bound is reached.

.. code-block:: text

   done of cluster number i in rising order <= b + 211 + 209 i     i = 0 .. k-1

With eight clusters the last answer comes in cycle b+1,674 at the latest.

Commits at different boundaries can overlap, and a cluster committed while
other copies run or wait can be passed by a cluster committed later. Because
the order moves on from the cluster copied last, every other cluster is copied
at most once before a waiting one, so at most seven copies run ahead of it,
the one running at b included. The done answer of a coefficient commit
applied at boundary b therefore comes in cycle b+1,674 at the latest,
whatever commits overlap it. The unit asserts this bound.

Because the register block refuses shadow writes of a cluster while its
commit is pending, no table write reaches a cluster between its bank flip
and its done answer. A table read in that time, while the copy waits or
runs, reads the active bank, which holds the committed values that the
shadow holds once the copy is done.

A leakage commit is applied at a boundary cycle b in which
``leak_commit_i`` is high. The unit copies ``leak_table_i`` into its own
flops at the end of cycle b and sets its leakage valid bit, and
``leak_commit_o.done`` is high in cycle b+1. The pass started by boundary b
already uses the new table.

``status_o.domain_valid`` bits 7 to 0 are CV, and bit 8 is the leakage valid
bit. Only reset clears them.

Coefficient table bus
---------------------

Table word address a = 16k + e (bits [9:0]) is the coefficient of event e of
core k, in bits [15:0] of the data. A read returns it in bits [15:0] with
zero above. A request is taken in the first cycle in which ``table_i.valid``
is high and the unit is not serving one, and is registered in that cycle
(cycle a). The unit is idle in the cycle after every ready, so cycle a is the
first cycle of the request. A read is issued to the active row of the
cluster from the cycle in which its bank flips (cycle b+2 of a commit
applied at boundary b) to the cycle before its done answer, and to the
shadow row otherwise. It is issued in the first port cycle that the unit
grants it from cycle a+1, and ``table_o.ready`` is high two cycles later
with the data. A write reads the shadow row in the same way, replaces the
16-bit field and writes the row back in the first port cycle granted at
least two cycles after the read, and ``table_o.ready`` is high in the cycle
after the write.

The read of a request wants the port from cycle a+1, and only records can
delay it. The copy could win against it only with its turn, which it takes
when it loses to a table access and loses when it is served. The previous
request had its last access in cycle a-3 or earlier, and one of the cycles
a-2 to a is free of records, so the copy was served there, or needed no
access. A record takes two cycles, so the read is issued by cycle a+3, and
``table_o.ready`` is high in cycle a+5 at the latest.

The write of a write request wants the port from cycle g+2, where g is the
cycle in which its read was issued. The copy holds its turn then only if it
lost to that read and a record is taken in cycle g+1, because cycle g+1 is
otherwise free and the copy is served in it. The write is then refused in
cycle g+2 for that record, in cycle g+3 for one copy access and in cycles g+4
and g+5 for the next record, and is issued by cycle g+6. ``table_o.ready`` is
therefore high in cycle a+10 at the latest for a write, whatever copy is
running and whatever the table traffic. Both figures are reached with records
taken in cycles a+1, a+4 and a+7 while a copy runs. The unit asserts the
bound of 10 cycles, which is well inside ``TableWaitMax``.
The request must stay valid through its ready cycle and be low in the cycle
after it, as the table bus section requires.

Reset
-----

Reset clears the timer, the number, the tick and thermal counts, the divider,
the charge sums and flags of both parities, the result slots of the mean
unit (every core bypassed), the core leakage totals LR,
the operating point sums, the per-interval slots, the bank and valid bits,
the copy state, the core energies and fresh bits, the leakage valid bit and
every output. It does not clear the coefficient RAM. After reset N = 400,
R = R(400), Q = Q(400), T = H = 1, the first boundary is in cycle 399, and
the first pass runs at the second boundary.
