Allocator (pmc_bud)
===================

The allocator splits the package budget B requested by the limiter into one
grant per domain. Each pass water-fills a common level L over the domains,
weighted by the firmware weights, limited by each domain's cap, its operating
system request and, for a hot domain, its weighted share of B, and never
below its floor. A tick pass publishes its budget and grants together when it
completes, so the pair in force changes in one step. An alert pass first
drops every grant to its floor and then raises the grants again. With the
grants it publishes the socket demand, the power the socket would draw if
every domain had its request, for the socket budget exchange. The unit also
holds the active budget table and applies its commits. The number of
domains is the parameter ``NumDomains`` (9 in ``pmc_top``, 2 in the proof).

Cycle t below is a cycle of ``clk_i``, with the convention of the limiter
section. Cycle s is a cycle in which ``budget_i.start`` and ``enable_i`` are
both high. Budgets, grants, caps, floors and demands are U9.7 W, weights
U0.16.

Ports
-----

The unit's ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 8 22 52

   * - Port
     - Dir
     - Type
     - Description
   * - ``enable_i``
     - in
     - 1
     - global enable, a start is ignored while low
   * - ``timebase_i``
     - in
     - ``timebase_t``
     - ``boundary`` and ``tick`` give the commit point
   * - ``budget_i``
     - in
     - ``budget_req_t``
     - pass request from pmc_lim
   * - ``hot_i``
     - in
     - NumDomains
     - hot set from pmc_tsn
   * - ``demand_i``
     - in
     - NumDomains x U9.7
     - nominal power of each domain's requested P-state, from pmc_seq
   * - ``table_i``
     - in
     - NumDomains x ``budget_entry_t``
     - budget table shadow (BUD_WEIGHT, BUD_CAP, BUD_FLOOR)
   * - ``commit_i``
     - in
     - 1
     - budget commit pending (TBL_COMMIT bit 1)
   * - ``pl1_i``
     - in
     - U9.7
     - LIM_PL1, the upper bound of the socket demand
   * - ``commit_o``
     - out
     - ``commit_rsp_t``
     - one-cycle done or refused, ``failed`` is always 0
   * - ``floor_sum_o``
     - out
     - U13.7
     - sum of the active floors (BUD_FLOOR_SUM)
   * - ``busy_o``
     - out
     - 1
     - a pass is running (BUD_STATUS)
   * - ``grant_valid_o``
     - out
     - 1
     - one-cycle pulse, a pass published its grants
   * - ``grant_drop_o``
     - out
     - 1
     - one-cycle pulse, an alert pass published its budget with every
       grant at its floor
   * - ``budget_o``
     - out
     - U9.7
     - published budget (BUD_BUDGET)
   * - ``grant_o``
     - out
     - NumDomains x U9.7
     - published grants (BUD_GRANT)
   * - ``socket_demand_o``
     - out
     - U9.7
     - socket demand DEM of the last published pass (``demand_i`` of
       pmc_sbx)

Every output comes from a flop. ``budget_o`` and ``grant_o`` form the
published pair. They change only in a cycle in which ``grant_valid_o`` or
``grant_drop_o`` is high, always together, and both pulses are never high
together. ``grant_drop_o`` follows only the start of an alert pass.

Budget table and commits
------------------------

The active table holds a weight, cap and floor per domain. Reset clears it,
so until the first commit every grant is zero. ``floor_sum_o`` is the sum of
the active floors, updated in the same edge as the table.

A commit is applied at a control tick boundary, a cycle b in which
``timebase_i.boundary``, ``timebase_i.tick`` and ``commit_i`` are all high,
whatever ``enable_i`` is. In cycle b the unit checks the shadow. The check
and the table load read a copy of ``table_i`` registered at the end of cycle
b-1, which equals the shadow of cycle b because the register block refuses
every shadow write while the commit is pending and raises the pending level
only in the cycle after the commit write completes (register interface
section, Tables and commits and APB timing). ``table_i`` must therefore hold
its value from cycle b-1 to cycle b. The commit is refused if any floor is
above its cap or if the sum of the floors exceeds ``16'hFFFF``. A refused
commit leaves the active table unchanged. Otherwise the active table and
``floor_sum_o`` take the shadow at the end of cycle b. ``commit_o.done`` or
``commit_o.refused`` is high in cycle b+1 only. A pass that is running at the
commit keeps the inputs it latched, and a pass that starts in cycle b itself
latches the old table and the old floor sum.

