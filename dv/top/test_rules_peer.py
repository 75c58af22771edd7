import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_peer"


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_peer_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


# FLITS AND LINK FIELDS

def test_flits_and_link_fields():
    run_cases("flits_and_link_fields", {
        "units_outside_messages": 601,
        "init_flit_link_fields": 603,
        "flits_in_init": 605,
        "spurious_nak": 607,
        "discard_and_duplicates": 647,
        "replayed_bit_on_new_flits": 609,
        "ack_beyond_sent": 611,
    })


# GRANTS AND CREDITS

def test_grants_and_credits():
    run_cases("grants_and_credits", {
        "grant_fields_ignored": 613,
        "credit_return_in_grant_flit": 615,
        "credit_count_back": 617,
    })


# MESSAGES

def test_messages():
    run_cases("messages", {
        "grant_in_rstprep": 645,
        "coherence_opcodes": 619,
        "two_ends_per_flit": 621,
        "unused_fields_ignored": 623,
        "row_address_low_bits": 643,
        "mgt_payload_count": 625,
    })


# REQUESTS AND COMPLETIONS

def test_requests_and_completions():
    run_cases("requests_and_completions", {
        "unexpected_completion_kinds": 627,
        "completion_wrong_kind": 629,
        "completion_unused_status": 649,
        "completion_wrong_source": 651,
        "data_completion_error_status": 655,
        "five_completions_in_flit": 653,
        "misaligned_atomic": 631,
        "request_foreign_destination": 633,
        "grant_in_cap": 635,
        "tsync_wrong_number": 637,
    })


# INGRESS AND THE UNIT STREAM

def test_ingress_and_the_unit_stream():
    run_cases("ingress_and_the_unit_stream", {
        "req_ingress_overflow": 639,
        "mgt_continues": 641,
    })


# WINDOW TABLE AND ARRIVAL ORDER

def test_window_table_and_arrival_order():
    run_cases("window_table_and_arrival_order", {
        "window_write_between_lookups": 657,
    })
