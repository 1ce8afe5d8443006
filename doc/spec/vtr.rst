Voltage trimming (pmc_vtr)
==========================

The trimming unit lowers the rail of a cluster by whole VID steps while its
monitors show more timing margin than a target, and raises it again when they
show less. Each cluster keeps its minimum calibrated monitor code over an
observation window of interval strobes, and at the end of a window in which
the cluster was settled, quiet and free of warnings it compares that minimum
with a band of two target codes. A warning edge backs the rail off at once and
an emergency removes the trim. The unit decides each change of the trim t and
sends it to the sequencer as a command. The sequencer keeps t per domain,
because it alone knows the entry in force and the rail range (section
`Sequencer (pmc_seq)`_). Each cluster has its own window, hold-off and counts,
and no logic is shared between clusters. The uncore has no monitors and is
never trimmed.

The unit also serves per-core LDO control (section `Per-core LDO control
(pmc_ldo)`_). It tells pmc_ldo in every cycle where each cluster's window
stands (``window_o``), and when pmc_ldo reports that every core of a cluster
regulates with margin (``transfer_ok_i``), a window end inside the target band
lowers the rail by one step, so that the trim the cores share moves into the
rail.

Ports
-----

The unit's ports are listed below. The settings come from VTR_CTRL,
VTR_LIMIT, VTR_TARGET and VTR_WINDOW through ``cfg_i``, and section
`Trim settings`_ gives the cycle in which each one applies.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - 8 x ``vtr_cluster_t``
     - ENABLE, LIMIT, LOWER, UPPER, WINDOW, BACKOFF and HOLDOFF per cluster
   * - ``strobe_i``
     - in
     - 1
     - interval boundary strobe from pmc_pwe, one cycle per interval
   * - ``cluster_min_i``
     - in
     - 8 x U8
     - live minimum calibrated code per cluster from the minimum pipeline of
       pmc_cpm (``cluster_live``)
   * - ``warning_i``, ``emergency_i``
     - in
     - 128 each
     - registered warning and emergency flag per monitor from pmc_cpm, the
       same flags that pmc_drp takes
   * - ``droop_busy_i``
     - in
     - 8
     - droop state machine of the cluster is not idle (``busy_o`` of pmc_drp)
   * - ``seq_i``
     - in
     - 8 x ``seq_trim_t``
     - trim state of domains 0 to 7 from pmc_seq
   * - ``clear_i``
     - in
     - 8
     - count clear per cluster, a one-cycle pulse from VTR_CLEAR
   * - ``transfer_ok_i``
     - in
     - 8
     - every core of the cluster regulates and none has a window minimum
       below the LOWER of LDO_TARGET (``transfer_ok_o`` of pmc_ldo)
   * - ``cmd_o``
     - out
     - 8 x ``trim_cmd_e``
     - trim command per cluster, to pmc_seq
   * - ``window_o``
     - out
     - 8 x ``vtr_window_t``
     - window flags per cluster, to pmc_ldo (section `Window flags`_)
   * - ``status_o``
     - out
     - 768
     - lowered, raised and back-off counts per cluster, in the layout of
       ``vtr_status_t``

``cmd_o`` is combinational from the unit's own registers, the registered
flags and the inputs from pmc_seq and pmc_pwe, and pmc_seq applies it on the
edge that ends the same cycle. The unit reads the fields ``settled``,
``backoff_ack``, ``trim`` and ``deeper`` of ``seq_i``, and pmc_seq must drive
them without a combinational path from ``cmd_o`` to avoid a loop.
``implied``, ``untrimmed`` and ``memory`` go to the register block only.
``window_o`` is combinational like ``cmd_o``. ``transfer_ok_i`` comes from
the flops of pmc_ldo and is used in the same cycle, and pmc_ldo must drive it
without a combinational path from ``window_o``.

