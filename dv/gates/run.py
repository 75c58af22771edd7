#!/usr/bin/env python3
import argparse
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
for folder in (HERE, ROOT / "dv" / "top", ROOT / "dv" / "coh", ROOT / "dv" / "model", ROOT / "dv" / "common"):
    sys.path.insert(0, str(folder))

from cocotb_tools.runner import get_results, get_runner  # noqa: E402

import gsl_runner  # noqa: E402

STDCELL = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
MODULE = re.compile(r"^module\s+(\w+)", re.M)
CELL = re.compile(r"^\s*(\w+_ASAP7_75t_R|fakeram\w+|fakeregfile\w+)\s+\S+\s*\(", re.M)
PHYSICAL = re.compile(r"^(TAPCELL|FILLER|DECAP)")
OUTPUT = re.compile(r"^\s*output\s+(?:wire\s+)?(\[[^\]]*\]\s*)?(\w+)\s*;", re.M)
CONTROL = re.compile(r"valid|ready|err|irq|^link_rst$")
STROBE = re.compile(r"grant|pop|push|take|_we$")
TOP_CONTROL = re.compile(r"(valid|ready)$|^pcs_tx_sof$|^s_apb_pslverr$|^irq$|^err_(cor|uncor)$")

# UNITS
# Instance in gsl_top, module, build, and the pair tests of its row. The top row
# puts the whole netlist of gsl_top in instance A.
TRAFFIC = "short_traffic"
TOP = "top"
UNITS = [
    ("u_axi_tx", "gsl_axi_tx", "mem", [TRAFFIC]),
    ("u_cpl", "gsl_cpl", "mem", [TRAFFIC]),
    ("u_rx_exec", "gsl_rx_exec", "mem", [TRAFFIC]),
    ("u_xfr_tx", "gsl_xfr_tx", "mem", [TRAFFIC]),
    ("u_xfr_rx", "gsl_xfr_rx", "mem", [TRAFFIC]),
    ("u_credit", "gsl_credit", "mem", [TRAFFIC]),
    ("u_link_tx", "gsl_link_tx", "mem", [TRAFFIC]),
    ("u_link_rx", "gsl_link_rx", "mem", [TRAFFIC]),
    ("u_mgmt", "gsl_mgmt", "mem", [TRAFFIC]),
    ("u_time", "gsl_time", "mem", [TRAFFIC, "sync_exchange"]),
    ("u_csr", "gsl_csr", "mem", [TRAFFIC, "register_fields"]),
    ("u_coh", "gsl_coh", "coh", ["coh_traffic"]),
    (TOP, "gsl_top", "mem", [TRAFFIC]),
]
BENCH = {
    "mem": (ROOT / "dv" / "top" / "tb_pair.v", "tb_pair", "gsl_mem.f", {"COHERENT": 0, "LAYOUT": 1}),
    "coh": (ROOT / "dv" / "coh" / "tb_pair_coh.v", "tb_pair_coh", "gsl_coh.f",
            {"COHERENT": 1, "COHERENT_B": 1, "LAYOUT": 1}),
}
# u_coh sits in a generate block of the coherent build, and make synth names its
# netlist by this path. make pnr names it u_coh.
PATH = {"u_coh": "g_coh.u_coh"}

# Rows that fail today, as strict expected failures: such a row that passes fails make gates.
KNOWN_FAILURES = {}


def write_changed(path, text):
    """Write only a changed file, so that the Icarus build is reused when nothing changed."""
    if not path.exists() or path.read_text() != text:
        path.write_text(text)
    return path


def models():
    return sorted(STDCELL.glob("*RVT*.v")) + [STDCELL / "empty.v", ROOT / "dv" / "ram" / "fakeram_models.v"]


def check(results):
    total, failed = get_results(results)
    if total == 0 or failed:
        raise SystemExit(f"{results}: {failed} of {total} failed")


# RESET CHECK OF THE WHOLE NETLIST

