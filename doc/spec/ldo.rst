Per-core LDO control (pmc_ldo)
==============================

Each of the 64 cores is fed from its cluster's rail through its own digital
LDO: 255 identical power-switch legs between the rail and the core, a
reference set by a VID code on the 5 mV map of section `Number formats`_, and four
clocked comparators on the core supply that split it into five zones around
the reference. The legs, the reference and the comparators are analog and
outside the block. pmc_ldo closes the fast loop of each regulator (the leg
count from the comparators, every cycle) and the slow loop of its core trim u
(the VID steps by which the core runs below the low end of its rail's range,
decided at the end of the observation windows that pmc_vtr counts for the
cluster). A core with u = 0 is in bypass, with all 255 legs on. A core with u
of one or more regulates to a reference of R_low - u, where R_low is the low
end of the rail range that pmc_seq tracks, so the reference is below
every level the rail may be at. When all eight cores of a cluster regulate,
the part of their trims that they share is moved into the rail by a trim
decrease of pmc_vtr (section `Transfer to the rail`_). A feed-forward boost
from the issue-rate hints switches every leg of a regulating core on ahead
of a rise in its load (section `Load steps and the boost`_).

With every LDO_CTRL[c].ENABLE at 0 (the reset state) every count is 255,
every core is in bypass, no window of pmc_vtr is changed, pmc_seq waits for
nothing more than before, and the block behaves exactly as it does without
the unit. With every LDO_BOOST[c].ENABLE at 0 since reset no boost is
raised, and the unit behaves exactly as it does without the boost, except
that the charged supply of ``core_o`` is new (section `Charged supply`_) and
every LDO_BOOSTS count stays at zero.

Ports
-----

