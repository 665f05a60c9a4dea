"""Transaction-level model of the sliding-window front end (cbp_window_top).

We model what the ports carry, not when. From the register settings, the rounds of one reset
segment and the decoder's answer to every window, the model gives each type's syndrome packets
and commit packets in order, and the register values that do not depend on cycle timing. The
fate of every window (applied, or lost by time-out, skip, rejection or a malformed correction)
is an input, because it depends on when corrections arrive; the case generator picks delays
with margins so that the fate it asks for is the only one possible.

The X and Z types only meet in the sequence numbers, in the interleaving on m_syn and m_commit,
and in the release of a new experiment. None of these changes a packet's contents, so each
type is walked on its own and the status SEQ field is left to the testbench, which knows the
number it saw on the window packet.

Readings of the specification where it is silent:

* After a final round has been admitted no experiment is open, so the next round opens a new
  one and sets NO_FIRST if its FIRST bit is clear.
* Bits [31:21] of a table entry are unused register bits: they read 0 and are dropped on write,
  so they never make an entry out of range.
* The base register of a type with RB = 0 follows the admitted rounds of the last experiment.
* ROUND_NEXT after a final round is left out of the end-of-segment reads of the older cases.
  The specification now fixes it at 0 while no experiment is open, and settled_registers checks
  that.
"""

from dataclasses import dataclass, field

import numpy as np

TYPES = ("x", "z")
SYN_BEATS = 12
COR_COLS = 24
FRAME_BLOCKS = 24
TABLE_MAX = 96
RING_ROWS = 32
SEQ_MOD = 1 << 16
ROUND_MOD = 1 << 24
TIMEOUT_MIN = 1200
TIMEOUT_RESET = 2048
MASK32 = 0xFFFFFFFF

# register offsets
REG = {
    "ID": 0x000,
    "CONTROL": 0x004,
    "STATUS": 0x008,
    "ERROR": 0x00C,
    "IRQ_ENABLE": 0x010,
    "GEOMETRY": 0x014,
    "MODES": 0x018,
    "TABLE_LEN": 0x01C,
    "TIMEOUT": 0x020,
    "NEXT_SEQ": 0x024,
    "BASE_X": 0x028,
    "BASE_Z": 0x02C,
    "ROUND_NEXT": 0x030,
    "CNT_ROUNDS": 0x040,
    "CNT_STALL": 0x044,
    "CNT_ROUND_LENGTH": 0x048,
    "CNT_NO_FINAL": 0x04C,
    "CNT_WINDOWS": 0x050,
    "CNT_COMMITS": 0x054,
    "CNT_LOST": 0x058,
    "CNT_DRAINED": 0x05C,
    "CNT_TIMEOUT": 0x060,
    "CNT_NO_FIRST": 0x064,
}
TABLE_BASE = {"x": 0x400, "z": 0x800}
ID_VALUE = 0x43425731
GEOMETRY_RESET = 0x00401112
MODES_RESET = 0x20

# bits that the geometry registers and a table entry keep, and their values after reset
GEOMETRY_FIELDS = 0x007F77FF
MODES_FIELDS = 0x3F
TABLE_LEN_FIELDS = 0x7F7F
ENTRY_FIELDS = 0x1FFFFF

ERROR_BITS = {
    "ENABLE_REFUSED": 0,
    "WRITE_REFUSED": 1,
    "ROUND_LENGTH": 2,
    "NO_FINAL": 3,
    "NO_FIRST": 4,
    "TIMEOUT": 5,
    "REJECTED": 6,
    "SKIPPED": 7,
    "UNMATCHED": 8,
    "MALFORMED": 9,
}

STATUS_BITS = {
    "ENABLED": 0,
    "CHECKING": 1,
    "IDLE": 2,
    "DRAINING": 3,
    "X_IN_FLIGHT": 4,
    "Z_IN_FLIGHT": 5,
    "EXPERIMENT_OPEN": 6,
    "FINAL_SEEN": 7,
}
STATUS_ROUNDS_LSB = 8

# decoder status beat
COR_CONVERGED = 18
COR_REJECTED = 19
COR_SLOT = 16

