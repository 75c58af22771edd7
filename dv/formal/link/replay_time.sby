# seconds 100
[options]
timeout 600
mode prove

[engines]
abc pdr -l

[script]
read_slang -D CHECK_REPLAY_TIME gsl_link_tx.v gsl_link_rx.v gsl_ram_sp.v gsl_ram_1r1w.v gsl_crc32_header.v link_pair.sv --top link_pair
prep -top link_pair
memory_map
opt -full
splitcells
opt_clean -purge

[files]
rtl/gsl_defs.vh
rtl/gsl_link_tx.v
rtl/gsl_link_rx.v
rtl/gsl_ram_sp.v
rtl/gsl_ram_1r1w.v
dv/formal/link/gsl_crc32_header.v
dv/formal/link/link_pair.sv
