`include "glc_defines.vh"

// Power manager, quiesce part. Quiesce stops new socket requests and
// consults at the socket port, and reports quiesced once every unit that
// can hold traffic is idle. Clock gating and the standby policy are not
// built yet.
module glc_pm (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cfg_quiesce,
    input  wire                  sp_idle,
    input  wire                  rt_idle,
    input  wire                  ht_idle,
    input  wire                  msg_idle,
    input  wire                  rtr_idle,
    input  wire [`GLC_NLINK-1:0] link_idle,
    output wire                  pm_quiesce,
    output wire                  pm_quiesced
);

  reg quiesce_reg;
  reg quiesced_reg;

  wire all_idle = sp_idle && rt_idle && ht_idle && msg_idle && rtr_idle && (&link_idle);

  // Idle is sampled one cycle after the request reaches the socket port, so
  // a request accepted in the same cycle is already counted as busy
  always @(posedge clk) begin
    if (!rst_n) begin
      quiesce_reg  <= 1'b0;
      quiesced_reg <= 1'b0;
    end else begin
      quiesce_reg  <= cfg_quiesce;
      quiesced_reg <= quiesce_reg && cfg_quiesce && all_idle;
    end
  end

  assign pm_quiesce  = quiesce_reg;
  assign pm_quiesced = quiesced_reg;

endmodule
