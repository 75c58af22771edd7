# FORMAL
# Every dv/formal/<unit>/*.sby is one proof and must end in PASS. A failure,
# an error, a time-out or an undecided proof fails the target.
# An ABC engine is written "abc pdr -l": SymbiYosys adds -l, ABC's anytime
# schedule, whose time limits per assertion make the run time vary from run to
# run; the second -l turns it off.
FORMAL_SBY := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_JOBS ?= $(JOBS)

.PHONY: formal
formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) $(FORMAL_SBY)
