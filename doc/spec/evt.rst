Telemetry ingest (pmc_evt)
==========================

The unit receives the per-core telemetry records from the AXI4-Stream
telemetry port, assembles each record from its three beats, checks its
framing and its interval number, and passes every accepted record to the
estimator through a two-entry FIFO. Dropped records, interval gaps and stale
cores are counted and reported to the register block.

Cycle t below is a cycle of ``clk_i``. A value "in cycle t" is the value held
by a flop between the rising edge that starts cycle t and the rising edge that
ends it. Cycle 0 is the first cycle after reset. A beat is a cycle in which
``tlm_tvalid_i`` and ``tlm_tready_o`` are both high.

Ports
-----

The unit's ports are listed below. ``clear_i`` comes from the register block
and ``timebase_i`` from the estimator.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``tlm_tvalid_i``, ``tlm_tready_o``
     - in, out
     - 1 each
     - telemetry stream handshake
   * - ``tlm_tdata_i``
     - in
     - 64
     - telemetry beat
   * - ``tlm_tlast_i``
     - in
     - 1
     - last beat of a record
   * - ``tlm_tid_i``
     - in
     - 6
     - core index
   * - ``tlm_tuser_i``
     - in
     - 8
     - number of the interval that the record covers
   * - ``timebase_i``
     - in
     - ``timebase_t``
     - interval boundary and number of the interval that ended
   * - ``record_valid_o``, ``record_ready_i``
     - out, in
     - 1 each
     - record handshake toward the estimator
   * - ``record_o``
     - out
     - ``record_t``
     - core, interval number and sixteen deltas of the record at the FIFO
       head
   * - ``clear_i``
     - in
     - 1
     - one-cycle pulse from a write of EVT_CLEAR
   * - ``status_o``
     - out
     - ``evt_status_t``
     - interval being collected, counters, stale flags and events

Flow control
------------

``tlm_tready_o`` is high in every cycle in which the internal reset is
released and the record FIFO is not full. It is low during reset. The FIFO
holds two records. A record enters it in the cycle of its third beat (cycle
a below) and is offered on ``record_o`` with ``record_valid_o`` high from
cycle a+1. The estimator takes a record whenever it has not taken one in the
previous cycle, and accepted records are at least three cycles apart, so the
FIFO never holds more than one record and the stream is never held back in
operation. A record leaves the FIFO in a cycle in which ``record_valid_o`` and
``record_ready_i`` are both high.

Framing
-------

A record is three beats with ``tlm_tlast_i`` on the third. Beat j carries bits
[64j+63:64j] of the 192-bit record, and event delta e is bits [12e+11:12e].
``tlm_tid_i`` and ``tlm_tuser_i`` of the first beat are the record's core and
interval number. The framer has the four states below and resets to BEAT0.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Beat received in this state
   * - BEAT0
     - With ``tlm_tlast_i`` high, the beat is a malformed record and the state
       stays BEAT0. Otherwise the beat's data, TID and TUSER are kept and the
       state becomes BEAT1.
   * - BEAT1
     - If ``tlm_tlast_i`` is high, or TID or TUSER differs from the first
       beat's, the record is malformed. The state then becomes BEAT0 when
       ``tlm_tlast_i`` is high and DISCARD when it is low. Otherwise the data
       is kept and the state becomes BEAT2.
   * - BEAT2
     - If ``tlm_tlast_i`` is low, or TID or TUSER differs from the first
       beat's, the record is malformed, and the state becomes BEAT0 when
       ``tlm_tlast_i`` is high and DISCARD when it is low. Otherwise the record
       is complete, it is classified as below, and the state becomes BEAT0.
   * - DISCARD
     - The beat is dropped. The state becomes BEAT0 when ``tlm_tlast_i`` is
       high.

A malformed record is counted once, in the beat that shows the fault. Beats
dropped in DISCARD are not counted again. Reset returns the framer to BEAT0,
so a record cut by a reset loses its first beats and its remaining beats are
framed from BEAT0.

Interval numbers
----------------

The unit keeps the number C of the interval being collected and a collect
valid bit V, both cleared by reset. In a boundary cycle (``timebase_i.boundary``
high) C takes ``timebase_i.number`` and V is set, both from the cycle after.
Cores close their counters for interval n at the boundary that ends n and send
the record tagged n during interval n+1, so C is the number of the last
interval that ended. A record completed in the boundary cycle is still
classified against the old C.

