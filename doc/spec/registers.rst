Register interface
==================

The register block ``pmc_reg`` is the APB4 slave of the controller. It holds
every configuration register in flops and drives the configuration of the
units from them, reads the status that the units report, keeps the leakage
and budget table shadows, forwards the other table accesses to their units
over the internal table bus, runs the commit handshakes and collects the
interrupts.

The registers are 32 bits wide at word-aligned byte addresses, and
``paddr_i[1:0]`` is ignored. Software sees them through the C header
``include/pmc_regs.h``, and the RTL through ``pmc_reg_pkg``. Fields not
listed read as zero and ignore writes, so a write stores only the bits of the
listed fields. The clamped registers of section `Estimator registers`_ are
the exception. "Lock" marks a register covered by the lock bit (section
`Access rules`_). Reset values are hexadecimal when written with 0x and
decimal otherwise, and a register without a reset value is write-only or,
in the exchange group, reads the live state of pmc_sbx.

Access types
------------

The access types are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RW
     - read and write
   * - RO
     - read only, a write is an error
   * - W1C
     - writing 1 clears a bit, writing 0 has no effect
   * - W1S
     - writing 1 sets a bit, writing 0 has no effect
   * - WO
     - write only, a write of 1 to bit 0 gives a one-cycle pulse to the
       owning unit, a read returns 0 without error

Global registers
----------------

The global registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     -
     - 0x504D4301
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - yes
     - 0
     - [0] ENABLE (RW), [1] LOCK (W1S, cleared by reset only)
   * - 0x008
     - INT_STATUS
     - W1C
     -
     - 0
     - interrupt status, bits in section `Interrupts`_
   * - 0x00C
     - INT_ENABLE
     - RW
     -
     - 0
     - interrupt enables, same bit positions
   * - 0x010
     - PST_COMMIT
     - W1S
     - yes
     - 0
     - [8:0] P-state commit request per domain, reads pending
   * - 0x014
     - PST_DONE
     - W1C
     -
     - 0
     - [8:0] P-state commit done per domain
   * - 0x018
     - PST_REFUSED
     - W1C
     -
     - 0
     - [8:0] P-state commit refused per domain
   * - 0x01C
     - PST_FAILED
     - W1C
     -
     - 0
     - [8:0] P-state commit failed per domain
   * - 0x020
     - COEF_COMMIT
     - W1S
     - yes
     - 0
     - [7:0] coefficient commit request per cluster, reads pending
   * - 0x024
     - COEF_DONE
     - W1C
     -
     - 0
     - [7:0] coefficient commit done per cluster
   * - 0x028
     - TBL_COMMIT
     - W1S
     - yes
     - 0
     - [0] leakage table, [1] budget table, reads pending
   * - 0x02C
     - TBL_DONE
     - W1C
     -
     - 0
     - [0] leakage, [1] budget commit done
   * - 0x030
     - TBL_REFUSED
     - W1C
     -
     - 0
     - [1] budget commit refused
   * - 0x034
     - SNAPSHOT
     - WO
     -
     -
     - [0] copy every accounting counter into its snapshot
   * - 0x038
     - TABLE_VALID
     - RO
     -
     - 0
     - [8:0] P-state table committed once per domain, [16:9] coefficients
       per cluster, [17] leakage, [18] budget

Telemetry registers
-------------------

The telemetry counters are 32 bits, saturate at their maximum and are cleared
by EVT_CLEAR. Every register of this group except EVT_CLEAR reads the status
reported by pmc_evt.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x100
     - EVT_STATUS
     - RO
     -
     - 0
     - [7:0] number of the interval being collected
   * - 0x104
     - EVT_ACCEPTED
     - RO
     -
     - 0
     - records accepted
   * - 0x108
     - EVT_DUPLICATE
     - RO
     -
     - 0
     - records dropped as duplicates
   * - 0x10C
     - EVT_LATE
     - RO
     -
     - 0
     - records dropped as late
   * - 0x110
     - EVT_GAP
     - RO
     -
     - 0
     - interval gaps counted
   * - 0x114
     - EVT_MALFORMED
     - RO
     -
     - 0
     - records dropped as malformed
   * - 0x118
     - EVT_STALE_LO
     - RO
     -
     - 0
     - stale flags of cores 31 to 0
   * - 0x11C
     - EVT_STALE_HI
     - RO
     -
     - 0
     - stale flags of cores 63 to 32
   * - 0x120
     - EVT_CLEAR
     - WO
     -
     -
     - [0] clear the counters

Estimator registers
-------------------

Writes to PWE_INTERVAL, PWE_TICK and PWE_THERMAL are clamped into their
ranges. The whole 32-bit write data is taken as an unsigned number, bits above
the field included, a value below the minimum is stored as the minimum and a
value above the maximum as the maximum, and the register reads back the stored
value. A write of ``0x0002_0000`` to PWE_INTERVAL therefore stores 65,536, and
a write of ``0x0000_0102`` to PWE_TICK stores 256, not 2. PWE_STATUS bits
[24:8] change in the cycle after the boundary cycle that adopts a new interval
length (section `Interval length and reciprocal`_). A domain power is read as
two words, LO with bits [31:0] and HI with the remaining bits. The two words
are read by two accesses, so software that needs a consistent pair reads HI,
LO and HI again, or reads between interval boundaries.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x200
     - PWE_INTERVAL
     - RW
     - yes
     - 400
     - [16:0] interval length N in cycles, 256 to 65,536
   * - 0x204
     - PWE_TICK
     - RW
     - yes
     - 1
     - [8:0] control tick T in intervals, 1 to 256
   * - 0x208
     - PWE_THERMAL
     - RW
     - yes
     - 1
     - [8:0] thermal period H in intervals, 1 to 256
   * - 0x20C
     - PWE_UNCORE_DYN
     - RW
     - yes
     - 0
     - [23:0] uncore dynamic energy per cycle at V squared of one, LSB
       2^-40 J
   * - 0x210
     - PWE_LEAK_AXIS
     - RW
     - yes
     - 0
     - [11:0] temperature of point 0, S9.3 signed, read back without sign
       extension, [15:12] temperature spacing as a power of two in
       temperature LSBs, [23:16] VID of point 0, [26:24] VID spacing as a
       power of two
   * - 0x214
     - PWE_STATUS
     - RO
     -
     - 0x19000
     - [7:0] number of the last interval summed, [24:8] N in force
   * - 0x220 + 4d
     - PWE_LEAK_SCALE[d]
     - RW
     - yes
     - 0x1000
     - [15:0] leakage scale of domain d, U4.12, d = 0 to 8
   * - 0x280 + 8d
     - PWE_POWER_LO[d]
     - RO
     -
     - 0
     - power of domain d, bits [31:0]
   * - 0x284 + 8d
     - PWE_POWER_HI[d]
     - RO
     -
     - 0
     - power of domain d, bits [51:32]
   * - 0x2C8
     - PWE_PACKAGE_LO
     - RO
     -
     - 0
     - package power, bits [31:0]
   * - 0x2CC
     - PWE_PACKAGE_HI
     - RO
     -
     - 0
     - package power, bits [55:32]

