# ============================================================================
# ingress_model.py : cycle model of the ingress accept and slot rules
# ============================================================================

from collections import deque
from dataclasses import dataclass

HDR_BYTES = 128
HDR_W = 8 * HDR_BYTES
IN_PORT_W = 5
FRAME_LEN_W = 16
EPOCH_W = 8
SEQ_W = 32
L3_NONE = 0

# A waiting header sees at most one slot in this many enabled cycles
SLOT_SPACING = 4

# Scrubber guard count saturates here
GUARD_MAX = 0xFFFF


def mask(width):
    return (1 << width) - 1


# ============================================================================
# Packed records
# ============================================================================

@dataclass
class Tag:
    hdr_valid: int = 0
    maint_valid: int = 0
    epoch: int = 0
    l3: int = L3_NONE
    frame_len: int = 0

    @classmethod
    def unpack(cls, value):
        return cls(
            frame_len=value & mask(FRAME_LEN_W),
            l3=(value >> FRAME_LEN_W) & 3,
            epoch=(value >> (FRAME_LEN_W + 2)) & mask(EPOCH_W),
            maint_valid=(value >> (FRAME_LEN_W + 2 + EPOCH_W)) & 1,
            hdr_valid=(value >> (FRAME_LEN_W + 3 + EPOCH_W)) & 1)


@dataclass
class Beat:
    data: int
    keep: int
    in_port: int
    frame_len: int

    @classmethod
    def unpack(cls, value):
        frame_len = value & mask(FRAME_LEN_W)
        value >>= FRAME_LEN_W
        in_port = value & mask(IN_PORT_W)
        value >>= IN_PORT_W
        keep = value & mask(HDR_BYTES)
        value >>= HDR_BYTES
        return cls(value & mask(HDR_W), keep, in_port, frame_len)

    @property
    def tuser(self):
        return (self.in_port << FRAME_LEN_W) | self.frame_len


# ============================================================================
# Cycle model
# ============================================================================

@dataclass
class Inputs:
    pipe_en: int = 0
    init_busy: int = 1
    tvalid: int = 0
    beat: Beat = None
    slot_req: int = 0
    epoch: int = 0
    flip: int = 0
    scrub_req: int = 0
    guard: int = 0


@dataclass
class Outputs:
    tready: int
    grant: int
    scrub_grant: int
    accept: int
    accept_bank: int
    hdr_seq: int
    flip_done: int
    flip_seq: int


class IngressModel:
    """Expected outputs of one cycle from the inputs of that cycle and the
    history of earlier ones."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.recent_slots = deque([0] * (SLOT_SPACING - 1), maxlen=SLOT_SPACING - 1)
        self.since_scrub = 0
        self.accepted = 0
        self.flip_last = 0
        self.tag = Tag()
        self.beat = None

    def evaluate(self, inputs):
        open_ = inputs.pipe_en and not inputs.init_busy
        spaced = not inputs.tvalid or not any(self.recent_slots)
        grant = int(bool(open_ and inputs.slot_req and spaced))
        guard_due = inputs.guard != 0 and self.since_scrub >= inputs.guard
        scrub_grant = int(bool(open_ and inputs.scrub_req and not inputs.slot_req
                               and (not inputs.tvalid
                                    or (guard_due and not any(self.recent_slots)))))
        tready = int(bool(open_ and not grant and not scrub_grant))
        accept = int(bool(inputs.tvalid and tready))
        return Outputs(
            tready=tready,
            grant=grant,
            scrub_grant=scrub_grant,
            accept=accept,
            accept_bank=inputs.epoch & 1,
            hdr_seq=self.accepted & mask(SEQ_W),
            flip_done=self.flip_last,
            flip_seq=self.accepted & mask(SEQ_W))

    def clock(self, inputs, outputs):
        if outputs.scrub_grant:
            self.since_scrub = 1
        elif inputs.pipe_en:
            self.since_scrub = min(self.since_scrub + 1, GUARD_MAX)
        if inputs.pipe_en:
            self.recent_slots.append(outputs.grant or outputs.scrub_grant)
            self.tag = Tag(
                hdr_valid=outputs.accept,
                maint_valid=outputs.grant,
                epoch=inputs.epoch,
                l3=L3_NONE,
                frame_len=inputs.beat.frame_len if outputs.accept else 0)
            if outputs.accept:
                self.beat = inputs.beat
        self.accepted += outputs.accept
        self.flip_last = int(bool(inputs.flip))
