"""Table images: column map, ordering, priors, strengths, CRC, and the loader's checks."""

import math
import zlib
from dataclasses import dataclass

import numpy as np

from .codes import BaseCode

MAGIC = 0xCB50
IMAGE_BEATS = 989
BANKS = 8
WORDS = 3
BEAT_ENTRIES = 8
MAX_BEATS = 12
LEGS = 8
QUBITS = 1536
PAD = None

# loader codes
OK = 0
FRAME = 1
RANGE = 3
COLMAP = 4
DUPLICATE = 5
COUNT = 6
COL_WEIGHT = 7
ORDER_ROWS = 8
ORDER_BANK = 9
CRC = 10
LOADING = 14
EMPTY = 15

MASK64 = (1 << 64) - 1


@dataclass
class Table:
    code: BaseCode
    colmap: list  # (bank, word) per block column
    ordering: list  # beats, each a list of up to 8 entries (r, c, s) or PAD
    priors: np.ndarray  # int, 1536, qubit 64c + j
    strengths: np.ndarray  # int, 8 x 1536
    slot: int = 0

    @property
    def beats(self):
        return len(self.ordering)

    def bank_of(self, c):
        return self.colmap[c][0]

    def beat_cost(self, beat):
        counts = np.zeros(BANKS, dtype=int)
        for entry in beat:
            if entry is not PAD:
                counts[self.bank_of(entry[1])] += 1
        return 2 if counts.max() >= 2 else 1

    def conflict_beats(self):
        return sum(self.beat_cost(b) == 2 for b in self.ordering)

    def prior_matrix(self):
        """Priors as an (NB*Z) vector in qubit order c*Z + j."""
        z, nb = self.code.z, self.code.nb
        return self.priors.reshape(24, 64)[:nb, :z].reshape(-1).copy()

    def strength_matrix(self):
        z, nb = self.code.z, self.code.nb
        return self.strengths.reshape(LEGS, 24, 64)[:, :nb, :z].reshape(LEGS, -1).copy()


# column map and ordering

def row_bank_clashes(code, colmap):
    banks = np.array([colmap[c][0] for c in range(code.nb)])
    clashes = 0
    for r in range(code.mb):
        row_banks = banks[[c for rr, c, _ in code.blocks if rr == r]]
        clashes += len(row_banks) - len(set(row_banks.tolist()))
    return clashes


