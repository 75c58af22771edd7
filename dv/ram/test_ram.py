"""Pytest entry point for the RAM wrappers in their macro form."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import gsl_runner  # noqa: E402

RTL = gsl_runner.RTL
SOURCES = [
    HERE / "tb_ram.v",
    HERE / "fakeram_models.v",
    RTL / "gsl_ram_sp.v",
    RTL / "gsl_ram_1r1w.v",
    RTL / "gsl_ram_sp_macro.v",
    RTL / "gsl_ram_1r1w_macro.v",
]


def test_ram_macros():
    gsl_runner.run("ram", "tb_ram", SOURCES, "cocotb_ram", seed=1, test_dir=HERE)
