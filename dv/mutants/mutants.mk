# A unit is added here in the landing where its own tests first pass.
MUTANT_UNITS ?= gsl_link_tx gsl_link_rx gsl_crc32 gsl_cpl gsl_xfr_tx gsl_xfr_rx gsl_axi_tx gsl_rx_exec gsl_mgmt gsl_csr gsl_atomic gsl_time gsl_coh
# Rows proved equivalent by mutant-proofs (m08, m10, m25, m27) and the waived
# m04 survive their tests, so they are not run. The table gives the reasons.
MUTANT_SKIP ?= m04 m08 m10 m25 m27

.PHONY: mutants mutant-proofs
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --units $(MUTANT_UNITS) --skip $(MUTANT_SKIP)

# EQUIVALENCE PROOFS
# Each line must end in a pass. A counterexample, an undecided proof or a
# time-out fails the target. It takes about 13 minutes, so it runs outside ci.
PROVE = $(PYTHON) dv/mutants/prove.py --build $(BUILD)/proofs --timeout 900

mutant-proofs:
	$(PROVE) m08 --top sweep_pool --wrapper sweep_pool.v --set TAGS=64 \
	  --files gsl_cpl_sweep.v gsl_cpl_pool.v gsl_cpl_fifo.v gsl_ram_1r1w.v
	$(PROVE) m10 --top gsl_link_rx --files gsl_link_rx.v gsl_crc32.v
	$(PROVE) m25 --top mgmt_time --wrapper mgmt_time.v --files gsl_mgmt.v gsl_time.v gsl_time_acc.v
	$(PROVE) m27 --top gsl_xfr_rx_parse --reset "" --set COHERENT=0 --files gsl_xfr_rx_parse.v
	$(PROVE) m27 --top gsl_xfr_rx_parse --reset "" --set COHERENT=1 --files gsl_xfr_rx_parse.v