Thermal registers
-----------------

The thermal thresholds and temperatures are 12-bit S9.3 fields. A
temperature field reads as its 12 bits, and the register bits above it read
zero (no sign extension).

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x300
     - TSN_HOT_SET
     - RW
     - yes
     - 0x320
     - [11:0] hot set threshold (100 degC)
   * - 0x304
     - TSN_HOT_CLEAR
     - RW
     - yes
     - 0x2F8
     - [11:0] hot clear threshold (95 degC)
   * - 0x308
     - TSN_CRITICAL
     - RW
     - yes
     - 0x3C0
     - [11:0] critical trip threshold (120 degC)
   * - 0x30C
     - TSN_SLOPE
     - RW
     - yes
     - 0
     - [15:0] slope gain U0.16, [19:16] slope shift
   * - 0x310
     - TSN_STATUS
     - RO
     -
     - 0
     - [8:0] hot set, bit d for domain d, [16] critical trip
   * - 0x314
     - TSN_BAD_INDEX
     - RO
     -
     - 0
     - records dropped for an index of 144 or more, saturating
   * - 0x318
     - TSN_CLEAR
     - WO
     -
     -
     - [0] clear TSN_BAD_INDEX
   * - 0x320 + 4d
     - TSN_DOMAIN_TEMP[d]
     - RO
     -
     - 0x08000800
     - [11:0] hottest filtered temperature, [27:16] predicted temperature

Limiter registers
-----------------

Limit registers are written directly and take effect at the next use. The
averaging weights and loop gains share one layout, [15:0] fraction U0.16 and
[20:16] shift, with value = fraction / 2^16 / 2^shift. A gain of one means
1024 W per W in the PL1 and PL2 loops, and 8 W per ampere and 8 W per degree
Celsius in the current and thermal loops. LIM_PL2_ALPHA also holds the dead
time D of the PL2 forecast in intervals. The alpha and gain registers reset
to the recommended loop settings of the limiter section.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x400
     - LIM_PL1
     - RW
     - yes
     - 0xFA00
     - [15:0] long-window limit, U9.7 W
   * - 0x404
     - LIM_PL2
     - RW
     - yes
     - 0xFA00
     - [15:0] short-window limit, U9.7 W
   * - 0x408
     - LIM_CURRENT
     - RW
     - yes
     - 0xFA00
     - [15:0] current limit, U10.6 A
   * - 0x40C
     - LIM_TEMP
     - RW
     - yes
     - 0x348
     - [11:0] thermal limit (105 degC)
   * - 0x410
     - LIM_ALERT_LEVEL
     - RW
     - yes
     - 0x280
     - [15:0] budget while the alert is active, U9.7 W
   * - 0x414
     - LIM_MIN_BUDGET
     - RW
     - yes
     - 0x280
     - [15:0] minimum package budget (5 W)
   * - 0x418
     - LIM_MAX_BUDGET
     - RW
     - yes
     - 0xFA00
     - [15:0] maximum package budget (500 W)
   * - 0x41C
     - LIM_PL1_ALPHA
     - RW
     - yes
     - 0x000B8000
     - [15:0] PL1 average weight fraction, [20:16] shift
   * - 0x420
     - LIM_PL2_ALPHA
     - RW
     - yes
     - 0x00698000
     - [15:0] PL2 average weight fraction, [20:16] shift, [24:21] forecast
       dead time D in intervals
   * - 0x424
     - LIM_PL1_KP
     - RW
     - yes
     - 0x00004000
     - [15:0] fraction, [20:16] shift
   * - 0x428
     - LIM_PL1_KI
     - RW
     - yes
     - 0x00098000
     - [15:0] fraction, [20:16] shift
   * - 0x42C
     - LIM_PL2_KP
     - RW
     - yes
     - 0x00004000
     - [15:0] fraction, [20:16] shift
   * - 0x430
     - LIM_PL2_KI
     - RW
     - yes
     - 0x00058000
     - [15:0] fraction, [20:16] shift
   * - 0x434
     - LIM_CURRENT_KP
     - RW
     - yes
     - 0x00058000
     - [15:0] fraction, [20:16] shift
   * - 0x438
     - LIM_CURRENT_KI
     - RW
     - yes
     - 0x00068000
     - [15:0] fraction, [20:16] shift
   * - 0x43C
     - LIM_THERMAL_KP
     - RW
     - yes
     - 0x00028000
     - [15:0] fraction, [20:16] shift
   * - 0x440
     - LIM_THERMAL_KI
     - RW
     - yes
     - 0x00068000
     - [15:0] fraction, [20:16] shift
   * - 0x444
     - LIM_STATUS
     - RO
     -
     - 0
     - [2:0] reason code, [3] floors bind, [4] alert active
   * - 0x448
     - LIM_BUDGET
     - RO
     -
     - 0
     - [15:0] package budget from the last pass
   * - 0x44C
     - LIM_PL1_AVERAGE
     - RO
     -
     - 0
     - [15:0] PL1 average, U9.7 W
   * - 0x450
     - LIM_PL2_AVERAGE
     - RO
     -
     - 0
     - [15:0] PL2 average, U9.7 W
   * - 0x454
     - LIM_CURRENT_NOW
     - RO
     -
     - 0
     - [15:0] current of the last interval, U10.6 A

The reason codes are 0 none, 1 PL1, 2 PL2, 3 current, 4 thermal, 5 alert and
6 floors. LIM_BUDGET and the fields of LIM_STATUS read the status reported by
pmc_lim, and BUD_BUDGET and BUD_GRANT read the budget and grants that
pmc_bud publishes.

Allocator registers
-------------------

The budget table holds one weight, cap and floor per domain. It is a shadow
in flops inside the register block, which the allocator copies into its own
active table only at a budget commit (TBL_COMMIT bit 1). The word at
``0x50C + 16d`` is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x500 + 16d
     - BUD_WEIGHT[d]
     - RW
     - yes
     - 0
     - [15:0] weight of domain d, U0.16
   * - 0x504 + 16d
     - BUD_CAP[d]
     - RW
     - yes
     - 0
     - [15:0] cap of domain d, U9.7 W
   * - 0x508 + 16d
     - BUD_FLOOR[d]
     - RW
     - yes
     - 0
     - [15:0] floor of domain d, U9.7 W
   * - 0x590
     - BUD_STATUS
     - RO
     -
     - 0
     - [0] pass running
   * - 0x594
     - BUD_FLOOR_SUM
     - RO
     -
     - 0
     - [19:0] sum of committed floors, U13.7 W
   * - 0x598
     - BUD_BUDGET
     - RO
     -
     - 0
     - [15:0] published package budget
   * - 0x5A0 + 4d
     - BUD_GRANT[d]
     - RO
     -
     - 0
     - [15:0] published grant of domain d

Sequencer registers
-------------------

