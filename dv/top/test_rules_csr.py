import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

ROOT = HERE.parents[1]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "include" / "gsl_regs.h"
SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_csr"


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_csr_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


# REGISTER ACCESS

def test_register_access():
    run_cases("register_access", {
        "rw_walking_bits": 601,
        "every_strobe": 603,
        "read_only_active": 605,
        "registers_under_traffic": 613,
        "w1c_each_bit_and_lane": 607,
        "counter_clear_decode": 609,
        "reset_values_after_use": 611,
    })


# SPECIFICATION TABLES

def list_tables(section, path=SPEC):
    """Rows of every list-table in one section of the specification, each a list of cell texts."""
    lines = Path(path).read_text().splitlines()
    inside = False
    tables = []
    rows = None
    for number, line in enumerate(lines):
        underline = lines[number + 1] if number + 1 < len(lines) else ""
        if re.fullmatch(r"[-=~]{3,}", underline) and len(underline) >= len(line.strip()) > 0:
            if inside:
                break
            inside = line.strip() == section
            continue
        if not inside:
            continue
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is not None and re.match(r"   \* -( |$)", line):
            rows.append([line[7:].strip()])
        elif rows is not None and re.match(r"     -( |$)", line):
            rows[-1].append(line[7:].strip())
        elif rows is not None and line.startswith("       ") and rows and line.strip():
            rows[-1][-1] += " " + line.strip()
        elif rows is not None and line and not line.startswith(" "):
            rows = None
    return [table[1:] for table in tables]


def names(cell):
    return re.findall(r"``(\w+)``", cell)


def register_offsets():
    """Name to offset for every register of the Registers table."""
    offsets = {}
    for offset_cell, name_cell, _, _, fields in list_tables("Registers")[0]:
        listed = [int(text, 16) for text in re.findall(r"0x[0-9A-Fa-f]{3}", offset_cell)]
        if " to " in offset_cell:
            for offset, name in re.findall(r"(0x[0-9A-Fa-f]{3}) ``(\w+)``", fields):
                offsets[name] = int(offset, 16)
            continue
        row_names = names(name_cell)
        stem = row_names[0].rsplit("_", 1)[0]
        for offset, name in zip(listed, row_names):
            offsets[stem + name if name.startswith("_") else name] = offset
    return offsets


def register_fields():
    """Register name to its fields cell."""
    fields = {}
    for _, name_cell, _, _, text in list_tables("Registers")[0]:
        for name in names(name_cell):
            fields[name] = text
    return fields


def field_bits(text, label):
    """The bit range that precedes label in a fields cell, as (high, low)."""
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*", text):
        rest = text[match.end():]
        if rest.startswith(label):
            high = int(match.group(1))
            return high, int(match.group(2)) if match.group(2) else high
    raise AssertionError(f"no field '{label}' in '{text}'")


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def error_bits():
    found = {}
    for row in list_tables("Errors")[0]:
        match = re.match(r"(correctable|uncorrectable) ``(\w+)`` \(bit (\d+)\)", row[1])
        if match:
            prefix = "GSL_ERRC_" if match.group(1) == "correctable" else "GSL_ERRU_"
            found[prefix + match.group(2)] = 1 << int(match.group(3))
    return found


def link_states():
    return {f"GSL_LINK_{names(state)[0]}": int(value) for value, state, _ in
            list_tables("Link state and link reset")[0]}


def capability_fields():
    fields = {}
    for index, bits, label in list_tables("Management messages")[2]:
        high, _, low = bits.partition(":")
        fields[(int(index), label.split(",")[0].split(" (")[0])] = (int(high), int(low or high))
    return fields


# HEADER MACROS

