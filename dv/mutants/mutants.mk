# A unit is added here in the landing where its own tests first pass.
MUTANT_UNITS ?= gsl_link_tx gsl_link_rx gsl_crc32 gsl_cpl gsl_xfr_tx gsl_xfr_rx gsl_axi_tx gsl_rx_exec gsl_mgmt gsl_csr gsl_atomic gsl_time gsl_coh
# Open survivors, neither killed nor proved equivalent by eqy, are left out of
# the run and stand in the known-issues list with their reasons in the table.
MUTANT_SKIP ?= m04 m08 m10 m25 m27

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --units $(MUTANT_UNITS) --skip $(MUTANT_SKIP)
