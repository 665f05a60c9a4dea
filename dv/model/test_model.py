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
    for name in ["gb_small", "gb_z63", "gb_three_beat", "gb_z2", "lp_z17"]:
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


# queue visibility

def never_rows(table, seed, weight=160):
    h = table.code.matrix().astype(np.int64)
    rng = np.random.default_rng(seed)
    err = np.zeros(table.code.n, dtype=np.int64)
    err[rng.choice(table.code.n, weight, replace=False)] = 1
    return h @ err % 2


@pytest.mark.parametrize("lag,seen", [(1, False), (2, True), (5, True)])
def test_queued_syndrome_is_seen_from_two_cycles_after_its_last_beat(conflict_max, lag, seen):
    # the queued syndrome's own limit is 20 cycles of age, so any sight of it denies the opening
    core = cm.Core(conflict_max)
    st = cm.Settings(iter_first=255).stored()
    tight = cm.Settings(budget=cm.RESERVE + 64 + 20, queue_share=64).stored()
    syn = never_rows(conflict_max, 4)
    opening = cm.D_INIT
    res = core.decode(syn, st, d0=0, arrival=-1, queued=(opening - lag, tight))
    assert res.decisions[0][0] == "open"
    assert res.decisions[0][2] == (not seen)
    assert res.opening_cut == seen


def test_queued_syndrome_accepted_one_cycle_before_an_iteration_does_not_limit_it(conflict_max):
    core = cm.Core(conflict_max)
    st = cm.Settings(iter_first=255).stored()
    tight = cm.Settings(budget=cm.RESERVE + 64 + 56, queue_share=64).stored()
    syn = never_rows(conflict_max, 6)
    v1 = cm.D_INIT + core.sched.v1
    late = core.decode(syn, st, d0=0, arrival=-1, queued=(v1 - 1, tight))
    assert ("iter1", v1, True) in late.decisions
    early = core.decode(syn, st, d0=0, arrival=-1, queued=(v1 - 2, tight))
    assert ("iter1", v1, False) in early.decisions
    assert early.iterations == 0 and late.iterations >= 1


def test_queued_allzero_and_rejected_do_not_shorten_the_decode(conflict_max):
    rows = cm.rows_from_vector(never_rows(conflict_max, 8), 64, 12)
    settings = cm.Settings(iter_first=255)
    alone = cm.System({(1, 0): conflict_max}, 1, settings).run([cm.Packet(1, 0, 0, 12, -1, rows)])
    for behind in [cm.Packet(2, 0, 0, 12, -1, [0] * 12), cm.Packet(2, 0, 0, 5, -1, rows),
                   cm.Packet(2, 0, 0, 12, 3, rows)]:
        pair = cm.System({(1, 0): conflict_max}, 1, settings).run(
            [cm.Packet(1, 0, 0, 12, -1, rows), behind])
        assert pair[0].decode.iterations == alone[0].decode.iterations
        assert pair[1].decode is None
    decoded = cm.System({(1, 0): conflict_max}, 1, settings).run(
        [cm.Packet(1, 0, 0, 12, -1, rows), cm.Packet(2, 0, 0, 12, -1, rows)])
    assert decoded[0].decode.iterations < alone[0].decode.iterations


# settings capture, stall window

def test_settings_are_captured_at_the_last_beat(small_table):
    h = small_table.code.matrix().astype(np.int64)
    rng = np.random.default_rng(3)
    rows = [cm.rows_from_vector(h @ (rng.random(small_table.code.n) < 0.03).astype(np.int64) % 2,
                                small_table.code.z, small_table.code.mb) for _ in range(2)]
    write = (100, 120, cm.Settings(alpha=9, iter_first=3))
    packets = [cm.Packet(1, 0, 0, 12, -1, rows[0]), cm.Packet(2, 0, 200, 12, -1, rows[1])]
    outs = cm.System({(1, 0): small_table}, 1, cm.Settings(), writes=[write]).run(packets)
    assert outs[0].settings.alpha == 12 and outs[1].settings.alpha == 9
    assert outs[1].settings.iter_first == 3
    packets[1].gap = 80
    with pytest.raises(cm.AmbiguousTiming):
        cm.System({(1, 0): small_table}, 1, cm.Settings(), writes=[write]).run(packets)


