"""Build and run cocotb tests on Verilator for the Gongola-SUL testbenches."""

import fcntl
import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
# GSL_RTL points the tests at a copy of rtl/ (mutant runs). File lists name
# rtl/... and resolve against its parent, so the copy keeps the folder name.
RTL = Path(os.environ.get("GSL_RTL", ROOT / "rtl")).resolve()
BUILD = Path(os.environ.get("GSL_BUILD", ROOT / "build"))

VERILATOR_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-CFLAGS",
    "-O1",
]


def file_list(name):
    """Sources named in an rtl .f file, relative to the repository root."""
    paths = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            paths.append(RTL.parent / line)
    return paths


def sva_sources():
    return sorted((RTL / "sva").glob("*.sv"))


def run(
    build_name,
    toplevel,
    sources,
    test_module,
    testcase=None,
    parameters=None,
    seed=1,
    test_dir=None,
    extra_env=None,
    includes=None,
):
    """Build (once per build_name) and run one cocotb test module; fail on any failure."""
    runner = get_runner("verilator")
    build_dir = BUILD / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    # Parallel pytest workers share a build; the first one builds it.
    with open(build_dir.parent / f".{build_name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        _build(runner, build_dir, toplevel, sources, parameters, includes)
    _test(runner, build_dir, toplevel, test_module, testcase, seed, test_dir, extra_env)


def _build(runner, build_dir, toplevel, sources, parameters, includes):
    runner.build(
        sources=[str(s) for s in sources],
        includes=[str(RTL)] + [str(i) for i in (includes or [])],
        hdl_toplevel=toplevel,
        build_dir=str(build_dir),
        build_args=VERILATOR_ARGS,
        parameters=parameters or {},
        always=False,
    )


def _test(runner, build_dir, toplevel, test_module, testcase, seed, test_dir, extra_env):
    tag = testcase if isinstance(testcase, str) else "all"
    results = build_dir / f"results_{test_module}_{tag}_{seed}.xml"
    runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        build_dir=str(build_dir),
        test_dir=str(test_dir) if test_dir else None,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=extra_env or {},
        results_xml=str(results),
    )
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} failed"
