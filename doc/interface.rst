=====================================
Snowpack-PMC interface specification
=====================================

.. sectnum::
   :depth: 3

.. contents::
   :depth: 2

Design
======

Snowpack-PMC is the power-capping and droop-response controller of a 64-core
server part. It runs on one 400 MHz clock and closes two loops. The droop path
turns a timing-margin monitor crossing into a clock-skip command within three
cycles, and a predictor raises the skip ratio and issue throttle of a cluster
ahead of a rise in issue rate that the cores announce. The capping path estimates power from core telemetry every interval,
runs the limit loops, splits the package budget over the nine domains and
moves each domain's voltage and frequency through the regulator and clock
generator handshakes. Voltage trimming lowers the rail of each cluster below
its table VID while the cluster's monitors show spare timing margin. Each core
is fed from its cluster's rail through its own digital LDO, whose leg count
the block sets every cycle from the regulator's comparators. A core with
spare margin runs a few VID steps below the rail, and the steps that all
eight cores of a cluster share are moved into the rail. On a board with more
than one socket, the sockets exchange their long-window demand over a stream
link, and each socket's PL1 limit follows the share of the board power that
the exchange grants it.

The block is built from fourteen units under ``pmc_top``.

.. code-block:: text

                    APB4                       irq
                     |                          ^
               +-----v--------------------------+----------------------------+
               |                 pmc_reg (registers, tables, commits)        |
               +--+---------+---------+---------+---------+---------+--------+
                  |cfg      |cfg      |cfg      |cfg      |cfg      |cfg
   telemetry  +---v---+  +--v----+  +-v-----+  +v------+  +v------+ +v------+
   AXI-S ---->|pmc_evt|->|pmc_pwe|->|pmc_lim|->|pmc_bud|->|pmc_seq|-+-> regulator
              +-------+  +-+--^--+  +-^---^-+  +---^---+  +-+-----+ +-> dividers
                 interval  |  |       |   |        |        | oppoint
                 broadcast<+  |  +----+   +-- alert|        v
   thermal    +-------+       |  |                 |     +-------+
   AXI-S ---->|pmc_tsn|-------+--+--------hot set--+     |pmc_acc|
              +---+---+ temperatures                     +-------+
                  +--> critical trip
   issue      +-------+  levels
   hints ---->|pmc_ddt|-----------+
              +---+---+           |
                  +--> captured hints to pmc_ldo
                                  |
   monitor    +-------+  flags   +v------+
   codes ---->|pmc_cpm|---+---->|pmc_drp|---> skip ratios, throttles
              +-------+   |     +---+---+
                          |         +----> droop busy to pmc_seq, pmc_vtr
                          |  flags, minima
                          |     +-------+  trim commands
                          +---->|pmc_vtr|<--------------> pmc_seq
                          |     +-+---^-+  trim state
                          |       |   |
                          |  windows  transfer allowed
                          |       |   |
                          |     +-v---+-+  hold, rail range
                          +---->|pmc_ldo|<--------------- pmc_seq
   LDO comparators ------------>|       |---> leg counts, references
                                +---+---+
                                    +----> bypass to pmc_seq, core supply to pmc_pwe

   socket     +-------+  ceiling to pmc_lim
   AXI-S <--->|pmc_sbx|<------------------- PL1 average of pmc_lim, demand of pmc_bud
              +-------+

The following table gives every unit and its job.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Job
   * - pmc_reg
     - APB4 slave, configuration registers, table shadows and commits,
       interrupts, lock
   * - pmc_evt
     - telemetry ingest, record checks, interval numbers, backpressure
   * - pmc_pwe
     - interval timer, coefficient MAC lanes, domain and package power and
       energy
   * - pmc_tsn
     - sensor ingest, calibration, eight-sample filter, slope, hot set,
       critical trip
   * - pmc_lim
     - PL1 and PL2 averages, current and thermal limits, PI loops,
       min-select, alert clamp
   * - pmc_bud
     - water-fill of the package budget over the nine domains
   * - pmc_seq
     - P-state selection, voltage and frequency ordering, regulator and
       divider handshakes, timeouts
   * - pmc_acc
     - energy accumulators, residency counters, snapshot
   * - pmc_cpm
     - monitor calibration, threshold compare, minima per core and cluster
   * - pmc_drp
     - skip ratio per cluster, throttle per core, hold, staircase release,
       escalation, merge of the predictor levels
   * - pmc_ddt
     - issue-rate hint sums, rise detection, pre-skip and pre-throttle per
       cluster, event counts
   * - pmc_vtr
     - observation windows of the cluster minima, trim decisions, back-off
       and hold-off, trim counts
   * - pmc_ldo
     - leg count per core from its comparators, boost from the captured
       hints, core trim at the window ends, reference VID and charged
       supply, transfer of the shared trim to the rail, comparator faults,
       LDO counts
   * - pmc_sbx
     - socket budget exchange: member and coordinator of the board power,
       message link, PL1 ceiling of the socket

