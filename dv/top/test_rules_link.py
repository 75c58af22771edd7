import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_link"


def run(testcase, seed, extra_env=None):
    # same build as the other top-level tests
    name = "top_layout1"
    gsl_runner.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": 1},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_rules_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": "1", **(extra_env or {})},
    )


# COUNTERS AND ERROR REPORTING

def test_counters_exact():
    run("counters_exact", seed=401)


def test_first_err_held():
    run("first_err_held", seed=403)


# RECEIVER

def test_dup_window_edges():
    run("dup_window_edges", seed=405)


def test_reserved_header_fields():
    run("reserved_header_fields", seed=431)


def test_framing_and_rx_err():
    run("framing_and_rx_err", seed=407)


def test_nak_timer_repeat():
    run("nak_timer_repeat", seed=441)


def test_lost_acks_duplicates():
    run("lost_acks_duplicates", seed=443)


def test_replay_followed_without_gap():
    run("replay_followed_without_gap", seed=451)


def test_replay_gap_two_flits():
    run("replay_gap_two_flits", seed=453)


def test_nak_in_discarded_flit():
    run("nak_in_discarded_flit", seed=409)


# BRING-UP AND CREDITS

def test_link_reset_bring_up_states():
    run("link_reset_bring_up_states", seed=411)


def test_credit_count_wrap():
    run("credit_count_wrap", seed=413)


def test_bring_up_replays():
    run("bring_up_replays", seed=423)


def test_tsync_replayed_credits():
    run("tsync_replayed_credits", seed=425)


def test_link_up_glitches():
    run("link_up_glitches", seed=427)


def test_replay_depth_limit():
    run("replay_depth_limit", seed=429)


def test_retry_limit_in_rstprep():
    run("retry_limit_in_rstprep", seed=439)


def test_tsync_stops_in_rstprep():
    run("tsync_stops_in_rstprep", seed=433)


def test_credit_overreturn_channels():
    run("credit_overreturn_channels", seed=435)


def test_peer_cap_cleared():
    run("peer_cap_cleared", seed=455)


def test_cap_request_any_index():
    run("cap_request_any_index", seed=437)


def test_grant_waits_for_old_writes():
    run("grant_waits_for_old_writes", seed=415)


def test_grant_waits_for_old_writes_root():
    run("grant_waits_for_old_writes_root", seed=445)


def test_atomic_without_dat_credit():
    run("atomic_without_dat_credit", seed=447)


# REGISTERS

def test_ctrl_partial_writes():
    run("ctrl_partial_writes", seed=417)


def test_tb_incr_same_value():
    # the time-sync bench: 100 cycles each way, endpoint 100 ppm slow, K = 9
    run("tb_incr_same_value", seed=419, extra_env={"GSL_DELAY": "100", "GSL_PPM": "100", "GSL_K": "9"})


def test_first_err_same_cycle():
    run("first_err_same_cycle", seed=421)


def test_tsync_offset_register():
    run("tsync_offset_register", seed=449, extra_env={"GSL_DELAY": "100", "GSL_PPM": "100", "GSL_K": "9"})
