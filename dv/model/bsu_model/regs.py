"""Register map and the APB-visible state of the block."""

from dataclasses import dataclass, field

from .build import BLOCK_ID, MAX_ROWS, MIN_COLS
from .config import Config
from .questions import SpecQuestion

# Global block
ID = 0x000
PARAMS = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C

# Per-head block offsets
CTRL = 0x00
ARM = 0x04
STATUS = 0x08
SCHED_WEIGHT = 0x0C
EGRESS_WEIGHT = 0x10
POOL_SHARE = 0x14
DROP_TOTAL = 0x18
DISCARDED = 0x1C
GEOMETRY = 0x20
MODE = 0x24
SATURATION = 0x28
T_MIN = 0x2C
MARGIN = 0x30
RANGE_GATE = 0x34
W_SHIFT = 0x38
KERNEL0 = 0x40
WTABLE0 = 0x58
ITABLE0 = 0x80
FRAME_COUNT = 0xC0
ST_ECHOES_IN = 0xC4
ST_SAT_PIXELS = 0xC8
ST_GHOSTS_FLAGGED = 0xCC
ST_GHOSTS_REMOVED = 0xD0
ST_ADMITTED = 0xD4
ST_DROP_GHOST = 0xD8
ST_DROP_PIXEL = 0xDC
ST_DROP_ABORT = 0xE0
ERR_BASE = 0xE4

KERNEL_WORDS = [KERNEL0 + 4 * i for i in range(6)]
WTABLE_WORDS = [WTABLE0 + 4 * i for i in range(4)]
ITABLE_WORDS = [ITABLE0 + 4 * i for i in range(16)]
SHADOW = ([GEOMETRY, MODE, SATURATION, T_MIN, MARGIN, RANGE_GATE, W_SHIFT]
          + KERNEL_WORDS + WTABLE_WORDS + ITABLE_WORDS)
STATISTICS = [ST_ECHOES_IN, ST_SAT_PIXELS, ST_GHOSTS_FLAGGED,
              ST_GHOSTS_REMOVED, ST_ADMITTED, ST_DROP_GHOST, ST_DROP_PIXEL,
              ST_DROP_ABORT]
ERRORS = [ERR_BASE + 4 * i for i in range(7)]

# What a read depends on, so the scene runner can place it safely
STATIC = "static"
FRAME_STARTS = "frame starts"
BEATS = "beats"
SETTLED = "settled"

STAT_LIMIT = (1 << 24) - 1
ERR_LIMIT = 0xFFFF
COUNT_LIMIT = 0xFFFFFFFF


def head_address(head, offset):
    return 0x100 * (head + 1) + offset


def pack_bytes(values, start):
    return sum((values[start + j] & 0xFF) << (8 * j) for j in range(4))


def pack_itable(values, word):
    return values[2 * word] & 0xFFF | (values[2 * word + 1] & 0xFFF) << 16


def config_words(config):
    """Shadow register words that hold a configuration."""
    words = {
        GEOMETRY: config.cols | config.rows << 16,
        MODE: config.mode,
        SATURATION: config.amp_sat | config.width_sat << 16,
        T_MIN: config.t_min,
        MARGIN: config.margin,
        RANGE_GATE: config.range_gate,
        W_SHIFT: config.w_shift,
    }
    for i, offset in enumerate(KERNEL_WORDS):
        words[offset] = pack_bytes(config.kernel, 4 * i)
    for i, offset in enumerate(WTABLE_WORDS):
        words[offset] = pack_bytes(config.wtable, 4 * i)
    for i, offset in enumerate(ITABLE_WORDS):
        words[offset] = pack_itable(config.itable, i)
    return words


def config_from_words(words):
    kernel = []
    for offset in KERNEL_WORDS:
        kernel += [(words[offset] >> (8 * j)) & 0xFF for j in range(4)]
    wtable = []
    for offset in WTABLE_WORDS:
        wtable += [(words[offset] >> (8 * j)) & 0xFF for j in range(4)]
    itable = []
    for offset in ITABLE_WORDS:
        itable += [words[offset] & 0xFFF, (words[offset] >> 16) & 0xFFF]
    return Config(rows=(words[GEOMETRY] >> 16) & 0x7FF,
                  cols=words[GEOMETRY] & 0x7FF,
                  mode=words[MODE] & 3,
                  amp_sat=words[SATURATION] & 0x3FF,
                  width_sat=(words[SATURATION] >> 16) & 0x1F,
                  t_min=words[T_MIN] & 0xFFFFFF,
                  margin=words[MARGIN] & 0xFF,
                  range_gate=words[RANGE_GATE] & 0x3FFF,
                  w_shift=words[W_SHIFT] & 0xF,
                  kernel=tuple(kernel), wtable=tuple(wtable),
                  itable=tuple(itable))