def whole_text(synth):
    """The unit netlists and the glue of gsl_top in one text, every module renamed gates_*."""
    units = (synth / "jobs").read_text().split()
    missing = [unit for unit in units if not (synth / f"{unit}.v").is_file()]
    if missing:
        raise SystemExit(f"no netlist of {', '.join(missing)} in {synth}")
    text = "\n".join((synth / f"{unit}.v").read_text() for unit in units)
    names = sorted({name for name in MODULE.findall(text) if name.startswith("gsl_")})
    if "gsl_top" not in names:
        raise SystemExit(f"no gsl_top in the netlists of {synth}")
    return re.sub(r"\b(" + "|".join(names) + r")\b", r"gates_\1", text)


def whole_netlist(synth, out):
    out.mkdir(parents=True, exist_ok=True)
    return write_changed(out / "gsl_top_gates.v", whole_text(synth))


def reset_check(synth, out):
    gates = whole_netlist(synth / "mem", out)
    runner = get_runner("icarus")
    runner.build(
        sources=[*models(), gates],
        hdl_toplevel="gates_gsl_top",
        build_dir=out / "reset",
        timescale=("1ps", "1ps"),
    )
    results = out / "reset" / "results.xml"
    runner.test(test_module="cocotb_reset", hdl_toplevel="gates_gsl_top", build_dir=out / "reset",
                test_dir=out / "reset", results_xml=str(results))
    check(results)


# NETLIST OF ONE UNIT

def find_netlist(instance, build, synth, layouts):
    """The routed netlist of the whole unit from the first layout folder that has one, else the synthesis one."""
    for folder in layouts:
        routed = folder / "results" / "asap7" / instance / "base" / "6_final.v"
        if routed.is_file():
            return "routed", routed
    return "synthesis", synth / build / f"{PATH.get(instance, instance)}.v"


def instantiation(top, instance):
    match = re.search(r"\b(gsl_\w+)(\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*" + instance + r"\s*\()", top)
    if not match:
        raise SystemExit(f"instance {instance} not found in gsl_top")
    end = re.compile(r"\n\s*\);").search(top, match.end())
    return match, top[match.start():end.start()]


def unit_netlist(path, module, instance, top):
    """The unit netlist with its modules renamed gates_*, taking gsl_top's parameters of the instance."""
    text = path.read_text()
    names = sorted({name for name in MODULE.findall(text) if name.startswith("gsl_")})
    if module not in names:
        raise SystemExit(f"no module {module} in {path}")
    text = re.sub(r"\b(" + "|".join(names) + r")\b", r"gates_\1", text)
    _, body = instantiation(top, instance)
    header = re.match(r"\w+\s*#\s*\(((?:[^()]|\([^()]*\))*)\)", body)
    params = re.findall(r"\.(\w+)\s*\(", header.group(1)) if header else []
    if params:
        declared = ", ".join(f"parameter {name} = 0" for name in params)
        text, count = re.subn(r"^(module gates_" + module + r")\b", r"\1 #(" + declared + ")", text, flags=re.M)
        if count != 1:
            raise SystemExit(f"module {module} not found once in {path}")
    return (text, *count_cells(text))


def control_ports(text, module, instance, top):
    """Valid, ready, error and interrupt outputs of the unit, with its one-bit handshake strobes and link_rst.

    Error outputs are those named err and those that gsl_top wires into the
    CSR error events, whatever their name (cp_timeout, lr_bad_flit).
    """
    body = module_body(text, module)
    outputs = [name for _, name in OUTPUT.findall(body)]
    wide = {name for width, name in OUTPUT.findall(body) if width}
    events = set()
    for group in re.findall(r"\.ev_err_(?:cor|uncor)\s*\(\s*\{([^}]*)\}", top):
        events.update(re.findall(r"\w+", group))
    _, connections = instantiation(top, instance)
    wired = {port for port, net in re.findall(r"\.(\w+)\s*\(\s*(\w+)\s*\)", connections) if net in events}
    # A payload of its own valid (xr_grant beside xr_grant_valid) is data.
    return [name for name in outputs
            if f"{name}_valid" not in outputs
            and (CONTROL.search(name) or name in wired or (STROBE.search(name) and name not in wide))]


INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.M | re.S)
PIN = re.compile(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)")
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?);", re.M)
DRIVES = {"Y", "Q", "QN", "CON", "SN", "H", "L", "rd_out"}


def nets(text):
    text = " ".join(text.split()).strip()
    if text.startswith("{"):
        return [net.strip() for net in text.strip("{}").split(",")]
    return [text]


def cone(text, port):
    """Flip-flops and macros in the fan-in cone of an output port, by instance name."""
    driver = {}
    for cell, name, pins in INSTANCE.findall(text):
        connections = PIN.findall(pins)
        inputs = [net for pin, value in connections if pin not in DRIVES for net in nets(value)]
        state = cell.startswith(("DFF", "fake"))
        for pin, value in connections:
            if pin in DRIVES:
                for net in nets(value):
                    driver[net] = (name.lstrip("\\"), state, inputs)
    for left, right in ASSIGN.findall(text):
        for target, source in zip(nets(left), nets(right)):
            driver[target] = (None, False, [source])
    found, seen, todo = set(), set(), [port]
    while todo:
        net = todo.pop()
        if net in seen:
            continue
        seen.add(net)
        entry = driver.get(net) or driver.get(re.sub(r"\s*\[\d+\]$", "", net))
        if entry is None:
            continue
        name, state, inputs = entry
        if state:
            found.add(name)
        else:
            todo.extend(inputs)
    return found, seen


def register(name):
    """The RTL register of a flip-flop instance (u_stage.row_reg[3]$_DFF_P_ as u_stage.row_reg)."""
    name = name.lstrip("\\").split("\\")[0]
    return re.sub(r"(\[\d+\])+$|\$.*$", "", name.strip())


def explain(text, entry):
    """The unknown flip-flops and macros behind the first unknown control outputs, by register."""
    sources = {name.lstrip("\\").strip() for name in entry.get("unknown_sources", [])}
    lines = []
    for port in entry.get("first_unknown", []):
        state, reached = cone(text, port)
        behind = sorted(name for name in state if name in sources)
        reached = {re.sub(r"\s*\[\d+\]$", "", net) for net in reached}
        inputs = sorted(name for name in entry.get("unknown_inputs", []) if name in reached)
        groups = {}
        for name in behind:
            groups[register(name)] = groups.get(register(name), 0) + 1
        listed = ", ".join(f"{name} ({count})" for name, count in sorted(groups.items(), key=lambda g: -g[1])[:8])
        lines.append(f"{port}: {len(behind)} of the {len(sources)} unknown flip-flops and macros in its cone "
                     f"({listed or 'none'}), unknown inputs in its cone: {', '.join(inputs) or 'none'}")
    return lines


def module_body(text, module):
    return re.search(r"^module gates_" + module + r"\b.*?^endmodule", text, flags=re.M | re.S).group(0)


def input_ports(body):
    return re.findall(r"^\s*input\s+(?:wire\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*;", body, flags=re.M)


def count_cells(text):
    """Cells without tap, filler and decap cells, and the macros among them."""
    cells = {}
    for name in CELL.findall(text):
        if not PHYSICAL.match(name):
            cells[name] = cells.get(name, 0) + 1
    return sum(cells.values()), sum(count for name, count in cells.items() if name.startswith("fake"))


# WHOLE NETLIST IN THE PAIR

