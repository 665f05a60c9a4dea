"""Round codes, phenomenological window codes and commit tables for the front-end tests.

A window code of W rounds has one detector block row per check block row and round, and two
kinds of column: the data errors of each round (the round code's columns, acting on that round's
detectors) and the measurement errors of each round (an identity on that round's detectors and
on the next round's). Every column of a round gets its own lane twist, so the commit table
exercises the rotation: a column lane l of a data block of round t is qubit lane l - twist.
"""

import itertools
from dataclasses import dataclass, field

import numpy as np

from dv.model import codes as base
from dv.model.codes import GF2, BaseCode, CssCode, gf2_mul, gf2_rank

from .frontend import KIND_BOUNDARY, KIND_FRAME, Entry


def toric_pair(z=7, p=1, q=3):
    """Toric code on a twisted torus, HX = [1 + x y^p | 1 + x y^q] over Z_2 x Z_z.

    Two block rows and four block columns per round, every block a single shifted identity.
    """
    hx, hz = base.two_block(2, z, [(0, 0), (1, p)], [(0, 0), (1, q)])
    return CssCode(f"toric_2x{z}", hx, hz).analyse(logicals=True)


def min_logical_weight(h_stab_other, logicals, limit=5):
    """Least weight of an error with zero syndrome under h_stab_other that flips a logical."""
    n = h_stab_other.shape[1]
    for weight in range(1, limit + 1):
        for support in itertools.combinations(range(n), weight):
            v = np.zeros(n, dtype=np.uint8)
            v[list(support)] = 1
            if gf2_mul(h_stab_other, v[:, None]).any():
                continue
            if gf2_mul(logicals, v[:, None]).any():
                return weight
    return None


def random_round_code(rb, nb, z, rng, max_weight=3):
    """A round code of rb block rows and nb block columns with random shifted identities."""
    blocks = []
    for c in range(nb):
        rows = rng.choice(rb, size=int(rng.integers(1, min(rb, max_weight) + 1)), replace=False)
        blocks += [(int(r), c, int(rng.integers(z))) for r in rows]
    for r in range(rb):
        if not any(b[0] == r for b in blocks):
            blocks.append((r, int(rng.integers(nb)), int(rng.integers(z))))
            blocks = list({(b[0], b[1]): b for b in blocks}.values())
    return BaseCode(z, rb, nb, blocks)


@dataclass
class WindowCode:
    """The detector error model of W rounds of one check type."""

    round_code: BaseCode
    w: int
    c: int
    data_twist: list = None
    meas_twist: list = None
    code: BaseCode = field(init=False, default=None)

    def __post_init__(self):
        h = self.round_code
        z = h.z
        if self.data_twist is None:
            self.data_twist = [0] * self.w
        if self.meas_twist is None:
            self.meas_twist = [0] * self.w
        blocks = []
        for t in range(self.w):
            for r, c, s in h.blocks:
                blocks.append((t * self.rb + r, self.data_col(t, c), (s + self.data_twist[t]) % z))
        for t in range(self.w):
            for j in range(self.rb):
                col = self.meas_col(t, j)
                blocks.append((t * self.rb + j, col, self.meas_twist[t] % z))
                if t + 1 < self.w:
                    blocks.append(((t + 1) * self.rb + j, col, self.meas_twist[t] % z))
        self.code = BaseCode(z, self.w * self.rb, self.w * (self.nb + self.rb), blocks)

    @property
    def rb(self):
        return self.round_code.mb

    @property
    def nb(self):
        return self.round_code.nb

    @property
    def z(self):
        return self.round_code.z

    def data_col(self, t, c):
        return t * self.nb + c

    def meas_col(self, t, j):
        return self.w * self.nb + t * self.rb + j

    def commit_table(self):
        """Frame entries of the committed data columns, boundary entries of round C - 1."""
        table = []
        for t in range(self.c):
            for c in range(self.nb):
                table.append(Entry(self.data_col(t, c), t, self.data_twist[t] % self.z, KIND_FRAME, c))
        for j in range(self.rb):
            table.append(Entry(self.meas_col(self.c - 1, j), self.c - 1, self.meas_twist[self.c - 1] % self.z,
                               KIND_BOUNDARY, self.c * self.rb + j))
        return table

    def columns(self, data, meas):
        """Correction column words of an error: data[t] over nb*Z qubits, meas[t] over rb*Z checks."""
        z = self.z
        words = [0] * 24
        lanes = np.arange(z)
        for t in range(min(self.w, len(data))):
            for c in range(self.nb):
                bits = np.asarray(data[t][c * z:(c + 1) * z])
                col = bits[(lanes - self.data_twist[t]) % z]
                words[self.data_col(t, c)] = int(sum(int(b) << i for i, b in enumerate(col)))
        for t in range(min(self.w, len(meas))):
            for j in range(self.rb):
                bits = np.asarray(meas[t][j * z:(j + 1) * z])
                col = bits[(lanes - self.meas_twist[t]) % z]
                words[self.meas_col(t, j)] = int(sum(int(b) << i for i, b in enumerate(col)))
        return words

    def vector(self, words):
        z = self.z
        out = np.zeros(self.code.n, dtype=np.uint8)
        for c in range(self.code.nb):
            for i in range(z):
                out[c * z + i] = (words[c] >> i) & 1
        return out

    def syndrome_rows(self, words):
        """Detector rows (12 words) that a correction of these column words explains."""
        syn = gf2_mul(self.code.matrix(), self.vector(words)[:, None])[:, 0]
        z = self.z
        return [int(sum(int(syn[r * z + i]) << i for i in range(z))) if r < self.code.mb else 0
                for r in range(12)]

    def check(self):
        """Decoder limits and GF(2) facts of the window code."""
        code = self.code
        code.validate()
        assert code.mb * 1 <= 12 and code.nb <= 24 and len(code.blocks) <= 96
        h = code.matrix()
        rank = gf2_rank(h)
        # every round's measurement columns are independent of each other, so the rank is at
        # least the measurement column count of all but the last round
        assert rank >= (self.w - 1) * self.rb * self.z
        assert rank == int(np.linalg.matrix_rank(GF2(h)))
        return rank


def css_window_codes(css, w, c, rng=None):
    """Window codes of both types of a CSS pair, with random lane twists when rng is given."""
    out = {}
    for t, h in (("x", css.hx), ("z", css.hz)):
        z = h.z
        dt = [int(rng.integers(z)) for _ in range(w)] if rng is not None else None
        mt = [int(rng.integers(z)) for _ in range(w)] if rng is not None else None
        out[t] = WindowCode(h, w, c, dt, mt)
    return out
