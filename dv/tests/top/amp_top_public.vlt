`verilator_config
// The testbench reaches the design only through the top-level ports: only they are made
// visible to VPI, so Verilator keeps optimizing everything inside. (The cocotb runner's
// default of every signal public slows the simulation many times over, and a wildcard over
// every variable of amp_cde_top exhausts memory when the bring-up configuration is built.)
public_flat_rw -module "amp_cde_top" -var "clk_i"
public_flat_rw -module "amp_cde_top" -var "rst_ni"
public_flat_rw -module "amp_cde_top" -var "reg_clk_i"
public_flat_rw -module "amp_cde_top" -var "reg_rst_ni"
public_flat_rw -module "amp_cde_top" -var "irq_o"
public_flat_rw -module "amp_cde_top" -var "m_axi_*"
public_flat_rw -module "amp_cde_top" -var "s_axil_*"
