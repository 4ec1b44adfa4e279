// Two-entry output register with a registered ready. The ready says that an
// entry is free at the start of the cycle, so a message loaded now always
// finds a place, and the receiver's ready only moves the entries. The entry
// behind the head is given out for the line compares of the sender.
module glc_rt_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire             spare_valid,
    output wire [WIDTH-1:0] spare_data
);

  reg head_valid_reg;
  reg [WIDTH-1:0] head_data_reg;
  reg spare_valid_reg;
  reg [WIDTH-1:0] spare_data_reg;
  reg ready_reg;

  wire in_fire = in_valid && ready_reg;
  wire head_free = !head_valid_reg || out_ready;
  wire spare_next = head_free ? (spare_valid_reg && in_fire) : (spare_valid_reg || in_fire);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
      ready_reg       <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_reg <= spare_valid_reg || in_fire;
      end
      spare_valid_reg <= spare_next;
      ready_reg       <= !spare_next;
    end
  end

  always @(posedge clk) begin
    if (head_free) begin
      head_data_reg <= spare_valid_reg ? spare_data_reg : in_data;
    end
    // An empty spare takes the input in every cycle, so that the data's
    // enable does not wait for the sender's valid
    if (!spare_valid_reg) begin
      spare_data_reg <= in_data;
    end
  end

  assign in_ready = ready_reg;
  assign out_valid = head_valid_reg;
  assign out_data = head_data_reg;
  assign spare_valid = spare_valid_reg;
  assign spare_data = spare_data_reg;

endmodule
