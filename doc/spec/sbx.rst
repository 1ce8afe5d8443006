Socket budget exchange (pmc_sbx)
================================

A board feeds up to four sockets from one supply, and its sustained limit
P_board is shared. pmc_sbx moves long-window budget between the sockets once
every exchange period, so P_board holds on the board while each socket's PL1
follows its demand. Socket 0 is the coordinator, and every socket, socket 0
included, is a member. The coordinator water-fills P_board over the demands
that the members report, between a floor and a cap per socket, and sends
each member a grant, which the member applies as the ceiling of its PL1 and
acknowledges. The coordinator's own member talks to it inside the unit, with
no message. The messages of the other sockets travel as single 64-bit beats
on an AXI4-Stream output and input of ``pmc_top``.

The socket number (0 to 3) and the socket count (1 to 4) come from straps.
A count strap of 0 or above 4 is taken as 1. With a count of one the unit
sends nothing, drops every beat it receives without counting it, and its
ceiling is not used, so the block behaves exactly as it does without the
unit. With a count above one, the PL1 limit in force in pmc_lim is the
lower of LIM_PL1 and the ceiling of the socket's member, whether the
exchange is enabled or not, and the socket number must be below the count.
The coordinator drops every message of a socket strapped at or above the
count (section `Receive checks`_), so that socket's ceiling stays at F_min.

Cycle t below is a cycle of ``clk_i``. Powers are U9.7 W (16 bits) for one
socket and U11.7 W (18 bits) for the board. An exchange period is 2^E
cycles, with E from SBX_PERIOD.

Protocol
--------

The exchange keeps one invariant: the sum over the members of the ceiling in
force never exceeds the P_board in force, except for a time after a reset of
the coordinator alone (section `Invariants`_). The coordinator keeps a counted
value K[s] per member, an upper bound on what member s can be running at,
and raises a member only if the sum of the counted values with the raise
stays within P_board. The rules below make K[s] an upper bound at every
cycle, across loss, delay, repetition, resets and disable.

* Ceiling rises happen only when a member applies a grant, and the
  coordinator counts every grant that it sends at its value before it
  sends it.
* A grant decrease is counted at the old value until the member
  acknowledges it, so a lost decrease costs no budget.
* The coordinator counts a member at the highest of its acknowledged grant,
  its outstanding grant and the PL1 average that it last reported, so
  budget cut from a donor is released to others only as the donor's
  long-window average falls.
* A member applies a grant only in the epoch that the coordinator gave it,
  only at the next sequence number, and only while its lease is live. A
  repeat of the grant last applied is acknowledged again without being
  applied. Any other grant is ignored.
* A member whose lease runs out, or whose exchange is disabled, lowers its
  ceiling to the floor carried by its last applied grant. The coordinator
  times the same lease from a later cycle, so it counts the member at that
  floor only after the member is there.

Leases renew only by a round trip. Every member message carries a report
number, and every coordinator message to that member echoes the newest
report number that the coordinator has received from it. The member times
its lease from the cycle in which it sent the echoed report, and the
coordinator times the lease of that member from the cycle in which it
received that report, which is never earlier. Loss in one direction
therefore lets both leases run out.

Link
----

The board's interconnect delivers the beats. Between one pair of sockets it
keeps their order, it may drop any beat, and it delivers every beat that it
does not drop within D_link = 1,024 cycles of its acceptance at the sender's
output. A beat may be corrupted, which the CRC finds. The protocol needs no
delivery at all for its invariant, and it needs the bound only for its
progress and for the wrap of its 4-bit numbers (section `Numbers and
wrap`_).

Message format
~~~~~~~~~~~~~~

Each message is one beat of 64 bits, laid out as below.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Contents
   * - [63:56]
     - CRC
     - CRC-8 over bits [55:0], polynomial x^8 + x^2 + x + 1 (0x07), initial
       value 0, bits taken from bit 55 down to bit 0, no final inversion
   * - [55:53]
     - TYPE
     - message type, table below
   * - [52:51]
     - SRC
     - sending socket
   * - [50:49]
     - DST
     - receiving socket
   * - [48:0]
     - payload
     - by direction, tables below

The message types are listed below. Type 0 is unknown.

