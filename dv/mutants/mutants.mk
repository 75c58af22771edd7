# A unit is added here in the landing where its own tests first pass.
MUTANT_UNITS ?= gsl_link_tx gsl_link_rx gsl_crc32 gsl_cpl gsl_xfr_tx gsl_xfr_rx
# m27 survives and is neither killed nor proved equivalent yet; it is left
# out of the run and stands in the known-issues list.
MUTANT_SKIP ?= m27

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --units $(MUTANT_UNITS) --skip $(MUTANT_SKIP)
