# ============================================================================
# epoch_model.py : cycle model of the epoch controller
# ============================================================================

from dataclasses import dataclass

EPOCH_MASK = 0xFF
COUNT_MAX = 127


@dataclass
class EpochInputs:
    commit_req: int = 0
    flip_done: int = 0
    flip_seq: int = 0
    accept: int = 0
    accept_bank: int = 0
    retire: int = 0
    retire_bank: int = 0
    resync_done: int = 0
    resolve_busy: int = 0


class EpochModel:
    """A request seen while idle gives the flip pulse in the next cycle. The
    epoch steps at the end of the flip cycle. Completion is reported in the
    cycle the ingress answers the flip. The resync pulse comes in the cycle
    after the old bank is seen empty, and the controller is busy from the
    flip until the engine has reported its resync done and the resolver's
    master resync has ended, which is the resync busy window."""

    def __init__(self):
        self.active = 0
        self.phase = "idle"
        self.flip = 0
        self.resync = 0
        self.engine_done = 0
        self.count = [0, 0]

    def outputs(self, inputs):
        return {
            "active": self.active,
            "flip": self.flip,
            "shadow_bank": (self.active & 1) ^ 1,
            "resync": self.resync,
            "busy": int(self.phase != "idle"),
            "resync_busy": int(self.phase == "resync"),
            "commit_done": int(self.phase == "flip" and not self.flip and bool(inputs.flip_done)),
        }

    def clock(self, inputs):
        old_bank = (self.active & 1) ^ 1
        old_empty = self.count[old_bank] == 0
        flip_next = 0
        resync_next = 0
        old_phase = self.phase

        if self.phase == "idle":
            if inputs.commit_req:
                self.phase = "flip"
                flip_next = 1
        elif self.phase == "flip":
            if inputs.flip_done and not self.flip:
                self.phase = "drain"
        elif self.phase == "drain":
            if old_empty:
                self.phase = "resync"
                resync_next = 1
        else:
            engine_done = inputs.resync_done or self.engine_done
            if engine_done and not self.resync and not inputs.resolve_busy:
                self.phase = "idle"
        self.engine_done = int(old_phase == "resync" and
                               bool(inputs.resync_done or self.engine_done))

        for bank in (0, 1):
            up = inputs.accept and inputs.accept_bank == bank
            down = inputs.retire and inputs.retire_bank == bank
            self.count[bank] += int(up) - int(down)
            assert 0 <= self.count[bank] <= COUNT_MAX, "stimulus broke the in-flight bound"

        if self.flip:
            self.active = (self.active + 1) & EPOCH_MASK
        self.flip = flip_next
        self.resync = resync_next
