#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
TABLE = Path(__file__).resolve().parent / "mutants.tsv"

SEED = "gsl-mutants-1"
PER_CLASS = 15
EXCLUDED = {"gsl_top.v", "gsl_ram_sp.v", "gsl_ram_1r1w.v", "gsl_ram_sp_macro.v", "gsl_ram_1r1w_macro.v"}
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "note"]

# UNITS AND THEIR TESTS
UNIT_PREFIXES = [
    ("gsl_xfr_tx_coh", "gsl_coh"),
    ("gsl_atomic", "gsl_atomic"),
    ("gsl_axi_tx", "gsl_axi_tx"),
    ("gsl_coh", "gsl_coh"),
    ("gsl_cpl", "gsl_cpl"),
    ("gsl_crc32", "gsl_crc32"),
    ("gsl_credit", "gsl_credit"),
    ("gsl_csr", "gsl_csr"),
    ("gsl_link_rx", "gsl_link_rx"),
    ("gsl_link_tx", "gsl_link_tx"),
    ("gsl_mgmt", "gsl_mgmt"),
    ("gsl_rx_exec", "gsl_rx_exec"),
    ("gsl_time", "gsl_time"),
    ("gsl_win_table", "gsl_rx_exec"),
    ("gsl_xfr_cal", "gsl_xfr_tx"),
    ("gsl_xfr_rx", "gsl_xfr_rx"),
    ("gsl_xfr_tx", "gsl_xfr_tx"),
]

UNIT_TESTS = {
    "gsl_link_tx": "dv/link/test_link.py",
    "gsl_link_rx": "dv/link/test_link.py",
    "gsl_crc32": "dv/link/test_link.py",
    "gsl_cpl": "dv/cpl/test_cpl.py",
    "gsl_xfr_tx": "dv/xfr/test_xfr.py",
    "gsl_xfr_rx": "dv/xfr/test_xfr.py",
}
TOP_TEST = "dv/top/test_top.py"

# Name parts that mark a signal as control rather than datapath.
CONTROL_WORDS = {
    "accept", "active", "age", "avail", "beat", "busy", "count", "counter",
    "cred", "credit", "credits", "discard", "done", "empty", "en", "enable",
    "expected", "fire", "first", "flush", "free", "full", "grant", "head",
    "hold", "idx", "index", "last", "level", "lock", "pend", "pending",
    "phase", "pop", "ptr", "push", "ready", "req", "retry", "sel", "seq",
    "start", "state", "stop", "tail", "take", "timer", "used", "valid",
    "wait", "wrap",
}

KEYWORDS = {
    "always", "assign", "begin", "case", "casex", "casez", "default", "else",
    "end", "endcase", "endfunction", "endgenerate", "endmodule", "for",
    "function", "generate", "genvar", "if", "initial", "input", "integer",
    "localparam", "module", "output", "parameter", "posedge", "negedge",
    "reg", "signed", "wire", "or",
}

TOKEN_RE = re.compile(
    r"""
    (?P<num>\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|\d[\d_]*)
  | (?P<id>`?[A-Za-z_$][\w$]*)
  | (?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|\*\*|~&|~\||~\^|\^~|\+:|-:
          |[-+*/%&|^~!<>?:=(){}\[\],;@#.])
  | (?P<space>\s+)
    """,
    re.X,
)

OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}


class Token:
    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end


def tokenize(text, offset=0):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN_RE.match(text, position)
        if not match:
            return None
        kind = match.lastgroup
        if kind != "space":
            tokens.append(Token(kind, match.group(), offset + match.start(), offset + match.end()))
        position = match.end()
    return tokens


