// Local retry machine

module tlr_lrsm #(
    parameter SEQ_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    // Link state
    input wire [2:0] link_state,
    input wire       link_activate,

    // Receive verdicts
    input wire             rx_bad,
    input wire             rx_lost,
    input wire             rx_deliver,
    input wire             rx_idle_match,
    input wire             rx_retry_ack,
    input wire [SEQ_W-1:0] rx_seq,
    input wire [SEQ_W-1:0] rx_expected,

    // Flit boundary choice
    input wire       tx_boundary,
    input wire [2:0] tx_sel,

    // Configuration
    input wire [15:0] retry_timeout,
    input wire        init_timeout_event,

    // PHY retrain
    output wire phy_retrain_req,
    input  wire phy_retrain_done,

    // Requests and events
    output wire             lrsm_req,
    output wire             retry_open,
    output wire             lrsm_fatal,
    output wire             crc_corrected,
    output wire [SEQ_W-1:0] crc_corrected_seq,
    output wire             retrain_req,
    output wire             retrain_event
);

  `include "tlr_defs.vh"

  localparam TRIES_W = 3;
  localparam [TRIES_W-1:0] TRIES_MAX = 3'd4;
  localparam RETRAINS_W = 2;
  localparam [RETRAINS_W-1:0] RETRAINS_MAX = 2'd2;

  // Retry state
  reg                        open_reg;
  reg                        pending_reg;
  reg                        ack_seen_reg;
  reg  [        TRIES_W-1:0] tries_reg;
  reg  [     RETRAINS_W-1:0] retrains_reg;
  reg                        timer_run_reg;
  reg  [RETRY_TIMEOUT_W-1:0] timer_reg;
  reg                        retrain_req_reg;
  reg                        halt_reg;
  reg  [          SEQ_W-1:0] open_seq_reg;

  // Event pulses
  reg                        crc_corrected_reg;
  reg                        retrain_event_reg;
  reg                        fatal_reg;

  // Decode verdicts
  wire                       live = (link_state == LINK_ACTIVE) && !halt_reg;
  wire                       init_failed = init_timeout_event && !halt_reg;
  wire                       failed = rx_bad || rx_lost;
  wire                       recovered = rx_deliver || rx_idle_match;
  wire                       ack_match = rx_retry_ack && (rx_seq == rx_expected);
  wire                       tries_max = (tries_reg == TRIES_MAX);
  wire                       retrains_max = (retrains_reg == RETRAINS_MAX);

  // Raise the request straight from the verdict flops. Everything in arm
  // comes from flops, so the verdict only passes an AND and an OR on its way
  // to the transmit arbiter.
  wire                       arm = live && (!open_reg || (ack_seen_reg && !tries_max));
  assign lrsm_req = (live && pending_reg) || (arm && failed);

  // Decode cycle events. A success counts outside ACTIVE as well, because the
  // verdict of a flit that ended while active can land in the first cycle of
  // a retrain, and the delivery of the awaited flit ends the retry.
  wire chosen = tx_boundary && (tx_sel == SRC_RETRY_REQ);
  wire success = !halt_reg && open_reg && recovered;
  wire hit = live && open_reg && ack_seen_reg && failed;

  // A timeout of 0 expires after one cycle, like 1. An activation restarts
  // the timer, so it masks an expiry in the same cycle.
  wire timer_low = (timer_reg[RETRY_TIMEOUT_W-1:1] == 0);
  wire expired = live && timer_run_reg && timer_low && !link_activate;
  wire escalate = !success && ((tries_max && (hit || expired)) || init_failed);
  wire reissue = !success && expired && !tries_max;
  // An activation that meets a pending retrain is not an init replay, because
  // the link leaves for the retrain in the next cycle and sends nothing.
  wire activate_open = link_activate && open_reg && !halt_reg && !retrain_req_reg;
  wire timer_start = !success && !escalate && (activate_open || chosen);
  wire open_now = !open_reg && ((live && failed) || init_failed);

  // Update the retry state
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      open_reg <= 1'b0;
      pending_reg <= 1'b0;
      ack_seen_reg <= 1'b0;
      tries_reg <= {TRIES_W{1'b0}};
      retrains_reg <= {RETRAINS_W{1'b0}};
      timer_run_reg <= 1'b0;
      retrain_req_reg <= 1'b0;
      halt_reg <= 1'b0;
      crc_corrected_reg <= 1'b0;
      retrain_event_reg <= 1'b0;
      fatal_reg <= 1'b0;
    end else begin
      crc_corrected_reg <= success;
      retrain_event_reg <= escalate && !retrains_max;
      fatal_reg <= escalate && retrains_max;

      if (phy_retrain_done) begin
        retrain_req_reg <= 1'b0;
      end

      if (success) begin
        open_reg <= 1'b0;
        pending_reg <= 1'b0;
        ack_seen_reg <= 1'b0;
        tries_reg <= {TRIES_W{1'b0}};
        retrains_reg <= {RETRAINS_W{1'b0}};
        timer_run_reg <= 1'b0;
      end else if (escalate) begin
        open_reg <= 1'b1;
        pending_reg <= 1'b0;
        ack_seen_reg <= 1'b0;
        tries_reg <= {TRIES_W{1'b0}};
        timer_run_reg <= 1'b0;
        if (retrains_max) begin
          halt_reg <= 1'b1;
        end else begin
          retrains_reg <= retrains_reg + 1'b1;
          retrain_req_reg <= 1'b1;
        end
      end else if (activate_open) begin
        // Count the init replay as a try and expect no retry acknowledge for it
        pending_reg   <= 1'b0;
        ack_seen_reg  <= 1'b1;
        timer_run_reg <= 1'b1;
        if (!tries_max) begin
          tries_reg <= tries_reg + 1'b1;
        end
      end else if (chosen) begin
        open_reg <= 1'b1;
        pending_reg <= 1'b0;
        ack_seen_reg <= 1'b0;
        timer_run_reg <= 1'b1;
        tries_reg <= tries_reg + 1'b1;
      end else if (!live) begin
        pending_reg <= 1'b0;
      end else begin
        if (lrsm_req || reissue) begin
          open_reg <= 1'b1;
          pending_reg <= 1'b1;
          timer_run_reg <= 1'b0;
        end
        if (ack_match && open_reg) begin
          ack_seen_reg <= 1'b1;
        end
      end
    end
  end

  // Run the timer and note the opening number
  always @(posedge clk) begin
    if (timer_start) begin
      timer_reg <= retry_timeout;
    end else if (live && timer_run_reg) begin
      timer_reg <= timer_reg - 1'b1;
    end

    if (open_now) begin
      open_seq_reg <= rx_expected;
    end
  end

  // Gate the PHY's request with rst_n, because the flop still holds a request
  // in the first cycle of a reset. The units inside take the flop itself, as
  // they are in reset in the same cycle and their port budgets leave no room
  // for the gate.
  assign phy_retrain_req = retrain_req_reg && rst_n;
  assign retrain_req = retrain_req_reg;
  assign retry_open = open_reg;
  assign lrsm_fatal = fatal_reg;
  assign crc_corrected = crc_corrected_reg;
  assign crc_corrected_seq = open_seq_reg;
  assign retrain_event = retrain_event_reg;

endmodule
