"""Pytest entry points for the link-layer testbench."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import gsl_runner  # noqa: E402

RTL = gsl_runner.RTL
SOURCES = [
    RTL / "gsl_ram_sp.v",
    RTL / "gsl_ram_1r1w.v",
    RTL / "gsl_crc32.v",
    RTL / "gsl_link_tx.v",
    RTL / "gsl_link_rx.v",
    *[path for path in gsl_runner.sva_sources() if path.name.startswith("gsl_link_")],
    HERE / "tb_link.v",
]

TESTS = [
    "test_throughput",
    "test_random_errors",
    "test_seq_wrap_replay",
    "test_short_replay_gap",
    "test_nak_during_replay",
    "test_lost_ack",
    "test_lost_nak",
    "test_retry_limit",
    "test_credit_unit_crc",
    "test_full_window",
    "test_init",
    "test_nak_before_first_beat",
    "test_link_reset_half_flit",
    "test_link_reset_first_beat",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_link(testcase):
    gsl_runner.run(
        "link",
        "tb_link",
        SOURCES,
        "cocotb_link",
        testcase=testcase,
        parameters={"REPLAY_DEPTH": 32},
        seed=1,
    )
