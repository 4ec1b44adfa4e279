// Injection credit checks

`include "glc_defines.vh"

module glc_msg_credit_sva (
    input clk,
    input rst_n,
    input free_valid,
    input [`GLC_VC_W-1:0] free_vc,
    input [`GLC_NCLASS*(`GLC_BUF_IDX_W+2)-1:0] occ_reg,
    input [`GLC_BUF_IDX_W+1:0] shared_reg
);

  localparam CNT_W = `GLC_BUF_IDX_W + 2;
  localparam POOL = `GLC_BUF_FLITS - `GLC_NVC * `GLC_VC_RESERVE;

  wire [CNT_W+1:0] total = {2'b00, occ_reg[0*CNT_W+:CNT_W]} + {2'b00, occ_reg[1*CNT_W+:CNT_W]} +
      {2'b00, occ_reg[2*CNT_W+:CNT_W]} + {2'b00, occ_reg[3*CNT_W+:CNT_W]};

  // Injection uses route set 0 only
  a_free_set0 :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !free_vc[`GLC_VC_W-1]);

  a_free_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> occ_reg[free_vc[`GLC_CLASS_W-1:0]*CNT_W+:CNT_W] != 0);

  a_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) total <= `GLC_BUF_FLITS);

  a_pool :
  assert property (@(posedge clk) disable iff (!rst_n) shared_reg <= POOL);

endmodule

bind glc_msg_credit glc_msg_credit_sva u_msg_credit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .free_valid(free_valid),
    .free_vc(free_vc),
    .occ_reg(occ_reg),
    .shared_reg(shared_reg)
);
