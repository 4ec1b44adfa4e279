// Push buffer of the requester tracker: 64 pushed lines with their tags in
// flops and their data in a single-port RAM. The tags are compared in
// parallel against the request in the allocation stage and against the
// snoop being matched. A PushData that the tracker keeps takes the slot of
// its own line, else a free slot, else a read one, else any slot that no
// entry is still reading, and its PushAck waits in a small queue.
`include "glc_defines.vh"

module glc_rt_push (
    input wire clk,
    input wire rst_n,
    input wire test_mode,

    input  wire [ `GLC_LADDR_W-1:0] req_addr,
    output wire                     req_hit,
    output wire [`GLC_PB_IDX_W-1:0] req_slot,

    input wire hit_read,
    input wire hit_take,
    input wire hit_kill,
    input wire hit_drop,

    input  wire [`GLC_LADDR_W-1:0] snp_addr,
    output wire                    snp_hit,
    output wire                    snp_used,
    input  wire                    snp_kill,

    input wire                    push_check,
    input wire                    push_valid,
    input wire [`GLC_LADDR_W-1:0] push_addr,
    input wire [  `GLC_TAG_W-1:0] push_tag,
    input wire [ `GLC_LINE_W-1:0] push_data,
    input wire                    push_line_busy,
    input wire                    push_serve_ok,

    output wire push_serve,
    output wire push_room,

    output wire                    pack_valid,
    input  wire                    pack_ready,
    output wire [ `GLC_SOCK_W-1:0] pack_dest,
    output wire [  `GLC_TAG_W-1:0] pack_tag,
    output wire [`GLC_LADDR_W-1:0] pack_addr,
    output wire                    pack_kept,

    input wire                     release0_valid,
    input wire [`GLC_PB_IDX_W-1:0] release0_slot,
    input wire                     release1_valid,
    input wire [`GLC_PB_IDX_W-1:0] release1_slot,

    input  wire                     rd_valid,
    input  wire [`GLC_PB_IDX_W-1:0] rd_slot,
    output wire [  `GLC_LINE_W-1:0] rd_data,
    output wire                     busy,

    output wire ev_push_used,
    output wire ev_push_unread,

    output wire idle
);

  localparam P = `GLC_PUSHBUF_LINES;
  localparam PW = `GLC_PB_IDX_W;
  localparam A = `GLC_LADDR_W;
  localparam T = `GLC_TAG_W;
  localparam HW = `GLC_SOCK_W;
  localparam LW = `GLC_LINE_W;
  localparam QW = HW + T + A + 1;

  reg [A-1:0] addr_reg[0:P-1];
  reg [P-1:0] valid_reg;
  reg [P-1:0] used_reg;
  reg [P-1:0] pin_reg;

  // A request's pin, drop and read of its hit depend on its line compares,
  // so they wait a cycle in these registers and are laid over the slot flags.
  // The matching slots and the three events are kept apart, so that the
  // compares and the event decision each reach only registers of their own.
  reg [P-1:0] match_reg;
  reg pin_pend_reg;
  reg used_pend_reg;
  reg drop_pend_reg;
  wire [P-1:0] pin_pend = match_reg & {P{pin_pend_reg}};
  wire [P-1:0] used_pend = match_reg & {P{used_pend_reg}};
  wire [P-1:0] drop_pend = match_reg & {P{drop_pend_reg}};
  wire [P-1:0] pin_now = pin_reg | pin_pend;
  wire [P-1:0] valid_now = valid_reg & ~drop_pend;
  wire [P-1:0] used_now = used_reg | used_pend;

  // Flat view of the tags for the bound checker
  wire [P*A-1:0] addr_flat;
  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_flat
      assign addr_flat[g*A+:A] = addr_reg[g];
    end
  endgenerate

  // Lowest set bit of a slot vector, one-hot
  function [P-1:0] lowest;
    input [P-1:0] vec;
    reg [P-1:0] above;
    integer step;
    begin
      above = vec;
      for (step = 1; step < P; step = step * 2) begin
        above = above | (above << step);
      end
      lowest = vec & ~(above << 1);
    end
  endfunction

  // One-hot vector to its index
  function [PW-1:0] onehot_slot;
    input [P-1:0] vec;
    integer s;
    begin
      onehot_slot = {PW{1'b0}};
      for (s = 0; s < P; s = s + 1) begin
        if (vec[s]) begin
          onehot_slot = onehot_slot | s[PW-1:0];
        end
      end
    end
  endfunction

  // Tag compares
  reg [P-1:0] req_match;
  reg [P-1:0] snp_match;
  reg [P-1:0] push_match;
  integer i;
  always @(*) begin
    for (i = 0; i < P; i = i + 1) begin
      req_match[i]  = valid_now[i] && (addr_reg[i] == req_addr);
      snp_match[i]  = valid_now[i] && (addr_reg[i] == snp_addr);
      push_match[i] = valid_now[i] && (addr_reg[i] == push_addr);
    end
  end

  wire [PW-1:0] req_index = onehot_slot(req_match);
  wire [PW-1:0] snp_index = onehot_slot(snp_match);

  assign req_hit  = |req_match;
  assign req_slot = req_index;
  wire req_used = |(req_match & used_now);
  assign snp_hit  = |snp_match;
  assign snp_used = |(snp_match & used_now);

  // Slot for a kept push, one-hot, chosen in the compare cycle
  wire [P-1:0] free_slots = ~valid_now & ~pin_now;
  wire [P-1:0] read_slots = valid_now & used_now & ~pin_now;
  wire [P-1:0] any_slots = valid_now & ~pin_now;
  wire [P-1:0] victim_pick = (|push_match) ? push_match : (|free_slots) ? lowest(
      free_slots
  ) : (|read_slots) ? lowest(
      read_slots
  ) : lowest(
      any_slots
  );

  reg [P-1:0] victim_vec_reg;
  reg room_reg;

  always @(posedge clk) begin
    if (push_check) begin
      victim_vec_reg <= victim_pick;
      room_reg <= (|push_match) || (|any_slots) || (|free_slots);
    end
  end

  wire [P-1:0] victim_vec = victim_vec_reg;
  wire room = room_reg;
  wire [PW-1:0] victim = onehot_slot(victim_vec);

  wire pack_room;
  wire serve = push_valid && push_serve_ok;
  wire keep = push_valid && !push_serve_ok && !push_line_busy && room;
  wire drop = push_valid && !push_serve_ok && !keep;

  assign push_serve = serve;
  assign busy = push_valid;

  // Slot updates
  wire snp_go = snp_kill && (|snp_match);

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_pend_reg  <= 1'b0;
      drop_pend_reg <= 1'b0;
      used_pend_reg <= 1'b0;
    end else begin
      pin_pend_reg  <= hit_read || hit_take;
      drop_pend_reg <= hit_drop;
      used_pend_reg <= hit_read;
    end
  end

  always @(posedge clk) begin
    match_reg <= req_match;
  end

  // A pin laid over the flags takes effect ahead of a release in its cycle,
  // as it would have in the cycle of its request
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {P{1'b0}};
      pin_reg   <= {P{1'b0}};
    end else begin
      for (i = 0; i < P; i = i + 1) begin
        if (pin_pend[i]) begin
          pin_reg[i] <= 1'b1;
        end
        if (release0_valid && (release0_slot == i[PW-1:0])) begin
          pin_reg[i] <= 1'b0;
        end
        if (release1_valid && (release1_slot == i[PW-1:0])) begin
          pin_reg[i] <= 1'b0;
        end
        if (drop_pend[i]) begin
          valid_reg[i] <= 1'b0;
        end
        if (snp_go && snp_match[i]) begin
          valid_reg[i] <= 1'b0;
        end
        if (keep && victim_vec[i]) begin
          valid_reg[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < P; i = i + 1) begin
      if (used_pend[i]) begin
        used_reg[i] <= 1'b1;
      end
      if (keep && victim_vec[i]) begin
        addr_reg[i] <= push_addr;
        used_reg[i] <= 1'b0;
      end
    end
  end

  // Line data
  // The buffer's RAM is clocked only in a cycle that writes or reads it
  wire data_clk_en = keep || rd_valid;
  wire data_clk;

  glc_clock_gate u_data_gate (
      .clk    (clk),
      .en     (data_clk_en),
      .test_en(test_mode),
      .gclk   (data_clk)
  );

  glc_ram_1rw #(
      .DEPTH(P),
      .WIDTH(LW)
  ) u_data (
      .clk(data_clk),
      .ce(data_clk_en),
      .we(keep),
      .addr(keep ? victim : rd_slot),
      .wdata(push_data),
      .rdata(rd_data)
  );

  // PushAck queue. Two places are kept free at intake, one for the push
  // being decided and one for the push being registered.
  wire [$clog2(5)-1:0] pack_count;
  wire [QW-1:0] pack_out;

  glc_fifo #(
      .DEPTH(4),
      .WIDTH(QW)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid((keep || drop) && pack_room),
      .in_ready(pack_room),
      .in_data({push_addr[`GLC_HOME_MSB:`GLC_HOME_LSB], push_tag, push_addr, keep}),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_data(pack_out),
      .count(pack_count)
  );

  assign push_room = pack_count <= 3'd2;
  assign pack_dest = pack_out[QW-1-:HW];
  assign pack_tag  = pack_out[A+1+:T];
  assign pack_addr = pack_out[1+:A];
  assign pack_kept = pack_out[0];

  // Events, queued so that two in one cycle are both counted
  wire victim_unread = keep && |(victim_vec & valid_now & ~used_now & ~(snp_match &{P{snp_go}}));
  wire snp_unread = snp_go && !(|(snp_match & used_now));
  wire hit_unread = hit_kill && req_hit && !req_used && !(snp_go && (snp_index == req_index));
  wire hit_first = (hit_read || hit_take) && req_hit && !req_used;

  // A first read waits a cycle in a flag before its add, because the
  // request's compares already take most of the cycle
  reg  hit_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_first_reg <= 1'b0;
    end else begin
      hit_first_reg <= hit_first;
    end
  end

  // The unread events wait a cycle in flags before the add, because the
  // victim choice already takes most of the cycle
  reg [2:0] unread_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unread_event_reg <= 3'b000;
    end else begin
      unread_event_reg <= {victim_unread || drop, snp_unread, hit_unread};
    end
  end

  wire [1:0] unread_add = {1'b0, unread_event_reg[2]} + {1'b0, unread_event_reg[1]} +
      {1'b0, unread_event_reg[0]};
  wire [1:0] used_add = {1'b0, hit_first_reg} + {1'b0, serve};

  reg [3:0] unread_owed_reg;
  reg [3:0] used_owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unread_owed_reg <= 4'd0;
      used_owed_reg   <= 4'd0;
    end else begin
      unread_owed_reg <= unread_owed_reg + {2'b00, unread_add} - {3'b000, |unread_owed_reg};
      used_owed_reg   <= used_owed_reg + {2'b00, used_add} - {3'b000, |used_owed_reg};
    end
  end

  assign ev_push_used = |used_owed_reg;
  assign ev_push_unread = |unread_owed_reg;

  assign idle = !pack_valid && !push_valid && !hit_first_reg && !(|unread_event_reg) && !(|unread_owed_reg) &&
      !(|used_owed_reg);

endmodule
