#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
MAX_WAIVERS = 2
LARGE_MODELS = ("dv/time/", "dv/top/", "dv/coh/", "dv/switch/", "dv/coh_unit/")

sys.path.insert(0, str(ROOT / "dv" / "common"))
import durations  # noqa: E402


# TABLE
def read_table(path):
    comments = []
    rows = []
    header = None
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            comments.append(line)
        elif header is None:
            header = line.split("\t")
        elif line.strip():
            fields = line.split("\t")
            if len(fields) != len(header):
                sys.exit(f"run: {path}: row has {len(fields)} fields, header has {len(header)}: {line}")
            rows.append(dict(zip(header, fields)))
    return comments, header, rows


def write_status(path, results):
    """Rewrite only the status column of the rows that ran."""
    comments, header, rows = read_table(path)
    with open(path, "w") as table:
        for line in comments:
            table.write(line + "\n")
        table.write("\t".join(header) + "\n")
        for row in rows:
            if row["id"] in results:
                row["status"] = results[row["id"]][0]
            table.write("\t".join(row[column] for column in header) + "\n")


def expected_seconds(row, table):
    """Simulation seconds of the row's test if it survives, from the case times of make test."""
    test = row["test"]
    cases = [node for node in table if node == test or node.startswith((test + "::", test + "["))]
    return sum(table[node] for node in cases) if cases else durations.case_seconds(test, table)


def accepted(row):
    return row["note"].startswith(("waived:", "equivalent:"))


# MUTANT COPY
def squeeze(text):
    return " ".join(text.split())


def target_line(row, rtl, strict=False):
    """Index of the mutant's line in a copy of rtl/, or None if the old text is gone.

    Edits above a mutant shift its line. Unless strict, the old text is also
    accepted at another line when it occurs exactly once in the file.
    """
    path = rtl.parent / row["file"]
    if not path.is_file():
        return None
    lines = [squeeze(line) for line in path.read_text().splitlines()]
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index] == squeeze(row["old"]):
        return index
    matches = [number for number, line in enumerate(lines) if line == squeeze(row["old"])]
    if strict or len(matches) != 1:
        return None
    return matches[0]


def make_copy(row, work, strict):
    if work.exists():
        shutil.rmtree(work)
    rtl = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl)
    index = target_line(row, rtl, strict)
    if index is None:
        raise RuntimeError(f"{row['file']}:{row['line']} no longer holds: {row['old']}")
    path = rtl.parent / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # SOURCE NAMES
    # Verilator writes each source's name into the model (coverage points,
    # assertion messages), so a copy under another folder would change every
    # C++ file and defeat the object reuse. Each copied file names its original.
    for source in rtl.rglob("*"):
        if source.suffix in (".v", ".sv", ".vh"):
            original = ROOT / "rtl" / source.relative_to(rtl)
            source.write_text(f'`line 1 "{original}" 0\n' + source.read_text())
    return rtl


def wait_cpu(process, timeout):
    """Exit code (None on time-out) and CPU seconds of the row's pytest and everything it waited for."""
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            return None, 0.0
        time.sleep(0.5)


# RESULT
def failures(report):
    found = []
    for case in ElementTree.parse(report).getroot().iter("testcase"):
        for child in case:
            if child.tag in ("failure", "error"):
                name = f"{case.get('classname', '')}::{case.get('name', '')}"
                found.append((name, (child.get("message") or "") + "\n" + (child.text or "")))
    return found


def in_build(text):
    """A failure raised while building the model, not while simulating it."""
    marked = [line for line in text.splitlines() if line.startswith(">")]
    return bool(marked) and re.search(r"\bbuild\(", marked[-1]) is not None


def run_row(row, build, timeout, strict, reference):
    work = build / row["id"]
    start = time.monotonic()
    try:
        rtl = make_copy(row, work, strict)
    except RuntimeError as error:
        return "error", str(error), 0.0, 0.0

    # A row should name the one case that kills it. The copied objects keep the
    # reference's time stamps, and every case after the first on the same model
    # compiles all of it again (about 80 CPU seconds more in a link or xfr row).
    report = work / "pytest.xml"
    command = [
        sys.executable, "-m", "pytest", row["test"], "-x", "-q",
        "-p", "no:cacheprovider", "-p", "no:xdist", f"--junitxml={report}",
    ]
    env = dict(os.environ, GSL_RTL=str(rtl), GSL_BUILD=str(work))
    if reference.is_dir():
        env["GSL_REFERENCE"] = str(reference)
    with open(work / "pytest.log", "w") as log:
        process = subprocess.Popen(
            command, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT, start_new_session=True
        )
        code, cpu = wait_cpu(process, timeout)
        if code is None:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "error", f"wall-clock timeout after {timeout} s", time.monotonic() - start, cpu
    elapsed = time.monotonic() - start

    if code == 0:
        return "survived", "", elapsed, cpu
    if code != 1 or not report.is_file():
        return "error", f"pytest exit code {code}", elapsed, cpu
    found = failures(report)
    if not found:
        return "error", "pytest failed without a failing test", elapsed, cpu
    name, text = found[0]
    if in_build(text):
        return "error", f"build failed in {name}", elapsed, cpu
    clean(work)
    return "killed", name, elapsed, cpu