The estimator's pass for boundary b ends at least one cycle after b, so the
limiter's next tick computation already sees the new floor sum and requests a
budget that covers it. An alert pass that the limiter issues in cycle b or b+1
can still carry the old floor sum, and the allocator raises its budget as
described below, so no published budget is below its published floors. A
tick pass that runs across cycle b publishes the pair it computed from the
old table. Its grants cover the old floors and sum to at most its budget,
and the next tick pass applies the new floors.

Pass
----

A pass is an alert pass if ``budget_i.alert`` is high in cycle s and a tick
pass otherwise. In cycle s the unit latches, for the pass:

* the pass budget Bp, given below;
* the weight w, cap, floor of every domain from the active table;
* ``demand_i`` and ``hot_i``.

A budget is in force in cycle s when ``grant_valid_o`` or ``grant_drop_o``
has been high in at least one cycle from the end of reset up to and
including cycle s. The budget in force is then ``budget_o``. The pass budget
is formed from ``budget_i.budget``, ``budget_o`` and ``floor_sum_o``, all of
cycle s:

.. code-block:: text

   tick pass                      Bp = max(budget_i.budget, floor_sum_o)
   alert pass, no budget in force Bp = max(budget_i.budget, floor_sum_o)
   alert pass, budget in force    Bp = max(min(budget_i.budget, budget_o), floor_sum_o)

An alert pass thus starts from the lower of the budget in force and the alert
budget of the limiter, and a request computed against an older floor sum
still covers the active floors. An alert pass that starts before the first
publication after reset starts from the alert budget alone, as the limiter
forms it (limiter section, Regulator alert). The drop of such a pass is
itself a publication, so every later alert pass compares with its budget. A
low ``enable_i`` leaves the pair in force and does not change the rule.

A tick pass leaves ``budget_o`` and ``grant_o`` unchanged until it publishes.
An alert pass drops at once: in cycle s+1 ``grant_drop_o`` is high,
``budget_o`` is Bp and every ``grant_o[d]`` is its latched floor. This
happens for every alert pass, also when Bp equals the budget in force. Both
kinds of pass then run the same water-fill and publish Bp with its grants
in cycle s+100.

A start in cycle s' aborts the pass that started in cycle s when
s+1 <= s' <= s+99, the cycles in which ``busy_o`` is high, whatever kinds the
two passes are. The aborted pass publishes nothing, so a start in cycle s+99
suppresses the ``grant_valid_o`` of cycle s+100. The outcomes of the cases
that cross are the following.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - tick pass started during an alert pass
     - The drop of the alert pass stays in force (alert budget, every grant
       at its floor) until the tick pass publishes its pair in cycle s'+100.
   * - alert pass started during a tick pass
     - The tick pass publishes nothing. The alert pass drops in cycle s'+1
       from the lower of the alert budget and the budget that was in force
       before the tick pass, or from the alert budget alone if none was,
       and publishes in cycle s'+100.
   * - alert pass started during an alert pass
     - The second pass drops again in cycle s'+1, from the lower of its
       alert budget and the first pass's budget, and publishes in cycle
       s'+100.
   * - tick pass started during a tick pass
     - The pair in force before the first pass stays until the second pass
       publishes in cycle s'+100.

A start in cycle s+100 or later finds the pass published, and an alert pass
then takes the budget that pass published as the budget in force. No pass
ever publishes a pair computed before an alert that started later.

The pass computes, per domain, the effective cap and the grant at a level L:

