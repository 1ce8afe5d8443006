=============
Design review
=============

The architecture was reviewed before design work by readers who had only the
requirements and the plan. A second review of the plan added cases R1 to R6.
A later change to the allocator's drop rule and to the limit loops' approach
to a limit was reviewed in the same way and added cases R7 to R12. Cases R14
to R16 come from the release closure of the estimator and the P-state
selection, and the di/dt predictor was reviewed in the same way and added
cases R17 to R21. Case R22 is a defect of the released droop response found
on the di/dt rail plant. Closed-loop voltage trimming was reviewed in the same
way and added cases R23 to R27, and case R28 was found while it was built.
The trim memory and per-core LDO control were reviewed together and added
cases R29 to R33. The register read wait state, the LDO boost from the
issue-rate hints and the charging of regulating cores were reviewed with the
socket budget exchange. No fault was found in the read wait state or in the
boost, and case R34 is the charging of a regulating core. Cases R35 to R38
are those of the exchange.
Each row gives the failing case, its severity, the fix and the test or run
that covers it. A test named here passes in ``make test`` unless the
known-issues list of the README says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - After reset a sensor record is calibrated with a random RAM word and
       latches the critical trip, and unwritten coefficient and P-state
       RAMs are used.
     - high
     - Global enable and table valid flags reset to zero, calibration in
       flops reset to unity, a valid bit per sensor history row.
     - Thermal top test ``unwritten_ram_and_reset``, register top test ``commit_flows``, estimator top test (zero before the coefficient commit).
   * - 2
     - A P-state commit that moves the applied frequency to a higher VID
       leaves the rail too low, and the mirror mixes old and new entries.
     - high
     - The commit runs as a sequenced transition with a staged mirror that
       flips with the bank.
     - Capping top tests ``capping_commit_in_flight`` and ``capping_commit_entry_in_force``, sequencer unit tests, voltage-safety proof and assertion.
   * - 3
     - A budget cut leaves the old grants in force for a whole pass, and
       inputs change during a pass.
     - high
     - Inputs latched at pass start, and a pass publishes its budget and
       grants in one cycle. An alert pass drops every grant to its floor
       in the cycle after it starts (R7 narrowed the drop to alert passes).
     - Grant-sum proof and assertions, capping top test ``capping_alert_every_phase``.
   * - 4
     - Floors above a lowered minimum budget cannot be granted, and a hot
       domain falls below its floor.
     - high
     - Effective minimum is the larger of the minimum register and the
       floor sum, and the floor always wins.
     - Capping top test ``capping_floors_and_refusal``, allocator unit tests, grant-sum proof.
   * - 5
     - A record sent just before a boundary is counted in the wrong
       interval.
     - medium-high
     - Interval broadcast and numbered records, sums one interval late by
       parity.
     - Estimator top test ``estimator_random_traffic`` (records two cycles either side of a boundary).
   * - 6
     - A droop on the dwell-expiry cycle lets the skip ratio step down.
     - medium
     - Same-cycle block from the input flops against a registered raw
       threshold.
     - Droop top test ``emergency_at_dwell_expiry``, droop unit test of the same name, bounded droop proof.
   * - 7
     - The lock refuses error clears and snapshots, so a blocked domain
       stays blocked until reset.
     - high
     - The lock covers configuration only.
     - Capping top test ``capping_lock_timeout_clear_snapshot``, register top test ``lock_refuses_configuration``.
   * - 8
     - A late acknowledge of an older request is taken for a newer one.
     - high
     - Newest-only acknowledges, echoed divider value, tracked rail range.
     - Capping top tests ``capping_ack_timeout`` and ``capping_late_ack_taken``, sequencer unit test ``late_ack_after_timeout``, voltage-safety proof.
   * - 9
     - After a controller reset the sequencer assumes entry 0 and lowers
       the rail under a running frequency.
     - high
     - Operating point unknown after reset, first step to the lowest
       frequency.
     - Capping top test ``capping_reset_mid_transition``, sequencer unit test ``reset_mid_transition``.
   * - 10
     - A domain blocked by a timeout ignores lower grants.
     - medium
     - Divider decreases still run, fallback skip on a divider failure.
     - Capping top tests ``capping_ack_timeout`` and ``capping_divider_timeout``, droop top test ``divider_failure_fallback``.
   * - 11
     - A change of N converts one interval with the wrong reciprocal.
     - medium
     - N and its reciprocal adopted as a pair at a boundary.
     - Estimator top test ``estimator_random_traffic`` (N changed both ways under traffic).
   * - 12
     - An alert late in a short interval pushes the chain past the next
       boundary.
     - medium
     - A tick pass aborts a running alert pass.
     - Capping top test ``capping_alert_every_phase`` (all 256 phases at N = 256), limiter chain test ``alert_every_phase``.
   * - 13
     - A 32-bit power word misses the accuracy target at low power.
     - medium
     - 52-bit domain power, U12.40 W.
     - Target 2 tests ``target2_voltage_sweep`` and ``target2_unknown_point``.
   * - 14
     - Short thermal periods cannot see every sensor, and a second record
       for one sensor loses a sample.
     - low
     - Latest filtered value per sensor in flops, forwarding in the
       read-modify-write.
     - Thermal top tests ``random_sensor_traffic`` and ``hot_hysteresis_short_period``.
   * - 15
     - After a tenfold cut no controller meets the short-window bound at
       once.
     - note
     - Target 3 measured for held limits, the step tested separately.
     - Loop test ``test_target3`` (tenfold steps), ``make target3``.
   * - R1
     - A lower grant waits behind a voltage raise or a pending commit for
       the regulator acknowledge.
     - high
     - A lower grant cancels a pending divider raise and lowers the divider
       in every sequencer state.
     - Capping top test ``capping_lower_grant_while_waiting``, sequencer unit test ``lower_grant_during_raise``.
   * - R2
     - An interval is scaled by the V squared of a later interval.
     - high
     - V squared, VID and 1/V recorded per interval by parity.
     - Voltage-scaling top tests ``vscale_lower_inside_interval``, ``vscale_raise_inside_interval`` and ``vscale_unknown_point_after_reset``.
   * - R3
     - A P-state commit that times out has no end and blocks its own
       repair.
     - high
     - A failed commit state that reopens the shadow.
     - Capping top test ``capping_commit_timeout_fails``, sequencer unit test ``commit_fails_on_timeout``.
   * - R4
     - A floor commit between the limiter and the allocator lets grants
       exceed the budget.
     - high
     - Budget commits applied at a tick boundary before the limiter reads
       the floor sum.
     - Capping top test ``capping_floor_commit_before_tick``, limiter chain test ``alert_every_phase``.
   * - R5
     - The regulator timeout has no defined start.
     - medium
     - Acknowledge timer from acceptance and a separate ready timeout.
     - Capping top tests ``capping_nine_domains_two_rails`` and ``capping_ready_timeout``.
   * - R6
     - An unselected slow loop tracked down to another loop's budget holds
       the budget low for a minute.
     - medium
     - A loop below its own limit is not pulled down by tracking.
     - Capping top test ``capping_current_event_recovery``.
   * - R7
     - Any budget decrease, however small, dropped every grant to its floor,
       and the sequencer selected on the drop. Under a held PL1 limit every
       domain kept visiting its floor entry (4.96 regulator requests per
       tick, at most 17, and 563 floor visits over 191 ticks).
     - high
     - A tick pass publishes its budget and grants together when it ends,
       and only an alert pass drops to the floors. The sequencer selects
       on each published pair and on an alert drop and moves straight from
       the old entry to the new one.
     - Allocation top test ``allocation_held_pl1`` (1.35 regulator
       requests per ordinary tick including the climb, no floor visit), capping top test ``capping_pstate_selection``,
       allocator and sequencer unit tests, grant-sum proof.
   * - R8
     - A tick pass latched at cycle 88 publishes its pre-alert pair at
       cycle 188 after an alert at cycle 150, undoing the alert.
     - high
     - A start of either kind aborts a running pass, and an alert pass
       starts from the lower of the budget in force and the alert budget.
     - Allocation top test ``allocation_alert_every_phase`` (every offset of
       a running tick pass), allocator unit test ``tick_and_alert_crossing``.
   * - R9
     - Floors raised from 18 W to 27 W after the limiter clamped to 25 W
       give 27 W of grants against 25 W.
     - high
     - Each pass budget is raised to the active floor sum, and budget
       commits apply at a tick boundary before the limiter reads the sum.
     - Capping top test ``capping_floor_commit_before_tick``, grant-sum
       proof.
   * - R10
     - With PL1 = PL2 = 100 W and interval power alternating 1.2 and 0.8
       times its mean, a short-window term on one interval's power wins the
       min-select on each peak and PL1 settles at 96.2 W (3.8 % low).
     - high
     - The PL2 loop acts on a forecast of its own average over the
       estimate's dead time, in which the latest interval enters only with
       weight D x alpha.
     - Limiter rule test ``no_ratchet_alternating_power``, float loop check
       ``test_target3_float_no_ratchet``, limiter unit test
       ``forecast_and_bind``, held-limit runs with interval noise in
       ``make target3``.
   * - R11
     - A start value at the limit is lost on the first tick to the
       proportional term on an average that starts at zero, and after idle
       every integrator sits at the maximum budget, so the first engagement
       overshoots PL2 by up to 688 % and a burst reaches 3.5 times the
       short-window limit.
     - high
     - An open power loop binds at its limit in the first tick its
       measurement (the forecast for PL2) crosses it. No integrator is held
       near its own average, so a chip far below its limits can still burst
       up to them.
     - Limiter rule tests ``forecast_binds_at_enable``,
       ``forecast_binds_after_idle``, ``forecast_binds_on_burst`` and
       ``far_below_reaches_maximum``, the runs from enable and the bursts
       of ``make target3``.
   * - R12
     - After a one-entry cut the current estimate shows only part of the
       cut until the regulator acknowledges, so a fast current loop cuts
       about 31 % before the ramps end.
     - medium
     - The current loop's downward integration is held while a VID decrease
       is in flight and the last pass reason was the current loop.
     - Limiter top tests ``limits_current_event_ramps``,
       ``limits_current_event_fast_ramps`` and
       ``limits_current_event_shallow`` (undershoot 0 entries, 16 entries
       without the hold), limiter rule test ``current_hold_while_falling``.
   * - R13
     - An alert before the first budget pass clamps the budget to the
       effective minimum, because the last budget resets to zero.
     - medium
     - Until a pass has run after reset or enable, the limiter takes the
       maximum budget as the last budget, and the allocator starts an
       alert pass from the alert budget alone until a pair is in force.
     - Limiter top test ``limits_alert_before_first_pass``, limiter unit
       test ``alert_before_first_pass``, allocator unit tests.
   * - R14
     - At 100 % of 500 W the loops move the budget on most ticks, and an
       interval with a rail move is charged at the highest VID of the
       tracked range, so the estimate runs 0.79 % above the true power and
       the true long-window power settles 1.62 % below PL1.
     - high
     - Every cycle of an interval is charged at the mean of the two ends of
       the tracked range (the acknowledged point while the rail is
       settled), and the interval sums are scaled by Q(N) = floor(2^47 / N).
       The same rule gives the VID for leakage and the 1/V for the current.
     - Estimator unit tests ``interval_with_one_move``,
       ``interval_with_several_moves``, ``timed_out_move`` and
       ``length_changes_with_moves``, sequencer unit tests
       ``range_ends_during_moves`` and ``range_ends_after_timeout``, top
       test ``target2_rail_moves``, the 100 % point of ``make target3``.
   * - R15
     - During a raise, power is charged at the new VID and 1/V at the old
       one, so the current estimate reads 94.11 A against a 65.78 A limit
       and the current loop cuts the budget for a raise alone.
     - medium
     - 1/V follows the rule of R14, so a raise is charged at the mean of
       its range for both power and current.
     - Top test ``vscale_raise_under_current_limit`` (fails with the old
       rule).
   * - R16
     - With the reset loop settings a held PL1 limit of 30 W moves the
       cluster P-states between entry 0 and entry 17 every few ticks.
     - high
     - A raise above the entry selected last needs the grant less
       grant >> S to cover the entry's nominal power (SEQ_HYSTERESIS).
     - Sequencer unit tests ``hysteresis_example`` and
       ``hysteresis_random``, the entry check of every held point of
       ``make target3`` at the recommended settings, and allocation top
       test ``allocation_held_pl1`` at the recommended PL1 gain scaled to
       its two-interval window (0.42 regulator requests per settled tick,
       3.5 with the unscaled gain).
   * - R17
     - A pre-skip stepping down from 7 with a dwell of 2 while the droop
       response is idle at an emergency level of 4 falls to 6, 5 and 4
       while a monitor stays at emergency. A disable or a lower pre-skip
       written during an emergency drops the output from 8 to 4 at once.
     - high
     - The never-decrease rule applies to the merged output. While the
       same-cycle emergency compare is set the predictor lowers neither
       level by any means, and an emergency loads the droop level from at
       least the pre-skip in force.
     - Di/dt top tests ``emergency_at_pre_skip_step``,
       ``disable_in_emergency``, ``step_down_meets_emergency`` and
       ``merge_same_cycle``, proof ``dv/formal/ddt`` task ``path``.
   * - R18
     - With the lock set, a saturated event count cannot be cleared until
       reset.
     - low
     - DDT_CLEAR is a status write that stays writable under lock, and a
       clear and an event in the same cycle leave the count at 1.
     - Di/dt top tests ``register_rules`` (clear under lock at a saturated
       count) and ``clear_meets_event``.
   * - R19
     - With a rise threshold of 0 a flat sum, even 0 with every core off,
       is an event every cycle, so the cluster stays throttled.
     - low
     - RISE ranges from 1 to 120 and resets to 24, and a write outside that
       range (or a window outside 1 to 8) is refused with PSLVERR.
     - Di/dt top tests ``register_rules`` and ``flat_hints_quiet``, proof
       ``dv/formal/ddt`` task ``ranges``.
   * - R20
     - The hint input is a new port, so an instance of the released block
       leaves it unconnected.
     - low
     - The hint port is the one later port change. Hints tied to zero, or
       every predictor disabled, give exactly the released behaviour.
     - ``test_top_droop_ddt`` (the released droop tests with hints tied to
       zero and prediction enabled, and with prediction disabled and
       random hints, each compared with the released model), proof
       ``dv/formal/ddt`` tasks ``disabled`` and ``tied``.
   * - R21
     - Loading the emergency level from the merged ratio in force takes
       in the divider fallback ratio, so with FALLBACK 6 and an emergency
       level of 3 the skip ratio stays at 6 after the error clears, where
       the released block falls to 3.
     - medium
     - The emergency load takes the pre-skip in force, not the merged
       output, so a cluster without a pre-skip loads exactly as released.
     - ``test_top_droop_ddt`` ``divider_failure_fallback`` in both modes,
       droop unit test ``emergency_load``, proof ``dv/formal/ddt`` tasks
       ``disabled`` and ``tied`` with the divider handshake free.
   * - R22
     - With all eight clusters stepped to full issue and prediction off, the
       droop response holds the emergency throttle through the whole skip
       staircase and drops it to zero with the last skip step. Issue then
       rises from 56 to 120 slots per cluster in one cycle, and every
       cluster crosses emergency again about every 200 cycles under steady
       load.
     - high
     - The throttle eases by DRP_THROTTLE_STEP (reset 1) at each release
       step, blocked by the same-cycle compare like the skip step, and the
       cluster goes idle only when both have reached zero. A warned core
       keeps the warning throttle in every state, and each core's throttle
       is held while the compare is set. DRP_THROTTLE_STEP = 0 keeps the old
       release.
     - Droop top tests ``throttle_release_steps``,
       ``emergency_at_throttle_step``, ``warning_during_throttle_release``,
       ``write_during_release``, ``reset_in_mid_release`` and
       ``throttle_step_zero_old_release``, droop unit bench, rail plant
       ``test_didt_short`` and ``didt_full.py::test_didt_limit_cycle``
       (0.0 crossings per 10,000 cycles at the reset value, 49.6 with the
       old release), proofs ``dv/formal/droop`` and ``dv/formal/ddt``.
   * - R23
     - A cluster at entry 12 with t = 31 runs at VID 59. A budget cut selects
       entry 11, whose transition targets the untrimmed VID 80, so power
       rises by 21 % in answer to a lower budget.
     - high
     - A transition to a slower entry carries the trim as
       max(0, t - (VID_e - VID_n)) and never raises the rail. Faster
       entries, commits and the first transition after reset target the
       untrimmed VID, and a divider is raised only once the range's low end
       meets the untrimmed VID.
     - Trimming top tests ``vtr_cut_on_trimmed_rail``,
       ``vtr_cut_with_slow_divider`` and
       ``vtr_cut_with_slow_divider_emergency``, sequencer unit trim tests,
       ``dv/formal/seq_vsafe`` task ``prove``. Target 3 with trimming on
       runs in ``make target3`` and misses its entries check at two points
       (README known issues).
   * - R24
     - At t = 4 a window end raises t to 5 and queues a decrease behind a
       busy regulator. A warning three cycles later sets t back to 4, whose
       VID the rail already has, so no raise is issued and the queued
       decrease still goes out.
     - medium
     - A back-off is taken from the high end of the rail range and takes at
       least one step, an unissued trim decrease is dropped, back-off raises
       go ahead of trim decreases, and one more back-off follows each
       acknowledged back-off raise while the warning stays.
     - Trimming top tests ``vtr_warning_phases`` (waiting, raised, accepted
       and acknowledged), ``persisting_warning_walks_to_table`` and
       ``backoff_latency`` (3 cycles worst on a free channel over 490
       back-offs, the specification's bound), sequencer unit trim tests.
   * - R25
     - At t = 20 (rail at 70) a back-off raise to 74 times out, so voltage
       changes stop with entry 12 on a rail up to 100 mV below its table
       VID and a live warning, and status reads t = 0.
     - high
     - After a rail timeout with the low end below the untrimmed table
       minimum of the divider in force, the sequencer lowers the divider to
       the highest entry whose untrimmed VID the low end meets. Status
       reports the trim the range implies (VTR_STATUS.IMPLIED).
     - Trimming top tests ``vtr_backoff_raise_timeout``,
       ``vtr_trim_move_timeout`` and ``vtr_divider_timeout``, sequencer unit
       trim tests.
   * - R26
     - A controller reset alone leaves a rail 125 mV below its table VID at
       full frequency, with L back at 0 and no trim loop until software
       enables the block again.
     - medium
     - Kept as released: the point is unknown after reset and the first
       transition sets the lowest frequency first. The specification asks
       software to disable trimming and wait for TRIM and IMPLIED to read
       zero before a planned reset, and states the unsupervised window.
     - Trimming top test ``vtr_reset_mid_trim`` with the regulator keeping
       the trimmed rail and an access in the first cycle after reset.
   * - R27
     - With the voltage-safety bound lowered by L = 31 for every entry, a
       fault that raised the divider before the rail (entry 12 to 13 at VID
       90 against 95) still passed the proof.
     - medium
     - Every divider raise must meet the untrimmed table minimum of the new
       divider, and at other times the low end is bounded by the table
       minimum less the trim in force, which never exceeds L. With L held at
       0 the released property is proved as written.
     - ``dv/formal/seq_vsafe`` tasks ``prove`` (both parts, unbounded) and
       ``prove_l0``, the same as concurrent assertions in every simulation,
       and ``dv/formal/vtr`` task ``trim`` (t within 0 to L).
   * - R28
     - Entry 12 at t = 15 (rail 75) is cut to entry 11, whose divider
       request is still unacknowledged when a disable, an emergency or the
       divider timeout clears t. The raise to the untrimmed 80 is
       acknowledged, and a trim in force cleared on that acknowledge leaves
       the old divider 28, which needs 90, covered by no bound.
     - high
     - Every rail request carries its own trim (the larger of t and the trim
       in force while a higher divider may still be applied), an acknowledge
       sets the trim in force from the acknowledged and queued requests, and
       it returns to zero only when the domain is settled untrimmed at its
       goal row.
     - Trimming top tests ``vtr_divider_timeout``,
       ``vtr_cut_with_slow_divider`` and
       ``vtr_cut_with_slow_divider_emergency`` (each failed on the sequencer's
       voltage-safety assertion before the fix), ``dv/formal/seq_vsafe``
       task ``prove``.
   * - R29
     - At entry 11 with t = 14 (rail 66), a rise to entry 12 sends the
       untrimmed 90. The trim in force becomes 0 at that acknowledge while
       the divider is still at 11, so a memory of 11 written from the trim in
       force holds 0, and the next cut leaves the rail at 76 instead of 66
       for the ten windows the loop needs.
     - medium
     - The memory of an entry is written only while the domain is settled at
       that entry, so it is frozen from the start of a transition away from
       it and the untrimmed raise of a move up never writes it.
     - Trimming top test ``vtr_memory_up_down_up`` (up, down and up again
       lands at the remembered trim each time), sequencer unit tests of the
       memory write rule.
   * - R30
     - The memory of entry 11 holds 20 from a cool cluster. Now hot (warning
       at 71, emergency at 68), a cut issues 90 to 60 in one request. The
       back-off raise at 71 waits behind two busy rails, and the rail reaches
       60, eight steps past emergency.
     - high
     - A back-off or an emergency clears the cluster's memory. A memory is
       applied one step per acknowledged trim decrease, each only while the
       domain is settled, the droop state machine is idle, no monitor of the
       cluster is at warning and no hold-off runs, and a warning, an
       emergency or a transition ends the steps.
     - Trimming top test ``vtr_memory_stale_hot_busy_channel`` (no
       emergency), ``dv/formal/vtr`` task ``trim`` (t rises only at a window
       end or as a memory step under its conditions).
   * - R31
     - Core 7 is masked, in bypass and has the least margin (minimum 46 in a
       band of 40 to 48), and cores 0 to 6 regulate at u = 4. If "every
       enabled core regulates" allowed a transfer, each window would lower
       the rail, and core 7 would fall to 38 and on toward warning while
       pmc_vtr wants a raise. With mask 0 every window would lower the rail.
     - medium
     - A transfer needs all eight cores regulating (u of one or more), so a
       masked or faulted core blocks it, and any core minimum below the LDO
       LOWER or a cluster minimum below the trimming LOWER cancels it.
     - LDO top tests ``transfer_blocked_by_masked_core``,
       ``transfer_blocked_by_faulted_core``,
       ``transfer_blocked_by_mask_zero``,
       ``transfer_blocked_by_low_minimum`` and ``plain_transfer``; trimming
       unit tests of the transfer rule.
   * - R32
     - Cores at u = 15 at entry 20 (VID 110) follow an alert to entry 2 (VID
       20). If u stayed, they would end at VID 5, 75 mV below the table,
       where delay grows far faster per millivolt than at 1.0 V.
     - medium
     - A fall of R_low by d steps, whatever its cause, lowers every u of the
       cluster by d (to no less than zero) in the cycle pmc_ldo sees it, and
       the reference output is registered from the same R_low and u, so no
       reference ever falls with the rail.
     - LDO top test ``deep_cut`` (every reference checked never to fall),
       LDO unit tests of rail falls of one and many steps, assertion
       ``NoFallWithRail`` in every simulation.
   * - R33
     - At entry 0 (VID 40) with t = 31 (rail 9) and L_ldo = 15, u rises to
       10 and the reference R_low - u wraps to 255.
     - high
     - u rises only while R_low - (u + 1) is at least VID 0, and the
       reference output is clamped at VID 0 with an assertion that the clamp
       never acts.
     - LDO top test ``lowest_entry``, ``dv/formal/ldo`` task ``prove``
       (reference never below VID 0).
   * - R34
     - A regulating core charged at a zone sampled in the boundary cycle
       pays for the previous interval's energy at the next interval's
       voltage, so every rising step is undercharged. Charging the whole
       interval at the rail for one boosted cycle over-charges a core at
       u = 15 by about 14 %, which pulls PL1 on true power below its band.
     - high
     - The supply charged in every cycle is summed per core as a VID code,
       kept per interval parity, and turned into the interval's mean code
       through the interval's own reciprocal. The core leakage uses the same
       mean. The specification states the largest over-charge and
       under-charge of each zone. The band is charged at its middle, because
       its upper edge ran the estimate 0.7 % above the true power in the LDO
       runs of ``make target3``.
     - Estimator unit tests ``charge_within_interval`` and
       ``constant_charge_matches_sample``, estimator top test
       ``estimator_ldo_charge_inside_intervals`` (boosts, ramps, dropout and
       floor cycles inside intervals, charge bounds on the plant),
       ``target2_regulating_low_middle_high``, and the LDO runs of
       ``make target3`` on true power.
   * - R35
     - Loss in one direction keeps a lease alive. A member acknowledges a
       cut to 100 W and every later member message is dropped. Each
       retransmitted grant renews its lease, so it stays at 100 W while the
       coordinator, hearing nothing, counts it at its floor and raises its
       own member to 350 W, 450 W against 400 W.
     - high
     - Leases renew only by a round trip. Every coordinator message echoes
       the newest report number heard, the member times its lease from the
       send time of the echoed report and the coordinator from its receipt,
       and the lease length travels in every coordinator message.
     - Exchange unit tests ``one_way_loss`` and ``lease_expiry``, model test
       ``test_coordinator_to_member_loss``, ``make model``.
   * - R36
     - Sequence numbers survive a reset. A member resets with grant 1 in
       flight, applies the stale grant after it announces itself, and its
       stale acknowledgement later matches the coordinator's new grant 1,
       so the coordinator counts 100 W against 300 W in force.
     - high
     - A join is answered by a RESYNC with a new epoch per member, sent to
       every member after a coordinator reset once the link has drained.
       Nothing is applied before a RESYNC, grants and acknowledgements carry
       the epoch, and a RESYNC is taken only with an echo of a report sent
       since the member's last reset or enable.
     - Exchange unit tests ``stale_across_member_reset`` and
       ``stale_across_coordinator_reset``, ``make model``.
   * - R37
     - A member that leaves runs above its count. A disabled or reset
       member returns to its own PL1 register after the coordinator has
       counted it at its floor.
     - high
     - With a socket count above one the PL1 register never rules alone. A
       reset member runs at F_min until its first grant, a disabled one at
       the floor of its last applied grant, every grant carries the floor,
       and the coordinator refuses floors below F_min.
     - Exchange unit test ``disable_member_states``, register top test
       ``reset_values``, ``make model``.
   * - R38
     - A cut frees budget that the donor still spends. A member is cut from
       300 W to 100 W and acknowledges, and another socket is raised to
       300 W at once while the donor's long-window average still decays
       from 300 W.
     - high
     - The coordinator counts every member at the highest of its grants and
       the PL1 average that every member message reports, so freed budget
       is released only as the donor's average falls.
     - Exchange unit test ``donor_average_falls_slowly`` (sum of averages
       against P_board), model test ``test_donor_average_falls_slowly``.
