"""Pytest entry point for gsl_credit."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import gsl_runner  # noqa: E402

SOURCES = [gsl_runner.RTL / "gsl_credit.v", gsl_runner.RTL / "sva" / "gsl_credit_sva.sv"]


@pytest.mark.parametrize("testcase", ["grant_with_link_reset", "bootstrap_and_returns",
                                      "root_agent_until_bring_up"])
def test_credit(testcase):
    gsl_runner.run("credit", "gsl_credit", SOURCES, "cocotb_credit", testcase=testcase,
                   parameters={"COHERENT": 1}, seed=1, test_dir=HERE)