.. list-table::
   :header-rows: 1
   :widths: 10 12 18 60

   * - TYPE
     - Name
     - Direction
     - Meaning
   * - 1
     - JOIN
     - member to coordinator
     - the member asks for an epoch after its reset or enable
   * - 2
     - LEAVE
     - member to coordinator
     - the member's exchange was disabled
   * - 3
     - REPORT
     - member to coordinator
     - the member's demand and PL1 average of this period
   * - 4
     - ACK
     - member to coordinator
     - acknowledges the grant of EPOCH and SEQ
   * - 5
     - RESYNC
     - coordinator to member
     - starts epoch EPOCH for the member
   * - 6
     - GRANT
     - coordinator to member
     - grant GRANT with floor FLOOR and lease LEASE, number SEQ of EPOCH
   * - 7
     - ECHO
     - coordinator to member
     - echoes a report number and renews the lease

Every member message carries the same payload, listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Contents
   * - [48:45]
     - REPORT_NO
     - report number, one more than in the member's previous message
   * - [44:29]
     - AVERAGE
     - PL1 average of pmc_lim in the cycle the message was formed, U9.7 W
   * - [28:13]
     - DEMAND
     - demand of the last tick pass of pmc_bud, U9.7 W
   * - [12:9]
     - EPOCH
     - in an ACK the epoch of the acknowledged grant, otherwise the member's
       epoch (0 before its first RESYNC)
   * - [8:5]
     - SEQ
     - in an ACK the acknowledged number, otherwise the number last applied
   * - [4]
     - LOST
     - set while the member's lease has run out since the last grant it
       applied
   * - [3:0]
     - zero
     -

Every coordinator message carries the payload below. A RESYNC and an ECHO
carry zero in GRANT, FLOOR and SEQ.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Contents
   * - [48:45]
     - ECHO_NO
     - the newest REPORT_NO received from the member
   * - [44:41]
     - EPOCH
     - the member's epoch at the coordinator
   * - [40:37]
     - SEQ
     - grant number within the epoch, from 0
   * - [36:21]
     - GRANT
     - PL1 ceiling, U9.7 W
   * - [20:5]
     - FLOOR
     - the member's floor F[s] when the grant was formed, U9.7 W
   * - [4:0]
     - LEASE
     - lease of 2^LEASE cycles, 11 to 23, from SBX_LEASE when sent

Receive checks
~~~~~~~~~~~~~~

A received beat is dropped and counted in SBX_DROPPED, with the SBX_DROP
interrupt, if its CRC is wrong, DST is not the socket's number, TYPE is 0,
SRC is not below the socket count, or its direction does not fit the
socket: a member message to a socket other than 0, or a coordinator message
from a socket other than 0 or to socket 0. A beat that passes is handed to
the coordinator or the member. While the exchange of the socket is
disabled, every beat is taken and ignored without a count.

Numbers and wrap
~~~~~~~~~~~~~~~~

Report numbers, epochs and grant numbers are 4 bits and wrap. A wrapped
number could be taken for an old one only if a message were still in flight
after 16 newer ones of its kind, which the delivery bound rules out. The
coordinator starts at most one epoch per member per retransmit timeout, and
sends at most one grant beat per member per retransmit timeout or period.
With E at least 10 and the timeout at least 2 x D_link + 128 cycles, fewer
than 16 messages of one kind are sent within D_link.

The echo of a report number renews a lease from the time the member sent
that number, so the member must never send 16 messages within one lease,
or an echo of an old report would match a newer one and renew the lease
for longer than the coordinator's timer. A member therefore leaves at least
2^(LEASE-4) cycles between two of its messages, with LEASE the lease length
in force at the member (before its first RESYNC, one period). Messages that
wait for the spacing are held in the output queue, where a newer ACK or
REPORT replaces an older one. A member message is formed in the cycle in
which it leaves the output queue for the output register that drives
``tx_tdata_o`` (on socket 0, for the coordinator), and its fields take the
values of that cycle, except the EPOCH and SEQ of an ACK, which keep those
of the grant that it acknowledges.

Timers
~~~~~~

