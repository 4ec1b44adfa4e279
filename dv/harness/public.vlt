`verilator_config
// Clock enables and tracker entry state under the names that the
// specification gives the testbench, read every cycle through the symbol table
public_flat_rd -module "glc_top" -var "pm_unit_en"
public_flat_rd -module "glc_top" -var "ht_bank_en"
public_flat_rd -module "glc_top" -var "rt_bank_en"
public_flat_rd -module "glc_ht" -var "e_valid"
public_flat_rd -module "glc_rt" -var "active"
// Enable and latch of every clock gate, for the test_mode check
public_flat_rd -module "glc_clock_gate" -var "en"
public_flat_rd -module "glc_clock_gate" -var "en_latch"
// Directory contents for the plane checks, read through the symbol table
public_flat_rd -module "glc_ram_1rw" -var "mem_reg"
// Push arming, issue, kills, quiesce and instance idle for the functional
// cover points
public_flat_rd -module "glc_top" -var "dir_push_arm_valid"
public_flat_rd -module "glc_top" -var "dir_push_arm_addr"
public_flat_rd -module "glc_top" -var "push_ht_req_valid"
public_flat_rd -module "glc_top" -var "push_ht_req_ready"
public_flat_rd -module "glc_top" -var "push_ht_req_addr"
public_flat_rd -module "glc_top" -var "ht_push_kill_valid"
public_flat_rd -module "glc_top" -var "ht_push_kill_addr"
public_flat_rd -module "glc_top" -var "pm_quiesce"
public_flat_rd -module "glc_top" -var "pm_inst_idle"
public_flat_rd -module "glc_ht_push" -var "victim_valid"
public_flat_rd -module "glc_ht_push" -var "victim_addr"
// The requester tracker's request allocation, snoop intake and snoop
// answers, for the order of a snoop and an own request on a pushed line
public_flat_rd -module "glc_rt" -var "sp_rt_req_valid"
public_flat_rd -module "glc_rt" -var "sp_rt_req_ready"
public_flat_rd -module "glc_rt" -var "sp_rt_req_op"
public_flat_rd -module "glc_rt" -var "sp_rt_req_addr"
public_flat_rd -module "glc_rt" -var "msg_rt_snp_valid"
public_flat_rd -module "glc_rt" -var "msg_rt_snp_ready"
public_flat_rd -module "glc_rt" -var "msg_rt_snp_op"
public_flat_rd -module "glc_rt" -var "msg_rt_snp_addr"
// Push engine state for the per-home trace of the halo workloads
public_flat_rd -module "glc_push" -var "arm_take"
public_flat_rd -module "glc_push" -var "throttle_block"
public_flat_rd -module "glc_push" -var "taken"
public_flat_rd -module "glc_push" -var "kill"
public_flat_rd -module "glc_push" -var "ht_push_kill_late"
public_flat_rd -module "glc_push" -var "ht_push_rpt_valid"
public_flat_rd -module "glc_push" -var "ht_push_rpt_kind"
public_flat_rd -module "glc_push" -var "ht_push_rpt_reader"
public_flat_rd -module "glc_push" -var "push_ht_req_reader"
public_flat_rd -module "glc_push_adapt" -var "delay_reg"
public_flat_rd -module "glc_push_adapt" -var "bucket_reg"
public_flat_rd -module "glc_push_adapt" -var "committed"
