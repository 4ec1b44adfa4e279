// Router input port (one link input or one injection lane)
// Flits wait in a shared 1R1W buffer, chained into one list per VC, with a
// free list through the same chain flops. A flit whose VC queue is empty may
// win allocation in its arrival cycle and then skips the buffer through the
// bypass register. Every cycle the port offers one VC to the outputs, oldest
// packet first by a matrix of arrival order. An arrival that finds its queue
// empty is always the newest packet, so it is offered only when no queued VC
// can go, and the age pick sees registers alone. A departure leaves its list
// one cycle after the grant, and until then the offer looks past it to the
// next slot, so the grant only reaches a few flops.
`include "glc_defines.vh"

module glc_rtr_in #(
    parameter INJECT = 0,
    parameter LANE   = 0
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           test_mode,
    // arriving flit
    input  wire                           in_valid,
    input  wire [       `GLC_RFLIT_W-1:0] in_flit,
    // output state, ports 0 to 2 are the links and port 3 the own ejection lane
    input  wire [         `GLC_NPORT-1:0] port_stall,
    input  wire [`GLC_NPORT*`GLC_NVC-1:0] port_held,
    input  wire [`GLC_NPORT*`GLC_NVC-1:0] port_fits_one,
    input  wire [`GLC_NPORT*`GLC_NVC-1:0] port_fits_two,
    // request to the output arbiters
    output wire                           req_valid,
    output wire [         `GLC_NPORT-1:0] req_to,
    output wire [          `GLC_VC_W-1:0] req_out_vc,
    output wire                           req_head,
    output wire                           req_tail,
    output wire                           req_two,
    input  wire                           grant,
    // switch traversal data, the cycle after a grant
    output wire [       `GLC_RFLIT_W-1:0] st_flit,
    // credit back to the sender
    output wire                           free_valid,
    output wire [          `GLC_VC_W-1:0] free_vc,
    output wire                           empty
);

  localparam DEPTH = `GLC_BUF_FLITS;
  localparam IDX_W = `GLC_BUF_IDX_W;
  localparam CNT_W = `GLC_BUF_IDX_W + 1;
  localparam NVC = `GLC_NVC;
  localparam VC_W = `GLC_VC_W;
  localparam PORT_W = `GLC_PORT_W;
  // slot info: {pos, la_set, la_port}
  localparam INFO_W = 2 + `GLC_PORT_W;

  integer                  v;
  integer                  k;

  // Arriving flit fields
  wire    [`GLC_HDR_W-1:0] in_hdr;
  wire    [      VC_W-1:0] in_vc;
  wire    [    INFO_W-1:0] in_info;
  wire                     in_head;

  assign in_hdr  = in_flit[`GLC_FL_HDR];
  assign in_vc   = in_hdr[`GLC_H_VC];
  assign in_info = {in_hdr[`GLC_H_POS], in_hdr[`GLC_H_LA_SET], in_hdr[`GLC_H_LA_PORT]};
  assign in_head = ~in_hdr[`GLC_H_POS];

  // Queue state
  reg [ CNT_W-1:0] count_reg       [  0:NVC-1];
  reg [ CNT_W-1:0] count_next      [  0:NVC-1];
  reg [ IDX_W-1:0] head_reg        [  0:NVC-1];
  reg [ IDX_W-1:0] head_next       [  0:NVC-1];
  reg [ IDX_W-1:0] second_reg      [  0:NVC-1];
  reg [ IDX_W-1:0] second_next     [  0:NVC-1];
  reg [ IDX_W-1:0] tail_reg        [  0:NVC-1];
  reg [ IDX_W-1:0] tail_next       [  0:NVC-1];
  // Slot info of the first two flits of every queue, copied so that neither
  // the offer nor a departure reads the deep arrays after the grant
  reg [INFO_W-1:0] head_info_reg   [  0:NVC-1];
  reg [INFO_W-1:0] head_info_next  [  0:NVC-1];
  reg [INFO_W-1:0] second_info_reg [  0:NVC-1];
  reg [INFO_W-1:0] second_info_next[  0:NVC-1];
  // chain_reg[k] is the slot after k, and link_info_reg[k] holds its info
  reg [ IDX_W-1:0] chain_reg       [0:DEPTH-1];
  reg [INFO_W-1:0] link_info_reg   [0:DEPTH-1];
  reg [ IDX_W-1:0] free_head_reg;
  reg [ IDX_W-1:0] free_head_next;
  reg [ IDX_W-1:0] free_tail_reg;
  reg [ IDX_W-1:0] free_tail_next;
  reg [ CNT_W-1:0] free_count_reg;
  reg [ CNT_W-1:0] free_count_next;

  // Departure granted in the last cycle, taken off its list in this one
  reg [   NVC-1:0] pop_reg;
  reg [ IDX_W-1:0] pop_slot_reg;

  // Queues as the offer sees them, without that departure
  reg [   NVC-1:0] queued;
  reg [   NVC-1:0] single;
  reg [ IDX_W-1:0] front           [  0:NVC-1];
  reg [INFO_W-1:0] front_info      [  0:NVC-1];

  always @(*) begin
    for (v = 0; v < NVC; v = v + 1) begin
      if (pop_reg[v]) begin
        queued[v] = count_reg[v] > {{(CNT_W - 1) {1'b0}}, 1'b1};
        single[v] = count_reg[v] == {{(CNT_W - 2) {1'b0}}, 2'd2};
        front[v] = second_reg[v];
        front_info[v] = second_info_reg[v];
      end else begin
        queued[v] = count_reg[v] != {CNT_W{1'b0}};
        single[v] = count_reg[v] == {{(CNT_W - 1) {1'b0}}, 1'b1};
        front[v] = head_reg[v];
        front_info[v] = head_info_reg[v];
      end
    end
  end

  // Queued candidates, one per VC, from registers only
  reg [       NVC-1:0] cand_head;
  reg [       NVC-1:0] cand_tail;
  reg [       NVC-1:0] cand_two;
  reg [NVC*PORT_W-1:0] cand_port;
  reg [  NVC*VC_W-1:0] cand_out_vc;
  reg [       NVC-1:0] eligible;
  reg [    INFO_W-1:0] info;
  reg [    PORT_W-1:0] port;
  reg [      VC_W-1:0] out_vc;

  always @(*) begin
    for (v = 0; v < NVC; v = v + 1) begin
      info = front_info[v];
      port = (INJECT != 0) ? LANE[PORT_W-1:0] : info[PORT_W-1:0];
      cand_head[v] = ~info[INFO_W-1];
      cand_two[v] = v[`GLC_CLASS_W-1:0] == `GLC_CLASS_DAT;
      cand_tail[v] = ~cand_two[v] | info[INFO_W-1];

      // Ejection keeps the arrival VC, a link takes the lookahead set
      if (port == `GLC_PORT_LOCAL) out_vc = v[VC_W-1:0];
      else out_vc = {info[PORT_W], v[`GLC_CLASS_W-1:0]};

      cand_port[v*PORT_W+:PORT_W] = port;
      cand_out_vc[v*VC_W+:VC_W] = out_vc;
      eligible[v] = queued[v] & ~port_stall[port];
      if (cand_head[v]) begin
        eligible[v] = eligible[v] & ~port_held[{port, out_vc}];
        if (cand_two[v]) eligible[v] = eligible[v] & port_fits_two[{port, out_vc}];
        else eligible[v] = eligible[v] & port_fits_one[{port, out_vc}];
      end
    end
  end

  // Arrival candidate, when its VC has nothing queued
  reg               arrive_ok;
  reg  [PORT_W-1:0] arrive_port;
  reg  [  VC_W-1:0] arrive_out_vc;
  wire              arrive_two = in_vc[`GLC_CLASS_W-1:0] == `GLC_CLASS_DAT;
  wire              arrive_tail = ~arrive_two | ~in_head;

  always @(*) begin
    arrive_port = (INJECT != 0) ? LANE[PORT_W-1:0] : in_info[PORT_W-1:0];
    if (arrive_port == `GLC_PORT_LOCAL) arrive_out_vc = in_vc;
    else arrive_out_vc = {in_info[PORT_W], in_vc[`GLC_CLASS_W-1:0]};
    arrive_ok = in_valid & ~queued[in_vc] & ~port_stall[arrive_port];
    if (in_head) begin
      arrive_ok = arrive_ok & ~port_held[{arrive_port, arrive_out_vc}];
      if (arrive_two) arrive_ok = arrive_ok & port_fits_two[{arrive_port, arrive_out_vc}];
      else arrive_ok = arrive_ok & port_fits_one[{arrive_port, arrive_out_vc}];
    end
  end

  // VC pick, queued packets first
  // Every queued VC got its age mark when its head found the queue empty,
  // and at most one VC is marked a cycle, so the queued VCs are always in a
  // strict order and the oldest is the grant without a round-robin stage.
  // The pick is one-hot, and the request fields are taken from it by AND-OR
  // instead of through an encoded index.
  wire [ NVC-1:0] queued_pick;
  reg  [ NVC-1:0] arrive_held;
  reg  [ NVC-1:0] arrive_served;
  reg  [VC_W-1:0] queued_vc;
  wire            any_queued = |eligible;
  wire [ NVC-1:0] pick;
  wire [VC_W-1:0] pick_vc;

  glc_rtr_age #(
      .N          (NVC),
      .ROUND_ROBIN(0)
  ) u_vc_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .arrive        (arrive_held),
      .arrive_advance(arrive_served),
      .req           (eligible),
      .advance       (grant),
      .grant         (queued_pick)
  );

  reg [`GLC_NPORT-1:0] queued_to;
  reg [      VC_W-1:0] queued_out_vc;
  reg                  queued_head;
  reg                  queued_tail;
  reg                  queued_two;
  reg [     IDX_W-1:0] front_slot;

  always @(*) begin
    queued_vc = {VC_W{1'b0}};
    queued_to = {`GLC_NPORT{1'b0}};
    queued_out_vc = {VC_W{1'b0}};
    queued_head = 1'b0;
    queued_tail = 1'b0;
    queued_two = 1'b0;
    front_slot = {IDX_W{1'b0}};
    for (v = 0; v < NVC; v = v + 1) begin
      queued_vc = queued_vc | (v[VC_W-1:0] & {VC_W{queued_pick[v]}});
      queued_to = queued_to | ({`GLC_NPORT{queued_pick[v]}} &
          ({{(`GLC_NPORT - 1) {1'b0}}, 1'b1} << cand_port[v*PORT_W+:PORT_W]));
      queued_out_vc = queued_out_vc | ({VC_W{queued_pick[v]}} & cand_out_vc[v*VC_W+:VC_W]);
      queued_head = queued_head | (queued_pick[v] & cand_head[v]);
      queued_tail = queued_tail | (queued_pick[v] & cand_tail[v]);
      queued_two = queued_two | (queued_pick[v] & cand_two[v]);
      front_slot = front_slot | ({IDX_W{queued_pick[v]}} & front[v]);
    end
  end

  wire [`GLC_NPORT-1:0] arrive_to = {{(`GLC_NPORT - 1) {1'b0}}, arrive_ok} << arrive_port;

  assign pick = any_queued ? queued_pick : ({{(NVC - 1) {1'b0}}, arrive_ok} << in_vc);
  assign pick_vc = any_queued ? queued_vc : in_vc;

  assign req_valid = any_queued | arrive_ok;
  assign req_to = any_queued ? queued_to : arrive_to;
  assign req_out_vc = any_queued ? queued_out_vc : arrive_out_vc;
  assign req_head = any_queued ? queued_head : in_head;
  assign req_tail = any_queued ? queued_tail : arrive_tail;
  assign req_two = any_queued ? queued_two : arrive_two;

  // Departure: from the buffer or straight through the bypass
  // Every arrival is written to a slot and joins its list, also when it leaves
  // at once through the bypass, and it is then removed like any departure. The
  // slot released in a cycle is handed to the arrival when the free list is
  // empty, because its credit has already gone back to the sender.
  wire             bypass;
  wire             free_none;
  wire [IDX_W-1:0] slot;
  wire [IDX_W-1:0] freed_slot;
  wire             in_queued;

  assign bypass     = grant & ~any_queued;
  assign free_none  = free_count_reg == {CNT_W{1'b0}};
  assign slot       = free_none ? pop_slot_reg : free_head_reg;
  assign freed_slot = any_queued ? front_slot : slot;
  assign in_queued  = queued[in_vc];

  // Per-VC lists
  reg pop_here;
  reg push_here;

  always @(*) begin
    for (v = 0; v < NVC; v = v + 1) begin
      pop_here  = pop_reg[v];
      push_here = in_valid & (in_vc == v[VC_W-1:0]);

      if (pop_here && !push_here) count_next[v] = count_reg[v] - 1'b1;
      else if (push_here && !pop_here) count_next[v] = count_reg[v] + 1'b1;
      else count_next[v] = count_reg[v];

      if (push_here && !queued[v]) begin
        head_next[v] = slot;
        head_info_next[v] = in_info;
      end else if (pop_here) begin
        head_next[v] = second_reg[v];
        head_info_next[v] = second_info_reg[v];
      end else begin
        head_next[v] = head_reg[v];
        head_info_next[v] = head_info_reg[v];
      end

      if (push_here && single[v]) begin
        second_next[v] = slot;
        second_info_next[v] = in_info;
      end else if (pop_here) begin
        second_next[v] = chain_reg[second_reg[v]];
        second_info_next[v] = link_info_reg[second_reg[v]];
      end else begin
        second_next[v] = second_reg[v];
        second_info_next[v] = second_info_reg[v];
      end

      tail_next[v] = push_here ? slot : tail_reg[v];
    end
  end

  // Free list, one slot released and one taken a cycle
  wire release_slot;

  assign release_slot = |pop_reg;

  always @(*) begin
    if (in_valid && !release_slot) free_count_next = free_count_reg - 1'b1;
    else if (release_slot && !in_valid) free_count_next = free_count_reg + 1'b1;
    else free_count_next = free_count_reg;

    if (in_valid) begin
      if (free_count_reg <= {{(CNT_W - 1) {1'b0}}, 1'b1}) free_head_next = pop_slot_reg;
      else free_head_next = chain_reg[free_head_reg];
    end else if (free_none) begin
      free_head_next = pop_slot_reg;
    end else begin
      free_head_next = free_head_reg;
    end
    free_tail_next = release_slot ? pop_slot_reg : free_tail_reg;
  end

  // Age order
  // A head that finds no flit of its VC waiting makes that VC the newest,
  // also when it leaves at once through the bypass. Otherwise a VC goes to the
  // back when its tail leaves. Both can happen in one cycle on different VCs,
  // and then the arrival is recorded, so the VC just served keeps its place
  // until its next tail leaves. The marks with and without a grant are formed
  // apart, and the grant only chooses between them in the arbiter.
  reg in_remain_zero;

  always @(*) begin
    if (queued_pick[in_vc]) in_remain_zero = single[in_vc];
    else in_remain_zero = ~in_queued;

    arrive_held = {NVC{1'b0}};
    if (in_valid && in_head && !in_queued) arrive_held[in_vc] = 1'b1;

    arrive_served = {NVC{1'b0}};
    if (in_valid && in_head && in_remain_zero) arrive_served[in_vc] = 1'b1;
    else if (req_tail) arrive_served = pick;
  end

  // State update
  always @(posedge clk) begin
    if (!rst_n) begin
      for (v = 0; v < NVC; v = v + 1) begin
        count_reg[v] <= {CNT_W{1'b0}};
        head_reg[v] <= {IDX_W{1'b0}};
        second_reg[v] <= {IDX_W{1'b0}};
        tail_reg[v] <= {IDX_W{1'b0}};
        head_info_reg[v] <= {INFO_W{1'b0}};
        second_info_reg[v] <= {INFO_W{1'b0}};
      end
      free_head_reg  <= {IDX_W{1'b0}};
      free_tail_reg  <= {IDX_W{1'b1}};
      free_count_reg <= DEPTH[CNT_W-1:0];
      pop_reg        <= {NVC{1'b0}};
      pop_slot_reg   <= {IDX_W{1'b0}};
    end else begin
      for (v = 0; v < NVC; v = v + 1) begin
        count_reg[v] <= count_next[v];
        head_reg[v] <= head_next[v];
        second_reg[v] <= second_next[v];
        tail_reg[v] <= tail_next[v];
        head_info_reg[v] <= head_info_next[v];
        second_info_reg[v] <= second_info_next[v];
      end
      free_head_reg  <= free_head_next;
      free_tail_reg  <= free_tail_next;
      free_count_reg <= free_count_next;
      pop_reg        <= grant ? pick : {NVC{1'b0}};
      pop_slot_reg   <= freed_slot;
    end
  end

  // Chain pointers, two writes a cycle to different slots
  // An arrival links behind the tail of its list when a flit stays queued
  // there, and the released slot links behind the free tail. A slot taken from
  // a free list of one keeps a stale pointer, which is harmless because the
  // last slot of a list is never followed.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        chain_reg[k] <= k[IDX_W-1:0] + 1'b1;
      end
    end else begin
      if (in_valid && in_queued) chain_reg[tail_reg[in_vc]] <= slot;
      if (release_slot && !free_none) chain_reg[free_tail_reg] <= pop_slot_reg;
    end
  end

  // Link info is only read behind a count of three or more, so it has no reset
  always @(posedge clk) begin
    if (in_valid && in_queued) link_info_reg[tail_reg[in_vc]] <= in_info;
  end

  // Flit buffer
  // The offered slot is read whenever there is an offer, so the read enable
  // waits for no grant. A read that loses or comes with a bypass is ignored.
  // Its clock runs only while a flit is written or the buffer offers one
  wire [`GLC_RFLIT_W-1:0] ram_rdata;
  wire buf_clk_en = in_valid || req_valid;
  wire buf_clk;

  glc_clock_gate u_buf_gate (
      .clk    (clk),
      .en     (buf_clk_en),
      .test_en(test_mode),
      .gclk   (buf_clk)
  );

  glc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(`GLC_RFLIT_W)
  ) u_buf (
      .clk  (buf_clk),
      .we   (in_valid),
      .waddr(slot),
      .wdata(in_flit),
      .re   (any_queued),
      .raddr(front_slot),
      .rdata(ram_rdata)
  );

  // Bypass register and credit strobe
  reg                    bypass_reg;
  reg [`GLC_RFLIT_W-1:0] bypass_flit_reg;
  reg                    free_valid_reg;
  reg [        VC_W-1:0] free_vc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_reg     <= 1'b0;
      free_valid_reg <= 1'b0;
      free_vc_reg    <= {VC_W{1'b0}};
    end else begin
      bypass_reg     <= bypass;
      free_valid_reg <= grant;
      free_vc_reg    <= pick_vc;
    end
  end

  // Loaded every cycle to keep the arrival strobe off the flit flops
  always @(posedge clk) begin
    bypass_flit_reg <= in_flit;
  end

  assign st_flit    = bypass_reg ? bypass_flit_reg : ram_rdata;
  assign free_valid = free_valid_reg;
  assign free_vc    = free_vc_reg;
  assign empty      = free_count_reg == DEPTH[CNT_W-1:0];

endmodule
