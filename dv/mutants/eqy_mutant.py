#!/usr/bin/env python3
import argparse
import subprocess
import sys
from pathlib import Path

import run

SCRIPT = """[gold]
read_verilog -sv -I {gold} {gold_files}
chparam {params} {top}
prep -flatten -top {top}
memory_map
opt_clean

[gate]
read_verilog -sv -I {gate} {gate_files}
chparam {params} {top}
prep -flatten -top {top}
memory_map
opt_clean

{match}[strategy sat]
use sat
depth {depth}

[strategy sby]
use sby
depth {depth}
engine smtbmc bitwuzla
"""


def main():
    parser = argparse.ArgumentParser(description="Prove one mutant equivalent to the product with eqy.")
    parser.add_argument("id")
    parser.add_argument("--top", required=True)
    parser.add_argument("--set", nargs="*", default=[], help="parameter overrides, NAME=VALUE")
    parser.add_argument("--files", nargs="*", default=["gsl_*.v"], help="source globs under rtl/")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--nomatch", nargs="*", default=[], help="nets left to the enclosing partition")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", type=Path, default=run.ROOT / "build" / "eqy")
    args = parser.parse_args()

    _, _, rows = run.read_table(run.TABLE)
    row = next((r for r in rows if r["id"] == args.id), None)
    if row is None:
        sys.exit(f"eqy_mutant: no row {args.id}")
    work = args.build.resolve() / args.id
    gate = run.make_copy(row, work / "mutant", strict=True)
    gold = run.ROOT / "rtl"

    def sources(rtl):
        names = sorted({path.name for pattern in args.files for path in gold.glob(pattern)})
        return " ".join(str(rtl / name) for name in names)

    params = " ".join(f"-set {item.split('=')[0]} {item.split('=')[1]}" for item in args.set)
    match = ""
    if args.nomatch:
        names = " ".join(args.nomatch)
        match = f"[match {args.top}]\ngold-nomatch {names}\ngate-nomatch {names}\n\n"
    script = work / f"{args.id}.eqy"
    script.write_text(SCRIPT.format(gold=gold, gate=gate, gold_files=sources(gold), gate_files=sources(gate),
                                    params=params, top=args.top, match=match, depth=args.depth))
    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"), str(script)])
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
