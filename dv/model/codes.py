"""Quasi-cyclic codes for the test suite, built over GF(2) with galois."""

import copy
import functools
from dataclasses import dataclass, field

import galois
import numpy as np

GF2 = galois.GF(2)

MAX_Z = 64
MAX_MB = 12
MAX_NB = 24
MAX_BLOCKS = 96
MAX_COL_WEIGHT = 6


@dataclass
class BaseCode:
    """Base matrix of shifted identities: block (r, c, s) joins check r*Z+i to qubit c*Z+(i+s)%Z."""

    z: int
    mb: int
    nb: int
    blocks: list
    checked: bool = True

    def __post_init__(self):
        self.blocks = [(int(r), int(c), int(s) % self.z) for r, c, s in self.blocks]
        if self.checked:
            self.validate()

    def validate(self):
        assert 1 <= self.z <= MAX_Z and 1 <= self.mb <= MAX_MB and 1 <= self.nb <= MAX_NB
        assert 1 <= len(self.blocks) <= MAX_BLOCKS
        cells = {(r, c) for r, c, _ in self.blocks}
        assert len(cells) == len(self.blocks), "two blocks share a position"
        for r, c, _ in self.blocks:
            assert r < self.mb and c < self.nb
        for c in range(self.nb):
            assert self.col_weight(c) <= MAX_COL_WEIGHT

    def col_weight(self, c):
        return sum(1 for _, cc, _ in self.blocks if cc == c)

    def row_weight(self, r):
        return sum(1 for rr, _, _ in self.blocks if rr == r)

    @property
    def n(self):
        return self.nb * self.z

    @property
    def m(self):
        return self.mb * self.z

    def matrix(self):
        h = np.zeros((self.m, self.n), dtype=np.uint8)
        lanes = np.arange(self.z)
        for r, c, s in self.blocks:
            h[r * self.z + lanes, c * self.z + (lanes + s) % self.z] = 1
        return h


def gf2_rank(h):
    return int(np.linalg.matrix_rank(GF2(h)))


def gf2_mul(a, b):
    return (a.astype(np.int64) @ b.astype(np.int64) % 2).astype(np.uint8)


def logical_basis(h_commuting, h_stab):
    """Basis of ker(h_commuting) modulo rowspace(h_stab)."""
    kernel = np.asarray(GF2(h_commuting).null_space(), dtype=np.uint8)
    reduced = np.asarray(GF2(h_stab).row_reduce(), dtype=np.uint8)
    reduced = reduced[reduced.any(axis=1)]
    for row in reduced:
        pivot = int(np.argmax(row))
        hit = kernel[:, pivot].astype(bool)
        kernel[hit] ^= row
    basis = np.asarray(GF2(kernel).row_reduce(), dtype=np.uint8)
    return basis[basis.any(axis=1)]


@dataclass
class CssCode:
    """A CSS pair. HX is loaded into slot 0 (X syndromes), HZ into slot 1 (Z syndromes)."""

    name: str
    hx: BaseCode
    hz: BaseCode
    k: int = field(init=False, default=-1)
    lx: np.ndarray = field(init=False, default=None, repr=False)
    lz: np.ndarray = field(init=False, default=None, repr=False)

    def analyse(self, logicals=True):
        mx = self.hx.matrix()
        mz = self.hz.matrix()
        assert mx.shape[1] == mz.shape[1]
        assert not gf2_mul(mx, mz.T).any(), f"{self.name}: HX HZ^T != 0"
        self.rank_x = gf2_rank(mx)
        self.rank_z = gf2_rank(mz)
        self.k = mx.shape[1] - self.rank_x - self.rank_z
        if logicals:
            self.lx = logical_basis(mz, mx)
            self.lz = logical_basis(mx, mz)
            assert self.lx.shape[0] == self.k and self.lz.shape[0] == self.k
            pairing = gf2_mul(self.lx, self.lz.T)
            assert np.linalg.matrix_rank(GF2(pairing)) == self.k
        return self


def two_block(m, z, a_terms, b_terms):
    """Two-block group-algebra code over Z_m x Z_z: HX = [A | B], HZ = [B^T | A^T].

    a_terms and b_terms are (x exponent, y exponent) pairs with distinct x exponents, so every
    block of A and B is a single shifted identity.
    """
    assert len({i for i, _ in a_terms}) == len(a_terms)
    assert len({i for i, _ in b_terms}) == len(b_terms)
    hx, hz = [], []
    for u in range(m):
        for i, j in a_terms:
            hx.append((u, (u + i) % m, j % z))
        for i, j in b_terms:
            hx.append((u, m + (u + i) % m, j % z))
    for r in range(m):
        for i, j in b_terms:
            hz.append((r, (r - i) % m, (-j) % z))
        for i, j in a_terms:
            hz.append((r, m + (r - i) % m, (-j) % z))
    return BaseCode(z, m, 2 * m, hx), BaseCode(z, m, 2 * m, hz)