Per core k the unit keeps a received bit G[k] (a record for C has been
accepted), the number L[k] of its last accepted record and a bit LV[k] that L
is valid. Reset clears G, L and LV.

A complete record of core k with number u, whose third beat is in cycle a, is
classified with the values held in cycle a as follows, with
d = (u - C) mod 256.

.. list-table::
   :header-rows: 1
   :widths: 36 20 44

   * - Condition
     - Class
     - Action
   * - V = 0
     - late
     - dropped, EVT_LATE counted
   * - V = 1, d = 0, G[k] = 0
     - accepted
     - pushed into the FIFO, EVT_ACCEPTED counted, G[k] set, L[k] = u,
       LV[k] set
   * - V = 1, d = 0, G[k] = 1
     - duplicate
     - dropped, EVT_DUPLICATE counted
   * - V = 1, d = 1 to 127
     - ahead of time
     - dropped, EVT_LATE counted
   * - V = 1, d = 128 to 255
     - late
     - dropped, EVT_LATE counted

An interval that has ended and is no longer collected has been summed or is
being summed, so a record for it is late. A record ahead of time cannot come
from a core that follows the broadcast. It is counted with the late records,
because after a reset of the controller the records still in flight carry
numbers of the old count, which can fall on either side of C. Before the
first boundary after reset no interval is being collected, and every
complete record is late.

An accepted record counts a gap when LV[k] was set and u is not
(L[k] + 1) mod 256, that is when the core sent no accepted record for at
least one interval in between. One gap is counted per such record, whatever
the number of missing intervals. A core that misses exactly a multiple of
256 intervals shows no gap.

Stale cores
-----------

At every boundary cycle b in which V is set, the collection of interval C
closes. For every core k, ``status_o.stale[k]`` becomes set from cycle b+1
when no record of core k was accepted for C (G[k] clear in cycle b and no
record of core k accepted in cycle b), and clear otherwise. G is cleared from
cycle b+1. The stale flags hold until the next such boundary and are cleared
by reset only.

``status_o.stale_event`` is high in cycle b+1 exactly when at least one core
k has ``status_o.stale[k]`` clear in cycle b and set in cycle b+1. A core that
stays silent raises TLM_STALE once, at the first boundary that finds it
stale, and raises it again only after a boundary has cleared its flag. A
boundary that leaves no core newly stale raises nothing. After reset every
stale flag is clear, so the first boundary with V set raises TLM_STALE when
any core is stale. The estimator holds the last energy of a stale core
(section `Per-core energy`_).

Counters and events
-------------------

The counters of ``status_o`` are listed below. Each is 32 bits wide, reset to
zero and saturates at ``32'hFFFF_FFFF``. An event in cycle a is counted at the
end of cycle a, so the new value shows from cycle a+1. A ``clear_i`` pulse in
cycle c sets every counter to zero at the end of cycle c. When a clear and an
event fall in the same cycle, the clear is applied first, so the counter reads
1 in cycle c+1.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Register
     - Counts
   * - ``accepted``
     - EVT_ACCEPTED
     - records accepted
   * - ``duplicate``
     - EVT_DUPLICATE
     - records dropped as duplicates
   * - ``late``
     - EVT_LATE
     - records dropped as late or ahead of time
   * - ``gap``
     - EVT_GAP
     - accepted records that follow a gap
   * - ``malformed``
     - EVT_MALFORMED
     - malformed records

``status_o.collecting`` is C (zero after reset). ``status_o.stale`` drives
EVT_STALE_LO and EVT_STALE_HI. The event outputs are one-cycle pulses that
the register block turns into interrupt status bits, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Interrupt
     - High in cycle a+1 when in cycle a
   * - ``error_event``
     - TLM_ERROR
     - a record was dropped as duplicate, late, ahead of time or malformed
   * - ``gap_event``
     - TLM_GAP
     - an accepted record counted a gap
   * - ``stale_event``
     - TLM_STALE
     - at a boundary b with V set, at least one stale flag went from clear
       to set (a = b)

Reset
-----

Reset clears the framer, the FIFO, C, V, G, L, LV, the stale flags and the
counters, and holds ``tlm_tready_o`` low. A beat in cycle 0 is accepted.
Records of the old interval count that arrive after reset are late until the
cores follow the new broadcast.