def clean(work):
    """Drop the model copies of a killed row, a few hundred MB each; its log and report stay."""
    for path in work.iterdir():
        if path.is_dir():
            shutil.rmtree(path, ignore_errors=True)


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of rtl/ and run the test named for it.")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--skip", nargs="*", default=[], help="leave out these rows (open survivors)")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--reference", type=Path, default=Path(os.environ.get("GSL_BUILD", ROOT / "build")),
                        help="build folder of the unchanged sources, whose objects a row reuses")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per row, seconds")
    parser.add_argument("--record", action="store_true", help="write the results into the status column")
    parser.add_argument("--strict", action="store_true", help="require the old text at the recorded line")
    args = parser.parse_args()

    _, _, rows = read_table(args.table)
    waivers = [row for row in rows if row["note"].startswith("waived:")]
    selected = [
        row for row in rows
        if (args.units is None or row["unit"] in args.units) and (args.ids is None or row["id"] in args.ids)
        and row["id"] not in args.skip
    ]
    if not selected:
        sys.exit("run: no rows selected")

    # Check every line before any build, so a stale table fails at once.
    stale = []
    for row in selected:
        index = target_line(row, ROOT / "rtl", args.strict)
        if index is None:
            stale.append(row)
            print(f"run: {row['id']}: {row['file']}:{row['line']} no longer holds: {row['old']}", file=sys.stderr)
        elif index + 1 != int(row["line"]):
            print(f"run: {row['id']}: line {row['line']} of {row['file']} has moved to {index + 1}")
    if stale:
        sys.exit(2)

    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    results = {}
    # LONGEST FIRST
    # Rows on the pair testbenches and the coherence bench verilate a model of 20 MB
    # or more of C++ (27 CPU seconds for the pair before any compile), so they go
    # ahead of the unit rows, and within each group the rows with the longest tests go first.
    times = durations.read_table()
    order = sorted(selected, key=lambda row: (0 if row["test"].startswith(LARGE_MODELS) else 1,
                                              -expected_seconds(row, times)))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, args.build, args.timeout, args.strict, args.reference.resolve()): row for row in order}
        for future in as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            status, detail, elapsed, cpu = results[row["id"]]
            print(f"{row['id']}  {row['unit']:<12} {status:<9} {elapsed:6.0f} s {cpu:6.0f} s CPU  {detail}",
                  flush=True)

    # SUMMARY
    counts = {}
    for status, _, _, _ in results.values():
        counts[status] = counts.get(status, 0) + 1
    open_rows = [
        row for row in selected if results[row["id"]][0] != "killed" and not accepted(row)
    ]
    with open(args.build / "results.tsv", "w") as summary:
        summary.write("id\tunit\tstatus\tseconds\tcpu_seconds\tdetail\n")
        for row in rows:
            status, detail, elapsed, cpu = results.get(row["id"], ("not run", "", 0.0, 0.0))
            summary.write(f"{row['id']}\t{row['unit']}\t{status}\t{elapsed:.0f}\t{cpu:.0f}\t{detail}\n")
    if args.record:
        write_status(args.table, results)

    print()
    print(f"rows run: {len(selected)} of {len(rows)}, " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    print(f"wall time: {time.monotonic() - started:.0f} s, "
          f"CPU time of the rows: {sum(result[3] for result in results.values()):.0f} s")
    for row in open_rows:
        print(f"open: {row['id']} {results[row['id']][0]} {row['file']}:{row['line']}")
    if len(waivers) > MAX_WAIVERS:
        print(f"run: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed", file=sys.stderr)
        sys.exit(1)
    sys.exit(1 if open_rows else 0)


if __name__ == "__main__":
    main()
