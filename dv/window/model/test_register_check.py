"""The register check on short hand-made port traces: what it passes and what it catches."""

import pytest

from . import register_check
from .frontend import REG, STATUS_BITS

IDLE = 1 << STATUS_BITS["IDLE"]
DRAINING = 1 << STATUS_BITS["DRAINING"]
ENABLED = 1 << STATUS_BITS["ENABLED"]
OPEN = 1 << STATUS_BITS["EXPERIMENT_OPEN"]
FINAL = 1 << STATUS_BITS["FINAL_SEEN"]


def trace(tmp_path, lines):
    (tmp_path / register_check.TRACE).write_text("\n".join(lines) + "\n")
    return register_check.check(tmp_path)


# reset, flush packet, TIMEOUT at 1200, enable at 1300 seen at 1380, then the first round
PREFIX = ["run 10", "syn_start 10", "syn 10 21 00000", "write 40 42 020 000004b0 f 0",
          "write 1300 1302 004 00000001 f 0", "read 1370 1380 008 00000005 0",
          "rnd_first 1600 1600 1", "rnd 1600 1600 1601 1 2"]


def test_draining_and_idle_after_the_flush(tmp_path):
    errors, checked = trace(tmp_path, PREFIX[:3] + [f"read 50 53 008 {IDLE | DRAINING:08x} 0"])
    assert not errors and checked >= 3


def test_a_wrong_draining_bit_is_caught(tmp_path):
    errors, _ = trace(tmp_path, PREFIX[:3] + [f"read 50 53 008 {IDLE:08x} 0"])
    assert any("DRAINING" in e for e in errors)


def test_draining_ends_at_the_written_timeout(tmp_path):
    # TIMEOUT written to 1200 in cycle 42, so the drain ends at 21 + 1200
    good = [f"read 1300 1303 008 {IDLE:08x} 0"]
    assert not trace(tmp_path, PREFIX[:4] + good)[0]
    bad = [f"read 1300 1303 008 {IDLE | DRAINING:08x} 0"]
    assert trace(tmp_path, PREFIX[:4] + bad)[0]


def test_experiment_open_after_the_first_round(tmp_path):
    good = PREFIX + [f"read 1700 1703 008 {IDLE | ENABLED | OPEN:08x} 0"]
    assert not trace(tmp_path, good)[0]
    bad = PREFIX + [f"read 1700 1703 008 {IDLE | ENABLED:08x} 0"]
    assert any("EXPERIMENT_OPEN" in e for e in trace(tmp_path, bad)[0])


def test_final_seen_after_the_final_round(tmp_path):
    final = ["rnd_first 1800 1800 2", "rnd 1800 1800 1801 2 2"]
    good = PREFIX + final + [f"read 1900 1903 008 {IDLE | ENABLED | FINAL:08x} 0"]
    assert not trace(tmp_path, good)[0]
    bad = PREFIX + final + [f"read 1900 1903 008 {IDLE | ENABLED | OPEN:08x} 0"]
    errors = trace(tmp_path, bad)[0]
    assert any("FINAL_SEEN" in e for e in errors) and any("EXPERIMENT_OPEN" in e for e in errors)


@pytest.mark.parametrize("value,fails", [(1, False), (0, True), (2, True)])
def test_round_counter(tmp_path, value, fails):
    lines = PREFIX + [f"read 1700 1703 {REG['CNT_ROUNDS']:03x} {value:08x} 0"]
    assert bool(trace(tmp_path, lines)[0]) == fails


def test_stall_counts_only_while_enabled(tmp_path):
    # stalled from 60 to 1599, enabled for sure from 1380
    lines = PREFIX[:6] + ["stall 60 1599", "rnd_first 60 1600 1", "rnd 60 1600 1601 1 2"]
    high = 1599 - 1300 + 1
    low = 1599 - 1380 + 1
    for value, fails in ((low, False), (high, False), (low - 1, True), (high + 1, True), (1540, True)):
        errors, _ = trace(tmp_path, lines + [f"read 1700 1703 {REG['CNT_STALL']:03x} {value:08x} 0"])
        assert bool(errors) == fails, (value, errors)


def test_a_counter_read_next_to_its_event_is_not_judged(tmp_path):
    lines = PREFIX + [f"read 1602 1604 {REG['CNT_ROUNDS']:03x} 00000000 0",
                      f"read 1602 1604 {REG['CNT_ROUNDS']:03x} 00000001 0"]
    assert not trace(tmp_path, lines)[0]


def test_a_missing_trace_fails(tmp_path):
    errors, checked = register_check.check(tmp_path)
    assert errors and checked == 0


def test_checking_while_a_window_is_in_flight(tmp_path):
    # disabled and enabled again while a window sent at 2000 waits for its correction
    window = ["syn_start 2000", "syn 2000 2011 00001", "write 2020 2022 004 00000000 f 0",
              "write 2030 2032 004 00000001 f 0"]
    checking = 1 << STATUS_BITS["CHECKING"]
    good = PREFIX[:6] + window + [f"read 2040 2043 008 {checking:08x} 0"]
    assert not trace(tmp_path, good)[0]
    bad = PREFIX[:6] + window + ["read 2040 2043 008 00000000 0"]
    assert any("CHECKING" in e for e in trace(tmp_path, bad)[0])