Index rules
-----------

The part has nine domains. Domains 0 to 7 are the clusters, each with eight
cores, and domain 8 is the uncore. The indices are fixed as follows.

.. list-table::
   :header-rows: 1

   * - Object
     - Count
     - Index rule
   * - Core
     - 64
     - core k belongs to cluster k / 8
   * - Timing-margin monitor
     - 128
     - monitors 2k and 2k+1 belong to core k, monitors 16c to 16c+15 to
       cluster c
   * - Thermal sensor
     - 144
     - sensors 16d to 16d+15 belong to domain d
   * - Rail, divider
     - 9
     - rail d and divider d serve domain d

Clock and reset
===============

The block has one clock, ``clk_i`` at 400 MHz, and one active-low
asynchronous reset, ``rst_ni``. The release of ``rst_ni`` is synchronized
inside the block by a two-flop reset synchronizer, so the logic leaves reset
on the second rising edge of ``clk_i`` after ``rst_ni`` rises. In this
document "after reset" means after that synchronized release, and cycle 0 is
the first cycle in which the internal reset is released. Counting the first
rising edge at which ``rst_ni`` is sampled high as edge 1, cycle t starts at
edge t+2 and ends at edge t+3, and a value "in cycle t" is the value that the
flops hold between those two edges.

The block has a single clock domain, so a reset of the block is a reset of
its only clock domain. The parts outside it (cores, sensors, clock
generators and the regulator controller) are not reset with it and keep their
state. While the internal reset is asserted the block behaves as follows:

* ``tlm_tready_o``, ``ths_tready_o``, ``sbx_rx_tready_o`` and ``pready_o``
  are low, so these ports accept no transfer.
* ``vr_req_valid_o``, ``div_req_o``, ``interval_strobe_o``, ``irq_o`` and
  ``sbx_tx_tvalid_o`` are low.
* ``skip_ratio_o``, ``throttle_o`` and ``crit_trip_o`` are zero.
* ``ldo_legs_o`` is 255 for every core, so every leg is on and every core is
  in bypass, and ``ldo_vref_o`` is zero.
* Every acknowledge, alert, monitor, hint and comparator input is ignored.

Every port accepts its first transfer in cycle 0. RAM contents are not reset,
and no datapath reads a RAM word before it has been written after reset
(section `Tables and commits`_). After reset every domain's operating point is
unknown to the sequencer, and its first transition starts from the lowest
table frequency.

Ports
=====

The following table lists every port of ``pmc_top``. Multi-dimensional ports
are packed arrays, and element i occupies bits ``[W*i+W-1:W*i]`` of the
flattened vector.

