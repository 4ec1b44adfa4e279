// Ejection buffer of one lane.
// Every VC has its own queue in flops, GLC_EJ_DEPTH flits for the control
// classes and GLC_EJ_DAT_DEPTH for DAT. The two DAT queues also keep the
// payloads and offer a message only once both flits of the head packet are
// in. Freed flits are counted per VC and returned to the router one a cycle,
// round-robin, because a cycle can free several.
`include "glc_defines.vh"

module glc_msg_ej_lane #(
    parameter MSG_W = `GLC_SOCK_W + `GLC_OP_W + `GLC_TAG_W + `GLC_LADDR_W + `GLC_FLAGS_W
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [`GLC_RFLIT_W-1:0] in_flit,
    input wire [`GLC_NVC-1:0] pop,
    output wire [`GLC_NVC-1:0] head_valid,
    output wire [`GLC_NVC*MSG_W-1:0] head_msg,
    output wire [2*`GLC_LINE_W-1:0] head_data,
    output wire free_valid,
    output wire [`GLC_VC_W-1:0] free_vc,
    output wire empty
);

  localparam CNT_W = $clog2(`GLC_EJ_DAT_DEPTH + 1);
  localparam PEND_W = CNT_W + 1;
  localparam integer DAT = {30'd0, `GLC_CLASS_DAT};

  wire [`GLC_HDR_W-1:0] in_header = in_flit[`GLC_FL_HDR];
  wire [`GLC_VC_W-1:0] in_vc = in_header[`GLC_H_VC];
  wire [MSG_W:0] in_meta = {
    in_header[`GLC_H_POS],
    in_header[`GLC_H_FLAGS],
    in_header[`GLC_H_ADDR],
    in_header[`GLC_H_TAG],
    in_header[`GLC_H_OP],
    in_header[`GLC_H_SRC]
  };

  wire [`GLC_NVC*CNT_W-1:0] count;
  wire [`GLC_NVC*PEND_W-1:0] pend;
  wire [`GLC_NVC-1:0] free_grant;
  reg free_valid_reg;
  reg [`GLC_VC_W-1:0] free_vc_reg;

  genvar vc;
  generate
    for (vc = 0; vc < `GLC_NVC; vc = vc + 1) begin : g_vc
      localparam IS_DAT = (vc % `GLC_NCLASS) == DAT;
      localparam DEPTH = IS_DAT ? `GLC_EJ_DAT_DEPTH : `GLC_EJ_DEPTH;
      localparam PTR_W = $clog2(DEPTH);
      localparam [CNT_W-1:0] PACKET = IS_DAT ? 2 : 1;

      reg [MSG_W:0] meta_reg[0:DEPTH-1];
      reg [PTR_W-1:0] wr_ptr_reg;
      reg [PTR_W-1:0] rd_ptr_reg;
      reg [CNT_W-1:0] count_reg;
      reg [PEND_W-1:0] pend_reg;
      wire write = in_valid && in_vc == vc;
      wire take = pop[vc] && head_valid[vc];

      // Queue pointers
      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          count_reg  <= {CNT_W{1'b0}};
          pend_reg   <= {PEND_W{1'b0}};
        end else begin
          if (write) wr_ptr_reg <= wr_ptr_reg + 1'b1;
          if (take) rd_ptr_reg <= rd_ptr_reg + PACKET[PTR_W-1:0];
          count_reg <= count_reg + {{CNT_W - 1{1'b0}}, write} - (take ? PACKET : {CNT_W{1'b0}});
          pend_reg <= pend_reg + (take ? {{PEND_W - CNT_W{1'b0}}, PACKET} : {PEND_W{1'b0}}) -
              {{PEND_W - 1{1'b0}}, free_grant[vc]};
        end
      end

      always @(posedge clk) begin
        if (write) meta_reg[wr_ptr_reg] <= in_meta;
      end

      assign head_valid[vc] = count_reg >= PACKET;
      assign head_msg[vc*MSG_W+:MSG_W] = meta_reg[rd_ptr_reg][MSG_W-1:0];
      assign count[vc*CNT_W+:CNT_W] = count_reg;
      assign pend[vc*PEND_W+:PEND_W] = pend_reg;

      // Payloads of the DAT queues
      if (IS_DAT) begin : g_data
        reg [`GLC_PAYLOAD_W-1:0] payload_reg[0:DEPTH-1];
        wire [PTR_W-1:0] second_ptr = rd_ptr_reg + 1'b1;

        always @(posedge clk) begin
          if (write) payload_reg[wr_ptr_reg] <= in_flit[`GLC_FL_PAYLOAD];
        end

        assign head_data[(vc/`GLC_NCLASS)*`GLC_LINE_W+:`GLC_LINE_W] = {
          payload_reg[second_ptr], payload_reg[rd_ptr_reg]
        };
      end
    end
  endgenerate

  // Free return
  wire [`GLC_NVC-1:0] pend_any;
  genvar p;
  generate
    for (p = 0; p < `GLC_NVC; p = p + 1) begin : g_pend
      assign pend_any[p] = |pend[p*PEND_W+:PEND_W];
    end
  endgenerate

  glc_arb_rr #(
      .N(`GLC_NVC)
  ) u_free_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pend_any),
      .advance(|pend_any),
      .grant(free_grant)
  );

  integer g;
  reg [`GLC_VC_W-1:0] free_vc_next;
  always @(*) begin
    free_vc_next = {`GLC_VC_W{1'b0}};
    for (g = 0; g < `GLC_NVC; g = g + 1) begin
      if (free_grant[g]) free_vc_next = g[`GLC_VC_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
      free_vc_reg <= {`GLC_VC_W{1'b0}};
    end else begin
      free_valid_reg <= |pend_any;
      free_vc_reg <= free_vc_next;
    end
  end

  assign free_valid = free_valid_reg;
  assign free_vc = free_vc_reg;
  assign empty = ~|count && ~|pend && !free_valid_reg;

endmodule
