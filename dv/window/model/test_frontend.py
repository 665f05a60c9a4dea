"""Checks of the front-end model against facts that do not come from the model."""

import numpy as np
import pytest

from dv.model.codes import BaseCode

from . import codes, player
from .frontend import (KIND_BOUNDARY, KIND_FRAME, ST_FINAL, ST_LOST, ST_ROUNDS, Answer, Entry, FrontEnd, Geometry,
                       Round)


def geometry_for(wcodes, w, c, z, first=None, final=None):
    rb = {t: (wcodes[t].rb if t in wcodes else 0) for t in ("x", "z")}
    tables = {t: (wcodes[t].commit_table() if t in wcodes else []) for t in ("x", "z")}
    return Geometry(w=w, c=c, rb=rb, z=z, first_mask=first or {"x": 0, "z": 0},
                    final_mask=final or {"x": 0, "z": 0}, tables=tables)


def zero_decoder(kind, index, window):
    return Answer([0] * 24)


def window_truth(wcode, truth, kind, start, window):
    """Column words of the true faults of a window's real rounds."""
    rounds = range(start + window.base, start + window.base + window.real_rounds)
    data = [truth.data[kind][r] for r in rounds]
    meas = [truth.meas[kind][r] for r in rounds]
    return wcode.columns(data, meas)


# Noiseless rounds


@pytest.mark.parametrize("basis", [None, "z", "x"])
def test_noiseless_experiment_has_zero_detectors(basis):
    css = codes.toric_pair()
    rng = np.random.default_rng(3)
    rounds, _ = player.memory_experiment(css.hx, css.hz, 9, 0.0, rng, basis=basis)
    first, final = player.modes_for(basis)
    wc = codes.css_window_codes(css, 4, 2, rng)
    front = FrontEnd(geometry_for(wc, 4, 2, css.hx.z, first, final)).run(rounds, zero_decoder)
    assert front.enabled
    for t in ("x", "z"):
        assert front.windows[t]
        assert all(not any(w.beats) for w in front.windows[t])
        assert all(not any(w.frame) for w in front.windows[t])


# One measurement error


def test_measurement_error_gives_two_detectors():
    z = 8
    geom = Geometry(w=3, c=2, rb={"x": 1, "z": 0}, z=z)
    outcomes = [0, 0, 0, 1 << 5, 0, 0]
    rounds = [Round([s], 1 if r == 0 else 0) for r, s in enumerate(outcomes)]
    front = FrontEnd(geom)
    for rnd in rounds:
        front.admit(rnd)
    rows = [front.detectors["x"][r][0] for r in range(len(outcomes))]
    assert rows == [0, 0, 0, 1 << 5, 1 << 5, 0]


def test_measurement_error_in_player_matches_window_code():
    css = codes.toric_pair(z=5, p=1, q=2)
    wc = codes.WindowCode(css.hx, 3, 2)
    z, rb = wc.z, wc.rb
    meas = [np.zeros(rb * z, dtype=np.uint8) for _ in range(3)]
    meas[1][z + 2] = 1
    rows = wc.syndrome_rows(wc.columns([np.zeros(wc.nb * z, dtype=np.uint8)] * 3, meas))
    expected = [0] * 12
    expected[1 * rb + 1] = 1 << 2
    expected[2 * rb + 1] = 1 << 2
    assert rows == expected


# The worked example: RB = 1, W = 3, C = 2


