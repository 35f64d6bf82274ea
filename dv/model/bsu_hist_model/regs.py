"""Register map and the APB-visible state of the engine."""

from dataclasses import dataclass, field

from .build import BLOCK_ID
from .config import FIELD_MASKS, SHADOW, Config, word_in_range

# Global block
ID = 0x000
PARAMS = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C

# Per-head block
CTRL = 0x00
ARM = 0x04
STATUS = 0x08
FRAME_COUNT = 0x40
ST_HITS = 0x44
ST_OUT_OF_RANGE = 0x48
ST_DOUBLE_HITS = 0x4C
ST_BAD_LANES = 0x50
ST_GROUPS = 0x54
ST_PIXELS = 0x58
ST_ECHOES = 0x5C
ST_EVICTED = 0x60
ST_PILEUP = 0x64
STATISTICS = (ST_HITS, ST_OUT_OF_RANGE, ST_DOUBLE_HITS, ST_BAD_LANES,
              ST_GROUPS, ST_PIXELS, ST_ECHOES, ST_EVICTED, ST_PILEUP)
ERR_BASE = 0x80
ERRORS = tuple(ERR_BASE + 4 * i for i in range(7))

# Causes
NONE = 0
SHORT_LINE = 1
LONG_LINE = 2
TRUNCATED = 3
LONG_FRAME = 4
SHOTS = 5
OVERFLOW = 6
DISABLE = 7

STAT_LIMIT = (1 << 28) - 1
ERR_LIMIT = 0xFFFF

# What an access depends on or changes, for placing it in a scene
STATIC = "static"
FRAME_STARTS = "frame starts"
BEATS = "beats"
SETTLED = "settled"


def head_address(head, offset):
    return 0x100 * (head + 1) + offset


@dataclass
class HeadRegs:
    enable: int = 0
    arm: int = 0
    shadow: dict = field(default_factory=dict)
    in_frame: int = 0
    discarding: int = 0
    cause: int = 0
    errors: list = field(default_factory=lambda: [0] * 7)
    frame_count: int = 0
    last_aborted: int = 0
    last_cause: int = 0
    stats: tuple = (0,) * 9