The unit keeps a 24-bit cycle count T that wraps. Each member records T for
each report number that it sends, in a table of 16 entries. A lease is at
most 2^23 cycles, so a difference of T modulo 2^24 is never ambiguous.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Time
     - Value
     - Use
   * - exchange period
     - 2^E cycles
     - reports, water-fill, echoes
   * - lease
     - 2^LEASE cycles
     - member and coordinator
   * - apply time A
     - 8 cycles
     - from a member's lease end to its lowered ceiling at pmc_lim, with
       margin; the coordinator adds it to its lease
   * - retransmit timeout
     - SBX_RETRY cycles
     - coordinator, per member with an outstanding grant or RESYNC
   * - reset hold H
     - 2^23 + 2 x D_link cycles
     - coordinator after its reset, the longest lease a member may hold
       plus the drain of the link

Member
------

Every socket's member runs when the count is above one and SBX_CTRL.ENABLE
is set. It keeps the ceiling C_in in force, the floor F_app of the last
grant that it applied, its epoch, the flag RESYNCED, the next grant number
it expects, the number of the grant last applied, its report number and the
lease end. Reset sets C_in and F_app to F_min = 5 W, clears RESYNCED and
leaves the lease run out.

Member messages
~~~~~~~~~~~~~~~

The member sends the following messages, each with a new report number.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Message
     - Sent
   * - JOIN
     - in the first cycle of its exchange after reset or after ENABLE is
       set, and then once per period until a RESYNC starts an epoch
   * - REPORT
     - once per period after its first RESYNC, at the member's period
       boundary
   * - ACK
     - after each GRANT that it applies, and after each repeat of the grant
       last applied
   * - LEAVE
     - once, when ENABLE is cleared after a JOIN was sent

Coordinator messages
~~~~~~~~~~~~~~~~~~~~

A coordinator message acts in the cycle after its beat is taken. A message
of the member's epoch (a RESYNC that the member takes included) first sets
the member's lease length to its LEASE and then renews the lease: if the
member sent report ECHO_NO at T_sent since its last reset or enable, the
lease end becomes the later of its current value and T_sent + 2^LEASE.
T_sent is T in the cycle in which the member formed that report (section
`Numbers and wrap`_), which on a socket other than 0 is the cycle before
``tx_tvalid_o`` first shows it. A RESYNC that the member takes sets the
lease end to T_sent + 2^LEASE even if that is earlier, so a lease renewed in
an earlier epoch with a longer LEASE cannot outlast the coordinator's timer
of the new one. An echo of a report sent before the member's last reset or
enable, and a message of another epoch, renew nothing. Before the first
RESYNC after reset the lease is run out. Then the message acts as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Message
     - Action
   * - RESYNC
     - if EPOCH differs from the member's epoch or RESYNCED is clear, and
       its echo renews the lease, the epoch becomes EPOCH, RESYNCED is set
       and the next expected number becomes 0; otherwise it is ignored. A
       RESYNC left over from before the member's reset or enable therefore
       cannot restart the numbers of an epoch whose grants were applied
   * - GRANT
     - if RESYNCED is set, EPOCH is the member's epoch, SEQ is the next
       expected number and the lease is live after the renewal, the member
       sets C_in to GRANT, or for SEQ 0 to the lower of GRANT and C_in,
       sets F_app to FLOOR limited to the range F_min to the new C_in,
       clears LOST, counts the
       grant in SBX_GRANTS and sends an ACK of EPOCH and SEQ. If EPOCH is
       the member's and SEQ is the number last applied, it sends the ACK
       again and changes nothing. Otherwise it ignores the grant
   * - ECHO
     - the renewal only

The coordinator sends the first grant of an epoch with F_min as GRANT and
FLOOR (section `Grants`_), so it can only lower C_in. The member's rule for
SEQ 0 and its limit on F_app keep that true for any GRANT and FLOOR, so a
later lease loss never raises C_in. C_in reaches pmc_lim in the cycle after
the grant is applied. The ACK is formed after the grant is applied, so no
acknowledgement can overtake its grant.

Lease loss and disable
~~~~~~~~~~~~~~~~~~~~~~

In the cycle in which T reaches the lease end while the lease is live,
unless a coordinator message renews the lease in that cycle, C_in falls to
F_app, LOST is set, SBX_LEASE_LOSSES counts and the SBX_LEASE interrupt is
raised. The member keeps reporting with LOST set, and the coordinator
answers with a new epoch (section `Member messages at the coordinator`_).
Clearing ENABLE sets C_in to F_app at once, sends a LEAVE, clears RESYNCED,
runs the lease out with no loss counted and holds C_in there while
disabled. With the count above one, C_in limits PL1 whatever ENABLE holds.