def annotate(tokens):
    """Bracket depth of each token and whether it sits inside [] or {}."""
    stack = []
    for token in tokens:
        if token.text in CLOSERS and stack:
            stack.pop()
        token.depth = len(stack)
        token.indexed = "[" in stack
        token.braced = "{" in stack
        if token.text in OPENERS:
            stack.append(token.text)

    # Replication counts set widths, so they are treated like indices.
    for index, token in enumerate(tokens):
        if token.text != "{":
            continue
        for scan in range(index + 1, len(tokens)):
            other = tokens[scan]
            if other.depth <= token.depth or (other.depth == token.depth + 1 and other.text == ","):
                break
            if other.depth == token.depth + 1 and other.text == "{":
                for count in tokens[index + 1:scan]:
                    count.indexed = True
                break
    return tokens


def operand_end(token):
    return token is not None and (token.kind in ("id", "num") or token.text in CLOSERS)


def replace(line, start, end, text):
    return line[:start] + text + line[end:]


# OPERATORS
def op_invert_condition(line, site):
    if site.kind != "cond" or site.cond_span is None:
        return []
    start, end = site.cond_span
    return [replace(line, start, end, "!(" + line[start:end] + ")")]


def swap_tokens(pairs):
    def operator(line, site):
        results = []
        tokens = site.tokens
        for index, token in enumerate(tokens):
            if token.indexed or token.text not in pairs:
                continue
            if token.text in "&|+-" and not operand_end(tokens[index - 1] if index else None):
                continue
            results.append(replace(line, token.start, token.end, pairs[token.text]))
        return results

    return operator


op_eq_ne = swap_tokens({"==": "!=", "!=": "=="})
op_relational = swap_tokens({"<": "<=", "<=": "<", ">": ">=", ">=": ">"})
op_and_or = swap_tokens({"&&": "||", "||": "&&"})
op_bit_and_or = swap_tokens({"&": "|", "|": "&"})
op_plus_minus = swap_tokens({"+": "-", "-": "+"})


def op_swap_arms(line, site):
    results = []
    tokens = site.tokens
    for index, token in enumerate(tokens):
        if token.text != "?" or token.indexed:
            continue
        depth = token.depth
        colon = None
        nested = 0
        for scan in range(index + 1, len(tokens)):
            other = tokens[scan]
            if other.depth < depth:
                break
            if other.depth == depth and other.text == "?":
                nested += 1
            elif other.depth == depth and other.text == ":":
                if nested == 0:
                    colon = scan
                    break
                nested -= 1
        if colon is None or colon == index + 1:
            continue
        stop = None
        nested = 0
        for scan in range(colon + 1, len(tokens)):
            other = tokens[scan]
            if other.depth < depth:
                stop = scan
                break
            if other.depth == depth and other.text in (",", ";"):
                stop = scan
                break
            if other.depth == depth and other.text == "?":
                nested += 1
            elif other.depth == depth and other.text == ":":
                if nested == 0:
                    stop = scan
                    break
                nested -= 1
        if stop is None:
            if not site.complete:
                continue
            stop = len(tokens)
        if stop == colon + 1:
            continue
        first = line[tokens[index + 1].start:tokens[colon - 1].end]
        second = line[tokens[colon + 1].start:tokens[stop - 1].end]
        if first == second:
            continue
        swapped = replace(line, tokens[colon + 1].start, tokens[stop - 1].end, first)
        swapped = replace(swapped, tokens[index + 1].start, tokens[colon - 1].end, second)
        results.append(swapped)
    return results


def flip_literal(text):
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix) ^ 1
        if base.lower() == "b":
            body = format(value, "b").zfill(len(digits.replace("_", "")))
        elif base.lower() == "o":
            body = format(value, "o")
        elif base.lower() == "h":
            body = format(value, "X" if digits.isupper() else "x").zfill(len(digits.replace("_", "")))
        else:
            body = str(value)
        return f"{width}'{signed}{base}{body}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) ^ 1)
    return None


def op_flip_bit(line, site):
    results = []
    tokens = site.tokens + site.label_tokens
    for index, token in enumerate(tokens):
        if token.kind != "num" or token.indexed:
            continue
        following = tokens[index + 1] if index + 1 < len(tokens) else None
        if following is not None and following.text == "{":
            continue
        flipped = flip_literal(token.text)
        if flipped is not None and flipped != token.text:
            results.append(replace(line, token.start, token.end, flipped))
    return results


