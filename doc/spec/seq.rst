Sequencer (pmc_seq)
===================

The sequencer keeps a 32-entry P-state table per domain, selects an entry for
every domain whenever the allocator publishes grants and moves the domain's
rail and divider to it through the regulator and clock generator handshakes. Voltage rises before
frequency, and frequency falls before voltage. The unit is built with the
parameter ``NumDomains`` (9 in ``pmc_top``, 2 for the proof), and domain d
always drives rail d and divider d.

Each domain is controlled towards a wanted point (a divider value and a VID)
by a set of step rules that are evaluated every cycle. The rules never let
the possible rail voltage fall below what the possible divider value needs,
so a new selection, a commit or an error can change the wanted point at any
time without a special abort path.

Each cluster domain can run its rail a number of VID steps below the table
VID of its entry, the trim t that pmc_vtr adjusts from the cluster's monitor
margin (section `Trim of a domain`_). With trimming disabled, the reset
state, t is zero and the unit behaves as described without it.

The cores of a cluster domain can run below the rail on their own LDOs
(section `Per-core LDO control (pmc_ldo)`_). The unit then raises no divider
of the domain until pmc_ldo reports every core of the cluster in bypass, and
it tells pmc_ldo when to bring the cores back to bypass (section `LDO
hold`_). With every core in bypass, the reset state, the unit behaves as
described without LDO control.

Ports
-----

The unit has two parameters. ``NumDomains`` (N) is 9 in ``pmc_top``, and
``Entries`` is the number of table entries in use per domain, 32 in
``pmc_top`` and 4 in the proof. The unit's ports are listed below. Arrays are
indexed by domain.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``enable_i``
     - in
     - 1
     - CTRL.ENABLE
   * - ``request_i``
     - in
     - N x U5
     - SEQ_REQUEST, highest entry the operating system allows
   * - ``ack_timeout_i``, ``ready_timeout_i``, ``div_timeout_i``
     - in
     - U24 each
     - SEQ_ACK_TIMEOUT, SEQ_READY_TIMEOUT, SEQ_DIV_TIMEOUT in cycles
   * - ``grant_valid_i``
     - in
     - 1
     - pulse, a budget pass has completed and ``grant_i`` holds its grants
   * - ``grant_drop_i``
     - in
     - 1
     - pulse, an alert pass has started and ``grant_i`` holds the floors
   * - ``grant_i``
     - in
     - N x U9.7
     - published grant per domain
   * - ``hysteresis_i``
     - in
     - U4
     - SEQ_HYSTERESIS, margin shift S of a raise
   * - ``droop_busy_i``
     - in
     - N
     - pmc_drp of the cluster is not idle (the uncore bit is tied low)
   * - ``table_i``, ``table_o``
     - in, out
     - ``table_req_t``, ``table_rsp_t``
     - table bus from pmc_reg for the PST shadows
   * - ``commit_i``
     - in
     - N
     - P-state commit pending (PST_COMMIT), a level
   * - ``commit_o``
     - out
     - N x ``commit_rsp_t``
     - one-cycle done, refused or failed answer per commit
   * - ``error_clear_i``
     - in
     - 3N
     - W1C pulses for SEQ_ERROR, bits [N-1:0] acknowledge timeout,
       [2N-1:N] ready timeout, [3N-1:2N] divider timeout
   * - ``clear_i``
     - in
     - 1
     - SEQ_CLEAR pulse, clears ``bad_ack_o``
   * - ``div_req_o``, ``div_value_o``
     - out
     - N, N x U8
     - divider request strobe and value, from flops
   * - ``div_ack_i``, ``div_ack_value_i``
     - in
     - N, N x U8
     - divider acknowledge strobe and applied value
   * - ``vr_req_valid_o``, ``vr_req_ready_i``
     - out, in
     - 1 each
     - regulator request handshake
   * - ``vr_req_rail_o``, ``vr_req_vid_o``, ``vr_req_tag_o``
     - out
     - U4, U8, U4
     - rail, VID and tag of the request, from flops
   * - ``vr_ack_valid_i``, ``vr_ack_rail_i``, ``vr_ack_tag_i``
     - in
     - 1, U4, U4
     - regulator acknowledge
   * - ``oppoint_o``
     - out
     - N x ``oppoint_t``
     - known flag and both ends of the rail range, each with its VID,
       V squared and 1/V
   * - ``demand_o``
     - out
     - N x U9.7
     - nominal power of the entry at ``request_i``, to pmc_bud
   * - ``div_failed_o``
     - out
     - N
     - divider timeout error bit, to pmc_drp
   * - ``vid_falling_o``
     - out
     - N
     - a rail decrease of the domain is queued or waiting for its
       acknowledge, to pmc_lim
   * - ``domain_status_o``
     - out
     - N x ``seq_domain_status_t``
     - SEQ_STATE fields
   * - ``ack_timeout_o``, ``ready_timeout_o``, ``div_timeout_o``
     - out
     - N each
     - SEQ_ERROR bits
   * - ``trim_cmd_i``
     - in
     - N x ``trim_cmd_e``
     - trim command per domain from pmc_vtr, one-hot as given in section
       `Command encoding`_, applied at the end of the cycle
   * - ``trim_enable_i``
     - in
     - N
     - VTR_CTRL.ENABLE per domain (the uncore bit is tied low)
   * - ``trim_limit_i``
     - in
     - N x U5
     - VTR_LIMIT, trim limit L
   * - ``trim_backoff_i``
     - in
     - N x U5
     - VTR_WINDOW.BACKOFF, back-off step B (1 to 31)
   * - ``trim_o``
     - out
     - N x ``seq_trim_t``
     - trim state per domain, to pmc_vtr and VTR_STATUS
   * - ``ldo_bypass_i``
     - in
     - N
     - every core of the cluster is in bypass (``bypass_o`` of pmc_ldo, the
       uncore bit tied high)
   * - ``ldo_hold_o``
     - out
     - N
     - the cores of the cluster must return to bypass (section `LDO hold`_),
       from a flop, to pmc_ldo. The uncore bit is not used.
   * - ``bad_ack_o``
     - out
     - U32
     - SEQ_BAD_ACK
   * - ``timeout_event_o``, ``bad_ack_event_o``, ``div_timeout_event_o``
     - out
     - 1 each
     - one-cycle pulses for VR_TIMEOUT, VR_BAD_ACK and DIV_TIMEOUT

P-state tables
--------------

Each domain has two banks of 32 rows, one active and one shadow, selected by
a bank bit per domain that resets to 0 (bank 0 active). A row holds the
fields below, in the layout of the PST table registers.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits of the 64-bit row
     - Format
   * - VID
     - [7:0]
     - U8
   * - divider
     - [15:8]
     - U8
   * - nominal power
     - [31:16]
     - U9.7 W
   * - V squared
     - [47:32]
     - U1.15
   * - 1/V
     - [63:48]
     - U2.14