Coordinator
-----------

The coordinator runs on socket 0 when the count is above one and
SBX_CTRL.ENABLE is set, and it serves members 0 to N-1. Per member s it
keeps the state below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Contents
   * - STATE
     - ABSENT, SYNCING, ACTIVE or EXPIRED
   * - EPOCH, SEQ
     - the member's epoch and the number of the next grant
   * - A, AF
     - the last acknowledged grant and its floor in this epoch, with a flag
       that one exists
   * - O
     - the outstanding grant, its number and floor, with a valid flag; at
       most one per member
   * - D, V
     - the demand and average last reported
   * - R, T_R
     - the newest report number received and the time of its receipt
   * - LM
     - the largest LEASE sent to the member in this epoch
   * - K
     - the counted value

Counted value
~~~~~~~~~~~~~

K[s] follows STATE as below. FB is the floor bound, the higher of AF and,
while a grant is outstanding, the floor that the grant carries, because the
member may have applied that grant and lost its ACK. K_max is 0xFFFF, the
highest ceiling that a grant can carry.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - STATE
     - K[s]
   * - ABSENT
     - K_max, the member has not joined since the coordinator's reset or
       enable, and its ceiling is not known
   * - SYNCING
     - K_max, until the member acknowledges a grant of its new epoch
   * - ACTIVE
     - the highest of A, O (if valid) and V
   * - EXPIRED
     - FB if an acknowledged grant exists in this epoch, otherwise K_max

A member that has not acknowledged a grant of its epoch could be running at
any grant of an earlier epoch or of the coordinator before its reset, whose
caps and floors may since have been rewritten, so only K_max bounds it. A
member counted at K_max blocks every raise of the others until it
acknowledges, and decreases go on meanwhile.

The reported average V is taken to lie between its previous value and the
member's ceiling, so it never raises K[s] above a ceiling that the member
has held since the average was last below it. A long-window average above
every such ceiling would raise K[s] and delay raises of the others, but it
cannot break the invariant on the ceilings.

The coordinator keeps the sum SK of K over its members in a register and
updates it in the same cycle as the K[s] that changes, so every check reads
a sum that agrees with the table.

Member messages at the coordinator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every member message updates D, V and R and records its receipt time T_R.
The member's lease at the coordinator runs out when T - T_R reaches
2^LM + A, where LM is the largest LEASE sent to the member in its current
epoch. A rise of LM therefore lengthens a lease that is already running,
and the coordinator's lease never runs out before the member's, whatever
SBX_LEASE was when each message left. A REPORT with LOST set, from
an ACTIVE member, is handled as a lease expiry (section `Lease expiry`_)
before its own action, because the member has fallen to its floor and the
coordinator's A no longer describes it. An ACK with LOST is an ordinary ACK, because it can
arrive after the member has applied a later grant that renewed its lease. In SYNCING the flag is ignored: the
member keeps LOST until it applies its first grant, K is K_max already,
and an expiry there would start a new epoch with every report and could
keep the member from ever being granted. Then the message acts
as below.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Message
     - Action
   * - JOIN
     - a new epoch, one above the later, in wrapping order, of the stored
       epoch and the EPOCH of the JOIN (a difference below 8 modulo 16
       counts as later), STATE SYNCING, O cleared, a RESYNC queued
   * - REPORT
     - in ABSENT or EXPIRED, a new epoch as for a JOIN; in SYNCING, if its
       EPOCH is the coordinator's, no further RESYNC is needed
   * - ACK
     - if EPOCH and SEQ are those of O, A and AF take O's grant and floor,
       O is cleared and STATE becomes ACTIVE; otherwise the ACK is discarded
   * - LEAVE
     - STATE EXPIRED, with FB taken before O is cleared, so K[s] is the
       floor that the member now runs at or a higher one

A RESYNC is sent again after each retransmit timeout until a message of the
member carries the new epoch.

Water-fill
~~~~~~~~~~

At each period boundary the coordinator takes P = SBX_BOARD (the requested
value) and the demands, floors and caps of members 0 to N-1, and finds the
highest level L of 18 bits for which

.. code-block:: text

   S(L) = sum over s of min(C[s], max(F[s], min(D[s], L))) <= P

