// Tracker entry age tick.
// A tick comes every (cfg_trk_timeout / 4) + 1 cycles in which the tracker
// holds an entry, and an entry is old at its fifth tick. The count holds
// while no entry is busy, so the tick moves only on edges that the unit's
// gate delivers with test_mode low as well.
module glc_trk_tick (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        busy,
    input  wire [23:0] cfg_trk_timeout,
    output wire        tick
);

  reg [23:0] count_reg;
  reg tick_reg;

  wire enabled = cfg_trk_timeout != 24'd0;
  wire count_end = count_reg >= {2'b00, cfg_trk_timeout[23:2]};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 24'd0;
      tick_reg  <= 1'b0;
    end else begin
      if (busy) begin
        if (!enabled || count_end) count_reg <= 24'd0;
        else count_reg <= count_reg + 24'd1;
      end
      tick_reg <= busy && enabled && count_end;
    end
  end

  assign tick = tick_reg;

endmodule