The rows sit in three single-port RAMs of 256 x 64. Bank b of domain d is
placed in RAM ``(d + b) mod 3`` at row ``32 x (3b + d div 3) + entry``, so the
two banks of a domain are always in different RAMs and a bank copy reads one
RAM while it writes the other. The RAMs are not reset, and no row is used
before the first commit of its domain has been checked.

The nominal-power column of the active bank is mirrored in flops, together
with the divider of entry 0 (the lowest table frequency). For the clusters,
domains 0 to 7, the VID column of the active bank is mirrored as well (8 x 32
x 8 bits). Both columns are staged while the commit check reads the shadow and
loaded in the cycle of the bank flip. The mirror resets to zero. The sequencer
reads the RAM only to fetch the row of a domain's goal entry, and while a
trimmed rail is blocked by a timeout, the row of its floor entry (section
`Timeouts and errors`_).

P-state table bus
-----------------

pmc_reg reaches the shadow banks over the table bus. A request holds
``table_i.valid`` high with ``write``, ``address`` and ``write_data`` stable
until the cycle in which ``table_o.ready`` is high. That cycle ends the access
and carries ``read_data`` for a read. The word address is the APB byte
address minus 0x4000, divided by 4. Its bits [9:6] give the domain, [5:1] the
entry and [0] the word. Word 0 reads row bits [31:0] and word 1 row bits
[63:32]. A write reads the whole shadow row, replaces one word and writes the
row back. An access to a domain of N or more, or to an entry of ``Entries`` or
more, reads zero and writes nothing.

Cycle v below is the first cycle of a request, the cycle in which ``valid``
rises or the cycle after the ``ready`` of the request before it. If the table
engine is idle in cycle v, a read or a write ends with ``ready`` in cycle
v+3, and the engine takes no new job before cycle v+5. The engine runs one
job at a time, and when idle it takes, in this order of priority, the bank
copy of the addressed domain if one is waiting, the table access, any other
bank copy (lowest domain first), and any commit check (lowest domain first).
A check or a copy holds the engine for J = ``Entries`` + 3 cycles (35 in
``pmc_top``), and a new job starts in the cycle after the engine becomes
idle. Goal row fetches only use RAM cycles that the engine leaves free, so
they never delay a table access.

A request can wait for at most one running job and then for the copy of its
own domain. No second copy of that domain can become due in between, because
a copy needs a flip, a flip needs a passed check, and the waiting access
goes ahead of every check. Every request therefore ends with ``ready`` at the
latest in cycle v + 2J + 4, which is v+74 in ``pmc_top`` and within the
96-cycle limit (``TableWaitMax``) of section `APB4`_. The unit asserts this
bound. A read of a domain whose copy is waiting returns data only after the
copy, so it always returns the committed table or what was written since.

Selection
---------

Every pulse of ``grant_valid_i`` or ``grant_drop_i`` in cycle t starts a
selection for every domain, with ``grant_i``, ``request_i`` and
``hysteresis_i`` as they are in cycle t and the mirror of the active bank in
cycle t. The allocator raises ``grant_valid_i`` when a pass publishes its
budget and grants together, and ``grant_drop_i`` only at the start of an
alert pass.

The selection has a hysteresis, so that the ripple which noise leaves on the
grants does not move a domain between two entries on every pass. A decrease
follows the grant at once, while a raise above the previous selection needs
the grant to cover the new entry's nominal power with a margin. For domain
d, let G be ``grant_i[d]``, R be ``request_i[d]``, S be ``hysteresis_i``
(SEQ_HYSTERESIS) and P the entry chosen by the previous selection of the
domain, 0 after reset. The raise threshold is

.. code-block:: text

   T = G - (G >> S)      if S != 0                  U9.7
   T = G                 if S = 0

and entry e qualifies when all of the following hold (unsigned compares on
16 bits):

* e <= R,
* nominal(e) <= G,
* e <= P, or e = R, or nominal(e) <= T.

The selected entry is the highest qualifying entry, or entry 0 if no entry
qualifies. It becomes P of the next selection, also when the domain ignores
or holds it as described below. With S = 0 the selection is the highest
entry at or below R whose nominal power fits G. At the reset
value S = 5 a raise needs a margin of 1/32 of the grant, about a quarter of
the nominal-power step between two entries of a typical table. The requested
entry R needs no margin, because the allocator caps every grant at its
nominal power (``demand_o``), so a domain with a budget to spare still
reaches it. A grant held down by BUD_CAP, on the other hand, raises the
domain only to entries that fit the cap less its margin. The domain takes
the selection as its goal entry at the end of cycle t+2, so SEQ_STATE shows
it from cycle t+3.

In the following example entries 28 to 31 have nominal powers of 40.0,
44.0, 48.0 and 52.0 W, every lower entry has less than 40.0 W, R = 31 and
S = 4. The rows are consecutive selections, starting from P = 29.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - G (W)
     - T (W)
     - Selected
     - Rule
   * - 49.0
     - 45.94
     - 29
     - entry 30 fits G but not T
   * - 51.5
     - 48.28
     - 30
     - entry 30 fits T
   * - 47.0
     - 44.06
     - 29
     - decrease, entry 30 no longer fits G
   * - 43.0
     - 40.31
     - 28
     - decrease, entry 29 no longer fits G
   * - 46.0
     - 43.13
     - 28
     - entry 29 fits G but not T

A selection replaces the goal entry in one step, and the step rules move the
domain from the point of its old goal row straight to the point of the new
one, with one divider request and one rail request. An ordinary budget
decrease therefore moves the domain from the entry its old grant selects to
the entry its new grant selects, and no entry below both is visited. The
exceptions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Path
   * - alert drop
     - Every domain moves towards the entry that fits its floor, and back up
       by the raise rule when the alert pass publishes.
   * - point not known (after reset, or a flip before the point is known)
     - The divider first goes to the divider of entry 0.
   * - checked commit waiting for its flip
     - The divider goes to the lower of the old and new rows' dividers at
       the goal entry.

A selection is ignored while ``enable_i`` is low or the domain's table is not
valid (no commit done since reset). While a commit of the domain is pending
(``commit_i[d]`` high), a selection at or below the goal entry is taken at
once, and a higher selection is held. The held selection is taken in the
cycle after the commit is answered, unless a newer selection replaced it.

``demand_o[d]`` is the mirror's nominal power of entry ``request_i[d]``,
registered, so it follows ``request_i`` and a bank flip one cycle later.

The goal row of every domain whose goal entry changed is fetched one domain
per cycle (section `Goal rows and wanted point`_). If the table engine leaves
the RAMs free, the k-th fetch of a selection (k = 1 for the first) is granted
in cycle t+2+k. A domain whose fetch is granted in cycle g and whose new goal
row has a lower divider than ``div_value_o[d]`` raises ``div_req_o[d]`` in
cycle g+3. The first divider request of a selection is thus high in cycle
t+6 at the earliest, which needs ``enable_i`` high, the domain's table valid,
no checked commit of the domain waiting, and the first domain fetched needing
a lower divider.