by bisection from bit 17 down to bit 0, one member per cycle, so the pass
takes 18 x N + 2 cycles, at most 74. The target of member s is then
W[s] = min(C[s], max(F[s], min(D[s], L))). Because the floors sum to at most
P, S(0) <= P and L exists.

Grants
~~~~~~

After the pass the coordinator visits members 0 to N-1, one per cycle. A
member in SYNCING or ACTIVE with no outstanding grant gets a grant when W[s]
differs from A (or when no A exists in this epoch), as follows.

* A decrease (W[s] at or below A) is sent at once. K[s] stays at its old
  value until the ACK.
* A raise (W[s] above A) is sent only if SK - K[s] + max(K[s], W[s]) <=
  P_in, and in that case K[s] becomes max(K[s], W[s]) in the same cycle as
  the check. A raise that does not fit waits for the next period. A grant
  between A and a K[s] that the reported average holds above A raises the
  member's ceiling all the same, so it is checked like any other raise.
* No raise is sent to any member while any member is ABSENT or SYNCING
  after the coordinator's reset, until the reset hold H has passed since
  the reset.
* The first grant of an epoch, to a member in SYNCING, carries F_min as
  GRANT and FLOOR instead of W[s] and F[s]. Such a member is counted at
  K_max because it may be running at any ceiling, so a grant of W[s] would
  raise it with no check, and two members granted that way can together
  exceed P_in. After its ACK the member is at F_min exactly and is counted
  at the higher of F_min and V, and the next visit sends W[s] under the
  rules above even if it equals A.

A grant carries the member's current epoch, SEQ (then incremented), W[s],
F[s] and SBX_LEASE, and so do a RESYNC and an ECHO except for SEQ, W[s] and
F[s]. Every member that is sent no grant in a period is sent
an ECHO in that period. An outstanding grant is sent again, with the newest
ECHO_NO, after each retransmit timeout, and counted in SBX_RETRIES.

Lease expiry
~~~~~~~~~~~~

When the lease of an ACTIVE or SYNCING member runs out at the coordinator, STATE
becomes EXPIRED, FB is taken and O is cleared, SBX_LEASE_LOSSES counts and the SBX_LEASE
interrupt is raised. The member is at its F_app by then, and every copy of
an earlier grant still in flight echoes a report whose lease has run out at
the member, so none of them can raise it again. The next message of the
member starts a new epoch.

P_board
~~~~~~~

A write of SBX_BOARD above the P_board in force P_in puts it in force at
once. A lower value is put in force only when SK is at most that value, so
the decreases of the next passes bring the members down first. SBX_STATUS
shows both. A write below the sum of the floors of members 0 to N-1 is
refused and raises the SBX_BOARD_REFUSED interrupt.

Reset and enable
~~~~~~~~~~~~~~~~

A reset or enable of the coordinator sets every member to ABSENT. After a
reset the coordinator waits D_link cycles for the link to drain, and then
starts a new epoch for each member with the next message it receives from
it, one above the EPOCH that message carries. Its own member runs at F_min
from the reset, like every member. Clearing ENABLE stops every message of
the coordinator. Its own member then holds F_app as above, and the other
members' leases run out.

Coordinator pipeline
~~~~~~~~~~~~~~~~~~~~

The coordinator takes one member message per cycle, from the input or from
its own member, and the table of a member has one write per cycle. The
stages are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - m
     - the beat is taken and checked, and a passing member message is
       registered
   * - m+1
     - the member's entry is read, updated and written, and any RESYNC
       queued
   * - w
     - a grant visit reads the entry, checks a raise against SK and P_in,
       and writes O, SEQ and K[s]
   * - w+1
     - the grant or ECHO is queued for the output

The entry is read and written in the same cycle m+1, so a message always
sees every earlier write, and SK is formed in every cycle as the sum of the
K values being written. A grant visit waits while any member message is in
cycle m+1, so a raise is never checked in a cycle in which another write can
raise a K. A lower P_board is not put in force in such a cycle either, nor
in the cycle of a raise, whose check read the old P_in.
A lease expiry of a member waits for a cycle in which neither a message nor
a visit of that member writes its entry. The visits of one period therefore
end within 18 x N + 2 + N cycles of the boundary plus one cycle per member
message taken meanwhile, which the member spacing bounds. The output queue
holds one pending message per member and kind, and a newer one of the same
kind replaces an older one.

