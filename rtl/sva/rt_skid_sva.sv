// Two-entry register checks

module glc_rt_skid_sva #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst_n,
    input             in_valid,
    input             in_ready,
    input [WIDTH-1:0] in_data,
    input             out_valid,
    input             out_ready,
    input [WIDTH-1:0] out_data,
    input             spare_valid
);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Messages taken and not yet passed on, in order
  reg [1:0] count;
  reg [WIDTH-1:0] model[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + push - pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      model[0] <= model[1];
    end
    if (push) begin
      if (count == 2'd0 || (count == 2'd1 && pop)) begin
        model[0] <= in_data;
      end else begin
        model[1] <= in_data;
      end
    end
  end

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == out_valid + spare_valid);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model[0]);

  // The spare entry only fills behind a held head
  a_spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid);

  // The ready is the register of a free spare entry and never waits for the
  // receiver, so a message taken always finds a place
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> in_ready == !spare_valid);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind glc_rt_skid glc_rt_skid_sva #(
    .WIDTH(WIDTH)
) u_rt_skid_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .spare_valid(spare_valid_reg)
);
