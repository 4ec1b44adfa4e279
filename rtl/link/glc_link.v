`include "glc_defines.vh"

// Link layer of one link. Every cycle the transmit register gets a payload
// flit (new from the router, or replayed go-back-N from the replay RAM) or an
// idle flit, and every flit carries the cumulative ack, one VC's cumulative
// credit count and, on idle flits, a link command. The link trains after
// reset and again when replays stop making progress, keeping its replay and
// sequence state, and is logged down if that fails. glc_link_stby runs standby.
module glc_link (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    test_mode,
    input  wire                    pm_link_en,
    // PHY
    output wire                    phy_tx_valid,
    output wire [ `GLC_FLIT_W-1:0] phy_tx_flit,
    input  wire                    phy_rx_valid,
    input  wire [ `GLC_FLIT_W-1:0] phy_rx_flit,
    output wire                    phy_sleep,
    input  wire                    phy_awake,
    output wire                    phy_wake_out,
    input  wire                    phy_wake_in,
    // Router
    output wire                    link_rtr_valid,
    output wire [`GLC_RFLIT_W-1:0] link_rtr_flit,
    input  wire                    rtr_link_free_valid,
    input  wire [   `GLC_VC_W-1:0] rtr_link_free_vc,
    input  wire                    rtr_link_valid,
    input  wire [`GLC_RFLIT_W-1:0] rtr_link_flit,
    output wire                    link_rtr_stall,
    output wire                    link_rtr_crd_valid,
    output wire [   `GLC_VC_W-1:0] link_rtr_crd_vc,
    output wire [  `GLC_CRD_W-1:0] link_rtr_crd_num,
    // Configuration
    input  wire                    cfg_link_en,
    input  wire                    cfg_link_failed,
    input  wire [            15:0] cfg_replay_timeout,
    input  wire [             7:0] cfg_replay_limit,
    input  wire [            15:0] cfg_stby_idle,
    input  wire                    pm_link_stby_allow,
    // Events and errors
    output wire                    ev_link_tx_payload,
    output wire                    ev_link_tx_idle,
    output wire                    ev_link_rx_payload,
    output wire                    ev_link_crc_err,
    output wire                    ev_link_replay,
    output wire                    ev_link_standby,
    output wire                    ev_link_down,
    output wire                    link_err_valid,
    output wire [             3:0] link_err_code,
    output wire [`GLC_LADDR_W-1:0] link_err_addr,
    output wire                    link_idle
);

  localparam SEQ_W = `GLC_SEQ_W;
  localparam CRD_W = `GLC_CRD_W;
  localparam IDX_W = `GLC_BUF_IDX_W;
  localparam RFLIT_W = `GLC_RFLIT_W;
  localparam [8:0] BUF_FLITS = `GLC_BUF_FLITS;
  localparam [8:0] HOLD_FLITS = 9'd3;

  localparam [1:0] STATE_OFF = 2'd0;
  localparam [1:0] STATE_TRAIN = 2'd1;
  localparam [1:0] STATE_UP = 2'd2;
  localparam [1:0] STATE_DOWN = 2'd3;

  localparam [3:0] ERR_REPLAY_LIMIT = 4'd8;
  localparam [3:0] ERR_INIT_FAIL = 4'd9;
  localparam [3:0] ERR_LINK_DOWN = 4'd10;

  // Link state
  reg  [               1:0] state_reg;
  reg  [               1:0] state_next;
  reg                       retrain_reg;
  reg                       retrain_next;
  reg  [              15:0] train_timer_reg;
  reg  [              15:0] train_timer_next;
  reg  [               7:0] train_tries_reg;
  reg  [               7:0] train_tries_next;
  reg                       err_valid_reg;
  reg                       err_valid_next;
  reg  [               3:0] err_code_reg;
  reg  [               3:0] err_code_next;

  // Sequence and replay state
  reg  [         SEQ_W-1:0] next_seq_reg;
  reg  [         SEQ_W-1:0] next_seq_next;
  reg  [         SEQ_W-1:0] oldest_reg;
  reg  [         SEQ_W-1:0] sent_seq_reg;
  reg  [         SEQ_W-1:0] sent_seq_next;
  reg                       replay_pending_reg;
  reg                       replay_pending_next;
  reg                       replay_active_reg;
  reg                       replay_active_next;
  reg  [         SEQ_W-1:0] read_ptr_reg;
  reg  [         SEQ_W-1:0] read_ptr_next;
  reg                       read_valid_reg;
  reg                       read_valid_next;
  reg  [         SEQ_W-1:0] read_seq_reg;
  reg  [         SEQ_W-1:0] read_seq_next;
  reg                       read_en;
  reg  [         IDX_W-1:0] read_addr;
  reg  [               7:0] replay_count_reg;
  reg  [               7:0] replay_count_next;
  reg                       retrained_reg;
  reg                       retrained_next;
  reg  [         SEQ_W-1:0] replay_base_reg;
  reg                       replay_base_valid_reg;
  reg  [              15:0] replay_timer_reg;
  reg  [              15:0] replay_timer_next;

  // Commands owed to the partner
  reg                       initack_pending_reg;
  reg                       initack_pending_next;
  reg                       replay_req_pending_reg;
  reg                       replay_req_pending_next;
  reg  [              15:0] initack_holdoff_reg;
  reg  [              15:0] initack_holdoff_next;
  reg  [              15:0] initack_holdoff_less_reg;
  reg  [              15:0] initack_holdoff_less_next;

  // Holding queue and stall
  reg  [       RFLIT_W-1:0] hold0_reg;
  reg  [       RFLIT_W-1:0] hold0_next;
  reg  [       RFLIT_W-1:0] hold1_reg;
  reg  [       RFLIT_W-1:0] hold1_next;
  reg  [       RFLIT_W-1:0] hold2_reg;
  reg  [       RFLIT_W-1:0] hold2_next;
  reg  [               1:0] hold_count_reg;
  reg  [               1:0] hold_count_next;
  reg                       stall_reg;
  reg                       stall_next;
  reg                       stall_d1_reg;
  reg                       stall_d2_reg;

  // The PHY's awake flag, registered on the way in
  reg                       awake_reg;

  // Credit counts toward the partner
  reg  [`GLC_NVC*CRD_W-1:0] crd_count_reg;
  reg  [`GLC_NVC*CRD_W-1:0] crd_count_next;
  reg  [     `GLC_VC_W-1:0] crd_vc_reg;

  // Transmit register and events
  reg                       tx_valid_reg;
  reg  [   `GLC_FLIT_W-1:0] tx_flit_reg;
  reg  [   `GLC_CTRL_W-1:0] tx_ctrl;
  reg  [    `GLC_CMD_W-1:0] tx_cmd;
  reg  [         SEQ_W-1:0] tx_seq;
  reg  [       RFLIT_W-1:0] tx_data;
  reg                       ev_tx_payload_reg;
  reg                       ev_tx_idle_reg;
  reg                       ev_rx_payload_reg;
  reg                       ev_crc_err_reg;
  reg                       ev_replay_reg;
  reg                       link_idle_reg;

  wire                      rx_good;
  wire                      rx_present;
  wire                      rx_idle;
  wire [               7:0] rx_exchange;
  wire [    `GLC_CMD_W-1:0] rx_cmd;
  wire [         SEQ_W-1:0] rx_ack;
  wire                      rx_crc_err;
  wire                      rx_gap;
  wire [         SEQ_W-1:0] rx_ack_out;
  wire [       RFLIT_W-1:0] replay_rdata;
  wire [    `GLC_CRC_W-1:0] tx_crc;
  wire [    `GLC_CMD_W-1:0] stby_cmd;
  wire                      stby_cmd_wanted;
  wire                      stby_cmd_wanted_next;
  wire                      stby_run;
  wire                      stby_run_next;
  wire                      stby_probe_next;
  wire                      stby_sleep_next;
  wire                      stby_settled;
  wire                      awake_lost;
  wire                      stby_cmd_sent;
  wire [               7:0] stby_exchange;
  wire                      probe_ok;

  // A disabled or failed link is held in its reset state
  wire                      link_clear = !cfg_link_en || cfg_link_failed;

  glc_link_rx u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_clear        (link_clear),
      .phy_rx_valid      (phy_rx_valid),
      .phy_rx_flit       (phy_rx_flit),
      .link_rtr_valid    (link_rtr_valid),
      .link_rtr_flit     (link_rtr_flit),
      .link_rtr_crd_valid(link_rtr_crd_valid),
      .link_rtr_crd_vc   (link_rtr_crd_vc),
      .link_rtr_crd_num  (link_rtr_crd_num),
      .rx_good           (rx_good),
      .rx_present        (rx_present),
      .rx_idle           (rx_idle),
      .rx_exchange       (rx_exchange),
      .rx_cmd            (rx_cmd),
      .rx_ack            (rx_ack),
      .rx_crc_err        (rx_crc_err),
      .rx_gap            (rx_gap),
      .rx_ack_out        (rx_ack_out)
  );

  wire state_up = (state_reg == STATE_UP);
  wire state_train = (state_reg == STATE_TRAIN);
  wire tx_ready = state_up || state_train;
  // Nothing is sent in standby, even to a PHY that stays awake, so that a
  // link whose clock is gated in standby has nothing left to do
  wire tx_awake = awake_reg && !stby_sleep_next;
  wire tx_on = tx_ready && tx_awake;


  // Ack from the partner
  wire [SEQ_W-1:0] unacked = next_seq_reg - oldest_reg;
  wire [SEQ_W-1:0] ack_oldest = rx_ack + 1'b1;
  wire [SEQ_W-1:0] ack_advance = ack_oldest - oldest_reg;
  wire ack_progress = rx_good && (ack_advance != {SEQ_W{1'b0}}) && (ack_advance <= unacked);
  wire [SEQ_W-1:0] oldest_upd = ack_progress ? ack_oldest : oldest_reg;
  wire has_unacked = (oldest_upd != next_seq_reg);

  // A replay starts from the registered oldest flit and ignores an ack that
  // arrives in the same cycle. This keeps the receive CRC out of the
  // transmit path, and the extra flits are dropped as duplicates.
  wire replay_from_reg = (unacked != {SEQ_W{1'b0}});

  // Room for what the router may still send
  // A replay, a command or training takes the transmitter away from the
  // router only when the holding queue can absorb every flit that the router
  // may already have granted. The router registers the stall and needs two
  // more cycles to hand a granted flit over, so the last three stall values
  // count. The count without the router's flit of this cycle is formed from
  // registers, and that flit only picks one of two compares.
  wire [2:0] may_arrive = {1'b0, hold_count_reg} + {2'b0, !stall_d2_reg} + {2'b0, !stall_d1_reg} +
      {2'b0, !stall_reg};
  wire quiet = rtr_link_valid ? (may_arrive <= 3'd2) : (may_arrive <= 3'd3);

  // Transmit choice
  // Every choice is formed for an awake PHY from registers and the router's
  // valid, and the awake flag only gates the result, to keep it off the deep
  // send logic and its high fan-out nets.
  wire cmd_wanted = initack_pending_reg || (state_up && (replay_req_pending_reg || stby_cmd_wanted));
  wire event_ready = state_up && replay_pending_reg && quiet;
  wire start_event = event_ready && awake_reg;
  wire limit_hit = (cfg_replay_limit != 8'd0) && (replay_count_reg >= cfg_replay_limit);
  wire start_replay = start_event && !limit_hit;
  wire start_retrain = start_event && limit_hit && !retrained_reg;
  wire give_up = start_event && limit_hit && retrained_reg;
  wire replay_started = start_replay && replay_from_reg;

  wire replay_ready = state_up && read_valid_reg;
  wire new_avail = (hold_count_reg != 2'd0) || rtr_link_valid;
  wire slot_free = ({1'b0, unacked} < BUF_FLITS);
  wire new_ready = state_up && stby_run && !replay_active_reg && !replay_ready &&
      !(cmd_wanted && quiet) && !event_ready && new_avail && slot_free;
  wire idle_ready = tx_ready && !replay_ready && !new_ready;
  wire send_replay = replay_ready && awake_reg;
  wire send_new = new_ready && awake_reg;
  wire send_idle = idle_ready && tx_awake;
  wire [RFLIT_W-1:0] new_flit = (hold_count_reg != 2'd0) ? hold0_reg : rtr_link_flit;

  wire initack_sent = send_idle && initack_pending_reg;
  wire replay_req_sent = send_idle && state_up && !initack_pending_reg && replay_req_pending_reg;
  assign stby_cmd_sent = send_idle && state_up && !initack_pending_reg && !replay_req_pending_reg;

  // Commands owed
  // A retraining partner sends init in every flit. While up we answer at
  // most once per half replay timeout, so that the answers cannot starve
  // our own traffic and replays. The holdoff counts only the edges that
  // the link's gate passes, for the same outcome with test_mode high.
  wire init_seen = rx_good && (rx_cmd == `GLC_CMD_INIT);
  wire initack_due = state_train || (state_up && (initack_holdoff_reg == 16'd0));

  always @* begin
    initack_pending_next = initack_pending_reg && !initack_sent;
    if (init_seen && initack_due) initack_pending_next = 1'b1;
    replay_req_pending_next = (replay_req_pending_reg && !replay_req_sent) || rx_gap;

    // The gate enable arrives late from a PHY valid. The count minus one is
    // kept in a register of its own, so that the enable only picks between
    // register values and never enters a decrement's carry. Its step is
    // taken from the count, not from itself, for the same reason.
    initack_holdoff_next = initack_holdoff_reg;
    initack_holdoff_less_next = initack_holdoff_less_reg;
    if (initack_sent) begin
      initack_holdoff_next = {1'b0, cfg_replay_timeout[15:1]};
      initack_holdoff_less_next = {1'b0, cfg_replay_timeout[15:1]} - 1'b1;
    end else if ((initack_holdoff_reg != 16'd0) && pm_link_en) begin
      initack_holdoff_next = initack_holdoff_less_reg;
      initack_holdoff_less_next = initack_holdoff_reg - 16'd2;
    end
  end

  // Training, replay limit and link down
  wire train_done = state_train && rx_good && (rx_cmd == `GLC_CMD_INIT_ACK);
  wire train_expired = state_train && (cfg_replay_timeout != 16'd0) &&
      (train_timer_reg >= cfg_replay_timeout);

  always @* begin
    state_next = state_reg;
    retrain_next = retrain_reg;
    train_timer_next = state_train ? train_timer_reg + 1'b1 : 16'd0;
    train_tries_next = train_tries_reg;
    err_valid_next = 1'b0;
    err_code_next = err_code_reg;
    case (state_reg)
      STATE_OFF: begin
        state_next = STATE_TRAIN;
        retrain_next = 1'b0;
        train_tries_next = 8'd0;
      end
      STATE_TRAIN: begin
        if (train_done) begin
          state_next = STATE_UP;
        end else if (train_expired) begin
          train_timer_next = 16'd0;
          if (train_tries_reg >= cfg_replay_limit) begin
            state_next = STATE_DOWN;
            err_valid_next = 1'b1;
            err_code_next = retrain_reg ? ERR_REPLAY_LIMIT : ERR_INIT_FAIL;
          end else begin
            train_tries_next = train_tries_reg + 1'b1;
          end
        end
      end
      STATE_UP: begin
        if (awake_lost) begin
          state_next = STATE_DOWN;
          err_valid_next = 1'b1;
          err_code_next = ERR_LINK_DOWN;
        end else if (give_up) begin
          state_next = STATE_DOWN;
          err_valid_next = 1'b1;
          err_code_next = ERR_REPLAY_LIMIT;
        end else if (start_retrain) begin
          state_next = STATE_TRAIN;
          retrain_next = 1'b1;
          train_tries_next = 8'd0;
        end
      end
      default: state_next = STATE_DOWN;
    endcase
  end

  // Replay trigger, timer and count
  wire replay_timer_run = state_up && has_unacked && !replay_active_reg && !replay_pending_reg;
  wire replay_timer_expired = replay_timer_run && (cfg_replay_timeout != 16'd0) &&
      (replay_timer_reg >= cfg_replay_timeout);
  wire replay_request = state_up && rx_good && (rx_cmd == `GLC_CMD_REPLAY);

  // A REPLAY that asks for flits from where the last replay started, with
  // no ack progress since, crossed that replay on the cable. It is dropped
  // and not counted, and if the replay was lost as well the replay timer
  // recovers it.
  wire replay_repeat = replay_base_valid_reg && (ack_oldest == replay_base_reg);
  wire replay_trigger = (replay_request && !replay_repeat) || replay_timer_expired || train_done;

  // Replay read pointer
  // Reads pause for one cycle while a command is owed, so that the command
  // finds a free transmit slot in the middle of a long replay. A read is only
  // made while the pointer is short of the next sequence number, so the
  // replay stays active exactly while the registered pointer is short. We
  // take that compare from registers to keep the send decision out of the
  // replay and stall flops.
  wire hold_read = initack_pending_next || replay_req_pending_next;

  always @* begin
    replay_active_next = replay_active_reg;
    read_ptr_next = read_ptr_reg;
    read_valid_next = 1'b0;
    read_seq_next = read_seq_reg;
    read_en = 1'b0;
    read_addr = read_ptr_reg[IDX_W-1:0];
    if (start_replay) begin
      read_en = replay_from_reg;
      read_addr = oldest_reg[IDX_W-1:0];
      read_valid_next = replay_from_reg;
      read_seq_next = oldest_reg;
      read_ptr_next = oldest_reg + 1'b1;
      replay_active_next = replay_from_reg;
    end else if (replay_active_reg) begin
      read_en = (read_ptr_reg != next_seq_reg) && !hold_read && !stby_cmd_wanted_next;
      read_valid_next = read_en;
      read_seq_next = read_ptr_reg;
      if (read_en) read_ptr_next = read_ptr_reg + 1'b1;
      replay_active_next = (read_ptr_reg != next_seq_reg);
    end
    if (state_next != STATE_UP) begin
      replay_active_next = 1'b0;
      read_valid_next = 1'b0;
    end
  end

  // Sequence numbers
  // A retrain ends in a replay from the oldest flit, so idle flits carry
  // that flit's number from the start of the retrain
  always @* begin
    next_seq_next = send_new ? next_seq_reg + 1'b1 : next_seq_reg;
    sent_seq_next = sent_seq_reg;
    if (send_new) sent_seq_next = next_seq_reg + 1'b1;
    if (send_replay) sent_seq_next = read_seq_reg + 1'b1;
    if (replay_started) sent_seq_next = oldest_reg;
    if (start_retrain || state_train) sent_seq_next = oldest_upd;
  end

  // Holding queue
  wire hold_pop = send_new && (hold_count_reg != 2'd0);
  wire hold_push = rtr_link_valid && (state_reg != STATE_DOWN) && !(send_new && (hold_count_reg == 2'd0));

  always @* begin
    hold0_next = hold0_reg;
    hold1_next = hold1_reg;
    hold2_next = hold2_reg;
    hold_count_next = hold_count_reg;
    if (hold_pop) begin
      hold0_next = hold1_reg;
      hold1_next = hold2_reg;
      hold_count_next = hold_count_reg - 1'b1;
    end
    if (hold_push) begin
      if (hold_count_next == 2'd0) hold0_next = rtr_link_flit;
      else if (hold_count_next == 2'd1) hold1_next = rtr_link_flit;
      else hold2_next = rtr_link_flit;
      hold_count_next = hold_count_next + 1'b1;
    end
  end

  // Stall toward the router
  // A flit from the router takes one place, in the replay buffer when it is
  // sent at once and in the holding queue otherwise, and a send from the
  // queue moves a flit from one to the other. The places left therefore
  // follow from registers and the router's valid alone, without the send
  // decision, and both compares are formed ahead of the valid.
  wire [SEQ_W-1:0] unacked_kept = next_seq_reg - oldest_upd;
  wire [8:0] places_kept = (BUF_FLITS - {1'b0, unacked_kept}) +
      (HOLD_FLITS - {7'd0, hold_count_reg});
  wire flit_taken = rtr_link_valid && (state_reg != STATE_DOWN);
  wire places_low = flit_taken ? (places_kept - 9'd1 < 9'd4) : (places_kept < 9'd4);

  always @* begin
    stall_next = !probe_ok && ((state_next != STATE_UP) || !awake_reg || replay_active_next ||
        replay_pending_next || initack_pending_next || replay_req_pending_next ||
        stby_cmd_wanted_next || !stby_run_next || places_low);
  end

  // Credit counts
  always @* begin
    crd_count_next = crd_count_reg;
    if (rtr_link_free_valid) begin
      crd_count_next[rtr_link_free_vc*CRD_W+:CRD_W] =
          crd_count_reg[rtr_link_free_vc*CRD_W+:CRD_W] + 1'b1;
    end
  end

  // Transmit flit
  // A payload flit is a replay exactly when a replay read is valid, so the
  // payload source is chosen by a register
  wire [RFLIT_W-1:0] payload = read_valid_reg ? replay_rdata : new_flit;
  wire [RFLIT_W-1:0] idle_data = {
    {(RFLIT_W - `GLC_BEAT_W - 8) {1'b0}}, send_idle ? stby_exchange : 8'd0, {`GLC_BEAT_W{1'b0}}
  };

  always @* begin
    if (state_train) tx_cmd = initack_pending_reg ? `GLC_CMD_INIT_ACK : `GLC_CMD_INIT;
    else if (initack_pending_reg) tx_cmd = `GLC_CMD_INIT_ACK;
    else if (replay_req_pending_reg) tx_cmd = `GLC_CMD_REPLAY;
    else tx_cmd = stby_cmd;

    if (send_replay) tx_seq = read_seq_reg;
    else if (send_new) tx_seq = next_seq_reg;
    else if (replay_started) tx_seq = oldest_reg;
    else tx_seq = sent_seq_reg;

    tx_data = send_idle ? idle_data : payload;

    tx_ctrl = {`GLC_CTRL_W{1'b0}};
    tx_ctrl[`GLC_C_KIND] = send_idle ? `GLC_KIND_IDLE : `GLC_KIND_PAYLOAD;
    tx_ctrl[`GLC_C_CMD] = send_idle ? tx_cmd : `GLC_CMD_NONE;
    tx_ctrl[`GLC_C_SEQ] = tx_seq;
    tx_ctrl[`GLC_C_ACK] = rx_ack_out;
    tx_ctrl[`GLC_C_CRD_VC] = crd_vc_reg;
    tx_ctrl[`GLC_C_CRD_CNT] = crd_count_reg[crd_vc_reg*CRD_W+:CRD_W];
  end

  // Transmit CRC
  // The CRC is affine in the data, so the payload's share is formed apart from
  // the control field's, and the late choice between a payload and an idle
  // flit gates 32 bits instead of the 320 in front of the CRC tree. Data and
  // CRC are chosen by send_idle, so that their load stays off the send
  // decision, and what they hold while the PHY sleeps is never sent.
  wire [`GLC_CRC_W-1:0] crc_ctrl;
  wire [`GLC_CRC_W-1:0] crc_payload;
  wire [`GLC_CRC_W-1:0] crc_empty;

  glc_crc32 u_tx_crc_ctrl (
      .data({tx_ctrl, idle_data}),
      .crc (crc_ctrl)
  );

  glc_crc32 u_tx_crc_payload (
      .data({{`GLC_CTRL_W{1'b0}}, payload}),
      .crc (crc_payload)
  );

  glc_crc32 u_tx_crc_empty (
      .data({`GLC_CRC_DATA_W{1'b0}}),
      .crc (crc_empty)
  );

  assign tx_crc = crc_ctrl ^ ({`GLC_CRC_W{!send_idle}} & (crc_payload ^ crc_empty));

  // Replay pending, timer and count
  always @* begin
    replay_pending_next = ((replay_pending_reg && !start_event) || replay_trigger) && has_unacked;

    if (!replay_timer_run || ack_progress) replay_timer_next = 16'd0;
    else if (replay_timer_reg == 16'hFFFF) replay_timer_next = replay_timer_reg;
    else replay_timer_next = replay_timer_reg + 1'b1;

    replay_count_next = replay_count_reg;
    retrained_next = retrained_reg;
    if (replay_started && (replay_count_reg != 8'hFF)) replay_count_next = replay_count_reg + 1'b1;
    if (start_retrain) begin
      replay_count_next = 8'd0;
      retrained_next = 1'b1;
    end
    if (ack_progress) begin
      replay_count_next = 8'd0;
      retrained_next = 1'b0;
    end
  end

  // Standby and wake
  wire owe = (hold_count_reg != 2'd0) || rtr_link_valid || (unacked != {SEQ_W{1'b0}}) ||
      replay_pending_reg || replay_active_reg || read_valid_reg || initack_pending_reg ||
      replay_req_pending_reg;

  glc_link_stby u_stby (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_clear          (link_clear),
      .link_up             (state_up),
      .phy_awake           (awake_reg),
      .phy_wake_in         (phy_wake_in),
      .pm_link_stby_allow  (pm_link_stby_allow),
      .cfg_stby_idle       (cfg_stby_idle),
      .tx_on               (tx_on),
      .rx_present          (rx_present),
      .rx_cmd              (rx_cmd),
      .rx_idle             (rx_idle),
      .rx_exchange         (rx_exchange),
      .owe                 (owe),
      .counts_changed      (link_rtr_valid || rtr_link_free_valid),
      .stby_cmd_sent       (stby_cmd_sent),
      .stby_cmd            (stby_cmd),
      .stby_cmd_wanted     (stby_cmd_wanted),
      .stby_cmd_wanted_next(stby_cmd_wanted_next),
      .stby_run            (stby_run),
      .stby_run_next       (stby_run_next),
      .stby_probe_next     (stby_probe_next),
      .stby_sleep_next     (stby_sleep_next),
      .awake_lost          (awake_lost),
      .phy_sleep           (phy_sleep),
      .phy_wake_out        (phy_wake_out),
      .ev_link_standby     (ev_link_standby),
      .stby_settled        (stby_settled),
      .stby_exchange       (stby_exchange)
  );

  // While a standby exchange runs or the link sleeps, the router may pass one
  // flit at a time into the empty holding queue, so that a waiting flit can
  // wake the link. A flit granted in a probe reaches us three cycles after
  // it, so a probe follows three cycles of stall, one cycle in four. The
  // probe also waits for the power manager's enable, because with test_mode
  // high the link is clocked where its gate would be shut, and its stall
  // must then stay high as a stopped link's does.
  assign probe_ok = stby_probe_next && (state_next == STATE_UP) && (hold_count_next == 2'd0) &&
      !rtr_link_valid && stall_reg && stall_d1_reg && stall_d2_reg && pm_link_en;

  // Replay buffer
  // Its clock runs only in a cycle that writes a new flit or reads one back.
  // Nothing is written on an edge that resets the link.
  wire replay_write = send_new && rst_n;
  wire replay_clk_en = replay_write || read_en;
  wire replay_clk;

  glc_clock_gate u_replay_gate (
      .clk    (clk),
      .en     (replay_clk_en),
      .test_en(test_mode),
      .gclk   (replay_clk)
  );

  glc_ram_1r1w #(
      .DEPTH(`GLC_BUF_FLITS),
      .WIDTH(RFLIT_W)
  ) u_replay_ram (
      .clk  (replay_clk),
      .we   (replay_write),
      .waddr(next_seq_reg[IDX_W-1:0]),
      .wdata(new_flit),
      .re   (read_en),
      .raddr(read_addr),
      .rdata(replay_rdata)
  );

  // The PHY's flag is seen a cycle late, so it reaches no more than a register.
  // It is taken only on an edge that the link's gate passes, as the probe
  // is, so that test_mode leaves the flag of a gated standby unchanged.
  always @(posedge clk) begin
    if (!rst_n) begin
      awake_reg <= 1'b0;
    end else if (pm_link_en) begin
      awake_reg <= phy_awake;
    end
  end

  // Idle toward the power manager
  // Registered, so that the router's valid and free strobes reach the power
  // manager through a flop and not through this unit. The power manager sees
  // every change a cycle later, which only shifts its idle counts by one.
  wire link_idle_next = (unacked == {SEQ_W{1'b0}}) && (hold_count_reg == 2'd0) &&
      !replay_active_reg && !replay_pending_reg && !initack_pending_reg &&
      !replay_req_pending_reg && !rtr_link_valid && !link_rtr_valid && !rtr_link_free_valid;

  // The stall history moves on every low stall, and on a high one only on an
  // edge that the link's gate passes. A gate shuts only on a high stall, so
  // with test_mode high the history then stays as a stopped link's does.
  wire stall_shift = pm_link_en || !stall_reg;

  // Control state
  always @(posedge clk) begin
    if (!rst_n || link_clear) begin
      state_reg <= STATE_OFF;
      retrain_reg <= 1'b0;
      train_timer_reg <= 16'd0;
      train_tries_reg <= 8'd0;
      err_valid_reg <= 1'b0;
      err_code_reg <= 4'd0;
      next_seq_reg <= {SEQ_W{1'b0}};
      oldest_reg <= {SEQ_W{1'b0}};
      sent_seq_reg <= {SEQ_W{1'b0}};
      replay_pending_reg <= 1'b0;
      replay_active_reg <= 1'b0;
      read_ptr_reg <= {SEQ_W{1'b0}};
      read_valid_reg <= 1'b0;
      read_seq_reg <= {SEQ_W{1'b0}};
      replay_count_reg <= 8'd0;
      retrained_reg <= 1'b0;
      replay_base_reg <= {SEQ_W{1'b0}};
      replay_base_valid_reg <= 1'b0;
      replay_timer_reg <= 16'd0;
      initack_pending_reg <= 1'b0;
      replay_req_pending_reg <= 1'b0;
      initack_holdoff_reg <= 16'd0;
      initack_holdoff_less_reg <= 16'hffff;
      hold_count_reg <= 2'd0;
      stall_reg <= 1'b1;
      stall_d1_reg <= 1'b1;
      stall_d2_reg <= 1'b1;
      crd_count_reg <= {`GLC_NVC * CRD_W{1'b0}};
      crd_vc_reg <= {`GLC_VC_W{1'b0}};
      tx_valid_reg <= 1'b0;
      ev_tx_payload_reg <= 1'b0;
      ev_tx_idle_reg <= 1'b0;
      ev_rx_payload_reg <= 1'b0;
      ev_crc_err_reg <= 1'b0;
      ev_replay_reg <= 1'b0;
      link_idle_reg <= 1'b1;
    end else begin
      state_reg <= state_next;
      retrain_reg <= retrain_next;
      train_timer_reg <= train_timer_next;
      train_tries_reg <= train_tries_next;
      err_valid_reg <= err_valid_next;
      err_code_reg <= err_code_next;
      next_seq_reg <= next_seq_next;
      oldest_reg <= oldest_upd;
      sent_seq_reg <= sent_seq_next;
      replay_pending_reg <= replay_pending_next;
      replay_active_reg <= replay_active_next;
      read_ptr_reg <= read_ptr_next;
      read_valid_reg <= read_valid_next;
      read_seq_reg <= read_seq_next;
      replay_count_reg <= replay_count_next;
      retrained_reg <= retrained_next;
      if (replay_started) replay_base_reg <= oldest_reg;
      replay_base_valid_reg <= (replay_base_valid_reg || replay_started) && !ack_progress;
      replay_timer_reg <= replay_timer_next;
      initack_pending_reg <= initack_pending_next;
      replay_req_pending_reg <= replay_req_pending_next;
      initack_holdoff_reg <= initack_holdoff_next;
      initack_holdoff_less_reg <= initack_holdoff_less_next;
      hold_count_reg <= hold_count_next;
      stall_reg <= stall_next;
      if (stall_shift) begin
        stall_d1_reg <= stall_reg;
        stall_d2_reg <= stall_d1_reg;
      end
      crd_count_reg <= crd_count_next;
      if (tx_on) crd_vc_reg <= crd_vc_reg + 1'b1;
      tx_valid_reg <= tx_on;
      ev_tx_payload_reg <= send_new || send_replay;
      ev_tx_idle_reg <= send_idle;
      ev_rx_payload_reg <= link_rtr_valid;
      ev_crc_err_reg <= rx_crc_err;
      ev_replay_reg <= replay_started;
      link_idle_reg <= link_idle_next;
    end
  end

  // Datapath
  always @(posedge clk) begin
    hold0_reg   <= hold0_next;
    hold1_reg   <= hold1_next;
    hold2_reg   <= hold2_next;
    tx_flit_reg <= {tx_crc, tx_ctrl, tx_data};
  end

  assign phy_tx_valid = tx_valid_reg && rst_n;
  assign phy_tx_flit = tx_flit_reg;
  assign link_rtr_stall = stall_reg;

  assign ev_link_tx_payload = ev_tx_payload_reg;
  assign ev_link_tx_idle = ev_tx_idle_reg;
  assign ev_link_rx_payload = ev_rx_payload_reg;
  assign ev_link_crc_err = ev_crc_err_reg;
  assign ev_link_replay = ev_replay_reg;
  assign ev_link_down = (state_reg == STATE_DOWN);

  assign link_err_valid = err_valid_reg;
  assign link_err_code = err_code_reg;
  assign link_err_addr = {`GLC_LADDR_W{1'b0}};

  assign link_idle = link_idle_reg;

endmodule