# commit status beat
ST_TYPE = 16
ST_CONVERGED = 17
ST_FINAL = 18
ST_LOST = 19
ST_ROUNDS = 20
ST_FIRST_ROUND = 24
ST_SEQ_MASK = 0xFFFF

FATES = ("applied", "timeout", "skipped", "rejected", "malformed")
LOST_FLAG = {"timeout": "TIMEOUT", "skipped": "SKIPPED", "rejected": "REJECTED", "malformed": "MALFORMED"}

KIND_BOUNDARY = 0
KIND_FRAME = 1


def table_address(kind, index):
    return TABLE_BASE[kind] + 4 * index


def listed(addr):
    """True for an offset of the register map, which gets OKAY."""
    if addr % 4:
        return False
    if addr in REG.values():
        return True
    return any(TABLE_BASE[t] <= addr < table_address(t, TABLE_MAX) for t in TYPES)


def geometry_registers():
    """Offset, kept bits and reset value of every register marked G."""
    regs = {REG["GEOMETRY"]: (GEOMETRY_FIELDS, GEOMETRY_RESET), REG["MODES"]: (MODES_FIELDS, MODES_RESET),
            REG["TABLE_LEN"]: (TABLE_LEN_FIELDS, 0)}
    for t in TYPES:
        for i in range(TABLE_MAX):
            regs[table_address(t, i)] = (ENTRY_FIELDS, 0)
    return regs


def strobe_mask(strobes):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobes >> lane & 1)


def merged(old, data, strobes, fields):
    """A register after an accepted write: the strobed bytes of data over the old value."""
    mask = strobe_mask(strobes)
    return ((old & ~mask) | (data & mask)) & fields


def lane_mask(z):
    return (1 << z) - 1


def bits_of(word, z):
    return np.array([(word >> i) & 1 for i in range(z)], dtype=np.uint8)


def word_of(bits):
    return sum(int(b) << i for i, b in enumerate(bits))


@dataclass(frozen=True)
class Entry:
    """One commit table entry."""

    source: int
    round: int
    shift: int
    kind: int
    target: int

    def word(self):
        return (
            (self.source & 0x1F)
            | (self.round & 0xF) << 5
            | (self.shift & 0x3F) << 9
            | (self.kind & 1) << 15
            | (self.target & 0x1F) << 16
        )

    @staticmethod
    def from_word(word):
        return Entry(word & 0x1F, (word >> 5) & 0xF, (word >> 9) & 0x3F, (word >> 15) & 1, (word >> 16) & 0x1F)


@dataclass
class Geometry:
    """Register settings that shape the traffic."""

    w: int = 2
    c: int = 1
    rb: dict = field(default_factory=lambda: {"x": 1, "z": 1})
    z: int = 64
    first_mask: dict = field(default_factory=lambda: {"x": 0, "z": 0})
    final_mask: dict = field(default_factory=lambda: {"x": 0, "z": 0})
    slot: dict = field(default_factory=lambda: {"x": 0, "z": 1})
    tables: dict = field(default_factory=lambda: {"x": [], "z": []})
    timeout: int = TIMEOUT_RESET

    # register images
    def geometry_word(self):
        return (self.w & 0xF) | (self.c & 0xF) << 4 | (self.rb["x"] & 7) << 8 | (self.rb["z"] & 7) << 12 | (
            self.z & 0x7F) << 16

    def modes_word(self):
        return (self.first_mask["x"] | self.first_mask["z"] << 1 | self.final_mask["x"] << 2
                | self.final_mask["z"] << 3 | self.slot["x"] << 4 | self.slot["z"] << 5)

    def table_len_word(self):
        return (len(self.tables["x"]) & 0x7F) | (len(self.tables["z"]) & 0x7F) << 8

    def decoded(self):
        return [t for t in TYPES if self.rb[t] > 0]

    def round_beats(self):
        return self.rb["x"] + self.rb["z"]

    def capacity(self):
        top = max(self.rb["x"], self.rb["z"])
        return RING_ROWS // top if top else 0

    def entry_in_range(self, entry, rb):
        if entry.source >= COR_COLS or entry.round >= self.c or entry.shift >= self.z:
            return False
        if entry.kind == KIND_BOUNDARY:
            return self.c * rb <= entry.target < self.w * rb
        return entry.target < FRAME_BLOCKS

    def problems(self, lanes=64):
        """Rules of the specification's Geometry section that fail, empty when valid."""
        out = []
        if not 2 <= self.w <= 12:
            out.append("W")
        if not 1 <= self.c < self.w:
            out.append("C")
        if self.rb["x"] > 6 or self.rb["z"] > 6 or self.rb["x"] + self.rb["z"] < 1:
            out.append("RB")
        if self.w * self.rb["x"] > 12 or self.w * self.rb["z"] > 12:
            out.append("W*RB")
        if not 1 <= self.z <= min(64, lanes):
            out.append("Z")
        for t in self.decoded():
            if len(self.tables[t]) > TABLE_MAX:
                out.append(f"LEN_{t}")
            elif not all(self.entry_in_range(e, self.rb[t]) for e in self.tables[t]):
                out.append(f"TABLE_{t}")
        return out