SEQ_REQUEST is the operating system's P-state request and is not locked.
The SEQ_ERROR bits are held in pmc_seq. A write to SEQ_ERROR sends its data
bits [26:0] to pmc_seq as a one-cycle clear vector, and pmc_seq clears every
bit that is 1 in the vector unless the same error is detected again in that
cycle, in which case the bit stays set. The clear is visible to the next APB
access.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x600 + 4d
     - SEQ_REQUEST[d]
     - RW
     -
     - 0
     - [4:0] highest entry the operating system allows for domain d
   * - 0x630
     - SEQ_ACK_TIMEOUT
     - RW
     - yes
     - 0xFFFF
     - [23:0] regulator acknowledge timeout in cycles
   * - 0x634
     - SEQ_READY_TIMEOUT
     - RW
     - yes
     - 0xFFFF
     - [23:0] regulator ready timeout in cycles
   * - 0x638
     - SEQ_DIV_TIMEOUT
     - RW
     - yes
     - 0xFFFF
     - [23:0] divider acknowledge timeout in cycles
   * - 0x63C
     - SEQ_ERROR
     - W1C
     -
     - 0
     - [8:0] acknowledge timeout, [17:9] ready timeout, [26:18] divider
       timeout, one bit per domain
   * - 0x640
     - SEQ_BAD_ACK
     - RO
     -
     - 0
     - acknowledges dropped, saturating
   * - 0x644
     - SEQ_CLEAR
     - WO
     -
     -
     - [0] clear SEQ_BAD_ACK
   * - 0x648
     - SEQ_HYSTERESIS
     - RW
     - yes
     - 5
     - [3:0] S, a selection above the previous one needs the grant less
       grant >> S to cover the entry, 0 turns the hysteresis off
   * - 0x650 + 4d
     - SEQ_STATE[d]
     - RO
     -
     - 0x96000000
     - [4:0] applied entry, [9:5] target entry, [10] busy, [11] operating
       point known, [23:16] lowest possible VID, [31:24] highest possible
       VID

Accounting registers
--------------------

The accounting registers read the snapshot copies, which change only when
SNAPSHOT is written. A snapshot write is visible to the next APB access.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x700 + 8d
     - ACC_ENERGY_LO[d]
     - RO
     -
     - 0
     - energy of domain d, bits [31:0], U32.32 J
   * - 0x704 + 8d
     - ACC_ENERGY_HI[d]
     - RO
     -
     - 0
     - energy of domain d, bits [63:32]
   * - 0x780 + 8r
     - ACC_RESIDENCY_LO[r]
     - RO
     -
     - 0
     - cycles with reason r, bits [31:0]
   * - 0x784 + 8r
     - ACC_RESIDENCY_HI[r]
     - RO
     -
     - 0
     - cycles with reason r, bits [63:32]

The residency reasons r are 0 PL1, 1 PL2, 2 current, 3 thermal, 4 alert, 5
droop, 6 thermal withdrawal, 7 floors bind and 8 pre-throttle, so the last
pair is ACC_RESIDENCY_LO[8] at 0x7C0 and ACC_RESIDENCY_HI[8] at 0x7C4.

Monitor registers
-----------------

The monitor thresholds are set per cluster, c = 0 to 7, and the minima are
read per cluster and per core, k = 0 to 63.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x800 + 4c
     - CPM_THRESHOLD[c]
     - RW
     - yes
     - 0
     - [7:0] warning threshold, [15:8] emergency threshold of cluster c
   * - 0x820
     - CPM_MIN_CLEAR
     - WO
     -
     -
     - [0] restart every lowest-since-cleared minimum
   * - 0x840 + 4c
     - CPM_CLUSTER_MIN[c]
     - RO
     -
     - 0xFFFF
     - [7:0] live minimum, [15:8] lowest since cleared, cluster c
   * - 0xA00 + 4k
     - CPM_CORE_MIN[k]
     - RO
     -
     - 0xFFFF
     - [7:0] live minimum, [15:8] lowest since cleared, core k

Droop response registers
------------------------

The droop response settings apply to every cluster. DRP_THROTTLE resets to
an emergency level of 4 and a warning level of 2.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x900
     - DRP_LEVEL
     - RW
     - yes
     - 8
     - [3:0] skip ratio set on an emergency
   * - 0x904
     - DRP_HOLD
     - RW
     - yes
     - 64
     - [15:0] hold time in cycles
   * - 0x908
     - DRP_RELEASE
     - RW
     - yes
     - 1
     - [3:0] release step
   * - 0x90C
     - DRP_DWELL
     - RW
     - yes
     - 16
     - [15:0] dwell time per release step in cycles
   * - 0x910
     - DRP_ESCALATE
     - RW
     - yes
     - 2
     - [3:0] escalation step
   * - 0x914
     - DRP_THROTTLE
     - RW
     - yes
     - 0x24
     - [2:0] throttle level in emergency, [6:4] throttle level on warning
   * - 0x918
     - DRP_FALLBACK
     - RW
     - yes
     - 4
     - [3:0] skip ratio of a cluster whose divider handshake failed
   * - 0x91C
     - DRP_THROTTLE_STEP
     - RW
     - yes
     - 1
     - [2:0] throttle levels eased per release step (0 holds the emergency
       throttle until the last skip step)
   * - 0x920
     - DRP_STATUS
     - RO
     -
     - 0
     - [2c+1:2c] state of cluster c (0 idle, 1 hold, 2 release)
   * - 0x940 + 4c
     - DRP_SKIP[c]
     - RO
     -
     - 0
     - [3:0] skip ratio of cluster c

Di/dt predictor registers
-------------------------

The predictor settings are set per cluster, c = 0 to 7. DDT_DETECT and
DDT_TIMING reset to the recommended settings, and DDT_RESPONSE to a
pre-throttle of 4 with no pre-skip. The predictor is off after reset, because
every ENABLE resets to zero. A write to DDT_DETECT[c] with WINDOW outside 1 to
8 or RISE outside 1 to 120 is refused (section `Access rules`_), so both
fields always hold a legal value. A LEVEL above 120 is accepted and never
met. DDT_CLEAR takes a clear vector like SEQ_ERROR: a write sends bits [7:0]
to pmc_ddt as a one-cycle pulse per cluster, and every bit that is 1 restarts
the event count of its cluster.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0xB00 + 4c
     - DDT_CTRL[c]
     - RW
     - yes
     - 0
     - [0] ENABLE
   * - 0xB20 + 4c
     - DDT_DETECT[c]
     - RW
     - yes
     - 0x00201804
     - [3:0] WINDOW in cycles, 1 to 8 (4), [14:8] RISE in issue slots, 1
       to 120 (24), [22:16] LEVEL in issue slots, 0 to 127 (32)
   * - 0xB40 + 4c
     - DDT_RESPONSE[c]
     - RW
     - yes
     - 0x04
     - [2:0] THROTTLE, pre-throttle level (4), [7:4] SKIP, pre-skip ratio (0)
   * - 0xB60 + 4c
     - DDT_TIMING[c]
     - RW
     - yes
     - 0x00080020
     - [15:0] HOLD in cycles (32), [31:16] DWELL in cycles (8)
   * - 0xB80 + 4c
     - DDT_EVENTS[c]
     - RO
     -
     - 0
     - events in force of cluster c since the last clear, saturating at
       2^32 - 1
   * - 0xBA0
     - DDT_CLEAR
     - WO
     -
     -
     - [c] restart the event count of cluster c
   * - 0xBA4
     - DDT_STATUS
     - RO
     -
     - 0
     - [2c+1:2c] state of cluster c (0 idle, 1 hold, 2 release)
   * - 0xBC0 + 4c
     - DDT_LEVEL[c]
     - RO
     -
     - 0
     - [2:0] pre-throttle PT, [7:4] pre-skip PS in force

