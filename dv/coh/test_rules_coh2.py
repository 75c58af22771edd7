import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "top", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

MODULE = "cocotb_rules_coh2"


def run(testcase, seed, coherent_b=1, layout=1):
    name = f"coh1{coherent_b}_layout{layout}"
    sources = gsl_runner.file_list("gsl_coh.f") + [HERE / "tb_pair_coh.v"] + gsl_runner.sva_sources()
    gsl_runner.run(
        name,
        "tb_pair_coh",
        sources,
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": 1, "COHERENT_B": coherent_b, "LAYOUT": layout},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_rules2_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": str(layout), "GSL_COHERENT": "1", "GSL_COHERENT_B": str(coherent_b)},
    )


# TRANSMIT ORDER AND RATE

def test_snoop_behind_gos_many_lines():
    run("snoop_behind_gos_many_lines", seed=401)


def test_snoop_behind_waiting_go():
    run("snoop_behind_waiting_go", seed=423)


def test_snoop_pool_order():
    run("snoop_pool_order", seed=425)


def test_go_snoop_interleaved_full_rate():
    run("go_snoop_interleaved_full_rate", seed=403)


def test_coh_quiet_link_edges():
    run("coh_quiet_link_edges", seed=405)


def test_coh_fields_at_limits():
    run("coh_fields_at_limits", seed=415)


# RECEIVE SIDE

def test_rx_held_each_channel():
    run("rx_held_each_channel", seed=407)


@pytest.mark.parametrize("layout", [1, 0])
def test_snoops_taken_snp_held(layout):
    run("snoops_taken_snp_held", seed=433, layout=layout)


def test_snoop_counts_go_in_its_flit():
    run("snoop_counts_go_in_its_flit", seed=417)


# RESETS AND LINK STATE

def test_link_reset_every_stage():
    run("link_reset_every_stage", seed=409)


def test_link_reset_at_grant():
    run("link_reset_at_grant", seed=419)


def test_rst_first_cycle_coh():
    run("rst_first_cycle_coh", seed=429)


def test_coh_drop_during_bringup():
    run("coh_drop_during_bringup", seed=421)


def test_go_snoop_one_cycle_link_down():
    run("go_snoop_one_cycle_link_down", seed=431)


# COHERENT REQUESTS AND MEMORY-BUILD PEERS

def test_coherent_window_edges():
    run("coherent_window_edges", seed=411)


def test_memory_peer_coherent_requests():
    run("memory_peer_coherent_requests", seed=413, coherent_b=0)


def test_coh_opcode_at_memory_build():
    run("coh_opcode_at_memory_build", seed=427, coherent_b=0)


def test_coh_agent_id_regrant():
    run("coh_agent_id_regrant", seed=435)


def test_go_counts_across_replay():
    run("go_counts_across_replay", seed=437)
