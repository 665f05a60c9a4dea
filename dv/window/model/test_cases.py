"""The committed case files match their generator and hold together."""

import json

import pytest

from . import gen_cases
from .frontend import TYPES

CASE_FILES = sorted(gen_cases.CASES.glob("*.json"))


def test_committed_cases_match_the_generator():
    assert CASE_FILES, "no case files"
    assert gen_cases.main(["--check"]) == 0


@pytest.mark.parametrize("path", CASE_FILES, ids=lambda p: p.stem)
def test_case_is_consistent(path):
    case = json.loads(path.read_text())
    assert case["generator"] == gen_cases.GENERATOR and case["name"] == path.stem
    assert case["segments"][0]["reset"]["at"] is None
    for seg in case["segments"]:
        expect = seg["expect"]
        for t in TYPES:
            assert len(expect["syn"][t]) == len(expect["commit"][t])
            if case["kind"] == "standalone":
                assert len(seg["decoder"][t]) == len(expect["syn"][t])
            for packet in expect["syn"][t]:
                assert len(packet["beats"]) == 12
            for packet in expect["commit"][t]:
                assert len(packet["frame"]) == 24
        if seg["reset"]["access"]:
            assert seg["rounds"] and seg["rounds"][0]["gap"] == 0
        assert any(cmd[0] == "wait_done" for cmd in seg["host"]) == seg["complete"]