The sequencer's trim state of one domain is listed below. It is defined by
pmc_seq and repeated here because every decision of the unit depends on it.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Width
     - Meaning
   * - ``settled``
     - 1
     - the domain is idle at its goal entry with the trimmed VID reached,
       with trimming of the domain enabled and no commit, transition or error
       under way
   * - ``backoff_ack``
     - 1
     - one-cycle pulse in the cycle in which the acknowledge of a rail
       request raised for a back-off arrives
   * - ``trim``
     - 5
     - trim t that pmc_seq holds for the goal entry (VTR_STATUS.TRIM)
   * - ``implied``
     - 8
     - trim implied by the rail range, max(0, VID_e - vid_low), zero while
       the point is not known (VTR_STATUS.IMPLIED)
   * - ``untrimmed``
     - 1
     - the rail range meets the untrimmed table minimum, so a VTR_LIMIT write
       is accepted
   * - ``deeper``
     - 1
     - the trim memory of the goal entry is above ``trim``
   * - ``memory``
     - 5
     - the trim memory of the goal entry (VTR_STATUS.MEMORY)

Trimming parameters
-------------------

The unit is sized by the two parameters below. The widths above are those of
the defaults.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Parameter
     - Default
     - Meaning
   * - ``NumClusters``
     - 8
     - clusters, each with its own window, settings and counts
   * - ``MonitorsPerCluster``
     - 16
     - monitors per cluster, monitors 16c to 16c+15 belong to cluster c

Trim settings
-------------

The settings of cluster c are listed below with their register, range and
reset value. The register block refuses a VTR_WINDOW write with WINDOW or
BACKOFF out of range and a VTR_TARGET write with LOWER above UPPER, so the unit
only ever sees settings inside these ranges.

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 10 44

   * - Setting
     - Register
     - Range
     - Reset
     - Applies
   * - ENABLE
     - VTR_CTRL[c] [0]
     - 0, 1
     - 0
     - in the cycle in which it is presented
   * - L (LIMIT)
     - VTR_LIMIT[c] [4:0]
     - 0 to 31
     - 0
     - in the cycle in which it is presented
   * - LOWER
     - VTR_TARGET[c] [7:0]
     - 0 to UPPER
     - 0
     - from the next window
   * - UPPER
     - VTR_TARGET[c] [15:8]
     - LOWER to 255
     - 255
     - from the next window
   * - K (WINDOW)
     - VTR_WINDOW[c] [8:0]
     - 1 to 256
     - 4
     - from the next window
   * - B (BACKOFF)
     - VTR_WINDOW[c] [20:16]
     - 1 to 31
     - 2
     - read by pmc_seq at each back-off command
   * - H (HOLDOFF)
     - VTR_WINDOW[c] [31:24]
     - 0 to 255
     - 4
     - loaded at each back-off and emergency

LOWER, UPPER and K are copied into the window registers in every cycle in
which the window restarts (section `Observation window`_), so a write during a
window takes effect from the next one. L can change only while ENABLE is 0,
because the register block refuses any other VTR_LIMIT write. The reset
targets (LOWER 0, UPPER 255) never move the trim, because no minimum is above
255 or below 0.

Cluster state
-------------

Each cluster keeps the registers below, with their reset values.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 64

   * - Register
     - Width
     - Reset
     - Meaning
   * - ``count``
     - 9
     - 0
     - strobes seen in the current window
   * - ``minimum``
     - 8
     - 255
     - minimum of ``cluster_min_i`` over the current window before this
       cycle
   * - ``lag``
     - 2
     - 2
     - cycles left before the window takes its first minimum
   * - ``lower``, ``upper``
     - 8 each
     - 0, 255
     - target codes of the current window
   * - ``window``
     - 9
     - 4
     - K of the current window
   * - ``holdoff``
     - 8
     - 0
     - window ends left before t may rise again
   * - ``warned``
     - 1
     - 0
     - cluster warning W of the cycle before
   * - ``lowered``, ``raised``, ``backoffs``
     - 32 each
     - 0
     - counts of TrimLower, TrimRaise and TrimBackoff commands

In cycle t the unit forms the inputs below for cluster c. Every register is
updated on the edge that ends cycle t from the values of cycle t, so its new
value is seen in cycle t+1.

.. code-block:: text

   W     = OR of warning_i[16c .. 16c+15]           cluster warning
   E     = OR of emergency_i[16c .. 16c+15]         cluster emergency
   edge  = W and not warned                         rising edge of the warning
   m     = min(minimum, cluster_min_i[c])           window minimum up to cycle t
   quiet = ENABLE and settled and not droop_busy_i[c] and not W and not E
   end   = quiet and strobe_i and lag == 0 and (count == window - 1)
   step  = quiet and deeper and T < L and holdoff == 0 and not end

