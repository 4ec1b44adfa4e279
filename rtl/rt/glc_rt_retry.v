// Retried requests, one list per home socket in the order of their Retry
`include "glc_defines.vh"

module glc_rt_retry (
    input wire clk,
    input wire rst_n,

    input wire                     append_valid,
    input wire [  `GLC_SOCK_W-1:0] append_home,
    input wire [`GLC_RT_IDX_W-1:0] append_index,

    input  wire                     pop_valid,
    input  wire [  `GLC_SOCK_W-1:0] pop_home,
    output wire                     pop_ok,
    output wire [`GLC_RT_IDX_W-1:0] pop_index,

    output wire empty
);

  localparam N = `GLC_RT_ENTRIES;
  localparam W = `GLC_RT_IDX_W;
  localparam H = `GLC_NSOCK;

  reg [W-1:0] link_reg [0:N-1];
  reg [W-1:0] head_reg [0:H-1];
  reg [W-1:0] tail_reg [0:H-1];
  reg [H-1:0] busy_reg;

  assign pop_ok = busy_reg[pop_home];
  assign pop_index = head_reg[pop_home];
  assign empty = !(|busy_reg);

  wire pop_last = head_reg[pop_home] == tail_reg[pop_home];

  // Retry and CreditGrant share one message channel, so one list changes a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {H{1'b0}};
    end else if (append_valid) begin
      busy_reg[append_home] <= 1'b1;
    end else if (pop_valid && pop_ok && pop_last) begin
      busy_reg[pop_home] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (append_valid) begin
      tail_reg[append_home] <= append_index;
      if (busy_reg[append_home]) begin
        link_reg[tail_reg[append_home]] <= append_index;
      end else begin
        head_reg[append_home] <= append_index;
      end
    end else if (pop_valid && pop_ok && !pop_last) begin
      head_reg[pop_home] <= link_reg[head_reg[pop_home]];
    end
  end

endmodule