# macro: (register, label of its field in the Registers table, kind)
#   bit      a mask of the field
#   extract  takes a register value and gives the field, right-aligned
#   insert   takes a field value and places it in the register
FIELD_MACROS = {
    "GSL_BUILD_COHERENT": ("BUILD", "``COHERENT``", "bit"),
    "GSL_BUILD_TAG_LOG2": ("BUILD", "log2 ``TAGS``", "extract"),
    "GSL_BUILD_REPLAY_LOG2": ("BUILD", "log2 ``REPLAY_DEPTH``", "extract"),
    "GSL_BUILD_ING_LOG2": ("BUILD", "log2 ingress depth", "extract"),
    "GSL_BUILD_WINDOWS": ("BUILD", "``WINDOWS``", "extract"),
    "GSL_CTRL_LINK_EN": ("CTRL", "``LINK_EN``", "bit"),
    "GSL_CTRL_ROOT": ("CTRL", "``ROOT``", "bit"),
    "GSL_CTRL_LINK_RESET": ("CTRL", "``LINK_RESET``", "bit"),
    "GSL_CTRL_RSTPREP": ("CTRL", "``RSTPREP``", "bit"),
    "GSL_AGENT_LOCAL": ("AGENT", "``LOCAL``", "insert"),
    "GSL_AGENT_PEER": ("AGENT", "``PEER``", "insert"),
    "GSL_STATUS_LINK_STATE": ("STATUS", "``LINK_STATE``", "extract"),
    "GSL_STATUS_RSTPREP_RX": ("STATUS", "``RSTPREP_RX``", "bit"),
    "GSL_STATUS_AGENT_ID": ("STATUS", "``AGENT_ID``", "extract"),
    "GSL_STATUS_TB_LOCKED": ("STATUS", "``TB_LOCKED``", "bit"),
    "GSL_STATUS_QUARANTINED": ("STATUS", "``QUARANTINED``", "extract"),
    "GSL_ACK_CFG_N": ("ACK_CFG", "``N``", "insert"),
    "GSL_ACK_CFG_T": ("ACK_CFG", "``T``", "insert"),
    "GSL_TSYNC_K": ("TSYNC_CFG", "``K``", "insert"),
    "GSL_TSYNC_J": ("TSYNC_CFG", "``J``", "insert"),
    "GSL_TSYNC_EN": ("TSYNC_CFG", "``EN``", "bit"),
    "GSL_TSYNC_STATUS_NUMBER": ("TSYNC_STATUS", "exchange number", "extract"),
    "GSL_TSYNC_STATUS_OPEN": ("TSYNC_STATUS", "exchange open", "bit"),
    "GSL_TSYNC_STATUS_LOCKED": ("TSYNC_STATUS", "locked", "bit"),
    "GSL_TSYNC_STATUS_RATES": ("TSYNC_STATUS", "rate updates", "extract"),
    "GSL_FIRST_ERR_VALID": ("FIRST_ERR", "valid", "bit"),
    "GSL_FIRST_ERR_UNCOR": ("FIRST_ERR", "uncorrectable", "bit"),
    "GSL_FIRST_ERR_BIT": ("FIRST_ERR", "bit number", "extract"),
    "GSL_ATOM_STATUS_USED": ("ATOM_STATUS", "hazard table entries in use", "extract"),
    "GSL_ATOM_STATUS_FULL": ("ATOM_STATUS", "table full", "bit"),
    "GSL_ATOM_STATUS_SIZE": ("ATOM_STATUS", "table size", "extract"),
    "GSL_WIN_CTRL_VALID": ("WIN_CTRL", "valid", "bit"),
    "GSL_WIN_CTRL_R": ("WIN_CTRL", "R,", "bit"),
    "GSL_WIN_CTRL_W": ("WIN_CTRL", "W,", "bit"),
    "GSL_WIN_CTRL_A": ("WIN_CTRL", "A (atomics)", "bit"),
    "GSL_WIN_CTRL_NONCOH": ("WIN_CTRL", "non-coherent", "bit"),
    "GSL_COH_STATUS_GOS": ("COH_STATUS", "GOs in the transmit tracker", "extract"),
    "GSL_COH_STATUS_POOL": ("COH_STATUS", "snoops in the transmit pool", "extract"),
    "GSL_COH_STATUS_SNP_ING": ("COH_STATUS", "snoops in SNP ingress", "extract"),
    "GSL_COH_SNP_CREDITS": ("COH_SNP_CREDIT", "SNP credits held", "extract"),
    "GSL_COH_GO_PENDING": ("COH_SNP_CREDIT", "GOs unpacked", "extract"),
    "GSL_COH_REFUSE_VALID": ("COH_REFUSE_LOG", "valid", "bit"),
    "GSL_COH_REFUSE_SRC": ("COH_REFUSE_LOG", "source agent", "extract"),
}