W and E are the flags of the calibrated codes of cycle t-1 (section `Input
flops and calibration`_). ``warned`` is updated in every cycle, whether or not
ENABLE is set, so a warning that is already high when trimming is enabled
gives no edge.

Observation window
------------------

A window collects the minimum code of a cluster over K interval strobes in
which the cluster stayed settled, idle and without warning. It restarts in
every cycle in which the cluster is not quiet and in the cycle in which it
ends. A restart in cycle t clears the count, sets the minimum to 255, loads
the lag with 2 and copies LOWER, UPPER and K of cycle t into the window
registers, so the window that follows starts in cycle t+1. While the lag is
not zero the window neither takes a minimum nor counts a strobe (section
`Minimum lag`_).

.. code-block:: text

   restart = not quiet or end or step

   if restart:         count = 0, minimum = 255, lag = 2
                       lower = LOWER, upper = UPPER, window = K
   else if lag != 0:   lag = lag - 1
   else:               count = count + strobe_i, minimum = m

A window therefore restarts in any cycle in which trimming is disabled,
``settled`` is low, the droop state machine is busy, or the warning or
emergency of the cluster is high, and in the cycle of a memory step. Every
command other than TrimKeep is issued in such a cycle or at a window end, so
every command restarts the window. A
strobe in the cycle of a restart or in the two cycles after it is not
counted. The window ends in the cycle of its K-th counted strobe, provided the
cluster is still quiet in that cycle, and every window that ends is a counted
window. Its minimum is m of that cycle, the smallest ``cluster_min_i`` over
the cycles from the third after its restart to the cycle of its end.
``count`` never exceeds K - 1.

A window is at least one interval long. With K = 1 it ends at the first strobe
that comes three or more cycles after its restart. A cluster that stays quiet
has one window end every K intervals.

Minimum lag
-----------

The minimum pipeline runs two cycles behind the flags. ``cluster_min_i`` in
cycle t holds the minimum of the calibrated codes of cycle t-3, while W and E
in cycle t are the flags of the calibrated codes of cycle t-1 (section
`Minima`_). The lag of two cycles after each restart aligns the two, so a
window that restarts in cycle r and ends in cycle e holds the minimum of the
codes of cycles r to e-3, every one of which its own quiet test has seen
(the flags of cycles r+1 to e). The codes of cycles e-2 and e-1 fall into the
next window, whose quiet test has seen them as well. A code at or below the
warning threshold therefore never reaches the minimum of a window, so the
window after a warning measures the margin after the back-off alone.

Decisions
---------

In every cycle each cluster issues exactly one command, chosen by the first
rule that applies. T is ``seq_i[c].trim``, L is the LIMIT setting and H the
HOLDOFF setting of cycle t.

.. code-block:: text

   if not ENABLE:                cmd = TrimClear
   else if E:                    cmd = TrimClear
   else if edge:                 cmd = TrimBackoff
   else if backoff_ack and W:    cmd = TrimBackoff
   else if end and m > upper and T < L and holdoff == 0:
                                 cmd = TrimLower
   else if end and m < lower and T > 0:
                                 cmd = TrimRaise
   else if end and m >= lower and transfer_ok_i[c] and T < L and holdoff == 0:
                                 cmd = TrimLower          transfer
   else if quiet and deeper and T < L and holdoff == 0:
                                 cmd = TrimLower          memory step
   else:                         cmd = TrimKeep

   holdoff' = 0                        if not ENABLE
            = H                        else if E or cmd == TrimBackoff
            = max(0, holdoff - 1)      else if end
            = holdoff                  otherwise

The rules are as follows, highest priority first.

1. With ENABLE at 0 the command is TrimClear in every cycle, nothing is
   counted and the hold-off is zero, so trimming starts afresh when it is
   enabled again.
2. An emergency of the cluster gives TrimClear, restarts the window and loads
   the hold-off with H. It is not counted. An emergency that lasts several
   cycles reloads the hold-off in each of them.
3. A rising edge of the cluster warning gives TrimBackoff, restarts the window,
   loads the hold-off with H and counts one back-off.