def test_worked_example():
    z = 4
    round_code = BaseCode(z, 1, 2, [(0, 0, 0), (0, 1, 1)])
    wc = codes.WindowCode(round_code, 3, 2)
    table = wc.commit_table()
    boundary = [e for e in table if e.kind == KIND_BOUNDARY]
    frame = [e for e in table if e.kind == KIND_FRAME]
    assert [(e.source, e.round, e.target) for e in boundary] == [(wc.meas_col(1, 0), 1, 2)]
    assert sorted((e.round, e.target) for e in frame) == [(0, 0), (0, 1), (1, 0), (1, 1)]

    # measurement error of round 1 on check lane 2, data error in round 3 on qubit 1 of block 0
    outcomes = [0, 1 << 2, 0, 1 << 1, 1 << 1]
    geom = Geometry(w=3, c=2, rb={"x": 1, "z": 0}, z=z, tables={"x": table, "z": []})
    rounds = [Round([s], (1 if r == 0 else 0) | (2 if r == 4 else 0)) for r, s in enumerate(outcomes)]
    meas_fix = [0] * 24
    meas_fix[wc.meas_col(1, 0)] = 1 << 2
    data_fix = [0] * 24
    data_fix[wc.data_col(1, 0)] = 1 << 1

    def decoder(kind, index, window):
        return Answer(meas_fix if index == 0 else data_fix if index == 1 else [0] * 24)

    front = FrontEnd(geom).run(rounds, decoder)
    wins = front.windows["x"]
    assert [w.base for w in wins] == [0, 2, 4]
    assert wins[0].beats[:3] == [0, 1 << 2, 1 << 2]
    # the boundary update cleared the first row of the next window
    assert wins[1].beats[:3] == [0, 1 << 1, 0]
    assert not any(wins[0].frame)
    assert wins[1].frame[0] == 1 << 1 and not any(wins[1].frame[1:])
    assert wins[2].real_rounds == 1 and wins[2].commit_rounds == 1 and wins[2].final
    assert wins[2].beats == [0] * 12
    assert (wins[2].status() >> ST_ROUNDS) & 0xF == 1 and wins[2].status() >> ST_FINAL & 1


# Table walk rotation


def test_table_walk_rotation_by_hand():
    z = 8
    table = [Entry(3, 0, 3, KIND_FRAME, 5), Entry(3, 0, 7, KIND_BOUNDARY, 1)]
    geom = Geometry(w=2, c=1, rb={"x": 1, "z": 0}, z=z, tables={"x": table, "z": []})
    front = FrontEnd(geom)
    for r in range(3):
        front.admit(Round([0], 1 if r == 0 else 0))
    columns = [0] * 24
    # lane 0 and lane 9, which is past Z and must be ignored
    columns[3] = 0b1 | 1 << 9
    win = type("W", (), {})()
    win.kind, win.commit_rounds, win.real_rounds, win.base = "x", 1, 2, 0
    frame, boundary = front.commit(win, columns)
    # acc[i] ^= cor[(i + 3) mod 8]: lane 0 of the source lands on lane 5
    assert frame[5] == 1 << 5
    # shift 7: lane 0 lands on lane 1
    assert boundary[1] == 1 << 1
    assert front.detectors["x"][1][0] == 1 << 1
    assert sum(1 for f in frame if f) == 1


def test_entries_past_final_round_are_skipped():
    z = 4
    table = [Entry(0, 0, 0, KIND_FRAME, 0), Entry(1, 1, 0, KIND_FRAME, 1)]
    geom = Geometry(w=3, c=2, rb={"x": 1, "z": 0}, z=z, tables={"x": table, "z": []})
    rounds = [Round([0], 1), Round([0], 0), Round([0], 0), Round([0], 2)]

    def decoder(kind, index, window):
        return Answer([0xF, 0xF] + [0] * 22)

    wins = FrontEnd(geom).run(rounds, decoder).windows["x"]
    assert [(w.base, w.commit_rounds) for w in wins] == [(0, 2), (2, 2)]
    rounds = rounds[:3] + [Round([0], 2)]
    rounds.insert(3, Round([0], 0))
    wins = FrontEnd(geom).run(rounds, decoder).windows["x"]
    assert [(w.base, w.commit_rounds) for w in wins] == [(0, 2), (2, 2), (4, 1)]
    assert wins[2].frame[:2] == [0xF, 0]


# Closed loop with correct corrections


