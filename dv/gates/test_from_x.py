import shutil
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
for folder in (HERE, ROOT / "dv" / "top", ROOT / "dv" / "model", ROOT / "dv" / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from cocotb_tools.runner import get_results, get_runner  # noqa: E402

import gsl_runner  # noqa: E402


# The pair in Icarus, both instances RTL at the layout size and started from X.
# Verilator starts from random values, so only this case sees unreset state as X.
def test_write_from_x():
    for tool in ("iverilog", "vvp"):
        assert shutil.which(tool), f"{tool} not found"
    build_dir = gsl_runner.BUILD / "pair_icarus"
    runner = get_runner("icarus")
    runner.build(
        sources=gsl_runner.file_list("gsl_mem.f") + [ROOT / "dv" / "top" / "tb_pair.v"],
        includes=[gsl_runner.RTL],
        hdl_toplevel="tb_pair",
        parameters={"COHERENT": 0, "LAYOUT": 1},
        build_dir=build_dir,
        timescale=("1ps", "1ps"),
    )
    results = build_dir / "results_write_from_x.xml"
    runner.test(test_module="cocotb_from_x", hdl_toplevel="tb_pair", testcase="write_from_x",
                build_dir=build_dir, test_dir=build_dir / "run_write_from_x", extra_env={"GSL_LAYOUT": "1"},
                seed=1, results_xml=str(results))
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{results}: {failed} of {total} failed"