For the regulator alert the allocator drops in the cycle after the limiter
starts the alert pass, which gives the latency below. Cycle 0 is the cycle
that starts with the rising edge of ``clk_i`` at which ``vr_alert_i`` is
first sampled high, and the synchronized alert reaches the limiter in cycle
1.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - synchronized alert high in pmc_lim
     - 1
   * - ``budget_o.start`` of pmc_lim, alert pass
     - 2
   * - ``grant_drop_i`` (t above)
     - 3
   * - new goal entry in SEQ_STATE
     - 6
   * - first divider request of the selection (``div_req_o``), at the
       earliest as stated above
     - 9

The first divider request thus comes 8 cycles after the synchronized alert
reaches the limiter and 9 cycles after ``vr_alert_i`` is first sampled high.
The figures hold whenever the limiter starts an alert pass, which includes an
alert edge in the cycle in which the limiter issues a tick pass (limiter
section, Regulator alert).

Goal rows and wanted point
--------------------------

When a domain's goal entry changes, or its commit check passes, the unit
fetches the goal row from the active bank and, while a checked commit is
waiting for its flip, the row at the same entry from the shadow bank. One
fetch read is granted per cycle, round robin over the domains, and only in a
cycle in which the table engine does not use the RAM that holds the row. A
domain issues no request based on a goal row until the fetch of its current
goal entry has returned.

The wanted point of a domain is given below. While the point is not known
(after reset) the domain first goes to the lowest table frequency.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Condition
     - Wanted divider
     - Wanted VID
   * - point not known
     - divider of entry 0 (mirror)
     - VID of the goal row
   * - known, no checked commit waiting
     - divider of the goal row
     - VID of the goal row less t, not below 0
   * - known, checked commit waiting for its flip
     - lower of the two rows' dividers
     - higher of the two rows' VIDs

The VID of the table without the trim is the untrimmed wanted VID. It is
the wanted VID whenever t is zero, which holds while the point is not known
and while a checked commit waits. While the floor rule of section `Timeouts
and errors`_ applies, the wanted divider is the lower of the value above and
the divider of the floor row.

Rail range and divider bound
----------------------------

For every rail the unit keeps the range of VIDs the rail may be at, from
``vid_low`` to ``vid_high``. Each end holds the VID, V squared and 1/V of the
row that set it (``vid_low``, ``vsq_low``, ``vinv_low`` and ``vid_high``,
``vsq_high``, ``vinv_high``). For every divider it keeps ``div_high``, the
highest divider value that may be applied. They change as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Update
   * - reset
     - range 0 to 150, both ends with V squared 0xB852 (1.2 V) and 1/V
       0x8E39 (0.45 V), ``div_high`` = 255, point not known
   * - rail request raised for VID v
     - ``vid_low`` = min(``vid_low``, v), ``vid_high`` = max(``vid_high``,
       v), an end that moves taking the V squared and 1/V of the request, an
       end equal to v keeping its own
   * - matching acknowledge of the newest rail request
     - range collapses to the VID, V squared and 1/V of that request
   * - divider request for value x
     - ``div_high`` = max(``div_high``, x)
   * - matching divider acknowledge
     - ``div_high`` = the acknowledged value
   * - bank flip while the range is collapsed at the new row's VID
     - V squared and 1/V of both ends are taken from the new row
   * - bank flip while the point is not known
     - ``div_high`` = 255

A request with t at zero takes V squared and 1/V from the row that gave its
VID. A trimmed request (t above zero) takes them from the VID table of section
`Trimmed VID table`_. A timeout leaves the range and ``div_high`` as they are,
so they still cover the request that timed out. ``oppoint_o[d]`` carries the known flag and the
six values of the two ends, and SEQ_STATE shows the VIDs of both ends. Only
the low end sets the frequency bounds of the step rules, and the voltage
safety checker of section `Assertions`_ uses the VIDs alone. While the point
is not known pmc_pwe charges its own constants, so the reset values of the
ends are not used.

Every update takes effect at the end of the cycle of its event. A rail
request widens the range from the cycle in which it is queued, before it
reaches the channel. A matching regulator acknowledge at the ports in cycle
a changes ``oppoint_o`` and SEQ_STATE from cycle a+1. A divider acknowledge
changes only ``div_high``, which is not part of ``oppoint_o``. The known flag
rises in cycle a+2 at the earliest, where a is the cycle of the later of the
two acknowledges that settle the first point. pmc_pwe reads ``oppoint_i`` in
the same cycle, so a value shown in cycle t counts for the interval that
contains cycle t.

``vid_falling_o[d]`` is high from the first cycle in which a rail request is
queued with a VID below ``vid_high`` (after any acknowledge of the same
cycle), and falls in the cycle after the matching acknowledge or a rail
timeout (acknowledge or ready) of the domain, unless such a decrease is
queued in that same cycle. After a matching acknowledge it also stays high if
a request still queued, and not past its ready timeout, is below the
acknowledged VID. Reset clears it.

A request whose VID equals an end of the range leaves that end with the V
squared and 1/V it already holds, which can come from an earlier row, from
the other bank or, at the reset ends 0 and 150, from the reset constants.
The values differ only for a table that gives one VID two different V squared
or 1/V values. A collapsed range always has the same values at both ends.

Step rules
----------

A divider request waits for its acknowledge from the cycle in which
``div_req_o[d]`` is high until its matching acknowledge arrives or its timer
fires. The divider is settled when the newest divider request of the domain,
if any, has been acknowledged and ``div_high`` equals ``div_value_o``. A
request whose timer has fired thus no longer waits, but the divider is not
settled until its acknowledge arrives. The rail is settled at v when no rail
request is queued or waiting and ``vid_low`` = ``vid_high`` = v. Each cycle
every domain may raise at most one divider request and at most one rail
request, by the rules below. No request is raised while ``enable_i`` is low,
the domain's table is not valid or its goal row has not been fetched.
Handshakes already started always complete.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Rule
   * - divider down
     - The wanted divider is below ``div_value_o``. The request is raised at
       once, even while an earlier divider request is waiting (it supersedes
       that request) and while any error bit is set.
   * - divider up or retry
     - The wanted divider is at or above ``div_value_o``, the divider is not
       settled at it, no divider request is waiting and the divider timeout
       bit is clear. If the wanted divider is above ``div_high`` this is a
       raise, which further needs ``droop_busy_i`` low, the point known and
       ``vid_low`` at or above the untrimmed wanted VID. While the trim in
       force (section `Trim status`_) is above zero, a request above the
       bound that this cycle's divider acknowledge leaves is a raise as
       well. Every request above that bound, a raise included, further
       needs ``ldo_bypass_i[d]`` high.
   * - rail
     - The rail is not settled at the wanted VID, no rail request is queued,
       no accepted request for the wanted VID is waiting for its
       acknowledge (section `Timeouts and errors`_), and both timeout bits of
       the rail are clear. If the wanted VID is below ``vid_low``, the
       divider must be settled at or below the wanted divider. If it is below
       the VID of the newest rail request, ``droop_busy_i`` must be low.
       While the point is not known, the divider must be settled at the
       wanted divider.

