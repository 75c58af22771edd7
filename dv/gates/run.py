#!/usr/bin/env python3
import argparse
import os
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
for folder in (HERE, ROOT / "dv" / "top", ROOT / "dv" / "model", ROOT / "dv" / "common"):
    sys.path.insert(0, str(folder))

from cocotb_tools.runner import get_results, get_runner  # noqa: E402

import gsl_runner  # noqa: E402

STDCELL = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
MODULE = re.compile(r"^module\s+(\w+)", re.M)


def write_changed(path, text):
    """Write only a changed file, so that the Icarus build is reused when nothing changed."""
    if not path.exists() or path.read_text() != text:
        path.write_text(text)
    return path


def netlist(synth, out):
    """One file of the unit netlists and the glue of gsl_top, every module renamed gates_*."""
    units = (synth / "jobs").read_text().split()
    text = "\n".join((synth / f"{unit}.v").read_text() for unit in units)
    names = sorted({name for name in MODULE.findall(text) if name.startswith("gsl_")})
    if "gsl_top" not in names:
        raise SystemExit(f"no gsl_top in the netlists of {synth}")
    text = re.sub(r"\b(" + "|".join(names) + r")\b", r"gates_\1", text)
    # The pair testbench sets these two on each instance.
    text = re.sub(r"^(module gates_gsl_top\b)", r"\1 #(parameter COHERENT = 0, parameter LAYOUT = 1)", text,
                  flags=re.M)
    out.mkdir(parents=True, exist_ok=True)
    return write_changed(out / "gsl_top_gates.v", text)


def cells(names):
    return [STDCELL / name for name in names]


def reset_check(gates, out):
    models = sorted(STDCELL.glob("*RVT*.v")) + cells(["empty.v"])
    runner = get_runner("icarus")
    runner.build(
        sources=[*models, ROOT / "dv" / "ram" / "fakeram_models.v", gates],
        hdl_toplevel="gates_gsl_top",
        build_dir=out / "reset",
        timescale=("1ps", "1ps"),
    )
    results = out / "reset" / "results.xml"
    runner.test(test_module="cocotb_reset", hdl_toplevel="gates_gsl_top", build_dir=out / "reset",
                test_dir=out / "reset", results_xml=str(results))
    check(results)


def random_macros(out):
    """The RAM macro models with contents and read data at random from time zero, like the flip-flops."""
    text = (ROOT / "dv" / "ram" / "fakeram_models.v").read_text()

    def words(width):
        return "{" + str((width + 31) // 32) + "{$random}}"

    def fill(module):
        read = re.search(r"output reg \[(\d+):0\] (\w+)", module)
        memory = re.search(r"^(\s*)reg \[(\d+):0\] (\w+)\[0:(\d+)\];$", module, flags=re.M)
        if not read or not memory:
            raise SystemExit("unexpected RAM macro model: " + module.splitlines()[0])
        indent, width, name, last = memory.group(1), int(memory.group(2)) + 1, memory.group(3), memory.group(4)
        lines = [memory.group(0),
                 f"{indent}integer word;",
                 f"{indent}initial {read.group(2)} = {words(int(read.group(1)) + 1)};",
                 f"{indent}initial for (word = 0; word <= {last}; word = word + 1) {name}[word] = {words(width)};"]
        return module.replace(memory.group(0), "\n".join(lines))
    body = re.sub(r"^module\b.*?^endmodule$", lambda match: fill(match.group(0)), text, flags=re.M | re.S)
    return write_changed(out / "fakeram_random.v", body)


def pair_test(gates, out, testcase):
    # Plain flip-flops with a random start replace the library's, and only the
    # netlist instance uses the cell and macro models.
    models = [path for path in sorted(STDCELL.glob("*RVT*.v")) if "_SEQ_" not in path.name]
    models += cells(["empty.v"]) + [HERE / "cells.v", random_macros(out)]
    bench = (ROOT / "dv" / "top" / "tb_pair.v").read_text()
    bench, count = re.subn(r"\bgsl_top(\s*#\((?:[^()]|\([^()]*\))*\)\s*u_a\b)", r"gates_gsl_top\1", bench)
    if count != 1:
        raise SystemExit("instance u_a not found in tb_pair")
    write_changed(out / "tb_pair.v", bench)
    sources = gsl_runner.file_list("gsl_mem.f") + [out / "tb_pair.v"] + models + [gates]
    runner = get_runner("icarus")
    runner.build(
        sources=sources,
        includes=[ROOT / "rtl"],
        hdl_toplevel="tb_pair",
        parameters={"COHERENT": 0, "LAYOUT": 1},
        build_dir=out / "pair",
        timescale=("1ps", "1ps"),
    )
    results = out / "pair" / f"results_{testcase}.xml"
    runner.test(test_module="cocotb_pair", hdl_toplevel="tb_pair", testcase=testcase, build_dir=out / "pair",
                test_dir=out / "pair" / f"run_{testcase}", extra_env={"GSL_LAYOUT": "1"}, seed=1,
                results_xml=str(results))
    check(results)


def check(results):
    total, failed = get_results(results)
    if total == 0 or failed:
        raise SystemExit(f"{results}: {failed} of {total} failed")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("synth", type=Path, help="make synth output of the memory build at LAYOUT=1")
    parser.add_argument("out", type=Path)
    parser.add_argument("step", choices=["reset", "pair"])
    parser.add_argument("--testcase", default="short_traffic")
    args = parser.parse_args()
    out = args.out.resolve()
    gates = netlist(args.synth.resolve(), out)
    if args.step == "reset":
        reset_check(gates, out)
    else:
        pair_test(gates, out, args.testcase)


if __name__ == "__main__":
    main()
