// Four-port router: three links and the local port, eight VCs a port
// Inputs (three link inputs, three injection lanes) each offer one VC a cycle,
// and each output grants one input, both oldest first, in the cycle a flit
// arrives. The next cycle moves the winners through the crossbar, writes the
// next router's lookahead from the neighbor table copy, and loads the output
// registers. A packet starts only when its output VC is free and the whole
// packet fits downstream, and it holds that VC until its tail has gone.
`include "glc_defines.vh"

module glc_rtr (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               test_mode,
    input  wire [`GLC_NLINK*2*`GLC_NSOCK*(1+`GLC_PORT_W)-1:0] cfg_route_nbr,
    // link side
    input  wire [                             `GLC_NLINK-1:0] link_rtr_valid,
    input  wire [                `GLC_NLINK*`GLC_RFLIT_W-1:0] link_rtr_flit,
    output wire [                             `GLC_NLINK-1:0] rtr_link_free_valid,
    output wire [                   `GLC_NLINK*`GLC_VC_W-1:0] rtr_link_free_vc,
    output wire [                             `GLC_NLINK-1:0] rtr_link_valid,
    output wire [                `GLC_NLINK*`GLC_RFLIT_W-1:0] rtr_link_flit,
    input  wire [                             `GLC_NLINK-1:0] link_rtr_stall,
    input  wire [                             `GLC_NLINK-1:0] link_rtr_crd_valid,
    input  wire [                   `GLC_NLINK*`GLC_VC_W-1:0] link_rtr_crd_vc,
    input  wire [                  `GLC_NLINK*`GLC_CRD_W-1:0] link_rtr_crd_num,
    // injection lanes
    input  wire [                             `GLC_NLINK-1:0] msg_rtr_inj_valid,
    input  wire [                `GLC_NLINK*`GLC_RFLIT_W-1:0] msg_rtr_inj_flit,
    output wire [                             `GLC_NLINK-1:0] rtr_msg_inj_free_valid,
    output wire [                   `GLC_NLINK*`GLC_VC_W-1:0] rtr_msg_inj_free_vc,
    // ejection lanes
    output wire [                             `GLC_NLINK-1:0] rtr_msg_ej_valid,
    output wire [                `GLC_NLINK*`GLC_RFLIT_W-1:0] rtr_msg_ej_flit,
    input  wire [                             `GLC_NLINK-1:0] msg_rtr_ej_free_valid,
    input  wire [                   `GLC_NLINK*`GLC_VC_W-1:0] msg_rtr_ej_free_vc,
    output wire                                               rtr_idle
);

  localparam ENTRY_W = 1 + `GLC_PORT_W;
  localparam TABLE_W = 2 * `GLC_NSOCK * ENTRY_W;
  localparam NLINK = `GLC_NLINK;
  localparam NIN = 2 * `GLC_NLINK;
  localparam NOUT = 2 * `GLC_NLINK;
  localparam NVC = `GLC_NVC;
  localparam VC_W = `GLC_VC_W;
  localparam PORT_W = `GLC_PORT_W;
  localparam NPORT = `GLC_NPORT;
  localparam RFLIT_W = `GLC_RFLIT_W;
  localparam EJ_CNT_W = $clog2(`GLC_EJ_DAT_DEPTH + 1);

  genvar i;
  genvar j;

  // Inputs 0 to 2 are the link inputs, 3 to 5 the injection lanes.
  // Outputs 0 to 2 are the links, 3 to 5 the ejection lanes.
  wire [        NIN-1:0] req_valid;
  wire [  NIN*NPORT-1:0] req_to;
  wire [   NIN*VC_W-1:0] req_out_vc;
  wire [        NIN-1:0] req_head;
  wire [        NIN-1:0] req_tail;
  wire [        NIN-1:0] req_two;
  wire [        NIN-1:0] in_grant;
  wire [NIN*RFLIT_W-1:0] st_flit;
  wire [        NIN-1:0] in_empty;
  wire [       NOUT-1:0] out_stall;
  wire [   NOUT*NVC-1:0] out_held;
  wire [   NOUT*NVC-1:0] out_fits_one;
  wire [   NOUT*NVC-1:0] out_fits_two;
  wire [       NOUT-1:0] out_empty;

  // The top registers the links' stalls on the free-running clock, because a
  // copy on our gated clock would go stale while that clock stands. A link
  // raises its stall early enough to take the flits that the register costs,
  // three in flight at most.
  assign out_stall = {{NLINK{1'b0}}, link_rtr_stall};

  // Input ports
  generate
    for (i = 0; i < NIN; i = i + 1) begin : g_in
      localparam LANE = i % NLINK;
      wire               flit_valid;
      wire [RFLIT_W-1:0] flit;
      wire               free_valid;
      wire [   VC_W-1:0] free_vc;

      if (i < NLINK) begin : g_link
        assign flit_valid = link_rtr_valid[i];
        assign flit = link_rtr_flit[i*RFLIT_W+:RFLIT_W];
        assign rtr_link_free_valid[i] = free_valid;
        assign rtr_link_free_vc[i*VC_W+:VC_W] = free_vc;
      end else begin : g_inj
        assign flit_valid = msg_rtr_inj_valid[LANE];
        assign flit = msg_rtr_inj_flit[LANE*RFLIT_W+:RFLIT_W];
        assign rtr_msg_inj_free_valid[LANE] = free_valid;
        assign rtr_msg_inj_free_vc[LANE*VC_W+:VC_W] = free_vc;
      end

      glc_rtr_in #(
          .INJECT(i >= NLINK),
          .LANE  (LANE)
      ) u_in (
          .clk          (clk),
          .rst_n        (rst_n),
          .test_mode    (test_mode),
          .in_valid     (flit_valid),
          .in_flit      (flit),
          .port_stall   ({out_stall[NLINK+LANE], out_stall[NLINK-1:0]}),
          .port_held    ({out_held[(NLINK+LANE)*NVC+:NVC], out_held[NLINK*NVC-1:0]}),
          .port_fits_one({out_fits_one[(NLINK+LANE)*NVC+:NVC], out_fits_one[NLINK*NVC-1:0]}),
          .port_fits_two({out_fits_two[(NLINK+LANE)*NVC+:NVC], out_fits_two[NLINK*NVC-1:0]}),
          .req_valid    (req_valid[i]),
          .req_to       (req_to[i*NPORT+:NPORT]),
          .req_out_vc   (req_out_vc[i*VC_W+:VC_W]),
          .req_head     (req_head[i]),
          .req_tail     (req_tail[i]),
          .req_two      (req_two[i]),
          .grant        (in_grant[i]),
          .st_flit      (st_flit[i*RFLIT_W+:RFLIT_W]),
          .free_valid   (free_valid),
          .free_vc      (free_vc),
          .empty        (in_empty[i])
      );
    end
  endgenerate

  // Request effects by output VC
  // Each request's effect at its output (a packet of one or two flits
  // starting, a VC taken or dropped) is decoded before the grant, so the
  // grant at an output only selects among the decoded flags of its inputs.
  wire [NIN*NVC-1:0] req_start_one;
  wire [NIN*NVC-1:0] req_start_two;
  wire [NIN*NVC-1:0] req_take;
  wire [NIN*NVC-1:0] req_drop;

  generate
    for (i = 0; i < NIN; i = i + 1) begin : g_req
      wire [NVC-1:0] vc_hit = {{(NVC - 1) {1'b0}}, 1'b1} << req_out_vc[i*VC_W+:VC_W];

      assign req_start_one[i*NVC+:NVC] = vc_hit & {NVC{req_head[i] & ~req_two[i]}};
      assign req_start_two[i*NVC+:NVC] = vc_hit & {NVC{req_head[i] & req_two[i]}};
      assign req_take[i*NVC+:NVC] = vc_hit & {NVC{req_head[i] & ~req_tail[i]}};
      assign req_drop[i*NVC+:NVC] = vc_hit & {NVC{req_tail[i] & ~req_head[i]}};
    end
  endgenerate

  // Output arbitration
  // Link output j hears the three link inputs and injection lane j, in that
  // order. Ejection lane k hears link input k alone.
  wire [NLINK*NPORT-1:0] link_gnt;
  wire [      NLINK-1:0] ej_gnt;
  wire [       NOUT-1:0] win_valid;
  wire [   NOUT*NVC-1:0] win_start_one;
  wire [   NOUT*NVC-1:0] win_start_two;
  wire [   NOUT*NVC-1:0] win_take;
  wire [   NOUT*NVC-1:0] win_drop;

  generate
    for (j = 0; j < NLINK; j = j + 1) begin : g_link_arb
      wire [NPORT-1:0] want;
      wire [NPORT-1:0] gnt;
      wire [NPORT-1:0] tail;
      wire [NPORT*NVC-1:0] start_one;
      wire [NPORT*NVC-1:0] start_two;
      wire [NPORT*NVC-1:0] take;
      wire [NPORT*NVC-1:0] drop;

      for (i = 0; i < NLINK; i = i + 1) begin : g_src
        assign want[i] = req_to[i*NPORT+j];
        assign tail[i] = req_tail[i];
        assign start_one[i*NVC+:NVC] = req_start_one[i*NVC+:NVC];
        assign start_two[i*NVC+:NVC] = req_start_two[i*NVC+:NVC];
        assign take[i*NVC+:NVC] = req_take[i*NVC+:NVC];
        assign drop[i*NVC+:NVC] = req_drop[i*NVC+:NVC];
      end
      assign want[NLINK] = req_valid[NLINK+j];
      assign tail[NLINK] = req_tail[NLINK+j];
      assign start_one[NLINK*NVC+:NVC] = req_start_one[(NLINK+j)*NVC+:NVC];
      assign start_two[NLINK*NVC+:NVC] = req_start_two[(NLINK+j)*NVC+:NVC];
      assign take[NLINK*NVC+:NVC] = req_take[(NLINK+j)*NVC+:NVC];
      assign drop[NLINK*NVC+:NVC] = req_drop[(NLINK+j)*NVC+:NVC];

      // An input goes to the back of this output's order once its tail has gone
      glc_rtr_age #(
          .N(NPORT)
      ) u_arb (
          .clk           (clk),
          .rst_n         (rst_n),
          .arrive        ({NPORT{1'b0}}),
          .arrive_advance(gnt & tail),
          .req           (want),
          .advance       (|gnt),
          .grant         (gnt)
      );

      assign link_gnt[j*NPORT+:NPORT] = gnt;
      assign win_valid[j] = |gnt;
      assign win_start_one[j*NVC+:NVC] =
          ({NVC{gnt[0]}} & start_one[0+:NVC]) |
          ({NVC{gnt[1]}} & start_one[NVC+:NVC]) |
          ({NVC{gnt[2]}} & start_one[2*NVC+:NVC]) |
          ({NVC{gnt[3]}} & start_one[3*NVC+:NVC]);
      assign win_start_two[j*NVC+:NVC] =
          ({NVC{gnt[0]}} & start_two[0+:NVC]) |
          ({NVC{gnt[1]}} & start_two[NVC+:NVC]) |
          ({NVC{gnt[2]}} & start_two[2*NVC+:NVC]) |
          ({NVC{gnt[3]}} & start_two[3*NVC+:NVC]);
      assign win_take[j*NVC+:NVC] =
          ({NVC{gnt[0]}} & take[0+:NVC]) |
          ({NVC{gnt[1]}} & take[NVC+:NVC]) |
          ({NVC{gnt[2]}} & take[2*NVC+:NVC]) |
          ({NVC{gnt[3]}} & take[3*NVC+:NVC]);
      assign win_drop[j*NVC+:NVC] =
          ({NVC{gnt[0]}} & drop[0+:NVC]) |
          ({NVC{gnt[1]}} & drop[NVC+:NVC]) |
          ({NVC{gnt[2]}} & drop[2*NVC+:NVC]) |
          ({NVC{gnt[3]}} & drop[3*NVC+:NVC]);
    end

    for (j = 0; j < NLINK; j = j + 1) begin : g_ej_arb
      assign ej_gnt[j] = req_to[j*NPORT+NLINK];
      assign win_valid[NLINK+j] = ej_gnt[j];
      assign win_start_one[(NLINK+j)*NVC+:NVC] = {NVC{ej_gnt[j]}} & req_start_one[j*NVC+:NVC];
      assign win_start_two[(NLINK+j)*NVC+:NVC] = {NVC{ej_gnt[j]}} & req_start_two[j*NVC+:NVC];
      assign win_take[(NLINK+j)*NVC+:NVC] = {NVC{ej_gnt[j]}} & req_take[j*NVC+:NVC];
      assign win_drop[(NLINK+j)*NVC+:NVC] = {NVC{ej_gnt[j]}} & req_drop[j*NVC+:NVC];
    end

    for (i = 0; i < NLINK; i = i + 1) begin : g_in_gnt
      assign in_grant[i] = link_gnt[0*NPORT+i] | link_gnt[1*NPORT+i] | link_gnt[2*NPORT+i] | ej_gnt[i];
      assign in_grant[NLINK+i] = link_gnt[i*NPORT+NLINK];
    end
  endgenerate

  // Output VC hold and downstream space
  generate
    for (j = 0; j < NOUT; j = j + 1) begin : g_out
      reg  [NVC-1:0] held_reg;
      wire [NVC-1:0] held;
      reg  [NVC-1:0] take_reg;
      reg  [NVC-1:0] drop_reg;

      // The winner's take and drop flags are registered and mark its VC at
      // the start of the next cycle, to keep the grant off the hold flops
      assign held = (held_reg | take_reg) & ~drop_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg <= {NVC{1'b0}};
          take_reg <= {NVC{1'b0}};
          drop_reg <= {NVC{1'b0}};
        end else begin
          held_reg <= held;
          take_reg <= win_take[j*NVC+:NVC];
          drop_reg <= win_drop[j*NVC+:NVC];
        end
      end

      assign out_held[j*NVC+:NVC] = held;

      if (j < NLINK) begin : g_link_crd
        glc_rtr_credit #(
            .RESERVE(`GLC_VC_RESERVE),
            .POOL   (`GLC_BUF_FLITS - NVC * `GLC_VC_RESERVE),
            .CNT_W  (`GLC_CRD_W),
            .RET_REG(1)
        ) u_crd (
            .clk         (clk),
            .rst_n       (rst_n),
            .charge_one  (win_start_one[j*NVC+:NVC]),
            .charge_two  (win_start_two[j*NVC+:NVC]),
            .ret_in_valid(link_rtr_crd_valid[j]),
            .ret_in_vc   (link_rtr_crd_vc[j*VC_W+:VC_W]),
            .ret_in_num  (link_rtr_crd_num[j*`GLC_CRD_W+:`GLC_CRD_W]),
            .fits_one    (out_fits_one[j*NVC+:NVC]),
            .fits_two    (out_fits_two[j*NVC+:NVC]),
            .empty       (out_empty[j])
        );
      end else begin : g_ej_crd
        glc_rtr_credit #(
            .RESERVE(`GLC_EJ_DEPTH),
            .RESERVE_DAT(`GLC_EJ_DAT_DEPTH),
            .POOL   (0),
            .CNT_W  (EJ_CNT_W),
            .RET_REG(0)
        ) u_crd (
            .clk         (clk),
            .rst_n       (rst_n),
            .charge_one  (win_start_one[j*NVC+:NVC]),
            .charge_two  (win_start_two[j*NVC+:NVC]),
            .ret_in_valid(msg_rtr_ej_free_valid[j-NLINK]),
            .ret_in_vc   (msg_rtr_ej_free_vc[(j-NLINK)*VC_W+:VC_W]),
            .ret_in_num  ({{(EJ_CNT_W - 1) {1'b0}}, 1'b1}),
            .fits_one    (out_fits_one[j*NVC+:NVC]),
            .fits_two    (out_fits_two[j*NVC+:NVC]),
            .empty       (out_empty[j])
        );
      end
    end
  endgenerate

  // Switch traversal
  reg [       NOUT-1:0] st_valid_reg;
  reg [NLINK*NPORT-1:0] st_sel_reg;
  reg [       NOUT-1:0] out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid_reg  <= {NOUT{1'b0}};
      st_sel_reg    <= {(NLINK * NPORT) {1'b0}};
      out_valid_reg <= {NOUT{1'b0}};
    end else begin
      st_valid_reg  <= win_valid;
      st_sel_reg    <= link_gnt;
      out_valid_reg <= st_valid_reg;
    end
  end

  generate
    for (j = 0; j < NLINK; j = j + 1) begin : g_st
      wire [NPORT-1:0] sel = st_sel_reg[j*NPORT+:NPORT];
      wire [RFLIT_W-1:0] flit;
      wire [`GLC_HDR_W-1:0] hdr;
      wire [`GLC_HDR_W-1:0] hdr_out;
      wire [TABLE_W-1:0] table_nbr;
      wire [ENTRY_W-1:0] entry;

      assign flit = ({RFLIT_W{sel[0]}} & st_flit[0+:RFLIT_W]) |
          ({RFLIT_W{sel[1]}} & st_flit[RFLIT_W+:RFLIT_W]) |
          ({RFLIT_W{sel[2]}} & st_flit[2*RFLIT_W+:RFLIT_W]) |
          ({RFLIT_W{sel[3]}} & st_flit[(NLINK+j)*RFLIT_W+:RFLIT_W]);
      assign hdr = flit[`GLC_FL_HDR];

      // Lookahead for the router behind link j
      assign table_nbr = cfg_route_nbr[j*TABLE_W+:TABLE_W];
      assign entry = table_nbr[{hdr[`GLC_H_LA_SET], hdr[`GLC_H_DEST]}*ENTRY_W+:ENTRY_W];

      assign hdr_out = {
        hdr[`GLC_HDR_W-1:`GLC_H_POS],
        entry[ENTRY_W-1],
        entry[PORT_W-1:0],
        hdr[`GLC_H_LA_SET],
        hdr[`GLC_H_SET-1:0]
      };

      reg [RFLIT_W-1:0] out_flit_reg;

      always @(posedge clk) begin
        out_flit_reg <= {hdr_out, flit[`GLC_FL_PAYLOAD]};
      end

      assign rtr_link_valid[j] = out_valid_reg[j];
      assign rtr_link_flit[j*RFLIT_W+:RFLIT_W] = out_flit_reg;
    end

    // Ejected flits keep their header
    for (j = 0; j < NLINK; j = j + 1) begin : g_ej
      reg [RFLIT_W-1:0] out_flit_reg;

      always @(posedge clk) begin
        out_flit_reg <= st_flit[j*RFLIT_W+:RFLIT_W];
      end

      assign rtr_msg_ej_valid[j] = out_valid_reg[NLINK+j];
      assign rtr_msg_ej_flit[j*RFLIT_W+:RFLIT_W] = out_flit_reg;
    end
  endgenerate

  // Idle: nothing buffered, nothing in the pipeline, no packet half sent and
  // every downstream credit back
  assign rtr_idle = (&in_empty) & ~(|st_valid_reg) & ~(|out_valid_reg) & ~(|out_held) & (&out_empty);

endmodule
