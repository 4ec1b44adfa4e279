`verilator_config
// Signals read by the throughput probe (--probe), only in the probe build

// Router output allocation and the local inputs
public_flat_rd -module "glc_rtr" -var "win_valid"
public_flat_rd -module "glc_rtr" -var "in_empty"
public_flat_rd -module "glc_rtr" -var "req_valid"
public_flat_rd -module "glc_rtr" -var "out_stall"
public_flat_rd -module "glc_rtr" -var "out_fits_one"
public_flat_rd -module "glc_rtr" -var "out_fits_two"
public_flat_rd -module "glc_rtr" -var "out_held"
public_flat_rd -module "glc_rtr" -var "msg_rtr_inj_valid"

// Message layer injection lanes and ejection lanes
public_flat_rd -module "glc_msg_inj" -var "cand_valid"
public_flat_rd -module "glc_msg_inj" -var "lane_req"
public_flat_rd -module "glc_msg_inj" -var "lock_reg"
public_flat_rd -module "glc_msg_inj" -var "stage_valid"
public_flat_rd -module "glc_msg_inj" -var "stage_full"
public_flat_rd -module "glc_msg_inj" -var "ch_valid"
public_flat_rd -module "glc_msg_inj" -var "ch_ready"
public_flat_rd -module "glc_msg_inj" -var "route"
public_flat_rd -module "glc_msg_inj" -var "lane_grant"
public_flat_rd -module "glc_msg_ej_lane" -var "count"
public_flat_rd -module "glc_msg_ej_lane" -var "pend"
public_flat_rd -module "glc_msg_ej_lane" -var "free_valid_reg"
public_flat_rd -module "glc_msg_ej_lane" -var "head_valid"
public_flat_rd -module "glc_msg_ej_lane" -var "pop"

// Link transmitters
public_flat_rd -module "glc_link" -var "new_avail"
public_flat_rd -module "glc_link" -var "send_new"
public_flat_rd -module "glc_link" -var "send_replay"

// Directory issue
public_flat_rd -module "glc_dir" -var "same_set_stall"
public_flat_rd -module "glc_dir" -var "bank_write_stall"
public_flat_rd -module "glc_dir" -var "sweep_reg"
public_flat_rd -module "glc_ht_sched" -var "dir_valid_reg"
public_flat_rd -module "glc_ht_sched" -var "dir_fire"
public_flat_rd -module "glc_ht_sched" -var "dir_lookup_held"
public_flat_rd -module "glc_ht_sched" -var "dir_bank_valid"
public_flat_rd -module "glc_ht_sched" -var "dir_bank_busy"
public_flat_rd -module "glc_ht_sched" -var "demote_dir"
public_flat_rd -module "glc_ht_sched" -var "dir_req"
public_flat_rd -module "glc_ht_sched" -var "e_valid"
public_flat_rd -module "glc_ht_sched" -var "mreq_valid_reg"
public_flat_rd -module "glc_ht_sched" -var "mreq_pick_valid"
public_flat_rd -module "glc_ht_sched" -var "ht_sp_req_ready"

// Tracker channels to and from the message layer
public_flat_rd -module "glc_ht" -var "msg_ht_req_valid"
public_flat_rd -module "glc_ht" -var "msg_ht_req_ready"
public_flat_rd -module "glc_ht" -var "ht_msg_dat_valid"
public_flat_rd -module "glc_ht" -var "ht_msg_dat_ready"
public_flat_rd -module "glc_rt" -var "msg_rt_dat_valid"
public_flat_rd -module "glc_rt" -var "msg_rt_dat_ready"

// Home tracker read data path: line buffer writes, data pick and output queue
public_flat_rd -module "glc_ht_data" -var "e_want_dat"
public_flat_rd -module "glc_ht_data" -var "dat_pick_valid"
public_flat_rd -module "glc_ht_data" -var "dat_room"
public_flat_rd -module "glc_ht_data" -var "dat_fifo_count"
public_flat_rd -module "glc_ht_data" -var "lane_wr_valid"
public_flat_rd -module "glc_ht_lbuf" -var "lane_stage_valid_reg"
public_flat_rd -module "glc_ht_lbuf" -var "lane0_go"
public_flat_rd -module "glc_ht_lbuf" -var "lane1_go"
public_flat_rd -module "glc_ht_lbuf" -var "line_rd_valid"
public_flat_rd -module "glc_ht_lbuf" -var "line_rd_grant"

// Requester tracker line buffer and delivery to the socket
public_flat_rd -module "glc_rt_linebuf" -var "line_wr_valid"
public_flat_rd -module "glc_rt_deliver" -var "cur_valid_reg"
public_flat_rd -module "glc_rt_deliver" -var "next_valid_reg"
