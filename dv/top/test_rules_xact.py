import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_xact"


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_xact_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


# REQUESTER

def test_requester():
    run_cases("requester", {
        "narrow_forms": 301,
        "address_edges": 303,
        "w_before_aw": 315,
        "wlast_from_awlen": 323,
        "local_atomics": 321,
        "local_completions_held": 327,
    })


# IDS AND TAGS

def test_ids_and_tags():
    run_cases("ids_and_tags", {
        "id_reuse_at_once": 305,
        "long_reads_few_tags": 329,
        "write_piece_timeout": 335,
        "id_chains_mixed": 347,
        "every_id": 341,
    })


def test_ids_full_size():
    run_cases("ids_full_size", {
        "id_chains_mixed": 347,
        "every_id": 341,
    }, layout=0)


# COMPLETER AND ATOMICS

def test_completer_and_atomics():
    run_cases("completer_and_atomics", {
        "memory_status_mix": 307,
        "window_change_traffic": 311,
        "same_row_writes": 319,
        "atomic_waits_for_writes": 309,
        "requests_behind_atomic": 317,
        "atomic_retries": 339,
    })


# LINK RESETS

def test_link_resets():
    run_cases("link_resets", {
        "tags_out_at_link_loss": 313,
        "reset_quarantine_tags": 325,
        "atomic_dead_at_link_reset": 343,
    })