4. A back-off acknowledge from pmc_seq while the cluster warning is still
   high gives one more TrimBackoff, with the same restart, hold-off and count.
   A persisting warning thus walks the rail up by one back-off per
   acknowledged back-off raise, no faster than the regulator answers.
5. At a window end, a minimum above ``upper`` gives TrimLower if T < L and the
   hold-off is zero, a minimum below ``lower`` gives TrimRaise if T > 0, and
   any other case gives TrimKeep unless rule 6 or 7 applies. Only TrimLower
   and TrimRaise are counted. The hold-off counts down by one at every
   window end, whatever the command.
6. At a window end that rule 5 leaves with a minimum at or above ``lower``,
   TrimLower is issued as a transfer if ``transfer_ok_i[c]`` is high, T < L
   and the hold-off is zero. pmc_ldo raises ``transfer_ok_i[c]`` only while
   all eight cores of the cluster regulate, each with its own window minimum
   at or above the LOWER of LDO_TARGET, so the rail can give up one step and
   every core trim falls by one with it. A transfer is counted as a TrimLower and
   restarts the window like any window end. A minimum above ``upper`` gives
   the TrimLower of rule 5, which is not a transfer.
7. While the cluster is quiet and pmc_seq reports that the trim memory of
   the goal entry is deeper than t (section `Trim memory`_ of the sequencer),
   TrimLower is issued as a memory step if T < L and the hold-off is zero,
   at a window end or in any other cycle. It restarts the window and is
   counted as a TrimLower. The step lowers the rail, so the domain is not
   settled again until the trim decrease is acknowledged, and the next step
   waits for it. Steps end when t reaches the memory, and a warning edge or
   an emergency ends them at once, because the TrimBackoff or TrimClear that
   they give clears the memory.

A minimum exactly at either target keeps t, unless rule 6 or 7 applies.
With ``transfer_ok_i`` low, as it is while LDO control is disabled, rule 6
never applies and the unit decides as before. The hold-off is counted in window
ends, so after a back-off or an emergency at least H windows end before t can
rise. H = 0 gives no hold-off. The hold-off never blocks TrimRaise. A back-off
or an emergency that comes while the cluster is not settled is issued all the
same, and pmc_seq applies it to the t of the goal entry.

Window flags
------------

``window_o[c]`` shows pmc_ldo in every cycle where the window of cluster c
stands, so that each core can keep a window of its own that restarts, takes
minima and ends in exactly the same cycles. The fields are listed below, each
for cycle t.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - ``restart``
     - the window restarts, ``not quiet or end or step`` of section
       `Observation window`_
   * - ``take``
     - the window takes m as its minimum, ``not restart and lag == 0``
   * - ``last``
     - a counted window ends (``end``)
   * - ``lower``
     - the command is TrimLower, from any rule
   * - ``transfer``
     - that TrimLower comes from rule 6, the transfer

``last`` is always accompanied by ``restart``, and ``take`` never is.
``transfer`` implies ``lower`` and ``last``. ``last`` is high only while
ENABLE and ``settled`` are high, which pmc_ldo relies on to raise a core trim
only while pmc_seq is settled. The flags are formed from the
same terms as ``cmd_o``, so they hold in every cycle, including the cycles in
which ENABLE is 0 (``restart`` high, every other flag low).

Commands
--------

pmc_seq applies the command of cluster c to the t of domain c on the edge
that ends the cycle in which it is issued, by the rules of section `Trim
rules`_. In short, TrimKeep leaves t, TrimLower adds one step while t is
below L, TrimRaise takes one step off, TrimBackoff takes at least one step
off and aims the rail B steps above the high end of its range, and TrimClear
sets t to zero. ENABLE at 0 holds t at zero.

A command in a cycle in which the goal entry or the wanted point changes is
overridden by the transition rules of pmc_seq. The unit issues TrimLower only
in a cycle with ``settled`` high and T < L, and TrimRaise only with T > 0.
The counts count the commands issued, so a TrimLower that pmc_seq ignores
because of a transition in the same cycle is still counted. A warning flag
that rises in cycle w (from the monitor codes in the input flops in cycle
w-1) gives TrimBackoff in cycle w, and t has fallen in cycle w+1 unless it was
already zero.