# macro: (capability vector index, its field label, kind)
CAP_MACROS = {
    "GSL_CAP0_VERSION": (0, "protocol version", "extract"),
    "GSL_CAP0_COHERENT": (0, "coherent-attach build", "bit"),
    "GSL_CAP0_TAG_LOG2": (0, "log2 of tags", "extract"),
    "GSL_CAP0_REPLAY_LOG2": (0, "log2 of replay buffer flits", "extract"),
    "GSL_CAP0_AGENT": (0, "the sender's agent ID", "extract"),
    "GSL_CAP1_ATOMICS": (1, "atomics supported", "bit"),
    "GSL_CAP1_TSYNC": (1, "time sync supported", "bit"),
    "GSL_CAP1_SNOOP": (1, "snoop channel present", "bit"),
    "GSL_CAP1_LIFETIME": (1, "completer response lifetime", "extract"),
}

WINDOW_MACROS = ("GSL_WIN_LO", "GSL_WIN_HI")
VALUES = {"GSL_ID_VALUE"}


def header_macros():
    """Object-like and function-like macro names of the header."""
    plain, functions = [], []
    for match in re.finditer(r"^#define[ \t]+(GSL_\w+)(\(|[ \t]+\S)", HEADER.read_text(), re.M):
        (functions if match.group(2) == "(" else plain).append(match.group(1))
    return plain, functions


def evaluate(plain, functions, tmp_path):
    """Compiles the header with a probe that prints every macro, and reads the values back.

    Function-like macros are applied to all ones and to each single bit, so their field
    can be told from what they keep."""
    compiler = shutil.which("cc")
    assert compiler, "no C compiler (cc) to compile include/gsl_regs.h"
    lines = ["#include <stdio.h>", "#include <inttypes.h>", '#include "gsl_regs.h"', "int main(void) {"]
    for name in plain:
        lines.append(f'    printf("{name} - %" PRIu64 "\\n", (uint64_t)({name}));')
    for name in functions:
        width = 64 if name in WINDOW_MACROS else 32
        kind = "uint64_t" if width == 64 else "uint32_t"
        lines.append(f'    printf("{name} ones %" PRIu64 "\\n", (uint64_t){name}(({kind})~({kind})0));')
        for bit in range(width):
            lines.append(f'    printf("{name} {bit} %" PRIu64 "\\n", (uint64_t){name}(({kind})1 << {bit}));')
    lines += ["    return 0;", "}"]
    probe = tmp_path / "probe.c"
    probe.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "probe"
    build = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", f"-I{HEADER.parent}",
                            str(probe), "-o", str(binary)], capture_output=True, text=True)
    assert build.returncode == 0, f"include/gsl_regs.h does not compile:\n{build.stderr}"
    output = subprocess.run([str(binary)], capture_output=True, text=True, check=True).stdout
    values = {}
    for line in output.splitlines():
        name, key, value = line.split()
        values.setdefault(name, {})[key] = int(value)
    return values


def field_of(results):
    """(high, low) of the register bits an extract macro keeps, or an insert macro fills."""
    kept = [int(key) for key, value in results.items() if key != "ones" and value]
    return (max(kept), min(kept)) if kept else None


