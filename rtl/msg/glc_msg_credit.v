// Injection credit state of one lane
`include "glc_defines.vh"

module glc_msg_credit (
    input wire clk,
    input wire rst_n,
    input wire send_valid,
    input wire [`GLC_CLASS_W-1:0] send_class,
    input wire free_valid,
    input wire [`GLC_VC_W-1:0] free_vc,
    output reg [`GLC_NCLASS-1:0] ok_one,
    output reg [`GLC_NCLASS-1:0] ok_two,
    output wire empty
);

  localparam CNT_W = `GLC_BUF_IDX_W + 2;
  localparam RESERVE = `GLC_VC_RESERVE;
  localparam POOL = `GLC_BUF_FLITS - `GLC_NVC * `GLC_VC_RESERVE;

  // Flits above the per-VC reserve that come out of the shared pool
  function [CNT_W-1:0] excess;
    input [CNT_W-1:0] count;
    begin
      excess = (count > RESERVE) ? count - RESERVE : {CNT_W{1'b0}};
    end
  endfunction

  reg [`GLC_NCLASS*CNT_W-1:0] occ_reg;
  reg [`GLC_NCLASS*CNT_W-1:0] occ_next;
  reg [CNT_W-1:0] shared_reg;
  reg [CNT_W-1:0] shared_next;

  // Start checks for one- and two-flit packets
  integer c;
  reg [CNT_W-1:0] occ;
  always @(*) begin
    for (c = 0; c < `GLC_NCLASS; c = c + 1) begin
      occ = occ_reg[c*CNT_W+:CNT_W];
      ok_one[c] = (occ + 1 <= RESERVE) || (shared_reg + excess(occ + 1) - excess(occ) <= POOL);
      ok_two[c] = (occ + 2 <= RESERVE) || (shared_reg + excess(occ + 2) - excess(occ) <= POOL);
    end
  end

  // Sends and frees
  integer v;
  reg [CNT_W-1:0] count_now;
  reg [CNT_W-1:0] count_next;
  always @(*) begin
    occ_next = occ_reg;
    shared_next = shared_reg;
    for (v = 0; v < `GLC_NCLASS; v = v + 1) begin
      count_now  = occ_reg[v*CNT_W+:CNT_W];
      count_next = count_now;
      if (send_valid && send_class == v[`GLC_CLASS_W-1:0]) count_next = count_next + 1'b1;
      if (free_valid && free_vc == {1'b0, v[`GLC_CLASS_W-1:0]}) count_next = count_next - 1'b1;
      occ_next[v*CNT_W+:CNT_W] = count_next;
      shared_next = shared_next + excess(count_next) - excess(count_now);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      occ_reg <= {`GLC_NCLASS * CNT_W{1'b0}};
      shared_reg <= {CNT_W{1'b0}};
    end else begin
      occ_reg <= occ_next;
      shared_reg <= shared_next;
    end
  end

  assign empty = ~|occ_reg;

endmodule
