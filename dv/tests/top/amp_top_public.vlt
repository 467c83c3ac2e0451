`verilator_config
// The testbench reaches the design only through the top-level ports: only they are made
// visible to VPI, so Verilator keeps optimizing everything inside (the cocotb runner's default
// of every signal public slows the simulation of amp_cde_top many times over).
public_flat_rw -module "amp_cde_top" -var "*"
