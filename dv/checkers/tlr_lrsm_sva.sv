// Local retry machine checker

module tlr_lrsm_sva #(
    parameter SEQ_W = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             link_reset,
    input wire [      2:0] link_state,
    input wire             link_activate,
    input wire             rx_bad,
    input wire             rx_lost,
    input wire             rx_deliver,
    input wire             rx_idle_match,
    input wire             rx_retry_ack,
    input wire [SEQ_W-1:0] rx_seq,
    input wire [SEQ_W-1:0] rx_expected,
    input wire             tx_boundary,
    input wire [      2:0] tx_sel,
    input wire             init_timeout_event,
    input wire             phy_retrain_req,
    input wire             phy_retrain_done,
    input wire             lrsm_req,
    input wire             retry_open,
    input wire             lrsm_fatal,
    input wire             crc_corrected,
    input wire [SEQ_W-1:0] crc_corrected_seq,
    input wire             retrain_event,
    input wire             pending_reg,
    input wire             ack_seen_reg,
    input wire             timer_run_reg,
    input wire [     15:0] timer_reg
);

  localparam [2:0] LINK_ACTIVE = 3'd2;
  localparam [2:0] SRC_RETRY_REQ = 3'd1;

  default clocking cb @(posedge clk);
  endclocking

  wire             run = rst_n && !link_reset;
  wire             active = link_state == LINK_ACTIVE;
  wire             failed = rx_bad || rx_lost;
  wire             recovered = rx_deliver || rx_idle_match;
  wire             chosen = tx_boundary && tx_sel == SRC_RETRY_REQ;
  wire             halted;
  wire             ack_match = rx_retry_ack && rx_seq == rx_expected;

  // Close the retry on its flit in any state, but not once the end has
  // declared fatal, because its last try has already failed then
  wire             success = !halted && retry_open && recovered;

  // Count tries and retrains from the ports
  reg  [      2:0] tries_count_reg;
  reg  [      1:0] retrains_count_reg;
  reg              fatal_seen_reg;
  reg  [SEQ_W-1:0] opened_seq_reg;

  always @(posedge clk) begin
    if (!run) begin
      tries_count_reg <= 3'd0;
      retrains_count_reg <= 2'd0;
      fatal_seen_reg <= 1'b0;
    end else begin
      if (success) begin
        tries_count_reg <= 3'd0;
        retrains_count_reg <= 2'd0;
      end else begin
        if (retrain_event || lrsm_fatal) begin
          tries_count_reg <= chosen ? 3'd1 : 3'd0;
        end else if (chosen || (link_activate && retry_open)) begin
          tries_count_reg <= (tries_count_reg == 3'd4) ? 3'd4 : tries_count_reg + 3'd1;
        end
        if (retrain_event) begin
          retrains_count_reg <= retrains_count_reg + 2'd1;
        end
      end
      if (lrsm_fatal) begin
        fatal_seen_reg <= 1'b1;
      end
    end
  end

  assign halted = fatal_seen_reg || lrsm_fatal;

  // Keep last-cycle values
  reg             open_last_reg;
  reg [SEQ_W-1:0] expected_last_reg;
  reg             due_last_reg;
  reg [     15:0] timer_last_reg;
  reg             timer_run_last_reg;

  always @(posedge clk) begin
    open_last_reg <= retry_open;
    expected_last_reg <= rx_expected;
    due_last_reg <= tries_count_reg == 3'd4 || init_timeout_event;
    timer_last_reg <= timer_reg;
    timer_run_last_reg <= timer_run_reg;

    // Note the expected number when the retry opens
    if (retry_open && !open_last_reg) begin
      opened_seq_reg <= expected_last_reg;
    end
  end

  // Requests
  a_req_active :
  assert property (disable iff (!rst_n) lrsm_req |-> active)
  else $error("lrsm_req outside ACTIVE");

  a_req_open :
  assert property (disable iff (!rst_n) lrsm_req |-> retry_open || failed)
  else $error("lrsm_req with no retry open");

  a_chosen_req :
  assert property (disable iff (!rst_n) chosen |-> lrsm_req)
  else $error("retry request chosen while not requested");

  a_req_held :
  assert property (disable iff (!rst_n)
    run && lrsm_req && !chosen && !success |=> lrsm_req || !active)
  else $error("lrsm_req dropped before it was chosen");

  a_req_drop :
  assert property (disable iff (!rst_n)
    run && lrsm_req && (chosen || success) |=> !lrsm_req || failed)
  else $error("lrsm_req held after it was chosen or withdrawn");

  a_unseen_counted :
  assert property (disable iff (!rst_n) retry_open && !ack_seen_reg && !pending_reg |-> !lrsm_req)
  else $error("bad flit before the retry acknowledge raised a request");

  a_hit_request :
  assert property (disable iff (!rst_n)
    active && retry_open && ack_seen_reg && failed && tries_count_reg != 3'd4 |-> lrsm_req)
  else $error("replay hit did not raise a request at once");

  // Retry acknowledge
  a_ack_seen :
  assert property (disable iff (!rst_n)
    run && !halted && active && retry_open && ack_match && !chosen && !success && !failed
      |=> ack_seen_reg || retrain_event || lrsm_fatal)
  else $error("matching retry acknowledge not noted");

  a_ack_stale :
  assert property (disable iff (!rst_n)
    run && !ack_seen_reg && !ack_match && !link_activate |=> !ack_seen_reg)
  else $error("acknowledge seen without a matching retry acknowledge");

  a_activate_seen :
  assert property (disable iff (!rst_n)
    run && !halted && link_activate && retry_open && !success && !init_timeout_event &&
      !phy_retrain_req |=> ack_seen_reg)
  else $error("activation with a retry open did not count as acknowledged");

  a_activate_timer :
  assert property (disable iff (!rst_n)
    run && !halted && link_activate && retry_open && !success && !init_timeout_event &&
      !phy_retrain_req |=> timer_run_reg || !retry_open || pending_reg)
  else $error("activation with a retry open did not start the retry timer");

  // Timer
  a_timer_sent :
  assert property (disable iff (!rst_n)
    timer_run_reg |-> retry_open && !pending_reg && tries_count_reg != 3'd0)
  else $error("retry timer running with no request sent");

  a_timer_hold :
  assert property (disable iff (!rst_n)
    run && !active && !link_activate && !init_timeout_event |=> timer_reg == timer_last_reg &&
      timer_run_reg == (timer_run_last_reg && !$past(success)))
  else $error("retry timer moved outside ACTIVE");

  // Escalation
  a_tries_limit :
  assert property (disable iff (!rst_n) tries_count_reg <= 3'd4)
  else $error("more than four tries before a retrain");

  a_retrains_limit :
  assert property (disable iff (!rst_n) retrains_count_reg <= 2'd2)
  else $error("more than two retrains before fatal");

  a_retrain_cause :
  assert property (disable iff (!rst_n) retrain_event |-> due_last_reg && retrains_count_reg < 2'd2)
  else $error("retrain requested early or a third time");

  a_fatal_cause :
  assert property (disable iff (!rst_n) lrsm_fatal |-> due_last_reg && retrains_count_reg == 2'd2)
  else $error("fatal declared before two retrains");

  a_fatal_once :
  assert property (disable iff (!rst_n) lrsm_fatal |-> !fatal_seen_reg)
  else $error("lrsm_fatal pulsed twice");

  a_retrain_rise :
  assert property (disable iff (!rst_n) run && $rose(phy_retrain_req) |-> retrain_event)
  else $error("phy_retrain_req rose without retrain_event");

  a_retrain_event :
  assert property (disable iff (!rst_n) retrain_event |-> phy_retrain_req)
  else $error("retrain_event without phy_retrain_req");

  a_retrain_held :
  assert property (disable iff (!rst_n)
    run && phy_retrain_req && !phy_retrain_done |=> phy_retrain_req)
  else $error("phy_retrain_req dropped before phy_retrain_done");

  a_retrain_release :
  assert property (disable iff (!rst_n)
    run && phy_retrain_req && phy_retrain_done |=> !phy_retrain_req)
  else $error("phy_retrain_req held after phy_retrain_done");

  // Success
  a_corrected :
  assert property (disable iff (!rst_n) run && success |=> crc_corrected && !retry_open)
  else $error("retry not closed on delivery or idle match");

  a_corrected_cause :
  assert property (disable iff (!rst_n) crc_corrected |-> $past(success))
  else $error("crc_corrected without a successful retry");

  a_corrected_seq :
  assert property (disable iff (!rst_n) crc_corrected |-> crc_corrected_seq == opened_seq_reg)
  else $error("crc_corrected_seq %0d, retry opened at %0d", crc_corrected_seq, opened_seq_reg);

  // Quiet outside ACTIVE, but for a success on a verdict that lands there
  a_quiet :
  assert property (disable iff (!rst_n) run && !active && !init_timeout_event && !success |=>
      $stable(
      retry_open
  ) && !crc_corrected && !retrain_event && !lrsm_fatal)
  else $error("retry activity outside ACTIVE");

  // Note what led to a retrain
  reg [2:0] tries_last_reg;
  reg       init_timeout_last_reg;

  always @(posedge clk) begin
    tries_last_reg <= tries_count_reg;
    init_timeout_last_reg <= init_timeout_event;
  end

  // Cover retry outcomes and escalation
  c_retry_success :
  cover property (disable iff (!run) crc_corrected);

  c_bad_before_ack :
  cover property (disable iff (!run) active && retry_open && !ack_seen_reg && failed);

  c_replay_hit :
  cover property (disable iff (!run) active && retry_open && ack_seen_reg && failed);

  c_timeout_reissue :
  cover property (disable iff (!run) active && retry_open && timer_run_reg && timer_reg <= 16'd1 &&
      tries_count_reg != 3'd4 && !recovered && !link_activate);

  c_retrain_after_four_tries :
  cover property (disable iff (!run) retrain_event && tries_last_reg == 3'd4);

  c_retrain_init_timeout :
  cover property (disable iff (!run) retrain_event && init_timeout_last_reg);

  c_activate_tries_max :
  cover property (disable iff (!run) link_activate && retry_open && tries_count_reg == 3'd4);

  c_lrsm_fatal :
  cover property (disable iff (!run) lrsm_fatal);

endmodule

bind tlr_lrsm tlr_lrsm_sva #(.SEQ_W(SEQ_W)) u_sva (.*);