The reset values may be retuned from plant measurements. The register header
and ``pmc_reg_pkg`` hold them, and the values above are those in force.

Voltage trimming registers
--------------------------

The trimming settings are set per cluster, c = 0 to 7, and cluster c is
sequencer domain c. The uncore is never trimmed and has no trimming
registers. Trimming is off after reset, because every ENABLE resets to zero.
VTR_TARGET resets to LOWER 0 and UPPER 255, a band that no window minimum
leaves, and VTR_WINDOW to a window of 4 strobes, a back-off step of 2 and a
hold-off of 4 windows. LIMIT and BACKOFF count VID steps of 5 mV, and LOWER
and UPPER are calibrated monitor codes, compared like the thresholds in
CPM_THRESHOLD. Every setting reaches pmc_vtr and pmc_seq in the cycle after
the completion cycle of its write, and the section of pmc_vtr states from
which window each one is used.

Three kinds of write are refused with PSLVERR and change nothing (section
`Access rules`_), so that the stored settings are always legal:

* a write to VTR_LIMIT[c] unless VTR_CTRL[c].ENABLE is 0 and pmc_seq reports
  domain c untrimmed, its rail range already meeting the untrimmed table
  minimum;
* a write to VTR_TARGET[c] with LOWER (bits [7:0]) above UPPER (bits
  [15:8]);
* a write to VTR_WINDOW[c] with WINDOW (bits [8:0]) outside 1 to 256 or
  BACKOFF (bits [20:16]) equal to 0.

ENABLE and the untrimmed state are taken in the setup cycle of the write,
like the lock, so L never changes under a trimmed rail. To change L,
software clears ENABLE, repeats the VTR_LIMIT[c] write until it is accepted
and then sets ENABLE again.

VTR_STATUS reads the trim state that pmc_seq reports for the domain. TRIM is
the trim t that pmc_seq wants for its goal entry, and IMPLIED is the trim
that the rail range implies, max(0, VID_e - vid_low) with VID_e the untrimmed
VID of the goal entry, or 0 while the operating point is not known. MEMORY
is the trim memory of the goal entry (section `Trim memory`_ of the
sequencer), the trim to which the domain climbs back after a return to that
entry. The memory of the other entries cannot be read. MEMORY is 0 while
trimming is disabled. Before a
planned reset of the controller alone, software clears every ENABLE and waits
for every TRIM and IMPLIED to read 0, because the regulator keeps a trimmed
rail across such a reset.

The three counts are 32 bits and saturate at 2^32 - 1. VTR_LOWERED counts the
TrimLower decisions of pmc_vtr (the rail one step down at a window end or as
a memory step),
VTR_RAISED the TrimRaise decisions (one step up) and VTR_BACKOFFS the
TrimBackoff decisions, one per warning edge and one per further step of a
persisting warning. VTR_CLEAR takes a clear vector like DDT_CLEAR: a write sends bits
[7:0] to pmc_vtr as a one-cycle pulse per cluster, and every bit that is 1
restarts the three counts of its cluster.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0xC00 + 4c
     - VTR_CTRL[c]
     - RW
     - yes
     - 0
     - [0] ENABLE
   * - 0xC20 + 4c
     - VTR_LIMIT[c]
     - RW
     - yes
     - 0
     - [4:0] LIMIT, trim limit L in VID steps, 0 to 31 (0)
   * - 0xC40 + 4c
     - VTR_TARGET[c]
     - RW
     - yes
     - 0xFF00
     - [7:0] LOWER target code (0), [15:8] UPPER target code (255)
   * - 0xC60 + 4c
     - VTR_WINDOW[c]
     - RW
     - yes
     - 0x04020004
     - [8:0] WINDOW K in interval strobes, 1 to 256 (4), [20:16] BACKOFF B
       in VID steps, 1 to 31 (2), [31:24] HOLDOFF in windows, 0 to 255 (4)
   * - 0xC80 + 4c
     - VTR_STATUS[c]
     - RO
     -
     - 0
     - [4:0] TRIM, trim t wanted for the goal entry, [15:8] IMPLIED, trim
       implied by the rail range, [20:16] MEMORY, trim memory of the goal
       entry
   * - 0xCA0 + 4c
     - VTR_LOWERED[c]
     - RO
     -
     - 0
     - steps down of the rail of cluster c since the last clear,
       saturating at 2^32 - 1
   * - 0xCC0 + 4c
     - VTR_RAISED[c]
     - RO
     -
     - 0
     - steps up of the rail of cluster c since the last clear, saturating
       at 2^32 - 1
   * - 0xCE0 + 4c
     - VTR_BACKOFFS[c]
     - RO
     -
     - 0
     - back-offs of cluster c since the last clear, saturating at
       2^32 - 1
   * - 0xD00
     - VTR_CLEAR
     - WO
     -
     -
     - [c] restart the three counts of cluster c

VTR_CLEAR and the LDO counts below are the only registers at 0xD00 to
0xDFC, and the other words of that page are unmapped.

LDO registers
-------------

The LDO settings are set per cluster, c = 0 to 7, and the core status per
core, k = 0 to 63, core k in cluster k / 8 (section `Per-core LDO control
(pmc_ldo)`_). LDO control is off after reset, because every ENABLE resets to
zero, and every core is then in bypass. LIMIT counts VID steps of 5 mV, LOWER
and UPPER are calibrated monitor codes compared like those of VTR_TARGET, and
COARSE, RAMP and FLOOR count legs. Every setting reaches pmc_ldo in the cycle
after the completion cycle of its write. LDO_BOOST resets with the boost
disabled, and the recommended setting is its reset value with ENABLE set
(0x20040201).

Four kinds of write are refused with PSLVERR and change nothing (section
`Access rules`_):

* a write to LDO_LIMIT[c] unless LDO_CTRL[c].ENABLE is 0 and every core of
  cluster c is in bypass (all eight counts at 255), both taken in the setup
  cycle of the write;
* a write to LDO_TARGET[c] with LOWER (bits [7:0]) above UPPER (bits
  [15:8]);
* a write to LDO_LOOP[c] with COARSE (bits [3:0]) or RAMP (bits [15:8])
  equal to 0;
