+incdir+rtl
rtl/gsl_atomic.v
rtl/gsl_atomic_alu.v
rtl/gsl_axi_tx.v
rtl/gsl_axi_tx_rd.v
rtl/gsl_axi_tx_stage.v
rtl/gsl_cpl.v
rtl/gsl_cpl_fifo.v
rtl/gsl_cpl_pool.v
rtl/gsl_cpl_rdata.v
rtl/gsl_cpl_regq.v
rtl/gsl_cpl_rrel.v
rtl/gsl_cpl_sweep.v
rtl/gsl_cpl_wrel.v
rtl/gsl_crc32.v
rtl/gsl_credit.v
rtl/gsl_csr.v
rtl/gsl_link_rx.v
rtl/gsl_link_tx.v
rtl/gsl_mgmt.v
rtl/gsl_ram_1r1w.v
rtl/gsl_ram_sp.v
rtl/gsl_rx_exec.v
rtl/gsl_rx_exec_bord.v
rtl/gsl_rx_exec_ffs.v
rtl/gsl_rx_exec_rsp.v
rtl/gsl_rx_exec_slot.v
rtl/gsl_rx_exec_wr.v
rtl/gsl_win_table.v
rtl/gsl_xfr_cal.v
rtl/gsl_xfr_rx.v
rtl/gsl_xfr_rx_dat.v
rtl/gsl_xfr_rx_fifo.v
rtl/gsl_xfr_rx_msg.v
rtl/gsl_xfr_rx_parse.v
rtl/gsl_xfr_rx_row.v
rtl/gsl_xfr_tx.v
rtl/gsl_xfr_tx_place.v
rtl/gsl_xfr_tx_row.v
rtl/gsl_time.v
rtl/gsl_time_acc.v
rtl/gsl_top.v
