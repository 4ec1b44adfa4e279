// One outbound data lane: the RT's and the HT's input stages, the choice of
// the next line, and a two-entry skid toward the socket. A line's two beats
// go out back to back from one source. Both skid entries and the line still
// open on the lane are given out, so that the line compares of the other
// channels can cover every beat that the lane has taken.
`include "glc_defines.vh"

module glc_sp_lane (
    input wire clk,
    input wire rst_n,

    input  wire                        rt_valid,
    output wire                        rt_ready,
    input  wire [`GLC_MDAT_KIND_W-1:0] rt_kind,
    input  wire [      `GLC_TAG_W-1:0] rt_tag,
    input  wire                        rt_beat,
    input  wire [     `GLC_BEAT_W-1:0] rt_data,
    input  wire [    `GLC_LADDR_W-1:0] rt_addr,

    input  wire                        ht_valid,
    output wire                        ht_ready,
    input  wire [`GLC_MDAT_KIND_W-1:0] ht_kind,
    input  wire [      `GLC_TAG_W-1:0] ht_tag,
    input  wire                        ht_beat,
    input  wire [     `GLC_BEAT_W-1:0] ht_data,
    input  wire [    `GLC_LADDR_W-1:0] ht_addr,

    // Staged heads and the RT's second entry, for the compares outside
    output wire                        rt_head_valid,
    output wire [`GLC_MDAT_KIND_W-1:0] rt_head_kind,
    output wire [      `GLC_TAG_W-1:0] rt_head_tag,
    output wire [    `GLC_LADDR_W-1:0] rt_head_addr,
    output wire                        rt_spare_valid,
    output wire [    `GLC_LADDR_W-1:0] rt_spare_addr,
    output wire                        ht_head_valid,
    output wire [`GLC_MDAT_KIND_W-1:0] ht_head_kind,
    output wire [      `GLC_TAG_W-1:0] ht_head_tag,
    output wire [    `GLC_LADDR_W-1:0] ht_head_addr,

    // A new line from a source waits while this is high
    input wire rt_hold,
    input wire ht_hold,
    input wire run,

    // Lines the lane has taken and the socket has not
    output wire [                   1:0] out_valid,
    output wire [                   1:0] out_from_ht,
    output wire [2*`GLC_MDAT_KIND_W-1:0] out_kind,
    output wire [      2*`GLC_TAG_W-1:0] out_tag,
    output wire [    2*`GLC_LADDR_W-1:0] out_addr,
    output wire                          open_valid,
    output wire                          open_from_ht,
    output wire [  `GLC_MDAT_KIND_W-1:0] open_kind,
    output wire [        `GLC_TAG_W-1:0] open_tag,
    output wire [      `GLC_LADDR_W-1:0] open_addr,

    output wire                        m_valid,
    input  wire                        m_ready,
    output wire [`GLC_MDAT_KIND_W-1:0] m_kind,
    output wire [      `GLC_TAG_W-1:0] m_tag,
    output wire                        m_beat,
    output wire [     `GLC_BEAT_W-1:0] m_data,
    output wire                        m_from_ht,

    output wire idle
);

  localparam A = `GLC_LADDR_W;
  localparam T = `GLC_TAG_W;
  localparam KW = `GLC_MDAT_KIND_W;
  localparam BW = `GLC_BEAT_W;
  localparam IN_W = KW + T + 1 + BW + A;
  localparam OUT_W = 1 + IN_W;

  // Input stages
  wire rt_take;
  wire ht_take;
  wire rt_head_beat;
  wire [BW-1:0] rt_head_data;
  wire ht_head_beat;
  wire [BW-1:0] ht_head_data;
  wire [IN_W-1:0] rt_spare;

  glc_sp_stage #(
      .WIDTH(IN_W)
  ) u_rt_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rt_valid),
      .in_ready(rt_ready),
      .in_data({rt_kind, rt_tag, rt_beat, rt_data, rt_addr}),
      .out_valid(rt_head_valid),
      .out_ready(rt_take),
      .out_data({rt_head_kind, rt_head_tag, rt_head_beat, rt_head_data, rt_head_addr}),
      .spare_valid(rt_spare_valid),
      .spare_data(rt_spare)
  );

  glc_sp_stage #(
      .WIDTH(IN_W)
  ) u_ht_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ht_valid),
      .in_ready(ht_ready),
      .in_data({ht_kind, ht_tag, ht_beat, ht_data, ht_addr}),
      .out_valid(ht_head_valid),
      .out_ready(ht_take),
      .out_data({ht_head_kind, ht_head_tag, ht_head_beat, ht_head_data, ht_head_addr}),
      .spare_valid(),
      .spare_data()
  );

  assign rt_spare_addr = rt_spare[A-1:0];

  // Line choice
  // The second beat of a line follows its first without a check
  reg open_reg;
  reg open_from_ht_reg;
  reg [KW-1:0] open_kind_reg;
  reg [T-1:0] open_tag_reg;
  reg [A-1:0] open_addr_reg;

  wire skid_ready;
  wire [1:0] start_ok = {ht_head_valid && !ht_hold, rt_head_valid && !rt_hold};
  wire [1:0] start_grant;
  wire cont_ok = open_from_ht_reg ? ht_head_valid : rt_head_valid;
  wire load = run && skid_ready && (open_reg ? cont_ok : (|start_grant));
  wire sel_ht = open_reg ? open_from_ht_reg : start_grant[1];

  glc_arb_rr #(
      .N(2)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(start_ok & {2{!open_reg}}),
      .advance(load && !open_reg),
      .grant(start_grant)
  );

  assign rt_take = load && !sel_ht;
  assign ht_take = load && sel_ht;

  wire [KW-1:0] sel_kind = sel_ht ? ht_head_kind : rt_head_kind;
  wire [T-1:0] sel_tag = sel_ht ? ht_head_tag : rt_head_tag;
  wire sel_beat = sel_ht ? ht_head_beat : rt_head_beat;
  wire [BW-1:0] sel_data = sel_ht ? ht_head_data : rt_head_data;
  wire [A-1:0] sel_addr = sel_ht ? ht_head_addr : rt_head_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (load) begin
      open_reg <= !sel_beat;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      open_from_ht_reg <= sel_ht;
      open_kind_reg <= sel_kind;
      open_tag_reg <= sel_tag;
      open_addr_reg <= sel_addr;
    end
  end

  // Skid toward the socket
  wire head_valid;
  wire [OUT_W-1:0] head;
  wire spare_valid;
  wire [OUT_W-1:0] spare;

  glc_sp_stage #(
      .WIDTH(OUT_W)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(load),
      .in_ready(skid_ready),
      .in_data({sel_ht, sel_kind, sel_tag, sel_beat, sel_data, sel_addr}),
      .out_valid(head_valid),
      .out_ready(m_ready),
      .out_data(head),
      .spare_valid(spare_valid),
      .spare_data(spare)
  );

  assign {m_from_ht, m_kind, m_tag, m_beat, m_data} = head[OUT_W-1:A];
  assign m_valid = head_valid;

  assign out_valid = {spare_valid, head_valid};
  assign out_from_ht = {spare[OUT_W-1], head[OUT_W-1]};
  assign out_kind = {spare[OUT_W-2-:KW], head[OUT_W-2-:KW]};
  assign out_tag = {spare[OUT_W-2-KW-:T], head[OUT_W-2-KW-:T]};
  assign out_addr = {spare[A-1:0], head[A-1:0]};
  assign open_valid = open_reg;
  assign open_from_ht = open_from_ht_reg;
  assign open_kind = open_kind_reg;
  assign open_tag = open_tag_reg;
  assign open_addr = open_addr_reg;

  // A stage fills its head first, so an empty head means an empty stage
  assign idle = !rt_head_valid && !ht_head_valid && !head_valid && !open_reg;

endmodule
