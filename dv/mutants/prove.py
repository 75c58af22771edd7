#!/usr/bin/env python3
import argparse
import json
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

import run

HERE = Path(__file__).resolve().parent

SIDE = """read_slang -I {rtl} {files} --top {top} {params}
hierarchy -check -top {top}
proc
flatten
memory
opt_clean
setundef -zero
rename {top} {side}
design -stash {side}
"""

MITER = """design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs gold gate miter
hierarchy -top miter
opt_clean
setundef -zero
write_rtlil {raw}
write_json {json}
"""

SBY = """[options]
mode prove
{options}
[engines]
{engine}

[script]
read_rtlil miter.il
prep -top miter
techmap
opt -fast
setundef -zero

[files]
miter.il
"""


# MITER
def sources(rtl, patterns, extra):
    names = sorted({path.name for pattern in patterns for path in (run.ROOT / "rtl").glob(pattern)})
    return " ".join([str(rtl / name) for name in names] + [str(path) for path in extra])


def rtlil_name(name):
    return name if name.startswith("$") else "\\" + name


def flop_twins(netlist):
    """Gate flops whose every bit has a gold flop of the same register name."""
    module = netlist["modules"]["miter"]
    public = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for index, bit in enumerate(net["bits"]):
            public.setdefault(bit, (name, index))

    twins = {}
    unmatched = 0
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if not (kind.startswith("$") and ("dff" in kind or kind == "$ff")):
            continue
        bits = [public.get(bit, ("", 0)) for bit in cell["connections"]["Q"]]
        if not all(net.startswith("gate.") for net, _ in bits):
            continue
        gold = [("gold." + net[len("gate."):], index) for net, index in bits]
        known = all(
            net in module["netnames"] and index < len(module["netnames"][net]["bits"]) for net, index in gold
        )
        if known:
            twins[rtlil_name(name)] = gold
        else:
            unmatched += 1
    return twins, unmatched


def sigspec(bits):
    return "{ " + " ".join(f"\\{name} [{index}]" for name, index in reversed(bits)) + " }"


def cell(kind, name, params, connections):
    lines = [f"  cell {kind} {name}"]
    lines += [f"    parameter \\{key} {value}" for key, value in params.items()]
    lines += [f"    connect \\{port} {signal}" for port, signal in connections.items()]
    return lines + ["  end"]


def build_proof(raw, twins, reset):
    """Rewrite the miter so that both sides start from one state and are reset in the first cycle.

    Every gate flop shows its gold twin's value in the first cycle, so both
    sides start from the same arbitrary state without an assumption. The
    reset input is forced in that cycle, and the outputs must agree in every
    later one.
    """
    text = raw.read_text().splitlines()
    start = next(i for i, line in enumerate(text) if line.strip() == "module \\miter")
    end = next(i for i in range(start, len(text)) if text[i] == "end")
    body = text[start:end]
    wires = []
    added = []
    if reset:
        reset_wire = "\\in_" + reset
        declared = [i for i, line in enumerate(body)
                    if line.split()[:1] == ["wire"] and line.split()[-1] == reset_wire]
        if len(declared) != 1:
            raise RuntimeError(f"no reset input {reset}")
        body[declared[0]] = body[declared[0]][: -len(reset_wire)] + "$proof$reset_port"
        wires += ["  wire " + reset_wire]
        added += cell("$or", "$proof$reset", {"A_SIGNED": 0, "A_WIDTH": 1, "B_SIGNED": 0, "B_WIDTH": 1, "Y_WIDTH": 1},
                      {"A": "$proof$reset_port", "B": "$proof$init", "Y": reset_wire})

    # GATE FLOPS SHOW THE GOLD STATE IN THE FIRST CYCLE
    current = None
    count = 0
    for i, line in enumerate(body):
        words = line.split()
        if words[:1] == ["cell"]:
            current = words[2]
        elif words[:1] == ["end"]:
            current = None
        elif current in twins and words[:2] == ["connect", "\\Q"]:
            gold = twins[current]
            own = line.split("connect \\Q ", 1)[1]
            width = len(gold)
            body[i] = f"    connect \\Q $proof$q{count}"
            wires += [f"  wire width {width} $proof$q{count}"]
            added += cell("$mux", f"$proof$mux{count}", {"WIDTH": width},
                          {"A": f"$proof$q{count}", "B": sigspec(gold), "S": "$proof$init", "Y": own})
            count += 1
    if count != len(twins):
        raise RuntimeError(f"rewired {count} of {len(twins)} gate flops")

    wires += ["  wire $proof$init", "  wire $proof$later", "  wire $proof$same"]
    added += cell("$initstate", "$proof$initstate", {}, {"Y": "$proof$init"})
    added += cell("$not", "$proof$not_init", {"A_SIGNED": 0, "A_WIDTH": 1, "Y_WIDTH": 1},
                  {"A": "$proof$init", "Y": "$proof$later"})
    added += cell("$not", "$proof$not_trigger", {"A_SIGNED": 0, "A_WIDTH": 1, "Y_WIDTH": 1},
                  {"A": "\\trigger", "Y": "$proof$same"})
    added += cell("$assert", "$proof$outputs", {}, {"A": "$proof$same", "EN": "$proof$later"})
    # RTLIL wants every wire declared before its first use.
    return "\n".join(text[:start] + body[:1] + wires + body[1:] + added + text[end:]) + "\n"


