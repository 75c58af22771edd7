# seconds 10
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . pool_check.sv copies.sv gsl_cpl_pool.v gsl_cpl_fifo.v gsl_ram_1r1w.v --top pool_check
prep -top pool_check

[files]
dv/formal/cpl/pool_check.sv
dv/formal/cpl/copies.sv
rtl/gsl_cpl_pool.v
rtl/gsl_cpl_fifo.v
rtl/gsl_ram_1r1w.v
