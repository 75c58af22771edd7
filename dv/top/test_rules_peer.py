import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_peer"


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
        test_dir=gsl_runner.BUILD / name / f"run_peer_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": "1"},
    )


# FLITS AND LINK FIELDS

def test_units_outside_messages():
    run("units_outside_messages", seed=601)


def test_init_flit_link_fields():
    run("init_flit_link_fields", seed=603)


def test_flits_in_init():
    run("flits_in_init", seed=605)


def test_spurious_nak():
    run("spurious_nak", seed=607)


def test_discard_and_duplicates():
    run("discard_and_duplicates", seed=647)


def test_replayed_bit_on_new_flits():
    run("replayed_bit_on_new_flits", seed=609)


def test_ack_beyond_sent():
    run("ack_beyond_sent", seed=611)


# GRANTS AND CREDITS

def test_grant_fields_ignored():
    run("grant_fields_ignored", seed=613)


def test_credit_return_in_grant_flit():
    run("credit_return_in_grant_flit", seed=615)


def test_credit_count_back():
    run("credit_count_back", seed=617)


# MESSAGES

def test_grant_in_rstprep():
    run("grant_in_rstprep", seed=645)


def test_coherence_opcodes():
    run("coherence_opcodes", seed=619)


def test_two_ends_per_flit():
    run("two_ends_per_flit", seed=621)


def test_unused_fields_ignored():
    run("unused_fields_ignored", seed=623)


def test_row_address_low_bits():
    run("row_address_low_bits", seed=643)


def test_mgt_payload_count():
    run("mgt_payload_count", seed=625)


# REQUESTS AND COMPLETIONS

def test_unexpected_completion_kinds():
    run("unexpected_completion_kinds", seed=627)


def test_completion_wrong_kind():
    run("completion_wrong_kind", seed=629)


def test_completion_unused_status():
    run("completion_unused_status", seed=649)


def test_completion_wrong_source():
    run("completion_wrong_source", seed=651)


def test_data_completion_error_status():
    run("data_completion_error_status", seed=655)


def test_five_completions_in_flit():
    run("five_completions_in_flit", seed=653)


def test_misaligned_atomic():
    run("misaligned_atomic", seed=631)


def test_request_foreign_destination():
    run("request_foreign_destination", seed=633)


def test_grant_in_cap():
    run("grant_in_cap", seed=635)


# TIME SYNC

def test_tsync_wrong_number():
    run("tsync_wrong_number", seed=637)


# INGRESS AND THE UNIT STREAM

def test_req_ingress_overflow():
    run("req_ingress_overflow", seed=639)


def test_mgt_continues():
    run("mgt_continues", seed=641)