class RegisterFile:
    """Registers of all heads; events apply at the end of their cycle."""

    def __init__(self, build):
        self.build = build
        self.irq_status = 0
        self.irq_enable = 0
        self.pending = []
        self.heads = []
        for _ in range(build.num_heads):
            regs = HeadRegs()
            regs.shadow = Config.reset(build).words()
            self.heads.append(regs)

    # Decode
    def decode(self, addr):
        """(head or None, offset), or None when unmapped."""
        addr &= 0xFFC
        if addr < 0x100:
            return (None, addr) if addr in (ID, PARAMS, IRQ_STATUS,
                                             IRQ_ENABLE) else None
        head = (addr >> 8) - 1
        offset = addr & 0xFF
        if head >= self.build.num_heads:
            return None
        if offset in (CTRL, ARM, STATUS, FRAME_COUNT) or offset in SHADOW \
                or offset in STATISTICS or offset in ERRORS:
            return head, offset
        return None

    def irq_mask(self):
        heads = (1 << self.build.num_heads) - 1
        return heads | heads << 4

    def access_kind(self, write, addr, strobes=0xF, bits=0xFFFFFFFF):
        """(kind, head): what the access depends on or changes.

        bits are the IRQ_STATUS bits that a read compares or a write clears.
        Frame-done bits follow the output stage, head-error bits the beats.
        """
        where = self.decode(addr)
        if where is None or (write and strobes != 0xF):
            return STATIC, None
        head, offset = where
        if head is None:
            if offset == IRQ_STATUS:
                bits &= self.irq_mask()
                if bits & 0xF:
                    return SETTLED, None
                return (BEATS if bits else STATIC), None
            return STATIC, None
        read_only = offset in (STATUS, FRAME_COUNT) or offset in STATISTICS
        if write and read_only:
            return STATIC, head
        if offset in (FRAME_COUNT,) or offset in STATISTICS:
            return SETTLED, head
        if offset == STATUS or offset in ERRORS:
            return BEATS, head
        if offset == CTRL:
            return (BEATS if write else STATIC), head
        if offset == ARM or (write and offset in SHADOW):
            return FRAME_STARTS, head
        return STATIC, head

    # Events
    def at(self, cycle, action, *args):
        """Change at the end of cycle."""
        self.pending.append((cycle, len(self.pending), action, args))

    def advance(self, cycle):
        """Apply every change made before cycle."""
        due = sorted(event for event in self.pending if event[0] < cycle)
        self.pending = [event for event in self.pending if event[0] >= cycle]
        for _, _, action, args in due:
            action(*args)

    def settle(self):
        self.advance(float("inf"))

    # Accesses
    def write(self, addr, data, strobes=0xF):
        """Apply a write acting now; returns pslverr."""
        where = self.decode(addr)
        if where is None or strobes != 0xF:
            return 1
        head, offset = where
        if head is None:
            if offset == IRQ_STATUS:
                self.irq_status &= ~(data & self.irq_mask())
                return 0
            if offset == IRQ_ENABLE:
                self.irq_enable = data & self.irq_mask()
                return 0
            return 1
        regs = self.heads[head]
        if offset in (STATUS, FRAME_COUNT) or offset in STATISTICS:
            return 1
        if offset in ERRORS:
            regs.errors[ERRORS.index(offset)] = 0
            return 0
        if offset == CTRL:
            regs.enable = data & 1
            return 0
        if offset == ARM:
            regs.arm |= data & 1
            return 0
        data &= FIELD_MASKS[offset]
        if not word_in_range(self.build, offset, data):
            return 1
        regs.shadow[offset] = data
        return 0

    def read(self, addr):
        """(prdata, pslverr) of a read acting now."""
        where = self.decode(addr)
        if where is None:
            return 0, 1
        head, offset = where
        if head is None:
            return {ID: BLOCK_ID, PARAMS: self.build.params_word(),
                    IRQ_STATUS: self.irq_status,
                    IRQ_ENABLE: self.irq_enable}[offset], 0
        regs = self.heads[head]
        if offset in SHADOW:
            return regs.shadow[offset], 0
        if offset in ERRORS:
            return regs.errors[ERRORS.index(offset)], 0
        if offset in STATISTICS:
            return regs.stats[STATISTICS.index(offset)], 0
        return {
            CTRL: regs.enable,
            ARM: regs.arm,
            STATUS: regs.in_frame | regs.discarding << 1 | regs.cause << 4,
            FRAME_COUNT: (regs.frame_count | regs.last_aborted << 16
                          | regs.last_cause << 17),
        }[offset], 0

    def irq(self):
        return int(self.irq_status & self.irq_enable != 0)

    # Changes from the heads
    def take_commit(self, head):
        """Armed shadow at an accepted frame start, or None."""
        regs = self.heads[head]
        if not regs.arm:
            return None
        regs.arm = 0
        return Config.from_words(regs.shadow)

    def count_error(self, head, cause):
        regs = self.heads[head]
        regs.errors[cause - 1] = min(ERR_LIMIT, regs.errors[cause - 1] + 1)
        regs.cause = cause
        if cause != DISABLE:
            self.irq_status |= 1 << (4 + head)

    def set_status(self, head, in_frame, discarding):
        regs = self.heads[head]
        regs.in_frame = in_frame
        regs.discarding = discarding

    def publish(self, head, aborted, cause, counts):
        regs = self.heads[head]
        regs.frame_count = (regs.frame_count + 1) & 0xFFFF
        regs.last_aborted = aborted
        regs.last_cause = cause
        regs.stats = tuple(min(STAT_LIMIT, value) for value in counts)
        self.irq_status |= 1 << head