Command encoding
----------------

``trim_cmd_e`` is one-hot, with one bit for each command other than TrimKeep,
as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Command
     - Bit
     - Value of bits 3 to 0
   * - TrimKeep
     - none
     - 0000
   * - TrimLower
     - 0
     - 0001
   * - TrimRaise
     - 1
     - 0010
   * - TrimBackoff
     - 2
     - 0100
   * - TrimClear
     - 3
     - 1000

Each bit is set by its own rules of section `Decisions`_ and held low by every
bit of higher priority, so at most one bit is set in any cycle. The back-off
and clear bits are formed from ENABLE, E, W, ``warned`` and the back-off
acknowledge alone, without the window decision, so that the drop of a queued
trim decrease that pmc_seq makes on a back-off in the same cycle does not
wait for it.

Hunting
-------

If the target band (UPPER - LOWER) is narrower than the change of the
cluster's minimum code for one VID step, the minimum can step over the band.
A window that ends above UPPER at t then gives TrimLower, and the window
after it ends below LOWER at t + 1 and gives TrimRaise, so t alternates
between two values every window and the lowered and raised counts both grow
by one every two windows. This is allowed and is not prevented. Each step is a
rail move, during which ``settled`` is low and the window waits. With steady
codes, a band at least as wide as one step's code change lets t settle at a
single value.

Convergence
-----------

With steady codes, no warning and a band at least as wide as one step's code
change, t moves by one step per counted window until the window minimum
falls inside the band. A cluster that starts at t0 with no hold-off running
therefore rests at its final trim t* after at most |t* - t0| + 1 counted
windows, plus one more when it starts with a new goal entry, because one
window can still end at the old entry before the transition takes effect.
Each counted window lasts K intervals after its two lag cycles, and each step
adds the rail move that follows it (the regulator's ramp and acknowledge,
during which ``settled`` is low). The time to rest is thus at most that
number of windows times (K x N + 3 + the move time) cycles, with N the
interval length. A hold-off adds H window ends after each back-off or
emergency.

Counts and clear
----------------

Each cluster counts its TrimLower, TrimRaise and TrimBackoff commands in three
32-bit counts that saturate at 2^32 - 1. They are read as VTR_LOWERED[c],
VTR_RAISED[c] and VTR_BACKOFFS[c]. A command issued in cycle t is counted at
the end of cycle t, so the new count is visible from cycle t+1. A pulse on
``clear_i[c]`` in cycle A (the completion cycle of a VTR_CLEAR write with bit
c set, which stays writable under the lock) restarts all three counts of the
cluster, and a command in the same cycle counts after the clear. For each
count N with its command X:

.. code-block:: text

   N' = (1 if cmd == X else 0)     if clear_i[c]
      = min(2^32 - 1, N + 1)       else if cmd == X
      = N                          otherwise

A clear has no effect on the window, the hold-off or the command.

Same-cycle cases
----------------