def check_macro(errors, name, kind, high, low, results):
    want = mask(high, low)
    if kind == "bit":
        got = results["-"]
        if got != want:
            errors.append(f"{name} is {got:#x}, the specification gives bits {high}:{low} ({want:#x})")
        return
    if kind == "extract":
        bits = field_of(results)
        right = (1 << (high - low + 1)) - 1
        if bits != (high, low) or results["ones"] != right:
            errors.append(f"{name} keeps bits {bits} of a register and gives {results['ones']:#x} for all ones, "
                          f"the specification gives bits {high}:{low}")
        shifted = [int(key) for key, value in results.items() if key != "ones" and value and value != 1 << (int(key) - low)]
        if shifted:
            errors.append(f"{name} does not right-align bit {shifted[0]}")
        return
    if results["ones"] != want:
        errors.append(f"{name} places all ones as {results['ones']:#x}, the specification gives bits {high}:{low} "
                      f"({want:#x})")
    misplaced = [int(key) for key, value in results.items()
                 if key != "ones" and int(key) <= high - low and value != 1 << (int(key) + low)]
    if misplaced:
        errors.append(f"{name} does not place field bit {misplaced[0]} at register bit {misplaced[0] + low}")


# HEADER AGAINST THE SPECIFICATION

def test_header_matches_map(tmp_path):
    offsets = register_offsets()
    fields = register_fields()
    errors_table = error_bits()
    states = link_states()
    caps = capability_fields()
    plain, functions = header_macros()
    values = evaluate(plain, functions, tmp_path)
    errors = []

    # offsets
    for name, offset in sorted(offsets.items(), key=lambda item: item[1]):
        macro = f"GSL_{name}"
        if macro not in values:
            errors.append(f"{name} ({offset:#05x}) has no offset in the header")
        elif values[macro]["-"] != offset:
            errors.append(f"{macro} is {values[macro]['-']:#05x}, the specification gives {offset:#05x}")

    # fields, error bits, states and constants
    known = {f"GSL_{name}" for name in offsets} | set(errors_table) | set(states) | VALUES
    for name in plain:
        if name in FIELD_MACROS or name in CAP_MACROS:
            continue
        if name not in known:
            errors.append(f"header constant {name} names nothing in the specification")
    for macro, bit in errors_table.items():
        if macro not in values:
            errors.append(f"error bit {macro} is not in the header")
        elif values[macro]["-"] != bit:
            errors.append(f"{macro} is {values[macro]['-']:#x}, the Errors table gives {bit:#x}")
    for macro, value in states.items():
        if macro not in values:
            errors.append(f"link state {macro} is not in the header")
        elif values[macro]["-"] != value:
            errors.append(f"{macro} is {values[macro]['-']}, the link state table gives {value}")
    if values.get("GSL_ID_VALUE", {}).get("-") != int(list_tables("Registers")[0][0][3], 16):
        errors.append("GSL_ID_VALUE differs from the reset value of ID")

    for macro, (register, label, kind) in FIELD_MACROS.items():
        if macro not in values:
            errors.append(f"{macro} is not in the header")
            continue
        high, low = field_bits(fields[register], label)
        check_macro(errors, macro, kind, high, low, values[macro])
    for macro, (index, label, kind) in CAP_MACROS.items():
        if macro not in values:
            errors.append(f"{macro} is not in the header")
            continue
        high, low = caps[(index, label)]
        check_macro(errors, macro, kind, high, low, values[macro])
    for name in functions:
        if name not in FIELD_MACROS and name not in CAP_MACROS and name not in WINDOW_MACROS:
            errors.append(f"header macro {name} is not checked against the specification")

    # window address split
    split = re.findall(r"bits (\d+):(\d+) in \[(\d+):(\d+)\] of ``_(LO|HI)``", fields["WIN_BASE_LO"])
    if len(split) != 2:
        errors.append(f"the WIN_BASE fields cell does not give the address split: {fields['WIN_BASE_LO']}")
    for high, low, reg_high, reg_low, word in split:
        macro = f"GSL_WIN_{word}"
        high, low, reg_high, reg_low = int(high), int(low), int(reg_high), int(reg_low)
        results = values[macro]
        if results["ones"] != mask(reg_high, reg_low):
            errors.append(f"{macro} gives {results['ones']:#x} for an address of all ones, the specification "
                          f"gives bits {reg_high}:{reg_low}")
        for bit in range(64):
            want = 1 << (bit - low + reg_low) if low <= bit <= high else 0
            if results[str(bit)] != want:
                errors.append(f"{macro} maps address bit {bit} to {results[str(bit)]:#x}, expected {want:#x}")
                break

    assert not errors, f"{len(errors)} differences, first: {errors[0]}\n" + "\n".join(errors)


