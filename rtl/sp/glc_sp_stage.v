// Two-entry input register with a registered ready, both entries visible
// The entry behind the head is given out too,
// so that line compares can cover every message the stage has taken.
module glc_sp_stage #(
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

  reg              head_valid_reg;
  reg              head_valid_next;
  reg  [WIDTH-1:0] head_data_reg;
  reg  [WIDTH-1:0] head_data_next;
  reg              spare_valid_reg;
  reg              spare_valid_next;
  reg  [WIDTH-1:0] spare_data_reg;
  reg  [WIDTH-1:0] spare_data_next;
  reg              ready_reg;

  wire             in_fire;
  wire             out_fire;

  assign in_fire  = in_valid && ready_reg;
  assign out_fire = head_valid_reg && out_ready;

  always @(*) begin
    head_valid_next  = head_valid_reg;
    head_data_next   = head_data_reg;
    spare_valid_next = spare_valid_reg;
    spare_data_next  = spare_data_reg;

    if (!head_valid_reg || out_fire) begin
      if (spare_valid_reg) begin
        head_valid_next  = 1'b1;
        head_data_next   = spare_data_reg;
        spare_valid_next = in_fire;
        spare_data_next  = in_data;
      end else begin
        head_valid_next = in_fire;
        head_data_next  = in_data;
      end
    end else if (in_fire) begin
      spare_valid_next = 1'b1;
      spare_data_next  = in_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
      ready_reg       <= 1'b0;
    end else begin
      head_valid_reg  <= head_valid_next;
      spare_valid_reg <= spare_valid_next;
      ready_reg       <= !spare_valid_next;
    end
  end

  always @(posedge clk) begin
    head_data_reg  <= head_data_next;
    spare_data_reg <= spare_data_next;
  end

  assign in_ready    = ready_reg;
  assign out_valid   = head_valid_reg;
  assign out_data    = head_data_reg;
  assign spare_valid = spare_valid_reg;
  assign spare_data  = spare_data_reg;

endmodule
