"""Pytest entry point for gsl_mgmt."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import gsl_runner  # noqa: E402

SOURCES = [gsl_runner.RTL / "gsl_mgmt.v", gsl_runner.RTL / "sva" / "gsl_mgmt_sva.sv"]


@pytest.mark.parametrize("testcase", ["cap_answer_poisoned", "cap_answer_after_repeat", "cap_request_in_boot",
                                      "rstprep_answer_poisoned", "rstprep_both_started", "rstprep_request_in_cap",
                                      "retry_meets_link_reset"])
def test_mgmt(testcase):
    gsl_runner.run("mgmt", "gsl_mgmt", SOURCES, "cocotb_mgmt", testcase=testcase, seed=1, test_dir=HERE)