def _balanced_map(order):
    colmap = [None] * len(order)
    for position, c in enumerate(order):
        colmap[c] = (position % BANKS, position // BANKS)
    return colmap


def spread_column_map(code, seed=0, iterations=1500, restarts=6):
    """Column map that spreads the columns of every block row over distinct banks."""
    rng = np.random.default_rng(seed)
    nb = code.nb
    best_map, best_score = None, None
    for _ in range(restarts):
        colmap = _balanced_map(list(rng.permutation(nb)))
        score = row_bank_clashes(code, colmap)
        for step in range(iterations):
            if score == 0:
                break
            a, b = rng.choice(nb, 2, replace=False)
            trial = list(colmap)
            trial[a], trial[b] = trial[b], trial[a]
            trial_score = row_bank_clashes(code, trial)
            if trial_score <= score or rng.random() < 0.02:
                colmap, score = trial, trial_score
        if best_score is None or score < best_score:
            best_map, best_score = colmap, score
        if best_score == 0:
            break
    return best_map


def greedy_ordering(code, colmap, prefer_conflict=False):
    """Lightest remaining row first, its beat filled with a piece of the heaviest remaining row."""
    remaining = {r: [b for b in code.blocks if b[0] == r] for r in range(code.mb)}
    remaining = {r: v for r, v in remaining.items() if v}
    beats = []
    while remaining:
        counts = np.zeros(BANKS, dtype=int)
        beat = []

        def take(row, room):
            taken = []
            blocks = remaining[row]
            passes = (1, 0) if prefer_conflict else (0, 1)
            for wanted in passes:
                for blk in list(blocks):
                    if len(taken) >= room:
                        break
                    bank = colmap[blk[1]][0]
                    if counts[bank] == wanted and blk not in taken:
                        taken.append(blk)
                        counts[bank] += 1
            for blk in taken:
                blocks.remove(blk)
            if not blocks:
                del remaining[row]
            return taken

        light = min(remaining, key=lambda r: (len(remaining[r]), r))
        beat += take(light, BEAT_ENTRIES)
        others = [r for r in remaining if r != light]
        if others and len(beat) < BEAT_ENTRIES:
            heavy = max(others, key=lambda r: (len(remaining[r]), -r))
            beat += take(heavy, BEAT_ENTRIES - len(beat))
        if not beat:
            raise ValueError("ordering cannot place a block")
        beats.append(beat)
    if len(beats) > MAX_BEATS:
        raise ValueError(f"ordering needs {len(beats)} beats")
    return beats


class _LayoutSearch:
    """Annealing over the column map and the beat of every block.

    The cost counts bank conflicts (a second block of a bank in a beat) and, weighted heavily,
    rows beyond two in a beat. Beats never hold more than eight blocks and no bank more than two.
    """

    ROW_PENALTY = 4

    def __init__(self, code, beats, rng):
        self.code = code
        self.rng = rng
        self.blocks = list(code.blocks)
        self.nbeats = beats
        self.position = [int(p) for p in rng.permutation(BANKS * WORDS)[:code.nb]]
        self.col_blocks = [[] for _ in range(code.nb)]
        for k, (_, c, _) in enumerate(self.blocks):
            self.col_blocks[c].append(k)
        self.beat_of = [0] * len(self.blocks)
        self.size = [0] * beats
        self.bank_count = [[0] * BANKS for _ in range(beats)]
        self.row_count = [dict() for _ in range(beats)]
        self.cost = 0
        # deal rows out in pieces so the start is close to legal
        order = sorted(range(len(self.blocks)), key=lambda k: (self.blocks[k][0], rng.random()))
        for n, k in enumerate(order):
            self._add(k, n % beats if len(self.blocks) > beats * BEAT_ENTRIES else n // BEAT_ENTRIES)

    def bank(self, c):
        return self.position[c] % BANKS

    def _beat_cost_delta_add(self, j, bank, row):
        delta = 1 if self.bank_count[j][bank] >= 1 else 0
        rows = self.row_count[j]
        if row not in rows and len(rows) >= 2:
            delta += self.ROW_PENALTY
        return delta

    def _add(self, k, j):
        r, c, _ = self.blocks[k]
        self.cost += self._beat_cost_delta_add(j, self.bank(c), r)
        self.bank_count[j][self.bank(c)] += 1
        self.row_count[j][r] = self.row_count[j].get(r, 0) + 1
        self.size[j] += 1
        self.beat_of[k] = j

    def _remove(self, k):
        r, c, _ = self.blocks[k]
        j = self.beat_of[k]
        self.bank_count[j][self.bank(c)] -= 1
        rows = self.row_count[j]
        rows[r] -= 1
        if rows[r] == 0:
            del rows[r]
        self.size[j] -= 1
        self.cost -= self._beat_cost_delta_add(j, self.bank(c), r)

    def _move_block(self, k, j):
        old = self.beat_of[k]
        self._remove(k)
        self._add(k, j)
        return old

    def _swap_columns(self, a, b):
        moved = self.col_blocks[a] + self.col_blocks[b]
        for k in moved:
            self._remove(k)
        self.position[a], self.position[b] = self.position[b], self.position[a]
        for k in moved:
            self._add(k, self.beat_of[k])

    def _legal_banks(self):
        return all(max(counts) <= 2 for counts in self.bank_count)

    def run(self, steps, temperature=1.5, cooling=0.99995):
        rng = self.rng
        nblocks = len(self.blocks)
        nb = self.code.nb
        slots = BANKS * WORDS
        t = temperature
        for _ in range(steps):
            if self.cost == 0:
                return True
            before = self.cost
            kind = rng.random()
            if kind < 0.2:
                a = int(rng.integers(nb))
                target = int(rng.integers(slots))
                b = self.position.index(target) if target in self.position else None
                if b is None:
                    old = self.position[a]
                    moved = self.col_blocks[a]
                    for k in moved:
                        self._remove(k)
                    self.position[a] = target
                    for k in moved:
                        self._add(k, self.beat_of[k])
                    undo = ("place", a, old)
                else:
                    if a == b:
                        continue
                    self._swap_columns(a, b)
                    undo = ("swap", a, b)
            elif kind < 0.5:
                k = int(rng.integers(nblocks))
                j = int(rng.integers(self.nbeats))
                if j == self.beat_of[k] or self.size[j] >= BEAT_ENTRIES:
                    continue
                undo = ("move", k, self._move_block(k, j))
            else:
                k, m = (int(x) for x in rng.integers(nblocks, size=2))
                jk, jm = self.beat_of[k], self.beat_of[m]
                if jk == jm:
                    continue
                self._move_block(k, jm)
                self._move_block(m, jk)
                undo = ("pair", k, m)
            delta = self.cost - before
            if delta > 0 and rng.random() >= math.exp(-delta / max(t, 1e-3)):
                self._undo(undo)
            t *= cooling
        return self.cost == 0

    def _undo(self, undo):
        kind, a, b = undo
        if kind == "place":
            moved = self.col_blocks[a]
            for k in moved:
                self._remove(k)
            self.position[a] = b
            for k in moved:
                self._add(k, self.beat_of[k])
        elif kind == "swap":
            self._swap_columns(a, b)
        elif kind == "move":
            self._move_block(a, b)
        else:
            ja, jb = self.beat_of[a], self.beat_of[b]
            self._move_block(a, jb)
            self._move_block(b, ja)

    def layout(self):
        colmap = [(p % BANKS, p // BANKS) for p in self.position]
        ordering = [[] for _ in range(self.nbeats)]
        for k, j in enumerate(self.beat_of):
            ordering[j].append(self.blocks[k])
        # the second block of a bank issues in the second cycle, so sort by row only
        ordering = [sorted(beat) for beat in ordering if beat]
        return colmap, ordering


def _paired_layout(code, rng, pairings=40, steps=20000):
    """Conflict-free layout for codes whose block rows all hold eight blocks.

    Rows are paired and each pair fills two beats. That works exactly when every bank appears
    twice among the sixteen blocks of the pair, and the two blocks of a bank then go to
    different beats. We anneal the column map against that count for a few pairings.
    """
    rows = [[b for b in code.blocks if b[0] == r] for r in range(code.mb)]
    if code.mb % 2 or any(len(r) != BEAT_ENTRIES for r in rows):
        return None
    half = code.mb // 2
    candidates = [[(r, r + half) for r in range(half)], [(2 * r, 2 * r + 1) for r in range(half)]]
    for _ in range(pairings):
        order = [int(r) for r in rng.permutation(code.mb)]
        candidates.append([(order[2 * k], order[2 * k + 1]) for k in range(half)])
    for pairs in candidates:
        columns = [[b[1] for b in rows[a] + rows[b]] for a, b in pairs]
        position = [int(p) for p in rng.permutation(BANKS * WORDS)[:code.nb]]

        def cost():
            total = 0
            for cols in columns:
                counts = [0] * BANKS
                for c in cols:
                    counts[position[c] % BANKS] += 1
                total += sum(abs(n - 2) for n in counts)
            return total

        current = cost()
        t = 2.0
        for _ in range(steps):
            if current == 0:
                break
            a = int(rng.integers(code.nb))
            target = int(rng.integers(BANKS * WORDS))
            b = position.index(target) if target in position else None
            old = position[a]
            if b is None:
                position[a] = target
            else:
                position[a], position[b] = position[b], position[a]
            trial = cost()
            if trial > current and rng.random() >= math.exp((current - trial) / t):
                if b is None:
                    position[a] = old
                else:
                    position[a], position[b] = position[b], position[a]
            else:
                current = trial
            t = max(0.05, t * 0.9995)
        if current:
            continue
        colmap = [(p % BANKS, p // BANKS) for p in position]
        ordering = []
        for a, b in pairs:
            first, second, seen = [], [], set()
            for blk in rows[a] + rows[b]:
                bank = colmap[blk[1]][0]
                (second if bank in seen else first).append(blk)
                seen.add(bank)
            ordering += [sorted(first), sorted(second)]
        return colmap, ordering
    return None


def conflict_free_layout(code, seed=0, restarts=2, steps=100000, extra_beats=2):
    """Column map and ordering with no bank conflict, or None when the search finds none.

    Every beat then holds at most one block per bank. We try the greedy ordering on a spread
    column map, then paired rows, then annealing from the fewest beats up.
    """
    rng = np.random.default_rng(seed)
    colmap = spread_column_map(code, seed)
    try:
        ordering = greedy_ordering(code, colmap)
    except ValueError:
        ordering = None
    if ordering is not None:
        probe = Table(code, colmap, ordering, np.zeros(QUBITS, int), np.zeros((LEGS, QUBITS), int))
        if probe.conflict_beats() == 0 and check_ordering(probe) == OK:
            return _checked_free(code, colmap, ordering)
    paired = _paired_layout(code, rng)
    if paired is not None:
        return _checked_free(code, *paired)
    fewest = max(1, -(-len(code.blocks) // BEAT_ENTRIES))
    for beats in range(fewest, min(MAX_BEATS, fewest + extra_beats) + 1):
        for _ in range(restarts):
            search = _LayoutSearch(code, beats, rng)
            if search.run(steps):
                return _checked_free(code, *search.layout())
    return None


def _checked_free(code, colmap, ordering):
    probe = Table(code, colmap, ordering, np.zeros(QUBITS, int), np.zeros((LEGS, QUBITS), int))
    assert probe.conflict_beats() == 0 and check_ordering(probe) == OK
    assert sorted(b for beat in ordering for b in beat) == sorted(code.blocks)
    return colmap, ordering


def conflict_table_layout(code, seed=0, tries=3000):
    """Column map and ordering in which every beat holds a bank conflict."""
    rng = np.random.default_rng(seed)
    for _ in range(tries):
        colmap = _balanced_map(list(rng.permutation(code.nb)))
        try:
            ordering = greedy_ordering(code, colmap, prefer_conflict=True)
        except ValueError:
            continue
        probe = Table(code, colmap, ordering, np.zeros(QUBITS, int), np.zeros((LEGS, QUBITS), int))
        if probe.conflict_beats() == len(ordering) and check_ordering(probe) == OK:
            return colmap, ordering
    raise ValueError("no all-conflict layout found")


def check_ordering(table):
    for beat in table.ordering:
        real = [e for e in beat if e is not PAD]
        if len(beat) > BEAT_ENTRIES:
            return RANGE
        if len({e[0] for e in real}) > 2:
            return ORDER_ROWS
        banks = [table.bank_of(e[1]) for e in real]
        if any(banks.count(b) > 2 for b in banks):
            return ORDER_BANK
    return OK


def make_table(code, priors, strengths, slot=0, layout="spread", seed=0):
    if layout == "free":
        found = conflict_free_layout(code, seed)
        if found is None:
            raise ValueError("no conflict-free layout found")
        colmap, ordering = found
    elif layout == "spread":
        colmap = spread_column_map(code, seed)
        ordering = greedy_ordering(code, colmap)
    elif layout == "conflict":
        colmap, ordering = conflict_table_layout(code, seed)
    else:
        raise ValueError(layout)
    table = Table(code, colmap, ordering, np.asarray(priors, int), np.asarray(strengths, int), slot)
    assert check_ordering(table) == OK
    return table


# image

def entry_word(entry):
    if entry is PAD:
        return 1 << 15
    r, c, s = entry
    return (s & 0x3F) | ((c & 0x1F) << 6) | ((r & 0xF) << 11)


def header_word(slot, z, mb, nb, nnz, beats):
    return (MAGIC | (slot & 1) << 16 | (z & 0x7F) << 17 | (mb & 0xF) << 24 | (nb & 0x1F) << 28
            | (nnz & 0x7F) << 33 | (beats & 0xF) << 40)


def image_crc(beats):
    data = b"".join(int(b & MASK64).to_bytes(8, "little") for b in beats[:IMAGE_BEATS - 1])
    return zlib.crc32(data)


def build_image(table):
    code = table.code
    beats = [0] * IMAGE_BEATS
    beats[0] = header_word(table.slot, code.z, code.mb, code.nb, len(code.blocks), table.beats)
    for c in range(code.nb):
        bank, word = table.colmap[c]
        beats[1 + c // 8] |= (bank | word << 3) << (8 * (c % 8))
    entries = [PAD] * 96
    for j, beat in enumerate(table.ordering):
        for k, entry in enumerate(beat):
            entries[8 * j + k] = entry
    for n, entry in enumerate(entries):
        beats[4 + n // 4] |= entry_word(entry) << (16 * (n % 4))
    for q in range(QUBITS):
        beats[28 + q // 8] |= (int(table.priors[q]) & 0xFF) << (8 * (q % 8))
    for leg in range(LEGS):
        for q in range(QUBITS):
            beats[220 + 96 * leg + q // 16] |= (int(table.strengths[leg, q]) & 0xF) << (4 * (q % 16))
    beats[988] = image_crc(beats)
    return beats


def seal(beats):
    """Recompute the trailer CRC of an edited image, keeping its upper trailer bits."""
    beats = list(beats)
    beats[988] = (beats[988] & ~0xFFFFFFFF & MASK64) | image_crc(beats)
    return beats


def write_image(path, beats):
    with open(path, "w") as f:
        for b in beats:
            f.write(f"{b & MASK64:016x}\n")


# loader checks

def _field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def check_image(beats):
    """Loader code of an image given as the list of beats sent, the last one with tlast."""
    if len(beats) != IMAGE_BEATS:
        return FRAME
    head = beats[0]
    if _field(head, 0, 16) != MAGIC:
        return FRAME
    failing = set()
    z = _field(head, 17, 7)
    mb = _field(head, 24, 4)
    nb = _field(head, 28, 5)
    nnz = _field(head, 33, 7)
    nbeats = _field(head, 40, 4)
    if not (1 <= z <= 64 and 1 <= mb <= 12 and 1 <= nb <= 24 and 1 <= nnz <= 96 and 1 <= nbeats <= 12):
        failing.add(RANGE)
    if _field(head, 44, 20) or _field(beats[988], 32, 32):
        failing.add(RANGE)
    colmap = []
    for c in range(24):
        byte = _field(beats[1 + c // 8], 8 * (c % 8), 8)
        colmap.append((byte & 7, (byte >> 3) & 3))
    for c in range(min(nb, 24)):
        if colmap[c][1] > 2:
            failing.add(RANGE)
    used = [colmap[c] for c in range(min(nb, 24))]
    if len(set(used)) != len(used):
        failing.add(COLMAP)
    entries = []
    for n in range(96):
        word = _field(beats[4 + n // 4], 16 * (n % 4), 16)
        if word >> 15:
            continue
        s, c, r = word & 0x3F, (word >> 6) & 0x1F, (word >> 11) & 0xF
        if r >= mb or c >= nb or s >= z or n // 8 >= nbeats:
            failing.add(RANGE)
        entries.append((n // 8, r, c, s))
    cells = [(r, c) for _, r, c, _ in entries]
    if len(set(cells)) != len(cells):
        failing.add(DUPLICATE)
    if len(entries) != nnz:
        failing.add(COUNT)
    for c in range(32):
        if sum(1 for _, _, cc, _ in entries if cc == c) > 6:
            failing.add(COL_WEIGHT)
    for j in range(16):
        in_beat = [(r, c) for b, r, c, _ in entries if b == j]
        if len({r for r, _ in in_beat}) > 2:
            failing.add(ORDER_ROWS)
        banks = [colmap[c][0] for _, c in in_beat if c < 24]
        if any(banks.count(b) > 2 for b in set(banks)):
            failing.add(ORDER_BANK)
    if _field(beats[988], 0, 32) != image_crc(beats):
        failing.add(CRC)
    return min(failing) if failing else OK


def failing_images(table):
    """One image per loader check, each failing that check and, except CRC, carrying a good CRC."""
    good = build_image(table)
    code = table.code
    images = {}

    short = list(good[:IMAGE_BEATS - 1])
    images["frame_short"] = (short, FRAME)
    images["frame_long"] = (list(good) + [0], FRAME)
    bad_magic = list(good)
    bad_magic[0] ^= 0x0001
    images["frame_magic"] = (seal(bad_magic), FRAME)

    zero_z = list(good)
    zero_z[0] &= ~(0x7F << 17)
    images["range_z"] = (seal(zero_z), RANGE)
    reserved = list(good)
    reserved[0] |= 1 << 63
    images["range_reserved"] = (seal(reserved), RANGE)
    trailer = list(good)
    trailer[988] |= 1 << 40
    images["range_trailer"] = (trailer, RANGE)
    word = list(good)
    word[1] |= 3 << 3
    images["range_word"] = (seal(word), RANGE)

    colmap = list(good)
    byte0 = good[1] & 0xFF
    colmap[1] = (good[1] & ~0xFF00) | (byte0 << 8)
    images["colmap"] = (seal(colmap), COLMAP)

    # repeat the first entry in a free entry, opening one more beat when every used beat is full
    n_slot, beats_used = _free_entry(table)
    first = table.ordering[0][0]
    dup = _with_entry(good, n_slot, entry_word(first))
    dup[0] = (dup[0] & ~(0x7F << 33)) | ((len(code.blocks) + 1) << 33)
    dup[0] = (dup[0] & ~(0xF << 40)) | (beats_used << 40)
    images["duplicate"] = (seal(dup), DUPLICATE)

    count = list(good)
    count[0] = (count[0] & ~(0x7F << 33)) | ((len(code.blocks) - 1) << 33)
    images["count"] = (seal(count), COUNT)

    crc = list(good)
    crc[988] ^= 0x1
    images["crc"] = (crc, CRC)
    for name, (beats, expect) in images.items():
        got = check_image(beats)
        assert got == expect, f"{name}: {got} != {expect}"
    return images


def _free_entry(table):
    for j, beat in enumerate(table.ordering):
        if len(beat) < BEAT_ENTRIES:
            return 8 * j + len(beat), table.beats
    if table.beats >= MAX_BEATS:
        raise ValueError("ordering has no free entry")
    return 8 * table.beats, table.beats + 1


def _with_entry(beats, n, word):
    beats = list(beats)
    beats[4 + n // 4] = (beats[4 + n // 4] & ~(0xFFFF << (16 * (n % 4)))) | (word << (16 * (n % 4)))
    return beats


def order_failure_images():
    """Hand-built images for RANGE (entry beyond BEATS), COL_WEIGHT, ORDER_ROWS and ORDER_BANK."""
    zeros = np.zeros(QUBITS, int)
    strengths = np.full((LEGS, QUBITS), 4)
    images = {}
    colmap = [(c % 8, c // 8) for c in range(8)]

    code = BaseCode(8, 4, 8, [(r, r, 0) for r in range(4)])
    table = Table(code, colmap, [[code.blocks[0], code.blocks[1], code.blocks[2]], [code.blocks[3]]],
                  zeros, strengths)
    images["order_rows"] = (build_image(table), ORDER_ROWS)

    code = BaseCode(8, 1, 8, [(0, c, c) for c in range(3)])
    bank_map = [(0, 0), (0, 1), (0, 2)] + [(k, 0) for k in range(1, 6)]
    table = Table(code, bank_map, [list(code.blocks)], zeros, strengths)
    images["order_bank"] = (build_image(table), ORDER_BANK)

    blocks = [(r, 0, r) for r in range(7)]
    code = BaseCode(8, 7, 8, blocks, checked=False)
    ordering = [[blocks[2 * k], blocks[2 * k + 1]] for k in range(3)] + [[blocks[6]]]
    table = Table(code, colmap, ordering, zeros, strengths)
    images["col_weight"] = (build_image(table), COL_WEIGHT)

    code = BaseCode(8, 2, 8, [(0, 0, 0), (1, 1, 0)])
    table = Table(code, colmap, [[code.blocks[0]], [code.blocks[1]]], zeros, strengths)
    beats = build_image(table)
    beats[0] = (beats[0] & ~(0xF << 40)) | (1 << 40)
    images["range_beats"] = (seal(beats), RANGE)
    for name, (beats, expect) in images.items():
        got = check_image(beats)
        assert got == expect, f"{name}: {got} != {expect}"
    return images