.. list-table::
   :header-rows: 1
   :widths: 24 8 16 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 select, enable, write
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address, bits [1:0] ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - APB4 ready and error
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``irq_o``
     - out
     - 1
     - level interrupt
   * - ``interval_strobe_o``
     - out
     - 1
     - one-cycle strobe in the last cycle of each estimation interval
   * - ``interval_number_o``
     - out
     - 8
     - number of the interval that ended, valid with the strobe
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
   * - ``ths_tvalid_i``, ``ths_tready_o``
     - in, out
     - 1 each
     - thermal stream handshake
   * - ``ths_tdata_i``
     - in
     - 32
     - sensor record
   * - ``mon_code_i``
     - in
     - 128 x 8
     - timing-margin monitor codes
   * - ``issue_hint_i``
     - in
     - 64 x 4
     - issue-rate hint per core, issue slots per cycle expected a lead of
       L >= 4 cycles ahead
   * - ``skip_ratio_o``
     - out
     - 8 x 4
     - clock skip per cluster, n of 16 clocks removed
   * - ``throttle_o``
     - out
     - 64 x 3
     - issue throttle level per core
   * - ``div_req_o``
     - out
     - 9
     - divider request strobe per domain
   * - ``div_value_o``
     - out
     - 9 x 8
     - requested divider value per domain
   * - ``div_ack_i``
     - in
     - 9
     - divider acknowledge strobe per domain
   * - ``div_ack_value_i``
     - in
     - 9 x 8
     - divider value applied, valid with the acknowledge
   * - ``vr_req_valid_o``, ``vr_req_ready_i``
     - out, in
     - 1 each
     - regulator request handshake
   * - ``vr_req_rail_o``
     - out
     - 4
     - rail of the request, 0 to 8
   * - ``vr_req_vid_o``
     - out
     - 8
     - requested VID
   * - ``vr_req_tag_o``
     - out
     - 4
     - request tag
   * - ``vr_ack_valid_i``
     - in
     - 1
     - regulator acknowledge strobe
   * - ``vr_ack_rail_i``, ``vr_ack_tag_i``
     - in
     - 4 each
     - rail and tag of the acknowledged request
   * - ``vr_alert_i``
     - in
     - 1
     - regulator alert, asynchronous, active high
   * - ``crit_trip_o``
     - out
     - 1
     - critical thermal trip, latched until reset
   * - ``ldo_cmp_i``
     - in
     - 64 x 4
     - comparator code of the LDO of each core
   * - ``ldo_legs_o``
     - out
     - 64 x 8
     - number of legs switched on in the LDO of each core
   * - ``ldo_vref_o``
     - out
     - 64 x 8
     - reference VID of the LDO of each core
   * - ``sbx_tx_tvalid_o``, ``sbx_tx_tready_i``
     - out, in
     - 1 each
     - exchange output stream handshake
   * - ``sbx_tx_tdata_o``
     - out
     - 64
     - exchange message beat to another socket
   * - ``sbx_rx_tvalid_i``, ``sbx_rx_tready_o``
     - in, out
     - 1 each
     - exchange input stream handshake
   * - ``sbx_rx_tdata_i``
     - in
     - 64
     - exchange message beat from another socket
   * - ``sbx_socket_i``
     - in
     - 2
     - socket number strap, 0 to 3, and below the socket count when that is
       above one (section `Socket budget exchange (pmc_sbx)`_)
   * - ``sbx_count_i``
     - in
     - 3
     - socket count strap, 1 to 4, other values taken as 1

APB4
----

The slave follows the APB4 protocol. A register write, a leakage or budget
table write and any access refused with ``pslverr_o`` complete in the first
access-phase cycle (no wait state). A register read, including a read of the
leakage or budget table, takes one wait state and completes in the second
access-phase cycle (register map, section "APB timing"). The wait state keeps the
path from ``paddr_i`` through the decode and the read multiplexer of every
register out of one clock cycle: the layout of the register block missed
setup at the slow corner on that path while a read completed without a wait
state, so the read timing of release 1.0 was changed. A table access that goes to a unit
over the internal table bus holds ``pready_o`` low until the unit answers,
which takes at most 96 cycles (``TableWaitMax``) counted from the first
access-phase cycle. ``pslverr_o`` is valid with ``pready_o`` and is set for
the cases listed in section `Access rules`_. Read data of an access that ends
with an error is zero. ``pprot_i`` is ignored. Write strobes other than
``4'b1111`` are an error.

Telemetry stream
----------------

Each core sends one record per interval. A record is three beats of 64 bits
with ``tlm_tid_i`` (the core) and ``tlm_tuser_i`` (the number of the interval
that the record covers) constant across the three beats and ``tlm_tlast_i``
on the third. The record carries sixteen 12-bit event deltas, delta e at bits
``[12e+11:12e]`` of the 192-bit record formed by beat 0 in bits [63:0], beat
1 in bits [127:64] and beat 2 in bits [191:128]. The stream follows the
AXI4-Stream handshake. ``tlm_tready_o`` is low only while the record FIFO
toward the estimator is full, so a sender that always has data is accepted
at one beat per cycle.

Thermal stream
--------------

Each transfer is one sensor record. ``ths_tdata_i[23:16]`` is the sensor
index and ``ths_tdata_i[11:0]`` the raw code. The other bits are ignored. The
stream sustains one record every two cycles.

Monitor codes
-------------

