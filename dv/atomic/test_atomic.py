import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "common"))

import gsl_runner  # noqa: E402

SOURCES = [
    gsl_runner.RTL / name
    for name in (
        "gsl_ram_1r1w.v",
        "gsl_rx_exec_ffs.v",
        "gsl_atomic_alu.v",
        "gsl_atomic.v",
        "sva/gsl_atomic_sva.sv",
    )
]


def run_case(testcase, entries, seed=1):
    slots = 2 * entries
    gsl_runner.run(
        f"atomic_entries{entries}",
        "gsl_atomic",
        SOURCES,
        "cocotb_atomic",
        testcase=testcase,
        parameters={"ENTRIES": entries, "EW": (entries - 1).bit_length(), "SLOTS": slots,
                    "SW": (slots - 1).bit_length()},
        seed=seed,
        extra_env={"ATOM_ENTRIES": str(entries), "ATOM_SLOTS": str(slots)},
    )


@pytest.mark.parametrize("testcase", ["alu_all_operations", "table_full", "exclusive_failures",
                                      "errors_no_update", "write_order", "no_exclusive_support",
                                      "reset_mid_traffic"])
def test_atomic(testcase):
    run_case(testcase, 8)


def test_atomic_full_size():
    run_case("table_full", 32, seed=2)
