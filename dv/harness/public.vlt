`verilator_config
// The power manager's clock enables, read by the harness every cycle
public_flat_rd -module "glc_top" -var "pm_unit_en"