The unit's ports are listed below. Arrays of 64 are indexed by core k, and
core k belongs to cluster c = k / 8. The settings come from LDO_CTRL,
LDO_LIMIT, LDO_TARGET, LDO_LOOP and LDO_BOOST through ``cfg_i`` (section
`LDO settings`_).

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - ``cfg_ldo_t``
     - ENABLE, MASK, LIMIT, LOWER, UPPER, COARSE, RAMP, FLOOR, HOLDOFF and
       the boost settings per cluster
   * - ``hint_i``
     - in
     - 64 x U4
     - captured issue-rate hint per core, ``hint_o`` of pmc_ddt, the value
       of the hint's input flop in the same cycle
   * - ``cmp_i``
     - in
     - 64 x U4
     - comparator code per core, from the top-level port ``ldo_cmp_i``
   * - ``core_min_i``
     - in
     - 64 x U8
     - live minimum calibrated code per core from the minimum pipeline of
       pmc_cpm (``core_live``)
   * - ``warning_i``
     - in
     - 128
     - registered warning flag per monitor from pmc_cpm
   * - ``emergency_now_i``
     - in
     - 64
     - same-cycle emergency per core from pmc_cpm (``core_emergency_now_o``,
       the OR of the two monitors' same-cycle emergency compares)
   * - ``window_i``
     - in
     - 8 x ``vtr_window_t``
     - observation window of each cluster from pmc_vtr
   * - ``oppoint_i``
     - in
     - 8 x ``oppoint_t``
     - operating point of domains 0 to 7 from pmc_seq, of which the unit
       reads ``vid_low`` (R_low)
   * - ``hold_i``
     - in
     - 8
     - ``ldo_hold_o`` of pmc_seq: every u of the cluster must be zero
   * - ``fault_clear_i``
     - in
     - 64
     - one-cycle pulse per core from a write of 1 to its LDO_FAULT bit
   * - ``clear_i``
     - in
     - 8
     - count clear per cluster, a one-cycle pulse from LDO_CLEAR
   * - ``legs_o``
     - out
     - 64 x U8
     - leg count per core, from flops, to the top-level port ``ldo_legs_o``
   * - ``vref_o``
     - out
     - 64 x U8
     - reference VID per core, from flops, to the top-level port
       ``ldo_vref_o``
   * - ``transfer_ok_o``
     - out
     - 8
     - all eight cores of the cluster regulate and none has a window minimum
       below LOWER, to pmc_vtr
   * - ``bypass_o``
     - out
     - 8
     - all eight cores of the cluster are in bypass, to pmc_seq and pmc_reg
   * - ``core_o``
     - out
     - 64 x ``ldo_core_t``
     - regulating flag, reference VID and charged supply per core, to
       pmc_pwe
   * - ``status_o``
     - out
     - ``ldo_status_t``
     - u, count, mode and fault per core, six counts per cluster and the
       fault event pulse

``transfer_ok_o`` is combinational from the unit's own flops and ENABLE, and
pmc_vtr uses it in the same cycle. ``bypass_o`` and ``core_o`` come straight
from flops. The regulating flag of ``core_o`` is high while the core is in
mode Regulate, and its VID is ``vref_o``. Its charged supply is defined in
section `Charged supply`_. ``status_o.fault_event`` is a
one-cycle pulse in the cycle after a fault of any core is set and goes to
INT_STATUS.LDO_FAULT. A fault is set in a cycle in which ``bad`` holds
(section `Core state`_) and the fault is either clear or cleared by
``fault_clear_i`` in the same cycle, so a set that meets a clear raises the
event again.

Top-level ports
---------------

``pmc_top`` gains the ports below, with the same clock and reset as every
other port. A chip without LDOs ties ``ldo_cmp_i`` to any value and leaves
the outputs open; with every ENABLE at 0 the comparators are never read.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``ldo_cmp_i``
     - in
     - 64 x 4
     - comparator code of core k at bits [4k+3:4k], sampled into an input
       flop at every rising edge
   * - ``ldo_legs_o``
     - out
     - 64 x 8
     - leg count of core k at bits [8k+7:8k], from a flop
   * - ``ldo_vref_o``
     - out
     - 64 x 8
     - reference VID of core k at bits [8k+7:8k], from a flop

Comparators
-----------

The four comparators of core k sit at the reference less the far threshold,
less the near threshold, plus the near threshold and plus the far threshold,
and bit i of the code is 1 when the core supply is above comparator i. A
thermometer code gives one of five zones and a step of the count.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Code
     - Zone
     - Count step in regulation
   * - 0000
     - far below
     - up by COARSE
   * - 0001
     - below
     - up by 1
   * - 0011
     - in band
     - none
   * - 0111
     - above
     - down by 1
   * - 1111
     - far above
     - down by COARSE
   * - any other
     - not a thermometer code
     - up by COARSE, and the core's fault is set

The thresholds are analog and are set in the regulator. The bench uses a
near threshold of 5 mV and a far threshold of 20 mV (section `LDO bench
parameters`_).

LDO settings
------------

The settings of cluster c are listed below with their register, range and
reset value. The register block refuses a write that would store a value
outside its range, so the unit only ever sees settings inside these ranges.

.. list-table::
   :header-rows: 1
   :widths: 14 20 14 10 42

   * - Setting
     - Register
     - Range
     - Reset
     - Applies
   * - ENABLE
     - LDO_CTRL[c] [0]
     - 0, 1
     - 0
     - in the cycle in which it is presented
   * - MASK
     - LDO_CTRL[c] [15:8]
     - 8 bits
     - 0xFF
     - in the cycle in which it is presented; bit j is core 8c + j
   * - L_ldo (LIMIT)
     - LDO_LIMIT[c] [3:0]
     - 0 to 15
     - 0
     - in the cycle in which it is presented
   * - LOWER
     - LDO_TARGET[c] [7:0]
     - 0 to UPPER
     - 0
     - from the next window
   * - UPPER
     - LDO_TARGET[c] [15:8]
     - LOWER to 255
     - 255
     - from the next window
   * - COARSE
     - LDO_LOOP[c] [3:0]
     - 1 to 15
     - 4
     - from the next window
   * - RAMP
     - LDO_LOOP[c] [15:8]
     - 1 to 255
     - 8
     - from the next window
   * - FLOOR
     - LDO_LOOP[c] [23:16]
     - 0 to 255
     - 32
     - from the next window
   * - H (HOLDOFF)
     - LDO_LOOP[c] [31:24]
     - 0 to 255
     - 4
     - from the next window, loaded at each warning edge and emergency
   * - BOOST_ENABLE
     - LDO_BOOST[c] [0]
     - 0, 1
     - 0
     - in the cycle in which it is presented
   * - Wb (WINDOW)
     - LDO_BOOST[c] [10:8]
     - 1 to 4
     - 2
     - in the cycle in which it is presented
   * - THRESHOLD
     - LDO_BOOST[c] [19:16]
     - 1 to 15
     - 4
     - in the cycle in which it is presented
   * - HOLD
     - LDO_BOOST[c] [31:24]
     - 0 to 255
     - 32
     - in the cycle in which it is presented, loaded at each boost

LOWER, UPPER, COARSE, RAMP, FLOOR and H are copied into the cluster's window
copy in every cycle in which pmc_vtr restarts the cluster's window
(``window_i[c].restart``), and the unit uses only the copy. The copy resets
to the reset values above. A window restarts in every cycle in which
trimming of the cluster is disabled or the domain is not settled, so a write
takes effect within a cycle while the cluster is not in a window. The boost
settings have no window copy, so a write of LDO_BOOST acts from the cycle
after its completion cycle.

The unit relies on the register rule for LDO_LIMIT: L_ldo changes only in a
cycle in which ENABLE is 0 and was 0 in the cycle before, so every u of the
cluster is zero when a new limit arrives.

The slow loop needs the windows of pmc_vtr, which are counted only while
trimming of the cluster is enabled (VTR_CTRL[c].ENABLE). To run LDO control
without lowering the rail, software enables trimming with VTR_LIMIT[c] = 0.

Core state
----------

Each core keeps the registers below, with their reset values.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 62

   * - Register
     - Width
     - Reset
     - Meaning
   * - ``cmp``
     - 4
     - 0011
     - comparator input flop, ``cmp_i`` of the cycle before
   * - ``count``
     - 8
     - 255
     - leg count, ``legs_o``
   * - ``mode``
     - 2
     - Bypass
     - Bypass, Regulate or Ramp
   * - ``u``
     - 4
     - 0
     - core trim in VID steps below R_low
   * - ``vref``
     - 8
     - 0
     - reference VID, ``vref_o``
   * - ``holdoff``
     - 8
     - 0
     - window ends left before u may rise again
   * - ``warned``
     - 1
     - 0
     - core warning W of the cycle before
   * - ``fault``
     - 1
     - 0
     - sticky comparator fault
   * - ``code``
     - 8
     - 255
     - ``core_min_i`` of the cycle before
   * - ``minimum``
     - 8
     - 255
     - minimum of ``code`` over the current window before this cycle
   * - ``past[1..4]``
     - 4 x 4
     - 0
     - ``hint_i`` of the four cycles before, ``past[i]`` from cycle t-i
   * - ``hold``
     - 8
     - 0
     - boost hold, cycles left with the count held at 255
   * - ``charge``
     - 8
     - 0
     - charged supply of the cycle before, ``core_o[k].charge``

Each cluster keeps ``rlow`` (8 bits, reset 0), the ``vid_low`` of its domain
in the cycle before, the window copy of its settings and its six counts.

The core minimum of pmc_cpm runs one cycle ahead of the cluster minimum that
pmc_vtr reads (section `Minima`_), so the unit delays it by one cycle in
``code``. In every cycle ``code`` of core k then holds the codes of the same
cycle as ``cluster_min_i`` of pmc_vtr, and the window of core k collects the
minimum of exactly the codes that the cluster's window collects.

In cycle t the unit forms the values below for core k of cluster c. Every
register is updated on the edge that ends cycle t from the values of cycle t.

.. code-block:: text

   R     = oppoint_i[c].vid_low                    R_low in cycle t
   d     = rlow - R if rlow > R, else 0            fall of R_low seen in cycle t
   W     = warning_i[2k] or warning_i[2k+1]        core warning
   edge  = W and not warned
   X     = emergency_now_i[k]                      same-cycle core emergency
   en    = ENABLE[c] and MASK[c][k mod 8] and not fault
   m     = min(minimum, code)                      window minimum up to cycle t
   thermo = cmp is one of 0000, 0001, 0011, 0111, 1111
   bad   = ENABLE[c] and MASK[c][k mod 8] and not thermo
   zero  = not en or hold_i[c] or X or edge
   h     = hint_i[k]                               captured hint H_t of pmc_ddt
   rise  = h - past[Wb]                            signed, 5 bits
   B     = BOOST_ENABLE[c] and en and rise >= THRESHOLD

Window
------

The window of each core follows the window of its cluster in pmc_vtr, which
restarts, takes a minimum and ends in the same cycles.

.. code-block:: text

   if window_i[c].restart:    minimum = 255
   else if window_i[c].take:  minimum = m

A window end (``window_i[c].last``) is a counted window of the cluster, so
the domain was settled, trimming enabled, the droop state machine idle and no
monitor of the cluster at warning for the whole window.

Core trim
---------

The core trim u is decided first from the window, and then lowered by every
fall of R_low, in the same cycle.

.. code-block:: text

   rise = window_i[c].last and m > upper and u < L_ldo and R >= u + 1
          and holdoff == 0 and not window_i[c].lower and mode != Ramp
   fall = window_i[c].last and m < lower and u > 0

   uw = 0        if zero
      = u - 1    else if fall
      = u + 1    else if rise
      = u        otherwise

   u' = max(0, uw - d)

   holdoff' = 0                     if not en
            = H                     else if X or edge
            = max(0, holdoff - 1)   else if window_i[c].last
            = holdoff               otherwise

   warned' = W
   rlow'   = R                      (per cluster)

The rules are as follows.

1. A core whose LDO control is not enabled (ENABLE 0, its MASK bit 0, or its
   fault set) has u = 0 from the next cycle and no hold-off.
2. While pmc_seq holds the cluster (``hold_i``: a transition to a faster
   entry, a commit, the point not known or a timeout, section `LDO hold`_ of
   the sequencer), every u of the cluster is zero.
3. An emergency of either monitor of the core (X) or a rising edge of its
   warning (``edge``) sets u to zero and loads the hold-off with H. The
   cluster's own back-off and clear by pmc_vtr act on the rail as before.
4. At a window end a minimum below LOWER takes one step off u. A minimum
   above UPPER adds one step if u is below L_ldo, the reference would stay
   at or above VID 0 (R - (u + 1) >= 0), the hold-off has run out, the core
   is not ramping and pmc_vtr does not issue TrimLower for the cluster at the
   same window end (``window_i[c].lower``), so the rail moves first and the
   core with the least margin stays in bypass. A minimum inside the band or
   exactly at either target keeps u. The hold-off counts down at every
   window end.
5. A fall of R_low by d steps, whatever its cause, lowers u by d, to no less
   than zero, in the cycle in which the unit first sees it. The reference
   output is registered from R and the new u of that same cycle (section
   `Reference`_), so it does not fall with the rail. A raise of R_low leaves
   u alone, so the reference rises with the rail.

Reference
---------

.. code-block:: text

   vref' = max(0, R - u')

