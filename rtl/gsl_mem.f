+incdir+rtl
rtl/gsl_ram_sp.v
rtl/gsl_ram_1r1w.v
rtl/gsl_csr.v
rtl/gsl_mgmt.v
rtl/gsl_credit.v
rtl/gsl_link_tx.v
rtl/gsl_link_rx.v
rtl/gsl_xfr_tx.v
rtl/gsl_xfr_rx.v
rtl/gsl_axi_tx.v
rtl/gsl_cpl.v
rtl/gsl_rx_exec.v
rtl/gsl_top.v
