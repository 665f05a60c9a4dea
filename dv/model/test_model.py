"""Tests of the reference model itself."""

import zlib

import numpy as np
import pytest

from . import cbp_model as cm
from . import codes, tables
from .float_model import FloatCore


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def table_for(name, slot=0, layout="spread", seed=3, prior=9, g0=5):
    m0, m1, _ = codes.get_code(name)
    code = m1 if slot else m0
    rng = np.random.default_rng(seed)
    strengths = rng.integers(0, 16, (tables.LEGS, tables.QUBITS))
    strengths[0] = g0
    return tables.make_table(code, np.full(tables.QUBITS, prior), strengths, slot, layout, seed)


@pytest.fixture(scope="module")
def small_table():
    return table_for("gb_small")


@pytest.fixture(scope="module")
def conflict_max():
    return table_for("gb_max", layout="conflict")


def test_crc_matches_zlib_and_bitwise(small_table):
    beats = tables.build_image(small_table)
    data = b"".join(b.to_bytes(8, "little") for b in beats[:988])
    assert len(data) == 7904
    assert beats[988] == zlib.crc32(data) == crc32_bitwise(data)


def test_good_image_passes(small_table):
    assert tables.check_image(tables.build_image(small_table)) == tables.OK


def test_every_check_code_on_crafted_images(small_table):
    images = dict(tables.failing_images(small_table))
    images.update(tables.order_failure_images())
    seen = set()
    for name, (beats, code) in images.items():
        assert tables.check_image(beats) == code, name
        seen.add(code)
    assert seen == {tables.FRAME, tables.RANGE, tables.COLMAP, tables.DUPLICATE, tables.COUNT,
                    tables.COL_WEIGHT, tables.ORDER_ROWS, tables.ORDER_BANK, tables.CRC}


def test_smallest_code_wins(small_table):
    beats = tables.build_image(small_table)
    beats[988] ^= 1
    beats[0] |= 1 << 63
    assert tables.check_image(beats) == tables.RANGE


def test_css_codes_commute_and_have_logicals():
    for name in ["gb_small", "gb_z63", "gb_three_beat", "lp_z17"]:
        css = codes.CSS_CODES[name]().analyse(logicals=True)
        assert css.k > 0
        hx, hz = css.hx.matrix(), css.hz.matrix()
        assert not codes.gf2_mul(hz, css.lx.T).any()
        assert not codes.gf2_mul(hx, css.lz.T).any()


@pytest.mark.parametrize("name,slot,rate", [("gb_small", 0, 0.03), ("gb_z63", 1, 0.02),
                                            ("lp_z17", 1, 0.03), ("one_row", 0, 0.02),
                                            ("gb_three_beat", 0, 0.04), ("irregular", 0, 0.003)])
def test_converged_corrections_satisfy_syndrome(name, slot, rate):
    table = table_for(name, slot)
    h = table.code.matrix().astype(np.int64)
    core = cm.Core(table)
    st = cm.Settings(legs=3, solutions=2, iter_first=8, iter_next=5).stored()
    rng = np.random.default_rng(5)
    converged = 0
    for _ in range(25):
        syn = h @ (rng.random(table.code.n) < rate).astype(np.int64) % 2
        res = core.decode(syn, st)
        if res.converged:
            converged += 1
            assert np.array_equal(h @ res.hd % 2, syn)
    assert converged > 0


def test_fixed_and_float_agree_on_single_errors(small_table):
    h = small_table.code.matrix().astype(np.int64)
    fixed, floating = cm.Core(small_table), FloatCore(small_table)
    st = cm.Settings().stored()
    for q in range(0, small_table.code.n, 7):
        err = np.zeros(small_table.code.n, dtype=np.int64)
        err[q] = 1
        syn = h @ err % 2
        a, b = fixed.decode(syn, st), floating.decode(syn, st)
        assert a.converged and b.converged
        assert np.array_equal(a.hd, b.hd) and a.iterations == b.iterations


def iteration_span(sched):
    # first VN issue of an iteration to the last issue of the check-node pass that follows
    return sched.period + sched.s - sched.v1


def test_all_conflict_iteration_is_at_most_56(conflict_max):
    assert conflict_max.conflict_beats() == conflict_max.beats == 12
    sched = cm.Schedule(conflict_max)
    assert sched.s == 24
    assert iteration_span(sched) <= cm.ITER_WORST


def test_iteration_bound_on_random_orderings():
    rng = np.random.default_rng(9)
    for name in ["gb_max", "irregular", "gb_small", "one_row", "gb_three_beat", "lp_z17"]:
        code = codes.get_code(name)[0]
        for trial in range(6):
            colmap = tables._balanced_map(list(rng.permutation(code.nb)))
            try:
                ordering = tables.greedy_ordering(code, colmap, prefer_conflict=bool(trial % 2))
            except ValueError:
                continue
            table = tables.Table(code, colmap, ordering, np.zeros(tables.QUBITS, int),
                                 np.zeros((tables.LEGS, tables.QUBITS), int))
            if tables.check_ordering(table) != tables.OK:
                continue
            sched = cm.Schedule(table)
            assert iteration_span(sched) <= cm.ITER_WORST
            assert sched.s <= cm.OPEN_WORST


@pytest.mark.parametrize("budget", [400, 800, 1150])
def test_reserve_covers_never_converging_decode_and_one_beat_packet(conflict_max, budget):
    h = conflict_max.code.matrix().astype(np.int64)
    rng = np.random.default_rng(budget)
    err = np.zeros(conflict_max.code.n, dtype=np.int64)
    err[rng.choice(conflict_max.code.n, 160, replace=False)] = 1
    rows = cm.rows_from_vector(h @ err % 2, 64, 12)
    settings = cm.Settings(budget=budget, iter_first=255)
    for gap in [0, 5]:
        packets = [cm.Packet(1, 0, 0, 12, -1, rows), cm.Packet(2, 0, gap, 1, -1, [0] * 12)]
        system = cm.System({(1, 0): conflict_max}, 1, settings)
        first, second = system.run(packets)
        assert not first.decode.converged and first.decode.cutoff
        assert second.rejected
        assert first.last_beat_age <= budget
        assert second.last_beat_age <= budget


def test_queued_decode_shortens_decode_in_flight(conflict_max):
    h = conflict_max.code.matrix().astype(np.int64)
    rng = np.random.default_rng(2)

    def rows():
        err = np.zeros(conflict_max.code.n, dtype=np.int64)
        err[rng.choice(conflict_max.code.n, 160, replace=False)] = 1
        return cm.rows_from_vector(h @ err % 2, 64, 12)

    settings = cm.Settings(iter_first=255)
    alone = cm.System({(1, 0): conflict_max}, 1, settings).run([cm.Packet(1, 0, 0, 12, -1, rows())])
    pair = cm.System({(1, 0): conflict_max}, 1, settings).run(
        [cm.Packet(1, 0, 0, 12, -1, rows()), cm.Packet(2, 0, 0, 12, -1, rows())])
    assert pair[0].decode.iterations < alone[0].decode.iterations
    assert pair[1].decode.iterations >= 1
    assert all(o.last_beat_age <= 1150 for o in pair)
