"""Tests of the model's bank manager."""

import copy

import numpy as np
import pytest

from . import banks
from . import cbp_model as cm
from . import codes, tables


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
