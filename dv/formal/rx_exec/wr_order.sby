# seconds 25
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang wr_order_harness.sv gsl_rx_exec_wr.v gsl_ram_1r1w.v --top wr_order_harness -G TOKENS=8 -G SLOTS=8 -G SW=3
prep -top wr_order_harness

[files]
rtl/gsl_defs.vh
rtl/gsl_rx_exec_wr.v
rtl/gsl_ram_1r1w.v
dv/formal/rx_exec/wr_order_harness.sv
