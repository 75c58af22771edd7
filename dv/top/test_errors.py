import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_errors"


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_errors_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


# TIMEOUTS AND QUARANTINE

def test_timeouts_and_quarantine():
    run_cases("timeouts_and_quarantine", {
        "quarantine_threshold": 211,
        "write_timeout_late": 213,
    })


# LINK LAYER

def test_link_layer():
    run_cases("link_layer", {
        "retry_limit": 217,
        "link_loss_mid_burst": 219,
        "link_loss_mid_replay_sender": 221,
        "link_loss_mid_replay_receiver": 223,
        "link_en_cleared": 227,
        "window_permissions": 229,
    })


# MANAGEMENT AND TIME SYNC

def test_management_and_time_sync():
    run_cases("management_and_time_sync", {
        "mgt_poison_every_type": 231,
        "tsync_stale": 233,
    })


# FIRST ACCESS AFTER A LINK RESET

def test_first_access_after_a_link_reset():
    run_cases("first_access_after_a_link_reset", {
        "ar_first_cycle": 237,
        "protocol_errors": 239,
        "rst_root_alone": 241,
    })


# ATOMICS

def test_atomics():
    run_cases("atomics", {
        "hazard_table_full": 243,
        "tsync_lost_every_exchange": 247,
        "retry_limit_timer": 249,
        "rstprep_timeout": 253,
        "completer_link_loss": 259,
        "link_loss_bring_up": 261,
        "quarantine_reset_value": 267,
        "unexpected_completion": 269,
    })


