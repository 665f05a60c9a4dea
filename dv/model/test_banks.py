"""Tests of the model's bank manager."""

import copy

import numpy as np
import pytest

from . import banks
from . import cbp_model as cm
from . import codes, swap_cases, tables


def small(prior, slot=0):
    m0, m1, _ = codes.get_code("gb_small")
    strengths = np.full((tables.LEGS, tables.QUBITS), 5)
    return tables.make_table(m1 if slot else m0, np.full(tables.QUBITS, prior), strengths, slot,
                             "spread", 3)


@pytest.fixture(scope="module")
def two_banks():
    state = banks.BankState()
    first, second = small(9), small(4)
    state.finish_load(state.start_load(0), 0, first, tables.OK)
    assert state.swap()
    state.finish_load(state.start_load(0), 0, second, tables.OK)
    return state, first, second


def packet(seq, gap, rows=None):
    pkt = cm.Packet(seq, 0, gap)
    pkt.rows = rows or [0b1011] + [0] * 11
    return pkt


def run(state, events, packets, delay=1):
    state = copy.copy(state)
    state.tables = dict(state.tables)
    state.codes = dict(state.codes)
    sim = banks.SwapSystem(state, cm.Settings(), True, False, events, delay, 12)
    return sim, sim.run(packets)


def test_refused_without_valid_slot():
    state = banks.BankState()
    assert not state.swap()
    assert state.refused == 1 and state.active == 0
    state.finish_load(state.start_load(1), 1, small(9, slot=1), tables.OK)
    assert state.swap()
    assert state.active == 1 and state.valid_bits() == 1 << 11


def test_refused_during_load(two_banks):
    state, _, _ = two_banks
    assert not banks.BankState.swap(banks.BankState(), loading=True)
    assert state.inactive_valid()


def test_last_beat_binds_to_old_bank(two_banks):
    state, first, second = two_banks
    events = [{"kind": "swap_with", "packet": 0, "beat": 11}]
    sim, outs = run(state, events, [packet(1, 5), packet(2, 20)])
    assert [o.bank for o in outs] == [1, 0]
    assert outs[0].table is first and outs[1].table is second
    assert sim.swaps == [(outs[0].arrival, outs[0].arrival, True)]


def test_mid_packet_binds_to_new_bank(two_banks):
    state, _, second = two_banks
    events = [{"kind": "swap_with", "packet": 0, "beat": 4}]
    _, outs = run(state, events, [packet(1, 5)])
    assert outs[0].bank == 0 and outs[0].table is second


def test_swap_window_over_last_beat_is_ambiguous(two_banks):
    state, _, _ = two_banks
    with pytest.raises(cm.AmbiguousTiming):
        run(state, [{"kind": "swap_at", "at": 10}], [packet(1, 5)])


def test_swap_window_after_last_beat_keeps_old_bank(two_banks):
    state, first, _ = two_banks
    _, outs = run(state, [{"kind": "swap_at", "at": 10}], [packet(1, 0)])
    assert outs[0].arrival == 11 and outs[0].table is first


def test_load_held_off_until_handoff(two_banks):
    state, first, _ = two_banks
    image = (small(7), tables.OK)
    events = [{"kind": "swap_at", "at": 20},
              {"kind": "load", "name": "c", "at": 40, "image": image}]
    sim, outs = run(state, events, [packet(1, 0)])
    assert outs[0].bank == 1
    h = outs[0].handoff
    assert h > 40
    assert events and sim.events[1]["first"] == (h, h + 1)
    assert sim.state.tables[(1, 0)] is image[0]


def test_held_image_goes_to_bank_inactive_at_first_beat(two_banks):
    state, first, _ = two_banks
    image = (small(7), tables.OK)
    events = [{"kind": "swap_at", "at": 20},
              {"kind": "load_held_swap", "name": "c", "at": 40, "image": image}]
    sim, outs = run(state, events, [packet(1, 0)])
    assert outs[0].table is first
    assert sim.state.active == 1
    assert sim.state.tables[(0, 0)] is image[0] and sim.state.tables[(1, 0)] is first
    assert sim.state.load_result == 1 << 8