The point becomes known when the divider is settled at the divider of entry 0
and the rail is settled at the wanted VID, except in the cycle of a bank
flip. The domain is idle when the point
is known, no checked commit is waiting, and both the divider and the rail are
settled at the goal row. The goal entry then becomes the applied entry of
SEQ_STATE. SEQ_STATE.busy is high while the domain has a goal and is not
idle.

These rules give the required orders. A raise to a higher VID first requests
the rail, and the divider follows once the rail's acknowledge has collapsed
the range. A move to a lower frequency lowers the divider first, and the rail
follows once the divider acknowledge has arrived. A lower selection during a
rail ramp lowers the divider at once and retargets the rail afterwards. A
divider raise together with a rail decrease happens only after a bank flip
and is described with the commits below.

Regulator channel
-----------------

A rail request is queued in its domain and enters the channel through a
round-robin arbiter over the domains, starting after the domain last put on
the channel. Back-off raises go ahead of trim decreases (section `Back-off
raises`_): while any domain has a back-off raise queued and not yet on the
channel, the arbiter passes over every queued trim decrease. The order of all
other requests is unchanged, and without trimming the arbiter is the plain
round robin. The channel register loads a queued request when it is empty or
in the cycle its request is accepted, so ``vr_req_valid_o`` can stay high
across back-to-back requests. Rail, VID and tag are held while
``vr_req_valid_o`` is high. The tag of rail d starts at 0 after reset and
counts up by one, modulo 16, at every acceptance on rail d.

An acknowledge matches when the rail is below ``NumDomains``, the rail has an
accepted request that has not been acknowledged, and the tag equals that
request's tag. An acknowledge in the same cycle as the acceptance of a newer
request of the same rail is compared with the older request, and the newer
request is then applied. A matching acknowledge is taken even after its
request timed out. A divider acknowledge matches when the domain has a
divider request that has not been acknowledged and the value equals
``div_value_o``. An acknowledge in a cycle with ``div_req_o[d]`` high is
compared with the request before it, because the clock generator has not yet
seen the new one. Such a match sets ``div_high`` to the larger of the
acknowledged and the new value and leaves the new request waiting. Every
other acknowledge is dropped and counted.

Timeouts and errors
-------------------

Three timers guard every request. A value T of 0 acts as 1. The timeouts,
counted in cycles, are as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Timeout
     - Definition
   * - acknowledge
     - Starts in the acceptance cycle s of a rail request. Fires at the end of
       cycle s+T if no matching acknowledge arrived in cycles s+1 to s+T. A
       newer acceptance on the rail restarts it.
   * - ready
     - Counts the cycles in which the domain's rail request is queued (on the
       channel or not yet) and ``vr_req_ready_i`` is low. Fires in the cycle
       in which the count reaches T. The request stays queued and is
       accepted later, as the handshake requires, but no acknowledge timer
       runs for it. Its acknowledge only collapses the range.
   * - divider
     - Starts in the cycle s of ``div_req_o[d]``. Fires at the end of cycle
       s+T if no matching acknowledge arrived in cycles s+1 to s+T. A newer
       divider request restarts it.

A firing timeout sets the domain's bit in ``ack_timeout_o``,
``ready_timeout_o`` or ``div_timeout_o`` in the next cycle and pulses
``timeout_event_o`` (rail timeouts) or ``div_timeout_event_o`` (divider) for
one cycle. The bits are sticky and are cleared by ``error_clear_i``. A set
and a clear in the same cycle leave the bit set. The actions are the
following:

* A rail timeout aborts the transition. The range keeps the request's VID,
  and the domain raises no rail request until both rail bits are clear. The
  divider rules still run, so a lower goal still lowers the frequency and a
  raise happens only if ``vid_low`` already allows it. After the clear the
  rules resume towards the current goal.
* A request whose acknowledge timer has fired no longer waits for its
  acknowledge, and neither does a request accepted after its ready timeout.
  Unless its acknowledge has arrived in the meantime, the rail is not
  settled, so once both rail bits are clear and no request of the rail is
  queued, the rules raise a new request with a new tag, also when the wanted
  VID equals the VID that timed out. For a SEQ_ERROR clear in cycle A (the
  cycle of ``error_clear_i``) with no request queued, the new request is
  queued from cycle A+2, so ``vr_req_valid_o`` carries it from cycle A+3 at
  the earliest. The acknowledge of the old request is still taken while no
  newer request of the rail has been accepted, and is dropped and counted
  after that.
* A divider timeout leaves ``div_high`` covering the requested value and
  stops divider raises and retries until the bit is clear. Divider decreases
  still run. ``div_failed_o[d]`` is the bit, so pmc_drp holds the cluster at
  its fallback skip ratio. A divider timeout also clears t, so the rail goes
  back to the untrimmed VID by an ordinary raise once the rail rules allow
  it.
* A divider request whose timer has fired no longer waits, as for the rail,
  and its acknowledge is still taken while no newer divider request has been
  made. Unless that acknowledge has arrived, the divider is not settled, so
  once the bit is clear the rules request the wanted divider again, for a
  raise and a decrease alike. For a SEQ_ERROR clear in cycle A, with the
  wanted divider unchanged and no newer request made, ``div_req_o[d]`` is
  high in cycle A+2 with the value that timed out.

A rail timeout can leave a trimmed rail below what the divider in force
needs untrimmed. The floor rule then lowers the divider, which is allowed
while voltage changes are blocked, so that a blocked domain does not stay at
a frequency that only the trim supported. The rule applies to a domain in
every cycle in which either rail timeout bit is set, the point is known and
the trim in force (section `Trim status`_) is above zero. The floor entry m is
the highest entry whose untrimmed VID, read from the VID mirror, is at or
below ``vid_low``, or entry 0 if there is none. The domain fetches row m of
the active bank through the goal row port, after its goal rows, and fetches it
again whenever m changes. While the fetched floor row's divider is below
``div_high``, the wanted divider is the lower of the usual wanted divider and
that divider, and the divider down rule lowers it at once. This happens
exactly when ``vid_low`` is below the table minimum for ``div_high``. For a
timeout that fires at the end of cycle s, with the fetch port free,
``div_req_o[d]`` is high in cycle s+5. Once the acknowledge has set
``div_high`` to the floor row's divider, the goal row's divider is above
``div_high``, so t is cleared (section `Trim rules`_) and, after the error
clear, the rail rises to the untrimmed VID before the divider. SEQ_STATE and
VTR_STATUS.IMPLIED show the range in the meantime.

