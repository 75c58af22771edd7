`verilator_config
// Only the testbench ports are reached from Python, so only they are public.
public_flat_rw -module "tb_pair" -var "*"