* a write to LDO_BOOST[c] with WINDOW (bits [10:8]) outside 1 to 4 or
  THRESHOLD (bits [19:16]) equal to 0.

LDO_CORE[k] reads the state of core k: its trim u, its live count, its mode
(0 bypass, 1 regulation, 2 ramp) and its fault. The fault is sticky and
cleared by writing 1 to its bit in LDO_FAULT[c], which stays writable under
the lock. The six counts are 32 bits and saturate at 2^32 - 1, and LDO_CLEAR
takes a clear vector like VTR_CLEAR: a write sends bits [7:0] to pmc_ldo as a
one-cycle pulse per cluster, and every bit that is 1 restarts the six counts
of its cluster. LDO_BOOSTS[c] adds, in every cycle, the number of cores of
cluster c that boost in that cycle, so a hint step of a core that qualifies
adds WINDOW.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0xD40 + 4c
     - LDO_LOWERED[c]
     - RO
     -
     - 0
     - core trim steps down (u up by one) in cluster c since the last
       clear, saturating at 2^32 - 1
   * - 0xD60 + 4c
     - LDO_RAISED[c]
     - RO
     -
     - 0
     - core trim steps up (u down by one at a window end)
   * - 0xD80 + 4c
     - LDO_BACKOFFS[c]
     - RO
     -
     - 0
     - core back-offs by a warning edge or an emergency
   * - 0xDA0 + 4c
     - LDO_TRANSFERS[c]
     - RO
     -
     - 0
     - trim decreases of the rail issued as transfers
   * - 0xDC0 + 4c
     - LDO_DROPOUT[c]
     - RO
     -
     - 0
     - cycles with at least one core of cluster c in dropout
   * - 0xDE0 + 4c
     - LDO_BOOSTS[c]
     - RO
     -
     - 0
     - core boosts in cluster c, one per core and cycle with a boost
   * - 0xE00 + 4k
     - LDO_CORE[k]
     - RO
     -
     - 0x0000FF00
     - [3:0] U, core trim u, [15:8] COUNT, leg count, [17:16] MODE, 0
       bypass, 1 regulation, 2 ramp, [24] FAULT
   * - 0xF00 + 4c
     - LDO_CTRL[c]
     - RW
     - yes
     - 0xFF00
     - [0] ENABLE (0), [15:8] MASK, bit j enables core 8c + j (0xFF)
   * - 0xF20 + 4c
     - LDO_LIMIT[c]
     - RW
     - yes
     - 0
     - [3:0] LIMIT, core trim limit L_ldo in VID steps, 0 to 15 (0)
   * - 0xF40 + 4c
     - LDO_TARGET[c]
     - RW
     - yes
     - 0xFF00
     - [7:0] LOWER target code (0), [15:8] UPPER target code (255)
   * - 0xF60 + 4c
     - LDO_LOOP[c]
     - RW
     - yes
     - 0x04200804
     - [3:0] COARSE in legs, 1 to 15 (4), [15:8] RAMP in legs per cycle,
       1 to 255 (8), [23:16] FLOOR in legs (32), [31:24] HOLDOFF in
       windows (4)
   * - 0xF80 + 4c
     - LDO_FAULT[c]
     - W1C
     -
     - 0
     - [j] fault of core 8c + j
   * - 0xFA0
     - LDO_CLEAR
     - WO
     -
     -
     - [c] restart the six counts of cluster c
   * - 0xFC0 + 4c
     - LDO_BOOST[c]
     - RW
     - yes
     - 0x20040200
     - [0] ENABLE (0), [10:8] WINDOW in cycles, 1 to 4 (2), [19:16]
       THRESHOLD in issue slots, 1 to 15 (4), [31:24] HOLD in cycles,
       0 to 255 (32)

The other words of 0xE00 to 0xFFC are unmapped.

Socket budget exchange registers
--------------------------------

The exchange registers set and observe pmc_sbx (section `Socket budget
exchange (pmc_sbx)`_), and s = 0 to 3 is the socket. Every setting is under
the lock bit and reaches pmc_sbx in the cycle after the completion cycle of
its write. The floors in use are SBX_FLOOR[0] to SBX_FLOOR[N-1], where N is
the socket count in use, which SBX_STATUS.COUNT reads. Six kinds of write are
refused with PSLVERR and change nothing (section `Access rules`_), so the
stored settings always meet the rules of the exchange:

* a write to SBX_PERIOD with E (bits [4:0]) outside 10 to 20 or above
  SBX_LEASE - 2;
* a write to SBX_RETRY with bits [15:0] below 2,176;
* a write to SBX_LEASE with LEASE (bits [4:0]) below SBX_PERIOD + 2 or
  above 23;
* a write to SBX_BOARD with bits [17:0] below the sum of the floors in use;
* a write to SBX_FLOOR[s] with bits [15:0] below 0x0280 or above SBX_CAP[s],
  or with which the floors in use would sum above SBX_BOARD;
* a write to SBX_CAP[s] with bits [15:0] below SBX_FLOOR[s].

Every write to SBX_BOARD that ends with PSLVERR, under the lock as well,
sets the SBX_BOARD_REFUSED interrupt. To lower the board power below the
floors, software first lowers the floors, and to raise a floor above the
board power it first raises SBX_BOARD.

SBX_STATUS to SBX_NUMBERS read the socket's own member, and SBX_GRANT[s] to
SBX_DEMAND[s] read member s as the coordinator holds it, which is
meaningful on socket 0 only. These registers follow the straps and the state
of pmc_sbx and have no reset value of their own. STATE reads 0 for ABSENT,
1 for SYNCING, 2 for ACTIVE and 3 for EXPIRED. The four counts are 32 bits,
saturate at 2^32 - 1 and are cleared together by SBX_CLEAR.

The registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 14 42

   * - Offset
     - Name
     - Type
     - Lock
     - Reset
     - Fields
   * - 0x3000
     - SBX_CTRL
     - RW
     - yes
     - 0
     - [0] ENABLE
   * - 0x3004
     - SBX_PERIOD
     - RW
     - yes
     - 16
     - [4:0] E, period of 2^E cycles, 10 to 20 and at most SBX_LEASE - 2
   * - 0x3008
     - SBX_RETRY
     - RW
     - yes
     - 4096
     - [15:0] retransmit timeout in cycles, 2,176 to 65,535
   * - 0x300C
     - SBX_LEASE
     - RW
     - yes
     - 18
     - [4:0] LEASE, lease of 2^LEASE cycles, SBX_PERIOD + 2 to 23
   * - 0x3010
     - SBX_BOARD
     - RW
     - yes
     - 0x0FA00
     - [17:0] P_board requested, U11.7 W, at least the sum of the floors
       in use
   * - 0x3014
     - SBX_STATUS
     - RO
     -
     -
     - [17:0] P_board in force, U11.7 W, [18] ACTIVE, [19] COORDINATOR,
       [21:20] SOCKET, strap, [24:22] COUNT, socket count in use, [25]
       RESYNCED, [26] LEASE_LIVE, [27] LOST
   * - 0x3018
     - SBX_MEMBER
     - RO
     -
     -
     - [15:0] CEILING, ceiling C_in, [31:16] FLOOR, floor F_app of the
       last applied grant
   * - 0x301C
     - SBX_NUMBERS
     - RO
     -
     -
     - [3:0] EPOCH, member epoch, [7:4] SEQ, next expected grant number,
       [11:8] REPORT, report number
   * - 0x3020 + 4s
     - SBX_FLOOR[s]
     - RW
     - yes
     - 0x0280
     - [15:0] floor F[s] of socket s, U9.7 W
   * - 0x3030 + 4s
     - SBX_CAP[s]
     - RW
     - yes
     - 0xFA00
     - [15:0] cap C[s] of socket s, U9.7 W
   * - 0x3040 + 4s
     - SBX_GRANT[s]
     - RO
     -
     -
     - [15:0] ACKED, acknowledged grant A, [31:16] COUNTED, counted
       value K
   * - 0x3050 + 4s
     - SBX_OUTSTANDING[s]
     - RO
     -
     -
     - [15:0] GRANT, outstanding grant O, [16] VALID, a grant is
       outstanding, [18:17] STATE, [23:20] EPOCH, [27:24] SEQ, number of
       the next grant
   * - 0x3060 + 4s
     - SBX_DEMAND[s]
     - RO
     -
     -
     - [15:0] DEMAND, reported demand D, [31:16] AVERAGE, reported
       average V
   * - 0x3070
     - SBX_GRANTS
     - RO
     -
     - 0
     - grants applied by the member
   * - 0x3074
     - SBX_RETRIES
     - RO
     -
     - 0
     - grants sent again by the coordinator
   * - 0x3078
     - SBX_DROPPED
     - RO
     -
     - 0
     - beats dropped at the input
   * - 0x307C
     - SBX_LEASE_LOSSES
     - RO
     -
     - 0
     - leases lost at the member or expired at the coordinator
   * - 0x3080
     - SBX_CLEAR
     - WO
     -
     -
     - [0] clear the four counts

Tables
------

The leakage and budget tables are flop shadows inside the register block and
are accessed like registers, so a write completes without a wait state and a
read takes one (section `APB timing`_). The other tables live in their units and
are reached over the internal table bus (section `Table bus`_), so their
accesses take wait states. The table words are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 8 52

   * - Offset
     - Name
     - Type
     - Lock
     - Layout
   * - 0x1000 + 4i
     - LEAK[i]
     - RW
     - yes
     - [15:0] leakage at temperature point i / 8 and VID point i mod 8,
       i = 0 to 63, shadow, reset 0
   * - 0x1400 + 4m
     - MON_OFFSET[m]
     - RW
     - yes
     - [7:0] signed offset of monitor m, m = 0 to 127, reset 0, takes effect
       at once
   * - 0x1800 + 4s
     - SENSOR_CAL[s]
     - RW
     - yes
     - [15:0] gain U4.12, [27:16] offset S9.3, sensor s = 0 to 143, reset
       0x00001000, takes effect on the next record
   * - 0x2000 + 4(16k + e)
     - COEF[k][e]
     - RW
     - yes
     - [15:0] coefficient of event e for core k, shadow of cluster k / 8
   * - 0x4000 + 256d + 8e
     - PST[d][e] word 0
     - RW
     - yes
     - [7:0] VID, [15:8] divider, [31:16] nominal power U9.7 W, shadow
   * - 0x4004 + 256d + 8e
     - PST[d][e] word 1
     - RW
     - yes
     - [15:0] V squared U1.15, [31:16] 1/V U2.14, shadow

A shadow reads back what was last written to it or, after a commit, the
committed table. RAM shadows have no reset value, and software must write
every entry before its first commit. The flop shadows (leakage and budget)
reset to zero.

The mapped table ranges are 0x1000 to 0x10FC, 0x1400 to 0x15FC, 0x1800 to
0x1A3C, 0x2000 to 0x2FFC and 0x4000 to 0x48FC. Every other address above
0x0FFF is unmapped, including the P-state space of domains 9 and above,
except the exchange registers at 0x3000 to 0x3080.

Access rules
------------

A mapped address is one that names a register or table word in the tables
above. Every other address is unmapped, including the gaps inside a group
(for example 0x03C, 0x124, 0x218 and 0x50C). An access completes with
``pslverr_o`` high and changes nothing in these cases:

* the address is unmapped (read or write);
* a write to an RO register;
* a write to a register or table marked Lock while CTRL.LOCK is set;
* a write to DDT_DETECT[c] with WINDOW (bits [3:0]) outside 1 to 8 or RISE
  (bits [14:8]) outside 1 to 120;
* a write to VTR_LIMIT[c] while VTR_CTRL[c].ENABLE is 1 or while pmc_seq
  does not report domain c untrimmed;
* a write to VTR_TARGET[c] with LOWER (bits [7:0]) above UPPER (bits
  [15:8]);
* a write to VTR_WINDOW[c] with WINDOW (bits [8:0]) outside 1 to 256 or
  BACKOFF (bits [20:16]) equal to 0;
* a write to LDO_LIMIT[c] while LDO_CTRL[c].ENABLE is 1 or while a core of
  cluster c is not in bypass;
* a write to LDO_TARGET[c] with LOWER above UPPER;
* a write to LDO_LOOP[c] with COARSE or RAMP equal to 0;
* a write to LDO_BOOST[c] with WINDOW outside 1 to 4 or THRESHOLD equal
  to 0;
* a write to SBX_PERIOD, SBX_RETRY, SBX_LEASE, SBX_BOARD, SBX_FLOOR[s] or
  SBX_CAP[s] that breaks its rule in section `Socket budget exchange
  registers`_;
* a write to a shadow whose commit is pending (a P-state domain with its
  PST_COMMIT bit set, a coefficient word of a cluster with its COEF_COMMIT
  bit set, the leakage or budget table with its TBL_COMMIT bit set);
* a write with ``pstrb_i`` other than ``4'b1111``.

``pstrb_i`` is ignored on reads. Reads of shadows with a commit pending are
allowed, and no read of a mapped address is an error. A read of a WO
register returns zero with no error. The read data of a write, and of an
access that ends with an error, is zero.

CTRL.LOCK is set by writing 1 and cleared only by reset. Once locked, writes
to CTRL are errors, so ENABLE cannot change. A write that sets LOCK also
writes ENABLE from bit 0 in the same access. The registers without a Lock
mark stay writable, so status clears, error clears, interrupt enables,
snapshots, operating system requests and counter clears (DDT_CLEAR and
VTR_CLEAR among them) keep working while locked. The predictor settings
DDT_CTRL, DDT_DETECT, DDT_RESPONSE and DDT_TIMING are locked, and so are the
trimming settings VTR_CTRL, VTR_LIMIT, VTR_TARGET and VTR_WINDOW, and the
LDO settings LDO_CTRL, LDO_LIMIT, LDO_TARGET, LDO_LOOP and LDO_BOOST.
LDO_FAULT and LDO_CLEAR are not locked. The exchange settings SBX_CTRL to
SBX_BOARD, SBX_FLOOR and SBX_CAP are locked, and SBX_CLEAR is not.

