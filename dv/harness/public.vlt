`verilator_config
// The power manager's clock enables, read by the harness every cycle
public_flat_rd -module "glc_top" -var "pm_unit_en"
// Directory contents for the plane checks, read through the symbol table
public_flat_rd -module "glc_ram_1rw" -var "mem_reg"