@dataclass
class Round:
    beats: list
    tuser: int = 0

    @property
    def first(self):
        return bool(self.tuser & 1)

    @property
    def final(self):
        return bool(self.tuser & 2)


@dataclass
class Answer:
    """What the front end gets back for one window."""

    columns: list
    converged: int = 1
    fate: str = "applied"
    extra: bool = False
    late: bool = False
    # cycles after the window's last syndrome beat in which its commit packet may start
    offer: tuple = None


@dataclass
class Window:
    kind: str
    index: int
    experiment: int
    base: int
    first_round: int
    real_rounds: int
    commit_rounds: int
    final: bool
    beats: list
    slot: int
    answer: Answer = None
    frame: list = None
    boundary: list = None

    def status(self):
        lost = self.answer.fate != "applied"
        converged = 0 if lost else self.answer.converged & 1
        return ((TYPES.index(self.kind) << ST_TYPE) | converged << ST_CONVERGED | int(self.final) << ST_FINAL
                | int(lost) << ST_LOST | (self.commit_rounds & 0xF) << ST_ROUNDS
                | (self.first_round % ROUND_MOD) << ST_FIRST_ROUND)

    @property
    def status_mask(self):
        return ((1 << 64) - 1) & ~ST_SEQ_MASK


@dataclass
class Experiment:
    start: int
    rounds: int = 0
    final: int = None
    closed_by_first: bool = False