The reference never falls below VID 0. By rule 4, R - u' is never negative
when R_low does not move, and by rule 5, R - u' is unchanged or higher when
it falls, so the clamp acts only as a guard and is checked by an assertion.
A fall of R_low in cycle t-1 (the edge that ends cycle t-1 lowers
``vid_low``) is seen in cycle t, and ``vref_o`` in cycle t+1 equals
``vref_o`` in cycle t when u was at least d and takes no step of its own in
cycle t. A step to zero by rules 1 to 3 or a fall at a window end can only
raise the reference, and a rise at a window end in the same cycle lowers it
by the one step of the rise.
In bypass u is 0 and the reference follows R_low, which the regulator
ignores.

Fast loop
---------

The count of each core moves by the rules below, the first that applies.
``step`` is the count step of the table in section `Comparators`_ for the
code in ``cmp``.

.. code-block:: text

   if X:                     count' = 255,  mode' = Bypass
   else if mode == Bypass:   count' = 255,  mode' = Regulate if u' >= 1, else Bypass
   else if mode == Regulate and u' >= 1:
     if B or hold > 0:       count' = 255,  mode' = Regulate
     else:                   count' = min(255, max(FLOOR, count + step)),  mode' = Regulate
   else if B:                count' = 255,  mode' = Bypass
   else:                     count' = min(255, count + RAMP),
                             mode'  = Bypass if count' == 255, else Ramp

   hold'  = 0                if X or mode' != Regulate
          = HOLD             else if B
          = hold - 1         else if hold > 0
          = 0                otherwise

   fault' = 1                if bad
          = 0                else if fault_clear_i[k]
          = fault            otherwise

