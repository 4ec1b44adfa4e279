// Netlist of one instance from unknown state through reset, idle and APB accesses
`timescale 1ns / 1ps

`include "glc_defines.vh"

module glc_gate_reset_tb;

  localparam NL = `GLC_NLINK;
  localparam RESET_CYCLES = 16;
  localparam SHORT_RESET_CYCLES = 1;
  localparam IDLE_CYCLES = 600;
  localparam TAIL_CYCLES = 200;
  localparam APB_TIMEOUT = 16;

  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_STBY_IDLE = 12'h02C;
  localparam [11:0] REG_UNMAPPED = 12'hFFC;

  // Clock and straps
  reg                            clk = 1'b0;
  reg                            rst_n = 1'b0;
  reg                            test_mode = 1'b0;
  reg  [      `GLC_SOCK_W-1:0]   strap_socket_id = 3'd1;
  reg  [       `GLC_DIM_W-1:0]   strap_dim = 2'd1;
  reg                            strap_half = 1'b0;

  // Socket inputs
  reg                            s_req_valid = 1'b0;
  reg  [   `GLC_SREQ_OP_W-1:0]   s_req_op;
  reg  [     `GLC_LADDR_W-1:0]   s_req_addr;
  reg  [       `GLC_TAG_W-1:0]   s_req_tag;
  reg                            s_snp_valid = 1'b0;
  reg                            s_snp_op;
  reg  [     `GLC_LADDR_W-1:0]   s_snp_addr;
  reg  [       `GLC_TAG_W-1:0]   s_snp_tag;
  reg                            s_rsp_valid = 1'b0;
  reg  [   `GLC_SRSP_OP_W-1:0]   s_rsp_op;
  reg  [       `GLC_TAG_W-1:0]   s_rsp_tag;
  reg                            s_dat0_valid = 1'b0;
  reg  [ `GLC_SDAT_KIND_W-1:0]   s_dat0_kind;
  reg  [       `GLC_TAG_W-1:0]   s_dat0_tag;
  reg                            s_dat0_beat;
  reg  [      `GLC_BEAT_W-1:0]   s_dat0_data;
  reg                            s_dat1_valid = 1'b0;
  reg  [ `GLC_SDAT_KIND_W-1:0]   s_dat1_kind;
  reg  [       `GLC_TAG_W-1:0]   s_dat1_tag;
  reg                            s_dat1_beat;
  reg  [      `GLC_BEAT_W-1:0]   s_dat1_data;
  reg                            m_req_ready = 1'b1;
  reg                            m_snp_ready = 1'b1;
  reg                            m_rsp_ready = 1'b1;
  reg                            m_dat0_ready = 1'b1;
  reg                            m_dat1_ready = 1'b1;

  // Socket outputs
  wire                           s_req_ready;
  wire                           s_snp_ready;
  wire                           s_rsp_ready;
  wire                           s_dat0_ready;
  wire                           s_dat1_ready;
  wire                           m_req_valid;
  wire [   `GLC_MREQ_OP_W-1:0]   m_req_op;
  wire [     `GLC_LADDR_W-1:0]   m_req_addr;
  wire [       `GLC_TAG_W-1:0]   m_req_tag;
  wire                           m_snp_valid;
  wire                           m_snp_op;
  wire [     `GLC_LADDR_W-1:0]   m_snp_addr;
  wire [       `GLC_TAG_W-1:0]   m_snp_tag;
  wire                           m_rsp_valid;
  wire [   `GLC_MRSP_OP_W-1:0]   m_rsp_op;
  wire [       `GLC_TAG_W-1:0]   m_rsp_tag;
  wire                           m_dat0_valid;
  wire [ `GLC_MDAT_KIND_W-1:0]   m_dat0_kind;
  wire [       `GLC_TAG_W-1:0]   m_dat0_tag;
  wire                           m_dat0_beat;
  wire [      `GLC_BEAT_W-1:0]   m_dat0_data;
  wire                           m_dat1_valid;
  wire [ `GLC_MDAT_KIND_W-1:0]   m_dat1_kind;
  wire [       `GLC_TAG_W-1:0]   m_dat1_tag;
  wire                           m_dat1_beat;
  wire [      `GLC_BEAT_W-1:0]   m_dat1_data;

  // PHY
  wire [               NL-1:0]   phy_tx_valid;
  wire [NL*`GLC_FLIT_W-1:0]      phy_tx_flit;
  reg  [               NL-1:0]   phy_rx_valid = {NL{1'b0}};
  reg  [NL*`GLC_FLIT_W-1:0]      phy_rx_flit;
  wire [               NL-1:0]   phy_sleep;
  reg  [               NL-1:0]   phy_awake = {NL{1'b1}};
  wire [               NL-1:0]   phy_wake_out;
  reg  [               NL-1:0]   phy_wake_in = {NL{1'b0}};

  // APB
  reg                            s_apb_psel = 1'b0;
  reg                            s_apb_penable = 1'b0;
  reg                            s_apb_pwrite = 1'b0;
  reg  [  `GLC_APB_ADDR_W-1:0]   s_apb_paddr = {`GLC_APB_ADDR_W{1'b0}};
  reg  [  `GLC_APB_DATA_W-1:0]   s_apb_pwdata = {`GLC_APB_DATA_W{1'b0}};
  reg  [                  3:0]   s_apb_pstrb = 4'hF;
  reg  [                  2:0]   s_apb_pprot = 3'd0;
  wire [  `GLC_APB_DATA_W-1:0]   s_apb_prdata;
  wire                           s_apb_pready;
  wire                           s_apb_pslverr;
  wire                           irq;

  // The ports are joined by name, so a port that this version of the
  // instance lacks (test_mode before it was added) is simply left out
  glc_top dut (.*);

  // 360 MHz
  always #1.389 clk = ~clk;

  // Control outputs
  wire [5*2+3*NL+3-1:0] control = {
    s_req_ready,
    s_snp_ready,
    s_rsp_ready,
    s_dat0_ready,
    s_dat1_ready,
    m_req_valid,
    m_snp_valid,
    m_rsp_valid,
    m_dat0_valid,
    m_dat1_valid,
    phy_tx_valid,
    phy_sleep,
    phy_wake_out,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  integer errors = 0;
  integer checked = 0;
  integer cycle = 0;
  integer reported = 0;

  task automatic report_control(input [8*24-1:0] phase);
    if (reported < 8) begin
      $display("%s, cycle %0d: control outputs %b", phase, cycle, control);
      $display("  s ready %b%b%b%b%b, m valid %b%b%b%b%b, phy tx %b sleep %b wake %b, pready %b pslverr %b irq %b",
               s_req_ready, s_snp_ready, s_rsp_ready, s_dat0_ready, s_dat1_ready, m_req_valid,
               m_snp_valid, m_rsp_valid, m_dat0_valid, m_dat1_valid, phy_tx_valid, phy_sleep,
               phy_wake_out, s_apb_pready, s_apb_pslverr, irq);
    end
    reported = reported + 1;
  endtask

  task automatic judge(input in_reset_check);
    checked = checked + 1;
    if (^control === 1'bx) begin
      errors = errors + 1;
      report_control(in_reset_check ? "unknown in reset" : "unknown after reset");
    end else if (in_reset_check && control != 0) begin
      errors = errors + 1;
      report_control("high in reset");
    end
  endtask

  // One cycle: the outputs are judged just before the inputs change at the
  // falling edge, so every path from the last rising edge has settled
  task automatic step(input in_reset_check);
    @(negedge clk);
    cycle = cycle + 1;
    judge(in_reset_check);
  endtask

  // The first cycle of a reset has seen no edge with rst_n low, so its
  // outputs are judged 1 ns after rst_n falls and before the next rising edge
  task automatic enter_reset;
    rst_n = 1'b0;
    #1;
    judge(1'b1);
  endtask

  // Random known values on the payload inputs, so only the state is unknown
  task automatic scramble_payloads;
    integer w;
    s_req_op = $urandom;
    s_req_addr = {$urandom, $urandom};
    s_req_tag = $urandom;
    s_snp_op = $urandom;
    s_snp_addr = {$urandom, $urandom};
    s_snp_tag = $urandom;
    s_rsp_op = $urandom;
    s_rsp_tag = $urandom;
    s_dat0_kind = $urandom;
    s_dat0_tag = $urandom;
    s_dat0_beat = $urandom;
    s_dat1_kind = $urandom;
    s_dat1_tag = $urandom;
    s_dat1_beat = $urandom;
    for (w = 0; w < `GLC_BEAT_W / 32; w = w + 1) begin
      s_dat0_data[w*32+:32] = $urandom;
      s_dat1_data[w*32+:32] = $urandom;
    end
    for (w = 0; w < NL * `GLC_FLIT_W / 32; w = w + 1) phy_rx_flit[w*32+:32] = $urandom;
  endtask

  // APB transfer with the checks above on every cycle
  task automatic apb(input write, input [11:0] addr, input [31:0] wdata, output [31:0] rdata,
                     output slverr);
    integer wait_cycles;
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    s_apb_pstrb = 4'hF;
    step(1'b0);
    s_apb_penable = 1'b1;

    // PREADY and the response are sampled 1 ns before the rising edge, once
    // the access inputs of this cycle have settled through the gates
    #1;
    wait_cycles = 0;
    while (s_apb_pready !== 1'b1 && wait_cycles < APB_TIMEOUT) begin
      step(1'b0);
      #1;
      wait_cycles = wait_cycles + 1;
    end
    if (s_apb_pready !== 1'b1) begin
      $error("APB %s of 0x%03x: no PREADY in %0d cycles", write ? "write" : "read", addr, APB_TIMEOUT);
      errors = errors + 1;
    end
    rdata = s_apb_prdata;
    slverr = s_apb_pslverr;
    step(1'b0);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  // One s_req, held until it is taken. The ready is sampled 1 ns before
  // the rising edge, as PREADY is.
  task automatic socket_request(input [`GLC_SREQ_OP_W-1:0] op, input [`GLC_LADDR_W-1:0] addr,
                                input [`GLC_TAG_W-1:0] tag);
    integer wait_cycles;
    reg taken;
    s_req_valid = 1'b1;
    s_req_op = op;
    s_req_addr = addr;
    s_req_tag = tag;
    taken = 1'b0;
    wait_cycles = 0;
    while (!taken && wait_cycles < APB_TIMEOUT) begin
      #1;
      taken = s_req_ready === 1'b1;
      step(1'b0);
      wait_cycles = wait_cycles + 1;
    end
    s_req_valid = 1'b0;
    if (!taken) begin
      $error("s_req of 0x%09x: not taken in %0d cycles", addr, APB_TIMEOUT);
      errors = errors + 1;
    end
  endtask

  reg [31:0] data;
  reg        slverr;
  integer    n;

  initial begin
    scramble_payloads();

    // Reset at the ports from time 0: straps stable, rst_n low, nothing
    // offered. Every state element is still unknown in the first cycle.
    enter_reset();
    for (n = 0; n < RESET_CYCLES; n = n + 1) step(1'b1);
    rst_n = 1'b1;

    // Idle after reset
    for (n = 0; n < IDLE_CYCLES; n = n + 1) begin
      scramble_payloads();
      step(1'b0);
    end

    // Register accesses
    apb(1'b0, REG_ID, 32'd0, data, slverr);
    if (slverr !== 1'b0 || ^data === 1'bx) begin
      $error("ID read: PSLVERR %b, data %h", slverr, data);
      errors = errors + 1;
    end
    apb(1'b1, REG_STBY_IDLE, 32'h0000_1234, data, slverr);
    if (slverr !== 1'b0) begin
      $error("STBY_IDLE write: PSLVERR %b", slverr);
      errors = errors + 1;
    end
    apb(1'b0, REG_STBY_IDLE, 32'd0, data, slverr);
    if (slverr !== 1'b0 || data !== 32'h0000_1234) begin
      $error("STBY_IDLE read: PSLVERR %b, data %h, expected 00001234", slverr, data);
      errors = errors + 1;
    end
    apb(1'b0, REG_UNMAPPED, 32'd0, data, slverr);
    if (slverr !== 1'b1) begin
      $error("read of unmapped offset 0x%03x: PSLVERR %b, expected 1", REG_UNMAPPED, slverr);
      errors = errors + 1;
    end

    for (n = 0; n < TAIL_CYCLES; n = n + 1) step(1'b0);

    // A one-cycle reset that falls between two edges, with irq raised by a
    // request for the other half (odd line-address parity, code 1)
    socket_request(`GLC_SREQ_RD_SHARED, 34'h0_0000_0001, 8'd3);
    for (n = 0; n < 8; n = n + 1) step(1'b0);
    if (irq !== 1'b1) begin
      $error("no irq after a request for the other half");
      errors = errors + 1;
    end
    enter_reset();
    for (n = 0; n < SHORT_RESET_CYCLES; n = n + 1) step(1'b1);
    rst_n = 1'b1;
    for (n = 0; n < IDLE_CYCLES; n = n + 1) begin
      scramble_payloads();
      step(1'b0);
    end
    apb(1'b0, REG_ID, 32'd0, data, slverr);
    if (slverr !== 1'b0 || ^data === 1'bx) begin
      $error("ID read after the short reset: PSLVERR %b, data %h", slverr, data);
      errors = errors + 1;
    end
    for (n = 0; n < TAIL_CYCLES; n = n + 1) step(1'b0);

    if (errors) $error("gate reset: %0d errors in %0d cycles", errors, checked);
    else
      $display("gate reset: every control output known for %0d cycles (%0d and %0d in reset)", checked,
               RESET_CYCLES, SHORT_RESET_CYCLES);
    $finish;
  end

endmodule