Every cycle each 8-bit monitor code is captured in an input flop. A lower code
means less timing margin.

Issue-rate hints
----------------

Every cycle each 4-bit hint is captured in an input flop. Core k drives
``issue_hint_i[k]`` with the number of issue slots (0 to 15) that it expects
to use per cycle, a fixed lead of at least four cycles ahead of its issue, and
drives zero while it is off or in reset. The predictor is described in section
`Di/dt predictor (pmc_ddt)`_. The same captured hints drive the boost of the
per-core LDOs (section `Load steps and the boost`_).

Clock skip and throttle
-----------------------

``skip_ratio_o[c]`` removes n of every 16 clocks of cluster c and takes effect
at once, with no handshake. ``throttle_o[k]`` is the issue throttle level of
core k, 0 for none to 7 for the strongest. Both are driven directly from
flops.

Clock divider
-------------

For domain d, the sequencer pulses ``div_req_o[d]`` for one cycle and holds
``div_value_o[d]`` from that cycle until its next request. A higher divider
value gives a higher domain frequency. The clock generator applies a value at
a clock boundary without a glitch and acknowledges by pulsing
``div_ack_i[d]`` for one cycle with the value it applied on
``div_ack_value_i[d]``. A newer request supersedes an older one, and the
clock generator acknowledges only the newest. An acknowledge in the cycle of
a ``div_req_o[d]`` pulse belongs to the request before that pulse, because
the clock generator cannot have seen the new one. An acknowledge whose value
is not the value of the request it belongs to, or that comes for a request
already acknowledged, is dropped and counted as a bad acknowledge.

Regulator
---------

The request channel follows the valid/ready handshake. Once
``vr_req_valid_o`` is high, it stays high with rail, VID and tag unchanged
until ``vr_req_ready_i`` is high in the same cycle (acceptance). The
regulator works on at most two rails at a time and signals its capacity with
``vr_req_ready_i``. On one rail a newer request supersedes an older one, and
the regulator acknowledges only the newest request of a rail, once the rail
has reached its VID, by a one-cycle ``vr_ack_valid_i`` with that rail and
tag. An acknowledge whose rail and tag do not match the newest request of
that rail accepted before the acknowledge cycle, or that comes for a request
already acknowledged, is dropped and counted. Tags count up per rail, modulo
16.

Regulator alert
---------------

``vr_alert_i`` is asynchronous and active high. It passes a two-flop
synchronizer. The limiter acts on the rising edge of the synchronized level,
and the level itself keeps the budget clamped while it stays high.

Critical trip
-------------

``crit_trip_o`` rises when any filtered temperature is at or above the
critical threshold and stays high until reset. It is driven from a flop.

Core LDOs
---------

Every cycle each core's comparator code on ``ldo_cmp_i`` is captured in an
input flop. ``ldo_legs_o[k]`` is the number of the 255 legs of core k that
are switched on, and ``ldo_vref_o[k]`` is the reference of core k as a VID
(section `Number formats`_). Both are driven directly from flops. While
every LDO_CTRL[c].ENABLE is 0, as after reset, the codes are never used and
every count stays at 255, so a part without LDOs ties ``ldo_cmp_i`` to any
value and leaves both outputs open. The loops are described in section
`Per-core LDO control (pmc_ldo)`_.

Socket exchange
---------------

``sbx_socket_i`` and ``sbx_count_i`` are straps, held from before reset for
as long as the block runs. A part on a board with a single socket ties
``sbx_count_i`` to 1, ``sbx_rx_tvalid_i`` low and ``sbx_tx_tready_i`` high,
and leaves ``sbx_tx_tdata_o`` open. The block then sends nothing, and its
limits, budgets and grants are those of the part without the exchange. On a
board with more sockets, the interconnect carries each beat of
``sbx_tx_tdata_o`` to the socket that its DST field names. Both streams follow
the AXI4-Stream handshake, with one 64-bit message per beat and no
``tlast``. ``sbx_rx_tready_o`` is high in every cycle after reset, so a beat
offered during reset waits and is taken in cycle 0. ``sbx_tx_tvalid_o`` holds
its beat until ``sbx_tx_tready_i``. The messages, the link's delivery bound
and the protocol are described in section `Socket budget exchange
(pmc_sbx)`_.

Number formats
==============