FLOOR, RAMP and COARSE are those of the cluster's window copy, and HOLD is
the setting of the cycle. Without a boost (B and ``hold`` both zero) the
rule is the fast loop alone, and the boost is described in section `Load
steps and the boost`_. The count is in regulation only in mode Regulate, and
there it stays between FLOOR and 255. A core enters regulation from bypass in the cycle after u rises, with
the count at 255, and the loop walks it down toward the reference. A core
leaves regulation by the ramp: in the cycle in which u' becomes zero the
count rises by RAMP, and it keeps rising by RAMP per cycle until it reaches
255, where the core is in bypass. The ramp from the floor takes at most
ceil(255 / RAMP) cycles. A code in the comparator input flop in cycle t (the
value of ``cmp_i`` at the edge that ends cycle t-1) sets the count of cycle
t+1, so the loop latency is two edges from the input pin to ``legs_o``.

An emergency of the core in cycle t (a monitor code captured in the input
flop of pmc_cpm at the edge that ends cycle t-1) sets ``legs_o`` to 255 in
cycle t+1, the same two edges as the skip ratio of pmc_drp. A code that is
not a thermometer code is taken as far below in that cycle and sets the
fault, which takes the core out of regulation by the ramp from the next
cycle and raises INT_STATUS.LDO_FAULT. The fault is set in every mode while
the core's ENABLE and MASK are set, and a set in the same cycle as a clear
wins.