def op_drop_negation(line, site):
    results = []
    tokens = site.tokens
    for index, token in enumerate(tokens):
        if token.indexed or token.text not in ("!", "~"):
            continue
        if token.text == "~" and operand_end(tokens[index - 1] if index else None):
            continue
        if index + 1 < len(tokens):
            results.append(replace(line, token.start, tokens[index + 1].start, ""))
    return results


def op_zero_operand(line, site):
    results = []
    tokens = site.tokens
    for index, token in enumerate(tokens):
        if token.kind != "id" or token.indexed or token.braced:
            continue
        if token.text.startswith("`") or token.text.startswith("$") or token.text in KEYWORDS:
            continue
        following = tokens[index + 1] if index + 1 < len(tokens) else None
        if following is not None and following.text in ("(", "{"):
            continue
        end = token.end
        scan = index + 1
        while scan < len(tokens) and tokens[scan].text == "[":
            close = scan
            while close < len(tokens) and not (tokens[close].text == "]" and tokens[close].depth == tokens[scan].depth):
                close += 1
            if close == len(tokens):
                break
            end = tokens[close].end
            scan = close + 1
        results.append(replace(line, token.start, end, "0"))
    return results


OPERATORS = [
    ("invert condition", op_invert_condition),
    ("== to !=", op_eq_ne),
    ("< to <=", op_relational),
    ("&& to ||", op_and_or),
    ("& to |", op_bit_and_or),
    ("+ to -", op_plus_minus),
    ("swap ?: arms", op_swap_arms),
    ("flip constant bit", op_flip_bit),
    ("drop negation", op_drop_negation),
    ("operand to 0", op_zero_operand),
]


# LINE SCAN
class Site:
    def __init__(self, kind, tokens, complete, lhs=None, cond_span=None, label_tokens=None):
        self.kind = kind
        self.tokens = tokens
        self.complete = complete
        self.lhs = lhs
        self.cond_span = cond_span
        self.label_tokens = label_tokens or []


def strip_comments(lines):
    """Blank out comments, keeping every column where it was."""
    text = "\n".join(lines)
    out = []
    position = 0
    while position < len(text):
        if text.startswith("//", position):
            stop = text.find("\n", position)
            stop = len(text) if stop < 0 else stop
        elif text.startswith("/*", position):
            stop = text.find("*/", position)
            stop = len(text) if stop < 0 else stop + 2
        else:
            out.append(text[position])
            position += 1
            continue
        out.append(re.sub(r"[^\n]", " ", text[position:stop]))
        position = stop
    return "".join(out).split("\n")


def widths(code):
    """Declared signals without a range are one bit wide."""
    single = {}
    pattern = re.compile(r"\b(?:wire|reg)\s+(?:signed\s+)?(\[[^\]]*\])?\s*([A-Za-z_]\w*)")
    for line in code:
        for match in pattern.finditer(line):
            single[match.group(2)] = match.group(1) is None
    return single


def classify(lhs, single):
    if lhs is None:
        return "control"
    if single.get(lhs, False):
        return "control"
    if set(lhs.lower().split("_")) & CONTROL_WORDS:
        return "control"
    return "datapath"


def constant_condition(tokens):
    names = [t.text for t in tokens if t.kind == "id" and not t.text.startswith("`")]
    return all(name.isupper() or name.startswith("$") for name in names)


ASSIGN_RE = re.compile(
    r"^\s*(?:assign\s+|(?:wire|reg)\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?"
    r"(?P<lhs>\{[^}]*\}|[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)\s*(?P<op><=|=)(?!=)"
)
IF_RE = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
LABEL_RE = re.compile(r"^\s*(?P<label>default|[^;?=()\[\]]+?)\s*:(?!:)\s*(?P<rest>.*)$")
SKIP_RE = re.compile(
    r"^\s*(?:`|module\b|endmodule\b|localparam\b|parameter\b|input\b|output\b|genvar\b|integer\b"
    r"|for\b|function\b|endfunction\b|always\b|initial\b|generate\b|endgenerate\b|\.)"
)