def test_error_flag_set_by_its_event_and_cleared_by_a_write(tmp_path):
    # a round without FIRST opens the experiment at 1600, then ERROR.NO_FIRST is written clear
    no_first = 1 << 4
    lines = PREFIX[:6] + ["rnd_first 1600 1600 0", "rnd 1600 1600 1601 0 2", "write 1800 1802 00c 00000010 f 0"]
    before = ["read 1500 1503 00c 00000000 0"]
    after = [f"read 1700 1703 00c {no_first:08x} 0", "read 1900 1903 00c 00000000 0"]
    assert not trace(tmp_path, lines + before + after)[0]
    assert any("NO_FIRST" in e for e in trace(tmp_path, lines + ["read 1700 1703 00c 00000000 0"])[0])
    assert any("NO_FIRST" in e for e in trace(tmp_path, lines + [f"read 1900 1903 00c {no_first:08x} 0"])[0])
    assert any("NO_FIRST" in e for e in trace(tmp_path, lines + [f"read 1500 1503 00c {no_first:08x} 0"])[0])


# Geometry registers and commit tables. The flush packet ends at 21, so the block is idle, disabled
# and empty from there until the enable at 1300.
IDLE_PREFIX = PREFIX[:3]
ENTRY = 0x400 + 4 * 7


def test_a_table_write_reads_back_with_unused_bits_clear(tmp_path):
    lines = IDLE_PREFIX + [f"write 100 102 {ENTRY:03x} ffffffff f 0", f"read 110 112 {ENTRY:03x} 001fffff 0"]
    errors, checked = trace(tmp_path, lines)
    assert not errors and checked >= 3
    assert trace(tmp_path, IDLE_PREFIX + [f"write 100 102 {ENTRY:03x} ffffffff f 0",
                                          f"read 110 112 {ENTRY:03x} ffffffff 0"])[0]


def test_byte_strobes_merge_with_the_old_value(tmp_path):
    lines = IDLE_PREFIX + [f"write 100 102 {ENTRY:03x} 00123456 f 0", f"write 110 112 {ENTRY:03x} 00ab00cd 5 0"]
    assert not trace(tmp_path, lines + [f"read 120 122 {ENTRY:03x} 000b34cd 0"])[0]
    assert trace(tmp_path, lines + [f"read 120 122 {ENTRY:03x} 000b00cd 0"])[0]


def test_a_read_sees_a_write_whose_response_came_by_its_address(tmp_path):
    # the write's response is valid in 112: a read taken in 112 or later gets the new value, a read
    # taken in 111 gets the old one
    write = [f"write 110 112 {ENTRY:03x} 00000055 f 0"]
    for request, value, fails in ((112, 0x55, False), (111, 0, False), (112, 0, True), (111, 0x55, True)):
        lines = IDLE_PREFIX + write + [f"read {request} {request + 2} {ENTRY:03x} {value:08x} 0"]
        assert bool(trace(tmp_path, lines)[0]) == fails, (request, value)


def test_a_write_before_the_flush_packet_ends_is_refused(tmp_path):
    refused = 1 << 1
    lines = ["run 10", "syn_start 12", f"write 11 14 {ENTRY:03x} 00000077 f 0", "syn 12 23 00000"]
    assert not trace(tmp_path, lines + [f"read 100 102 {ENTRY:03x} 00000000 0",
                                        f"read 110 112 00c {refused:08x} 0"])[0]
    assert trace(tmp_path, lines + [f"read 100 102 {ENTRY:03x} 00000077 0"])[0]
    assert any("WRITE_REFUSED" in e for e in trace(tmp_path, lines + ["read 110 112 00c 00000000 0"])[0])


def test_a_write_while_enabled_is_refused(tmp_path):
    lines = PREFIX[:6] + [f"write 1400 1402 {ENTRY:03x} 00000077 f 0"]
    assert not trace(tmp_path, lines + [f"read 1410 1412 {ENTRY:03x} 00000000 0"])[0]
    assert trace(tmp_path, lines + [f"read 1410 1412 {ENTRY:03x} 00000077 0"])[0]


def test_a_write_that_may_go_either_way_is_not_judged(tmp_path):
    # the enable at 1300 is not seen to succeed, so a write after it may land
    lines = PREFIX[:5] + [f"write 1400 1402 {ENTRY:03x} 00000077 f 0"]
    for value in (0, 0x77):
        assert not trace(tmp_path, lines + [f"read 1410 1412 {ENTRY:03x} {value:08x} 0"])[0]


@pytest.mark.parametrize("addr", [0x580, 0x7fc, 0x980, 0xc00, 0x034, 0x068, 0x3fc, 0x401, 0x402])
def test_offsets_past_the_map_get_slverr(tmp_path, addr):
    assert not trace(tmp_path, IDLE_PREFIX + [f"read 100 102 {addr:03x} 00000000 2"])[0]
    assert trace(tmp_path, IDLE_PREFIX + [f"read 100 102 {addr:03x} 00000000 0"])[0]
    assert trace(tmp_path, IDLE_PREFIX + [f"read 100 102 {addr:03x} 00000001 2"])[0]


def test_the_last_entries_get_okay(tmp_path):
    for addr in (0x400 + 4 * 95, 0x800 + 4 * 95):
        assert not trace(tmp_path, IDLE_PREFIX + [f"read 100 102 {addr:03x} 00000000 0"])[0]
        assert trace(tmp_path, IDLE_PREFIX + [f"write 100 102 {addr:03x} 00000000 f 2"])[0]
