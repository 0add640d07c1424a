// =============================================================================
// pdm_top_visible.vlt : signals of pdm_top that the testbench reaches
// =============================================================================
`verilator_config

// Ports
public_flat_rw -module "pdm_top" -var "clk"
public_flat_rw -module "pdm_top" -var "rst_n"
public_flat_rw -module "pdm_top" -var "irq"
public_flat_rw -module "pdm_top" -var "s?_axi_*"
public_flat_rw -module "pdm_top" -var "apb_*"
public_flat_rw -module "pdm_top" -var "phy*"

// Read-return tracking FIFO occupancy
public_flat_rd -module "pdm_fifo" -var "count"
