# seconds 20
[options]
timeout 600
mode prove

[engines]
abc pdr -l

[script]
read_slang gsl_link_tx.v gsl_ram_sp.v gsl_ram_1r1w.v gsl_crc32_header.v link_tx_cadence.sv -G REPLAY_DEPTH=8 -G SEQ_W=4 --top link_tx_cadence
prep -top link_tx_cadence
cutpoint w:u_tx.timer_expired
memory_map
opt -full
splitcells
opt_clean -purge

[files]
rtl/gsl_defs.vh
rtl/gsl_link_tx.v
rtl/gsl_ram_sp.v
rtl/gsl_ram_1r1w.v
dv/formal/link/gsl_crc32_header.v
dv/formal/link/link_tx_cadence.sv
