# seconds 5
[options]
mode prove

[engines]
abc pdr -l

[script]
read_slang win_harness.sv gsl_win_table.v gsl_rx_exec_ffs.v --top win_harness
prep -top win_harness

[files]
rtl/gsl_defs.vh
rtl/gsl_win_table.v
rtl/gsl_rx_exec_ffs.v
dv/formal/rx_exec/win_harness.sv
