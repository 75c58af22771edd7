import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_regs"


def run(testcase, seed):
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
        extra_env={"GSL_LAYOUT": "1"},
    )


# REGISTERS AND INTERRUPTS

def test_registers_across_link_reset():
    run("registers_across_link_reset", seed=501)


def test_irq_follows_masks():
    run("irq_follows_masks", seed=503)


def test_counter_clear_any_strobe():
    run("counter_clear_any_strobe", seed=505)


# TIMEBASE

def test_tsync_number_wrap():
    run("tsync_number_wrap", seed=507)


def test_tsync_j_limit():
    run("tsync_j_limit", seed=509)


def test_timebase_kept_across_link_reset():
    run("timebase_kept_across_link_reset", seed=511)


# BRING-UP AND RESET-PREPARE

def test_rstprep_outside_active():
    run("rstprep_outside_active", seed=513)


def test_cap_answered_in_rstprep():
    run("cap_answered_in_rstprep", seed=515)


def test_bring_up_root_b():
    run("bring_up_root_b", seed=517)


def test_no_root_stays_in_boot():
    run("no_root_stays_in_boot", seed=519)


def test_rstprep_both_sides():
    run("rstprep_both_sides", seed=521)


def test_tb_frac_read_one_time():
    run("tb_frac_read_one_time", seed=523)


def test_atom_peak_after_write():
    run("atom_peak_after_write", seed=525)


def test_timeout_pulses():
    run("timeout_pulses", seed=527)


def test_init_seen_in_active():
    run("init_seen_in_active", seed=529)


def test_rstprep_written_in_rstprep():
    run("rstprep_written_in_rstprep", seed=531)


def test_ignored_nak_records_nothing():
    run("ignored_nak_records_nothing", seed=533)


def test_link_hold_exact():
    run("link_hold_exact", seed=535)


def test_quar_thresh_written_down():
    run("quar_thresh_written_down", seed=537)


def test_tag_timeout_written():
    run("tag_timeout_written", seed=539)


def test_retry_limit_written_down():
    run("retry_limit_written_down", seed=541)


def test_link_hold_written_down():
    run("link_hold_written_down", seed=543)


def test_link_hold_written_up():
    run("link_hold_written_up", seed=545)


def test_nak_timer_written():
    run("nak_timer_written", seed=547)


def test_replay_timer_written():
    run("replay_timer_written", seed=549)


def test_tsync_k_written_down():
    run("tsync_k_written_down", seed=551)


def test_reset_quar_written_during():
    run("reset_quar_written_during", seed=553)