def test_long_stall_saturates_cycles_and_cuts_the_queued_syndrome(conflict_max):
    h = conflict_max.code.matrix().astype(np.int64)
    rng = np.random.default_rng(12)
    rows = [cm.rows_from_vector(h @ (rng.random(conflict_max.code.n) < 0.005).astype(np.int64) % 2,
                                64, 12) for _ in range(3)]
    packets = [cm.Packet(1, 0, 0, 12, -1, rows[0]), cm.Packet(2, 0, 20, 12, -1, rows[1]),
               cm.Packet(3, 0, 0, 12, -1, rows[2])]
    free = cm.System({(1, 0): conflict_max}, 1, cm.Settings()).run(packets)
    stall = (free[0].handoff + 11, 65600)
    outs = cm.System({(1, 0): conflict_max}, 1, cm.Settings(), cor_stall=stall).run(packets)
    for out in outs:
        assert out.status >> cm.ST_LATE & 1 and out.late
        assert out.status >> cm.ST_CYCLES & 0x7FF == cm.CYCLES_MAX
    third = outs[2].decode
    assert third.opening_cut and third.iterations == 0 and not third.converged
    assert outs[2].d0 + cm.D_INIT - outs[2].arrival > 65536


# conflict-free layouts

def planted_code(seed, beats=4, z=8):
    """A code built beat by beat so that a conflict-free layout exists."""
    rng = np.random.default_rng(seed)
    position = rng.permutation(tables.BANKS * tables.WORDS)
    bank_columns = {b: [c for c in range(24) if position[c] % tables.BANKS == b]
                    for b in range(tables.BANKS)}
    blocks = set()
    for _ in range(beats):
        rows = rng.choice(12, 2, replace=False)
        for bank in range(tables.BANKS):
            for _ in range(50):
                r, c = int(rng.choice(rows)), int(rng.choice(bank_columns[bank]))
                weight = sum(1 for _, cc in blocks if cc == c)
                if (r, c) not in blocks and weight < 6:
                    blocks.add((r, c))
                    break
    mb = 1 + max(r for r, _ in blocks)
    nb = 1 + max(c for _, c in blocks)
    return codes.BaseCode(z, mb, nb, [(r, c, int(rng.integers(z))) for r, c in sorted(blocks)])


def assert_conflict_free(code, found):
    assert found is not None
    colmap, ordering = found
    table = tables.Table(code, colmap, ordering, np.zeros(tables.QUBITS, int),
                         np.zeros((tables.LEGS, tables.QUBITS), int))
    assert table.conflict_beats() == 0
    assert tables.check_ordering(table) == tables.OK
    assert sorted(b for beat in ordering for b in beat) == sorted(code.blocks)
    assert tables.check_image(tables.build_image(table)) == tables.OK
    return table


@pytest.mark.parametrize("slot", [0, 1])
def test_maximum_code_has_a_conflict_free_layout(slot):
    code = codes.get_code("gb_max")[slot]
    table = assert_conflict_free(code, tables.conflict_free_layout(code, seed=1))
    assert table.beats == 12
    sched = cm.Schedule(table)
    assert sched.s == 12


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_search_finds_a_planted_conflict_free_layout(seed):
    code = planted_code(seed)
    assert_conflict_free(code, tables.conflict_free_layout(code, seed=seed))


def test_forced_conflict_layout_stays_available():
    code = codes.get_code("gb_max")[0]
    colmap, ordering = tables.conflict_table_layout(code, seed=0)
    table = tables.Table(code, colmap, ordering, np.zeros(tables.QUBITS, int),
                         np.zeros((tables.LEGS, tables.QUBITS), int))
    assert table.conflict_beats() == table.beats == 12
