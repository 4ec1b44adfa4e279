`include "glc_defines.vh"

// Standby and wake controller of one link. After the idle timer a side asks
// for standby with STBY_REQ in its idle flits, and both sides put their PHY
// to sleep once they agree and owe nothing. A side with something to send
// wakes its PHY, raises the out-of-band wake and holds it until an AWAKE
// flit arrives. Every request and wake takes a new exchange number, and an
// answer counts only if it echoes that number, so answers still in flight
// from an abandoned exchange are ignored. This block must stay clocked in
// standby, because it decides when to wake.
module glc_link_stby (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  link_clear,
    input  wire                  link_up,
    input  wire                  phy_awake,
    input  wire                  phy_wake_in,
    input  wire                  pm_link_stby_allow,
    input  wire [          15:0] cfg_stby_idle,
    input  wire                  tx_on,
    input  wire                  rx_present,
    input  wire [`GLC_CMD_W-1:0] rx_cmd,
    input  wire                  rx_idle,
    input  wire [           7:0] rx_exchange,
    input  wire                  owe,
    input  wire                  counts_changed,
    input  wire                  stby_cmd_sent,
    output wire [`GLC_CMD_W-1:0] stby_cmd,
    output wire                  stby_cmd_wanted,
    output wire                  stby_cmd_wanted_next,
    output wire                  stby_run,
    output wire                  stby_run_next,
    output wire                  stby_probe_next,
    output wire                  stby_sleep_next,
    output wire                  awake_lost,
    output wire                  phy_sleep,
    output wire                  phy_wake_out,
    output wire                  ev_link_standby,
    output wire                  stby_settled,
    output wire [           7:0] stby_exchange
);

  localparam [2:0] STBY_RUN = 3'd0;
  localparam [2:0] STBY_REQ = 3'd1;
  localparam [2:0] STBY_ACKED = 3'd2;
  localparam [2:0] STBY_SLEEP = 3'd3;
  localparam [2:0] STBY_WAKE = 3'd4;
  localparam [2:0] STBY_RISE = 3'd5;

  // Flits that carry every credit VC twice
  localparam [4:0] SETTLE_FLITS = 5'd16;

  reg  [ 2:0] state_reg;
  reg  [ 2:0] state_next;
  reg  [15:0] idle_timer_reg;
  reg  [15:0] idle_timer_next;
  reg  [ 4:0] settle_reg;
  reg  [ 4:0] settle_next;
  reg         wake_in_reg;
  reg         sleep_reg;
  reg         wake_out_reg;
  reg         wake_out_next;
  reg         wake_armed_reg;
  reg         sleep_seen_reg;
  reg         awake_kept_reg;
  reg         nak_pending_reg;
  reg         nak_pending_next;
  reg         awake_pending_reg;
  reg         awake_pending_next;
  reg  [ 2:0] awake_tick_reg;
  reg  [ 3:0] xnum_reg;
  reg  [ 3:0] xseen_reg;
  reg         requested_reg;

  // Received commands
  // Answers count only when they echo our own exchange number
  wire        rx_echo_ok = rx_idle && (rx_exchange[7:4] == xnum_reg);
  wire        rx_req = rx_idle && (rx_cmd == `GLC_CMD_STBY_REQ);
  wire        rx_ack = rx_echo_ok && (rx_cmd == `GLC_CMD_STBY_ACK);
  wire        rx_nak = rx_echo_ok && (rx_cmd == `GLC_CMD_STBY_NAK);
  wire        rx_awake = rx_echo_ok && (rx_cmd == `GLC_CMD_AWAKE);

  // Owing nothing also needs every ack and credit count sent twice since it
  // last changed, so that the loss of one flit cannot strand a credit
  wire        settle_full = (settle_reg == SETTLE_FLITS);
  wire        settled = settle_full && !counts_changed;
  wire        owe_any = owe || !settled;
  wire        may_agree = pm_link_stby_allow && !owe_any && !wake_in_reg;
  // The compare with the setting is made on the timer's next value and kept
  // in a flop, so that the port reaches no more than that flop. A new
  // setting then counts from the cycle after it is written.
  reg         timer_done_reg;
  wire        timer_done = timer_done_reg;

  // PHY power state
  // phy_awake arrives registered, so it pairs with the sleep request of the
  // cycle before. An awake PHY that was not asked to sleep in that cycle
  // stays awake, and a fall counts as lost only when it follows such a cycle.
  wire        awake_kept = phy_awake && !sleep_seen_reg;

  always @* begin
    state_next = state_reg;
    nak_pending_next = nak_pending_reg && !(stby_cmd_sent && (stby_cmd == `GLC_CMD_STBY_NAK));
    case (state_reg)
      STBY_RUN: begin
        if (rx_req) begin
          if (may_agree) state_next = STBY_ACKED;
          else nak_pending_next = 1'b1;
        end else if (timer_done && may_agree) begin
          state_next = STBY_REQ;
        end
      end
      STBY_REQ: begin
        if (wake_in_reg) state_next = STBY_RUN;
        else if (owe_any) state_next = STBY_WAKE;
        else if (rx_ack) state_next = STBY_SLEEP;
        else if (rx_nak) state_next = STBY_RUN;
        else if (rx_req && may_agree) state_next = STBY_ACKED;
        else if (rx_req) nak_pending_next = 1'b1;
      end
      // An answering side sleeps once its partner's flits stop, and a side
      // whose own request crossed its partner's also on the answer to it
      STBY_ACKED: begin
        if (wake_in_reg) state_next = STBY_RUN;
        else if (owe_any) state_next = STBY_WAKE;
        else if ((rx_ack && requested_reg) || !rx_present) state_next = STBY_SLEEP;
      end
      // A wake lowers sleep at once, also while the PHY is still awake,
      // because a PHY may stay awake when asked to sleep. A credit free
      // wakes a cycle late, from the settle count, because the free can be
      // what opens the link's gate, and the PHY flag of the edge before may
      // be older than the gate's shut time.
      STBY_SLEEP: begin
        if (owe || !settle_full) state_next = STBY_WAKE;
        else if (wake_in_reg) state_next = STBY_RISE;
      end
      STBY_WAKE: begin
        if (wake_armed_reg && rx_awake) state_next = STBY_RUN;
        else if (rx_req) nak_pending_next = 1'b1;
      end
      STBY_RISE: begin
        if (awake_kept) state_next = STBY_RUN;
      end
      default: state_next = STBY_RUN;
    endcase
    if (!link_up) begin
      state_next = STBY_RUN;
      nak_pending_next = 1'b0;
    end
  end

  // Idle timer
  always @* begin
    if ((state_reg != STBY_RUN) || !link_up || !tx_on || owe_any || wake_in_reg) begin
      idle_timer_next = 16'd0;
    end else if (idle_timer_reg == 16'hFFFF) begin
      idle_timer_next = idle_timer_reg;
    end else begin
      idle_timer_next = idle_timer_reg + 1'b1;
    end

    if (counts_changed) settle_next = 5'd0;
    else if (tx_on && (settle_reg != SETTLE_FLITS)) settle_next = settle_reg + 1'b1;
    else settle_next = settle_reg;
  end

  // Wake pin and answers
  // An AWAKE counts only if it reached the pins while wake was already out,
  // one cycle before the receive register shows it.
  // AWAKE goes in every idle flit while the partner's wake is high, and an
  // idle slot is forced for it every eight cycles so that payload traffic
  // cannot starve the answer.
  always @* begin
    wake_out_next = (state_next == STBY_WAKE) && (wake_out_reg || awake_kept);
    awake_pending_next = wake_in_reg && link_up && (state_next != STBY_SLEEP) &&
        (awake_pending_reg || (awake_tick_reg == 3'd0)) &&
        !(stby_cmd_sent && (stby_cmd == `GLC_CMD_AWAKE));
  end

  wire sleep_next = (state_next == STBY_SLEEP);
  wire new_exchange = ((state_next == STBY_REQ) && (state_reg != STBY_REQ)) ||
      ((state_next == STBY_WAKE) && (state_reg != STBY_WAKE));

  always @(posedge clk) begin
    if (!rst_n || link_clear) begin
      state_reg <= STBY_RUN;
      idle_timer_reg <= 16'd0;
      timer_done_reg <= 1'b0;
      settle_reg <= 5'd0;
      wake_in_reg <= 1'b0;
      sleep_reg <= 1'b0;
      wake_out_reg <= 1'b0;
      wake_armed_reg <= 1'b0;
      nak_pending_reg <= 1'b0;
      awake_pending_reg <= 1'b0;
      awake_tick_reg <= 3'd0;
      xnum_reg <= 4'd0;
      xseen_reg <= 4'd0;
      requested_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      idle_timer_reg <= idle_timer_next;
      timer_done_reg <= (cfg_stby_idle != 16'd0) && (idle_timer_next >= cfg_stby_idle);
      settle_reg <= settle_next;
      wake_in_reg <= phy_wake_in;
      sleep_reg <= sleep_next;
      wake_out_reg <= wake_out_next;
      wake_armed_reg <= wake_out_reg;
      nak_pending_reg <= nak_pending_next;
      awake_pending_reg <= awake_pending_next;
      awake_tick_reg <= wake_in_reg ? awake_tick_reg + 1'b1 : 3'd0;
      if (new_exchange) xnum_reg <= xnum_reg + 1'b1;
      if (rx_idle) xseen_reg <= rx_exchange[3:0];
      if (state_next == STBY_RUN) requested_reg <= 1'b0;
      else if (state_next == STBY_REQ) requested_reg <= 1'b1;
    end
  end

  // The PHY is not reset with the link, so these two follow the pins
  // through a link clear
  always @(posedge clk) begin
    if (!rst_n) begin
      sleep_seen_reg <= 1'b0;
      awake_kept_reg <= 1'b0;
    end else begin
      sleep_seen_reg <= sleep_reg;
      awake_kept_reg <= awake_kept;
    end
  end

  // Command for the idle flits, below init and replay commands
  // A side on its way to sleep must not answer a wake, or its partner would
  // send into a PHY that is going down.
  wire answer_wake = wake_in_reg && (state_reg != STBY_SLEEP);

  assign stby_cmd = answer_wake ? `GLC_CMD_AWAKE :
      (state_reg == STBY_REQ) ? `GLC_CMD_STBY_REQ :
      (state_reg == STBY_ACKED) ? `GLC_CMD_STBY_ACK :
      nak_pending_reg ? `GLC_CMD_STBY_NAK : `GLC_CMD_NONE;
  assign stby_cmd_wanted = awake_pending_reg || nak_pending_reg;
  assign stby_cmd_wanted_next = awake_pending_next || nak_pending_next;

  assign stby_run = (state_reg == STBY_RUN);
  assign stby_run_next = (state_next == STBY_RUN);
  assign stby_probe_next = (state_next == STBY_REQ) || (state_next == STBY_ACKED) || sleep_next;
  assign stby_sleep_next = sleep_next;
  assign stby_settled = settled;
  assign stby_exchange = {xseen_reg, xnum_reg};

  assign awake_lost = link_up && !phy_awake && awake_kept_reg;

  assign phy_sleep = sleep_reg && rst_n;
  assign phy_wake_out = wake_out_reg && rst_n;
  assign ev_link_standby = (state_reg == STBY_SLEEP);

endmodule