STATUS_BUSY = 1 << 3
STATUS_QUEUED = 1 << 4


def status_at(sim, cycle):
    return sim.status_read((cycle, cycle), margin=0)


def test_queued_in_decode_start_right_after_last_beat(two_banks):
    state, _, _ = two_banks
    sim, outs = run(state, [], [packet(1, 5)])
    a, d0 = outs[0].arrival, outs[0].d0
    assert d0 == a + 1
    value, mask = status_at(sim, d0)
    assert mask & STATUS_QUEUED and value & STATUS_QUEUED
    for cycle in (a - 1, a, d0 + 1, d0 + 2):
        value, mask = status_at(sim, cycle)
        assert mask & STATUS_QUEUED and not value & STATUS_QUEUED


def test_queued_behind_a_decode_until_its_start(two_banks):
    state, _, _ = two_banks
    sim, outs = run(state, [], [packet(1, 0), packet(2, 0)])
    a, d0 = outs[1].arrival, outs[1].d0
    assert d0 == outs[0].handoff + 1 and d0 > a + 1
    for cycle in (a + 1, a + 2, d0 - 1, d0):
        value, mask = status_at(sim, cycle)
        assert mask & STATUS_QUEUED and value & STATUS_QUEUED
    value, mask = status_at(sim, d0 + 1)
    assert mask & STATUS_QUEUED and not value & STATUS_QUEUED


def test_busy_from_decode_start_to_handoff(two_banks):
    state, _, _ = two_banks
    sim, outs = run(state, [], [packet(1, 5)])
    d0, h = outs[0].d0, outs[0].handoff
    for cycle, busy in ((d0 - 1, 0), (d0, 1), (h, 1), (h + 1, 0)):
        value, mask = status_at(sim, cycle)
        assert mask & STATUS_BUSY and bool(value & STATUS_BUSY) == bool(busy)


def test_loose_read_masks_queued_near_a_one_cycle_wait(two_banks):
    state, _, _ = two_banks
    sim, outs = run(state, [], [packet(1, 5)])
    a = outs[0].arrival
    assert not sim.status_read((a + 2, a + 2))[1] & STATUS_QUEUED
    assert sim.status_read((a + 5, a + 5))[1] & STATUS_QUEUED


def test_status_near_reads_relative_to_a_packet(two_banks):
    state, _, _ = two_banks
    events = [{"kind": "status_near", "packet": 0, "point": "a", "offset": 1},
              {"kind": "status_near", "packet": 1, "point": "d0", "offset": 0}]
    sim, outs = run(state, events, [packet(1, 5), packet(2, 0)])
    assert sim.events[0]["window"] == (outs[0].arrival + 1,) * 2
    assert sim.events[1]["window"] == (outs[1].d0,) * 2
    for event in sim.events:
        value, mask = sim.status_of(event)
        assert mask & STATUS_QUEUED and value & STATUS_QUEUED


def test_status_near_needs_the_host_free(two_banks):
    state, _, _ = two_banks
    events = [{"kind": "status_near", "packet": 0, "point": "a", "offset": 1},
              {"kind": "status_near", "packet": 0, "point": "a", "offset": 2}]
    with pytest.raises(ValueError):
        run(state, events, [packet(1, 5)])


@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_after_handoff_places_the_last_beat(tmp_path, offset):
    defn = {"seed": 4, "host": "swap",
            "tables": {"a": {"slot": 0, "code": "gb_small", "prior": {"low": 3, "high": 12}}},
            "steps": []}
    writer = swap_cases.Writer(tmp_path, defn, "default")
    writer.build_tables()
    writer.step_load("a")
    writer.step_swap()
    items = [{"type": "random", "table": "a", "weight": 3, "gap": 5},
             {"type": "random", "table": "a", "weight": 3, "after_handoff": offset}]
    packets, targets = writer.draw(items)
    assert targets == {1: offset}
    writer.fit_gaps(packets, targets, [])
    _, outs = writer.simulate(packets, [], 1)
    assert outs[1].arrival == outs[0].handoff + offset
    assert outs[1].d0 == max(outs[1].arrival + 1, outs[0].handoff + 1)