The outcome wherever two events meet on one cluster in the same cycle t is
given below. Every case follows from the priority of section `Decisions`_.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - the K-th strobe of a window and W high
     - no window end. A rising W gives TrimBackoff, a W that was already high
       gives TrimKeep unless a back-off acknowledge comes with it. The window
       restarts, and the hold-off does not count down.
   * - the K-th strobe and ``settled`` low or the droop busy
     - no window end, TrimKeep, the window restarts and the hold-off does not
       count down
   * - an emergency and a warning edge
     - TrimClear, no back-off is counted, and the hold-off is loaded. The edge
       is taken up by ``warned``, so a warning that outlasts the emergency
       gives no later back-off except through an acknowledge.
   * - an emergency and a back-off acknowledge with W high
     - TrimClear, no back-off is counted
   * - a warning edge and a back-off acknowledge
     - one TrimBackoff and one count
   * - a back-off acknowledge with W low
     - ignored. The command follows the lower rules, so a window can end in
       this cycle if the cluster is quiet.
   * - a clear and a command of the cluster
     - the count of that command is 1 in cycle t+1 and the other two are 0
   * - ENABLE written to 0 during a window
     - from the first cycle with ENABLE at 0 the command is TrimClear and the
       window restarts in every cycle. The hold-off is zero from the cycle
       after, and the counts keep their values.
   * - ENABLE written to 1
     - the first window starts in the first cycle with ENABLE at 1, with the
       targets and K of the cycle before
   * - a write of VTR_TARGET or VTR_WINDOW during a window
     - the window ends with the LOWER, UPPER and K that it started with. A
       new H applies at the next back-off or emergency, and a new B at the
       next TrimBackoff.
   * - the K-th strobe and a goal change in pmc_seq
     - ``settled`` is low in a cycle with a goal change, so the window does
       not end and restarts, and no TrimLower meets a transition
   * - a transfer due and a warning edge
     - W is high, so the cluster is not quiet and no window ends. The
       command is TrimBackoff, ``last`` and ``transfer`` are low and the
       hold-off is loaded, which blocks transfers for the next H window ends.
   * - a transfer due with t = L
     - TrimKeep, with ``last`` high and ``transfer`` low. A memory step is
       blocked by the same limit.
   * - a transfer due with the hold-off running
     - TrimKeep, with ``last`` high and ``transfer`` low, and the hold-off
       counts down by one
   * - a transfer due with the cluster minimum below LOWER
     - TrimRaise if T > 0, else TrimKeep. ``transfer`` is low in both cases.
       pmc_ldo checks each core's minimum against the LOWER of LDO_TARGET,
       so ``transfer_ok_i`` can be high while the cluster minimum is below
       the LOWER of VTR_TARGET, and the cluster minimum then decides.
   * - a transfer due and the trim memory deeper
     - one TrimLower, flagged as a transfer, and counted once

Reset
-----

While reset is asserted every register of the unit holds the reset value of
section `Cluster state`_. ENABLE resets to 0 in the register block, so
``cmd_o`` is TrimClear for every cluster and the counts read 0. With every
ENABLE at 0 the unit only ever issues TrimClear, and pmc_seq behaves exactly
as in release 1.0.

A reset of the controller alone leaves each rail where the regulator holds
it. After the reset the operating point is unknown and the trims are zero,
and the first transition of each domain sets the lowest frequency before its
voltage (section `Sequencer (pmc_seq)`_). From the reset until that first
transition a trimmed rail is supervised by the droop response only. Before a
planned reset, software must therefore clear VTR_CTRL[c].ENABLE of every
cluster and wait until VTR_STATUS[c] reads TRIM = 0 and IMPLIED = 0 for every
cluster. TRIM reads 0 within a few cycles of the disabling write, while
IMPLIED reads 0 only once the rail has been raised back to the table VID and
the raise acknowledged, so TRIM alone does not show that the rail is back.

Trimming checks
---------------

The rules above run as assertions in every simulation. Each rule that a proof
needs is also written as a single-expression assertion, which the formal build
keeps, and the concurrent forms are left out of it. The assertions of the unit
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Assertion
     - Form
     - Rule
   * - ``SettingsInRange``
     - single
     - K is 1 to 256, B is 1 to 31 and LOWER is at most UPPER
   * - ``CommandLegal``
     - single
     - the command is one of the five values of ``trim_cmd_e``, so at most
       one bit is set
   * - ``ClearWhenOffOrEmergency``
     - single
     - TrimClear exactly when ENABLE is 0 or E is high
   * - ``BackoffOnWarning``
     - single
     - TrimBackoff exactly when ENABLE is set, E is low, W is high and either
       ``warned`` is low or a back-off acknowledge arrives
   * - ``LowerAtWindowEnd``
     - single
     - TrimLower only with the hold-off zero and T < L, either at a window
       end with m > ``upper``, at a window end with m >= ``lower`` and
       ``transfer_ok_i``, or as a memory step (quiet and ``deeper``)
   * - ``TransferAtWindowEnd``, ``TransferInBand``
     - single
     - ``transfer`` only with TrimLower at a window end, ``transfer_ok_i``
       high and m from ``lower`` to ``upper``, and always in that case when
       T < L and the hold-off is zero
   * - ``WindowFlags``, ``WindowLastSettled``
     - single
     - ``last`` implies ``restart``, ENABLE and ``settled``, ``take``
       excludes ``restart`` and ``lower`` is exactly the TrimLower command
   * - ``RaiseAtWindowEnd``
     - single
     - TrimRaise only at a window end with T > 0 and m < ``lower``
   * - ``KeepInWindow``
     - single
     - no command other than TrimKeep while the cluster is quiet, no window
       ends and no memory step is due
   * - ``CountInWindow``, ``TargetsOrdered``
     - single
     - ``count`` is below ``window``, ``window`` is 1 to 256 and ``lower`` is
       at most ``upper``
   * - ``QuietHoldoffOff``
     - single
     - with ENABLE at 0 the next hold-off is zero
   * - ``WindowRestarts``
     - concurrent
     - a restart gives ``count`` 0 and ``minimum`` 255 in the next cycle
   * - ``HoldoffLoads``, ``HoldoffCountsDown``
     - concurrent
     - a back-off or an emergency with ENABLE set loads H, a window end lowers
       a nonzero hold-off by one
   * - ``CountsLowered``, ``CountsRaised``, ``CountsBackoffs``, ``ClearCountsAfter``
     - concurrent
     - the count rules of section `Counts and clear`_

