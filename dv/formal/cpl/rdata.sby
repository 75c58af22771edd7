# seconds 7
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . rdata_check.sv gsl_cpl_rdata.v gsl_ram_sp.v --top rdata_check
prep -top rdata_check
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/gsl_defs.vh
dv/formal/cpl/rdata_check.sv
rtl/gsl_cpl_rdata.v
rtl/gsl_ram_sp.v
