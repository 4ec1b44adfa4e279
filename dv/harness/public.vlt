`verilator_config
// Clock enables under the names of the specification, read by the harness
// every cycle through the symbol table
public_flat_rd -module "glc_top" -var "ev_unit_en"
public_flat_rd -module "glc_regs" -var "ev_unit_en"
// Directory contents for the plane checks, read through the symbol table
public_flat_rd -module "glc_ram_1rw" -var "mem_reg"
