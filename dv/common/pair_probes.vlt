`verilator_config
// Testbench signals and the internal nets the tests read
public_flat_rw -module "tb_pair" -var "*"
public_flat_rw -module "tb_pair_coh" -var "*"
public_flat_rw -module "tb_switch" -var "*"
public_flat_rw -module "gsl_top" -var "link_rst"
public_flat_rw -module "gsl_credit" -var "rx_free_*"
public_flat_rw -module "gsl_time" -var "ev_done_reg"
public_flat_rw -module "gsl_time" -var "offset_view_reg"
public_flat_rw -module "gsl_time" -var "incr_reg"
public_flat_rw -module "gsl_time" -var "t1_reg"
public_flat_rw -module "gsl_time" -var "t2_reg"
public_flat_rw -module "gsl_time" -var "t3_reg"
public_flat_rw -module "gsl_time" -var "acc_reg"
public_flat_rw -module "gsl_rx_exec" -var "xr_req0_valid"
public_flat_rw -module "gsl_rx_exec" -var "ex_req_pop"
public_flat_rw -module "gsl_rx_exec" -var "rd_free_ok"
public_flat_rw -module "gsl_rx_exec" -var "wr_free_ok"
public_flat_rw -module "gsl_rx_exec_slot" -var "busy_reg"