def run_logged(command, log, cwd, timeout):
    """Exit code of the command, or None when it ran past the timeout."""
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=max(timeout, 1))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Prove one mutant equivalent to the product with a SymbiYosys miter.")
    parser.add_argument("id")
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", nargs="*", default=["gsl_*.v"], help="source globs under rtl/")
    parser.add_argument("--wrapper", nargs="*", default=[], help="extra sources under dv/mutants/")
    parser.add_argument("--set", nargs="*", default=[], help="parameter overrides, NAME=VALUE")
    parser.add_argument("--reset", default="rst", help="reset input forced in the first cycle, empty for none")
    parser.add_argument("--engine", default="abc scorr; pdr")
    parser.add_argument("--options", nargs="*", default=[], help="sby options, NAME=VALUE")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit, seconds")
    parser.add_argument("--build", type=Path, default=run.ROOT / "build" / "proofs")
    args = parser.parse_args()

    _, _, rows = run.read_table(run.TABLE)
    row = next((r for r in rows if r["id"] == args.id), None)
    if row is None:
        sys.exit(f"prove: no row {args.id}")
    work = args.build.resolve() / "_".join([args.id] + args.set)
    if work.exists():
        shutil.rmtree(work)
    gate = run.make_copy(row, work / "mutant", strict=False)
    gold = run.ROOT / "rtl"
    wrapper = [HERE / name for name in args.wrapper]
    params = " ".join(f"-G {item}" for item in args.set)
    started = time.monotonic()

    script = ""
    for side, rtl in (("gold", gold), ("gate", gate)):
        script += SIDE.format(rtl=rtl, files=sources(rtl, args.files, wrapper), params=params, top=args.top, side=side)
    script += MITER.format(raw=work / "raw.il", json=work / "raw.json")
    (work / "miter.ys").write_text(script)
    built = run_logged(["yosys", "-q", "-s", str(work / "miter.ys")], work / "yosys.log", work, args.timeout)
    if built != 0:
        print(f"{args.id}  error      miter did not build, see {work / 'yosys.log'}")
        sys.exit(1)

    twins, unmatched = flop_twins(json.loads((work / "raw.json").read_text()))
    (work / "miter.il").write_text(build_proof(work / "raw.il", twins, args.reset))
    options = "\n".join(" ".join(item.split("=", 1)) for item in args.options)
    (work / "proof.sby").write_text(SBY.format(options=options, engine=args.engine))

    left = args.timeout - (time.monotonic() - started)
    code = run_logged(["sby", "-f", "-d", str(work / "proof"), str(work / "proof.sby")], work / "sby.log", work, left)
    output = (work / "sby.log").read_text()
    elapsed = time.monotonic() - started

    status = "undecided"
    if code is None:
        status = f"timeout after {args.timeout} s"
    elif code == 0 and "DONE (PASS" in output:
        status = "equivalent"
    elif "DONE (FAIL" in output:
        status = "different"
    print(f"{args.id}  {status:<10} {elapsed:6.0f} s  {args.top} {' '.join(args.set)}  "
          f"{len(twins)} flops matched, {unmatched} not")
    sys.exit(0 if status == "equivalent" else 1)


if __name__ == "__main__":
    main()
