# seconds 2
[options]
mode prove

[engines]
abc pdr -l

[script]
read_slang -I . queue_check.sv gsl_cpl_fifo.v gsl_cpl_regq.v gsl_ram_1r1w.v --top queue_check -G REGQ=1 -G DEPTH=2
prep -top queue_check
techmap
opt -fast
setundef -anyseq

[files]
dv/formal/cpl/queue_check.sv
rtl/gsl_cpl_fifo.v
rtl/gsl_cpl_regq.v
rtl/gsl_ram_1r1w.v