Every quantity that crosses a unit boundary or a register uses one of the
formats below. U\ *m*.\ *n* is unsigned with *m* integer and *n* fraction
bits, S\ *m*.\ *n* is two's complement.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Quantity
     - Format
     - Meaning
   * - VID
     - U8
     - V = 0.45 V + 5 mV x VID, valid codes 0 to 150 (1.2 V)
   * - Divider value
     - U8
     - higher is faster, 0 is not a valid table value
   * - V squared
     - U1.15
     - volts squared, from the P-state table
   * - 1/V
     - U2.14
     - reciprocal volts, from the P-state table
   * - Budget, grant, cap, floor, nominal power, limits PL1 and PL2
     - U9.7
     - watts, LSB 7.8125 mW, 500 W is ``16'hFA00``
   * - Budget sum, floor sum
     - U13.7
     - watts, 20 bits
   * - Board power
     - U11.7
     - watts, 18 bits, 500 W is ``18'h0FA00``
   * - Weight
     - U0.16
     - fraction of the package budget
   * - Fraction and shift
     - U0.16 and U5
     - value = frac / 2^16 / 2^shift, register bits [15:0] and [20:16]
   * - Current, current limit
     - U10.6
     - amperes
   * - Temperature
     - S9.3
     - degrees Celsius, 0.125 degC per LSB, 12 bits
   * - Raw sensor code
     - U12
     - before calibration
   * - Sensor gain, leakage scale
     - U4.12
     - unity is ``16'h1000``
   * - Coefficient
     - U16
     - energy per event at V squared of one, LSB 2^-40 J
   * - Event delta
     - U12
     - events in one interval
   * - Leakage table entry
     - U6.10
     - watts at the point, before the domain scale
   * - Domain power
     - U12.40
     - watts, 52 bits
   * - Package power
     - U16.40
     - watts, 56 bits
   * - Interval energy
     - U8.32
     - joules, 40 bits
   * - Accumulated energy
     - U32.32
     - joules, 64 bits, wraps
   * - Monitor code, thresholds
     - U8
     - lower means less margin
   * - Monitor offset
     - S8
     - added to the code with saturation to 0 and 255

Time base and processing chain
==============================

The estimator's interval timer produces one boundary every N cycles, with N
from 256 to 65,536 and 400 after reset. The boundary is the last cycle of an
interval, in which ``interval_strobe_o`` is high for one cycle and
``interval_number_o`` gives the number of the interval that ends. The next
interval starts in the cycle after it. The first interval after reset is
cycles 0 to 399, so the first strobe is in cycle 399 with number 0, and
numbers count up modulo 256. A new N and its two reciprocals are adopted
together at a boundary once the reciprocals are ready, so every interval is
converted and averaged with the reciprocals of its own length.

The control tick comes every T intervals (T from 1 to 256, 1 after reset) and
the thermal period every H intervals (H from 1 to 256, 1 after reset). Both
count the same boundaries, and the first boundary after reset is always a
tick and a thermal boundary. A new T or H that differs from the one in force
takes effect at the first boundary whose preceding cycle sees it, which is
then a tick (or thermal) boundary, and restarts its count there. The exact
rule is in section `Interval timer`_.

Each boundary starts the chain below. The chain ends within 256 cycles, so it
ends before the next boundary at the shortest interval.

.. list-table::
   :header-rows: 1

   * - Step
     - Unit
     - Work
     - Budget (cycles)
   * - 1
     - pmc_pwe
     - domain pass of the interval that ended one interval earlier
     - 48
   * - 2
     - pmc_lim
     - averages every interval, PI loops and min-select on a tick
     - 40
   * - 3
     - pmc_bud
     - water-fill on a tick, or at once after an alert
     - 128
   * - 4
     - pmc_seq
     - P-state selection for every domain after every budget pass
     - 16

The exact latency of each step is given in the unit's section.

.. include:: spec/registers.rst

.. include:: spec/evt.rst

.. include:: spec/pwe.rst

.. include:: spec/tsn.rst

.. include:: spec/lim.rst

.. include:: spec/bud.rst

.. include:: spec/seq.rst

.. include:: spec/acc.rst

.. include:: spec/cpm.rst

.. include:: spec/drp.rst

.. include:: spec/ddt.rst

.. include:: spec/vtr.rst

.. include:: spec/ldo.rst

.. include:: spec/sbx.rst

.. include:: spec/errors.rst

.. include:: spec/testplan.rst
