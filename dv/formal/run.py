#!/usr/bin/env python3
"""Run SymbiYosys proofs in parallel and pass only if every one ends in PASS."""

import argparse
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path


def prove(build, sby):
    name = f"{sby.parent.name}_{sby.stem}"
    workdir = build / name
    start = time.monotonic()
    with open(build / f"{name}.log", "w") as log:
        code = subprocess.call(["sby", "-f", "-d", str(workdir), str(sby)],
                               stdout=log, stderr=subprocess.STDOUT)
    status = workdir / "status"
    words = status.read_text().split() if status.is_file() else []
    result = words[0] if words else "NOSTATUS"
    passed = code == 0 and result == "PASS"
    return name, result, passed, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("proofs", nargs="*", type=Path)
    args = parser.parse_args()

    if not args.proofs:
        print("formal: no proof found")
        return 1
    args.build.mkdir(parents=True, exist_ok=True)

    # LONGEST FIRST
    # A proof names its rough seconds in a first-line comment "# seconds N".
    def seconds(path):
        first = path.read_text().splitlines()[0]
        return -int(first.split()[-1]) if first.startswith("# seconds") else 0

    proofs = sorted(args.proofs, key=seconds)
    failed = []
    with ThreadPoolExecutor(args.jobs) as pool:
        for name, result, passed, elapsed in pool.map(lambda sby: prove(args.build, sby), proofs):
            print(f"{name:<40} {result:<10} {elapsed:7.1f} s", flush=True)
            if not passed:
                failed.append(f"{name} {result}")
    # A failure is named again at the end, with the end of its log, so that a
    # shortened record of the run still shows which proof failed and why.
    for entry in failed:
        name = entry.split()[0]
        lines = (args.build / f"{name}.log").read_text(errors="replace").splitlines()
        print(f"--- {name}: last lines of {args.build / name}.log")
        print("\n".join(lines[-15:]))
    print(f"formal: {len(proofs) - len(failed)} passed, {len(failed)} failed"
          + (": " + ", ".join(failed) if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
