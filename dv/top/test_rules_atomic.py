import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_atomic"


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_atomic_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


def test_atomics_1():
    run_cases("atomics_1", {
        "race_one_word": 601,
        "plain_beside_locked": 603,
        "local_write_exclusive": 605,
        "local_write_no_exclusive": 607,
        "atomics_across_link_reset": 609,
    })


def test_atomics_2():
    run_cases("atomics_2", {
        "atomics_at_window_edges": 611,
        "atomic_registers_in_flight": 613,
        "lanes_behind_held_row": 615,
        "full_table_at_link_reset": 617,
        "atomic_timeout_late": 619,
        "atomics_under_replay": 621,
    })


