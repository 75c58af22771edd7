import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "top", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_switch.v"]


def run(testcase, seed):
    name = "switch_layout1"
    gsl_runner.run(
        name,
        "tb_switch",
        SOURCES + gsl_runner.sva_sources(),
        "cocotb_switch",
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": 1},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": "1"},
    )


def test_routing():
    run("routing", seed=101)


def test_cas_race():
    run("cas_race", seed=103)


def test_hazard_full():
    run("hazard_full", seed=107)


def test_atomics_link_reset():
    run("atomics_link_reset", seed=109)


def test_atomics_rst_requester():
    run("atomics_rst_requester", seed=113)


def test_atomics_rst_completer():
    run("atomics_rst_completer", seed=127)


def test_stale_response():
    run("stale_response", seed=131)


def test_per_id_order():
    run("per_id_order", seed=137)


def test_routing_corrupted():
    run("routing_corrupted", seed=139)


def test_starve_slow_destination():
    run("starve_slow_destination", seed=149)


def test_starve_held_egress():
    run("starve_held_egress", seed=151)


def test_least_credits():
    run("least_credits", seed=157)


def test_starve_replay():
    run("starve_replay", seed=163)


def test_starve_link_reset():
    run("starve_link_reset", seed=167)


def test_starve_responses():
    run("starve_responses", seed=173)


def test_starve_destination_reset():
    run("starve_destination_reset", seed=179)


def test_dat_starved_reads():
    run("dat_starved_reads", seed=181)


def test_starve_destination_rst():
    run("starve_destination_rst", seed=191)


def test_starve_random():
    run("starve_random", seed=193)