def lifted_product(z, a_entries, a_shape, b_entries, b_shape):
    """Lifted product LP(A, B) over F2[x]/(x^z - 1) with monomial entries (row, col, shift).

    HX = [A (x) I_mb | I_ma (x) B] and HZ = [I_na (x) B* | A* (x) I_nb], where * is the
    conjugate transpose.
    """
    ma, na = a_shape
    mb, nb = b_shape
    hx, hz = [], []
    for i, j, s in a_entries:
        for k in range(mb):
            hx.append((i * mb + k, j * mb + k, s))
    for i in range(ma):
        for k, l, s in b_entries:
            hx.append((i * mb + k, na * mb + i * nb + l, s))
    for j in range(na):
        for k, l, s in b_entries:
            hz.append((j * nb + l, j * mb + k, -s))
    for i, j, s in a_entries:
        for l in range(nb):
            hz.append((j * nb + l, na * mb + i * nb + l, -s))
    ncols = na * mb + ma * nb
    return BaseCode(z, ma * mb, ncols, hx), BaseCode(z, na * nb, ncols, hz)


def maximum_code():
    hx, hz = two_block(12, 64, [(10, 12), (6, 48), (5, 59), (9, 15)],
                       [(4, 37), (0, 36), (1, 3), (11, 24)])
    return CssCode("gb_max", hx, hz)


def gb_small():
    hx, hz = two_block(6, 32, [(0, 0), (1, 5), (3, 17), (4, 2)], [(0, 9), (2, 0), (5, 26), (3, 13)])
    return CssCode("gb_small", hx, hz)


def gb_z63():
    hx, hz = two_block(4, 63, [(0, 0), (3, 26)], [(1, 0), (2, 46)])
    return CssCode("gb_z63", hx, hz)


def gb_three_beat():
    hx, hz = two_block(4, 8, [(0, 0), (1, 3), (2, 5), (3, 1)], [(0, 1), (2, 0)])
    return CssCode("gb_three_beat", hx, hz)


def gb_z2():
    """gb_three_beat's blocks at Z = 2, for builds of two lanes."""
    hx, hz = two_block(4, 2, [(0, 0), (1, 1), (2, 1), (3, 1)], [(0, 1), (2, 0)])
    return CssCode("gb_z2", hx, hz)


def lp_z17():
    a = [(0, 0, 0), (0, 1, 0), (0, 2, 0), (1, 0, 0), (1, 1, 3), (1, 2, 11)]
    b = [(0, 0, 0), (0, 1, 5), (0, 2, 0), (1, 0, 7), (1, 1, 0), (1, 2, 2)]
    hx, hz = lifted_product(17, a, (2, 3), b, (2, 3))
    return CssCode("lp_z17", hx, hz)


def one_row_code():
    return BaseCode(16, 1, 8, [(0, c, s) for c, s in enumerate([0, 3, 7, 1, 12, 9, 5, 14])])


def irregular_code(seed=8):
    """Rows of weights 24, 24, 24, 8 and eight rows of two, every column of weight four."""
    rng = np.random.default_rng(seed)
    blocks = []
    for r in range(3):
        blocks += [(r, c, int(rng.integers(64))) for c in range(24)]
    blocks += [(3, c, int(rng.integers(64))) for c in range(8)]
    for k in range(8):
        blocks += [(4 + k, 8 + 2 * k, int(rng.integers(64))), (4 + k, 9 + 2 * k, int(rng.integers(64)))]
    return BaseCode(64, 12, 24, blocks)


def empty_column_pair(column=2):
    """Two codes on the same six block columns, the second without blocks in one column."""
    full = gb_small().hx
    full = BaseCode(16, 6, 12, [(r, c, s % 16) for r, c, s in full.blocks])
    hollow = BaseCode(16, 6, 12, [b for b in full.blocks if b[1] != column])
    return full, hollow


CSS_CODES = {
    "gb_max": maximum_code,
    "gb_small": gb_small,
    "gb_z63": gb_z63,
    "gb_three_beat": gb_three_beat,
    "gb_z2": gb_z2,
    "lp_z17": lp_z17,
}

BASE_CODES = {
    "one_row": one_row_code,
    "irregular": irregular_code,
    "empty_col_full": lambda: empty_column_pair()[0],
    "empty_col_hollow": lambda: empty_column_pair()[1],
}


@functools.lru_cache(maxsize=None)
def _analysed(name, logicals):
    return CSS_CODES[name]().analyse(logicals=logicals)


def get_code(name, logicals=False):
    """Return (slot 0 matrix, slot 1 matrix, CssCode or None) for a code name."""
    if name in CSS_CODES:
        # The rank analysis of gb_max takes seconds, and case generation asks for a code once per
        # table. Every caller gets its own copy, so a change to one cannot reach the next caller.
        css = copy.deepcopy(_analysed(name, logicals))
        return css.hx, css.hz, css
    base = BASE_CODES[name]()
    return base, base, None
