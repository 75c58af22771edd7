# seconds 280
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . cpl_check.sv copies.sv gsl_cpl.v gsl_cpl_fifo.v gsl_cpl_regq.v gsl_cpl_pool.v gsl_cpl_sweep.v gsl_cpl_wrel.v gsl_cpl_rrel.v gsl_cpl_rdata.v gsl_ram_1r1w.v gsl_ram_sp.v --top cpl_check -G CHECK=0 -G INDUCT=1
prep -top cpl_check
memory_map
opt -fast
setundef -anyseq

[files]
rtl/gsl_defs.vh
dv/formal/cpl/cpl_check.sv
dv/formal/cpl/copies.sv
rtl/gsl_cpl.v
rtl/gsl_cpl_fifo.v
rtl/gsl_cpl_regq.v
rtl/gsl_cpl_pool.v
rtl/gsl_cpl_sweep.v
rtl/gsl_cpl_wrel.v
rtl/gsl_cpl_rrel.v
rtl/gsl_cpl_rdata.v
rtl/gsl_ram_1r1w.v
rtl/gsl_ram_sp.v
