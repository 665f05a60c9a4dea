"""Tests of the reset case generator."""

import pytest

from . import cbp_model as cm
from . import reset_cases as rc

SMALL = {
    "seed": 5,
    "slots": [{"slot": 0, "code": "gb_small", "prior": {"low": 6, "high": 12}, "layout": "spread"}],
    "steps": [],
}


def batch_case(tmp_path, reset, syndromes=None):
    defn = dict(SMALL)
    defn["steps"] = [{"batch": {"syndromes": syndromes or [
        {"type": "random", "slot": 0, "p": 0.03, "want": "unconverged"},
        {"type": "random", "slot": 0, "p": 0.02}]}, "reset": reset}]
    case = rc.StepCase(tmp_path, defn, "default")
    case.run()
    return case


def host_lines(case):
    return case.host.text().splitlines()


def test_correction_kept_only_when_its_status_beat_is_in_before_the_reset(tmp_path):
    probe = batch_case(tmp_path, {"after": "done"})
    first = probe.batch_outcomes[0][0]
    status = probe.status_accept(first)
    kept = batch_case(tmp_path, {"cycle": status + 1})
    assert first.seq in [o.seq for o in kept.expected]
    cut = batch_case(tmp_path, {"cycle": status})
    assert first.seq not in [o.seq for o in cut.expected]


def test_export_needs_its_last_beat_before_the_reset(tmp_path):
    probe = batch_case(tmp_path, {"after": "done"})
    first = probe.batch_outcomes[0][0]
    last = probe.export_window(first)[1]
    case = batch_case(tmp_path, {"cycle": last})
    kept = [o for o in case.expected if o.seq == first.seq]
    assert kept and kept[0].export is None
    case = batch_case(tmp_path, {"cycle": last + 1})
    kept = [o for o in case.expected if o.seq == first.seq]
    assert kept and kept[0].export is not None


def test_reset_reads_expect_every_register_at_its_reset_value(tmp_path):
    case = batch_case(tmp_path, {"packet": 1, "beat": 4, "cycles": 1})
    lines = host_lines(case)
    at = next(n for n, line in enumerate(lines) if line.startswith("reset_at"))
    reads = {line.split()[1]: line.split()[2] for line in lines[at + 1:at + 27]}
    assert len(reads) == len(rc.RESET_VALUES) + 1
    assert reads["1c"] == "ffff" and reads["20"] == f"{1150:x}" and reads["0c"] == "0"
    assert lines[at] == f"reset_at {case.batch_outcomes[0][1].arrival - 7} 1"


def test_access_follows_the_reset_and_loads_the_lowest_slot(tmp_path):
    case = batch_case(tmp_path, {"packet": 0, "offset": 3, "access": True})
    lines = host_lines(case)
    at = next(n for n, line in enumerate(lines) if line.startswith("reset_at"))
    assert lines[at + 1] == "start"
    assert lines[at + 2].startswith("access 14 3f 14 0 ffffffff slot0.txt")
    rejected = [o for o in case.expected if o.rejected]
    assert len(rejected) == 1 and rejected[0].rejected == cm.TAG_SLOT_INVALID


def test_phases_cover_the_decode(tmp_path):
    case = batch_case(tmp_path, {"after": "done"})
    out = case.batch_outcomes[0][0]
    cuts = set(rc.phase_cycles(out, True))
    assert {out.d0 + 1, out.d0 + 2, out.d0 + 3} <= cuts
    for _, _, offset in out.decode.passes:
        assert out.d0 + offset in cuts
    assert {out.handoff, out.handoff + 1, out.decode.stop_e + cm.EXPORT_FIRST} <= cuts


def test_reset_point_must_hold_the_packet(tmp_path):
    with pytest.raises(ValueError):
        batch_case(tmp_path, {"packet": 0, "held": 0})