def saturating_add(value, amount, limit):
    return min(limit, value + amount)


@dataclass
class FrameStats:
    echoes_in: int = 0
    sat_pixels: int = 0
    ghosts_flagged: int = 0
    ghosts_removed: int = 0
    admitted: int = 0
    drop_abort: int = 0
    drop_ghost: int = 0
    drop_pixel: int = 0


@dataclass
class HeadRegs:
    enable: int = 0
    arm: int = 0
    sched_weight: int = 1
    egress_weight: int = 1
    pool_share: int = 0
    discarded: int = 0
    drop_total: int = 0
    errors: list = field(default_factory=lambda: [0] * 7)
    frame_count: int = 0
    last_aborted: int = 0
    last_cause: int = 0
    stats: FrameStats = field(default_factory=FrameStats)
    in_frame: int = 0
    discarding: int = 0
    shadow: dict = field(default_factory=dict)
    committed: Config = None


# Head-error bits of IRQ_STATUS
HEAD_ERROR_BITS = 0xF0


class RegisterFile:
    """APB view of the block, kept in step with the ingress and scoring.

    Head errors and discarded beats change the registers at the end of their
    event cycle, which the ingress passes along. The model learns the cycle of
    a write only from the next timed beat, because a write placed on a beat
    comes right before that beat, so clears wait for it as well. A write that
    is not placed on a beat keeps clear of the beats of its head, and then
    every earlier event goes first.
    """

    def __init__(self, build):
        self.build = build
        self.irq_status = 0
        self.irq_enable = 0
        # (event cycle, action, arguments) not applied yet
        self.pending = []
        # Clears and write-relative events waiting for their write's cycle
        self.waiting = []
        self.heads = []
        for _ in range(build.num_heads):
            regs = HeadRegs(pool_share=build.pool_pages // build.num_heads)
            regs.committed = Config.reset(build)
            regs.shadow = config_words(regs.committed)
            self.heads.append(regs)

    # Decode
    def decode(self, addr):
        """(head or None, offset), or None for an unmapped address."""
        addr &= 0xFFC
        if addr < 0x100:
            return (None, addr) if addr in (ID, PARAMS, IRQ_STATUS,
                                             IRQ_ENABLE) else None
        head = (addr >> 8) - 1
        offset = addr & 0xFF
        if head >= self.build.num_heads:
            return None
        if offset in (CTRL, ARM, STATUS, SCHED_WEIGHT, EGRESS_WEIGHT,
                      POOL_SHARE, DROP_TOTAL, DISCARDED, FRAME_COUNT):
            return head, offset
        if offset in SHADOW or offset in STATISTICS or offset in ERRORS:
            return head, offset
        return None

    def irq_mask(self):
        mask = 0
        for head in range(self.build.num_heads):
            mask |= 1 << head | 1 << (4 + head) | 1 << (8 + head)
        return mask

    # Field checks
    def field_mask(self, offset):
        """Bits of the register's fields; the others are ignored on writes."""
        if offset in (CTRL, ARM):
            return 0x1
        if offset in (SCHED_WEIGHT, EGRESS_WEIGHT, W_SHIFT):
            return 0xF
        if offset == POOL_SHARE:
            return 0x1FF
        if offset == GEOMETRY:
            return 0x07FF07FF
        if offset == MODE:
            return 0x3
        if offset == SATURATION:
            return 0x001F03FF
        if offset == T_MIN:
            return 0xFFFFFF
        if offset == MARGIN:
            return 0xFF
        if offset == RANGE_GATE:
            return 0x3FFF
        if offset in ITABLE_WORDS:
            return 0x0FFF0FFF
        return 0xFFFFFFFF

    def _write_ok(self, offset, data):
        """True when the field values are in range."""
        build = self.build
        if offset in (SCHED_WEIGHT, EGRESS_WEIGHT):
            return 1 <= data <= 15
        if offset == POOL_SHARE:
            return data <= build.pool_pages
        if offset == GEOMETRY:
            cols = data & 0x7FF
            rows = data >> 16
            return (MIN_COLS <= cols <= build.max_cols
                    and build.min_rows <= rows <= MAX_ROWS)
        if offset == MODE:
            return data <= 2
        if offset == W_SHIFT:
            return data <= 13
        return True

    def access_kind(self, write, addr, strobes=0xF):
        """What the access depends on or changes, as (kind, head)."""
        where = self.decode(addr)
        if where is None:
            return STATIC, None
        if write and strobes != 0xF:
            return STATIC, where[0]
        head, offset = where
        if head is None:
            if offset == IRQ_STATUS:
                return SETTLED, None
            return STATIC, None
        read_only = offset in (STATUS, FRAME_COUNT) or offset in STATISTICS
        if write and read_only:
            return STATIC, head
        if offset in (DISCARDED, STATUS) or offset in ERRORS:
            return BEATS, head
        if offset == CTRL:
            return (BEATS, head) if write else (STATIC, head)
        if offset in SHADOW or offset == ARM:
            if write:
                return FRAME_STARTS, head
            return (FRAME_STARTS, head) if offset == ARM else (STATIC, head)
        if offset in (FRAME_COUNT, DROP_TOTAL) or offset in STATISTICS:
            return SETTLED, head
        return STATIC, head

    # Accesses
    def write(self, addr, data, strobes=0xF):
        """Apply a write; returns pslverr."""
        where = self.decode(addr)
        if where is None or strobes != 0xF:
            return 1
        head, offset = where
        if head is None:
            if offset == IRQ_STATUS:
                bits = data & self.irq_mask()
                self.irq_status &= ~(bits & ~HEAD_ERROR_BITS)
                if bits & HEAD_ERROR_BITS:
                    self._clear_later(self._clear_irq,
                                      bits & HEAD_ERROR_BITS)
                return 0
            if offset == IRQ_ENABLE:
                self.irq_enable = data & self.irq_mask()
                return 0
            return 1

        regs = self.heads[head]
        if offset in (STATUS, FRAME_COUNT) or offset in STATISTICS:
            return 1
        if offset == DROP_TOTAL:
            raise SpecQuestion("DROP_TOTAL depends on egress timing")
        if offset == DISCARDED:
            self._clear_later(self._clear_discarded, head)
            return 0
        if offset in ERRORS:
            self._clear_later(self._clear_error, head, ERRORS.index(offset))
            return 0
        data &= self.field_mask(offset)
        if not self._write_ok(offset, data):
            return 1
        if offset == CTRL:
            regs.enable = data & 1
        elif offset == ARM:
            regs.arm |= data & 1
        elif offset == SCHED_WEIGHT:
            regs.sched_weight = data
        elif offset == EGRESS_WEIGHT:
            regs.egress_weight = data
        elif offset == POOL_SHARE:
            regs.pool_share = data
        else:
            regs.shadow[offset] = data
        return 0

    def read(self, addr):
        """(prdata, pslverr); SpecQuestion where the value is not settled."""
        self.settle()
        where = self.decode(addr)
        if where is None:
            return 0, 1
        head, offset = where
        if head is None:
            return {ID: BLOCK_ID, PARAMS: self.build.params_word(),
                    IRQ_STATUS: self.irq_status,
                    IRQ_ENABLE: self.irq_enable}[offset], 0

        regs = self.heads[head]
        stats = regs.stats
        if offset == DISCARDED:
            return regs.discarded, 0
        if offset in ERRORS:
            return regs.errors[ERRORS.index(offset)], 0
        if offset in SHADOW:
            return regs.shadow[offset], 0
        value = {
            CTRL: regs.enable,
            ARM: regs.arm,
            STATUS: regs.in_frame | regs.discarding << 1,
            SCHED_WEIGHT: regs.sched_weight,
            EGRESS_WEIGHT: regs.egress_weight,
            POOL_SHARE: regs.pool_share,
            DROP_TOTAL: regs.drop_total,
            FRAME_COUNT: (regs.frame_count | regs.last_aborted << 16
                          | regs.last_cause << 17),
            ST_ECHOES_IN: stats.echoes_in,
            ST_SAT_PIXELS: stats.sat_pixels,
            ST_GHOSTS_FLAGGED: stats.ghosts_flagged,
            ST_GHOSTS_REMOVED: stats.ghosts_removed,
            ST_ADMITTED: stats.admitted,
            ST_DROP_GHOST: stats.drop_ghost,
            ST_DROP_PIXEL: stats.drop_pixel,
            ST_DROP_ABORT: stats.drop_abort,
        }[offset]
        return value, 0

    # Event timing
    def later(self, cycle, action, *args, estimated=False):
        """Event at the end of cycle, or at once without a cycle."""
        if cycle is None:
            action(*args)
        else:
            self.pending.append((cycle, estimated, action, args))

    def after_write(self, action, *args):
        """Event two cycles after the write being applied.

        Used for a disable abort, whose event cycle follows the CTRL write.
        """
        self.waiting.append(("event", action, args))

    def _clear_later(self, action, *args):
        if not self.pending and not self.waiting:
            action(*args)
        else:
            self.waiting.append(("clear", action, args))

    def _apply_before(self, cycle):
        due = sorted((event for event in self.pending if event[0] < cycle),
                     key=lambda event: event[0])
        self.pending = [event for event in self.pending if event[0] >= cycle]
        for _, _, action, args in due:
            action(*args)

    def advance(self, cycle):
        """A beat of any head is taken in cycle.

        Waiting writes act in this cycle. Only the last one can be placed on
        this beat, so the events of the ones before it go at once. The event
        of the last one is estimated, because that write may also have acted
        earlier without a beat in its cycle.
        """
        self._apply_before(cycle)
        waiting, self.waiting = self.waiting, []
        for number, (kind, action, args) in enumerate(waiting):
            if kind == "clear":
                if any(event[0] >= cycle and event[1]
                       for event in self.pending):
                    # The scene module imports this one
                    from .scene import SceneError
                    raise SceneError("a clear comes too close to a disable "
                                     "abort whose write is not placed on "
                                     "a beat")
                action(*args)
            elif number + 1 < len(waiting):
                action(*args)
            else:
                self.later(cycle + 2, action, *args, estimated=True)

    def settle(self):
        """Apply every event; for reads, which keep clear of the beats."""
        waiting, self.waiting = self.waiting, []
        self._apply_before(float("inf"))
        for _, action, args in waiting:
            action(*args)

    def _clear_discarded(self, head):
        self.heads[head].discarded = 0

    def _clear_error(self, head, index):
        self.heads[head].errors[index] = 0

    def _clear_irq(self, bits):
        self.irq_status &= ~bits

    # Events from the ingress and scoring
    def count_error(self, head, cause):
        regs = self.heads[head]
        regs.errors[cause - 1] = saturating_add(regs.errors[cause - 1], 1,
                                                ERR_LIMIT)
        if cause != 7:
            self.irq_status |= 1 << (4 + head)

    def count_discarded(self, head, outside, lost):
        """Beats discarded outside a frame, and beats lost with an error."""
        regs = self.heads[head]
        regs.discarded = saturating_add(regs.discarded, outside + lost,
                                        COUNT_LIMIT)

    def commit(self, head):
        """Frame start accepted; returns the set the frame runs with."""
        regs = self.heads[head]
        if regs.arm:
            regs.committed = config_from_words(regs.shadow)
            regs.arm = 0
        return regs.committed

    def publish(self, head, stats, cause):
        regs = self.heads[head]
        regs.frame_count = (regs.frame_count + 1) & 0xFFFF
        regs.last_aborted = int(cause != 0)
        regs.last_cause = cause
        regs.stats = FrameStats(*(min(STAT_LIMIT, value) for value in (
            stats.echoes_in, stats.sat_pixels, stats.ghosts_flagged,
            stats.ghosts_removed, stats.admitted, stats.drop_abort,
            stats.drop_ghost, stats.drop_pixel)))
        self.irq_status |= 1 << head

    def count_drops(self, head, records):
        if records:
            regs = self.heads[head]
            regs.drop_total = saturating_add(regs.drop_total, records,
                                             COUNT_LIMIT)
            self.irq_status |= 1 << (8 + head)

    def irq(self):
        self.settle()
        return int(self.irq_status & self.irq_enable != 0)