class FrontEnd:
    """The front end between two resets."""

    def __init__(self, geom, lanes=64):
        self.g = geom
        self.lanes = lanes
        self.enabled = not geom.problems(lanes)
        self.prev = {t: [0] * 6 for t in TYPES}
        self.detectors = {t: [] for t in TYPES}
        self.experiments = []
        self.open = False
        self.counters = {name: 0 for name in REG if name.startswith("CNT_")}
        self.errors = set()
        self.windows = {t: [] for t in TYPES}
        self.drained = 0
        self.walked = 0

    # intake
    def admit(self, rnd):
        g = self.g
        number = len(self.detectors["x"])
        if not self.open:
            if not rnd.first:
                self.errors.add("NO_FIRST")
                self.counters["CNT_NO_FIRST"] += 1
            self.experiments.append(Experiment(start=number))
        elif rnd.first:
            self.errors.add("NO_FINAL")
            self.counters["CNT_NO_FINAL"] += 1
            last = self.experiments[-1]
            last.final = last.rounds - 1
            last.closed_by_first = True
            self.experiments.append(Experiment(start=number))
        exp = self.experiments[-1]
        is_first = exp.rounds == 0
        is_final = rnd.final
        self.open = True

        expected = g.round_beats()
        if len(rnd.beats) != expected:
            self.errors.add("ROUND_LENGTH")
            self.counters["CNT_ROUND_LENGTH"] += 1
        mask = lane_mask(g.z)
        offset = {"x": 0, "z": g.rb["x"]}
        for t in TYPES:
            rows = []
            for j in range(g.rb[t]):
                k = offset[t] + j
                if k >= len(rnd.beats):
                    rows.append(0)
                    continue
                s = rnd.beats[k] & mask
                if is_first and is_final:
                    d = 0 if (g.first_mask[t] or g.final_mask[t]) else s
                elif is_first:
                    d = 0 if g.first_mask[t] else s
                elif is_final and g.final_mask[t]:
                    d = 0
                else:
                    d = s ^ self.prev[t][j]
                self.prev[t][j] = s
                rows.append(d)
            self.detectors[t].append(rows)

        exp.rounds += 1
        self.counters["CNT_ROUNDS"] += 1
        if is_final:
            exp.final = exp.rounds - 1
            self.open = False

    # windows and commits
    def packet(self, t, base, real):
        g = self.g
        beats = [0] * SYN_BEATS
        for w in range(real):
            for j in range(g.rb[t]):
                beats[w * g.rb[t] + j] = self.detectors[t][base + w][j]
        return beats

    def commit(self, win, columns):
        g = self.g
        t = win.kind
        z = g.z
        acc = {KIND_BOUNDARY: np.zeros((SYN_BEATS, z), dtype=np.uint8),
               KIND_FRAME: np.zeros((FRAME_BLOCKS, z), dtype=np.uint8)}
        for e in g.tables[t]:
            if e.round >= win.commit_rounds:
                continue
            source = bits_of(columns[e.source], z)
            # acc[i] ^= cor[(i + shift) mod Z]
            acc[e.kind][e.target] ^= np.roll(source, -e.shift)
        boundary = [word_of(row) for row in acc[KIND_BOUNDARY]]
        frame = [word_of(row) for row in acc[KIND_FRAME]]
        rb = g.rb[t]
        for w in range(g.c, win.real_rounds):
            for j in range(rb):
                self.detectors[t][win.base + w][j] ^= boundary[w * rb + j]
        return frame, boundary

    def step_type(self, t, decoder):
        g = self.g
        for e_index in range(self.walked, len(self.experiments)):
            exp = self.experiments[e_index]
            b = 0
            while True:
                if exp.final is not None:
                    if b > exp.final:
                        break
                    real = min(g.w, exp.final - b + 1)
                    commit = min(g.c, exp.final - b + 1)
                    final = b + commit - 1 == exp.final
                else:
                    if b + g.w - 1 > exp.rounds - 1:
                        break
                    real, commit, final = g.w, g.c, False
                base = exp.start + b
                index = len(self.windows[t])
                win = Window(t, index, e_index, base, b, real, commit, final, self.packet(t, base, real),
                             g.slot[t])
                win.answer = decoder(t, index, win)
                assert win.answer.fate in FATES
                if win.answer.fate == "applied":
                    win.frame, win.boundary = self.commit(win, win.answer.columns)
                else:
                    win.frame = [0] * FRAME_BLOCKS
                    self.errors.add(LOST_FLAG[win.answer.fate])
                    self.counters["CNT_LOST"] += 1
                    if win.answer.fate == "timeout":
                        self.counters["CNT_TIMEOUT"] += 1
                if win.answer.extra or win.answer.late:
                    self.errors.add("UNMATCHED")
                    self.drained += 1
                self.windows[t].append(win)
                b += commit

    def run(self, rounds, decoder):
        """Admit every round, then walk each type's windows.

        decoder(type, index, window) returns the Answer to the window packet; it sees the packet
        beats in window.beats, which already carry the boundary updates of earlier commits.
        """
        if not self.enabled:
            return self
        for rnd in rounds:
            self.admit(rnd)
        for t in self.g.decoded():
            self.step_type(t, decoder)
        total = sum(len(v) for v in self.windows.values())
        self.counters["CNT_WINDOWS"] = total
        self.counters["CNT_COMMITS"] = total
        self.counters["CNT_DRAINED"] = self.drained
        return self

    def reconfigure(self, geom):
        """New geometry registers between two runs of one segment. A geometry write is taken only
        with no round in the ring, so every experiment so far must be closed and committed, and
        the next run starts a new experiment."""
        assert not self.open and self.rounds_in_ring() == 0
        self.g = geom
        self.enabled = not geom.problems(self.lanes)
        self.walked = len(self.experiments)
        return self

    # registers after the traffic
    def base_of(self, t):
        """Base round of a type within the last experiment, after every window was committed."""
        if not self.experiments or self.g.rb[t] == 0:
            return 0
        last = len(self.experiments) - 1
        wins = [w for w in self.windows[t] if w.experiment == last]
        if not wins:
            return 0
        return wins[-1].first_round + wins[-1].commit_rounds

    def rounds_in_ring(self):
        if not self.experiments:
            return 0
        exp = self.experiments[-1]
        oldest = min(self.base_of(t) for t in self.g.decoded())
        return exp.rounds - min(oldest, exp.rounds)

    def error_word(self, extra=()):
        word = 0
        for name in set(self.errors) | set(extra):
            word |= 1 << ERROR_BITS[name]
        return word

    def final_registers(self):
        """(name, value, mask) of every register whose end value does not depend on timing.

        CNT_DRAINED is reported separately because stale corrections add to it.
        """
        g = self.g
        regs = [
            ("ID", ID_VALUE, MASK32),
            ("GEOMETRY", g.geometry_word(), MASK32),
            ("MODES", g.modes_word(), MASK32),
            ("TABLE_LEN", g.table_len_word(), MASK32),
            ("TIMEOUT", max(TIMEOUT_MIN, g.timeout & 0xFFFF), MASK32),
        ]
        total = self.counters["CNT_WINDOWS"]
        regs.append(("NEXT_SEQ", (1 + total) % SEQ_MOD, MASK32))
        last_final = bool(self.experiments) and self.experiments[-1].final is not None
        for t in TYPES:
            if g.rb[t]:
                regs.append((f"BASE_{t.upper()}", self.base_of(t) % ROUND_MOD, MASK32))
            elif self.experiments:
                regs.append((f"BASE_{t.upper()}", self.experiments[-1].rounds % ROUND_MOD, MASK32))
        if self.experiments and not last_final:
            regs.append(("ROUND_NEXT", self.experiments[-1].rounds % ROUND_MOD, MASK32))
        elif not self.experiments:
            regs.append(("ROUND_NEXT", 0, MASK32))
        for name in ("CNT_ROUNDS", "CNT_ROUND_LENGTH", "CNT_NO_FINAL", "CNT_WINDOWS", "CNT_COMMITS",
                     "CNT_LOST", "CNT_TIMEOUT", "CNT_NO_FIRST"):
            regs.append((name, self.counters[name], MASK32))
        status = (1 << STATUS_BITS["IDLE"]) | (self.rounds_in_ring() << STATUS_ROUNDS_LSB)
        if self.enabled:
            status |= 1 << STATUS_BITS["ENABLED"]
        status_mask = ((1 << STATUS_BITS["ENABLED"]) | (1 << STATUS_BITS["CHECKING"]) | (1 << STATUS_BITS["IDLE"])
                       | (1 << STATUS_BITS["DRAINING"]) | (1 << STATUS_BITS["X_IN_FLIGHT"])
                       | (1 << STATUS_BITS["Z_IN_FLIGHT"]) | (0x3F << STATUS_ROUNDS_LSB))
        regs.append(("STATUS", status, status_mask))
        return regs

    def settled_registers(self):
        """final_registers plus what the experiment rule fixes once the traffic has settled:
        EXPERIMENT_OPEN, FINAL_SEEN and ROUND_NEXT."""
        regs = [r for r in self.final_registers() if r[0] not in ("STATUS", "ROUND_NEXT")]
        name, status, mask = [r for r in self.final_registers() if r[0] == "STATUS"][0]
        last = self.experiments[-1] if self.experiments else None
        final_seen = last is not None and last.final is not None and not self.open
        status |= int(self.open) << STATUS_BITS["EXPERIMENT_OPEN"] | int(final_seen) << STATUS_BITS["FINAL_SEEN"]
        mask |= 1 << STATUS_BITS["EXPERIMENT_OPEN"] | 1 << STATUS_BITS["FINAL_SEEN"]
        regs.append((name, status, mask))
        rounds = last.rounds % ROUND_MOD if self.open else 0
        regs.append(("ROUND_NEXT", rounds, MASK32))
        return regs


def syndrome_expect(front):
    return {t: [{"beats": w.beats, "slot": w.slot} for w in front.windows[t]] for t in TYPES}


def commit_expect(front):
    return {t: [{"frame": w.frame, "status": w.status(), "status_mask": w.status_mask} for w in front.windows[t]]
            for t in TYPES}
