Thermal sensing (pmc_tsn)
=========================

The unit takes the records of the 144 thermal sensors from the thermal
stream, calibrates each raw code to a temperature, filters it with an
eight-sample moving average and keeps the latest filtered value of every
sensor. Once per thermal period it publishes, per domain, the hottest
filtered value, a predicted temperature from the slope since the previous
period and a hot flag with hysteresis. A filtered value at or above the
critical threshold latches the critical trip until reset. Sensor s belongs to
domain s / 16. The unit does not depend on CTRL.ENABLE, so it takes records,
filters, publishes and trips while ENABLE is low as well.

The unit is sized by the parameters ``NumSensors`` (default 144) and
``NumDomains`` (default 9), and ``pmc_top`` uses the defaults, which the rest
of this section assumes.

Cycle t below is a cycle of ``clk_i``. A value "in cycle t" is the value held
by a flop between the rising edge that starts cycle t and the rising edge that
ends it. Cycle 0 is the first cycle after reset. Temperatures are S9.3
(0.125 degC per LSB, -2048 to 2047) unless a width is given.

Ports
-----

The unit's ports are listed below. ``cfg_i``, ``clear_i`` and the table bus
come from the register block.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``ths_tvalid_i``, ``ths_tready_o``
     - in, out
     - 1 each
     - thermal stream handshake
   * - ``ths_tdata_i``
     - in
     - 32
     - [23:16] sensor index, [11:0] raw code U12, other bits ignored
   * - ``timebase_i``
     - in
     - ``timebase_t``
     - interval boundary and thermal period strobes
   * - ``cfg_i``
     - in
     - ``cfg_tsn_t``
     - TSN_HOT_SET, TSN_HOT_CLEAR, TSN_CRITICAL, TSN_SLOPE
   * - ``table_i``, ``table_o``
     - in, out
     - table bus
     - calibration table access (SENSOR_CAL)
   * - ``clear_i``
     - in
     - 1
     - one-cycle pulse from a write of TSN_CLEAR
   * - ``thermal_o``
     - out
     - ``thermal_t``
     - published domain temperatures, predictions, hot set and hottest
   * - ``status_o``
     - out
     - ``tsn_status_t``
     - bad index count, critical trip and events
   * - ``crit_trip_o``
     - out
     - 1
     - critical trip, from a flop

Record intake
-------------

``ths_tready_o`` is high in the even cycles after reset (0, 2, 4, ...) and
low in the odd cycles and during reset. A record is accepted in a cycle in
which ``ths_tvalid_i`` and ``ths_tready_o`` are both high, so the stream
sustains one record every two cycles. Every accepted record is processed, and
no later stage stalls.

A record whose sensor index is 144 or more is dropped. It does not touch the
calibration, the history or any filtered value. A drop accepted in cycle a
increments the count ``status_o.bad_index`` at the end of cycle a+1, so the
new count shows in cycle a+2, and ``status_o.bad_index_event`` is high in
cycle a+2 for one cycle. The count is 32 bits wide and saturates at
``32'hFFFF_FFFF``. A ``clear_i`` pulse in cycle c sets the count to zero at
the end of cycle c. When the clear and an increment both fall at the end of
cycle c, the clear is applied first, so the count reads 1 in cycle c+1.

Calibration
-----------

Every sensor has a gain g (U4.12) and an offset o (S9.3) in flops. Reset sets
every gain to ``16'h1000`` (unity) and every offset to zero. The raw code r
(U12) counts 0.125 degC per LSB at unity gain. The calibrated sample c is
computed as follows, with every intermediate formed without overflow.

.. code-block:: text

   p = r * g                              28 bits, unsigned
   q = (p + 2048) >> 12                   16 bits, unsigned, round half up
   v = q + o                              signed, o sign-extended
   c = min(max(v, -2048), 2047)           S9.3

A record accepted in cycle a uses the gain and offset held in cycle a+1.