Ports
-----

The unit's ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 16 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``socket_i``
     - in
     - 2
     - socket number strap
   * - ``count_i``
     - in
     - 3
     - socket count strap
   * - ``cfg_i``
     - in
     - ``sbx_cfg_t``
     - enable, period, retransmit timeout, lease, board, floors, caps
   * - ``tx_tvalid_o``, ``tx_tready_i``, ``tx_tdata_o``
     - out, in, out
     - 1, 1, 64
     - message output
   * - ``rx_tvalid_i``, ``rx_tready_o``, ``rx_tdata_i``
     - in, out, in
     - 1, 1, 64
     - message input
   * - ``average_i``
     - in
     - 16
     - PL1 average of pmc_lim
   * - ``demand_i``
     - in
     - 16
     - demand of pmc_bud
   * - ``ceiling_o``
     - out
     - 16
     - PL1 ceiling C_in, with ``active_o`` high while the count is above one
   * - ``status_o``
     - out
     - ``sbx_status_t``
     - member and coordinator status, counts and interrupt events

``rx_tready_o`` is low during reset and high in every cycle after it, so a
beat is taken in the cycle it is offered, or in cycle 0 if it was offered
during reset. ``tx_tvalid_o`` holds its beat until ``tx_tready_i``. The unit
registers ``cfg_i``, so a change of any setting, ENABLE included, acts from
the cycle after it reaches the unit. A member's output queue sends a waiting
LEAVE first, then an ACK, a JOIN and a REPORT.

Registers
---------

The exchange registers are listed in the register map. Every setting is
under the lock bit, and a refused write changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Register
     - Contents and refusal rules
   * - SBX_CTRL
     - ENABLE, reset 0
   * - SBX_PERIOD
     - E, 10 to 20, reset 16
   * - SBX_RETRY
     - retransmit timeout, 2,176 to 65,535 cycles, reset 4,096
   * - SBX_LEASE
     - LEASE, a lease of 2^LEASE cycles, E + 2 to 23, reset 18; a write of
       SBX_PERIOD that would leave LEASE below E + 2 is refused
   * - SBX_BOARD
     - P_board requested, U11.7 W, reset 500 W, refused below the sum of
       the floors
   * - SBX_FLOOR[s]
     - F[s], reset F_min, refused below F_min, above C[s] or with the sum of
       floors above SBX_BOARD
   * - SBX_CAP[s]
     - C[s], reset 500 W, refused below F[s]
   * - SBX_STATUS, SBX_MEMBER, SBX_NUMBERS
     - P_in, the straps, coordinator flag and the member's state, ceiling,
       floor and numbers
   * - SBX_GRANT[s], SBX_OUTSTANDING[s], SBX_DEMAND[s]
     - A, K, O, STATE, epoch, next grant number, D and V of member s at the
       coordinator
   * - SBX_GRANTS, SBX_RETRIES, SBX_DROPPED, SBX_LEASE_LOSSES
     - saturating 32-bit counts, cleared by SBX_CLEAR

Invariants
----------

The following hold in every reachable state with the count above one, and
the message model and the unit bench check them.

1. The sum over the members of C_in is at most P_in, except after a reset
   of the coordinator alone. A member then keeps the ceiling granted before
   that reset, or after a lease loss or a disable the floor of that grant,
   until it applies the first grant of an epoch started since the reset or
   is reset itself. Until every member has done so, the sum is at most the
   higher of P_in and the P_board in force before the reset.
2. SK is at least the sum of C_in, and while every member is ACTIVE the sum
   of the acknowledged and outstanding grants is at most P_in. SK itself can
   exceed P_in while a reported average V is above the grants, because V
   reaches the coordinator late, which only delays raises.
3. No member's C_in is below F_min, and an ACTIVE member's C_in is at least
   the floor carried by its last applied grant.
4. No grant is applied twice, out of order or from another epoch.
5. With no loss and E at least 12, a change of a member's demand that
   needs a decrease, or a raise whose budget is already free in the counted
   values, is answered by a grant, or found to need none, within two
   periods plus 2 x D_link. A raise that needs budget held by another
   member's counted value waits for that member's ACK and for its reported
   average to fall, which the bound does not cover.
6. No state is without a next step, so the exchange never deadlocks.
