import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_link"


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_link_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


# COUNTERS AND ERROR REPORTING

def test_counters_and_error_reporting():
    run_cases("counters_and_error_reporting", {
        "counters_exact": 401,
        "first_err_held": 403,
    })


# RECEIVER

def test_receiver():
    run_cases("receiver", {
        "dup_window_edges": 405,
        "reserved_header_fields": 431,
        "framing_and_rx_err": 407,
        "nak_timer_repeat": 441,
        "lost_acks_duplicates": 443,
        "replay_followed_without_gap": 451,
        "replay_gap_two_flits": 453,
        "nak_in_discarded_flit": 409,
    })


# NAK CHECK

def test_nak_check():
    run_cases("nak_check", {
        "nak_check_at_first_beat": 457,
    })


# LINK LOSS MID FLIT

def test_link_loss_mid_flit():
    run_cases("link_loss_mid_flit", {
        "half_flit_at_link_loss": 459,
    })


# BRING-UP AND CREDITS

def test_bring_up_and_credits_1():
    run_cases("bring_up_and_credits_1", {
        "link_reset_bring_up_states": 411,
        "credit_count_wrap": 413,
        "bring_up_replays": 423,
        "tsync_replayed_credits": 425,
        "link_up_glitches": 427,
        "replay_depth_limit": 429,
        "retry_limit_in_rstprep": 439,
    })


def test_bring_up_and_credits_2():
    run_cases("bring_up_and_credits_2", {
        "tsync_stops_in_rstprep": 433,
        "credit_overreturn_channels": 435,
        "peer_cap_cleared": 455,
        "cap_request_any_index": 437,
        "grant_waits_for_old_writes": 415,
        "grant_waits_for_old_writes_root": 445,
        "atomic_without_dat_credit": 447,
    })


# REGISTERS

def test_registers():
    run_cases("registers", {
        "ctrl_partial_writes": 417,
        "first_err_same_cycle": 421,
    })


def test_registers_time_sync_bench():
    # the time-sync bench: 100 cycles each way, endpoint 100 ppm slow, K = 9
    run_cases("registers_time_sync_bench", {
        "tb_incr_same_value": 419,
        "tsync_offset_register": 449,
    }, extra_env={"GSL_DELAY": "100", "GSL_PPM": "100", "GSL_K": "9"})