The calibration table is read and written over the table bus. Word address s
(0 to 143) is sensor s, with the gain in data bits [15:0] and the offset in
bits [27:16]. The unit answers a request with ``table_o.ready`` high for one
cycle, one cycle after it sees it: a request seen in cycle r (``table_i.valid``
high while ``table_o.ready`` is low) is answered in cycle r+1. A read returns
``{4'b0, offset, gain}`` as held in cycle r. A write changes the flops at the
end of cycle r. A record accepted in cycle r or later therefore uses the new
values, and a record accepted in cycle r-1 or earlier uses the old ones. An
address of 144 or more reads as zero, and a write to it changes nothing. A
request that is still valid in the cycle of its answer is not answered
again, and the register block must drop ``table_i.valid`` after the answer.

The answer bound of the calibration table bus is one cycle: a request whose
first cycle is r is answered in cycle r+1, for reads and writes alike and
whatever the record traffic. The unit carries this bound as an assertion.

History and filter
------------------

Every sensor has a history of eight samples h[0] (newest) to h[7] (oldest)
and a history valid bit, which reset clears. The history is kept in one
256 x 128 single-port RAM, one row per sensor, and its contents before reset
do not matter. Records are applied to the history in the order of acceptance.
For a record of sensor s with sample c:

* If the history valid bit of s is clear, all eight samples become c and the
  bit is set.
* Otherwise the samples shift by one (h[i] = h[i-1] for i = 7 down to 1, the
  old h[7] is lost) and h[0] becomes c.

The filtered value f is the mean of the eight samples after the update,
rounded half up. The sum is formed without overflow and the result always
fits S9.3, so no saturation is needed.

.. code-block:: text

   sum = h[0] + h[1] + ... + h[7]         15 bits, signed
   f   = (sum + 4) >>> 3                  S9.3, arithmetic shift

The history of a sensor is read one cycle after acceptance and written back
three cycles later. A record of the same sensor accepted two cycles after the
first takes the first record's new row by forwarding instead of the stale RAM
row, so no sample is lost. The latest filtered value F[s] and a reported bit
R[s] are kept per sensor in flops. Reset sets F[s] to -2048 and clears R[s]. For a record of sensor s
accepted in cycle a, the new F[s] is held and R[s] is set from cycle a+7 on.
Records of one sensor may be accepted back to back (cycles a and a+2), and
each is applied to the history that the previous one left.

Domain maximum and critical trip
--------------------------------

The domain maximum D[d] and the domain reported bit A[d] in cycle t are taken
over the sixteen sensors 16d to 16d+15 as they were two cycles earlier:

.. code-block:: text

   D[d](t) = max over s in domain d of F[s](t-2)      signed
   A[d](t) = OR  over s in domain d of R[s](t-2)

A sensor that has not reported since reset holds F[s] = -2048, so it never
raises the maximum. A domain with no report has D[d] = -2048 and A[d] = 0.

The critical trip is a flop that reset clears and nothing else clears. In
cycle t+1 it is set when in cycle t it is already set, or when for some
domain A[d](t) is 1 and D[d](t) >= ``cfg_i.critical`` (signed compare). A
filtered value at or above the threshold from a record accepted in cycle a
therefore raises ``crit_trip_o`` in cycle a+10, and a lowered threshold that
is presented in cycle t trips in cycle t+1. ``status_o.critical`` equals
``crit_trip_o``, and ``status_o.critical_event`` is high for one cycle in the
cycle in which ``crit_trip_o`` rises. Records, table writes, clears and
threshold changes after the trip do not lower it.

Thermal period
--------------

A thermal period boundary is a cycle b in which ``timebase_i.boundary`` and
``timebase_i.thermal`` are both high. It is a cycle in which
``interval_strobe_o`` is high, and the estimator's timer decides which
interval boundaries are thermal ones (section `Interval timer`_). The first
interval boundary after reset (cycle 399) is always a thermal period boundary.
With the thermal period H unchanged, every H-th interval boundary after it is
one too. A new H restarts the count at the first boundary whose decision cycle
sees it, which is then a thermal period boundary. Boundaries are at least 256
cycles apart, because the interval is at least 256 cycles. At b the unit
samples, for every domain d, T[d] = D[d](b) and A[d](b), together with
``cfg_i.hot_set``, ``cfg_i.hot_clear``, ``cfg_i.slope_gain`` and
``cfg_i.slope_shift`` in cycle b. It keeps the previous sample P[d] and its
reported bit PA[d], which reset sets to -2048 and 0. The results are computed
as follows, with every intermediate formed without overflow.

.. code-block:: text

   slope[d] = (PA[d] and A[d](b)) ? T[d] - P[d] : 0        13 bits, signed
   m[d]     = slope[d] * slope_gain                         signed
   k        = 16 + slope_shift
   term[d]  = (m[d] + 2^(k-1)) >>> k                        round half up
   pred[d]  = min(max(T[d] + term[d], -2048), 2047)         S9.3
   hottest  = max over d of pred[d]                         signed

After the computation P[d] = T[d] and PA[d] = A[d](b). The slope is zero at
the first boundary after reset and for a domain that had no reported sensor
at either boundary, so a domain's first report does not show as a rise.

The hot flag of each domain follows the hysteresis rule below, evaluated with
the flag as published before b.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Flag before
     - Flag after
     - Condition (signed compares)
   * - 0
     - 1
     - T[d] >= hot_set
   * - 1
     - 0
     - T[d] < hot_clear
   * - any
     - unchanged
     - otherwise

Software should keep hot_clear at or below hot_set. The rule above still
applies when it does not.

Published results
-----------------

All fields of ``thermal_o`` change together in cycle b+6, and
``thermal_o.period`` is high for that one cycle. Between boundaries the
fields hold. ``status_o.hot_event`` is high in cycle b+6 when the published
hot set differs from the one before it. The published fields are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 20 14 16 50

   * - Field
     - Width
     - Reset
     - Value from cycle b+6
   * - ``temp[d]``
     - 9 x 12
     - -2048
     - T[d]
   * - ``predicted[d]``
     - 9 x 12
     - -2048
     - pred[d]
   * - ``hot[d]``
     - 9
     - 0
     - hot flag
   * - ``hottest``
     - 12
     - -2048
     - hottest
   * - ``period``
     - 1
     - 0
     - high in cycle b+6 only

A record accepted in cycle a first shows in T[d] at a boundary b >= a+9.

Reset
-----

While reset is asserted ``ths_tready_o`` and ``table_o.ready`` are low,
``crit_trip_o`` is low and every event output is low. Reset discards records
in flight, clears every history valid bit and reported bit, sets every
filtered value and every published temperature to -2048, restores unity
calibration and clears the bad index count. The first record of each sensor
after reset fills its history.
