# seconds 270
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang exec_miss_harness.sv gsl_rx_exec.v gsl_rx_exec_bord.v gsl_rx_exec_ffs.v gsl_rx_exec_rsp.v gsl_rx_exec_slot.v gsl_rx_exec_wr.v gsl_win_table.v gsl_atomic.v gsl_atomic_alu.v gsl_ram_1r1w.v --top exec_miss_harness -G RETURNS=0
prep -top exec_miss_harness

[files]
rtl/gsl_defs.vh
rtl/gsl_rx_exec.v
rtl/gsl_rx_exec_bord.v
rtl/gsl_rx_exec_ffs.v
rtl/gsl_rx_exec_rsp.v
rtl/gsl_rx_exec_slot.v
rtl/gsl_rx_exec_wr.v
rtl/gsl_win_table.v
rtl/gsl_atomic.v
rtl/gsl_atomic_alu.v
rtl/gsl_ram_1r1w.v
dv/formal/rx_exec/exec_miss_harness.sv