def scan_file(raw):
    """Yield (line number, Site, class) for every executable line of one file."""
    code = strip_comments(raw)
    single = widths(code)
    case_depth = 0
    pending = None  # statement continued from an earlier line

    for number, text in enumerate(code, start=1):
        stripped = text.strip()
        if not stripped:
            continue

        if pending is not None and pending["kind"] == "skip":
            if ";" in text:
                pending = None
            continue

        if pending is not None:
            tokens = tokenize(text)
            if tokens is None:
                pending = None
                continue
            annotate(tokens)
            if pending["kind"] == "assign":
                ends = any(t.text == ";" for t in tokens)
                body = [t for t in tokens if t.text != ";"]
                pending["depth"] = 0
                yield number, Site("cont", body, ends, lhs=pending["lhs"]), pending["class"]
                if ends:
                    pending = None
            else:
                depth = pending["depth"]
                body = []
                for token in tokens:
                    if token.text == "(":
                        depth += 1
                    elif token.text == ")":
                        depth -= 1
                        if depth == 0:
                            break
                    body.append(token)
                if not constant_condition(body):
                    yield number, Site("cont", body, depth == 0), "control"
                pending["depth"] = depth
                if depth == 0:
                    pending = None
            continue

        words = re.findall(r"\b\w+\b", stripped)
        if words and words[0] in ("case", "casez", "casex"):
            case_depth += 1
            continue
        if "endcase" in words:
            case_depth = max(case_depth - 1, 0)
            continue
        if SKIP_RE.match(text):
            continue

        if IF_RE.match(text):
            open_index = text.index("(", IF_RE.match(text).end() - 1)
            tokens = tokenize(text[open_index:], open_index)
            if tokens is None:
                continue
            annotate(tokens)
            depth = 0
            body = []
            close = None
            for token in tokens:
                if token.text == "(":
                    depth += 1
                    if depth == 1:
                        continue
                elif token.text == ")":
                    depth -= 1
                    if depth == 0:
                        close = token
                        break
                body.append(token)
            if constant_condition(body):
                continue
            span = (open_index + 1, close.start) if close is not None else None
            yield number, Site("cond", body, close is not None, cond_span=span), "control"
            if close is None:
                pending = {"kind": "cond", "depth": depth}
            continue

        label_tokens = []
        statement = text
        offset = 0
        is_label = False
        if case_depth:
            label = LABEL_RE.match(text)
            if label and label.group("label").split()[0] not in KEYWORDS - {"default"}:
                is_label = True
                if label.group("label") != "default":
                    label_tokens = tokenize(label.group("label"), label.start("label")) or []
                    annotate(label_tokens)
                offset = label.start("rest")
                statement = " " * offset + label.group("rest")

        match = ASSIGN_RE.match(statement)
        if match and not re.match(r"^\s*(?:wire|reg)\b[^=]*,", statement):
            start = match.end()
            tokens = tokenize(text[start:], start)
            if tokens is None:
                continue
            annotate(tokens)
            ends = any(t.text == ";" and t.depth == 0 for t in tokens)
            body = [t for t in tokens if not (t.text == ";" and t.depth == 0)]
            lhs = re.match(r"\{?\s*([A-Za-z_]\w*)", match.group("lhs")).group(1)
            if lhs.startswith("unused"):
                pending = None if any(t.text == ";" for t in tokens) else {"kind": "skip"}
                continue
            line_class = "control" if is_label else classify(lhs, single)
            yield number, Site("assign", body, ends, lhs=lhs, label_tokens=label_tokens), line_class
            if not ends:
                pending = {"kind": "assign", "lhs": lhs, "class": line_class, "depth": 0}
            continue

        if is_label and label_tokens:
            yield number, Site("label", [], True, label_tokens=label_tokens), "control"