``bad_ack_o`` counts dropped regulator and divider acknowledges, up to
2^32-1. An acknowledge dropped at the ports in cycle a is included in
``bad_ack_o`` from cycle a+1, and ``bad_ack_event_o`` is high in cycle a+1.
Several drops in one cycle count as several. A ``clear_i`` pulse in cycle c
sets the count of cycle c+1 to the drops of cycle c. At the top level a read
of SEQ_BAD_ACK whose setup cycle is a+1 or later returns the new count,
INT_STATUS.VR_BAD_ACK is set in cycle a+2, and if that bit is enabled and
``irq_o`` is low, ``irq_o`` rises in cycle a+3.

Commits
-------

A commit of domain d is pending while ``commit_i[d]`` is high. The engine
first checks the shadow bank: it reads the 32 rows in entry order and stages
the nominal powers and the divider of entry 0. The commit is refused when,
for some entry, the VID is above 150, the divider is 0, or the VID or the
divider is lower than in the entry below. A refused commit pulses
``commit_o[d].refused`` and changes nothing.

A checked commit then runs as a transition at the goal entry (the index in
force): the wanted point becomes the lower divider and higher VID of the old
and new rows, so the divider goes down first and the rail goes up. When the
divider and the rail are settled at that point, the bank flips in one cycle
f: the bank bit toggles, the mirror loads the staged values and the goal row
becomes the new row. ``commit_o[d].done`` pulses in cycle f+1.

From cycle f+1 the rules move to the new row. A divider raise and a rail
decrease that the new row needs are raised together, in cycle f+1 unless a
step rule holds them back (both wait while ``droop_busy_i`` is high, for
example), and neither waits for the other's acknowledge. This is safe
because the new row meets the new table's minimum whichever of the two moves
completes first. ``div_req_o[d]`` then pulses in cycle f+2, and
the rail request is queued from cycle f+2, so ``vr_req_valid_o`` carries it
from cycle f+3 at the earliest and it may be accepted before the divider
acknowledge arrives. The engine then copies the new active bank into the new
shadow bank in the background. If the point is not known, the bank flips as
soon as no divider or rail request of the domain is waiting or queued, and
the first transition restarts from the new entry 0.

If any timeout bit of the domain is set while a checked commit waits for its
flip, the commit ends with ``commit_o[d].failed``. This holds whether or not
the point is known, and it takes precedence over the flip, so a domain
whose point is not known flips only while all three of its timeout bits are
clear. A bit that is already set when the check passes fails the commit as
well. ``commit_o[d].failed`` is high in the cycle after the first cycle in
which the commit is checked and a bit is set. The old bank stays active,
the staged values are dropped and the shadow can be written again. A timeout
after the flip leaves the commit done and only sets the error. A commit's
first done sets the domain's table-valid flag, which only reset clears.

Trim of a domain
----------------

The trim t of a domain is the number of VID steps (5 mV each) by which its
rail is wanted below the untrimmed VID of the goal entry, from 0 to the limit
L of ``trim_limit_i``. pmc_vtr decides every change of t and presents it as a
command on ``trim_cmd_i``, and the unit applies it on the edge that ends the
same cycle. For a domain settled at entry e the wanted point is the divider
of row e and the VID max(0, VID_e - t). A rise of t is a rail decrease, so it
waits while ``droop_busy_i`` is high, as any decrease does. A fall of t is a
raise and goes out at once.

Only the clusters are trimmed. The unit ties the trim enable of every domain
from 8 upwards low and keeps no VID column for it, so the uncore of
``pmc_top`` behaves as without trimming whatever its inputs carry.

A domain is settled (``trim_o[d].settled``) in a cycle in which all of the
following hold:

* ``enable_i`` and ``trim_enable_i[d]`` are high, the table is valid and the
  point is known,
* no commit is pending (``commit_i[d]`` low) and none is checked,
* the goal entry does not change in the cycle and its row has been fetched,
* the divider is settled at the wanted divider and the rail is settled at
  the wanted VID, both as defined in section `Step rules`_,
* none of the three error bits of the domain is set.

pmc_vtr counts an observation window only while the domain stays settled, so
every transition, commit or error restarts its window.

Trim rules
----------

The value of t at the end of cycle c follows from the rules below, the first
that applies winning. VID_e is the untrimmed VID of the goal entry in cycle
c, read from the VID mirror, and R is ``vid_high`` at the start of cycle c,
which includes every rail request raised before cycle c.

.. list-table::
   :header-rows: 1
   :widths: 6 40 54

   * - Order
     - Condition in cycle c
     - t at the end of cycle c
   * - 1
     - ``trim_enable_i[d]`` low, the point not known, a checked commit
       waiting for its flip, the divider timeout bit set or firing, or the
       goal row fetched with a divider above ``div_high``
     - 0
   * - 2
     - the goal entry changes to a higher entry, or takes its first value
       after reset
     - 0, then the command as in row 4 with base 0
   * - 3
     - the goal entry changes from e to a lower entry n
     - base max(0, t - (VID_e - VID_n)), then the command as in row 4 with
       VID_n in place of VID_e
   * - 4
     - otherwise, base t
     - the command applied to the base, as in the next table

The commands act on the base b as listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Command
     - t at the end of cycle c
   * - TrimKeep
     - b
   * - TrimLower
     - t + 1 if the domain is settled in cycle c, t < L and t < VID_e,
       otherwise b
   * - TrimRaise
     - b - 1 if b > 0, otherwise 0
   * - TrimBackoff
     - min(b - 1, max(0, VID_e - R - B)) if b > 0, otherwise 0, with B from
       ``trim_backoff_i[d]`` (section `Back-off raises`_)
   * - TrimClear
     - 0

A transition to a slower entry therefore never raises the rail. It keeps the
rail where it is unless the untrimmed VID of the new entry is below it. A
transition to a faster entry, a commit and the first transition after reset
target the untrimmed VID. A faster entry's divider is raised only once
``vid_low`` meets its untrimmed VID, by the divider rule of section `Step
rules`_, so a trim never lets a divider rise ahead of the rail. Rule 1 also
covers the divider lowered by the floor rule of section `Timeouts and
errors`_, after which the rail goes back to the untrimmed VID before the
divider rises again.

Each value of t is combined with the goal entry for which it was computed and
with no other. When the goal entry changes in cycle c, t is recomputed for the
new entry at the end of cycle c, and the domain raises no request until the
new goal row has been fetched. t never exceeds L, because TrimLower stops at
L and the register block accepts a VTR_LIMIT write only while trimming of the
cluster is disabled, when t is 0.

