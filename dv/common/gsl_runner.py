"""Build and run cocotb tests on Verilator for the Gongola-SUL testbenches."""

import fcntl
import filecmp
import hashlib
import os
import re
import shutil
import subprocess
import time
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
# GSL_RTL points the tests at a copy of rtl/ (mutant runs). File lists name
# rtl/... and resolve against its parent, so the copy keeps the folder name.
RTL = Path(os.environ.get("GSL_RTL", ROOT / "rtl")).resolve()
BUILD = Path(os.environ.get("GSL_BUILD", ROOT / "build"))
# GSL_REFERENCE names a finished build folder of the unchanged sources (mutant runs).
REFERENCE = os.environ.get("GSL_REFERENCE")

VERILATOR_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    # COVERAGE
    # Line points (each statement block and each arm of an if or case) and the
    # user points of the bound checkers. make coverage merges one file per run.
    "--coverage-line",
    "--coverage-user",
]

# The model's fast path and the Verilator runtime compile at -O1. The slow path
# (constructors, coverage point set-up, initial values) runs once per simulation,
# so it keeps Verilator's default of no optimization. At -O1 the coverage set-up
# of one gsl_top alone took three CPU-minutes to compile.
MAKE_ARGS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]


# The pair testbenches read only their own signals and a few internal probes.
# Making every net public (the runner's --public-flat-rw) stops Verilator from
# optimizing the two gsl_top instances and slows them several times over.
PAIR_TOPLEVELS = ("tb_pair", "tb_pair_coh", "tb_switch")
PAIR_PROBES = ROOT / "dv" / "common" / "pair_probes.vlt"


class ProbesVerilator(Verilator):
    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


def file_list(name):
    """Sources named in an rtl .f file, relative to the repository root."""
    paths = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            paths.append(RTL.parent / line)
    return paths


def sva_sources():
    return sorted((RTL / "sva").glob("*.sv"))