.. code-block:: text

   share[d] = (w[d] * Bp) >> 16                      U9.7
   capx[d]  = min(cap[d], demand[d], share[d] if hot[d] else 16'hFFFF)
   t[d]     = w[d] * L                               48 bits, L is 32 bits
   g[d](L)  = max(floor[d], min(t[d] >> 16, capx[d]))

g is non-decreasing in L. The level L is found by bisection on 32 bits,
most significant bit first: starting from L = 0, for k = 31 down to 0, the
trial level L | 2^k is kept when the sum over d of g[d] at that level is at
most Bp. The result is the largest 32-bit L whose grants sum to at most Bp,
and the published grants are g[d](L). At L = 0 every grant is its floor, and
the floors sum to at most Bp.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycle
   * - inputs latched, pass running
     - s
   * - ``grant_drop_o``, alert pass only
     - s+1
   * - ``busy_o`` high
     - s+1 to s+99
   * - share and capx
     - s+1, s+2
   * - trial of bit 31-i, i = 0 to 31 (three stages each)
     - s+3+3i to s+5+3i
   * - socket demand, one domain per cycle
     - s+1 to s+NumDomains+1
   * - ``grant_valid_o`` with ``budget_o`` = Bp and the grants,
       ``socket_demand_o``
     - s+100

A pass thus ends within 100 cycles of its start, inside the 128 cycles of the
chain step.

Socket demand
-------------

Every pass also sums the demand of the socket from the table and the
demands that it latched in cycle s, one domain per cycle from cycle s+1,
while the water-fill runs:

.. code-block:: text

   DEM = min(65535, sum over d of max(floor[d], min(cap[d], demand[d])))
   socket_demand_o = min(DEM, pl1_i)                 pl1_i of cycle s+99

Each term is what domain d would be granted with an unlimited budget and no
hot set. The sum is exact in 20 bits before it saturates, and the result is
published in cycle s+100, in the same edge as the grants, by every pass that
publishes them. An alert drop in cycle s+1 leaves it unchanged, and an
aborted pass publishes no demand. Reset sets ``socket_demand_o`` to 0.

Enable and reset
----------------

Reset clears the active table, ``floor_sum_o``, the published budget,
grants and socket demand, and every pass state, so no budget is in force after reset. While
``enable_i`` is low a start is ignored, a running pass completes and commits
are applied as usual. The published pair stays in force across a low
``enable_i``.

Checks
------

The following properties are concurrent assertions in every simulation:

* the sum of ``grant_o`` never exceeds ``budget_o``, the published budget;
* in a cycle with ``grant_valid_o`` or ``grant_drop_o``, every ``grant_o[d]``
  is at least the floor of domain d latched by the publishing pass;
* ``budget_o`` and ``grant_o`` hold in every cycle without a pulse;
* ``grant_drop_o`` is high only in the cycle after the start of an alert
  pass;
* ``floor_sum_o`` equals the sum of the active floors and is at most
  ``16'hFFFF``;
* ``table_i`` at a commit point equals its value of the cycle before;
* while no budget is in force, ``budget_o`` and every ``grant_o[d]`` are 0;
* the demand sum of a pass is complete before the pass publishes.

The grant sum, the drop rule and every other property above that needs no
temporal operator are also proved by the job ``dv/formal/bud_grants``, which
``make formal`` runs, together with the invariants of the pass that they rest
on. The harness also checks at the ports that the drop of every alert pass
publishes the pass budget Bp of section `Pass`_, with and without a budget in
force. The grant sum is bounded by the published budget ``budget_o``, not by
the budget of a running pass. The unit is built with ``NumDomains`` = 2,
starts in reset and then takes every input freely, reset included, except for
one assumption that the register block guarantees. ``commit_i`` is never high
in the first cycle after reset, and while it is high ``table_i`` holds its
value of the previous cycle. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Task
     - Method
     - Result
   * - prove
     - k-induction, smtbmc with Bitwuzla, depth 8
     - pass, unbounded, every immediate assertion of the unit
   * - cover
     - cover, smtbmc with Yices, depth 110
     - a published pass with two different grants above zero, an alert
       drop followed by a publication, and an alert drop with no budget in
       force above the floor sum

The limiter keeps every requested budget at or above its effective minimum,
which covers ``floor_sum_o``, and asserts it. The allocator does not rely on
that, because it raises Bp to the floor sum itself, so the proof needs no
assumption on ``budget_i``.
