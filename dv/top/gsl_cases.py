import os
import xml.etree.ElementTree as ElementTree

# Several cases can share one simulation, each at its own seed. The runner is then given
# the names and this variable their seeds, as name=seed pairs separated by commas.
SEEDS = "GSL_CASE_SEEDS"


# COCOTB SIDE

def seed():
    """The seed of the running case."""
    default = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))
    table = os.environ.get(SEEDS)
    if not table:
        return default
    import cocotb.task

    # cocotb names the main task of a test "Test <name>"
    name = cocotb.task.current_task().get_name().removeprefix("Test ")
    seeds = dict(pair.split("=") for pair in table.split(","))
    if name not in seeds:
        raise RuntimeError(f"case {name} has no seed in {SEEDS}")
    return int(seeds[name])


# PYTEST SIDE

def run(build_name, toplevel, sources, module, cases, test_dir, parameters, extra_env):
    """Run cases (a dict of name and seed) in one simulation, and name those that failed.

    Under pytest the cocotb runner ends a failed run with SystemExit, which is caught here.
    """
    import gsl_runner

    names = list(cases)
    first = cases[names[0]]
    environment = dict(extra_env)
    environment[SEEDS] = ",".join(f"{name}={value}" for name, value in cases.items())
    build_dir = gsl_runner.BUILD / build_name
    coverage = gsl_runner.coverage_file(build_dir, module, "all", first)
    results = build_dir / f"results_{coverage.stem}.xml"
    try:
        gsl_runner.run(build_name, toplevel, sources, module, testcase=names, parameters=parameters, seed=first,
                       test_dir=test_dir, extra_env=environment)
    except (AssertionError, SystemExit) as failure:
        failed = [name for name, passed in outcomes(results).items() if not passed]
        raise AssertionError(f"{module}: failed {', '.join(failed) or 'before any case ran'}") from failure
    missing = sorted(set(names) - set(outcomes(results)))
    assert not missing, f"{module}: cases {', '.join(missing)} did not run"


def outcomes(results):
    """Pass or fail of every case in a cocotb results file, by name."""
    if not results.is_file():
        return {}
    passed = {}
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        passed[case.get("name")] = case.find("failure") is None and case.find("error") is None
    return passed