@pytest.mark.parametrize("w,c,seed", [(4, 3, 1), (4, 1, 2), (3, 2, 5), (2, 1, 7)])
def test_correct_commits_leave_later_windows_clean(w, c, seed):
    css = codes.toric_pair()
    rng = np.random.default_rng(seed)
    wc = codes.css_window_codes(css, w, c, rng)
    geom = geometry_for(wc, w, c, css.hx.z)
    rounds, truth = player.memory_experiment(css.hx, css.hz, 11, 0.03, rng, basis=None)

    def decoder(kind, index, window):
        return Answer(window_truth(wc[kind], truth, kind, 0, window))

    front = FrontEnd(geom).run(rounds, decoder)
    for t in ("x", "z"):
        total = [0] * 24
        for win in front.windows[t]:
            # every window sees exactly the detectors of its own faults
            assert win.beats == wc[t].syndrome_rows(window_truth(wc[t], truth, t, 0, win))
            total = [a ^ b for a, b in zip(total, win.frame)]
        h = css.hz.matrix() if t == "z" else css.hx.matrix()
        logicals = css.lz if t == "z" else css.lx
        assert not player.score(total, truth, t, h, logicals, css.hx.z, css.hx.nb)
        assert front.windows[t][-1].final


def test_wrong_commit_shows_up_in_the_next_window():
    css = codes.toric_pair()
    rng = np.random.default_rng(11)
    wc = codes.css_window_codes(css, 3, 2, rng)
    rounds, truth = player.memory_experiment(css.hx, css.hz, 6, 0.0, rng, basis=None)
    bad = [0] * 24
    bad[wc["x"].meas_col(1, 0)] = 1

    def decoder(kind, index, window):
        return Answer(bad if index == 0 else [0] * 24)

    wins = FrontEnd(geometry_for(wc, 3, 2, css.hx.z)).run(rounds, decoder).windows["x"]
    assert wins[1].beats[0] == 1 << ((0 - wc["x"].meas_twist[1]) % css.hx.z)


# Experiment and round rules


def test_first_round_without_final_closes_the_experiment():
    geom = Geometry(w=4, c=3, rb={"x": 1, "z": 0}, z=4,
                    tables={"x": [Entry(0, 0, 0, KIND_FRAME, 0)], "z": []})
    rounds = [Round([0], 1 if r == 0 else 0) for r in range(10)] + [Round([0], 1), Round([0], 2)]
    front = FrontEnd(geom).run(rounds, zero_decoder)
    wins = front.windows["x"]
    assert [(w.experiment, w.first_round, w.real_rounds, w.commit_rounds, w.final) for w in wins] == [
        (0, 0, 4, 3, False), (0, 3, 4, 3, False), (0, 6, 4, 3, False), (0, 9, 1, 1, True), (1, 0, 2, 2, True)]
    assert "NO_FINAL" in front.errors and front.counters["CNT_NO_FINAL"] == 1
    assert "NO_FIRST" not in front.errors


def test_round_without_first_opens_an_experiment():
    geom = Geometry(w=2, c=1, rb={"x": 1, "z": 1}, z=4)
    front = FrontEnd(geom).run([Round([1, 2], 0), Round([1, 2], 2), Round([3, 3], 0)], zero_decoder)
    assert front.counters["CNT_NO_FIRST"] == 2
    assert front.windows["x"][0].beats[:2] == [1, 0]


def test_short_and_long_rounds():
    geom = Geometry(w=2, c=1, rb={"x": 2, "z": 1}, z=4, first_mask={"x": 0, "z": 0})
    rounds = [Round([1, 2, 4], 1), Round([3], 0), Round([1, 6, 5, 7, 7], 0)]
    front = FrontEnd(geom).run(rounds, zero_decoder)
    d = front.detectors
    assert d["x"] == [[1, 2], [2, 0], [2, 4]]
    # round 1 had no Z row: zero detector, stored outcome kept from round 0
    assert d["z"] == [[4], [0], [1]]
    assert front.counters["CNT_ROUND_LENGTH"] == 2