The trimming proofs run with SymbiYosys (``dv/formal/vtr``) on one cluster of
two monitors, with every input free except for the rules below, which the
register block and pmc_seq guarantee. ``transfer_ok_i`` is free in every
cycle, which covers whatever pmc_ldo drives. The rules are as follows:

* K is 1 to 256, B is 1 to 31 and LOWER is at most UPPER,
* L changes only while ENABLE is 0, in the cycle of the change and the cycle
  before,
* a transition to a lower entry goes to a VID no higher than that of the goal
  entry, because a commit of a table whose VID falls from one entry to the
  next is refused,
* the goal entry is one of the four entries that the proof builds, because
  pmc_seq keeps its goal entry inside its table, and the forget input and the
  goal entry are otherwise free.

The proof tasks are listed below. ``decisions`` and ``trim`` are unbounded
(``abc pdr``), and each ends within about six minutes.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Task
     - Scope and properties
   * - ``decisions``
     - pmc_vtr alone. Every single-expression assertion of the unit, a
       restart or a command other than TrimKeep giving ``count`` 0 and
       ``minimum`` 255 in the next cycle (``RestartClearsWindow``,
       ``CommandRestartsWindow``), ``take`` giving the window minimum m in
       the next cycle (``TakeKeepsMinimum``), and the count rules of section
       `Counts and clear`_ (``LoweredCounted``, ``RaisedCounted``,
       ``BackoffsCounted``).
   * - ``trim``
     - pmc_vtr driving the trim register of one domain of pmc_seq
       (``pmc_seq_trim``), with the register's other inputs free (settled,
       transitions, VIDs, the high end of the rail range, forced zero). The
       four properties of the trim below and the register's own assertions.
   * - ``reach``
     - cover of a rise of t from above zero, a fall of t after a warning edge
       to a value above zero, t at L, a TrimRaise at a window end, a back-off
       on an acknowledge, a window end at which the hold-off blocks
       TrimLower, a transfer and a memory step, each within 24 cycles.

The properties of the trim t are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Rule
   * - ``TrimWithinLimit``
     - t is never above L (and never below 0, as it is unsigned)
   * - ``TrimRisesAtWindowEnd``
     - t rises only in the cycle after a cycle in which TrimLower was issued,
       at a window end (a transfer included) or as a memory step, so only
       with the cluster quiet,
       the hold-off zero and, outside a window end, the memory deeper
   * - ``TrimHoldsOnWarning``
     - t in the cycle after a rising edge of W is not above t in the cycle of
       the edge
   * - ``TrimFallsAfterWarning``
     - after a rising edge of W in cycle w with t above zero in cycle w, t in
       cycle w+1 is below t in cycle w
   * - ``MemoryWithinLimit``
     - every memory value is at most L
   * - ``MemoryZeroWhileDisabled``, ``MemoryZeroAfterCommand``,
       ``MemoryZeroAfterForget``
     - every memory value is 0 in the cycle after trimming was disabled, after
       TrimBackoff or TrimClear, and after a forget cause of pmc_seq
   * - ``MemoryWrittenWhenSettled``
     - a memory value changes only to 0, or to the new t in a cycle in which
       the domain was settled at that entry
