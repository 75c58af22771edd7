import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "coh", HERE.parent / "switch", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

BUILDS = {"mem": 0, "coh": 1}
SOAK = os.environ.get("GSL_SOAK") == "1"


def seed_list(text):
    """Seeds as a comma list of numbers and ranges, such as 1-20,31."""
    seeds = []
    for part in text.split(","):
        part = part.strip()
        if "-" in part:
            first, last = part.split("-")
            seeds.extend(range(int(first), int(last) + 1))
        elif part:
            seeds.append(int(part))
    return seeds


SEEDS = seed_list(os.environ.get("GSL_SOAK_SEEDS", "1"))
SOAK_BUILDS = [b for b in os.environ.get("GSL_SOAK_BUILDS", "mem,coh").split(",") if b]


def run(module, testcase, coherent, seed, layout=1, extra_env=None):
    # the same builds as the coherence pair tests, so they share one Verilator model each
    name = f"coh{coherent}{coherent}_layout{layout}"
    file_list = "gsl_coh.f" if coherent else "gsl_mem.f"
    sources = gsl_runner.file_list(file_list) + [HERE.parent / "coh" / "tb_pair_coh.v"] + gsl_runner.sva_sources()
    env = {"GSL_LAYOUT": str(layout), "GSL_COHERENT": str(coherent), "GSL_COHERENT_B": str(coherent)}
    env.update(extra_env or {})
    gsl_runner.run(
        name,
        "tb_pair_coh",
        sources,
        module,
        testcase=testcase,
        parameters={"COHERENT": coherent, "COHERENT_B": coherent, "LAYOUT": layout},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_{module}_{testcase}_{seed}",
        extra_env=env,
    )


# SOAK

@pytest.mark.skipif(not SOAK, reason="the random soak runs only with GSL_SOAK=1 (make soak)")
@pytest.mark.parametrize("build", SOAK_BUILDS)
@pytest.mark.parametrize("seed", SEEDS)
def test_soak(build, seed):
    extra = {name: os.environ[name] for name in ("GSL_SOAK_EPOCHS", "GSL_SOAK_KINDS") if name in os.environ}
    run("cocotb_soak", "soak", BUILDS[build], seed, extra_env=extra)


@pytest.mark.skipif(not SOAK, reason="the random soak runs only with GSL_SOAK=1 (make soak)")
@pytest.mark.parametrize("seed", SEEDS)
def test_soak_cas_race(seed):
    # two agents race on one address only through the switch, as each side of the pair has one peer
    name = "switch_layout1"
    gsl_runner.run(
        name,
        "tb_switch",
        gsl_runner.file_list("gsl_mem.f") + [HERE.parent / "switch" / "tb_switch.v"] + gsl_runner.sva_sources(),
        "cocotb_switch",
        testcase="cas_race",
        parameters={"COHERENT": 0, "LAYOUT": 1},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_soak_cas_race_{seed}",
        extra_env={"GSL_LAYOUT": "1"},
    )


# REGRESSIONS FROM THE SOAK

def test_nak_before_send():
    run("cocotb_soak", "regress_nak_before_send", 0, 1)
