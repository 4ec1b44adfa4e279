`include "glc_defines.vh"

// Receive half of the link layer. The CRC is checked as the PHY flit enters
// the receive register, and in the next cycle the registered result and the
// sequence number decide what goes to the router. A good in-order payload
// flit goes to the router, every later flit of a gap is dropped, and one
// replay request is asked for per gap. Acks, credits and commands are taken
// from every good flit once the partner has been heard after reset, so stale
// flits still in the PHY are ignored.
module glc_link_rx (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    link_clear,
    input  wire                    phy_rx_valid,
    input  wire [ `GLC_FLIT_W-1:0] phy_rx_flit,
    output wire                    link_rtr_valid,
    output wire [`GLC_RFLIT_W-1:0] link_rtr_flit,
    output wire                    link_rtr_crd_valid,
    output wire [   `GLC_VC_W-1:0] link_rtr_crd_vc,
    output wire [  `GLC_CRD_W-1:0] link_rtr_crd_num,
    output wire                    rx_good,
    output wire                    rx_present,
    output wire                    rx_idle,
    output wire [             7:0] rx_exchange,
    output wire [  `GLC_CMD_W-1:0] rx_cmd,
    output wire [  `GLC_SEQ_W-1:0] rx_ack,
    output wire                    rx_crc_err,
    output wire                    rx_gap,
    output wire [  `GLC_SEQ_W-1:0] rx_ack_out
);

  localparam SEQ_W = `GLC_SEQ_W;
  localparam CRD_W = `GLC_CRD_W;

  reg                        rx_valid_reg;
  reg  [`GLC_CRC_DATA_W-1:0] rx_flit_reg;
  reg                        crc_ok_reg;
  reg                        synced_reg;
  reg                        synced_next;
  reg  [          SEQ_W-1:0] expected_reg;
  reg  [          SEQ_W-1:0] expected_next;
  reg                        gap_reg;
  reg                        gap_next;
  reg  [ `GLC_NVC*CRD_W-1:0] crd_seen_reg;
  reg  [ `GLC_NVC*CRD_W-1:0] crd_seen_next;
  reg                        crd_valid_reg;
  reg                        crd_valid_next;
  reg  [      `GLC_VC_W-1:0] crd_vc_reg;
  reg  [      `GLC_VC_W-1:0] crd_vc_next;
  reg  [          CRD_W-1:0] crd_num_reg;
  reg  [          CRD_W-1:0] crd_num_next;

  wire [     `GLC_CRC_W-1:0] crc_calc;
  wire [    `GLC_CTRL_W-1:0] ctrl = rx_flit_reg[`GLC_FL_CTRL];
  wire [                1:0] kind = ctrl[`GLC_C_KIND];
  wire [     `GLC_CMD_W-1:0] cmd = ctrl[`GLC_C_CMD];
  wire [          SEQ_W-1:0] seq = ctrl[`GLC_C_SEQ];
  wire [      `GLC_VC_W-1:0] crd_vc = ctrl[`GLC_C_CRD_VC];
  wire [          CRD_W-1:0] crd_cnt = ctrl[`GLC_C_CRD_CNT];

  // CRC check ahead of the receive register
  // The check uses part of the PHY input's port budget, so the router sees
  // a registered CRC result instead of the CRC tree in its allocation path.
  glc_crc32 u_crc (
      .data(phy_rx_flit[`GLC_FL_CRC_DATA]),
      .crc (crc_calc)
  );

  wire crc_ok = (crc_calc == phy_rx_flit[`GLC_FL_CRC]);
  wire sync_cmd = (cmd == `GLC_CMD_INIT) || (cmd == `GLC_CMD_INIT_ACK);
  wire good = rx_valid_reg && crc_ok_reg && (synced_reg || sync_cmd);

  // Sequence check
  // An offset of 1 to 127 is ahead of the expected flit. Everything else is
  // a duplicate from a replay, including an offset of exactly 128, which the
  // replay timer recovers if it was a real gap.
  wire [SEQ_W-1:0] seq_offset = seq - expected_reg;
  wire is_payload = (kind == `GLC_KIND_PAYLOAD);
  wire in_order = good && is_payload && (seq_offset == {SEQ_W{1'b0}});
  wire ahead = (seq_offset != {SEQ_W{1'b0}}) && !seq_offset[SEQ_W-1];
  wire gap_seen = good && ahead;

  assign link_rtr_valid = in_order;
  assign link_rtr_flit = rx_flit_reg[`GLC_RFLIT_W-1:0];
  assign rx_good = good;
  assign rx_cmd = cmd;
  assign rx_ack = ctrl[`GLC_C_ACK];
  assign rx_present = rx_valid_reg;
  assign rx_idle = good && !is_payload;
  assign rx_exchange = rx_flit_reg[`GLC_BEAT_W+:8];
  assign rx_crc_err = rx_valid_reg && !crc_ok_reg;
  assign rx_gap = gap_seen && !gap_reg;
  assign rx_ack_out = expected_reg - 1'b1;

  // Sequence and gap state
  always @* begin
    synced_next = synced_reg || good;
    expected_next = in_order ? expected_reg + 1'b1 : expected_reg;
    gap_next = gap_reg;
    if (gap_seen) gap_next = 1'b1;
    if (in_order) gap_next = 1'b0;
  end

  // Credit return as the difference of two cumulative counts
  wire [CRD_W-1:0] crd_seen_vc = crd_seen_reg[crd_vc*CRD_W+:CRD_W];
  wire [CRD_W-1:0] crd_diff = crd_cnt - crd_seen_vc;

  always @* begin
    crd_seen_next = crd_seen_reg;
    crd_valid_next = good && (crd_diff != {CRD_W{1'b0}});
    crd_vc_next = crd_vc;
    crd_num_next = crd_diff;
    if (good) crd_seen_next[crd_vc*CRD_W+:CRD_W] = crd_cnt;
  end

  assign link_rtr_crd_valid = crd_valid_reg;
  assign link_rtr_crd_vc = crd_vc_reg;
  assign link_rtr_crd_num = crd_num_reg;

  always @(posedge clk) begin
    if (!rst_n || link_clear) begin
      rx_valid_reg <= 1'b0;
      synced_reg <= 1'b0;
      expected_reg <= {SEQ_W{1'b0}};
      gap_reg <= 1'b0;
      crd_seen_reg <= {`GLC_NVC * CRD_W{1'b0}};
      crd_valid_reg <= 1'b0;
    end else begin
      rx_valid_reg <= phy_rx_valid;
      synced_reg <= synced_next;
      expected_reg <= expected_next;
      gap_reg <= gap_next;
      crd_seen_reg <= crd_seen_next;
      crd_valid_reg <= crd_valid_next;
    end
  end

  always @(posedge clk) begin
    rx_flit_reg <= phy_rx_flit[`GLC_FL_CRC_DATA];
    crc_ok_reg  <= crc_ok;
    crd_vc_reg  <= crd_vc_next;
    crd_num_reg <= crd_num_next;
  end

endmodule
