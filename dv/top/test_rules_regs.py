import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_regs"


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_rules_regs_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


# REGISTERS AND INTERRUPTS

def test_registers_and_interrupts():
    run_cases("registers_and_interrupts", {
        "registers_across_link_reset": 501,
        "irq_follows_masks": 503,
        "counter_clear_any_strobe": 505,
    })


# TIMEBASE

def test_timebase():
    run_cases("timebase", {
        "tsync_number_wrap": 507,
        "tsync_j_limit": 509,
        "timebase_kept_across_link_reset": 511,
    })


# BRING-UP AND RESET-PREPARE

def test_bring_up_and_reset_prepare_1():
    run_cases("bring_up_and_reset_prepare_1", {
        "rstprep_outside_active": 513,
        "cap_answered_in_rstprep": 515,
        "bring_up_root_b": 517,
        "no_root_stays_in_boot": 519,
        "rstprep_both_sides": 521,
        "tb_frac_read_one_time": 523,
        "atom_peak_after_write": 525,
        "timeout_pulses": 527,
    })


def test_bring_up_and_reset_prepare_2():
    run_cases("bring_up_and_reset_prepare_2", {
        "init_seen_in_active": 529,
        "rstprep_written_in_rstprep": 531,
        "ignored_nak_records_nothing": 533,
        "link_hold_exact": 535,
        "quar_thresh_written_down": 537,
        "tag_timeout_written": 539,
        "retry_limit_written_down": 541,
    })


def test_bring_up_and_reset_prepare_3():
    run_cases("bring_up_and_reset_prepare_3", {
        "link_hold_written_down": 543,
        "link_hold_written_up": 545,
        "nak_timer_written": 547,
        "replay_timer_written": 549,
        "tsync_k_written_down": 551,
        "reset_quar_written_during": 553,
    })


# AGENT ID IN USE

def test_agent_id_in_use():
    run_cases("agent_id_in_use", {
        "agent_written_in_active": 555,
    })


# MANAGEMENT HANDSHAKES

def test_poisoned_handshakes():
    run_cases("poisoned_handshakes", {
        "poisoned_capability_messages": 557,
        "poisoned_rstprep_messages": 559,
    })


def test_rstprep_request_in_cap():
    run_cases("rstprep_request_in_cap", {
        "rstprep_req_in_cap": 561,
        "rstprep_req_in_rstprep": 563,
    })