The cases in which a command meets another event in the same cycle are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - command and a goal change
     - The transition rule gives the base, and TrimRaise, TrimBackoff and
       TrimClear act on it with the new entry's VID. TrimLower is ignored,
       because the domain is not settled in a cycle with a goal change.
   * - TrimBackoff and a goal change
     - As above. A move to a faster entry gives 0 whatever the command. A
       queued trim decrease is dropped as for any back-off.
   * - command and a commit
     - From the cycle in which the check has passed until the flip, t is 0
       and the command has no effect. A pending commit that is not yet
       checked leaves the domain not settled, so TrimLower is ignored and
       the other commands apply.
   * - command and a divider timeout
     - t is 0 from the cycle after the timeout fires until the bit is clear.
   * - command and a rail timeout
     - The command applies. No rail request is raised until both rail bits
       are clear, and the floor rule applies while the trim in force is
       above zero.
   * - trimming disabled during a trim move
     - t is 0 from the cycle after ``trim_enable_i[d]`` falls. A request
       already queued or accepted completes, including a queued trim
       decrease, and the raise to the untrimmed VID follows it.
   * - VTR_LIMIT written in the cycle of a command
     - Cannot happen. The register block accepts the write only while
       trimming of the cluster is disabled and ``trim_o[d].untrimmed`` is
       high, and pmc_vtr issues only TrimClear while it is disabled.
   * - window end in the cycle of a warning edge
     - Decided by pmc_vtr, which presents one command per cycle.
   * - ``enable_i`` low or the table not valid
     - Commands other than TrimLower apply. No rail request is raised until
       the domain may issue again.

Trim memory
-----------

Each cluster domain keeps a trim memory in flops, one 5-bit value m[i] for
each entry i of its table (``Entries``, 32 in ``pmc_top``). m[i] holds the trim that was last in
force while the domain was settled at entry i. A domain that returns to an
entry then climbs back to the trim it had there by one step per acknowledged
rail request, which takes a few microseconds, instead of one step per
observation window. Without the memory, every move to a faster entry ran at
the untrimmed VID until the window loop had walked the trim down again, many
windows later, which cost up to a third more power in the meantime and made
the limit loops move the domain back and forth between three entries.

Let e be the goal entry in cycle c, t the trim in cycle c and t' the trim at
the end of cycle c by section `Trim rules`_. The domain reports

.. code-block:: text

   deeper = m[e] > t                                  trim_o[d].deeper

from its registers in cycle c, and the memory at the end of cycle c is

