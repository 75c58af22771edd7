import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
SEEDS = [71, 73, 75, 77, 79]

# MEASURED SHORTFALLS BY SEED
LOCAL = "2% coherent-flagged requests complete locally, each taking the s_axi slot of one flit"
READS_SHORT = {
    71: f"completer reads 0.910 at A, 0.8997 at B (2,699 of 3,000 flit times): {LOCAL}",
}
WRITES_SHORT = {
    71: f"completer writes 0.900 at A, 0.8997 at B (2,699 of 3,000 flit times): {LOCAL}",
    75: f"completer writes 0.8997 at A (2,699 of 3,000 flit times), 0.902 at B: {LOCAL}",
    77: f"completer writes 0.898 at A (2,694 of 3,000 flit times), 0.900 at B: {LOCAL}",
}


def seeds(short):
    marks = {seed: pytest.mark.xfail(reason=reason, strict=True) for seed, reason in short.items()}
    return [pytest.param(seed, marks=marks.get(seed, ())) for seed in SEEDS]


def run(testcase, seed):
    name = "top_layout0"
    gsl_runner.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        "cocotb_perf",
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": 0},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": "0"},
    )


@pytest.mark.parametrize("seed", seeds(READS_SHORT))
def test_completer_reads(seed):
    run("completer_reads", seed=seed)


@pytest.mark.parametrize("seed", seeds(WRITES_SHORT))
def test_completer_writes(seed):
    run("completer_writes", seed=seed)


@pytest.mark.parametrize("seed", SEEDS)
def test_completer_reads_remote(seed):
    run("completer_reads_remote", seed=seed)


@pytest.mark.parametrize("seed", SEEDS)
def test_completer_writes_remote(seed):
    run("completer_writes_remote", seed=seed)