Dropout: a core is in dropout in a cycle in which it is in mode Regulate,
its count is 255 and ``cmp`` is below, far below or not a thermometer code.

Load steps and the boost
------------------------

A core regulates with the count that its idle load needs, often far below
255. When its load rises to full issue in one cycle, the supply falls to the
static value of that count at the new load before the comparators can act,
and the fast loop then climbs at most COARSE legs per cycle. On the bench
the undershoot of a core at u = 7 reaches about 97 mV and the droop
response runs (section `LDO bench parameters`_). The boost uses the
issue-rate hints, which run a fixed lead of at least four cycles ahead of
the issue (section `Di/dt predictor (pmc_ddt)`_), to switch every leg on
before the load arrives.

The unit takes the hint of each core from the input flop of pmc_ddt
(``hint_o``), so the hint is captured once for both units. h is the value of
that flop in cycle t, which is the pin value of cycle t-1. The unit keeps the
four previous values in ``past``, which shifts in every cycle whatever the
settings. A boost B of core k in cycle t is a rise of h over the last Wb
cycles by at least THRESHOLD while the boost of the cluster and the core's
LDO control are enabled (section `Core state`_). A falling hint gives a
negative rise, which never boosts. A rise that qualifies gives B in every
cycle in which h - past[Wb] stays at or above THRESHOLD, so a hint step of
at least THRESHOLD that holds gives B in Wb consecutive cycles.

A boost in cycle t acts at the edge that ends cycle t, as follows.

* In mode Regulate with u' >= 1, the count is 255 in cycle t+1 and the core
  stays in regulation with its u and reference. ``hold`` is loaded with HOLD,
  so the count stays at 255 in cycles t+1 to t+1+HOLD. The fast loop forms
  the count of cycle t+2+HOLD from 255 and the code of cycle t+1+HOLD. A
  further boost in cycle t+i restarts the hold, so the count is then 255
  through cycle t+i+1+HOLD.
* In mode Bypass the count is 255 already. If u rises in the same cycle, the
  core enters regulation with ``hold`` loaded with HOLD, so it regulates at
  255 legs for HOLD cycles before the fast loop starts.
* In mode Ramp, and in mode Regulate when u' becomes zero, the boost ends the
  ramp: the count is 255 and the mode Bypass in cycle t+1.
* An emergency (X) wins over the boost: count 255, mode Bypass and ``hold``
  zero, as without the boost.

The hint's input flop takes the pin at the edge that ends cycle t-1 and the
count flop takes 255 at the edge that ends cycle t, so a boost reaches
``legs_o`` two edges after the hint's input flop, the same two edges as an
emergency. A core whose hint leads its issue by L cycles has every leg on
from L - 2 cycles before the issue rises.

