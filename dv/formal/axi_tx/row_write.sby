# seconds 30
[options]
mode prove

[engines]
abc pdr -l

[script]
read_slang -I . --top row_write -G COHERENT=0 row_write.sv gsl_axi_tx.v gsl_axi_tx_rd.v gsl_axi_tx_stage.v gsl_ram_sp.v gsl_xfr_tx.v gsl_xfr_cal.v gsl_xfr_tx_place.v gsl_xfr_tx_row.v gsl_xfr_tx_coh.v gsl_ram_1r1w.v
prep -top row_write
flatten
opt_clean
setundef -anyseq

[files]
row_write.sv dv/formal/axi_tx/row_write.sv
gsl_defs.vh rtl/gsl_defs.vh
gsl_axi_tx.v rtl/gsl_axi_tx.v
gsl_axi_tx_rd.v rtl/gsl_axi_tx_rd.v
gsl_axi_tx_stage.v rtl/gsl_axi_tx_stage.v
gsl_ram_sp.v rtl/gsl_ram_sp.v
gsl_xfr_tx.v rtl/gsl_xfr_tx.v
gsl_xfr_cal.v rtl/gsl_xfr_cal.v
gsl_xfr_tx_place.v rtl/gsl_xfr_tx_place.v
gsl_xfr_tx_row.v rtl/gsl_xfr_tx_row.v
gsl_xfr_tx_coh.v rtl/gsl_xfr_tx_coh.v
gsl_ram_1r1w.v rtl/gsl_ram_1r1w.v
