`verilator_config
// Directory contents for the plane checks, read through the symbol table
public_flat_rd -module "glc_ram_1rw" -var "mem_reg"
