// Home tracker picker checks

module glc_ht_pick_sva #(
    parameter N = 256,
    parameter STABLE = 0
) (
    input clk,
    input rst_n,
    input [N-1:0] held_reg,
    input [3:0] held_valid_reg,
    input [3:0] taken_reg,
    input [3:0] dropped_reg,
    input [N-1:0] open,
    input [N-1:0] drop
);

  // A stable picker does not check its winners again, so a winner must still
  // ask until its bank's pick is taken, or until the cycle after its drop
  for (genvar bank = 0; bank < 4; bank++) begin : g_bank
    logic asking;
    always_comb begin
      asking = 1'b0;
      for (int row = 0; row < N / 4; row++) begin
        asking |= held_reg[row*4+bank] && (open[row*4+bank] || drop[row*4+bank]);
      end
    end

    if (STABLE != 0) begin : g_stable
      a_winner_asks :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_valid_reg[bank] && !taken_reg[bank] && !dropped_reg[bank] |-> asking);
    end
  end

endmodule

bind glc_ht_pick glc_ht_pick_sva #(
    .N(N),
    .STABLE(STABLE)
) u_ht_pick_sva (
    .clk(clk),
    .rst_n(rst_n),
    .held_reg(held_reg),
    .held_valid_reg(held_valid_reg),
    .taken_reg(taken_reg),
    .dropped_reg(dropped_reg),
    .open(open),
    .drop(drop)
);