def run(
    build_name,
    toplevel,
    sources,
    test_module,
    testcase=None,
    parameters=None,
    seed=1,
    test_dir=None,
    extra_env=None,
    includes=None,
):
    """Build (once per build_name) and run one cocotb test module; fail on any failure."""
    runner = get_runner("verilator")
    sources = list(sources)
    if toplevel in PAIR_TOPLEVELS:
        runner = ProbesVerilator()
        sources.append(PAIR_PROBES)
    build_dir = BUILD / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    # Parallel pytest workers share a build; the first one builds it.
    with open(build_dir.parent / f".{build_name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        _build(runner, build_dir, toplevel, sources, parameters, includes)
    _test(runner, build_dir, toplevel, test_module, testcase, seed, test_dir, extra_env)


def coverage_config(build_dir):
    """A Verilator config that keeps line points out of the checkers, testbenches and RAM models.

    Only rtl/ is measured, so counting the rest would only slow the simulation. User
    points (cover property, covergroup) stay: coverage_off removes line points only.
    """
    text = ("`verilator_config\n"
            f'coverage_off -file "{RTL}/sva/*"\n'
            f'coverage_off -file "{ROOT}/dv/*"\n')
    path = build_dir / "gsl_coverage.vlt"
    if not path.is_file() or path.read_text() != text:
        path.write_text(text)
    return path


def _build(runner, build_dir, toplevel, sources, parameters, includes):
    sources = list(sources) + [coverage_config(build_dir)]
    key = _build_key(toplevel, sources, parameters, includes)
    if not REFERENCE and _current(build_dir, toplevel, key):
        return
    reference = None
    if REFERENCE and not (build_dir / "Vtop.mk").exists():
        candidate = Path(REFERENCE).resolve() / build_dir.name
        if _finished(candidate, toplevel):
            reference = candidate
            _seed(reference, build_dir)
    execute = runner._execute

    def verilate_and_make(commands, cwd):
        verilate, make = commands
        execute([verilate], cwd)
        if reference:
            _restore_stamps(reference, build_dir)
        runtime = RuntimeObjects(build_dir, make + MAKE_ARGS)
        runtime.fetch()
        execute([make + MAKE_ARGS], cwd)
        runtime.store()

    runner._execute = verilate_and_make
    stamp = build_dir / BUILD_STAMP
    stamp.unlink(missing_ok=True)
    try:
        runner.build(
            sources=[str(s) for s in sources],
            includes=[str(RTL)] + [str(i) for i in (includes or [])],
            hdl_toplevel=toplevel,
            build_dir=str(build_dir),
            build_args=VERILATOR_ARGS,
            parameters=parameters or {},
            always=False,
        )
    finally:
        runner.__dict__.pop("_execute", None)
    stamp.write_text(key)


# BUILD CHECK
# Verilator and make find a finished build current by themselves, but starting
# them costs about a third of a CPU second per case. The stamp names the exact
# build command, and a build is taken as current while its binary is newer than
# every source that Verilator read and every file that it wrote.
BUILD_STAMP = ".gsl_build_key"


def _build_key(toplevel, sources, parameters, includes):
    command = [toplevel, str(RTL), *map(str, sources), *map(str, includes or ()), *VERILATOR_ARGS, *MAKE_ARGS,
               *(f"{name}={value}" for name, value in sorted((parameters or {}).items()))]
    return hashlib.sha1("\n".join(command).encode()).hexdigest()


def _current(build_dir, toplevel, key):
    stamp = build_dir / BUILD_STAMP
    binary = build_dir / toplevel
    listing = build_dir / "Vtop__verFiles.dat"
    try:
        if stamp.read_text() != key:
            return False
        built = binary.stat().st_mtime_ns
        outputs = [path.stat().st_mtime_ns for path in build_dir.glob("Vtop*")]
        read = [line.rsplit('"', 2)[1] for line in listing.read_text().splitlines() if line.startswith("S ")]
        inputs = [Path(path).stat().st_mtime_ns for path in read]
    except (OSError, IndexError):
        return False
    return bool(read) and max(outputs + inputs) <= built


# RUNTIME OBJECTS
class RuntimeObjects:
    """The Verilator runtime objects (verilated.o and the like), compiled once per build folder.

    They do not depend on the model, so a build whose compile line for one of them
    matches a stored copy takes that copy rather than compiling it again.
    """

    def __init__(self, build_dir, make):
        self.build_dir = build_dir
        self.make = [arg for arg in make if not arg.startswith("-j") and not arg.isdigit()]
        self.store_dir = build_dir.parent / ".runtime"
        self.missing = {}

    def _names(self):
        names = []
        listing = False
        for line in (self.build_dir / "Vtop_classes.mk").read_text().splitlines():
            if line.startswith(("VM_GLOBAL_FAST +=", "VM_GLOBAL_SLOW +=")):
                listing = True
            elif listing and line.strip():
                names.append(line.strip(" \\"))
            else:
                listing = False
        return names

    def _key(self, name):
        result = subprocess.run(self.make + ["--no-print-directory", "-n", "-B", f"{name}.o"],
                                cwd=self.build_dir, capture_output=True, text=True)
        if result.returncode != 0 or f"{name}.o" not in result.stdout:
            return None
        return hashlib.sha1(result.stdout.encode()).hexdigest()[:16]

    def fetch(self):
        stamp = (self.build_dir / "Vtop.mk").stat().st_mtime
        for name in self._names():
            target = self.build_dir / f"{name}.o"
            if target.is_file() and target.stat().st_mtime >= stamp:
                continue
            key = self._key(name)
            if key is None:
                continue
            stored = self.store_dir / key / f"{name}.o"
            if stored.is_file():
                shutil.copyfile(stored, target)
                now = time.time()
                os.utime(target, (now, now))
            else:
                self.missing[name] = key

    def store(self):
        for name, key in self.missing.items():
            built = self.build_dir / f"{name}.o"
            folder = self.store_dir / key
            folder.mkdir(parents=True, exist_ok=True)
            partial = folder / f".{name}.{os.getpid()}"
            shutil.copyfile(built, partial)
            os.replace(partial, folder / f"{name}.o")


# OBJECT REUSE
def _finished(reference, toplevel):
    binary = reference / toplevel
    if not (reference / "Vtop.mk").is_file() or not binary.is_file():
        return False
    built = binary.stat().st_mtime
    return all(obj.stat().st_mtime <= built for obj in reference.glob("*.o"))


def _seed(reference, build_dir):
    """Start from a copy of the reference build; _restore_stamps then keeps its objects."""
    shutil.copytree(reference, build_dir, symlinks=True, dirs_exist_ok=True,
                    ignore=shutil.ignore_patterns("run_*", "results_*", "sim_build"))


def _restore_stamps(reference, build_dir):
    """Give each file that Verilator wrote equal to the reference's the reference's time stamp.

    Verilator rewrites every output file, so without this make would compile all of the
    model again rather than only the C++ that changed.
    """
    for path in build_dir.iterdir():
        original = reference / path.name
        if not path.is_file() or not original.is_file():
            continue
        stamp = original.stat()
        if path.stat().st_mtime_ns != stamp.st_mtime_ns and _same_output(path, original):
            os.utime(path, ns=(stamp.st_atime_ns, stamp.st_mtime_ns))


def _same_output(path, original):
    if path.name != "Vtop.mk":
        return filecmp.cmp(path, original, shallow=False)
    # Vtop.mk reaches the cocotb main file by a relative path, which differs for a copy at
    # another depth. Only VPATH uses it, and the runtime objects that depend on Vtop.mk
    # compile with the same flags, so that block is left out of the comparison.
    return _without_user_dir(path) == _without_user_dir(original)


def _without_user_dir(path):
    kept = []
    skipping = False
    for line in path.read_text().splitlines():
        if line.startswith("VM_USER_DIR ="):
            skipping = True
        elif skipping and not line.strip():
            skipping = False
        if not skipping:
            kept.append(line)
    return kept


def coverage_file(build_dir, test_module, tag, seed):
    """Where one run writes its coverage: one file per build, module, case, seed and pytest node.

    The node id (from PYTEST_CURRENT_TEST) tells apart two pytest cases that run the same
    case and seed on one build; it is hashed to keep the name short, and is the same on every
    run, so a rerun overwrites its own file rather than adding one.
    """
    node = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" (", 1)[0]
    digest = hashlib.sha1(node.encode()).hexdigest()[:8]
    name = re.sub(r"[^A-Za-z0-9_.-]", "_", f"{test_module}.{tag}.s{seed}.{digest}.dat")
    return BUILD / "coverage" / build_dir.name / name


def _test(runner, build_dir, toplevel, test_module, testcase, seed, test_dir, extra_env):
    tag = testcase if isinstance(testcase, str) else "all"
    coverage = coverage_file(build_dir, test_module, tag, seed)
    # Two pytest cases can run one case and seed on one build at once, so the
    # results file carries the node digest too.
    results = build_dir / f"results_{coverage.stem}.xml"
    coverage.parent.mkdir(parents=True, exist_ok=True)
    coverage.unlink(missing_ok=True)
    runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        seed=seed,
        build_dir=str(build_dir),
        test_dir=str(test_dir) if test_dir else None,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                  f"+verilator+coverage+file+{coverage.resolve()}"],
        extra_env=extra_env or {},
        results_xml=str(results),
    )
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} failed"
