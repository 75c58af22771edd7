# A unit is added here in the landing where its own tests first pass.
MUTANT_UNITS ?= gsl_link_tx gsl_link_rx gsl_crc32 gsl_cpl

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --units $(MUTANT_UNITS)