The boost changes no u, no hold-off, no window minimum and no reference, and
it is neither a back-off nor counted as one. The interactions with the other
rules follow from the count and hold rules and are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case in cycle t
     - Effect of a boost
   * - emergency (X)
     - none on the count, mode or hold, which go to 255, Bypass and 0; the
       boost is counted
   * - back-off by a warning edge
     - u' is zero and the hold-off is loaded as before; the count goes to
       255 and the mode to Bypass instead of ramping
   * - hold of pmc_seq (``hold_i``: a transition to a faster entry, a
       commit, the point not known or a timeout)
     - u' is zero as before; the count goes to 255 and the mode to Bypass
       instead of ramping
   * - ramp
     - the count goes to 255 and the mode to Bypass
   * - fall of R_low, transfer to the rail
     - u' = max(0, u - d) and the reference follow rule 5 as before; with
       u' >= 1 the boost acts as in regulation, and with u' = 0 it ends the
       ramp
   * - rise of R_low
     - the reference rises with the rail as before, and the boost acts as
       in regulation
   * - window end, trim rise or fall
     - u moves as before; the boost acts on the count from the u' of the
       cycle
   * - fault set or clear, core not enabled
     - no boost (B needs ``en``)
   * - dropout
     - the definition is unchanged, so a boosted or held cycle at 255 legs
       with the supply below the band counts as dropout

While the hold runs the core stays in regulation only as long as u' >= 1,
and every rule that takes it out of regulation also clears the hold. A write
of BOOST_ENABLE to 0 stops further boosts, and a hold that runs then counts
down to zero. A change of HOLD acts at the next boost, and a change of Wb or
THRESHOLD acts on the compare of the next cycle.

``transfer_ok_o`` and ``bypass_o`` keep their definitions. A boosted core
stays in mode Regulate with u >= 1, so it neither blocks a transfer nor
counts as bypassed.

Charged supply
--------------

``core_o[k].charge`` is the core supply, as a VID code, that pmc_pwe charges
for core k in a cycle, and it goes to pmc_pwe beside the reference. It is
the middle of the band for a cycle in band and otherwise the highest supply
that the comparators leave possible. The unit forms it in cycle t from the values of
cycle t and registers it at the edge that ends cycle t, so ``charge`` in
cycle t+1 describes cycle t. It is one cycle behind ``core_o[k].vid`` and
``core_o[k].regulating``: ``charge`` in cycle t+1 is formed from the
``vref`` and mode that ``core_o`` shows in cycle t.

.. code-block:: text

   R      = oppoint_i[c].vid_low in cycle t        as in section `Core state`_
   high   = R                  if mode != Regulate or B or hold > 0 or dropout
                                  or not thermo or cmp == 1111
                                  or (count == FLOOR and cmp == 0111)
          = vref + e(cmp)      otherwise

   charge' = max(0, min(R, high))

The table below gives e(cmp), the charged level of the comparator zone in
VID steps from the reference. The bench's near and far thresholds are 5 mV and
20 mV, one and four VID steps (``LdoNearSteps`` and ``LdoFarSteps`` of
``pmc_pkg``).

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Code
     - Zone
     - e(cmp), charged level of the zone
   * - 0000
     - far below
     - -4 (vref - LdoFarSteps)
   * - 0001
     - below
     - -1 (vref - LdoNearSteps)
   * - 0011
     - in band
     - 0 (vref, the middle of the band)
   * - 0111
     - above
     - +4 (vref + LdoFarSteps), or R at count FLOOR
   * - 1111
     - far above
     - none, R

``mode``, ``count``, ``cmp``, ``vref`` and ``hold`` are the registers of
cycle t, dropout is that of section `Fast loop`_, so ``cmp`` is the comparator code that the pin held in cycle t-1
and FLOOR is that of the window copy in cycle t. The zone is unbounded above
in the far-above zone and at the floor, where the loop cannot take legs off,
so the rail's low end is charged there. Every mode other than Regulate,
every boosted or held cycle, dropout and a code that is not a thermometer
code are charged at R as well. The charge never exceeds R and never falls
below VID 0, and it resets to 0 like ``vref``.

The band was first charged at its upper edge, vref + 1, like the other
zones, so that no cycle in regulation was ever charged below its supply. In
the LDO runs of the target 3 set a regulated core spent about 90 % to 97 %
of its cycles in band with its supply about 0.1 to 0.3 steps above vref, so
the upper edge charged it about 0.9 steps high on average, the estimate ran
0.7 % above the true power, and PL1 on true power settled 1.2 % to 1.4 %
below its limit. The middle of the band bounds the error of a cycle in band
to one step either way and removes that bias. The other zones keep their
upper edges, because a cycle there is a short excursion that the fast loop
corrects.