.. code-block:: text

   if forget:                                         m[i] = 0 for every i
   else if settled and (not deeper or t' < t):        m[e] = t'
   else:                                              unchanged

with ``settled`` the condition of section `Trim of a domain`_. ``forget``
holds in a cycle in which any of the following holds:

* ``trim_enable_i[d]`` is low, which also covers every VTR_LIMIT write,
  because the register block accepts one only while trimming is disabled,
* ``trim_cmd_i[d]`` is TrimClear or TrimBackoff, that is an emergency or a
  warning of the cluster (section `Voltage trimming (pmc_vtr)`_),
* the point is not known, which holds from reset until the first transition
  has set it,
* a checked commit of the domain's table waits for its flip,
* a rail or divider timeout bit of the domain is set or fires.

The memory of entry e is therefore written only while the domain is settled
at e. The cycle of a goal change and every cycle of a transition are not
settled, so the memory of an entry is frozen from the start of a transition
away from it, and the untrimmed raise of a move to a faster entry never
writes it. While the domain is settled and not deeper, m[e] follows t in
every cycle, so every change of t by the window loop is recorded, and a
memory below the trim in force is raised to it. While the domain is deeper,
a rise of t is a step toward m[e] and leaves it, and a fall of t (TrimRaise)
writes the lower value and ends the climb.

A climb works as follows. On a transition to entry n, t starts at the value
of rule 2 or 3 of section `Trim rules`_ (0 for a faster entry, once its
divider has been raised at the untrimmed VID, as without the memory, and the
carried trim for a slower one). Once the domain is settled at n with
m[n] > t, pmc_vtr issues TrimLower as a memory step in every cycle in which
its cluster is quiet, deeper is high, its hold-off is zero and t < L
(section `Decisions`_ of the trimming unit). The step applies by the
TrimLower rule, the domain raises the trim decrease, and it is not settled
again until that request is acknowledged, so t rises by one step per
acknowledged decrease. m[n] > t implies t < VID_n, because every value
written into m[n] was reached by the rules of section `Trim rules`_ at entry
n, so a step always applies. A warning edge (TrimBackoff) or an emergency
(TrimClear) clears the whole memory and so ends the climb, a transition
changes the goal entry and leaves the memory of n as it was, and in each case
the window loop carries on from the t in force.

The memory never holds a value above L, because t never exceeds L and L
changes only while the memory is cleared. The rules for a divider raise are
unchanged, so a faster entry's divider is still raised only once ``vid_low``
meets its untrimmed VID, and a climb lowers the rail only at the settled
entry, one step at a time, each step a trim decrease that the back-off rules
of section `Back-off raises`_ drop or overtake like any other.

The cases in which events meet on the memory in one cycle are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``forget`` and a write of m[e]
     - every value is 0 at the end of the cycle
   * - TrimLower (a step or a window end) and a goal change
     - the domain is not settled, so t follows the transition rule and no
       value is written
   * - TrimRaise at a window end while deeper
     - t falls by one and m[e] takes the new t, so the climb ends
   * - a memory step in the cycle of a window end
     - one TrimLower, counted once, by the priority of pmc_vtr
   * - a window end with the minimum below LOWER while deeper
     - TrimRaise, because it comes ahead of the memory step
   * - a VTR_CLEAR write and a memory step
     - the lowered count restarts at 1 (section `Counts and clear`_ of the
       trimming unit), and the memory is not affected

Back-off raises
---------------

A back-off is measured from the rail and not from t. TrimBackoff wants the
rail at least B steps above R, the high end of the range, and lowers t by at
least one step, so a persisting warning walks the rail up to the untrimmed
VID in at most t back-offs whatever the range. In the usual case, a domain
settled at VID_e - t, the rule gives max(0, t - B).

A rail request raised with t above zero whose VID is below ``vid_high`` is a
trim decrease, by the same test that raises ``vid_falling_o``. In a cycle in
which TrimBackoff applies (rules 2 to 4 above), a trim decrease of the
domain that is queued but not yet on the channel is dropped at the end of the
cycle, and the arbiter does not load it onto the channel in that cycle. The
range keeps the dropped VID, so the rail is not settled and the step rules
raise the back-off request in the next cycle. ``vid_falling_o``
stays high after a drop only while an accepted request of the domain is
still waiting for its acknowledge. A request that is already on the channel
is never withdrawn.

A back-off is outstanding from the cycle after TrimBackoff applies until the
domain raises a rail request, its rail is settled at the wanted VID, its goal
entry changes or t is forced to 0. A rail request raised while a back-off is
outstanding, with a VID above ``vid_high`` (after any acknowledge of the same
cycle), is a back-off raise.
``trim_o[d].backoff_ack`` is high for one cycle, combinationally, in the cycle
in which a matching acknowledge of a back-off raise arrives (the newest
accepted request of the rail). pmc_vtr answers it with the next step of the
walk while the warning persists.

Let w be the cycle in which ``trim_cmd_i[d]`` is TrimBackoff, which pmc_vtr
presents in the cycle of the rising edge of the registered warning flag. t
holds its new value from cycle w+1, the domain raises the back-off request in
cycle w+1, and it is queued from cycle w+2. If the channel is free,
``vr_req_valid_o`` carries the request from cycle w+3. The channel is free
when all of the following hold:

* in cycle w+1 no request of the domain is queued (a trim decrease that is
  not on the channel in cycle w has been dropped), both rail timeout bits are
  clear, ``enable_i`` is high and the goal row has been fetched,
* in cycle w+2 the channel register is empty or its request is accepted, and
  no other domain ahead in round-robin order has a queued request other than
  a trim decrease.

The bound is extended by the following:

* a request of the domain that is on the channel in cycle w, or a queued
  request of the domain that is not a trim decrease. If it is accepted in
  cycle a, the back-off request is queued from cycle a+2 and is on the
  channel from cycle a+3 at the earliest,
* a request of another domain in the channel register, until
  ``vr_req_ready_i`` accepts it,
* each queued request of another domain that the round robin takes first,
  back-off raises and requests other than trim decreases,
* a rail timeout bit, until the clear (section `Timeouts and errors`_),
* a goal change whose row has not yet been fetched, or ``enable_i`` low.

``droop_busy_i`` never delays a back-off raise, because it is a raise.

Trim status
-----------

Every rail request carries a trim. It is t when ``div_high`` is at or below
the wanted divider, and the larger of t and the trim in force otherwise,
because a request raised while a higher divider may still be applied leaves
a rail that may still carry that trim for the higher divider. Without
trimming every request carries 0.

The trim in force of a domain is the trim that the rail range may still
carry. It rises to the trim of every request raised. A matching acknowledge
sets it to the larger of the trims of the acknowledged request and of the
request still queued. It returns to 0 in every cycle in which the point is
known, no checked commit waits, t is 0 and both the divider and the rail are
settled at the goal row. A request dropped by a back-off keeps its trim in
force until the next acknowledge. The trim in force never exceeds L, and
while it is 0 the range meets the untrimmed table minimum for ``div_high``.

The trim state of a domain, ``trim_o[d]``, is listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - Field
     - Width
     - Value
   * - ``settled``
     - 1
     - the domain is settled (section `Trim of a domain`_)
   * - ``backoff_ack``
     - 1
     - acknowledge of a back-off raise in this cycle
   * - ``trim``
     - 5
     - t for the goal entry (VTR_STATUS.TRIM)
   * - ``implied``
     - 8
     - max(0, VID_e - ``vid_low``) with VID_e the untrimmed VID of the goal
       entry, 0 while the point is not known (VTR_STATUS.IMPLIED)
   * - ``untrimmed``
     - 1
     - the trim in force is 0, so the range meets the untrimmed table
       minimum
   * - ``deeper``
     - 1
     - the trim memory of the goal entry is above t (section `Trim
       memory`_)
   * - ``memory``
     - 5
     - the trim memory of the goal entry (VTR_STATUS.MEMORY)

Every field is taken from the domain's registers in the cycle it is shown,
except ``backoff_ack``, which follows the acknowledge at the ports in the
same cycle, and ``settled``, which is low in the cycle of a goal change.

A reset of the controller alone clears t, the trim memory and the trim in
force and leaves the rail where the regulator holds it. The point is then not known, and the
first transition after reset sets the lowest frequency first, as it does
without trimming. Until that transition a trimmed rail is supervised only by
the droop path. Before a planned reset of the controller, software should
therefore disable trimming of every cluster and wait until VTR_STATUS reads 0
in both TRIM and IMPLIED.

LDO hold
--------

A regulating core runs a number of VID steps below the low end of its rail's
range, and its reference is only safe for the divider in force. pmc_ldo
therefore brings every core of a cluster back to bypass while the domain is
about to raise its divider or its point is uncertain, and the step rules
raise no divider until it has done so. ``ldo_hold_o[d]`` asks for the
bypass, and ``ldo_bypass_i[d]`` reports it.

``ldo_hold_o[d]`` is driven from a flop. It is high in cycle t+1 when any of
the following holds for domain d in cycle t:

* the point is not known,
* ``commit_i[d]`` is high, or a checked commit waits for its flip,
* any of the three timeout bits (``ack_timeout_o``, ``ready_timeout_o``,
  ``div_timeout_o``) is set,
* a divider raise is wanted, so the wanted divider of section `Goal rows and
  wanted point`_ is above ``div_high``,
* the goal entry is above the applied entry (SEQ_STATE GOAL above APPLIED).

The flop resets high, so the hold is high from reset until the point is
known. A goal change to a faster entry at the end of cycle s (SEQ_STATE
shows the new GOAL from cycle s+1) gives the hold from cycle s+2. The hold
falls in the cycle after the first cycle in which no cause holds, which for a
move to a faster entry is the cycle after the domain becomes idle at the new
entry. The wanted divider is taken from the goal row in hand, so while the
fetch of a new goal row is outstanding the divider term still compares the
previous goal row.

A divider raise wanted in cycle t gives the hold in cycle t+1, pmc_ldo
lowers every core trim of the cluster to zero from cycle t+2 and ramps the
cores to bypass. The raise is decided in the first cycle with
``ldo_bypass_i[d]`` high and ``div_req_o[d]`` is high in the cycle after.
While every core of the cluster is in bypass, ``ldo_bypass_i[d]`` is high
throughout and no raise waits. A request that is above the bound left by a
divider acknowledge of the same cycle, but not above ``div_high``, waits for
the bypass as well without being a cause of the hold. From the next cycle
``div_high`` equals that bound, so the divider term then holds.

Trimmed VID table
-----------------

A trimmed VID has no table row, so a trimmed request takes V squared and 1/V
from a constant table over the 151 valid VIDs, with V = 0.45 V + 5 mV x VID.
For VID v the entries are

.. code-block:: text

   vsq(v)  = round(V^2 x 2^15)        U1.15
   vinv(v) = round(2^14 / V)          U2.14

rounded to the nearest integer from the exact decimal value of V. No VID
falls on a tie, and no value exceeds 16 bits (V squared 0x19EC to 0xB852,
1/V 0x3555 to 0x8E39). A row written with the same rule gives the same
values, so an untrimmed request for such a row and the table agree. The
table is the package ``pmc_seq_vid_pkg``, written by
``scripts/gen_vid_table.py``. An untrimmed request keeps taking V squared and
1/V from its row.

Assertions
----------

The unit checks the handshake rules of sections `Regulator`_ and `Clock
divider`_ on its own outputs, the one-hot commit answer, the table bus bound
of section `P-state table bus`_ and the voltage safety property below.

The table minimum for divider x is the VID of the lowest entry of the active
table whose divider is at least x, or no VID at all if no entry reaches x.
The voltage safety property has two parts, both for every domain whose point
is known.

* Every divider raise, a request for a value above the highest divider that
  may be applied, is made only while the lowest VID that the rail may be at
  meets the untrimmed table minimum for the new value.
* At all times the lowest VID that the rail may be at is at or above the
  table minimum for the highest divider that may be applied, less the trim in
  force, and the trim in force never exceeds L.

Without trimming the trim in force is 0, and the second part is the property
of release 1.0. With LDO control a third part applies to every domain whose
point is known: every divider raise is decided in a cycle in which
``ldo_bypass_i[d]`` is high. A checker inside the unit, left out of
synthesis, keeps its own range of the rail and bound of the divider from the
requests, acceptances and acknowledges at the ports, as the interface rules
allow them.
It keeps its own trim in force from the trim that each accepted request
carries, which the unit hands to it with the request on the channel: the
largest trim of the requests accepted since the last acknowledge and of the
acknowledged one, and 0 once its range meets the untrimmed table minimum. It takes the VID and divider columns of each table
from the rows that the commit check reads, because the shadow cannot change
while its commit is pending, and makes them active on the done answer. For
the third part it keeps ``ldo_bypass_i`` of the cycle before each request at
the ports, the cycle in which the request was decided
(``RaiseInLdoBypass``). The property runs in every simulation.

The domains also assert the trim rules on their own state: t never exceeds
L, t rises only by TrimLower on a settled domain and by one step, a goal
change and a back-off never lower the rail, t is 0 while trimming is
disabled, the point is not known or a commit is checked, the trim in force
never exceeds L and covers t once a request is raised, and every divider
raise meets the untrimmed wanted VID.

The same checker is the subject of the formal proof, job
``dv/formal/seq_vsafe``, which ``make formal`` runs. The unit is built for two
domains and a second parameter, ``Entries``, set to 4 (32 in ``pmc_top``, so
the check and copy jobs last ``Entries`` + 3 cycles). The harness starts in
reset and then drives reset freely. It leaves enable, requests, grants, droop
flags, error clears, commits, table accesses, the trim inputs and
``ldo_bypass_i`` free within these rules, of which none concerns
``ldo_bypass_i``, because a low bypass only holds a raise back:

* a table request is held until ``ready`` and addresses entries 0 to 3 of
  domain 0 or 1,
* no table write goes to a domain whose commit is pending,
* a commit stays high until its answer and is low in the cycle after it,
* no commit or table request is made while reset is asserted,
* every timeout is at most 6 cycles,
* L of a domain takes a new value only after a cycle in which its trim
  enable was low for the second cycle running and its ``untrimmed`` flag was
  high, as the register block allows it, and B is from 1 to 31.

Its regulator moves each rail towards the newest accepted VID at any pace and
acknowledges only the newest request of a rail, once the rail has reached it.
Its clock generator applies a requested divider at any time and acknowledges
only the newest request, with the applied value. Either may withhold or delay
an acknowledge without limit, and neither is reset with the unit. The RAM
contents start arbitrary. The proof model of the RAM stores only the VID and
divider fields of the rows in use, and an assertion shows that no other row
is accessed. Every read returns free values in the other 48 bits, which
covers any value the full RAM could hold.

Both parts of the voltage safety property are proved for both domains
without a depth bound, by k-induction. The same proof covers
``ChannelVidValid``, the assertions of the store, the domains and the trim
registers, and a set of invariants in the harness. Among the store's
assertions is the table bus bound, 2J + 4 = 18 cycles with ``Entries`` = 4,
together with the invariants on the engine state that carry it through the
induction. The invariants tie the checker's table copies, rail range, divider
bound and trim in force to the RAM, the store and the domain state, and bound
every queued and accepted request by the table minimum less the trim it
carries, so that the induction closes. They are assertions, proved together
with the property, not assumptions. The task ``prove_l0`` holds L at 0 for
both domains and proves the property of release 1.0 in its original form,
with no trim allowance.

The tasks ``ldo``, ``ldo_l0`` and ``ldo_reach`` add pmc_ldo with two cores per
domain (``NumClusters`` = 2, ``CoresPerCluster`` = 2). It takes ``oppoint_o``
and ``ldo_hold_o`` of the sequencer and drives its ``ldo_bypass_i``. Its
comparator codes, core minima, flags, clears and settings are free within the
ranges that the register block lets through, with L_ldo changed only after a
cycle in which ENABLE was 0 and every core of the cluster was in bypass. Its
window flags are free, except that a window ends (``last``) only with
``restart`` and the domain settled, as pmc_vtr guarantees
(``WindowLastSettled``). For every core of a domain whose point is known the
tasks prove the properties below, together with every assertion of the
sequencer proof and the single-expression assertions of pmc_ldo.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``ldo_trim_limit``
     - u is at most L_ldo of the cycle before
   * - ``ldo_reference_tracked``, ``ldo_reference_above_zero``
     - the reference is R_low of the cycle before less u, and a regulating
       core's reference is never clamped at VID 0
   * - ``ldo_reference_safe``
     - a regulating core's reference is at or above the table minimum for
       the highest divider that may be applied, less the domain's trim in
       force of the cycle before, less u
   * - ``ldo_raise_at_rail``
     - at every divider raise every core of the domain is in bypass with
       u = 0
   * - ``ldo_untrimmed_outside``
     - a core outside Regulate has u = 0

The reference is registered from R_low of the cycle before, so it is held
against the trim in force of that cycle. ``ldo_l0`` holds L and L_ldo at 0.
No core then regulates and the property of release 1.0 holds as stated.
``ldo_reach`` covers two regulating cores at a known point and a divider raise
after a core of the domain has regulated.

The results are listed below, with the elapsed time of each task on a shared
machine.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Task
     - Method
     - Result
   * - prove
     - k-induction, smtbmc with Bitwuzla, depth 8
     - pass, unbounded, every assertion, 201 s
   * - prove_l0
     - k-induction, smtbmc with Bitwuzla, depth 8, L = 0
     - pass, unbounded, every assertion, 118 s
   * - reach
     - cover, smtbmc with Yices, depth 31
     - table access answered at the bound at step 20, known point at step
       22, timeout while known and LDO hold released at a known point at
       step 23, rail decrease in flight while known and trim memory deeper
       at step 24, settled trimmed point and acknowledged back-off raise at
       step 27, commit while known at step 30, 325 s
   * - ldo
     - k-induction, smtbmc with Bitwuzla, depth 8, with pmc_ldo
     - pass, unbounded, every assertion, 176 s
   * - ldo_l0
     - k-induction, smtbmc with Bitwuzla, depth 8, with pmc_ldo, L = 0
       and L_ldo = 0
     - pass, unbounded, every assertion, 83 s
   * - ldo_reach
     - cover, smtbmc with Yices, depth 30, with pmc_ldo
     - two regulating cores at a known point at step 24, divider raise after
       a core regulated at step 28, 74 s

Reset
-----

Reset clears the banks' selection bits, table-valid flags, mirror, goals,
the previous selection of every domain (P of section `Selection`_),
handshake state, timers, tags, errors, the bad-acknowledge count, every t
and trim in force and the floor state, sets every range to unknown and
releases the channel. RAM contents are kept but
are not used before the next commit. The regulator and clock generator are
not reset, so an acknowledge of a request from before the reset is dropped
and counted.
