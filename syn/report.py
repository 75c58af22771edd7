"""Summarize the unit netlists and the timing run into report.txt; fail on anything missing."""

import json
import re
import sys
from pathlib import Path

MACRO = re.compile(r"^\s*(fakeram7_\w+|fakeregfile_\w+)\s+\\?(\S+)\s*\(", re.M)
SUMMARY = re.compile(r"^(\S+) \((\S+)\)\s+(\S+) \((\S+)\)\s+(-?[\d.]+)\s*$")
SHOWN_PATHS = 3


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def unit_stat(folder, unit, units):
    stat = json.loads(read(folder / f"{unit}.stat.json"))
    # A unit's cut children are modules of their own, and the design entry
    # counts them in.
    module = stat["modules"].get("\\gsl_top") if unit == "top" else stat.get("design")
    if module is None:
        fail(f"{unit}: no statistics")
    by_type = module.get("num_cells_by_type", {})
    boxes = sum(count for kind, count in by_type.items() if kind.lstrip("\\").startswith("gsl_"))
    macros = sum(count for kind, count in by_type.items() if kind.lstrip("\\").startswith("fake"))
    return module["num_cells"] - boxes, module["area"], macros


def unit_timing(folder, unit):
    summary = read(folder / f"sta.{unit}.summary.txt")
    if summary.strip() == "no endpoints":
        return [], 0
    rows = []
    for line in summary.splitlines():
        match = SUMMARY.match(line.strip())
        if match:
            rows.append((float(match[5]), match[1], match[3]))
    if not rows:
        fail(f"{unit}: no paths in the timing summary")
    failing = read(folder / f"sta.{unit}.failing.txt").count("(VIOLATED)")
    return rows, failing


def build_report(out, build):
    folder = out / build
    units = read(folder / "design.units").split()
    lines = [f"Build {build}", ""]
    lines.append(
        f"{'unit':<12}{'cells':>10}{'area um2':>12}{'macros':>8}{'slack ps':>10}{'failing':>9}{'synth s':>9}"
    )
    totals = [0, 0.0, 0, 0]
    worst_paths = []
    for unit in units + ["top"]:
        cells, area, macros = unit_stat(folder, unit, units)
        paths, failing = unit_timing(folder, unit)
        seconds = int(read(folder / f"{unit}.seconds"))
        slack = f"{min(row[0] for row in paths):.1f}" if paths else "-"
        lines.append(f"{unit:<12}{cells:>10}{area:>12.0f}{macros:>8}{slack:>10}{failing:>9}{seconds:>9}")
        totals = [totals[0] + cells, totals[1] + area, totals[2] + macros, totals[3] + seconds]
        worst_paths += [(unit,) + row for row in paths[:SHOWN_PATHS]]
    port_paths, port_failing = unit_timing(folder, "ports")
    worst_paths += [("ports",) + row for row in port_paths[:SHOWN_PATHS]]
    lines.append(f"{'total':<12}{totals[0]:>10}{totals[1]:>12.0f}{totals[2]:>8}{'':>10}{'':>9}{totals[3]:>9}")
    lines.append(f"output ports: worst slack {min(r[0] for r in port_paths):.1f} ps, failing {port_failing}")
    lines.append(f"timing run: {int(read(folder / 'sta.seconds'))} s")
    lines.append("")

    # RAM MACROS
    lines.append("RAM macros")
    for unit in units:
        groups = {}
        for kind, instance in MACRO.findall(read(folder / f"{unit}.v")):
            ram = instance.split(".g_macro")[0]
            groups.setdefault((ram, kind), 0)
            groups[(ram, kind)] += 1
        for (ram, kind), count in sorted(groups.items()):
            lines.append(f"  {unit:<12}{ram:<40}{count:>3} x {kind}")
    lines.append("")

    # WORST PATHS
    lines.append(f"Worst paths, up to {SHOWN_PATHS} per unit (slack in ps, start, end)")
    for unit, slack, start, end in worst_paths:
        lines.append(f"  {unit:<12}{slack:>9.1f}  {start}  ->  {end}")
    lines.append("")

    # PORT BUDGETS
    lines += budgets(folder)
    return lines


def budgets(folder):
    blocks = read(folder / "design.blocks").split()
    summary = read(folder / "budget" / "summary.txt").splitlines()
    rows = {}
    for line in summary[1:]:
        fields = line.split()
        if len(fields) != 10:
            fail(f"budget summary: cannot parse {line!r}")
        rows[fields[0]] = fields[1:]
    lines = ["Port budgets of make pnr in ps, and ports on no timed path, passed through or unused, or short"]
    lines.append(f"  {'block':<24}{'inputs':>8}{'min':>6}{'max':>6}{'outputs':>9}{'min':>6}{'max':>6}"
                 f"{'untimed':>9}{'passed':>8}{'negative':>10}")
    for block in blocks:
        if block not in rows:
            fail(f"no port budget for {block}")
        read(folder / "budget" / f"{block}.sdc")
        inputs, in_low, in_high, outputs, out_low, out_high, untimed, passed, negative = rows[block]
        lines.append(f"  {block:<24}{inputs:>8}{in_low:>6}{in_high:>6}{outputs:>9}{out_low:>6}{out_high:>6}"
                     f"{untimed:>9}{passed:>8}{negative:>10}")
    shares = read(folder / "budget" / "negative.txt").splitlines()[1:]
    lines.append("Boundaries with a side left negative (driver, receivers, split, slack of each side, worst net)")
    lines += [f"  {line}" for line in shares] or ["  none"]
    lines.append("")
    return lines


def main():
    out = Path(sys.argv[1])
    layout = sys.argv[2]
    size = "layout size (LAYOUT=1)" if layout == "1" else "full size (LAYOUT=0)"
    lines = [
        f"Gongola-SUL synthesis at {size}, ASAP7 RVT SS NLDM, clock 2.5 ns",
        "Yosys and OpenSTA before placement, data pins only, no wire load, 20% of the period outside gsl_top (rst too)",
        "",
    ]
    for build in sys.argv[3:]:
        lines += build_report(out, build)
    (out / "report.txt").write_text("\n".join(lines))
    print("\n".join(lines))


main()