Transfer to the rail
--------------------

.. code-block:: text

   transfer_ok_o[c] = ENABLE[c] and for every core k of c: u >= 1 and m >= lower

pmc_vtr issues a trim decrease as a transfer at a window end when
``transfer_ok_o[c]`` is high, the cluster minimum is at or above its own
LOWER, t is below L and no hold-off runs (section `Decisions`_ of pmc_vtr).
A masked or faulted core has u = 0 and blocks the transfer, and so does mask
0. The rail then falls one step when pmc_seq raises the request, and every u
of the cluster falls by one by rule 5, so no reference moves. A transfer
that pmc_seq drops changes no u, because R_low does not fall.

Counts and clear
----------------

Each cluster has six 32-bit counts that saturate at 2^32 - 1.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Count
     - Adds in each cycle
   * - LDO_LOWERED
     - the number of cores of the cluster with ``rise`` and not ``zero``
       and not ``fall`` (a core trim step, the core one step lower)
   * - LDO_RAISED
     - the number of cores with ``fall`` and not ``zero``
   * - LDO_BACKOFFS
     - the number of cores with ``en`` and either ``edge``, or X while not in
       mode Bypass
   * - LDO_TRANSFERS
     - 1 if ``window_i[c].transfer``
   * - LDO_DROPOUT
     - 1 if at least one core of the cluster is in dropout
   * - LDO_BOOSTS
     - the number of cores of the cluster with B, whatever their mode and X

The additions of cycle t, and a pulse on ``clear_i[c]`` in cycle t, reach
the counts in cycle t+2, one cycle after the cores' own registers and one
cycle later than the counts of pmc_vtr. A pulse on ``clear_i[c]`` in cycle t
restarts the six counts of the cluster, and the additions of cycle t count
after the clear.

Reset
-----

While reset is asserted every register holds its reset value: every count is
255 and every core is in bypass with u = 0, because the reference is unknown
after a reset. A reset of the controller alone while cores regulate
therefore switches every leg of those cores on at once, and each core's
supply rises toward its rail in one step. The inrush of a core from FLOOR to
255 legs is the bench's leg conductance times the headroom of the core (the
rail less the core supply), for a regulator at FLOOR with a 150 mV headroom
about (255 - FLOOR) / 255 of the core's full-load current on top of its
load. Software that can avoid it clears every LDO_CTRL[c].ENABLE before a
planned reset and waits until LDO_STATUS (LDO_CORE[k].MODE) reads Bypass
for every core.

LDO bench parameters
--------------------

The test bench models each regulator as given below. The figures are the
bench's and the recommended loop settings are tuned to them. They are not a
property of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Parameter
     - Value
     - Meaning
   * - leg conductance
     - 1/255 of the full conductance
     - the full conductance passes the core's full-load current at 20 mV
       drop
   * - core capacitance
     - 20 nF
     - per core
   * - comparator near, far threshold
     - 5 mV, 20 mV
     - around the reference
   * - recommended COARSE, RAMP, FLOOR
     - 4, 8, 32
     - the reset values
   * - recommended boost
     - ENABLE 1, Wb 2, THRESHOLD 4, HOLD 32
     - the reset values with the boost enabled
   * - hint lead
     - 4 cycles
     - from the hint pin to the issue that it announces
   * - core load
     - 0.75 A idle, 0.2 A per issue slot
     - 3.75 A at full issue (15 slots), a conductance scaled to the
       reference

Load step with the boost
------------------------

With the boost at the recommended settings, the bench's idle-to-full step
(hint 0 to 15 in one cycle) gives B in cycles p+1 and p+2, where p is the
cycle in which the pin changes. The count is then 255 in cycles p+2 to p+35,
from two cycles before the load rises to the end of the hold. At 255 legs and full load the
time constant of the core is C / (G + L), about 0.1 ns against the 2.5 ns
cycle, so in every cycle of the hold the supply is at or above the static
supply S of 255 legs at full load on the lowest rail voltage of the hold.
The legs then drop about 20 mV (20 mV at full-load current, scaled by the
supply over the reference). The undershoot below the reference during the
hold is therefore at most

.. code-block:: text

   B_hold = vref - S(255 legs, full load, lowest rail of the hold)