def top_netlist(synth, out):
    """The whole memory-build netlist as gates_gsl_top, with its control outputs and inputs.

    The watched outputs are the control outputs of gsl_top that the pair monitor
    checks, and every unit's control outputs as instance.port, so that the first
    unknown one names its unit. Unknown flip-flops and macros are reported as
    instance/cell.
    """
    text = whole_text(synth / "mem")
    rtl = (ROOT / "rtl" / "gsl_top.v").read_text()
    header = re.search(r"\bgsl_top\s*#\s*\(((?:[^()]|\([^()]*\))*)\)\s*u_a\b", BENCH["mem"][0].read_text())
    params = re.findall(r"\.(\w+)\s*\(", header.group(1)) if header else []
    if params:
        # The bench's parameters are taken as unused ones; the netlist is already the memory build at LAYOUT=1.
        declared = ", ".join(f"parameter {name} = 0" for name in params)
        text, count = re.subn(r"^(module gates_gsl_top)\b", r"\1 #(" + declared + ")", text, flags=re.M)
        if count != 1:
            raise SystemExit("module gsl_top not found once in the whole netlist")
    body = module_body(text, "gsl_top")
    control = [name for _, name in OUTPUT.findall(body) if TOP_CONTROL.search(name)]
    inputs = input_ports(body)
    for instance, module, build, _ in UNITS:
        if build != "mem" or instance == TOP:
            continue
        if not re.search(r"^\s*gates_" + module + r"\s+\\?" + re.escape(instance) + r"\s*\(", body, flags=re.M):
            raise SystemExit(f"instance {instance} of {module} not found in the whole netlist")
        unit = module_body(text, module)
        control += [f"{instance}.{name}" for name in control_ports(text, module, instance, rtl)]
        inputs += [f"{instance}.{name}" for name in input_ports(unit)]
    cells, macros = count_cells(text)
    out.mkdir(parents=True, exist_ok=True)
    return text, control, inputs, write_changed(out / "gsl_top_gates.v", text), cells, macros


def explain_top(text, entry):
    """The unknown flip-flops and macros behind the first unknown outputs, unit by unit."""
    modules = {instance: module for instance, module, build, _ in UNITS if build == "mem" and instance != TOP}
    lines = []
    for port in entry.get("first_unknown", []):
        instance, _, name = port.rpartition(".")
        if instance:
            prefix = instance + "/"
            sources = [source[len(prefix):] for source in entry.get("unknown_sources", []) if source.startswith(prefix)]
            inputs = [net.split(".", 1)[1] for net in entry.get("unknown_inputs", []) if net.startswith(instance + ".")]
            body = module_body(text, modules[instance])
        else:
            sources = [source for source in entry.get("unknown_sources", []) if "/" not in source]
            inputs = [net for net in entry.get("unknown_inputs", []) if "." not in net]
            body = module_body(text, "gsl_top")
        found = explain(body, {"first_unknown": [name], "unknown_sources": sources, "unknown_inputs": inputs})
        lines += [f"{instance}.{line}" if instance else line for line in found]
    return lines


def gates_top(top, module, instance):
    """gsl_top as gates_top with the one unit instance taken from the netlist."""
    match, _ = instantiation(top, instance)
    if match.group(1) != module:
        raise SystemExit(f"{instance} is a {match.group(1)}, not a {module}")
    text = top[:match.start()] + "gates_" + top[match.start():]
    text, count = re.subn(r"^module gsl_top\b", "module gates_top", text, flags=re.M)
    if count != 1:
        raise SystemExit("module gsl_top not found in rtl/gsl_top.v")
    return text


def bench(build, out, module="gates_top"):
    path, toplevel, _, _ = BENCH[build]
    text, count = re.subn(r"\bgsl_top(\s*#\((?:[^()]|\([^()]*\))*\)\s*u_a\b)", module + r"\1", path.read_text())
    if count != 1:
        raise SystemExit(f"instance u_a not found in {path.name}")
    return write_changed(out / path.name, text)


# ONE ROW