Lock and pending state are checked in the setup cycle of the access (section
`APB timing`_). Neither can become set between the setup cycle and the end
of the access, because only an APB write sets them. A commit that completes
in the setup cycle or later still counts as pending for that access. A
VTR_LIMIT write is decided in the setup cycle too, on VTR_CTRL[c].ENABLE and
the untrimmed state that pmc_seq reports in that cycle. The exchange write
checks read the settings and the socket count of the setup cycle as well.

APB timing
----------

The slave captures an access in the first cycle in which ``psel_i`` is high
and no access is in progress. This is the setup cycle S of a normal
transfer. In that cycle it decodes ``paddr_i``, decides the error from the
rules above, and samples ``pwrite_i``, ``pwdata_i`` and ``pstrb_i``. For a
register read it registers the decoded block, word and LDO page. The access
phase starts in cycle A = S + 1. In cycle A a register read drives the read
multiplexer from those flops into the ``prdata_o`` flop, so a register read
completes in cycle A + 1, one wait state later than a write. If ``psel_i``
and ``penable_i`` are both high in the first cycle after reset, that cycle
is taken as the capture cycle, so an access left over from reset completes
one cycle later than the table below gives.

The completion of each kind of access is given below. ``pready_o``,
``prdata_o`` and ``pslverr_o`` are driven from flops and are valid together
in the completion cycle. ``pready_o`` is low in every other cycle and while
reset is asserted.

.. list-table::
   :header-rows: 1
   :widths: 36 20 44

   * - Access
     - Completion cycle
     - Read data
   * - register, leakage or budget table word write, or any access with an
       error
     - A (no wait state)
     - zero
   * - register, leakage or budget table word read
     - A + 1 (one wait state)
     - value in cycle A
   * - table word over the table bus
     - R + 1
     - ``read_data`` of the unit in cycle R (zero for a write)

R is the cycle in which the unit answers with ``ready`` (section
`Table bus`_). A register read therefore returns the value that the register
or the unit's status held in the first access cycle A.

Release 1.0 completed a register read in cycle A with the value of cycle S.
The path from ``paddr_i`` through the decode and the read multiplexer of
every register into the ``prdata_o`` flop then had to fit in one clock
cycle, and the layout of the register block missed setup at the slow corner
on it. The read now takes one wait state, and the path is cut at the flops
of the decoded address. The handshake is unchanged otherwise: a master that
waits for ``pready_o`` sees only the extra cycle. An assertion checks that
every register read completes exactly one cycle after its first access
cycle.

A write and a read that meet on one register in consecutive transfers:

* write, then read: the write lands at the edge that ends its completion
  cycle A\ :sub:`w`. The read's setup cycle is A\ :sub:`w` + 1 at the
  earliest and its data is taken one cycle later, so the read returns the
  written value (or, for a status that the write clears, the cleared value,
  see below).
* read, then write: the read takes its data in its cycle A and completes in
  A + 1; the write's setup cycle is A + 2 at the earliest, so the read
  returns the value from before the write.
* a write refused with ``pslverr_o`` changes nothing, and a read after it
  returns the old value.

A write takes effect at the rising edge that ends its completion cycle. A
configuration output of the register block changes in the cycle after the
completion cycle, which is cycle A + 1 for a register write, and the unit
sees the new value from that cycle on. The pulse of a WO register and the
SEQ_ERROR clear vector are high for exactly the completion cycle A, so the
unit acts at the same edge as a register write. The DDT_CLEAR and VTR_CLEAR
vectors are timed the same way. The LDO counts show the restart by an
LDO_CLEAR pulse in cycle A + 2 (section `Counts and clear`_ of pmc_ldo). In
either case the next APB access reads the updated value, even when it follows
back to back, because a read takes its data in its first access cycle, at
least two cycles after the write's completion cycle.

Table bus
---------

The coefficient, P-state, sensor calibration and monitor offset tables are
reached over one table bus per unit. The register block raises ``valid`` in
cycle A of the access, with ``write``, ``address`` and ``write_data``, and
holds all four stable up to and including cycle R, in which the unit pulses
``ready`` for one cycle. For a read, ``read_data`` is valid in cycle R.
``valid`` is low from cycle R + 1, and the APB access completes in cycle
R + 1. At most one table request is in flight at a time. An access with an
error never reaches the table bus.

The address is the word index within the table, (``paddr_i`` - base) >> 2,
as listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 54

   * - Table
     - Base
     - Words
     - Unit and address
   * - coefficients
     - 0x2000
     - 1024
     - pmc_pwe, address 16k + e
   * - P-state
     - 0x4000
     - 576
     - pmc_seq, address 64d + 2e + word, so domain = address[9:6], entry =
       address[5:1], word = address[0], address[11:10] zero
   * - sensor calibration
     - 0x1800
     - 144
     - pmc_tsn, address s
   * - monitor offsets
     - 0x1400
     - 128
     - pmc_cpm, address m

A unit answers at most 95 cycles after ``valid`` rises (R <= A + 95), so a
table access completes within ``TableWaitMax`` = 96 cycles of cycle A. The
register block has no time-out of its own, and an assertion checks the bound
in simulation.

Tables and commits
------------------

The P-state, coefficient, leakage and budget tables have a shadow, which
software writes and reads, and an active copy, which the datapath uses.
Writing 1 to a commit bit makes the commit pending. A write of 1 to a bit
that is already pending has no effect and is not an error. The owning unit
applies the commit when the domain is idle, and then answers with exactly one
of done, refused or failed. The register block takes an answer only while
its bit is pending.

Each pending bit goes to its unit as a level, and the unit answers with a
one-cycle pulse on one of the ``done``, ``refused`` and ``failed`` flags of
its commit answer. The timing is as follows, for a commit write completing in
cycle A and an answer in cycle C:

* the pending level (PST_COMMIT, COEF_COMMIT, TBL_COMMIT read the same
  levels) is high from cycle A + 1;
* the unit may answer in any cycle C >= A + 1 in which the level is high;
* in cycle C + 1 the pending bit is clear, and the matching bit of
  PST_DONE, PST_REFUSED, PST_FAILED, COEF_DONE, TBL_DONE or TBL_REFUSED is
  set, along with the INT_STATUS bit of the same kind and, for done, the
  TABLE_VALID bit of the table;
* a new commit of the same bit can be written from the access after that.

The answers without a status register are taken as follows. A refused or
failed answer of a coefficient commit, and a refused or failed answer of a
leakage commit, clear the pending bit and set no status, interrupt or valid
bit. A failed answer of a budget commit does the same. The units are not
expected to give these answers.

