# Gongola-SUL build and check targets.

PYTHON ?= python3
YOSYS ?= yosys
VERILATOR ?= verilator
SLANG ?= slang
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

MEM_F := rtl/gsl_mem.f
COH_F := rtl/gsl_coh.f
RTL_SRC = $(shell grep -v '^+' $(MEM_F))
COH_SRC = $(shell grep -v '^+' $(COH_F))

.PHONY: all ci lint test elab model mutants coverage clean synth

all: ci

# CI
# Lint and elab do not depend on the tests, so they run beside make test at a lower
# priority and take the cores that the tests leave idle. Mutants reuse the objects of
# the test builds and coverage merges the test runs, so both wait for it. Formal runs
# last and alone, because several proofs have a wall-clock time-out.
CI_STEPS := lint elab test mutants coverage formal
CI_NICE := lint elab

ci:
	$(MAKE) --no-print-directory -j $(words $(CI_STEPS)) $(addprefix ci-,$(CI_STEPS))

.PHONY: $(addprefix ci-,$(CI_STEPS))
ci-mutants ci-coverage: ci-test
ci-formal: ci-mutants ci-coverage

$(addprefix ci-,$(CI_STEPS)):
	$(if $(filter $(@:ci-%=%),$(CI_NICE)),nice -n 10) $(MAKE) --no-print-directory $(@:ci-%=%)

# LINT
lint:
	$(VERILATOR) --lint-only -Wall -Irtl lint/waivers.vlt -f $(MEM_F) --top-module gsl_top -GCOHERENT=0
	$(VERILATOR) --lint-only -Wall -Irtl lint/waivers.vlt -f $(COH_F) --top-module gsl_top -GCOHERENT=1
	$(VERILATOR) --lint-only -Wall -Irtl lint/waivers.vlt -f $(MEM_F) --top-module gsl_top -GLAYOUT=1
	$(VERILATOR) --lint-only -Wall -Irtl lint/waivers.vlt -f $(COH_F) --top-module gsl_top -GCOHERENT=1 -GLAYOUT=1
	$(SLANG) -q -Irtl --top gsl_top -G COHERENT=0 $(RTL_SRC)
	$(SLANG) -q -Irtl --top gsl_top -G COHERENT=1 $(COH_SRC)

# TEST
# Each run writes its coverage under $(BUILD)/coverage; a fresh run starts it empty.
# The longest cases start first, by dv/durations.tsv, which
# "dv/common/durations.py $(BUILD)/pytest.xml" writes from a run.
test:
	rm -rf $(BUILD)/coverage
	$(PYTHON) -m pytest dv -q -rA -n $(JOBS) --dist load --maxschedchunk 1 --junitxml=$(BUILD)/pytest.xml

# PERF
# The rate cases at their other seeds and the repeats of make test cases at another size,
# seed, delay or ppm sign, outside CI.
PERF_JOBS ?= 4

.PHONY: perf
perf:
	GSL_PERF=1 $(PYTHON) -m pytest dv/top/test_perf.py dv/top/test_completer.py::test_read_rate \
	    dv/top/test_completer.py::test_write_rate dv/top/test_time.py::test_sync_agreement \
	    dv/time/test_tsync.py::test_agreement dv/top/test_packing.py::test_completions_full \
	    dv/top/test_packing.py::test_backpressure_and_reset_full dv/top/test_top.py::test_random_traffic \
	    -q -rA -n $(PERF_JOBS) --junitxml=$(BUILD)/perf.xml

# SOAK
# Random mixes of traffic, link faults, resets and timeouts in both builds, outside CI:
# one run per seed and build, SOAK_EPOCHS epochs each.
SOAK_SEEDS ?= 1-8
SOAK_EPOCHS ?= 10
SOAK_BUILDS ?= mem,coh
SOAK_JOBS ?= 2

.PHONY: soak
soak:
	GSL_SOAK=1 GSL_SOAK_SEEDS=$(SOAK_SEEDS) GSL_SOAK_EPOCHS=$(SOAK_EPOCHS) GSL_SOAK_BUILDS=$(SOAK_BUILDS) \
	    $(PYTHON) -m pytest dv/top/test_soak.py -q -rA -n $(SOAK_JOBS) --dist load --junitxml=$(BUILD)/soak.xml

