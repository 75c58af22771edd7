import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "top", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

MODULE = "cocotb_rules_coh"


def run(testcase, seed, layout=1):
    name = f"coh11_layout{layout}"
    sources = gsl_runner.file_list("gsl_coh.f") + [HERE / "tb_pair_coh.v"] + gsl_runner.sva_sources()
    gsl_runner.run(
        name,
        "tb_pair_coh",
        sources,
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": 1, "COHERENT_B": 1, "LAYOUT": layout},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_rules_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": str(layout), "GSL_COHERENT": "1", "GSL_COHERENT_B": "1"},
    )


def test_coherent_flag_paths():
    run("coherent_flag_paths", seed=331)


def test_coh_latency_under_writes():
    run("coh_latency_under_writes", seed=333)