def test_first_and_final_masks():
    geom = Geometry(w=2, c=1, rb={"x": 1, "z": 1}, z=4, first_mask={"x": 1, "z": 0},
                    final_mask={"x": 0, "z": 1})
    front = FrontEnd(geom).run([Round([5, 6], 1), Round([4, 2], 0), Round([1, 3], 2), Round([7, 7], 3)],
                               zero_decoder)
    assert [r[0] for r in front.detectors["x"]] == [0, 1, 5, 0]
    assert [r[0] for r in front.detectors["z"]] == [6, 4, 0, 0]


def test_lanes_above_z_are_ignored():
    geom = Geometry(w=2, c=1, rb={"x": 1, "z": 0}, z=3)
    front = FrontEnd(geom).run([Round([0xFF], 1), Round([0xF0], 2)], zero_decoder)
    assert front.windows["x"][0].beats[:2] == [0x7, 0x7]


def test_invalid_geometry_is_refused():
    assert Geometry(w=3, c=3).problems()
    assert Geometry(w=7, c=1, rb={"x": 2, "z": 0}).problems() == ["W*RB"]
    assert Geometry(w=2, c=1, rb={"x": 0, "z": 0}).problems() == ["RB"]
    bad = Geometry(w=2, c=1, rb={"x": 1, "z": 0}, tables={"x": [Entry(0, 0, 0, KIND_BOUNDARY, 0)], "z": []})
    assert bad.problems() == ["TABLE_x"]
    ok = Geometry(w=2, c=1, rb={"x": 1, "z": 0}, tables={"x": [Entry(0, 0, 0, KIND_BOUNDARY, 1)], "z": []})
    assert ok.problems() == []
    assert Geometry(z=3).problems(lanes=2) == ["Z"]
    front = FrontEnd(Geometry(w=3, c=3)).run([Round([1, 1], 1)], zero_decoder)
    assert not front.windows["x"] and front.counters["CNT_ROUNDS"] == 0


def test_lost_window_commits_nothing():
    geom = Geometry(w=2, c=1, rb={"x": 1, "z": 0}, z=4, tables={"x": [Entry(0, 0, 0, KIND_FRAME, 0)], "z": []})

    def decoder(kind, index, window):
        return Answer([1] + [0] * 23, fate="timeout" if index == 0 else "applied")

    front = FrontEnd(geom).run([Round([1], 1), Round([1], 0), Round([1], 2)], decoder)
    wins = front.windows["x"]
    assert wins[0].frame == [0] * 24 and wins[0].status() >> ST_LOST & 1
    assert wins[1].frame[0] == 1
    assert front.counters["CNT_LOST"] == 1 and front.counters["CNT_TIMEOUT"] == 1


# Codes


def test_toric_pair_and_window_codes():
    css = codes.toric_pair()
    assert css.k == 2
    assert css.rank_x == css.hx.m - 1 or css.rank_x <= css.hx.m
    assert codes.min_logical_weight(css.hz.matrix(), css.lz, limit=3) is None
    for w, c in ((2, 1), (3, 2), (4, 3)):
        wc = codes.css_window_codes(css, w, c, np.random.default_rng(w))
        for t in ("x", "z"):
            code = wc[t].code
            assert code.mb == w * 2 and code.nb == w * 6
            assert len(code.blocks) <= 96 and code.nb <= 24 and code.mb <= 12
            wc[t].check()


def test_window_code_matches_player_detectors():
    css = codes.toric_pair()
    rng = np.random.default_rng(21)
    wc = codes.css_window_codes(css, 4, 3, rng)
    rounds, truth = player.memory_experiment(css.hx, css.hz, 4, 0.1, rng, basis=None)
    front = FrontEnd(geometry_for(wc, 4, 3, css.hx.z))
    for rnd in rounds:
        front.admit(rnd)
    for t in ("x", "z"):
        cols = wc[t].columns(truth.data[t], truth.meas[t])
        rows = [r for rnd in front.detectors[t] for r in rnd]
        assert wc[t].syndrome_rows(cols)[:len(rows)] == rows
