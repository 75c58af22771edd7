# Rough single-core seconds of the long cases, matched as node id prefixes. Only
# their order matters, and a case not listed counts as short.
EXPECTED_SECONDS = {
    "dv/time/test_tsync.py::test_agreement": 400,
    "dv/coh/test_coh.py": 150,
    "dv/top/test_completer.py::test_read_rate": 200,
    "dv/top/test_completer.py::test_write_rate": 200,
    "dv/top/test_perf.py": 150,
    "dv/top/test_time.py::test_sync_agreement": 120,
    "dv/switch/test_switch.py": 60,
}


def expected_seconds(item):
    if item.get_closest_marker("skip"):
        return 0
    if any(mark.args and mark.args[0] is True for mark in item.iter_markers("skipif")):
        return 0
    best = ""
    for prefix in EXPECTED_SECONDS:
        if item.nodeid.startswith(prefix) and len(prefix) > len(best):
            best = prefix
    return EXPECTED_SECONDS.get(best, 1)


def pytest_collection_modifyitems(session, config, items):
    # LONGEST FIRST
    # With --maxschedchunk 1, xdist hands each worker two cases to begin with and then
    # one at a time, so the first pairs are matched long with short.
    workers = config.getoption("numprocesses", default=None) or 0
    ordered = sorted(items, key=lambda item: -expected_seconds(item))
    if isinstance(workers, int) and workers > 1 and len(ordered) >= 2 * workers:
        head = ordered[: 2 * workers]
        paired = []
        for index in range(workers):
            paired += [head[index], head[-1 - index]]
        ordered = paired + ordered[2 * workers:]
    items[:] = ordered