def unit_of(name):
    for prefix, unit in UNIT_PREFIXES:
        if name.startswith(prefix):
            return unit
    sys.exit(f"draw: no unit for {name}; add it to UNIT_PREFIXES")


# DRAW
def random_source(path, seed=SEED, size=1 << 20):
    """A fixed byte stream for shuf, so the draw repeats exactly."""
    with open(path, "wb") as stream:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(f"{seed}:{counter}".encode()).digest()
            stream.write(block)
            written += len(block)
            counter += 1


def quotas(counts, total):
    """Largest-remainder share of total, in proportion to counts."""
    whole = sum(counts.values())
    shares = {unit: total * count / whole for unit, count in counts.items()}
    result = {unit: int(share) for unit, share in shares.items()}
    left = total - sum(result.values())
    order = sorted(counts, key=lambda unit: (-(shares[unit] - result[unit]), unit))
    for unit in order[:left]:
        result[unit] += 1
    return result


def elaborates(rtl, files, builds=(0, 1)):
    commands = []
    for coherent in builds:
        commands.append(["slang", "-q", "-I", str(rtl), "--top", "gsl_top", "-G", f"COHERENT={coherent}"] + files)
    commands.append(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", f"-I{rtl}",
                     "--top-module", "gsl_top", f"-GCOHERENT={builds[0]}"] + files)
    return all(subprocess.run(command, capture_output=True).returncode == 0 for command in commands)


