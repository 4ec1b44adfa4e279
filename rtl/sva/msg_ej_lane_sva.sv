// Ejection queue checks

`include "glc_defines.vh"

module glc_msg_ej_lane_sva (
    input clk,
    input rst_n,
    input in_valid,
    input [`GLC_RFLIT_W-1:0] in_flit,
    input [`GLC_NVC*$clog2(`GLC_EJ_DAT_DEPTH+1)-1:0] count
);

  localparam CNT_W = $clog2(`GLC_EJ_DAT_DEPTH + 1);
  localparam integer DAT = {30'd0, `GLC_CLASS_DAT};

  wire [`GLC_HDR_W-1:0] header = in_flit[`GLC_FL_HDR];
  wire [`GLC_VC_W-1:0] vc = header[`GLC_H_VC];
  wire is_dat = header[`GLC_H_CLASS] == `GLC_CLASS_DAT;
  wire pos = header[`GLC_H_POS];
  wire [CNT_W-1:0] depth = is_dat ? `GLC_EJ_DAT_DEPTH : `GLC_EJ_DEPTH;

  // The router starts a packet only when it fits
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> count[vc*CNT_W+:CNT_W] < depth);

  a_control_single :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !is_dat |-> !pos);

  // Per DAT VC, flits alternate first and second with equal headers
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_set
      wire hit = in_valid && vc == {s[0], `GLC_CLASS_DAT};
      reg open_reg;
      reg [`GLC_HDR_W-1:0] first_reg;

      always @(posedge clk) begin
        if (!rst_n) open_reg <= 1'b0;
        else if (hit) open_reg <= !pos;
        if (hit && !pos) first_reg <= header;
      end

      a_order :
      assert property (@(posedge clk) disable iff (!rst_n) hit |-> pos == open_reg);

      a_same :
      assert property (@(posedge clk) disable iff (!rst_n)
          hit && pos |-> (header & ~(64'd1 << 12)) == first_reg);

      a_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          count[(s*`GLC_NCLASS+DAT)*CNT_W+:CNT_W] <= `GLC_EJ_DAT_DEPTH);
    end
  endgenerate

endmodule

bind glc_msg_ej_lane glc_msg_ej_lane_sva u_msg_ej_lane_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_flit(in_flit),
    .count(count)
);
