// Entry table of the requester tracker, held in flops because every entry is
// compared against each new request and each snoop. Events name their entry
// by index and are applied in a fixed order, so a later event in the list
// wins over an earlier one on the same entry.
`include "glc_defines.vh"

module glc_rt_table (
    input wire clk,
    input wire rst_n,
    input wire [`GLC_TRK_BANKS-1:0] bank_clk,

    input  wire [             23:0] cfg_trk_timeout,
    output wire                     timeout_valid,
    input  wire                     timeout_ready,
    output wire [`GLC_RT_IDX_W-1:0] timeout_index,

    input wire                       alloc_valid,
    input wire                       alloc_open,
    input wire [  `GLC_RT_IDX_W-1:0] alloc_index,
    input wire [                2:0] alloc_state,
    input wire                       alloc_convert,
    input wire                       alloc_local,
    input wire                       alloc_pb,
    input wire [  `GLC_PB_IDX_W-1:0] alloc_slot,
    input wire [ `GLC_SREQ_OP_W-1:0] alloc_op,
    input wire [   `GLC_LADDR_W-1:0] alloc_addr,
    input wire [`GLC_RT_ENTRIES-1:0] tail_hit,

    input wire                     send_done,
    input wire [`GLC_RT_IDX_W-1:0] send_index,
    input wire                     wb_done,
    input wire [`GLC_RT_IDX_W-1:0] wb_index,

    input wire                      rsp_final,
    input wire                      rsp_upgrade,
    input wire                      rsp_retry,
    input wire [ `GLC_RT_IDX_W-1:0] rsp_index,
    input wire [`GLC_MRSP_OP_W-1:0] rsp_result,
    input wire [    `GLC_TAG_W-1:0] rsp_aux,
    input wire                      credit_take,
    input wire [ `GLC_RT_IDX_W-1:0] credit_index,

    input wire                     grant_valid,
    input wire [`GLC_RT_IDX_W-1:0] grant_index,
    input wire                     grant_shared,
    input wire [   `GLC_TAG_W-1:0] grant_aux,

    input  wire                     push_check,
    input  wire                     push_valid,
    input  wire [ `GLC_LADDR_W-1:0] push_addr,
    input  wire [   `GLC_TAG_W-1:0] push_tag,
    output wire                     push_line_busy,
    output wire                     push_serve_ok,
    output wire                     push_serve_slot,
    output wire [   `GLC_TRK_BANKS-1:0] push_serve_bank,
    output wire [`GLC_RT_IDX_W-1:0] push_serve_index,
    input  wire                     push_serve,
    output wire                     served_error,

    input  wire                     snp_match_valid,
    input  wire [ `GLC_LADDR_W-1:0] snp_match_addr,
    input  wire                     snp_match_inv,
    output wire                     snp_match_hit_wb,
    output wire [`GLC_RT_IDX_W-1:0] snp_match_wb_index,
    output wire                     snp_match_busy,

    input wire                    sp_rt_rsp_done,
    input wire [  `GLC_TAG_W-1:0] sp_rt_rsp_done_tag,
    input wire [             1:0] sp_rt_dat_done,
    input wire [2*`GLC_TAG_W-1:0] sp_rt_dat_done_tag,

    input wire                     rsp_out_load,
    input wire [`GLC_RT_IDX_W-1:0] rsp_out_index,
    input wire                     dlv_issue,
    input wire [`GLC_RT_IDX_W-1:0] dlv_index,
    input wire                     ack_send,
    input wire [`GLC_RT_IDX_W-1:0] ack_index,
    input wire                     pack_send,
    input wire [`GLC_RT_IDX_W-1:0] pack_index,

    output wire                     release0_valid,
    output wire [`GLC_PB_IDX_W-1:0] release0_slot,
    output wire                     release1_valid,
    output wire [`GLC_PB_IDX_W-1:0] release1_slot,

    output wire [               `GLC_RT_ENTRIES-1:0] active,
    output wire [               `GLC_RT_ENTRIES-1:0] slot_busy,
    output wire [               `GLC_RT_ENTRIES-1:0] entry_served,
    output wire [               `GLC_RT_ENTRIES-1:0] freeing,
    output wire [               `GLC_RT_ENTRIES-1:0] has_next,
    output wire [               `GLC_RT_ENTRIES-1:0] send_req,
    output wire [               `GLC_RT_ENTRIES-1:0] send_wb,
    output wire [               `GLC_RT_ENTRIES-1:0] ack_due,
    output wire [               `GLC_RT_ENTRIES-1:0] rsp_pend,
    output wire [               `GLC_RT_ENTRIES-1:0] dlv_pend,
    output wire [               `GLC_RT_ENTRIES-1:0] need_data,
    output wire [               `GLC_RT_ENTRIES-1:0] convert,
    output wire [               `GLC_RT_ENTRIES-1:0] entry_local,
    output wire [               `GLC_RT_ENTRIES-1:0] entry_pb,
    output wire [ `GLC_PB_IDX_W*`GLC_RT_ENTRIES-1:0] entry_slot,
    output wire [               `GLC_RT_ENTRIES-1:0] pack_owed,
    output wire [               `GLC_RT_ENTRIES-1:0] hit_open,
    output wire [             3*`GLC_RT_ENTRIES-1:0] entry_state,
    output wire [`GLC_SREQ_OP_W*`GLC_RT_ENTRIES-1:0] entry_op,
    output wire [  `GLC_LADDR_W*`GLC_RT_ENTRIES-1:0] entry_addr,
    output wire [    `GLC_TAG_W*`GLC_RT_ENTRIES-1:0] entry_aux,
    output wire [`GLC_MRSP_OP_W*`GLC_RT_ENTRIES-1:0] entry_rsp_op
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam T = `GLC_TAG_W;
  localparam A = `GLC_LADDR_W;
  localparam OW = `GLC_SREQ_OP_W;
  localparam RW = `GLC_MRSP_OP_W;
  localparam PW = `GLC_PB_IDX_W;

  localparam BANKS = `GLC_TRK_BANKS;
  localparam BANK_N = N / BANKS;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_SEND = 3'd2;
  localparam [2:0] ST_SENT = 3'd3;
  localparam [2:0] ST_RETRY = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_ACK = 3'd6;

  reg [3*N-1:0] state_next;
  wire [W*N-1:0] entry_next;
  reg [N-1:0] convert_next;
  reg [N-1:0] has_next_next;
  reg [N-1:0] need_data_next;
  wire [N-1:0] need_ack;
  reg [N-1:0] need_ack_next;
  reg [N-1:0] rsp_pend_next;
  reg [N-1:0] dlv_pend_next;
  wire [N-1:0] rsp_seen;
  reg [N-1:0] rsp_seen_next;
  wire [N-1:0] dat_seen;
  reg [N-1:0] dat_seen_next;
  reg [N-1:0] local_next;
  reg [N-1:0] pb_next;
  wire [N-1:0] pin;
  reg [N-1:0] pin_next;
  wire [N-1:0] served;
  reg [N-1:0] served_next;
  wire [N-1:0] pack_pend;
  reg [N-1:0] pack_pend_next;

  // Pending allocation
  // The fields of a new entry that depend on its line compares are held in
  // these registers for the cycle after the allocation and laid over the
  // entry's own registers, which take them at the end of that cycle. The
  // late compare result then reaches a few registers instead of every entry.
  reg [N-1:0] pend_onehot_reg;
  reg [2:0] pend_state_reg;
  reg pend_convert_reg;
  reg pend_local_reg;
  reg pend_pb_reg;
  reg [PW-1:0] pend_slot_reg;
  integer p;

  // The entry that a request is written into. Its own idle state stands in
  // for the port's ready, which reads every entry through the tag.
  wire [N-1:0] alloc_here;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_onehot_reg <= {N{1'b0}};
    end else begin
      for (p = 0; p < N; p = p + 1) begin
        pend_onehot_reg[p] <= alloc_here[p];
      end
    end
  end

  always @(posedge clk) begin
    pend_state_reg <= alloc_state;
    pend_convert_reg <= alloc_convert;
    pend_local_reg <= alloc_local;
    pend_pb_reg <= alloc_pb;
    pend_slot_reg <= alloc_slot;
  end

  wire [3*N-1:0] state_held;
  wire [N-1:0] rsp_pend_held;
  wire [N-1:0] dlv_pend_held;
  wire [N-1:0] pin_held;
  wire [N-1:0] convert_held;
  wire [N-1:0] local_held;
  wire [N-1:0] pb_held;
  wire [PW*N-1:0] slot_held;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_pend
      wire here = pend_onehot_reg[g];
      assign entry_state[3*g+:3] = here ? pend_state_reg : state_held[3*g+:3];
      assign rsp_pend[g] = here ? pend_local_reg : rsp_pend_held[g];
      assign dlv_pend[g] = here ? pend_local_reg : dlv_pend_held[g];
      assign pin[g] = here ? pend_pb_reg : pin_held[g];
      assign convert[g] = here ? pend_convert_reg : convert_held[g];
      assign entry_local[g] = here ? pend_local_reg : local_held[g];
      assign entry_pb[g] = here ? pend_pb_reg : pb_held[g];
      assign entry_slot[PW*g+:PW] = here ? pend_slot_reg : slot_held[PW*g+:PW];
    end
  endgenerate

  // Entry views
  reg [N-1:0] is_active;
  reg [N-1:0] is_wb;
  reg [N-1:0] is_send;
  reg [N-1:0] is_ack;
  reg [N-1:0] delivering;
  reg [N-1:0] accepted;
  reg [N-1:0] upgrade_unsent;
  reg [N-1:0] read_open;
  reg [N-1:0] read_wait;
  integer i;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      // A pending allocation is never idle, so its own flag stands in for its state
      is_active[i] = pend_onehot_reg[i] || (state_held[3*i+:3] != ST_IDLE);
      is_wb[i] = entry_op[OW*i+:OW] == `GLC_SREQ_WRITE_BACK;
      // The send picks see a new entry a cycle late, from its own state, which
      // keeps the pending registers off their trees
      is_send[i] = state_held[3*i+:3] == ST_SEND;
      is_ack[i] = entry_state[3*i+:3] == ST_ACK;
      accepted[i] = rsp_seen[i] && (dat_seen[i] || !need_data[i]);
      delivering[i] = ((entry_state[3*i+:3] == ST_DONE) && need_ack[i] && !accepted[i]) ||
          (served[i] && pack_pend[i] && !accepted[i]);
      read_open[i] = (entry_op[OW*i+:OW] == `GLC_SREQ_RD_SHARED) && !served[i] &&
          ((entry_state[3*i+:3] == ST_SEND) || (entry_state[3*i+:3] == ST_SENT) ||
           (entry_state[3*i+:3] == ST_RETRY));
      read_wait[i] = (entry_op[OW*i+:OW] == `GLC_SREQ_RD_SHARED) && (entry_state[3*i+:3] == ST_WAIT);
      upgrade_unsent[i] = (entry_op[OW*i+:OW] == `GLC_SREQ_UPGRADE) &&
          ((entry_state[3*i+:3] == ST_WAIT) || (entry_state[3*i+:3] == ST_SEND) ||
           (entry_state[3*i+:3] == ST_RETRY));
    end
  end

  assign active = is_active;

  // A read served by a push keeps its entry until the home has answered, but
  // its line slot is done once the socket has accepted the push's data, and
  // the home's data is not written there. A WriteBack on the same tag may then
  // fill the slot. A WriteBack not yet sent still takes its own beats, which
  // can trail its allocation. Every other entry holds its slot until it frees.
  reg [N-1:0] wb_unsent;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      wb_unsent[i] = is_wb[i] &&
          ((entry_state[3*i+:3] == ST_WAIT) || (entry_state[3*i+:3] == ST_SEND));
    end
  end

  // Registered, so the lane readies see a register. A slot that frees shows
  // busy for one more cycle, and a slot only turns busy by the allocation of
  // a request that the socket makes with that tag, which brings no beats for
  // another WriteBack on it.
  reg [N-1:0] slot_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg <= {N{1'b0}};
    end else begin
      slot_busy_reg <= is_active & ~(served & accepted) & ~wb_unsent;
    end
  end

  assign slot_busy = slot_busy_reg;
  assign entry_served = served;

  genvar a;
  generate
    for (a = 0; a < N; a = a + 1) begin : g_alloc
      assign alloc_here[a] = alloc_open && (alloc_index == a[W-1:0]) && !is_active[a];
    end
  endgenerate
  assign send_req = is_send & ~is_wb;
  assign send_wb = is_send & is_wb;
  assign ack_due = is_ack | pack_owed;
  assign pack_owed = served & pack_pend & accepted;
  assign hit_open = (entry_local & is_active & ~accepted) | (served & pack_pend & ~accepted);

  // Entry timeout
  glc_rt_timeout u_timeout (
      .clk(clk),
      .rst_n(rst_n),
      .bank_clk(bank_clk),
      .cfg_trk_timeout(cfg_trk_timeout),
      .active(is_active),
      .report_valid(timeout_valid),
      .report_ready(timeout_ready),
      .report_index(timeout_index)
  );

  // Snoop line match
  reg [N-1:0] snp_hit;
  reg [W-1:0] snp_wb_index;
  always @(*) begin
    snp_wb_index = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      snp_hit[i] = snp_match_valid && is_active[i] && (entry_addr[A*i+:A] == snp_match_addr);
      if (snp_hit[i] && is_wb[i]) begin
        snp_wb_index = snp_wb_index | i[W-1:0];
      end
    end
  end

  assign snp_match_hit_wb = |(snp_hit & is_wb);
  assign snp_match_wb_index = snp_wb_index;
  assign snp_match_busy = |(snp_hit & delivering);

  // PushData line match, registered for the decision in the next cycle.
  // Allocation is held in both cycles. A served entry that has left its
  // open read in the compare cycle turns the serve into a drop.
  reg [N-1:0] push_hit;
  reg [W-1:0] push_index;
  always @(*) begin
    push_index = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      push_hit[i] = push_check && is_active[i] && (entry_addr[A*i+:A] == push_addr);
      if (push_hit[i] && read_open[i]) begin
        push_index = push_index | i[W-1:0];
      end
    end
  end

  wire serve_next = (|(push_hit & read_open)) && !(|(push_hit & ~read_open & ~read_wait));
  reg push_busy_reg;
  reg push_serve_ok_reg;
  reg [W-1:0] push_serve_index_reg;

  always @(posedge clk) begin
    push_busy_reg <= |push_hit;
    push_serve_ok_reg <= serve_next;
    push_serve_index_reg <= push_index;
  end

  assign push_line_busy = push_busy_reg;
  assign push_serve_ok = push_valid && push_serve_ok_reg && read_open[push_serve_index_reg];
  assign push_serve_index = push_serve_index_reg;
  assign push_serve_slot = push_valid && push_serve_ok_reg;

  // The line buffer bank that a serve writes in the next cycle
  genvar sb;
  generate
    for (sb = 0; sb < BANKS; sb = sb + 1) begin : g_serve_bank
      assign push_serve_bank[sb] = serve_next && (push_index[`GLC_TRK_BANK_W-1:0] == sb);
    end
  endgenerate

  // ErrRsp to a read the socket already has from a push
  assign served_error = rsp_final && served[rsp_index];

  // Acceptance strobes, registered on the way in
  reg rsp_done_reg;
  reg [W-1:0] rsp_done_index_reg;
  reg [1:0] dat_done_reg;
  reg [W-1:0] dat_done_index0_reg;
  reg [W-1:0] dat_done_index1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_done_reg <= 1'b0;
      dat_done_reg <= 2'b00;
    end else begin
      rsp_done_reg <= sp_rt_rsp_done;
      dat_done_reg <= sp_rt_dat_done;
    end
  end

  always @(posedge clk) begin
    rsp_done_index_reg  <= sp_rt_rsp_done_tag[W-1:0];
    dat_done_index0_reg <= sp_rt_dat_done_tag[0+:W];
    dat_done_index1_reg <= sp_rt_dat_done_tag[T+:W];
  end

  // Frees, by CompAck sent or by a final completion accepted
  wire free_rsp = rsp_done_reg && (entry_state[3*rsp_done_index_reg+:3] == ST_DONE) &&
      !need_ack[rsp_done_index_reg];
  wire ack_wake = ack_send && has_next[ack_index];
  wire [W-1:0] ack_wake_index = entry_next[W*ack_index+:W];
  wire rsp_wake = free_rsp && has_next[rsp_done_index_reg];
  wire [W-1:0] rsp_wake_index = entry_next[W*rsp_done_index_reg+:W];

  reg [N-1:0] free_hit;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      free_hit[i] = (ack_send && (ack_index == i[W-1:0])) ||
          (free_rsp && (rsp_done_index_reg == i[W-1:0]));
    end
  end

  assign freeing = free_hit;

  // Push buffer slots held by entries that leave
  assign release0_valid = ack_send && pin[ack_index];
  assign release0_slot = entry_slot[PW*ack_index+:PW];
  assign release1_valid = free_rsp && pin[rsp_done_index_reg];
  assign release1_slot = entry_slot[PW*rsp_done_index_reg+:PW];

  // Entry updates
  always @(*) begin
    state_next = entry_state;
    convert_next = convert;
    has_next_next = has_next;
    need_data_next = need_data;
    need_ack_next = need_ack;
    rsp_pend_next = rsp_pend;
    dlv_pend_next = dlv_pend;
    rsp_seen_next = rsp_seen;
    dat_seen_next = dat_seen;
    local_next = entry_local;
    pb_next = entry_pb;
    pin_next = pin;
    served_next = served;
    pack_pend_next = pack_pend;
    for (i = 0; i < N; i = i + 1) begin
      // Delivered and accepted, and any PushAck gone
      if ((entry_state[3*i+:3] == ST_DONE) && need_ack[i] && accepted[i] && !pack_pend[i]) begin
        state_next[3*i+:3] = ST_ACK;
      end
      if (rsp_done_reg && (rsp_done_index_reg == i[W-1:0])) begin
        rsp_seen_next[i] = 1'b1;
      end
      if ((dat_done_reg[0] && (dat_done_index0_reg == i[W-1:0])) ||
          (dat_done_reg[1] && (dat_done_index1_reg == i[W-1:0]))) begin
        dat_seen_next[i] = 1'b1;
      end
      if (rsp_out_load && (rsp_out_index == i[W-1:0])) begin
        rsp_pend_next[i] = 1'b0;
      end
      if (dlv_issue && (dlv_index == i[W-1:0])) begin
        dlv_pend_next[i] = 1'b0;
      end

      // Sent
      if ((send_done && (send_index == i[W-1:0])) || (wb_done && (wb_index == i[W-1:0]))) begin
        state_next[3*i+:3] = ST_SENT;
      end

      // Answers from the home
      if (rsp_final && (rsp_index == i[W-1:0])) begin
        state_next[3*i+:3] = ST_DONE;
        if (served[i]) begin
          // An ErrRsp to a read already served by a push cannot reach the
          // socket. Its completion from the push goes on, and the entry then
          // ends without a CompAck.
          need_ack_next[i] = 1'b1;
          local_next[i]    = 1'b1;
        end else begin
          need_data_next[i] = 1'b0;
          need_ack_next[i]  = rsp_upgrade;
          rsp_pend_next[i]  = 1'b1;
          rsp_seen_next[i]  = 1'b0;
          dat_seen_next[i]  = 1'b0;
          // An Upgrade that took a pushed line completes with it
          if (rsp_upgrade && entry_pb[i]) begin
            need_data_next[i] = 1'b1;
            dlv_pend_next[i]  = 1'b1;
          end
        end
      end
      if (rsp_retry && (rsp_index == i[W-1:0])) begin
        state_next[3*i+:3] = ST_RETRY;
      end
      if (credit_take && (credit_index == i[W-1:0])) begin
        state_next[3*i+:3] = ST_SEND;
      end
      if (grant_valid && (grant_index == i[W-1:0])) begin
        state_next[3*i+:3] = ST_DONE;
        need_data_next[i]  = 1'b1;
        need_ack_next[i]   = 1'b1;
        pb_next[i]         = 1'b0;
        // The socket already has the line from the push
        if (!served[i]) begin
          rsp_pend_next[i] = 1'b1;
          dlv_pend_next[i] = 1'b1;
          rsp_seen_next[i] = 1'b0;
          dat_seen_next[i] = 1'b0;
        end
      end

      // PushData for the line of an open RdShared serves the socket
      if (push_serve && (push_serve_index == i[W-1:0])) begin
        need_data_next[i] = 1'b1;
        rsp_pend_next[i]  = 1'b1;
        dlv_pend_next[i]  = 1'b1;
        rsp_seen_next[i]  = 1'b0;
        dat_seen_next[i]  = 1'b0;
        served_next[i]    = 1'b1;
        pack_pend_next[i] = 1'b1;
      end
      if (pack_send && (pack_index == i[W-1:0])) begin
        pack_pend_next[i] = 1'b0;
      end

      // SnpInv handled for the line of an Upgrade not yet sent
      if (snp_match_inv && snp_hit[i] && upgrade_unsent[i]) begin
        convert_next[i] = 1'b1;
      end

      // End of the transaction, and the next one on the line
      if (free_hit[i]) begin
        state_next[3*i+:3] = ST_IDLE;
        has_next_next[i]   = 1'b0;
        pin_next[i]        = 1'b0;
      end
      if ((ack_wake && (ack_wake_index == i[W-1:0])) ||
          (rsp_wake && (rsp_wake_index == i[W-1:0]))) begin
        state_next[3*i+:3] = ST_SEND;
      end
      // A tail hit is only ever seen with a link to it
      if (alloc_valid && tail_hit[i]) begin
        has_next_next[i] = 1'b1;
      end

      // New request. The fields that depend on the request's line compares
      // wait in the pending registers for a cycle, see below.
      if (alloc_here[i]) begin
        has_next_next[i] = 1'b0;
        need_data_next[i] = 1'b1;
        need_ack_next[i] = 1'b1;
        rsp_seen_next[i] = 1'b0;
        dat_seen_next[i] = 1'b0;
        served_next[i] = 1'b0;
        pack_pend_next[i] = 1'b0;
      end
    end
  end

  // Completion fields of a final response, written a cycle late. Nothing
  // reads them before the socket has the completion, and the late write keeps
  // the response's checks off the fields of every entry.
  reg late_valid_reg;
  reg [W-1:0] late_index_reg;
  reg late_upgrade_reg;
  reg [RW-1:0] late_rsp_op_reg;
  reg [T-1:0] late_aux_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_valid_reg <= 1'b0;
    end else begin
      late_valid_reg <= rsp_final && !served[rsp_index];
    end
  end

  always @(posedge clk) begin
    late_index_reg <= rsp_index;
    late_upgrade_reg <= rsp_upgrade;
    late_rsp_op_reg <= (rsp_upgrade && entry_pb[rsp_index]) ? `GLC_MRSP_GRANT_M : rsp_result;
    late_aux_reg <= rsp_aux;
  end

  // Entry registers, clocked by bank
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam LO = bank * BANK_N;

      reg [3*BANK_N-1:0] state_bank_reg;
      reg [BANK_N-1:0] rsp_pend_bank_reg;
      reg [BANK_N-1:0] dlv_pend_bank_reg;
      reg [BANK_N-1:0] has_next_bank_reg;
      reg [BANK_N-1:0] pin_bank_reg;
      reg [BANK_N-1:0] pack_pend_bank_reg;
      reg [BANK_N-1:0] convert_bank_reg;
      reg [BANK_N-1:0] need_data_bank_reg;
      reg [BANK_N-1:0] need_ack_bank_reg;
      reg [BANK_N-1:0] rsp_seen_bank_reg;
      reg [BANK_N-1:0] dat_seen_bank_reg;
      reg [BANK_N-1:0] local_bank_reg;
      reg [BANK_N-1:0] pb_bank_reg;
      reg [BANK_N-1:0] served_bank_reg;
      reg [OW*BANK_N-1:0] op_bank_reg;
      reg [A*BANK_N-1:0] addr_bank_reg;
      reg [PW*BANK_N-1:0] slot_bank_reg;
      reg [RW*BANK_N-1:0] rsp_op_bank_reg;
      reg [W*BANK_N-1:0] next_bank_reg;
      reg [T*BANK_N-1:0] aux_bank_reg;

      always @(posedge bank_clk[bank]) begin
        if (!rst_n) begin
          state_bank_reg <= {BANK_N{ST_IDLE}};
          rsp_pend_bank_reg <= {BANK_N{1'b0}};
          dlv_pend_bank_reg <= {BANK_N{1'b0}};
          has_next_bank_reg <= {BANK_N{1'b0}};
          pin_bank_reg <= {BANK_N{1'b0}};
          pack_pend_bank_reg <= {BANK_N{1'b0}};
        end else begin
          state_bank_reg <= state_next[3*LO+:3*BANK_N];
          rsp_pend_bank_reg <= rsp_pend_next[LO+:BANK_N];
          dlv_pend_bank_reg <= dlv_pend_next[LO+:BANK_N];
          has_next_bank_reg <= has_next_next[LO+:BANK_N];
          pin_bank_reg <= pin_next[LO+:BANK_N];
          pack_pend_bank_reg <= pack_pend_next[LO+:BANK_N];
        end
        convert_bank_reg   <= convert_next[LO+:BANK_N];
        need_data_bank_reg <= need_data_next[LO+:BANK_N];
        need_ack_bank_reg  <= need_ack_next[LO+:BANK_N];
        rsp_seen_bank_reg  <= rsp_seen_next[LO+:BANK_N];
        dat_seen_bank_reg  <= dat_seen_next[LO+:BANK_N];
        local_bank_reg     <= local_next[LO+:BANK_N];
        pb_bank_reg        <= pb_next[LO+:BANK_N];
        served_bank_reg    <= served_next[LO+:BANK_N];
      end

      // Fields written by one event each
      integer e;
      always @(posedge bank_clk[bank]) begin
        for (e = LO; e < LO + BANK_N; e = e + 1) begin
          if (alloc_here[e]) begin
            op_bank_reg[OW*(e-LO)+:OW] <= alloc_op;
            addr_bank_reg[A*(e-LO)+:A] <= alloc_addr;
          end
          if (pend_onehot_reg[e]) begin
            slot_bank_reg[PW*(e-LO)+:PW] <= pend_slot_reg;
            if (pend_local_reg) begin
              rsp_op_bank_reg[RW*(e-LO)+:RW] <= `GLC_MRSP_GRANT_S;
            end
          end
          if (alloc_valid && tail_hit[e]) begin
            next_bank_reg[W*(e-LO)+:W] <= alloc_index;
          end
          if (late_valid_reg && (late_index_reg == e[W-1:0])) begin
            rsp_op_bank_reg[RW*(e-LO)+:RW] <= late_rsp_op_reg;
            if (late_upgrade_reg) begin
              aux_bank_reg[T*(e-LO)+:T] <= late_aux_reg;
            end
          end
          if (grant_valid && (grant_index == e[W-1:0])) begin
            aux_bank_reg[T*(e-LO)+:T] <= grant_aux;
            rsp_op_bank_reg[RW*(e-LO)+:RW] <= grant_shared ? `GLC_MRSP_GRANT_S : `GLC_MRSP_GRANT_M;
          end
          if (push_serve && (push_serve_index == e[W-1:0])) begin
            aux_bank_reg[T*(e-LO)+:T] <= push_tag;
            rsp_op_bank_reg[RW*(e-LO)+:RW] <= `GLC_MRSP_GRANT_S;
          end
        end
      end

      assign state_held[3*LO+:3*BANK_N] = state_bank_reg;
      assign rsp_pend_held[LO+:BANK_N] = rsp_pend_bank_reg;
      assign dlv_pend_held[LO+:BANK_N] = dlv_pend_bank_reg;
      assign has_next[LO+:BANK_N] = has_next_bank_reg;
      assign pin_held[LO+:BANK_N] = pin_bank_reg;
      assign pack_pend[LO+:BANK_N] = pack_pend_bank_reg;
      assign convert_held[LO+:BANK_N] = convert_bank_reg;
      assign need_data[LO+:BANK_N] = need_data_bank_reg;
      assign need_ack[LO+:BANK_N] = need_ack_bank_reg;
      assign rsp_seen[LO+:BANK_N] = rsp_seen_bank_reg;
      assign dat_seen[LO+:BANK_N] = dat_seen_bank_reg;
      assign local_held[LO+:BANK_N] = local_bank_reg;
      assign pb_held[LO+:BANK_N] = pb_bank_reg;
      assign served[LO+:BANK_N] = served_bank_reg;
      assign entry_op[OW*LO+:OW*BANK_N] = op_bank_reg;
      assign entry_addr[A*LO+:A*BANK_N] = addr_bank_reg;
      assign slot_held[PW*LO+:PW*BANK_N] = slot_bank_reg;
      assign entry_rsp_op[RW*LO+:RW*BANK_N] = rsp_op_bank_reg;
      assign entry_next[W*LO+:W*BANK_N] = next_bank_reg;
      assign entry_aux[T*LO+:T*BANK_N] = aux_bank_reg;
    end
  endgenerate

endmodule