# COVERAGE
# Merges the coverage that make test left in $(BUILD)/coverage and checks it per unit.
coverage:
	$(PYTHON) dv/coverage/report.py --build $(BUILD)

# ELAB
elab:
	mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab_mem.log -p 'read_slang -I rtl -G COHERENT=0 --top gsl_top $(RTL_SRC); tcl syn/elab_check.tcl'
	$(YOSYS) -q -l $(BUILD)/elab_coh.log -p 'read_slang -I rtl -G COHERENT=1 --top gsl_top $(COH_SRC); tcl syn/elab_check.tcl'

# SYNTH
# Full size by default; LAYOUT=1 synthesizes the layout size into its own folder.
LAYOUT ?= 0
SYN_BUILDS ?= mem coh
SYN_JOBS ?= 3
SYN_DIR := $(BUILD)/synth$(if $(filter 1,$(LAYOUT)),/layout)

synth:
	syn/synth.sh $(SYN_DIR) $(LAYOUT) $(SYN_JOBS) $(SYN_BUILDS)

# PNR
# Layout of the blocks of gsl_top at the layout size with the stock OpenROAD
# flow, outside CI. The port budgets and the list of blocks come from
# make synth LAYOUT=1 in PNR_SYNTH, which runs first when its output is missing
# or older than the RTL or the synthesis scripts. PNR_UNITS names blocks by
# instance path; empty, every block is laid out, PNR_JOBS at a time, each on
# its share of the cores (PNR_CORES).
PNR_UNITS ?=
PNR_DIR := $(BUILD)/pnr
PNR_SYNTH ?= $(BUILD)/synth/layout
PNR_JOBS ?= 4
SYN_INPUTS := $(RTL_SRC) $(COH_SRC) $(wildcard rtl/*.vh rtl/*_macro.v syn/*.tcl syn/*.sh syn/*.py) syn/pnr/config.mk

.PHONY: pnr
pnr: $(PNR_SYNTH)/done
	PNR_SYNTH=$(PNR_SYNTH) PNR_JOBS=$(PNR_JOBS) syn/pnr/pnr.sh $(PNR_DIR) $(PNR_UNITS)

$(PNR_SYNTH)/done: $(SYN_INPUTS)
	syn/synth.sh $(PNR_SYNTH) 1 $(SYN_JOBS) mem coh

# GATES
# Gate-level runs at the layout size in Icarus, outside CI. The reset check takes
# the whole netlist of the memory build from X. Each unit row then puts the netlist
# of one unit in instance A of the pair, the routed one where GATES_LAYOUT has it,
# and runs the row's pair tests, GATES_JOBS rows at a time. The top row puts the
# whole netlist in instance A. GATES_SYNTH names finished make synth LAYOUT=1
# output to use instead of synthesizing afresh, and GATES_ROWS picks rows by
# instance (u_cpl top), all of them when empty.
GATES_DIR := $(BUILD)/gates
GATES_SYNTH ?=
GATES_LAYOUT ?= $(PNR_DIR)
GATES_JOBS ?= 3
GATES_ROWS ?=
GATES_NETLISTS := $(or $(GATES_SYNTH),$(BUILD)/synth/layout)

.PHONY: gates
gates:
	$(if $(GATES_SYNTH),,syn/synth.sh $(GATES_NETLISTS) 1 $(SYN_JOBS) mem coh)
	status=0; \
	$(PYTHON) dv/gates/run.py reset $(GATES_NETLISTS) $(GATES_DIR) || status=1; \
	$(PYTHON) dv/gates/run.py rows $(GATES_NETLISTS) $(GATES_DIR) $(addprefix --layout ,$(GATES_LAYOUT)) \
	    $(addprefix --unit ,$(GATES_ROWS)) --jobs $(GATES_JOBS) || status=1; \
	exit $$status

# MODEL
include model/model.mk

# FORMAL
include dv/formal/formal.mk

# MUTANTS
include dv/mutants/mutants.mk

clean:
	rm -rf $(BUILD)
