# seconds 10
[options]
mode prove

[engines]
abc pdr -l

[script]
read_slang -D GO_ONLY coh_tx_harness.sv gsl_coh_tx.v --top coh_tx_harness
prep -top coh_tx_harness

[files]
rtl/gsl_defs.vh
rtl/gsl_coh_tx.v
dv/formal/coh/coh_tx_harness.sv