which is about 20 mV - 5u mV when the rail sits at R_low, so a core at u = 5
or more stays above the reference, against about 97 mV at u = 7 without the
boost. The tests check this bound in every cycle of the hold, check that
``ldo_legs_o`` is 255 in cycles p+2 to p+35, and after the hold apply the band check of the step
without the boost (back in the near band or at 255 legs within the recovery
of the bench's bound).

LDO checks
----------

The rules above run as assertions in every simulation, and the proof of
section `LDO proof`_ proves them at one core.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Assertion
     - Form
     - Rule
   * - ``BypassAt255``
     - single
     - a core in mode Bypass has count 255
   * - ``RegulateWithinFloor``
     - single
     - a core in mode Regulate has u >= 1; its count is at most 255 and
       at least the FLOOR of the window copy in the cycle before, unless the
       copy changed
   * - ``TrimWithinLimit``
     - single
     - u is at most L_ldo of the cycle before, and zero while the core is
       not enabled
   * - ``ReferenceAboveZero``
     - single
     - R - u is never negative, so the clamp of ``vref`` never acts
   * - ``EmergencyTo255``
     - concurrent
     - X in cycle t gives count 255 and mode Bypass in cycle t+1
   * - ``CountStepsRegulate``, ``CountStepsRamp``
     - concurrent
     - in Regulate the count changes only by 0, 1 or COARSE in either
       direction, or up to the floor or to 255; in Ramp it rises by RAMP or
       to 255
   * - ``NoFallWithRail``
     - concurrent
     - ``vref`` does not fall in a cycle after a cycle with d > 0 and
       u >= d, unless u rose at a window end in that cycle
   * - ``ModeLegal``, ``RegulatingFlag``
     - single
     - the mode is one of the three, and the regulating flag of ``core_o``
       is high exactly in mode Regulate
   * - ``BypassAllCores``
     - single
     - ``bypass_o`` is high exactly when every core of the cluster is in
       mode Bypass
   * - ``SettingsInRange``, ``CopyInRange``
     - single
     - LOWER is at most UPPER and COARSE and RAMP are not zero, in the
       settings and in the window copy
   * - ``BoostInRange``
     - single
     - Wb is 1 to 4 and THRESHOLD is not zero
   * - ``HoldInRegulate``
     - single
     - ``hold`` is zero unless the core is in mode Regulate
   * - ``BoostTo255``
     - concurrent
     - B without X in cycle t gives count 255 in cycle t+1, and the hold
       HOLD if the mode is then Regulate
   * - ``HoldAt255``
     - concurrent
     - ``hold`` > 0 without X and with mode' Regulate gives count 255 and
       ``hold`` - 1 or HOLD in cycle t+1
   * - ``ChargeAtMost``
     - single
     - ``charge`` is at most R_low of the cycle before
   * - ``AddsInRange``
     - single
     - every registered sum of core events is at most the number of cores of
       the cluster
   * - ``ClearTwoEdges``
     - concurrent
     - a pulse on ``clear_i[c]`` in cycle t leaves each count at the
       additions of cycle t in cycle t+2

LDO proof
---------

The LDO proof runs with SymbiYosys (``dv/formal/ldo``) on one cluster of one
core, with every input free except the ranges of the settings and the
LDO_LIMIT rule of section `LDO settings`_. It proves
that the count stays between the floor and 255 in Regulate and is 255 in
Bypass, that it moves only by the steps of section `Fast loop`_, that it is
255 in the cycle after an emergency, that u stays within L_ldo, that
``vref_o`` equals R_low of the cycle before less u (so the clamp never acts),
that ``NoFallWithRail`` holds, that each of the six counts adds its event
and saturates as in section `Counts and clear`_, and the single-expression
assertions of section `LDO checks`_. With the hint free it proves that a
boost without an emergency gives count 255 in the next cycle and the hold
HOLD in regulation, that the count stays 255 while the hold runs, that an
emergency wins over a boost, that the hold is zero outside regulation, that
a boost comes only from a rise of at least THRESHOLD over Wb cycles with
the boost and the core enabled, and that the charge follows section
`Charged supply`_. A cover task of the same job reaches regulation below
255 legs, a step onto the floor, an emergency from regulation, the ramp, a
rail fall with the reference held, a boost from regulation below 255 legs,
a hold that runs out and the fast loop that resumes after it.
