import resource
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent / "common"))
from durations import case_seconds, read_table  # noqa: E402


def expected_seconds(item, table):
    if item.get_closest_marker("skip"):
        return 0
    if any(mark.args and mark.args[0] is True for mark in item.iter_markers("skipif")):
        return 0
    return case_seconds(item.nodeid, table)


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
    table = read_table()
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
# which dv/common/durations.py writes dv/durations.tsv. They include the model build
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
