// Link state and init exchange

module tlr_init #(
    parameter        SEQ_W         = 8,
    parameter [15:0] HOLDOFF_RESET = 16'd256
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    // PHY status
    input wire phy_link_up,
    input wire phy_retrain_req,
    input wire phy_retrain_done,

    // Receive verdicts
    input wire             rx_init,
    input wire             rx_noninit,
    input wire [SEQ_W-1:0] rx_seq,
    input wire             rx_fresh,
    input wire             rx_phase,

    // Flit boundary choice
    input wire       tx_boundary,
    input wire [2:0] tx_sel,

    // Configuration
    input wire [19:0] init_timeout,
    input wire [15:0] init_holdoff,

    // Fatal requests
    input wire fatal_retry,
    input wire fatal_req_window,
    input wire fatal_ack_range,
    input wire fatal_init_window,
    input wire fatal_ecc,

    // Link state
    output wire [      2:0] link_state,
    output wire             link_fatal,
    output wire             rx_open,
    output wire             init_fresh,
    output wire             init_phase,
    output wire             link_activate,
    output wire [SEQ_W-1:0] activate_seq,
    output wire             init_timeout_event,
    output wire             fatal_event,
    output wire [      3:0] fatal_cause
);

  `include "tlr_defs.vh"

  reg [LINK_STATE_W-1:0] state_reg;
  reg [LINK_STATE_W-1:0] state_next;
  reg fresh_reg;
  reg fresh_next;
  reg phase_reg;
  reg phase_next;
  reg phase1_sent_reg;
  reg phase1_sent_next;
  reg peer_ready_reg;
  reg peer_ready_next;
  reg peer_heard_reg;
  reg sent_new_reg;
  reg [SEQ_W-1:0] peer_seq_reg;
  reg [SEQ_W-1:0] peer_seq_next;
  reg [INIT_TIMEOUT_W-1:0] timer_reg;
  reg timeout_reg;
  reg activate_reg;
  reg fatal_event_reg;
  reg [CAUSE_W-1:0] cause_reg;
  reg [CAUSE_W-1:0] cause_next;
  reg open_reg;
  reg [INIT_HOLDOFF_W-1:0] holdoff_count_reg;
  reg holdoff_reg;

  wire in_init = state_reg == LINK_INIT;
  wire in_active = state_reg == LINK_ACTIVE;

  // Screen the peer's init flits
  wire init_seen = rx_init && !holdoff_reg;
  wire init_accept = init_seen && !(fresh_reg && !rx_fresh);
  wire active_restart = in_active && init_seen && !rx_phase;

  // Check a fresh init flit at a non-fresh end
  wire peer_fresh = init_seen && rx_fresh && !fresh_reg && (in_init || active_restart);
  wire peer_committed = peer_heard_reg || sent_new_reg;
  wire peer_reset_fatal = peer_fresh && peer_committed;
  wire refresh = peer_fresh && !peer_committed;

  // Check phase 1 both ways
  wire phase1_send = tx_boundary && (tx_sel == SRC_INIT) && phase_reg;
  wire peer_phase1 = (init_accept && rx_phase) || (rx_noninit && phase_reg);
  wire activate_ready = (phase1_sent_reg || phase1_send) && (peer_ready_reg || peer_phase1);

  // Pick the lowest fatal cause
  wire fatal_any = fatal_retry || fatal_req_window || fatal_ack_range || fatal_init_window ||
      peer_reset_fatal || fatal_ecc;

  always @(*) begin
    if (fatal_retry) begin
      cause_next = CAUSE_RETRY_EXHAUSTED;
    end else if (fatal_req_window) begin
      cause_next = CAUSE_REQ_WINDOW;
    end else if (fatal_ack_range) begin
      cause_next = CAUSE_ACK_RANGE;
    end else if (fatal_init_window) begin
      cause_next = CAUSE_INIT_WINDOW;
    end else if (peer_reset_fatal) begin
      cause_next = CAUSE_PEER_RESET;
    end else begin
      cause_next = CAUSE_ECC;
    end
  end

  // Choose the next state
  always @(*) begin
    state_next = state_reg;
    fresh_next = fresh_reg;
    phase_next = phase_reg;
    phase1_sent_next = phase1_sent_reg;
    peer_ready_next = peer_ready_reg;
    peer_seq_next = peer_seq_reg;

    if (state_reg == LINK_FATAL) begin
      state_next = LINK_FATAL;
    end else if (fatal_any) begin
      state_next = LINK_FATAL;
    end else if (!phy_link_up) begin
      state_next = LINK_DOWN;
    end else begin
      case (state_reg)
        LINK_DOWN: begin
          state_next = LINK_INIT;
          phase_next = 1'b0;
          phase1_sent_next = 1'b0;
          peer_ready_next = 1'b0;
        end

        LINK_RETRAIN: begin
          // Also leave once the request has fallen, because a PHY that answers
          // in the request's first cycle pulses done before this state begins.
          if (phy_retrain_done || !phy_retrain_req) begin
            state_next = LINK_INIT;
            phase_next = 1'b0;
            phase1_sent_next = 1'b0;
            peer_ready_next = 1'b0;
          end
        end

        LINK_INIT: begin
          if (phy_retrain_req) begin
            state_next = LINK_RETRAIN;
          end else begin
            if (refresh) begin
              fresh_next = 1'b1;
            end
            if (init_accept) begin
              phase_next = 1'b1;
              peer_seq_next = rx_seq;
            end
            if (phase1_send) begin
              phase1_sent_next = 1'b1;
            end
            if (peer_phase1) begin
              peer_ready_next = 1'b1;
            end
            if (activate_ready) begin
              state_next = LINK_ACTIVE;
              fresh_next = 1'b0;
            end
          end
        end

        LINK_ACTIVE: begin
          if (phy_retrain_req) begin
            state_next = LINK_RETRAIN;
          end else if (active_restart) begin
            // The peer has started a new exchange and has already been heard,
            // so this end restarts in phase 1.
            state_next = LINK_INIT;
            phase_next = 1'b1;
            phase1_sent_next = 1'b0;
            peer_ready_next = 1'b0;
            peer_seq_next = rx_seq;
            if (refresh) begin
              fresh_next = 1'b1;
            end
          end
        end

        default: begin
          state_next = LINK_DOWN;
        end
      endcase
    end
  end

  // Register the state
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      state_reg <= LINK_DOWN;
      fresh_reg <= 1'b1;
      phase_reg <= 1'b0;
      phase1_sent_reg <= 1'b0;
      peer_ready_reg <= 1'b0;
      peer_seq_reg <= 0;
      activate_reg <= 1'b0;
      fatal_event_reg <= 1'b0;
      cause_reg <= CAUSE_NONE;
      open_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      fresh_reg <= fresh_next;
      phase_reg <= phase_next;
      phase1_sent_reg <= phase1_sent_next;
      peer_ready_reg <= peer_ready_next;
      peer_seq_reg <= peer_seq_next;
      activate_reg <= in_init && (state_next == LINK_ACTIVE);
      fatal_event_reg <= (state_reg != LINK_FATAL) && fatal_any;
      if ((state_reg != LINK_FATAL) && fatal_any) begin
        cause_reg <= cause_next;
      end
      open_reg <= (state_next == LINK_ACTIVE) || ((state_next == LINK_INIT) && phase_next);
    end
  end

  // Track good non-init flits from the peer
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      peer_heard_reg <= 1'b0;
    end else if (rx_noninit) begin
      peer_heard_reg <= 1'b1;
    end
  end

  // Track protocol flits sent to the peer
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      sent_new_reg <= 1'b0;
    end else if (tx_boundary && (tx_sel == SRC_NEW)) begin
      sent_new_reg <= 1'b1;
    end
  end

  // Time the non-fresh exchange, restarting after each expiry so that a stuck
  // exchange keeps reporting until the retry machine retrains or gives up.
  // Compare by magnitude, so that a lower INIT_TIMEOUT written during an
  // exchange that has already run past it expires at once instead of wrapping.
  wire timer_run = in_init && (state_next == LINK_INIT) && !fresh_reg;
  wire timer_expire = timer_run && (timer_reg >= init_timeout - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      timer_reg   <= 0;
      timeout_reg <= 1'b0;
    end else begin
      timeout_reg <= timer_expire;
      if (!timer_run || timer_expire) begin
        timer_reg <= 0;
      end else begin
        timer_reg <= timer_reg + 1'b1;
      end
    end
  end

  // Count down the hold-off after a reset
  //
  // The flag is registered from the count, so it covers the verdicts of init
  // flits whose last beat arrived in the last reset cycle and the following
  // hold-off - 1 cycles. A reset by rst_n starts it from the register's reset
  // value, because the register is being reset in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      holdoff_count_reg <= HOLDOFF_RESET;
      holdoff_reg <= HOLDOFF_RESET != 0;
    end else if (link_reset) begin
      holdoff_count_reg <= init_holdoff;
      holdoff_reg <= init_holdoff != 0;
    end else begin
      holdoff_reg <= holdoff_count_reg != 0;
      if (holdoff_count_reg != 0) begin
        holdoff_count_reg <= holdoff_count_reg - 1'b1;
      end
    end
  end

  // Drive the outputs
  assign link_state = state_reg;
  assign link_fatal = state_reg == LINK_FATAL;
  assign rx_open = open_reg;
  assign init_fresh = fresh_reg;
  assign init_phase = phase_reg;
  assign link_activate = activate_reg;
  assign activate_seq = peer_seq_reg;
  assign init_timeout_event = timeout_reg;
  assign fatal_event = fatal_event_reg;
  assign fatal_cause = cause_reg;

endmodule