def design_files(rtl, name="gsl_mem.f"):
    listed = []
    for line in (rtl / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+"):
            listed.append(str(rtl.parent / line))
    return listed


def build_of(rtl, name):
    """File list and builds that elaborate a file; files of the coherent build alone use gsl_coh.f."""
    if str(rtl / name) in design_files(rtl):
        return design_files(rtl, "gsl_coh.f"), (0, 1)
    return design_files(rtl, "gsl_coh.f"), (1,)


def pick_fault(rtl, name, number, lines, site, work, seed=SEED):
    """Choose an operator that applies, then a place for it, until the design elaborates."""
    chooser = random.Random(f"{seed}:{name}:{number}")
    line = lines[number - 1]
    choices = [(operator, op(line, site)) for operator, op in OPERATORS]
    choices = [(operator, [text for text in texts if text != line]) for operator, texts in choices]
    choices = [(operator, texts) for operator, texts in choices if texts]
    files, builds = build_of(rtl, name)
    original = str(rtl / name)
    copy = work / "mutant" / name
    copy.parent.mkdir(exist_ok=True)
    while choices:
        operator, texts = choices.pop(chooser.randrange(len(choices)))
        chooser.shuffle(texts)
        for text in texts:
            mutated = list(lines)
            mutated[number - 1] = text
            copy.write_text("\n".join(mutated) + "\n")
            if elaborates(rtl, [str(copy) if f == original else f for f in files], builds):
                return operator, text
    return None


def main():
    parser = argparse.ArgumentParser(description="Draw the mutant lines with shuf and pick a fault for each one.")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--force", action="store_true", help="overwrite an existing table")
    parser.add_argument("--add", nargs="+", metavar="UNIT",
                        help="append rows for these new units to the existing table, leaving its rows as they are")
    parser.add_argument("--per-class", type=int, default=None,
                        help="rows of each class to draw (15 for a whole table, one per unit for an added draw)")
    args = parser.parse_args()

    existing = []
    if args.add:
        if not args.table.exists():
            sys.exit(f"draw: {args.table} does not exist; --add appends to it")
        existing = read_rows(args.table)
        present = sorted({row["unit"] for row in existing} & set(args.add))
        if present:
            sys.exit(f"draw: {', '.join(present)} already in {args.table}; later draws only add new units")
        seed = f"{SEED}:add:{'+'.join(sorted(args.add))}"
        per_class = len(args.add) if args.per_class is None else args.per_class
    else:
        if args.table.exists() and not args.force:
            sys.exit(f"draw: {args.table} exists; later draws only add rows (use --add)")
        seed = SEED
        per_class = PER_CLASS if args.per_class is None else args.per_class

    rows = []
    with tempfile.TemporaryDirectory() as scratch:
        work = Path(scratch)

        # Work on a copy, so edits made to rtl/ during the draw cannot shift its lines.
        rtl = work / "rtl"
        shutil.copytree(RTL, rtl)
        if not elaborates(rtl, design_files(rtl, "gsl_coh.f")):
            sys.exit("draw: the unmodified design does not elaborate")

        # CANDIDATE LINES
        candidates = {"control": [], "datapath": []}
        sources = {}
        sites = {}
        for path in sorted(p for p in rtl.glob("gsl_*.v") if p.name not in EXCLUDED):
            unit = unit_of(path.name)
            if args.add and unit not in args.add:
                continue
            lines = path.read_text().splitlines()
            sources[path.name] = lines
            for number, site, line_class in scan_file(lines):
                line = lines[number - 1]
                if "\t" in line:
                    continue
                if not any(text != line for _, op in OPERATORS for text in op(line, site)):
                    continue
                candidates[line_class].append(f"{unit}\t{path.name}\t{number}")
                sites[(path.name, number)] = site
        if args.add:
            missing = sorted(set(args.add) - {entry.split("\t")[0] for pool in candidates.values() for entry in pool})
            if missing:
                sys.exit(f"draw: no candidate lines for {', '.join(missing)}")

        # DRAW PER CLASS
        source = work / "random_source"
        random_source(source, seed)
        for line_class in ("control", "datapath"):
            pool = candidates[line_class]
            counts = {}
            for entry in pool:
                unit = entry.split("\t")[0]
                counts[unit] = counts.get(unit, 0) + 1
            wanted = quotas(counts, per_class)
            listing = work / f"{line_class}.txt"
            listing.write_text("\n".join(pool) + "\n")
            drawn = subprocess.run(
                ["shuf", f"--random-source={source}", str(listing)],
                capture_output=True, text=True, check=True,
            ).stdout.splitlines()

            for entry in drawn:
                unit, name, number = entry.split("\t")
                if wanted[unit] == 0:
                    continue
                number = int(number)
                lines = sources[name]
                fault = pick_fault(rtl, name, number, lines, sites[(name, number)], work, seed)
                if fault is None:
                    continue
                wanted[unit] -= 1
                rows.append((unit, name, number, line_class, lines[number - 1].strip(), fault[1].strip()))
            if any(wanted.values()):
                sys.exit(f"draw: too few {line_class} lines for {wanted}")

    # TABLE
    if args.add:
        first = 1 + max(int(row["id"][1:]) for row in existing)
        with open(args.table, "a") as table:
            for index, (unit, name, number, line_class, old, new) in enumerate(rows, start=first):
                test = UNIT_TESTS.get(unit, TOP_TEST)
                fields = [f"m{index:02d}", unit, f"rtl/{name}", str(number), line_class, old, new, test, "not run",
                          f"drawn with seed {seed}"]
                table.write("\t".join(fields) + "\n")
        print(f"draw: {len(rows)} rows added to {args.table}")
        return

    with open(args.table, "w") as table:
        table.write("# Deliberate test bugs. run.py applies each row to a copy of rtl/, never to the product.\n")
        table.write(f"# Lines drawn by draw.py with shuf, random source SHA-256 counter stream of seed {SEED}.\n")
        table.write("\t".join(COLUMNS) + "\n")
        for index, (unit, name, number, line_class, old, new) in enumerate(rows, start=1):
            test = UNIT_TESTS.get(unit, TOP_TEST)
            fields = [f"m{index:02d}", unit, f"rtl/{name}", str(number), line_class, old, new, test, "not run", ""]
            table.write("\t".join(fields) + "\n")
    print(f"draw: {len(rows)} rows in {args.table}")


def read_rows(path):
    header = None
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        if header is None:
            header = line.split("\t")
            continue
        rows.append(dict(zip(header, line.split("\t"))))
    return rows


if __name__ == "__main__":
    main()
