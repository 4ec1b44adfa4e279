// Router input port (one link input or one injection lane)
// Flits wait in a shared 1R1W buffer, chained into one list per VC, with a
// free list through the same chain flops. A flit whose VC queue is empty may
// win allocation in its arrival cycle and then skips the buffer through the
// bypass register. Every cycle the port offers one VC to the outputs, oldest
// packet first by a matrix of arrival order.
`include "glc_defines.vh"

module glc_rtr_in #(
    parameter INJECT = 0,
    parameter LANE   = 0
) (
    input  wire                           clk,
    input  wire                           rst_n,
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
    output wire [        `GLC_PORT_W-1:0] req_port,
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
  reg [     CNT_W-1:0] count_reg       [  0:NVC-1];
  reg [     CNT_W-1:0] count_next      [  0:NVC-1];
  reg [     IDX_W-1:0] head_reg        [  0:NVC-1];
  reg [     IDX_W-1:0] head_next       [  0:NVC-1];
  reg [     IDX_W-1:0] tail_reg        [  0:NVC-1];
  // Slot info of every queue head, copied so that the offer does not read the
  // deep info array
  reg [    INFO_W-1:0] head_info_reg   [  0:NVC-1];
  reg [    INFO_W-1:0] head_info_next  [  0:NVC-1];
  reg [     IDX_W-1:0] tail_next       [  0:NVC-1];
  reg [     IDX_W-1:0] chain_reg       [0:DEPTH-1];
  reg [    INFO_W-1:0] info_reg        [0:DEPTH-1];
  reg [     IDX_W-1:0] free_head_reg;
  reg [     IDX_W-1:0] free_head_next;
  reg [     IDX_W-1:0] free_tail_reg;
  reg [     IDX_W-1:0] free_tail_next;
  reg [     CNT_W-1:0] free_count_reg;
  reg [     CNT_W-1:0] free_count_next;

  // Candidates, one per VC
  reg [       NVC-1:0] queued;
  reg [       NVC-1:0] cand_valid;
  reg [       NVC-1:0] cand_head;
  reg [       NVC-1:0] cand_tail;
  reg [       NVC-1:0] cand_two;
  reg [NVC*PORT_W-1:0] cand_port;
  reg [  NVC*VC_W-1:0] cand_out_vc;
  reg [       NVC-1:0] eligible;
  reg [    INFO_W-1:0] info;
  reg [    PORT_W-1:0] port;
  reg [      VC_W-1:0] out_vc;
  reg [       NVC-1:0] vc_onehot;

  always @(*) begin
    for (v = 0; v < NVC; v = v + 1) begin
      queued[v] = count_reg[v] != {CNT_W{1'b0}};
      cand_valid[v] = queued[v] | (in_valid & (in_vc == v[VC_W-1:0]));
      info = queued[v] ? head_info_reg[v] : in_info;
      port = (INJECT != 0) ? LANE[PORT_W-1:0] : info[PORT_W-1:0];
      cand_head[v] = ~info[INFO_W-1];
      cand_two[v] = v[`GLC_CLASS_W-1:0] == `GLC_CLASS_DAT;
      cand_tail[v] = ~cand_two[v] | info[INFO_W-1];

      // Ejection keeps the arrival VC, a link takes the lookahead set
      if (port == `GLC_PORT_LOCAL) out_vc = v[VC_W-1:0];
      else out_vc = {info[PORT_W], v[`GLC_CLASS_W-1:0]};

      cand_port[v*PORT_W+:PORT_W] = port;
      cand_out_vc[v*VC_W+:VC_W] = out_vc;
      eligible[v] = cand_valid[v] & ~port_stall[port];
      if (cand_head[v]) begin
        eligible[v] = eligible[v] & ~port_held[{port, out_vc}];
        if (cand_two[v]) eligible[v] = eligible[v] & port_fits_two[{port, out_vc}];
        else eligible[v] = eligible[v] & port_fits_one[{port, out_vc}];
      end
    end
  end

  // VC pick
  wire [ NVC-1:0] pick;
  wire [ NVC-1:0] arrive;
  reg  [VC_W-1:0] pick_vc;

  glc_arb_age #(
      .N(NVC)
  ) u_vc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .arrive (arrive),
      .req    (eligible),
      .advance(grant),
      .grant  (pick)
  );

  always @(*) begin
    pick_vc = {VC_W{1'b0}};
    for (v = 0; v < NVC; v = v + 1) begin
      pick_vc = pick_vc | (v[VC_W-1:0] & {VC_W{pick[v]}});
    end
  end

  assign req_valid  = |eligible;
  assign req_port   = cand_port[pick_vc*PORT_W+:PORT_W];
  assign req_out_vc = cand_out_vc[pick_vc*VC_W+:VC_W];
  assign req_head   = cand_head[pick_vc];
  assign req_tail   = cand_tail[pick_vc];
  assign req_two    = cand_two[pick_vc];

  // Departure: from the buffer or straight through the bypass
  wire             bypass;
  wire             unload;
  wire             write;
  wire [IDX_W-1:0] freed_slot;
  wire             in_queued;

  assign bypass     = grant & ~queued[pick_vc];
  assign unload     = grant & queued[pick_vc];
  assign write      = in_valid & ~bypass;
  assign freed_slot = head_reg[pick_vc];
  assign in_queued  = queued[in_vc];

  // Plus and minus one as carry chains on the registered counts, so that the
  // late grant only selects among them
  function [CNT_W-1:0] plus_one;
    input [CNT_W-1:0] value;
    integer b;
    reg carry;
    begin
      carry = 1'b1;
      for (b = 0; b < CNT_W; b = b + 1) begin
        plus_one[b] = value[b] ^ carry;
        carry = carry & value[b];
      end
    end
  endfunction

  function [CNT_W-1:0] minus_one;
    input [CNT_W-1:0] value;
    integer b;
    reg borrow;
    begin
      borrow = 1'b1;
      for (b = 0; b < CNT_W; b = b + 1) begin
        minus_one[b] = value[b] ^ borrow;
        borrow = borrow & ~value[b];
      end
    end
  endfunction

  // Per-VC lists
  reg pop_here;
  reg push_here;
  reg remain_zero;

  always @(*) begin
    for (v = 0; v < NVC; v = v + 1) begin
      pop_here = unload & (pick_vc == v[VC_W-1:0]);
      push_here = write & (in_vc == v[VC_W-1:0]);
      remain_zero = count_reg[v] == {CNT_W{1'b0}} ||
          (count_reg[v] == {{(CNT_W - 1) {1'b0}}, 1'b1} && pop_here);

      if (pop_here && !push_here) count_next[v] = minus_one(count_reg[v]);
      else if (push_here && !pop_here) count_next[v] = plus_one(count_reg[v]);
      else count_next[v] = count_reg[v];

      if (push_here && remain_zero) begin
        head_next[v] = free_head_reg;
        head_info_next[v] = in_info;
      end else if (pop_here) begin
        head_next[v] = chain_reg[head_reg[v]];
        head_info_next[v] = info_reg[chain_reg[head_reg[v]]];
      end else begin
        head_next[v] = head_reg[v];
        head_info_next[v] = head_info_reg[v];
      end
      tail_next[v] = push_here ? free_head_reg : tail_reg[v];
    end
  end

  // Free list
  reg free_empty_after;

  always @(*) begin
    free_empty_after = free_count_reg == {{(CNT_W - 1) {1'b0}}, write};
    if (write && !unload) free_count_next = minus_one(free_count_reg);
    else if (unload && !write) free_count_next = plus_one(free_count_reg);
    else free_count_next = free_count_reg;
    if (unload && free_empty_after) begin
      free_head_next = freed_slot;
      free_tail_next = freed_slot;
    end else begin
      free_head_next = write ? chain_reg[free_head_reg] : free_head_reg;
      free_tail_next = unload ? freed_slot : free_tail_reg;
    end
  end

  // Age order
  // A head that finds no flit of its VC waiting makes that VC the newest,
  // also when it leaves at once through the bypass. Otherwise a VC goes to the
  // back when its tail leaves. Both can happen in one cycle on different VCs,
  // and then the arrival is recorded, so the VC just served keeps its place
  // until its next tail leaves.
  wire in_remain_zero;

  assign in_remain_zero = count_reg[in_vc] == {{(CNT_W - 1) {1'b0}}, unload & (pick_vc == in_vc)};

  always @(*) begin
    vc_onehot = {NVC{1'b0}};
    if (in_valid && in_head && in_remain_zero) vc_onehot[in_vc] = 1'b1;
    else if (grant && req_tail) vc_onehot[pick_vc] = 1'b1;
  end

  assign arrive = vc_onehot;

  // State update
  always @(posedge clk) begin
    if (!rst_n) begin
      for (v = 0; v < NVC; v = v + 1) begin
        count_reg[v] <= {CNT_W{1'b0}};
        head_reg[v] <= {IDX_W{1'b0}};
        head_info_reg[v] <= {INFO_W{1'b0}};
        tail_reg[v] <= {IDX_W{1'b0}};
      end
      free_head_reg  <= {IDX_W{1'b0}};
      free_tail_reg  <= {IDX_W{1'b1}};
      free_count_reg <= DEPTH[CNT_W-1:0];
    end else begin
      for (v = 0; v < NVC; v = v + 1) begin
        count_reg[v] <= count_next[v];
        head_reg[v] <= head_next[v];
        head_info_reg[v] <= head_info_next[v];
        tail_reg[v] <= tail_next[v];
      end
      free_head_reg  <= free_head_next;
      free_tail_reg  <= free_tail_next;
      free_count_reg <= free_count_next;
    end
  end

  // Chain pointers, two writes a cycle to different slots
  // Both writes are made without waiting for the output grant. The pointer of
  // a list's last slot is never read, so a write that turns out unneeded is
  // harmless: an append to a VC whose only flit leaves in the same cycle lands
  // on the slot being freed, which becomes the free tail, and a free append
  // with no departure lands on the free tail itself. Only an empty list has a
  // stale tail, so each write waits for its list to be nonempty.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        chain_reg[k] <= k[IDX_W-1:0] + 1'b1;
      end
    end else begin
      if (in_valid && in_queued) chain_reg[tail_reg[in_vc]] <= free_head_reg;
      if (free_count_reg != {CNT_W{1'b0}}) chain_reg[free_tail_reg] <= freed_slot;
    end
  end

  // Slot info is only read behind a nonzero count, so it has no reset
  always @(posedge clk) begin
    if (write) info_reg[free_head_reg] <= in_info;
  end

  // Flit buffer
  // Every arrival is written to the free-list head and every pick is read, so
  // the RAM pins wait for neither output arbitration. A bypassed flit leaves
  // its copy in a slot that stays free, and a read that loses is ignored.
  wire [`GLC_RFLIT_W-1:0] ram_rdata;

  glc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(`GLC_RFLIT_W)
  ) u_buf (
      .clk  (clk),
      .we   (in_valid),
      .waddr(free_head_reg),
      .wdata(in_flit),
      .re   (req_valid),
      .raddr(freed_slot),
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
