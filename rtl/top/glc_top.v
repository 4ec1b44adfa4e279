`include "glc_defines.vh"
`include "dir/glc_dir_defines.vh"

// One bridge instance: socket port, trackers, directory, push engine,
// message layer, router, three links, registers and the power manager.
// There is no logic here beyond wiring, constant ties and the clock gates.
module glc_top (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [           `GLC_SOCK_W-1:0] strap_socket_id,
    input  wire [            `GLC_DIM_W-1:0] strap_dim,
    input  wire                              strap_half,
    input  wire                              test_mode,
    // s_req
    input  wire                              s_req_valid,
    output wire                              s_req_ready,
    input  wire [        `GLC_SREQ_OP_W-1:0] s_req_op,
    input  wire [          `GLC_LADDR_W-1:0] s_req_addr,
    input  wire [            `GLC_TAG_W-1:0] s_req_tag,
    // s_snp
    input  wire                              s_snp_valid,
    output wire                              s_snp_ready,
    input  wire                              s_snp_op,
    input  wire [          `GLC_LADDR_W-1:0] s_snp_addr,
    input  wire [            `GLC_TAG_W-1:0] s_snp_tag,
    // s_rsp
    input  wire                              s_rsp_valid,
    output wire                              s_rsp_ready,
    input  wire [        `GLC_SRSP_OP_W-1:0] s_rsp_op,
    input  wire [            `GLC_TAG_W-1:0] s_rsp_tag,
    // s_dat0
    input  wire                              s_dat0_valid,
    output wire                              s_dat0_ready,
    input  wire [      `GLC_SDAT_KIND_W-1:0] s_dat0_kind,
    input  wire [            `GLC_TAG_W-1:0] s_dat0_tag,
    input  wire                              s_dat0_beat,
    input  wire [           `GLC_BEAT_W-1:0] s_dat0_data,
    // s_dat1
    input  wire                              s_dat1_valid,
    output wire                              s_dat1_ready,
    input  wire [      `GLC_SDAT_KIND_W-1:0] s_dat1_kind,
    input  wire [            `GLC_TAG_W-1:0] s_dat1_tag,
    input  wire                              s_dat1_beat,
    input  wire [           `GLC_BEAT_W-1:0] s_dat1_data,
    // m_req
    output wire                              m_req_valid,
    input  wire                              m_req_ready,
    output wire [        `GLC_MREQ_OP_W-1:0] m_req_op,
    output wire [          `GLC_LADDR_W-1:0] m_req_addr,
    output wire [            `GLC_TAG_W-1:0] m_req_tag,
    // m_snp
    output wire                              m_snp_valid,
    input  wire                              m_snp_ready,
    output wire                              m_snp_op,
    output wire [          `GLC_LADDR_W-1:0] m_snp_addr,
    output wire [            `GLC_TAG_W-1:0] m_snp_tag,
    // m_rsp
    output wire                              m_rsp_valid,
    input  wire                              m_rsp_ready,
    output wire [        `GLC_MRSP_OP_W-1:0] m_rsp_op,
    output wire [            `GLC_TAG_W-1:0] m_rsp_tag,
    // m_dat0
    output wire                              m_dat0_valid,
    input  wire                              m_dat0_ready,
    output wire [      `GLC_MDAT_KIND_W-1:0] m_dat0_kind,
    output wire [            `GLC_TAG_W-1:0] m_dat0_tag,
    output wire                              m_dat0_beat,
    output wire [           `GLC_BEAT_W-1:0] m_dat0_data,
    // m_dat1
    output wire                              m_dat1_valid,
    input  wire                              m_dat1_ready,
    output wire [      `GLC_MDAT_KIND_W-1:0] m_dat1_kind,
    output wire [            `GLC_TAG_W-1:0] m_dat1_tag,
    output wire                              m_dat1_beat,
    output wire [           `GLC_BEAT_W-1:0] m_dat1_data,
    // PHY ports
    output wire [            `GLC_NLINK-1:0] phy_tx_valid,
    output wire [`GLC_NLINK*`GLC_FLIT_W-1:0] phy_tx_flit,
    input  wire [            `GLC_NLINK-1:0] phy_rx_valid,
    input  wire [`GLC_NLINK*`GLC_FLIT_W-1:0] phy_rx_flit,
    output wire [            `GLC_NLINK-1:0] phy_sleep,
    input  wire [            `GLC_NLINK-1:0] phy_awake,
    output wire [            `GLC_NLINK-1:0] phy_wake_out,
    input  wire [            `GLC_NLINK-1:0] phy_wake_in,
    // APB4
    input  wire                              s_apb_psel,
    input  wire                              s_apb_penable,
    input  wire                              s_apb_pwrite,
    input  wire [       `GLC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [       `GLC_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                       3:0] s_apb_pstrb,
    input  wire [                       2:0] s_apb_pprot,
    output wire [       `GLC_APB_DATA_W-1:0] s_apb_prdata,
    output wire                              s_apb_pready,
    output wire                              s_apb_pslverr,
    output wire                              irq
);

  localparam NL = `GLC_NLINK;
  localparam TW = `GLC_TAG_W;
  localparam AW = `GLC_LADDR_W;

  // Power manager
  wire                          pm_quiesce;
  wire                          pm_quiesced;
  wire                          pm_inst_idle;
  wire [    `GLC_PM_IDLE_W-1:0] pm_unit_idle;
  wire [     `GLC_PM_UNITS-1:0] pm_unit_en;
  wire [                NL-1:0] pm_link_stby_allow;
  wire                          cfg_pm_gate_en;
  wire                          cfg_pm_stby_en;
  wire [                   7:0] cfg_pm_hold;
  wire [                  15:0] cfg_pm_idle;
  wire [                  15:0] cfg_pm_link_idle;
  wire                          cfg_write;

  // Gated clocks
  wire                          ht_clk;
  wire                          rt_clk;
  wire                          dir_clk;
  wire                          msg_clk;
  wire                          rtr_clk;
  wire [                NL-1:0] link_clk;
  wire [    `GLC_TRK_BANKS-1:0] ht_bank_en;
  wire [    `GLC_TRK_BANKS-1:0] rt_bank_en;

  // Idle
  wire                          sp_idle;
  wire                          rt_idle;
  wire                          ht_idle;
  wire                          dir_idle;
  wire                          msg_idle;
  wire [        `GLC_NLINK-1:0] msg_ht_dat_sent;
  wire                          rtr_idle;
  wire [                NL-1:0] link_idle;

  // Configuration
  wire [    2*`GLC_NSOCK*3-1:0] cfg_route_own;
  wire [ NL*2*`GLC_NSOCK*3-1:0] cfg_route_nbr;
  wire [                NL-1:0] cfg_link_en;
  wire [                NL-1:0] cfg_link_failed;
  wire [                   3:0] cfg_ht_rsv_sock;
  wire [                   3:0] cfg_ht_rsv_push;
  wire [                   3:0] cfg_ht_rsv_evict;
  wire [                   8:0] cfg_ht_shared;
  wire [                  23:0] cfg_trk_timeout;
  wire [                  15:0] cfg_replay_timeout;
  wire [                   7:0] cfg_replay_limit;
  wire [                  15:0] cfg_stby_idle;
  wire                          cfg_push_en;
  wire [                   1:0] cfg_push_thresh;
  wire [                  12:0] cfg_push_delay_min;
  wire [                  12:0] cfg_push_delay_max;
  wire [                  12:0] cfg_push_delay_step;
  wire [                   7:0] cfg_throttle_cap;
  wire [                   7:0] cfg_throttle_leak;
  wire                          cfg_quiesce;

  // Events and errors
  wire [                NL-1:0] ev_link_tx_payload;
  wire [                NL-1:0] ev_link_tx_idle;
  wire [                NL-1:0] ev_link_rx_payload;
  wire [                NL-1:0] ev_link_crc_err;
  wire [                NL-1:0] ev_link_replay;
  wire [                NL-1:0] ev_link_standby;
  wire [                NL-1:0] ev_link_down;
  wire                          ev_ht_retry;
  wire                          ev_ht_remote_read;
  wire                          sp_err_valid;
  wire [                   3:0] sp_err_code;
  wire [                AW-1:0] sp_err_addr;
  wire                          rt_err_valid;
  wire [                   3:0] rt_err_code;
  wire [                AW-1:0] rt_err_addr;
  wire                          ht_err_valid;
  wire [                   3:0] ht_err_code;
  wire [                AW-1:0] ht_err_addr;
  wire [                NL-1:0] link_err_valid;
  wire [              NL*4-1:0] link_err_code;
  wire [             NL*AW-1:0] link_err_addr;

  // Socket port to requester tracker
  wire [   `GLC_RT_ENTRIES-1:0] rt_tag_busy;
  wire                          sp_rt_req_valid;
  wire                          sp_rt_req_ready;
  wire [    `GLC_SREQ_OP_W-1:0] sp_rt_req_op;
  wire [                AW-1:0] sp_rt_req_addr;
  wire [                TW-1:0] sp_rt_req_tag;
  wire                          sp_rt_rsp_valid;
  wire                          sp_rt_rsp_ready;
  wire [    `GLC_SRSP_OP_W-1:0] sp_rt_rsp_op;
  wire [                TW-1:0] sp_rt_rsp_tag;
  wire [                   1:0] sp_rt_dat_valid;
  wire [                   1:0] sp_rt_dat_ready;
  wire [2*`GLC_SDAT_KIND_W-1:0] sp_rt_dat_kind;
  wire [              2*TW-1:0] sp_rt_dat_tag;
  wire [                   1:0] sp_rt_dat_beat;
  wire [     2*`GLC_BEAT_W-1:0] sp_rt_dat_data;
  wire                          rt_sp_rsp_valid;
  wire                          rt_sp_rsp_ready;
  wire [    `GLC_MRSP_OP_W-1:0] rt_sp_rsp_op;
  wire [                TW-1:0] rt_sp_rsp_tag;
  wire [                AW-1:0] rt_sp_rsp_addr;
  wire [                   1:0] rt_sp_dat_valid;
  wire [                   1:0] rt_sp_dat_ready;
  wire [2*`GLC_MDAT_KIND_W-1:0] rt_sp_dat_kind;
  wire [              2*TW-1:0] rt_sp_dat_tag;
  wire [                   1:0] rt_sp_dat_beat;
  wire [     2*`GLC_BEAT_W-1:0] rt_sp_dat_data;
  wire [              2*AW-1:0] rt_sp_dat_addr;
  wire                          rt_sp_snp_valid;
  wire                          rt_sp_snp_ready;
  wire                          rt_sp_snp_op;
  wire [                TW-1:0] rt_sp_snp_tag;
  wire [                AW-1:0] rt_sp_snp_addr;
  wire                          sp_rt_rsp_done;
  wire [                TW-1:0] sp_rt_rsp_done_tag;
  wire [                   1:0] sp_rt_dat_done;
  wire [              2*TW-1:0] sp_rt_dat_done_tag;
  wire                          sp_rt_snp_done;
  wire [                TW-1:0] sp_rt_snp_done_tag;

  // Socket port to home tracker
  wire                          sp_ht_con_valid;
  wire                          sp_ht_con_ready;
  wire                          sp_ht_con_op;
  wire [                AW-1:0] sp_ht_con_addr;
  wire [                TW-1:0] sp_ht_con_tag;
  wire                          sp_ht_rsp_valid;
  wire                          sp_ht_rsp_ready;
  wire [    `GLC_SRSP_OP_W-1:0] sp_ht_rsp_op;
  wire [                TW-1:0] sp_ht_rsp_tag;
  wire [                   1:0] sp_ht_dat_valid;
  wire [                   1:0] sp_ht_dat_ready;
  wire [2*`GLC_SDAT_KIND_W-1:0] sp_ht_dat_kind;
  wire [              2*TW-1:0] sp_ht_dat_tag;
  wire [                   1:0] sp_ht_dat_beat;
  wire [     2*`GLC_BEAT_W-1:0] sp_ht_dat_data;
  wire                          ht_sp_req_valid;
  wire                          ht_sp_req_ready;
  wire [    `GLC_MREQ_OP_W-1:0] ht_sp_req_op;
  wire [                TW-1:0] ht_sp_req_tag;
  wire [                AW-1:0] ht_sp_req_addr;
  wire                          ht_sp_rsp_valid;
  wire                          ht_sp_rsp_ready;
  wire [    `GLC_MRSP_OP_W-1:0] ht_sp_rsp_op;
  wire [                TW-1:0] ht_sp_rsp_tag;
  wire [                AW-1:0] ht_sp_rsp_addr;
  wire [                   1:0] ht_sp_dat_valid;
  wire [                   1:0] ht_sp_dat_ready;
  wire [2*`GLC_MDAT_KIND_W-1:0] ht_sp_dat_kind;
  wire [              2*TW-1:0] ht_sp_dat_tag;
  wire [                   1:0] ht_sp_dat_beat;
  wire [     2*`GLC_BEAT_W-1:0] ht_sp_dat_data;
  wire [              2*AW-1:0] ht_sp_dat_addr;
  wire                          sp_ht_req_done;
  wire [                TW-1:0] sp_ht_req_done_tag;
  wire                          sp_ht_rsp_done;
  wire [                TW-1:0] sp_ht_rsp_done_tag;
  wire [                   1:0] sp_ht_dat_done;
  wire [              2*TW-1:0] sp_ht_dat_done_tag;

  // Requester tracker to message layer
  wire                          rt_msg_req_valid;
  wire                          rt_msg_req_ready;
  wire [       `GLC_SOCK_W-1:0] rt_msg_req_dest;
  wire [         `GLC_OP_W-1:0] rt_msg_req_op;
  wire [                TW-1:0] rt_msg_req_tag;
  wire [                AW-1:0] rt_msg_req_addr;
  wire [      `GLC_FLAGS_W-1:0] rt_msg_req_flags;
  wire                          rt_msg_rsp_valid;
  wire                          rt_msg_rsp_ready;
  wire [       `GLC_SOCK_W-1:0] rt_msg_rsp_dest;
  wire [         `GLC_OP_W-1:0] rt_msg_rsp_op;
  wire [                TW-1:0] rt_msg_rsp_tag;
  wire [                AW-1:0] rt_msg_rsp_addr;
  wire [      `GLC_FLAGS_W-1:0] rt_msg_rsp_flags;
  wire                          rt_msg_dat_valid;
  wire                          rt_msg_dat_ready;
  wire [       `GLC_SOCK_W-1:0] rt_msg_dat_dest;
  wire [         `GLC_OP_W-1:0] rt_msg_dat_op;
  wire [                TW-1:0] rt_msg_dat_tag;
  wire [                AW-1:0] rt_msg_dat_addr;
  wire [      `GLC_FLAGS_W-1:0] rt_msg_dat_flags;
  wire [       `GLC_LINE_W-1:0] rt_msg_dat_data;
  wire                          msg_rt_snp_valid;
  wire                          msg_rt_snp_ready;
  wire [       `GLC_SOCK_W-1:0] msg_rt_snp_src;
  wire [         `GLC_OP_W-1:0] msg_rt_snp_op;
  wire [                TW-1:0] msg_rt_snp_tag;
  wire [                AW-1:0] msg_rt_snp_addr;
  wire [      `GLC_FLAGS_W-1:0] msg_rt_snp_flags;
  wire                          msg_rt_rsp_valid;
  wire                          msg_rt_rsp_ready;
  wire [       `GLC_SOCK_W-1:0] msg_rt_rsp_src;
  wire [         `GLC_OP_W-1:0] msg_rt_rsp_op;
  wire [                TW-1:0] msg_rt_rsp_tag;
  wire [                AW-1:0] msg_rt_rsp_addr;
  wire [      `GLC_FLAGS_W-1:0] msg_rt_rsp_flags;
  wire                          msg_rt_dat_valid;
  wire                          msg_rt_dat_ready;
  wire [       `GLC_SOCK_W-1:0] msg_rt_dat_src;
  wire [         `GLC_OP_W-1:0] msg_rt_dat_op;
  wire [                TW-1:0] msg_rt_dat_tag;
  wire [                AW-1:0] msg_rt_dat_addr;
  wire [      `GLC_FLAGS_W-1:0] msg_rt_dat_flags;
  wire [       `GLC_LINE_W-1:0] msg_rt_dat_data;

  // Home tracker to message layer
  wire                          ht_msg_snp_valid;
  wire                          ht_msg_snp_ready;
  wire [       `GLC_SOCK_W-1:0] ht_msg_snp_dest;
  wire [         `GLC_OP_W-1:0] ht_msg_snp_op;
  wire [                TW-1:0] ht_msg_snp_tag;
  wire [                AW-1:0] ht_msg_snp_addr;
  wire [      `GLC_FLAGS_W-1:0] ht_msg_snp_flags;
  wire                          ht_msg_rsp_valid;
  wire                          ht_msg_rsp_ready;
  wire [       `GLC_SOCK_W-1:0] ht_msg_rsp_dest;
  wire [         `GLC_OP_W-1:0] ht_msg_rsp_op;
  wire [                TW-1:0] ht_msg_rsp_tag;
  wire [                AW-1:0] ht_msg_rsp_addr;
  wire [      `GLC_FLAGS_W-1:0] ht_msg_rsp_flags;
  wire                          ht_msg_dat_valid;
  wire                          ht_msg_dat_ready;
  wire [       `GLC_SOCK_W-1:0] ht_msg_dat_dest;
  wire [         `GLC_OP_W-1:0] ht_msg_dat_op;
  wire [                TW-1:0] ht_msg_dat_tag;
  wire [                AW-1:0] ht_msg_dat_addr;
  wire [      `GLC_FLAGS_W-1:0] ht_msg_dat_flags;
  wire [       `GLC_LINE_W-1:0] ht_msg_dat_data;
  wire                          msg_ht_req_valid;
  wire                          msg_ht_req_ready;
  wire [       `GLC_SOCK_W-1:0] msg_ht_req_src;
  wire [         `GLC_OP_W-1:0] msg_ht_req_op;
  wire [                TW-1:0] msg_ht_req_tag;
  wire [                AW-1:0] msg_ht_req_addr;
  wire [      `GLC_FLAGS_W-1:0] msg_ht_req_flags;
  wire                          msg_ht_rsp_valid;
  wire                          msg_ht_rsp_ready;
  wire [       `GLC_SOCK_W-1:0] msg_ht_rsp_src;
  wire [         `GLC_OP_W-1:0] msg_ht_rsp_op;
  wire [                TW-1:0] msg_ht_rsp_tag;
  wire [                AW-1:0] msg_ht_rsp_addr;
  wire [      `GLC_FLAGS_W-1:0] msg_ht_rsp_flags;
  wire                          msg_ht_dat_valid;
  wire                          msg_ht_dat_ready;
  wire [       `GLC_SOCK_W-1:0] msg_ht_dat_src;
  wire [         `GLC_OP_W-1:0] msg_ht_dat_op;
  wire [                TW-1:0] msg_ht_dat_tag;
  wire [                AW-1:0] msg_ht_dat_addr;
  wire [      `GLC_FLAGS_W-1:0] msg_ht_dat_flags;
  wire [       `GLC_LINE_W-1:0] msg_ht_dat_data;

  // Message layer to router
  wire [                NL-1:0] msg_rtr_inj_valid;
  wire [   NL*`GLC_RFLIT_W-1:0] msg_rtr_inj_flit;
  wire [                NL-1:0] rtr_msg_inj_free_valid;
  wire [      NL*`GLC_VC_W-1:0] rtr_msg_inj_free_vc;
  wire [                NL-1:0] rtr_msg_ej_valid;
  wire [   NL*`GLC_RFLIT_W-1:0] rtr_msg_ej_flit;
  wire [                NL-1:0] msg_rtr_ej_free_valid;
  wire [      NL*`GLC_VC_W-1:0] msg_rtr_ej_free_vc;

  // Router to links
  wire [                NL-1:0] link_rtr_valid;
  wire [   NL*`GLC_RFLIT_W-1:0] link_rtr_flit;
  wire [                NL-1:0] rtr_link_free_valid;
  wire [      NL*`GLC_VC_W-1:0] rtr_link_free_vc;
  wire [                NL-1:0] rtr_link_valid;
  wire [   NL*`GLC_RFLIT_W-1:0] rtr_link_flit;
  wire [                NL-1:0] link_rtr_stall;
  wire [                NL-1:0] link_rtr_crd_valid;
  wire [      NL*`GLC_VC_W-1:0] link_rtr_crd_vc;
  wire [     NL*`GLC_CRD_W-1:0] link_rtr_crd_num;

  // The router's copy of every link's stall runs on the free-running clock,
  // because a copy on the router's gated clock goes stale while that clock
  // stands and the router would then grant into a stalled link
  reg [NL-1:0] rtr_stall_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rtr_stall_reg <= {NL{1'b1}};
    end else begin
      rtr_stall_reg <= link_rtr_stall;
    end
  end

  // The power manager closes a link's gate only after two high cycles of
  // the stall it is given. We give it the link's stall and the router's
  // copy together, which makes that three cycles of the link's stall, so a
  // flit granted in the last low cycle reaches the link before its clock
  // stops. With two, the gate could close in the cycle before that flit
  // arrives, and the link would take it a cycle short of its stall history.
  wire [NL-1:0] pm_link_stall = link_rtr_stall & rtr_stall_reg;

  // Home tracker to directory
  wire                          ht_dir_req_valid;
  wire                          dir_ht_req_ready;
  wire                          ht_dir_req_op;
  wire [   `GLC_DIR_KIND_W-1:0] ht_dir_req_kind;
  wire [                AW-1:0] ht_dir_req_addr;
  wire [       `GLC_SOCK_W-1:0] ht_dir_req_sock;
  wire [       `GLC_SOCK_W-1:0] ht_dir_req_writer;
  wire [     `GLC_HT_IDX_W-1:0] ht_dir_req_entry;
  wire                          dir_ht_lock_valid;
  wire [    `GLC_DIR_SET_W-1:0] dir_ht_lock_set;
  wire [     `GLC_DIR_WAYS-1:0] ht_dir_lock_mask;
  wire                          dir_ht_rsp_valid;
  wire [     `GLC_HT_IDX_W-1:0] dir_ht_rsp_entry;
  wire                          dir_ht_rsp_wait;
  wire                          dir_ht_rsp_hit;
  wire [    `GLC_DIR_WAY_W-1:0] dir_ht_rsp_way;
  wire                          dir_ht_rsp_owned;
  wire [        `GLC_NSOCK-1:0] dir_ht_rsp_vec;
  wire                          dir_ht_rsp_cancel;
  wire                          ht_dir_req_late;
  wire                          dir_ht_rsp_late;
  wire [       `GLC_SOCK_W-1:0] dir_ht_rsp_sock;
  wire                          dir_ht_disarm_valid;
  wire [                AW-1:0] dir_ht_disarm_addr;
  wire                          dir_ht_disarm_late;
  wire                          dir_ht_rsp_victim_valid;
  wire [                AW-1:0] dir_ht_rsp_victim_addr;
  wire                          dir_ht_rsp_victim_owned;
  wire [        `GLC_NSOCK-1:0] dir_ht_rsp_victim_vec;
  // Push arm output, kept for the push engine
  wire                          dir_push_arm_valid;
  wire [                AW-1:0] dir_push_arm_addr;
  wire [       `GLC_SOCK_W-1:0] dir_push_arm_writer;
  wire [       `GLC_SOCK_W-1:0] dir_push_arm_reader;

  // Push engine and home tracker
  wire                          ht_push_kill_valid;
  wire [                AW-1:0] ht_push_kill_addr;
  wire                          ht_push_kill_late;
  wire                          push_ht_req_valid;
  wire                          push_ht_req_ready;
  wire [                AW-1:0] push_ht_req_addr;
  wire [       `GLC_SOCK_W-1:0] push_ht_req_writer;
  wire [       `GLC_SOCK_W-1:0] push_ht_req_reader;
  wire                          ht_push_rpt_valid;
  wire [   `GLC_PUSH_RPT_W-1:0] ht_push_rpt_kind;
  wire [       `GLC_SOCK_W-1:0] ht_push_rpt_reader;
  wire                          push_idle;
  wire                          push_busy;
  wire [ `GLC_PM_PUSH_IN_W-1:0] push_wake;
  wire                          ev_push_issued;
  wire                          ev_push_dropped;
  wire                          ev_push_arm_lost;
  wire                          ev_push_used;
  wire                          ev_push_unread;

  // Socket port
  glc_sp u_sp (
      .clk               (clk),
      .rst_n             (rst_n),
      .strap_socket_id   (strap_socket_id),
      .strap_dim         (strap_dim),
      .strap_half        (strap_half),
      .pm_quiesce        (pm_quiesce),
      .rt_tag_busy       (rt_tag_busy),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_op          (s_req_op),
      .s_req_addr        (s_req_addr),
      .s_req_tag         (s_req_tag),
      .s_snp_valid       (s_snp_valid),
      .s_snp_ready       (s_snp_ready),
      .s_snp_op          (s_snp_op),
      .s_snp_addr        (s_snp_addr),
      .s_snp_tag         (s_snp_tag),
      .s_rsp_valid       (s_rsp_valid),
      .s_rsp_ready       (s_rsp_ready),
      .s_rsp_op          (s_rsp_op),
      .s_rsp_tag         (s_rsp_tag),
      .s_dat0_valid      (s_dat0_valid),
      .s_dat0_ready      (s_dat0_ready),
      .s_dat0_kind       (s_dat0_kind),
      .s_dat0_tag        (s_dat0_tag),
      .s_dat0_beat       (s_dat0_beat),
      .s_dat0_data       (s_dat0_data),
      .s_dat1_valid      (s_dat1_valid),
      .s_dat1_ready      (s_dat1_ready),
      .s_dat1_kind       (s_dat1_kind),
      .s_dat1_tag        (s_dat1_tag),
      .s_dat1_beat       (s_dat1_beat),
      .s_dat1_data       (s_dat1_data),
      .sp_rt_req_valid   (sp_rt_req_valid),
      .sp_rt_req_ready   (sp_rt_req_ready),
      .sp_rt_req_op      (sp_rt_req_op),
      .sp_rt_req_addr    (sp_rt_req_addr),
      .sp_rt_req_tag     (sp_rt_req_tag),
      .sp_rt_rsp_valid   (sp_rt_rsp_valid),
      .sp_rt_rsp_ready   (sp_rt_rsp_ready),
      .sp_rt_rsp_op      (sp_rt_rsp_op),
      .sp_rt_rsp_tag     (sp_rt_rsp_tag),
      .sp_rt_dat_valid   (sp_rt_dat_valid),
      .sp_rt_dat_ready   (sp_rt_dat_ready),
      .sp_rt_dat_kind    (sp_rt_dat_kind),
      .sp_rt_dat_tag     (sp_rt_dat_tag),
      .sp_rt_dat_beat    (sp_rt_dat_beat),
      .sp_rt_dat_data    (sp_rt_dat_data),
      .sp_ht_con_valid   (sp_ht_con_valid),
      .sp_ht_con_ready   (sp_ht_con_ready),
      .sp_ht_con_op      (sp_ht_con_op),
      .sp_ht_con_addr    (sp_ht_con_addr),
      .sp_ht_con_tag     (sp_ht_con_tag),
      .sp_ht_rsp_valid   (sp_ht_rsp_valid),
      .sp_ht_rsp_ready   (sp_ht_rsp_ready),
      .sp_ht_rsp_op      (sp_ht_rsp_op),
      .sp_ht_rsp_tag     (sp_ht_rsp_tag),
      .sp_ht_dat_valid   (sp_ht_dat_valid),
      .sp_ht_dat_ready   (sp_ht_dat_ready),
      .sp_ht_dat_kind    (sp_ht_dat_kind),
      .sp_ht_dat_tag     (sp_ht_dat_tag),
      .sp_ht_dat_beat    (sp_ht_dat_beat),
      .sp_ht_dat_data    (sp_ht_dat_data),
      .sp_err_valid      (sp_err_valid),
      .sp_err_code       (sp_err_code),
      .sp_err_addr       (sp_err_addr),
      .rt_sp_rsp_valid   (rt_sp_rsp_valid),
      .rt_sp_rsp_ready   (rt_sp_rsp_ready),
      .rt_sp_rsp_op      (rt_sp_rsp_op),
      .rt_sp_rsp_tag     (rt_sp_rsp_tag),
      .rt_sp_rsp_addr    (rt_sp_rsp_addr),
      .rt_sp_dat_valid   (rt_sp_dat_valid),
      .rt_sp_dat_ready   (rt_sp_dat_ready),
      .rt_sp_dat_kind    (rt_sp_dat_kind),
      .rt_sp_dat_tag     (rt_sp_dat_tag),
      .rt_sp_dat_beat    (rt_sp_dat_beat),
      .rt_sp_dat_data    (rt_sp_dat_data),
      .rt_sp_dat_addr    (rt_sp_dat_addr),
      .rt_sp_snp_valid   (rt_sp_snp_valid),
      .rt_sp_snp_ready   (rt_sp_snp_ready),
      .rt_sp_snp_op      (rt_sp_snp_op),
      .rt_sp_snp_tag     (rt_sp_snp_tag),
      .rt_sp_snp_addr    (rt_sp_snp_addr),
      .ht_sp_req_valid   (ht_sp_req_valid),
      .ht_sp_req_ready   (ht_sp_req_ready),
      .ht_sp_req_op      (ht_sp_req_op),
      .ht_sp_req_tag     (ht_sp_req_tag),
      .ht_sp_req_addr    (ht_sp_req_addr),
      .ht_sp_rsp_valid   (ht_sp_rsp_valid),
      .ht_sp_rsp_ready   (ht_sp_rsp_ready),
      .ht_sp_rsp_op      (ht_sp_rsp_op),
      .ht_sp_rsp_tag     (ht_sp_rsp_tag),
      .ht_sp_rsp_addr    (ht_sp_rsp_addr),
      .ht_sp_dat_valid   (ht_sp_dat_valid),
      .ht_sp_dat_ready   (ht_sp_dat_ready),
      .ht_sp_dat_kind    (ht_sp_dat_kind),
      .ht_sp_dat_tag     (ht_sp_dat_tag),
      .ht_sp_dat_beat    (ht_sp_dat_beat),
      .ht_sp_dat_data    (ht_sp_dat_data),
      .ht_sp_dat_addr    (ht_sp_dat_addr),
      .m_req_valid       (m_req_valid),
      .m_req_ready       (m_req_ready),
      .m_req_op          (m_req_op),
      .m_req_addr        (m_req_addr),
      .m_req_tag         (m_req_tag),
      .m_snp_valid       (m_snp_valid),
      .m_snp_ready       (m_snp_ready),
      .m_snp_op          (m_snp_op),
      .m_snp_addr        (m_snp_addr),
      .m_snp_tag         (m_snp_tag),
      .m_rsp_valid       (m_rsp_valid),
      .m_rsp_ready       (m_rsp_ready),
      .m_rsp_op          (m_rsp_op),
      .m_rsp_tag         (m_rsp_tag),
      .m_dat0_valid      (m_dat0_valid),
      .m_dat0_ready      (m_dat0_ready),
      .m_dat0_kind       (m_dat0_kind),
      .m_dat0_tag        (m_dat0_tag),
      .m_dat0_beat       (m_dat0_beat),
      .m_dat0_data       (m_dat0_data),
      .m_dat1_valid      (m_dat1_valid),
      .m_dat1_ready      (m_dat1_ready),
      .m_dat1_kind       (m_dat1_kind),
      .m_dat1_tag        (m_dat1_tag),
      .m_dat1_beat       (m_dat1_beat),
      .m_dat1_data       (m_dat1_data),
      .sp_rt_rsp_done    (sp_rt_rsp_done),
      .sp_rt_rsp_done_tag(sp_rt_rsp_done_tag),
      .sp_rt_dat_done    (sp_rt_dat_done),
      .sp_rt_dat_done_tag(sp_rt_dat_done_tag),
      .sp_rt_snp_done    (sp_rt_snp_done),
      .sp_rt_snp_done_tag(sp_rt_snp_done_tag),
      .sp_ht_req_done    (sp_ht_req_done),
      .sp_ht_req_done_tag(sp_ht_req_done_tag),
      .sp_ht_rsp_done    (sp_ht_rsp_done),
      .sp_ht_rsp_done_tag(sp_ht_rsp_done_tag),
      .sp_ht_dat_done    (sp_ht_dat_done),
      .sp_ht_dat_done_tag(sp_ht_dat_done_tag),
      .sp_idle           (sp_idle)
  );

  // Requester tracker
  glc_rt u_rt (
      .clk               (rt_clk),
      .rst_n             (rst_n),
      .test_mode         (test_mode),
      .strap_socket_id   (strap_socket_id),
      .cfg_trk_timeout   (cfg_trk_timeout),
      .cfg_pm_gate_en    (cfg_pm_gate_en),
      .sp_rt_req_valid   (sp_rt_req_valid),
      .sp_rt_req_ready   (sp_rt_req_ready),
      .sp_rt_req_op      (sp_rt_req_op),
      .sp_rt_req_addr    (sp_rt_req_addr),
      .sp_rt_req_tag     (sp_rt_req_tag),
      .sp_rt_rsp_valid   (sp_rt_rsp_valid),
      .sp_rt_rsp_ready   (sp_rt_rsp_ready),
      .sp_rt_rsp_op      (sp_rt_rsp_op),
      .sp_rt_rsp_tag     (sp_rt_rsp_tag),
      .sp_rt_dat_valid   (sp_rt_dat_valid),
      .sp_rt_dat_ready   (sp_rt_dat_ready),
      .sp_rt_dat_kind    (sp_rt_dat_kind),
      .sp_rt_dat_tag     (sp_rt_dat_tag),
      .sp_rt_dat_beat    (sp_rt_dat_beat),
      .sp_rt_dat_data    (sp_rt_dat_data),
      .rt_sp_rsp_valid   (rt_sp_rsp_valid),
      .rt_sp_rsp_ready   (rt_sp_rsp_ready),
      .rt_sp_rsp_op      (rt_sp_rsp_op),
      .rt_sp_rsp_tag     (rt_sp_rsp_tag),
      .rt_sp_rsp_addr    (rt_sp_rsp_addr),
      .rt_sp_dat_valid   (rt_sp_dat_valid),
      .rt_sp_dat_ready   (rt_sp_dat_ready),
      .rt_sp_dat_kind    (rt_sp_dat_kind),
      .rt_sp_dat_tag     (rt_sp_dat_tag),
      .rt_sp_dat_beat    (rt_sp_dat_beat),
      .rt_sp_dat_data    (rt_sp_dat_data),
      .rt_sp_dat_addr    (rt_sp_dat_addr),
      .rt_sp_snp_valid   (rt_sp_snp_valid),
      .rt_sp_snp_ready   (rt_sp_snp_ready),
      .rt_sp_snp_op      (rt_sp_snp_op),
      .rt_sp_snp_tag     (rt_sp_snp_tag),
      .rt_sp_snp_addr    (rt_sp_snp_addr),
      .sp_rt_rsp_done    (sp_rt_rsp_done),
      .sp_rt_rsp_done_tag(sp_rt_rsp_done_tag),
      .sp_rt_dat_done    (sp_rt_dat_done),
      .sp_rt_dat_done_tag(sp_rt_dat_done_tag),
      .sp_rt_snp_done    (sp_rt_snp_done),
      .sp_rt_snp_done_tag(sp_rt_snp_done_tag),
      .rt_msg_req_valid  (rt_msg_req_valid),
      .rt_msg_req_ready  (rt_msg_req_ready),
      .rt_msg_req_dest   (rt_msg_req_dest),
      .rt_msg_req_op     (rt_msg_req_op),
      .rt_msg_req_tag    (rt_msg_req_tag),
      .rt_msg_req_addr   (rt_msg_req_addr),
      .rt_msg_req_flags  (rt_msg_req_flags),
      .rt_msg_rsp_valid  (rt_msg_rsp_valid),
      .rt_msg_rsp_ready  (rt_msg_rsp_ready),
      .rt_msg_rsp_dest   (rt_msg_rsp_dest),
      .rt_msg_rsp_op     (rt_msg_rsp_op),
      .rt_msg_rsp_tag    (rt_msg_rsp_tag),
      .rt_msg_rsp_addr   (rt_msg_rsp_addr),
      .rt_msg_rsp_flags  (rt_msg_rsp_flags),
      .rt_msg_dat_valid  (rt_msg_dat_valid),
      .rt_msg_dat_ready  (rt_msg_dat_ready),
      .rt_msg_dat_dest   (rt_msg_dat_dest),
      .rt_msg_dat_op     (rt_msg_dat_op),
      .rt_msg_dat_tag    (rt_msg_dat_tag),
      .rt_msg_dat_addr   (rt_msg_dat_addr),
      .rt_msg_dat_flags  (rt_msg_dat_flags),
      .rt_msg_dat_data   (rt_msg_dat_data),
      .msg_rt_snp_valid  (msg_rt_snp_valid),
      .msg_rt_snp_ready  (msg_rt_snp_ready),
      .msg_rt_snp_src    (msg_rt_snp_src),
      .msg_rt_snp_op     (msg_rt_snp_op),
      .msg_rt_snp_tag    (msg_rt_snp_tag),
      .msg_rt_snp_addr   (msg_rt_snp_addr),
      .msg_rt_snp_flags  (msg_rt_snp_flags),
      .msg_rt_rsp_valid  (msg_rt_rsp_valid),
      .msg_rt_rsp_ready  (msg_rt_rsp_ready),
      .msg_rt_rsp_src    (msg_rt_rsp_src),
      .msg_rt_rsp_op     (msg_rt_rsp_op),
      .msg_rt_rsp_tag    (msg_rt_rsp_tag),
      .msg_rt_rsp_addr   (msg_rt_rsp_addr),
      .msg_rt_rsp_flags  (msg_rt_rsp_flags),
      .msg_rt_dat_valid  (msg_rt_dat_valid),
      .msg_rt_dat_ready  (msg_rt_dat_ready),
      .msg_rt_dat_src    (msg_rt_dat_src),
      .msg_rt_dat_op     (msg_rt_dat_op),
      .msg_rt_dat_tag    (msg_rt_dat_tag),
      .msg_rt_dat_addr   (msg_rt_dat_addr),
      .msg_rt_dat_flags  (msg_rt_dat_flags),
      .msg_rt_dat_data   (msg_rt_dat_data),
      .rt_err_valid      (rt_err_valid),
      .rt_err_code       (rt_err_code),
      .rt_err_addr       (rt_err_addr),
      .ev_push_used      (ev_push_used),
      .ev_push_unread    (ev_push_unread),
      .rt_tag_busy       (rt_tag_busy),
      .rt_bank_en        (rt_bank_en),
      .rt_idle           (rt_idle)
  );

  // Home tracker
  glc_ht u_ht (
      .clk                    (ht_clk),
      .rst_n                  (rst_n),
      .test_mode              (test_mode),
      .strap_socket_id        (strap_socket_id),
      .sp_ht_con_valid        (sp_ht_con_valid),
      .sp_ht_con_ready        (sp_ht_con_ready),
      .sp_ht_con_op           (sp_ht_con_op),
      .sp_ht_con_addr         (sp_ht_con_addr),
      .sp_ht_con_tag          (sp_ht_con_tag),
      .sp_ht_rsp_valid        (sp_ht_rsp_valid),
      .sp_ht_rsp_ready        (sp_ht_rsp_ready),
      .sp_ht_rsp_op           (sp_ht_rsp_op),
      .sp_ht_rsp_tag          (sp_ht_rsp_tag),
      .sp_ht_dat_valid        (sp_ht_dat_valid),
      .sp_ht_dat_ready        (sp_ht_dat_ready),
      .sp_ht_dat_kind         (sp_ht_dat_kind),
      .sp_ht_dat_tag          (sp_ht_dat_tag),
      .sp_ht_dat_beat         (sp_ht_dat_beat),
      .sp_ht_dat_data         (sp_ht_dat_data),
      .ht_sp_req_valid        (ht_sp_req_valid),
      .ht_sp_req_ready        (ht_sp_req_ready),
      .ht_sp_req_op           (ht_sp_req_op),
      .ht_sp_req_tag          (ht_sp_req_tag),
      .ht_sp_req_addr         (ht_sp_req_addr),
      .ht_sp_rsp_valid        (ht_sp_rsp_valid),
      .ht_sp_rsp_ready        (ht_sp_rsp_ready),
      .ht_sp_rsp_op           (ht_sp_rsp_op),
      .ht_sp_rsp_tag          (ht_sp_rsp_tag),
      .ht_sp_rsp_addr         (ht_sp_rsp_addr),
      .ht_sp_dat_valid        (ht_sp_dat_valid),
      .ht_sp_dat_ready        (ht_sp_dat_ready),
      .ht_sp_dat_kind         (ht_sp_dat_kind),
      .ht_sp_dat_tag          (ht_sp_dat_tag),
      .ht_sp_dat_beat         (ht_sp_dat_beat),
      .ht_sp_dat_data         (ht_sp_dat_data),
      .ht_sp_dat_addr         (ht_sp_dat_addr),
      .sp_ht_req_done         (sp_ht_req_done),
      .sp_ht_req_done_tag     (sp_ht_req_done_tag),
      .sp_ht_rsp_done         (sp_ht_rsp_done),
      .sp_ht_rsp_done_tag     (sp_ht_rsp_done_tag),
      .sp_ht_dat_done         (sp_ht_dat_done),
      .sp_ht_dat_done_tag     (sp_ht_dat_done_tag),
      .msg_ht_req_valid       (msg_ht_req_valid),
      .msg_ht_req_ready       (msg_ht_req_ready),
      .msg_ht_req_src         (msg_ht_req_src),
      .msg_ht_req_op          (msg_ht_req_op),
      .msg_ht_req_tag         (msg_ht_req_tag),
      .msg_ht_req_addr        (msg_ht_req_addr),
      .msg_ht_req_flags       (msg_ht_req_flags),
      .msg_ht_rsp_valid       (msg_ht_rsp_valid),
      .msg_ht_rsp_ready       (msg_ht_rsp_ready),
      .msg_ht_rsp_src         (msg_ht_rsp_src),
      .msg_ht_rsp_op          (msg_ht_rsp_op),
      .msg_ht_rsp_tag         (msg_ht_rsp_tag),
      .msg_ht_rsp_addr        (msg_ht_rsp_addr),
      .msg_ht_rsp_flags       (msg_ht_rsp_flags),
      .msg_ht_dat_valid       (msg_ht_dat_valid),
      .msg_ht_dat_ready       (msg_ht_dat_ready),
      .msg_ht_dat_src         (msg_ht_dat_src),
      .msg_ht_dat_op          (msg_ht_dat_op),
      .msg_ht_dat_tag         (msg_ht_dat_tag),
      .msg_ht_dat_addr        (msg_ht_dat_addr),
      .msg_ht_dat_flags       (msg_ht_dat_flags),
      .msg_ht_dat_data        (msg_ht_dat_data),
      .ht_msg_snp_valid       (ht_msg_snp_valid),
      .ht_msg_snp_ready       (ht_msg_snp_ready),
      .ht_msg_snp_dest        (ht_msg_snp_dest),
      .ht_msg_snp_op          (ht_msg_snp_op),
      .ht_msg_snp_tag         (ht_msg_snp_tag),
      .ht_msg_snp_addr        (ht_msg_snp_addr),
      .ht_msg_snp_flags       (ht_msg_snp_flags),
      .ht_msg_rsp_valid       (ht_msg_rsp_valid),
      .ht_msg_rsp_ready       (ht_msg_rsp_ready),
      .ht_msg_rsp_dest        (ht_msg_rsp_dest),
      .ht_msg_rsp_op          (ht_msg_rsp_op),
      .ht_msg_rsp_tag         (ht_msg_rsp_tag),
      .ht_msg_rsp_addr        (ht_msg_rsp_addr),
      .ht_msg_rsp_flags       (ht_msg_rsp_flags),
      .ht_msg_dat_valid       (ht_msg_dat_valid),
      .ht_msg_dat_ready       (ht_msg_dat_ready),
      .msg_ht_dat_sent        (msg_ht_dat_sent),
      .cfg_route_own          (cfg_route_own),
      .ht_msg_dat_dest        (ht_msg_dat_dest),
      .ht_msg_dat_op          (ht_msg_dat_op),
      .ht_msg_dat_tag         (ht_msg_dat_tag),
      .ht_msg_dat_addr        (ht_msg_dat_addr),
      .ht_msg_dat_flags       (ht_msg_dat_flags),
      .ht_msg_dat_data        (ht_msg_dat_data),
      .ht_dir_req_valid       (ht_dir_req_valid),
      .dir_ht_req_ready       (dir_ht_req_ready),
      .ht_dir_req_op          (ht_dir_req_op),
      .ht_dir_req_kind        (ht_dir_req_kind),
      .ht_dir_req_addr        (ht_dir_req_addr),
      .ht_dir_req_sock        (ht_dir_req_sock),
      .ht_dir_req_writer      (ht_dir_req_writer),
      .ht_dir_req_entry       (ht_dir_req_entry),
      .ht_dir_req_late        (ht_dir_req_late),
      .dir_ht_lock_valid      (dir_ht_lock_valid),
      .dir_ht_lock_set        (dir_ht_lock_set),
      .ht_dir_lock_mask       (ht_dir_lock_mask),
      .dir_ht_rsp_valid       (dir_ht_rsp_valid),
      .dir_ht_rsp_entry       (dir_ht_rsp_entry),
      .dir_ht_rsp_wait        (dir_ht_rsp_wait),
      .dir_ht_rsp_hit         (dir_ht_rsp_hit),
      .dir_ht_rsp_way         (dir_ht_rsp_way),
      .dir_ht_rsp_owned       (dir_ht_rsp_owned),
      .dir_ht_rsp_vec         (dir_ht_rsp_vec),
      .dir_ht_rsp_cancel      (dir_ht_rsp_cancel),
      .dir_ht_rsp_late        (dir_ht_rsp_late),
      .dir_ht_rsp_sock        (dir_ht_rsp_sock),
      .dir_ht_rsp_victim_valid(dir_ht_rsp_victim_valid),
      .dir_ht_rsp_victim_addr (dir_ht_rsp_victim_addr),
      .dir_ht_rsp_victim_owned(dir_ht_rsp_victim_owned),
      .dir_ht_rsp_victim_vec  (dir_ht_rsp_victim_vec),
      .dir_ht_disarm_valid    (dir_ht_disarm_valid),
      .dir_ht_disarm_addr     (dir_ht_disarm_addr),
      .dir_ht_disarm_late     (dir_ht_disarm_late),
      .push_ht_req_valid      (push_ht_req_valid),
      .push_ht_req_ready      (push_ht_req_ready),
      .push_ht_req_addr       (push_ht_req_addr),
      .push_ht_req_writer     (push_ht_req_writer),
      .push_ht_req_reader     (push_ht_req_reader),
      .ht_push_rpt_valid      (ht_push_rpt_valid),
      .ht_push_rpt_kind       (ht_push_rpt_kind),
      .ht_push_rpt_reader     (ht_push_rpt_reader),
      .ht_push_kill_valid     (ht_push_kill_valid),
      .ht_push_kill_addr      (ht_push_kill_addr),
      .ht_push_kill_late      (ht_push_kill_late),
      .ev_push_issued         (ev_push_issued),
      .cfg_ht_rsv_sock        (cfg_ht_rsv_sock),
      .cfg_ht_rsv_push        (cfg_ht_rsv_push),
      .cfg_ht_rsv_evict       (cfg_ht_rsv_evict),
      .cfg_ht_shared          (cfg_ht_shared),
      .cfg_trk_timeout        (cfg_trk_timeout),
      .cfg_pm_gate_en         (cfg_pm_gate_en),
      .ev_ht_retry            (ev_ht_retry),
      .ev_ht_remote_read      (ev_ht_remote_read),
      .ht_err_valid           (ht_err_valid),
      .ht_err_code            (ht_err_code),
      .ht_err_addr            (ht_err_addr),
      .ht_bank_en             (ht_bank_en),
      .ht_idle                (ht_idle)
  );

  // Message layer
  glc_msg u_msg (
      .clk                   (msg_clk),
      .rst_n                 (rst_n),
      .strap_socket_id       (strap_socket_id),
      .cfg_route_own         (cfg_route_own),
      .rt_msg_req_valid      (rt_msg_req_valid),
      .rt_msg_req_ready      (rt_msg_req_ready),
      .rt_msg_req_dest       (rt_msg_req_dest),
      .rt_msg_req_op         (rt_msg_req_op),
      .rt_msg_req_tag        (rt_msg_req_tag),
      .rt_msg_req_addr       (rt_msg_req_addr),
      .rt_msg_req_flags      (rt_msg_req_flags),
      .rt_msg_rsp_valid      (rt_msg_rsp_valid),
      .rt_msg_rsp_ready      (rt_msg_rsp_ready),
      .rt_msg_rsp_dest       (rt_msg_rsp_dest),
      .rt_msg_rsp_op         (rt_msg_rsp_op),
      .rt_msg_rsp_tag        (rt_msg_rsp_tag),
      .rt_msg_rsp_addr       (rt_msg_rsp_addr),
      .rt_msg_rsp_flags      (rt_msg_rsp_flags),
      .rt_msg_dat_valid      (rt_msg_dat_valid),
      .rt_msg_dat_ready      (rt_msg_dat_ready),
      .rt_msg_dat_dest       (rt_msg_dat_dest),
      .rt_msg_dat_op         (rt_msg_dat_op),
      .rt_msg_dat_tag        (rt_msg_dat_tag),
      .rt_msg_dat_addr       (rt_msg_dat_addr),
      .rt_msg_dat_flags      (rt_msg_dat_flags),
      .rt_msg_dat_data       (rt_msg_dat_data),
      .ht_msg_snp_valid      (ht_msg_snp_valid),
      .ht_msg_snp_ready      (ht_msg_snp_ready),
      .ht_msg_snp_dest       (ht_msg_snp_dest),
      .ht_msg_snp_op         (ht_msg_snp_op),
      .ht_msg_snp_tag        (ht_msg_snp_tag),
      .ht_msg_snp_addr       (ht_msg_snp_addr),
      .ht_msg_snp_flags      (ht_msg_snp_flags),
      .ht_msg_rsp_valid      (ht_msg_rsp_valid),
      .ht_msg_rsp_ready      (ht_msg_rsp_ready),
      .ht_msg_rsp_dest       (ht_msg_rsp_dest),
      .ht_msg_rsp_op         (ht_msg_rsp_op),
      .ht_msg_rsp_tag        (ht_msg_rsp_tag),
      .ht_msg_rsp_addr       (ht_msg_rsp_addr),
      .ht_msg_rsp_flags      (ht_msg_rsp_flags),
      .ht_msg_dat_valid      (ht_msg_dat_valid),
      .ht_msg_dat_ready      (ht_msg_dat_ready),
      .ht_msg_dat_dest       (ht_msg_dat_dest),
      .ht_msg_dat_op         (ht_msg_dat_op),
      .ht_msg_dat_tag        (ht_msg_dat_tag),
      .ht_msg_dat_addr       (ht_msg_dat_addr),
      .ht_msg_dat_flags      (ht_msg_dat_flags),
      .ht_msg_dat_data       (ht_msg_dat_data),
      .msg_rt_snp_valid      (msg_rt_snp_valid),
      .msg_rt_snp_ready      (msg_rt_snp_ready),
      .msg_rt_snp_src        (msg_rt_snp_src),
      .msg_rt_snp_op         (msg_rt_snp_op),
      .msg_rt_snp_tag        (msg_rt_snp_tag),
      .msg_rt_snp_addr       (msg_rt_snp_addr),
      .msg_rt_snp_flags      (msg_rt_snp_flags),
      .msg_rt_rsp_valid      (msg_rt_rsp_valid),
      .msg_rt_rsp_ready      (msg_rt_rsp_ready),
      .msg_rt_rsp_src        (msg_rt_rsp_src),
      .msg_rt_rsp_op         (msg_rt_rsp_op),
      .msg_rt_rsp_tag        (msg_rt_rsp_tag),
      .msg_rt_rsp_addr       (msg_rt_rsp_addr),
      .msg_rt_rsp_flags      (msg_rt_rsp_flags),
      .msg_rt_dat_valid      (msg_rt_dat_valid),
      .msg_rt_dat_ready      (msg_rt_dat_ready),
      .msg_rt_dat_src        (msg_rt_dat_src),
      .msg_rt_dat_op         (msg_rt_dat_op),
      .msg_rt_dat_tag        (msg_rt_dat_tag),
      .msg_rt_dat_addr       (msg_rt_dat_addr),
      .msg_rt_dat_flags      (msg_rt_dat_flags),
      .msg_rt_dat_data       (msg_rt_dat_data),
      .msg_ht_req_valid      (msg_ht_req_valid),
      .msg_ht_req_ready      (msg_ht_req_ready),
      .msg_ht_req_src        (msg_ht_req_src),
      .msg_ht_req_op         (msg_ht_req_op),
      .msg_ht_req_tag        (msg_ht_req_tag),
      .msg_ht_req_addr       (msg_ht_req_addr),
      .msg_ht_req_flags      (msg_ht_req_flags),
      .msg_ht_rsp_valid      (msg_ht_rsp_valid),
      .msg_ht_rsp_ready      (msg_ht_rsp_ready),
      .msg_ht_rsp_src        (msg_ht_rsp_src),
      .msg_ht_rsp_op         (msg_ht_rsp_op),
      .msg_ht_rsp_tag        (msg_ht_rsp_tag),
      .msg_ht_rsp_addr       (msg_ht_rsp_addr),
      .msg_ht_rsp_flags      (msg_ht_rsp_flags),
      .msg_ht_dat_valid      (msg_ht_dat_valid),
      .msg_ht_dat_ready      (msg_ht_dat_ready),
      .msg_ht_dat_src        (msg_ht_dat_src),
      .msg_ht_dat_op         (msg_ht_dat_op),
      .msg_ht_dat_tag        (msg_ht_dat_tag),
      .msg_ht_dat_addr       (msg_ht_dat_addr),
      .msg_ht_dat_flags      (msg_ht_dat_flags),
      .msg_ht_dat_data       (msg_ht_dat_data),
      .msg_rtr_inj_valid     (msg_rtr_inj_valid),
      .msg_rtr_inj_flit      (msg_rtr_inj_flit),
      .rtr_msg_inj_free_valid(rtr_msg_inj_free_valid),
      .rtr_msg_inj_free_vc   (rtr_msg_inj_free_vc),
      .rtr_msg_ej_valid      (rtr_msg_ej_valid),
      .rtr_msg_ej_flit       (rtr_msg_ej_flit),
      .msg_rtr_ej_free_valid (msg_rtr_ej_free_valid),
      .msg_rtr_ej_free_vc    (msg_rtr_ej_free_vc),
      .msg_ht_dat_sent       (msg_ht_dat_sent),
      .msg_idle              (msg_idle)
  );

  // Router
  glc_rtr u_rtr (
      .clk                   (rtr_clk),
      .rst_n                 (rst_n),
      .test_mode             (test_mode),
      .cfg_route_nbr         (cfg_route_nbr),
      .link_rtr_valid        (link_rtr_valid),
      .link_rtr_flit         (link_rtr_flit),
      .rtr_link_free_valid   (rtr_link_free_valid),
      .rtr_link_free_vc      (rtr_link_free_vc),
      .rtr_link_valid        (rtr_link_valid),
      .rtr_link_flit         (rtr_link_flit),
      .link_rtr_stall        (rtr_stall_reg),
      .link_rtr_crd_valid    (link_rtr_crd_valid),
      .link_rtr_crd_vc       (link_rtr_crd_vc),
      .link_rtr_crd_num      (link_rtr_crd_num),
      .msg_rtr_inj_valid     (msg_rtr_inj_valid),
      .msg_rtr_inj_flit      (msg_rtr_inj_flit),
      .rtr_msg_inj_free_valid(rtr_msg_inj_free_valid),
      .rtr_msg_inj_free_vc   (rtr_msg_inj_free_vc),
      .rtr_msg_ej_valid      (rtr_msg_ej_valid),
      .rtr_msg_ej_flit       (rtr_msg_ej_flit),
      .msg_rtr_ej_free_valid (msg_rtr_ej_free_valid),
      .msg_rtr_ej_free_vc    (msg_rtr_ej_free_vc),
      .rtr_idle              (rtr_idle)
  );

  // Links
  genvar link;
  generate
    for (link = 0; link < NL; link = link + 1) begin : g_link
      glc_link u_link (
          .clk                (link_clk[link]),
          .rst_n              (rst_n),
          .test_mode          (test_mode),
          .pm_link_en         (pm_unit_en[`GLC_PM_LINK0+link]),
          .phy_tx_valid       (phy_tx_valid[link]),
          .phy_tx_flit        (phy_tx_flit[link*`GLC_FLIT_W+:`GLC_FLIT_W]),
          .phy_rx_valid       (phy_rx_valid[link]),
          .phy_rx_flit        (phy_rx_flit[link*`GLC_FLIT_W+:`GLC_FLIT_W]),
          .phy_sleep          (phy_sleep[link]),
          .phy_awake          (phy_awake[link]),
          .phy_wake_out       (phy_wake_out[link]),
          .phy_wake_in        (phy_wake_in[link]),
          .link_rtr_valid     (link_rtr_valid[link]),
          .link_rtr_flit      (link_rtr_flit[link*`GLC_RFLIT_W+:`GLC_RFLIT_W]),
          .rtr_link_free_valid(rtr_link_free_valid[link]),
          .rtr_link_free_vc   (rtr_link_free_vc[link*`GLC_VC_W+:`GLC_VC_W]),
          .rtr_link_valid     (rtr_link_valid[link]),
          .rtr_link_flit      (rtr_link_flit[link*`GLC_RFLIT_W+:`GLC_RFLIT_W]),
          .link_rtr_stall     (link_rtr_stall[link]),
          .link_rtr_crd_valid (link_rtr_crd_valid[link]),
          .link_rtr_crd_vc    (link_rtr_crd_vc[link*`GLC_VC_W+:`GLC_VC_W]),
          .link_rtr_crd_num   (link_rtr_crd_num[link*`GLC_CRD_W+:`GLC_CRD_W]),
          .cfg_link_en        (cfg_link_en[link]),
          .cfg_link_failed    (cfg_link_failed[link]),
          .cfg_replay_timeout (cfg_replay_timeout),
          .cfg_replay_limit   (cfg_replay_limit),
          .cfg_stby_idle      (cfg_stby_idle),
          .pm_link_stby_allow (pm_link_stby_allow[link]),
          .ev_link_tx_payload (ev_link_tx_payload[link]),
          .ev_link_tx_idle    (ev_link_tx_idle[link]),
          .ev_link_rx_payload (ev_link_rx_payload[link]),
          .ev_link_crc_err    (ev_link_crc_err[link]),
          .ev_link_replay     (ev_link_replay[link]),
          .ev_link_standby    (ev_link_standby[link]),
          .ev_link_down       (ev_link_down[link]),
          .link_err_valid     (link_err_valid[link]),
          .link_err_code      (link_err_code[link*4+:4]),
          .link_err_addr      (link_err_addr[link*AW+:AW]),
          .link_idle          (link_idle[link])
      );
    end
  endgenerate

  // Directory
  glc_dir u_dir (
      .clk                    (dir_clk),
      .rst_n                  (rst_n),
      .test_mode              (test_mode),
      .pm_dir_en              (pm_unit_en[`GLC_PM_DIR]),
      .strap_socket_id        (strap_socket_id),
      .ht_dir_req_valid       (ht_dir_req_valid),
      .dir_ht_req_ready       (dir_ht_req_ready),
      .ht_dir_req_op          (ht_dir_req_op),
      .ht_dir_req_kind        (ht_dir_req_kind),
      .ht_dir_req_addr        (ht_dir_req_addr),
      .ht_dir_req_sock        (ht_dir_req_sock),
      .ht_dir_req_writer      (ht_dir_req_writer),
      .ht_dir_req_entry       (ht_dir_req_entry),
      .ht_dir_req_late        (ht_dir_req_late),
      .dir_ht_lock_valid      (dir_ht_lock_valid),
      .dir_ht_lock_set        (dir_ht_lock_set),
      .ht_dir_lock_mask       (ht_dir_lock_mask),
      .dir_ht_rsp_valid       (dir_ht_rsp_valid),
      .dir_ht_rsp_entry       (dir_ht_rsp_entry),
      .dir_ht_rsp_wait        (dir_ht_rsp_wait),
      .dir_ht_rsp_hit         (dir_ht_rsp_hit),
      .dir_ht_rsp_way         (dir_ht_rsp_way),
      .dir_ht_rsp_owned       (dir_ht_rsp_owned),
      .dir_ht_rsp_vec         (dir_ht_rsp_vec),
      .dir_ht_rsp_cancel      (dir_ht_rsp_cancel),
      .dir_ht_rsp_late        (dir_ht_rsp_late),
      .dir_ht_rsp_sock        (dir_ht_rsp_sock),
      .dir_ht_rsp_victim_valid(dir_ht_rsp_victim_valid),
      .dir_ht_rsp_victim_addr (dir_ht_rsp_victim_addr),
      .dir_ht_rsp_victim_owned(dir_ht_rsp_victim_owned),
      .dir_ht_rsp_victim_vec  (dir_ht_rsp_victim_vec),
      .cfg_push_thresh        (cfg_push_thresh),
      .dir_push_arm_valid     (dir_push_arm_valid),
      .dir_push_arm_addr      (dir_push_arm_addr),
      .dir_push_arm_writer    (dir_push_arm_writer),
      .dir_push_arm_reader    (dir_push_arm_reader),
      .dir_ht_disarm_valid    (dir_ht_disarm_valid),
      .dir_ht_disarm_addr     (dir_ht_disarm_addr),
      .dir_ht_disarm_late     (dir_ht_disarm_late),
      .dir_idle               (dir_idle)
  );

  // Push engine, on the free clock with its own gate inside
  glc_push u_push (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_mode          (test_mode),
      .pm_push_en         (pm_unit_en[`GLC_PM_PUSH]),
      .dir_push_arm_valid (dir_push_arm_valid),
      .dir_push_arm_addr  (dir_push_arm_addr),
      .dir_push_arm_writer(dir_push_arm_writer),
      .dir_push_arm_reader(dir_push_arm_reader),
      .ht_push_kill_valid (ht_push_kill_valid),
      .ht_push_kill_addr  (ht_push_kill_addr),
      .ht_push_kill_late  (ht_push_kill_late),
      .push_ht_req_valid  (push_ht_req_valid),
      .push_ht_req_ready  (push_ht_req_ready),
      .push_ht_req_addr   (push_ht_req_addr),
      .push_ht_req_writer (push_ht_req_writer),
      .push_ht_req_reader (push_ht_req_reader),
      .ht_push_rpt_valid  (ht_push_rpt_valid),
      .ht_push_rpt_kind   (ht_push_rpt_kind),
      .ht_push_rpt_reader (ht_push_rpt_reader),
      .ev_ht_remote_read  (ev_ht_remote_read),
      .pm_quiesce         (pm_quiesce),
      .cfg_push_en        (cfg_push_en),
      .cfg_push_delay_min (cfg_push_delay_min),
      .cfg_push_delay_max (cfg_push_delay_max),
      .cfg_push_delay_step(cfg_push_delay_step),
      .cfg_throttle_cap   (cfg_throttle_cap),
      .cfg_throttle_leak  (cfg_throttle_leak),
      .ev_push_dropped    (ev_push_dropped),
      .ev_push_arm_lost   (ev_push_arm_lost),
      .push_idle          (push_idle),
      .push_busy          (push_busy),
      .push_wake          (push_wake)
  );

  // Registers
  glc_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .strap_socket_id    (strap_socket_id),
      .strap_dim          (strap_dim),
      .strap_half         (strap_half),
      .pm_quiesced        (pm_quiesced),
      .pm_inst_idle       (pm_inst_idle),
      .pm_unit_idle       (pm_unit_idle),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .ev_link_tx_payload (ev_link_tx_payload),
      .ev_link_tx_idle    (ev_link_tx_idle),
      .ev_link_rx_payload (ev_link_rx_payload),
      .ev_link_crc_err    (ev_link_crc_err),
      .ev_link_replay     (ev_link_replay),
      .ev_link_standby    (ev_link_standby),
      .ev_link_down       (ev_link_down),
      .ev_ht_retry        (ev_ht_retry),
      .ev_ht_remote_read  (ev_ht_remote_read),
      .ev_push_issued     (ev_push_issued),
      .ev_push_used       (ev_push_used),
      .ev_push_unread     (ev_push_unread),
      .ev_push_dropped    (ev_push_dropped),
      .ev_push_arm_lost   (ev_push_arm_lost),
      .ev_unit_en         (pm_unit_en),
      .sp_err_valid       (sp_err_valid),
      .sp_err_code        (sp_err_code),
      .sp_err_addr        (sp_err_addr),
      .rt_err_valid       (rt_err_valid),
      .rt_err_code        (rt_err_code),
      .rt_err_addr        (rt_err_addr),
      .ht_err_valid       (ht_err_valid),
      .ht_err_code        (ht_err_code),
      .ht_err_addr        (ht_err_addr),
      .link_err_valid     (link_err_valid),
      .link_err_code      (link_err_code),
      .link_err_addr      (link_err_addr),
      .cfg_route_own      (cfg_route_own),
      .cfg_route_nbr      (cfg_route_nbr),
      .cfg_link_en        (cfg_link_en),
      .cfg_link_failed    (cfg_link_failed),
      .cfg_ht_rsv_sock    (cfg_ht_rsv_sock),
      .cfg_ht_rsv_push    (cfg_ht_rsv_push),
      .cfg_ht_rsv_evict   (cfg_ht_rsv_evict),
      .cfg_ht_shared      (cfg_ht_shared),
      .cfg_trk_timeout    (cfg_trk_timeout),
      .cfg_replay_timeout (cfg_replay_timeout),
      .cfg_replay_limit   (cfg_replay_limit),
      .cfg_stby_idle      (cfg_stby_idle),
      .cfg_push_en        (cfg_push_en),
      .cfg_push_thresh    (cfg_push_thresh),
      .cfg_push_delay_min (cfg_push_delay_min),
      .cfg_push_delay_max (cfg_push_delay_max),
      .cfg_push_delay_step(cfg_push_delay_step),
      .cfg_throttle_cap   (cfg_throttle_cap),
      .cfg_throttle_leak  (cfg_throttle_leak),
      .cfg_quiesce        (cfg_quiesce),
      .cfg_pm_gate_en     (cfg_pm_gate_en),
      .cfg_pm_stby_en     (cfg_pm_stby_en),
      .cfg_pm_hold        (cfg_pm_hold),
      .cfg_pm_idle        (cfg_pm_idle),
      .cfg_pm_link_idle   (cfg_pm_link_idle),
      .cfg_write          (cfg_write),
      .irq                (irq)
  );

  // Arrivals at each gated unit: every valid and done strobe that enters it
  wire [`GLC_PM_HT_IN_W-1:0] ht_arrive = {
    sp_ht_con_valid,
    sp_ht_rsp_valid,
    sp_ht_dat_valid,
    sp_ht_req_done,
    sp_ht_rsp_done,
    sp_ht_dat_done,
    msg_ht_req_valid,
    msg_ht_rsp_valid,
    msg_ht_dat_valid,
    dir_ht_lock_valid,
    dir_ht_rsp_valid,
    push_ht_req_valid
  };
  wire [`GLC_PM_RT_IN_W-1:0] rt_arrive = {
    sp_rt_req_valid,
    sp_rt_rsp_valid,
    sp_rt_dat_valid,
    sp_rt_rsp_done,
    sp_rt_dat_done,
    sp_rt_snp_done,
    msg_rt_snp_valid,
    msg_rt_rsp_valid,
    msg_rt_dat_valid
  };
  wire [`GLC_PM_DIR_IN_W-1:0] dir_arrive = ht_dir_req_valid;
  wire [`GLC_PM_MSG_IN_W-1:0] msg_arrive = {
    rt_msg_req_valid,
    rt_msg_rsp_valid,
    rt_msg_dat_valid,
    ht_msg_snp_valid,
    ht_msg_rsp_valid,
    ht_msg_dat_valid,
    rtr_msg_inj_free_valid,
    rtr_msg_ej_valid
  };
  wire [`GLC_PM_RTR_IN_W-1:0] rtr_arrive = {
    link_rtr_valid, link_rtr_crd_valid, msg_rtr_inj_valid, msg_rtr_ej_free_valid
  };
  // A link also wakes on its partner's wake pin and on a flit from its PHY
  wire [NL*`GLC_PM_LINK_IN_W-1:0] link_arrive;

  // Power manager. The push engine's arrivals are its own input registers
  // and deadline compares, which run on the free clock.
  glc_pm u_pm (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_quiesce       (cfg_quiesce),
      .cfg_pm_gate_en    (cfg_pm_gate_en),
      .cfg_pm_stby_en    (cfg_pm_stby_en),
      .cfg_pm_hold       (cfg_pm_hold),
      .cfg_pm_idle       (cfg_pm_idle),
      .cfg_pm_link_idle  (cfg_pm_link_idle),
      .cfg_write         (cfg_write),
      .cfg_link_en       (cfg_link_en),
      .cfg_link_failed   (cfg_link_failed),
      .sp_idle           (sp_idle),
      .rt_idle           (rt_idle),
      .ht_idle           (ht_idle),
      .dir_idle          (dir_idle),
      .msg_idle          (msg_idle),
      .rtr_idle          (rtr_idle),
      .link_idle         (link_idle),
      .push_idle         (push_idle),
      .push_busy         (push_busy),
      .link_standby      (ev_link_standby),
      .link_stall        (pm_link_stall),
      .ht_arrive         (ht_arrive),
      .rt_arrive         (rt_arrive),
      .dir_arrive        (dir_arrive),
      .msg_arrive        (msg_arrive),
      .rtr_arrive        (rtr_arrive),
      .link_arrive       (link_arrive),
      .push_arrive       (push_wake),
      .ht_bank_en        (ht_bank_en),
      .rt_bank_en        (rt_bank_en),
      .pm_unit_en        (pm_unit_en),
      .pm_link_stby_allow(pm_link_stby_allow),
      .pm_quiesce        (pm_quiesce),
      .pm_quiesced       (pm_quiesced),
      .pm_inst_idle      (pm_inst_idle),
      .pm_unit_idle      (pm_unit_idle)
  );

  // Clock gates. The push engine, the last gate, holds its own, because its
  // count and deadline compares stay on the free clock.
  wire [`GLC_PM_PUSH-1:0] unit_clk;

  genvar gate;
  generate
    for (gate = 0; gate < `GLC_PM_PUSH; gate = gate + 1) begin : g_gate
      glc_clock_gate u_gate (
          .clk    (clk),
          .en     (pm_unit_en[gate]),
          .test_en(test_mode),
          .gclk   (unit_clk[gate])
      );
    end
  endgenerate

  assign ht_clk   = unit_clk[`GLC_PM_HT];
  assign rt_clk   = unit_clk[`GLC_PM_RT];
  assign dir_clk  = unit_clk[`GLC_PM_DIR];
  assign msg_clk  = unit_clk[`GLC_PM_MSG];
  assign rtr_clk  = unit_clk[`GLC_PM_RTR];
  assign link_clk = unit_clk[`GLC_PM_LINK0+:NL];

  genvar link_gate;
  generate
    for (link_gate = 0; link_gate < NL; link_gate = link_gate + 1) begin : g_link_arrive
      assign link_arrive[link_gate*`GLC_PM_LINK_IN_W+:`GLC_PM_LINK_IN_W] = {
        rtr_link_valid[link_gate],
        rtr_link_free_valid[link_gate],
        phy_rx_valid[link_gate],
        phy_wake_in[link_gate]
      };
    end
  endgenerate

endmodule
