# seconds 80
[options]
timeout 600
mode prove

[engines]
abc pdr -l

[script]
read_slang gsl_mgmt.v mgmt_reset.sv --top mgmt_reset
prep -top mgmt_reset
memory_map
opt -full
splitcells
opt_clean -purge

[files]
rtl/gsl_defs.vh
rtl/gsl_mgmt.v
dv/formal/mgmt/mgmt_reset.sv
