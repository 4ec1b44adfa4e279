`verilator_config
// The power manager's clock enables, read by the harness every cycle
public_flat_rd -module "glc_top" -var "pm_unit_en"
// Tracker entry bank enables and entry busy bits, for bank checks
public_flat_rd -module "glc_top" -var "ht_bank_en"
public_flat_rd -module "glc_top" -var "rt_bank_en"
public_flat_rd -module "glc_ht" -var "e_valid"
public_flat_rd -module "glc_rt" -var "active"
// Directory contents for the plane checks, read through the symbol table
public_flat_rd -module "glc_ram_1rw" -var "mem_reg"