def run_row(instance, synth, layouts, out):
    """Build the pair with one unit as its netlist in instance A and run the row's tests."""
    module, build, tests = next((m, b, t) for i, m, b, t in UNITS if i == instance)
    row = {"unit": module, "instance": instance, "tests": [], "result": "FAIL", "reason": ""}
    out.mkdir(parents=True, exist_ok=True)
    summary = out / "row.json"

    def finish(reason=""):
        row["reason"] = reason
        summary.write_text(json.dumps(row, indent=1))
        return row

    if instance == TOP:
        text, control, inputs, netlist, cells, macros = top_netlist(synth, out)
        row.update(netlist="synthesis", path=str(synth / build), cells=cells, macros=macros)
        sources = [bench(build, out, "gates_gsl_top"), *models(), netlist]
        unit = ""
    else:
        kind, path = find_netlist(instance, build, synth, layouts)
        row.update(netlist=kind, path=str(path))
        print(f"{instance}: {kind} netlist {path}", flush=True)
        if not path.is_file():
            return finish(f"no netlist at {path}")
        top = (ROOT / "rtl" / "gsl_top.v").read_text()
        text, cells, macros = unit_netlist(path, module, instance, top)
        row.update(cells=cells, macros=macros)
        control = control_ports(text, module, instance, top)
        inputs = input_ports(module_body(text, module))
        netlist = write_changed(out / f"{instance}_gates.v", text)
        wrapper = write_changed(out / "gates_top.v", gates_top(top, module, instance))
        sources = [wrapper, bench(build, out), *models(), netlist]
        unit = PATH.get(instance, instance)
    row["control"] = control
    _, toplevel, file_list, parameters = BENCH[build]

    # BUILD
    start = time.time()
    runner = get_runner("icarus")
    try:
        runner.build(
            sources=gsl_runner.file_list(file_list) + sources,
            includes=[ROOT / "rtl"],
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_dir=out / "sim",
            timescale=("1ps", "1ps"),
        )
    except Exception as error:  # noqa: BLE001
        row["build_seconds"] = round(time.time() - start)
        return finish(f"Icarus build failed: {error}")
    row["build_seconds"] = round(time.time() - start)

    # TESTS
    reasons = []
    for testcase in tests:
        start = time.time()
        results = out / f"results_{testcase}.xml"
        report = out / f"report_{testcase}.json"
        results.unlink(missing_ok=True)
        report.unlink(missing_ok=True)
        env = {"GSL_LAYOUT": "1", "GSL_COHERENT": str(parameters["COHERENT"]),
               "GSL_COHERENT_B": str(parameters.get("COHERENT_B", 0)), "GSL_GATES_UNIT": unit,
               "GSL_GATES_CONTROL": " ".join(control), "GSL_GATES_INPUTS": " ".join(inputs),
               "GSL_GATES_BENCH": str(BENCH[build][0]),
               "GSL_GATES_REPORT": str(report)}
        try:
            runner.test(test_module="cocotb_pair", hdl_toplevel=toplevel, testcase=testcase, build_dir=out / "sim",
                        test_dir=out / f"run_{testcase}", extra_env=env, seed=1, results_xml=str(results))
            total, failed = get_results(results)
            passed = total > 0 and not failed
        except Exception as error:  # noqa: BLE001
            passed = False
            reasons.append(f"{testcase} did not finish: {error}")
        entry = {"test": testcase, "seconds": round(time.time() - start), "passed": passed}
        if report.is_file():
            entry.update(json.loads(report.read_text()))
        elif passed:
            passed = entry["passed"] = False
            reasons.append(f"{testcase} wrote no report")
        if entry.get("first_unknown"):
            entry["cone"] = explain_top(text, entry) if instance == TOP else explain(text, entry)
            print("\n".join(entry["cone"]), flush=True)
        row["tests"].append(entry)
        if not passed and entry.get("error"):
            state = f" ({entry['at_failure']})" if "at_failure" in entry else ""
            reasons.append(f"{testcase}: {entry['error']}{state}")
        elif not passed and not reasons:
            reasons.append(f"{testcase} failed, see {out / f'run_{testcase}'}")
    if not reasons and all(test["passed"] for test in row["tests"]):
        row["result"] = "pass"
    if instance in KNOWN_FAILURES:
        # Only the known failure counts as one, so a build error or a hang in this row still fails.
        if row["result"] == "pass":
            row["result"] = "FAIL, known failure passed"
        elif "unknown" in " ".join(reasons):
            row["result"] = "known failure"
            row["known"] = KNOWN_FAILURES[instance]
    return finish("; ".join(reasons))