The first done answer of each table sets its TABLE_VALID bit, which only
reset clears. Until ENABLE is set and a domain's P-state table is valid, the
domain makes no transition. A cluster's estimate is zero until its
coefficient table is valid, and leakage is zero until the leakage table is
valid. The allocator grants nothing above the floors until the budget table
is valid. Per-monitor offsets and sensor calibration take effect without a
commit.

The point at which each unit applies a commit is given below.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Table
     - Unit
     - Commit point
   * - P-state, per domain
     - pmc_seq
     - when the domain has no transition in flight (section of pmc_seq)
   * - Coefficients, per cluster
     - pmc_pwe
     - at an interval boundary
   * - Leakage
     - pmc_pwe
     - at an interval boundary
   * - Budget
     - pmc_bud
     - at a control tick boundary, before the limiter reads the floor sum

Interrupts
----------

INT_STATUS bits are set by hardware events and cleared by writing 1. An
event in cycle C sets its bit in cycle C + 1. If a hardware set and a clear
of the same bit fall in the same cycle, the bit stays set. ``irq_o`` is high
while any bit of INT_STATUS AND INT_ENABLE is set and is driven from a flop,
one cycle after the status and enable it reflects. A write to INT_ENABLE in
cycle A therefore changes ``irq_o`` in cycle A + 2, and an event in cycle C
raises ``irq_o`` in cycle C + 2.

The interrupt bits and their sources are listed below. Bits 0 to 5 are set
by commit answers of any domain, cluster or table, and the other bits by
one-cycle event pulses from the units.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Name
     - Set by
   * - 0
     - PST_DONE
     - a P-state commit done
   * - 1
     - PST_REFUSED
     - a P-state commit refused
   * - 2
     - PST_FAILED
     - a P-state commit failed
   * - 3
     - COEF_DONE
     - a coefficient commit done
   * - 4
     - TBL_DONE
     - a leakage or budget commit done
   * - 5
     - TBL_REFUSED
     - a budget commit refused
   * - 6
     - TLM_ERROR
     - a telemetry record dropped (duplicate, late or malformed)
   * - 7
     - TLM_GAP
     - an interval gap
   * - 8
     - TLM_STALE
     - a boundary after which at least one core is newly stale
   * - 9
     - SENSOR_ERROR
     - a sensor record with an index out of range
   * - 10
     - VR_TIMEOUT
     - a regulator acknowledge or ready timeout
   * - 11
     - VR_BAD_ACK
     - a regulator or divider acknowledge dropped
   * - 12
     - DIV_TIMEOUT
     - a divider acknowledge timeout
   * - 13
     - CRIT_TRIP
     - the critical trip set
   * - 14
     - HOT_CHANGE
     - the hot set changed at a thermal period boundary
   * - 15
     - DROOP
     - a cluster left idle for hold
   * - 16
     - ALERT
     - a rising edge of the synchronized regulator alert
   * - 17
     - FLOOR_BIND
     - the floors started to bind the budget
   * - 18
     - LDO_FAULT
     - a comparator fault of any core set (``status_o.fault_event`` of
       pmc_ldo)
   * - 19
     - SBX_LEASE
     - a lease lost at the member or expired at the coordinator
       (``status_o.lease_event`` of pmc_sbx)
   * - 20
     - SBX_BOARD_REFUSED
     - a write to SBX_BOARD refused with PSLVERR, an event in the
       completion cycle of the write
   * - 21
     - SBX_DROP
     - a beat dropped at the exchange input (``status_o.drop_event`` of
       pmc_sbx)

Requests that meet
------------------

APB accesses are serial, so two APB writes never meet. The outcome wherever
an APB access meets a hardware request on one register in the same cycle is
given below. Cycle A is the completion cycle of the access and S its setup
cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - W1C clear of a status bit (INT_STATUS or a commit status register)
       and a hardware set of it in cycle A
     - the bit stays set
   * - commit write of a bit and the unit's answer for that bit in cycle A
     - the write is ignored, because the bit was pending, and the answer
       completes the commit
   * - commit write of a bit that is pending and not answered in cycle A
     - no effect, the commit stays pending
   * - shadow write and the answer of its pending commit in cycle S or A
     - the write is refused with PSLVERR, because the bit was pending in
       cycle S
   * - register read and a hardware change of the register in cycle S
     - the read returns the value before the change
   * - answers of several domains, clusters or tables in one cycle
     - every answer is taken, and each INT_STATUS bit is set once
   * - a unit answering two of done, refused and failed in one cycle
     - a protocol error of the unit, caught by an assertion, and every
       flag given sets its own bit
   * - SEQ_ERROR clear and a new error of the same bit in cycle A
     - the bit stays set (held in pmc_seq)
   * - a WO clear or SNAPSHOT pulse and a unit's own update in cycle A
     - given in the unit's section
   * - DDT_CLEAR of cluster c and an event in force of cluster c in cycle A
     - DDT_EVENTS[c] reads 1 from cycle A + 1, because the event counts
       after the clear
   * - write of a predictor setting (DDT_CTRL to DDT_TIMING) and a step of
       the predictor in cycle A
     - the step of cycle A uses the old value, the new value applies from
       cycle A + 1
   * - refused DDT_DETECT write and any predictor activity
     - the write changes nothing, the predictor runs on with the old
       settings
   * - VTR_LIMIT[c] write and a change of the untrimmed state of domain c
       in cycle S or A
     - the state in cycle S decides, so the write is refused if domain c is
       not untrimmed in cycle S, even if it becomes so in cycle A, and
       accepted if it is untrimmed in cycle S, even if that ends in cycle A.
       ENABLE is 0 in either case and stays 0 until a later write, so the new
       L is not used before then
   * - VTR_CTRL[c] write that clears ENABLE and a trim decision of cluster c
       in cycle A
     - the decision of cycle A is applied with ENABLE still 1. ENABLE is 0
       at pmc_vtr and pmc_seq from cycle A + 1, so pmc_vtr issues TrimClear
       and pmc_seq clears t, which is 0 from cycle A + 2. A rail request
       already queued or accepted completes, and the rail returns to the
       table VID of the goal entry by an ordinary raise
   * - VTR_CLEAR of cluster c and a counted decision of cluster c in cycle A
     - the count of that decision reads 1 from cycle A + 1, because the
       decision counts after the clear, and the other two counts read 0
   * - write of a trimming setting (VTR_CTRL to VTR_WINDOW) and a decision
       of pmc_vtr in cycle A
     - the decision of cycle A uses the old value, and the new value reaches
       pmc_vtr and pmc_seq from cycle A + 1
   * - refused VTR_LIMIT, VTR_TARGET or VTR_WINDOW write and any trimming
       activity
     - the write changes nothing, and trimming runs on with the old settings
   * - SBX_CLEAR and a counted exchange event in cycle A or A + 1
     - the event is not counted, because pmc_sbx clears the counts in
       cycle A + 1, and every count reads 0 from cycle A + 2
   * - write of an exchange setting and a step of pmc_sbx in cycle A
     - the step of cycle A uses the old value, and the new value reaches
       pmc_sbx from cycle A + 1
