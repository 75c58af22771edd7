import resource
from pathlib import Path

import pytest

DURATIONS = Path(__file__).resolve().parent / "durations.tsv"
# Rough single-core seconds, matched as node id prefixes, of long cases that the
# table lacks. Any other case missing from it (new, or not yet measured) is placed
# ahead of the short ones, so it cannot end up alone at the tail of the run.
ROUGH_SECONDS = {
    "dv/time/test_tsync.py::test_agreement": 400,
    "dv/coh/test_coh.py": 150,
    "dv/top/test_completer.py::test_read_rate": 200,
    "dv/top/test_completer.py::test_write_rate": 200,
    "dv/top/test_perf.py": 150,
    "dv/top/test_time.py::test_sync_agreement": 120,
    "dv/switch/test_switch.py": 60,
}
UNKNOWN_SECONDS = 60


def read_durations(path=DURATIONS):
    seconds = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            if line and not line.startswith("#"):
                node, value = line.rsplit("\t", 1)
                seconds[node] = float(value)
    return seconds


def expected_seconds(item, table):
    if item.get_closest_marker("skip"):
        return 0
    if any(mark.args and mark.args[0] is True for mark in item.iter_markers("skipif")):
        return 0
    if item.nodeid in table:
        return table[item.nodeid]
    prefixes = [prefix for prefix in ROUGH_SECONDS if item.nodeid.startswith(prefix)]
    return ROUGH_SECONDS[max(prefixes, key=len)] if prefixes else UNKNOWN_SECONDS


def pytest_collection_modifyitems(session, config, items):
    # LONGEST FIRST
    # With --maxschedchunk 1, xdist hands each worker two cases to begin with and then
    # one at a time, always keeping one case queued behind the running one. Each of the
    # longest cases is therefore paired with one of the shortest, so that no long case
    # waits at the start behind another. A run without workers (a mutant row, say)
    # keeps the file order.
    workers = config.getoption("numprocesses", default=None) or 0
    if not isinstance(workers, int) or workers < 2:
        return
    table = read_durations()
    ordered = sorted(items, key=lambda item: -expected_seconds(item, table))
    if len(ordered) >= 2 * workers:
        longest, shortest = ordered[:workers], ordered[-workers:]
        paired = []
        for index in range(workers):
            paired += [longest[index], shortest[-1 - index]]
        ordered = paired + ordered[workers:-workers]
    items[:] = ordered


# CASE TIME
# Each case reports the CPU seconds it used as the junit property cpu_seconds, from
# which dv/common/durations.py writes the table above. They include the model build
# when the case was the first to need it, so in the next run that case starts early
# and the build is not left to the end.
def cpu_seconds():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_call(item):
    start = cpu_seconds()
    yield
    item.user_properties.append(("cpu_seconds", f"{cpu_seconds() - start:.1f}"))