# ALL ROWS

def run_rows(units, synth, layouts, out, jobs, limit):
    """Each row in its own process, jobs at a time, so that a crash or a hang fails only its row."""
    def one(instance):
        folder = out / instance
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "row.json").unlink(missing_ok=True)
        command = [sys.executable, str(Path(__file__).resolve()), "row", str(synth), str(out), "--unit", instance]
        for layout in layouts:
            command += ["--layout", str(layout)]
        start = time.time()
        with open(folder / "row.log", "w") as log:
            try:
                subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=limit, check=False)
                reason = f"row stopped without a result, see {folder / 'row.log'}"
            except subprocess.TimeoutExpired:
                reason = f"wall-clock limit of {limit} s reached, see {folder / 'row.log'}"
        if (folder / "row.json").is_file():
            row = json.loads((folder / "row.json").read_text())
        else:
            lines = [line for line in (folder / "row.log").read_text().splitlines() if line.strip()]
            if lines:
                reason += f" ({lines[-1].strip()[:200]})"
            module = next(m for i, m, _, _ in UNITS if i == instance)
            row = {"unit": module, "instance": instance, "tests": [], "result": "FAIL", "reason": reason}
        row["seconds"] = round(time.time() - start)
        (folder / "row.json").write_text(json.dumps(row, indent=1))
        print(f"{instance}: {row['result']} {row['reason']}", flush=True)
        return row

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        fresh = list(pool.map(one, units))
    write_summary(out)
    return all(row["result"] in ("pass", "known failure") for row in fresh)


def write_summary(out):
    """One line per unit from the latest run of its row; a unit never run fails."""
    lines = ["| unit | instance | netlist | tests | cycles | result | minutes | reason |",
             "|---|---|---|---|---|---|---|---|"]
    for instance, module, _, _ in UNITS:
        path = out / instance / "row.json"
        row = json.loads(path.read_text()) if path.is_file() else {
            "unit": module, "instance": instance, "tests": [], "result": "FAIL", "reason": "not run"}
        tests = ", ".join(f"{t['test']} ({'pass' if t['passed'] else 'FAIL'})" for t in row["tests"]) or "none run"
        cycles = ", ".join(str(t.get("cycles", "?")) for t in row["tests"]) or "-"
        netlist = f"{row['netlist']}, {row['cells']} cells" if "cells" in row else row.get("netlist", "-")
        minutes = f"{row['seconds'] / 60:.1f}" if "seconds" in row else "-"
        lines.append(f"| {row['unit']} | {row['instance']} | {netlist} | {tests} | {cycles} | {row['result']} | "
                     f"{minutes} | {row['reason'] or '-'} |")
    table = out / "summary.md"
    table.write_text("\n".join(lines) + "\n")
    print(table.read_text())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["reset", "rows", "row"])
    parser.add_argument("synth", type=Path, help="make synth LAYOUT=1 output, with mem/ and coh/")
    parser.add_argument("out", type=Path)
    parser.add_argument("--layout", type=Path, action="append", default=[],
                        help="a make pnr folder; a unit's routed netlist there replaces its synthesis netlist")
    parser.add_argument("--unit", action="append", default=[], help="instance in gsl_top; every unit when none")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--limit", type=int, default=3600, help="wall-clock seconds per row")
    args = parser.parse_args()
    out = args.out.resolve()
    synth = args.synth.resolve()
    layouts = [path.resolve() for path in args.layout]
    if args.step == "reset":
        reset_check(synth, out)
    elif args.step == "row":
        row = run_row(args.unit[0], synth, layouts, out / args.unit[0])
        sys.exit(0 if row["result"] in ("pass", "known failure") else 1)
    else:
        units = args.unit or [instance for instance, _, _, _ in UNITS]
        sys.exit(0 if run_rows(units, synth, layouts, out, args.jobs, args.limit) else 1)


if __name__ == "__main__":
    main()