# REGISTER MODEL AGAINST THE SPECIFICATION

def number(text):
    text = text.strip()
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def spec_rows():
    """Name to (access types, reset cell, bit mask) for every register of the Registers table."""
    cor = sum(bit for name, bit in error_bits().items() if name.startswith("GSL_ERRC_"))
    uncor = sum(bit for name, bit in error_bits().items() if name.startswith("GSL_ERRU_"))
    rows = {}
    for offset_cell, name_cell, access, reset, fields in list_tables("Registers")[0]:
        accesses = set(access.replace(" ", "").split(","))
        if " to " in offset_cell:
            for _, name in re.findall(r"(0x[0-9A-Fa-f]{3}) ``(\w+)``", fields):
                rows[name] = (accesses, reset, 0xFFFFFFFF)
            continue
        row_names = names(name_cell)
        stem = row_names[0].rsplit("_", 1)[0]
        full = [stem + name if name.startswith("_") else name for name in row_names]
        ranges = [mask(int(high), int(low or high)) for high, low in
                  re.findall(r"\[(\d+)(?::(\d+))?\]", fields)]
        if "bits as in the error table" in fields or "masks ``irq`` and ``err_cor``" in fields:
            bits = [cor]
        elif "uncorrectable errors" in fields or "masks ``irq`` and ``err_uncor``" in fields:
            bits = [uncor]
        elif "as the base" in fields:
            bits = [rows[name.replace("LIMIT", "BASE")][2] for name in full]
        elif len(full) == 2 and len(ranges) == 2:
            bits = ranges
        else:
            bits = [sum(ranges) or 0xFFFFFFFF]
        for index, name in enumerate(full):
            rows[name] = (accesses, reset, bits[min(index, len(bits) - 1)])
    return rows


def test_model_matches_map():
    """The register model that the simulated cases compare with gives each register the access
    types, reset value and bits of its row. Masks are compared only where the model decides the
    read data, because it leaves registers that hardware changes to the hardware."""
    from gsl_regmodel import REGISTERS, Build
    rows = spec_rows()
    build = Build(coherent=1, layout=1)
    errors = []
    modelled = {register.name for register in REGISTERS}
    for name in sorted(set(rows) - modelled):
        errors.append(f"{name} has no row in the register model")
    for register in REGISTERS:
        if register.name not in rows:
            errors.append(f"model register {register.name} is not in the Registers table")
            continue
        accesses, reset, bits = rows[register.name]
        types = {field.access for field in register.fields}
        if types != accesses:
            errors.append(f"{register.name}: model access {sorted(types)}, table {sorted(accesses)}")
        value = number(reset)
        # TB_FRAC runs from the end of rst, so its reset value is never what a read returns
        if value is not None and register.name != "TB_FRAC" and register.reset_value(build) != value:
            errors.append(f"{register.name}: model reset {register.reset_value(build)}, table {reset}")
        if value is None and not callable(register.reset):
            errors.append(f"{register.name}: table reset '{reset}', model gives a constant")
        fields = sum(field.mask for field in register.fields)
        if not register.volatile and fields != bits:
            errors.append(f"{register.name}: model bits {fields:#010x}, table {bits:#010x}")
    assert not errors, f"{len(errors)} differences, first: {errors[0]}\n" + "\n".join(errors)
