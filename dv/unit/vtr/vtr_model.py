# =============================================================================
# vtr_model.py : cycle model of the trim windows and decisions
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

NUM_CLUSTERS = 8
MONITORS_PER_CLUSTER = 16
NUM_MONITORS = NUM_CLUSTERS * MONITORS_PER_CLUSTER
CODE_MAX = 255
# minima ignored after each restart, the lag of the minimum pipeline
LAG_CYCLES = 2
COUNT_MAX = (1 << 32) - 1

KEEP, LOWER, RAISE, BACKOFF, CLEAR = range(5)
COMMAND_NAMES = ["TrimKeep", "TrimLower", "TrimRaise", "TrimBackoff", "TrimClear"]
# one-hot trim_cmd_e code of each command, TrimKeep with no bit set
COMMAND_W = 4
COMMAND_CODES = [0b0000, 0b0001, 0b0010, 0b0100, 0b1000]


@dataclass
class Settings:
    enable: int = 0
    limit: int = 0
    lower: int = 0
    upper: int = 255
    window: int = 4
    backoff: int = 2
    holdoff: int = 4

    def pack(self) -> int:
        """Layout of vtr_cluster_t, enable in the top bit."""
        word = self.enable
        for value, width in ((self.limit, 5), (self.lower, 8), (self.upper, 8), (self.window, 9),
                             (self.backoff, 5), (self.holdoff, 8)):
            word = (word << width) | (value & ((1 << width) - 1))
        return word


@dataclass
class ClusterInputs:
    """What one cluster sees in one cycle."""

    settings: Settings
    strobe: int = 0
    minimum: int = CODE_MAX
    warning: int = 0
    emergency: int = 0
    busy: int = 0
    settled: int = 0
    backoff_ack: int = 0
    trim: int = 0
    deeper: int = 0
    memory: int = 0
    clear: int = 0
    transfer_ok: int = 0


@dataclass
class Cluster:
    count: int = 0
    minimum: int = CODE_MAX
    lag: int = LAG_CYCLES
    lower: int = 0
    upper: int = CODE_MAX
    window: int = 4
    holdoff: int = 0
    warned: int = 0
    counts: list[int] = field(default_factory=lambda: [0, 0, 0])

    def decide(self, now: ClusterInputs) -> tuple[int, bool, bool, int]:
        """Command, window end, memory step and window minimum of the cycle."""
        command, end, step, minimum, _ = self.rule(now)
        return command, end, step, minimum

    def rule(self, now: ClusterInputs) -> tuple[int, bool, bool, int, bool]:
        """decide, with a flag for a TrimLower of the transfer rule."""
        cfg = now.settings
        minimum = min(self.minimum, now.minimum)
        quiet = bool(cfg.enable and now.settled and not now.busy and not now.warning and not now.emergency)
        end = bool(quiet and now.strobe and self.lag == 0 and self.count == self.window - 1)
        edge = now.warning and not self.warned
        step = bool(quiet and now.deeper and now.trim < cfg.limit and self.holdoff == 0 and not end)

        transfer = False
        if not cfg.enable or now.emergency:
            command = CLEAR
        elif edge or (now.backoff_ack and now.warning):
            command = BACKOFF
        elif end and minimum > self.upper and now.trim < cfg.limit and self.holdoff == 0:
            command = LOWER
        elif end and minimum < self.lower and now.trim > 0:
            command = RAISE
        elif end and minimum >= self.lower and now.transfer_ok and now.trim < cfg.limit and self.holdoff == 0:
            command, transfer = LOWER, True
        elif quiet and now.deeper and now.trim < cfg.limit and self.holdoff == 0:
            command = LOWER
        else:
            command = KEEP
        return command, end, step, minimum, transfer

    def flags(self, now: ClusterInputs) -> dict[str, int]:
        """Fields of vtr_window_t in the cycle."""
        command, end, step, _, transfer = self.rule(now)
        cfg = now.settings
        quiet = cfg.enable and now.settled and not now.busy and not now.warning and not now.emergency
        restart = bool(not quiet or end or step)
        return {"restart": int(restart), "take": int(not restart and self.lag == 0), "last": int(end),
                "lower": int(command == LOWER), "transfer": int(transfer)}

    def step(self, now: ClusterInputs) -> None:
        cfg = now.settings
        command, end, step, minimum = self.decide(now)
        quiet = cfg.enable and now.settled and not now.busy and not now.warning and not now.emergency

        if not cfg.enable:
            holdoff = 0
        elif now.emergency or command == BACKOFF:
            holdoff = cfg.holdoff
        elif end:
            holdoff = max(0, self.holdoff - 1)
        else:
            holdoff = self.holdoff

        if not quiet or end or step:
            self.count, self.minimum, self.lag = 0, CODE_MAX, LAG_CYCLES
            self.lower, self.upper, self.window = cfg.lower, cfg.upper, cfg.window
        elif self.lag:
            self.lag -= 1
        else:
            self.count += now.strobe
            self.minimum = minimum

        for index, counted in enumerate((LOWER, RAISE, BACKOFF)):
            hit = int(command == counted)
            if now.clear:
                self.counts[index] = hit
            elif hit:
                self.counts[index] = min(COUNT_MAX, self.counts[index] + 1)

        self.holdoff = holdoff
        self.warned = int(bool(now.warning))


class VtrModel:
    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.clusters = [Cluster() for _ in range(NUM_CLUSTERS)]

    def commands(self, inputs: list[ClusterInputs]) -> list[int]:
        return [cluster.decide(now)[0] for cluster, now in zip(self.clusters, inputs)]

    def decisions(self, inputs: list[ClusterInputs]) -> list[tuple[int, bool, bool, int]]:
        return [cluster.decide(now) for cluster, now in zip(self.clusters, inputs)]

    def windows(self, inputs: list[ClusterInputs]) -> list[dict[str, int]]:
        return [cluster.flags(now) for cluster, now in zip(self.clusters, inputs)]

    def step(self, inputs: list[ClusterInputs]) -> None:
        for cluster, now in zip(self.clusters, inputs):
            cluster.step(now)

    def status(self) -> tuple[list[int], list[int], list[int]]:
        return ([c.counts[0] for c in self.clusters], [c.counts[1] for c in self.clusters],
                [c.counts[2] for c in self.clusters])
