// Link state checker

module tlr_init_sva #(
    parameter [15:0] HOLDOFF_RESET = 16'd256
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    input wire phy_link_up,
    input wire phy_retrain_req,
    input wire phy_retrain_done,

    input wire rx_init,
    input wire rx_noninit,
    input wire rx_fresh,
    input wire rx_phase,

    input wire       tx_boundary,
    input wire [2:0] tx_sel,

    input wire [15:0] init_holdoff,

    input wire fatal_retry,
    input wire fatal_req_window,
    input wire fatal_ack_range,
    input wire fatal_init_window,
    input wire fatal_ecc,

    input wire [2:0] link_state,
    input wire       link_fatal,
    input wire       rx_open,
    input wire       init_fresh,
    input wire       init_phase,
    input wire       link_activate,
    input wire       init_timeout_event,
    input wire       fatal_event,
    input wire [3:0] fatal_cause
);

  `include "tlr_defs.vh"

  wire in_down = link_state == LINK_DOWN;
  wire in_init = link_state == LINK_INIT;
  wire in_active = link_state == LINK_ACTIVE;
  wire in_retrain = link_state == LINK_RETRAIN;
  wire in_fatal = link_state == LINK_FATAL;

  wire [4:0] fatal_input_bits = {
    fatal_retry, fatal_req_window, fatal_ack_range, fatal_init_window, fatal_ecc
  };
  wire fatal_input = fatal_retry || fatal_req_window || fatal_ack_range || fatal_init_window ||
      fatal_ecc;
  wire quiet = phy_link_up && !phy_retrain_req && !fatal_input && !link_reset;

  // Model the peer-heard flag
  reg peer_heard;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      peer_heard <= 1'b0;
    end else if (rx_noninit) begin
      peer_heard <= 1'b1;
    end
  end

  // Model the protocol flit sent flag
  reg sent_new;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      sent_new <= 1'b0;
    end else if (tx_boundary && tx_sel == SRC_NEW) begin
      sent_new <= 1'b1;
    end
  end

  // Model the phase 1 sent flag
  reg  phase1_sent;
  wire phase1_send = tx_boundary && (tx_sel == SRC_INIT) && init_phase && in_init;

  always @(posedge clk) begin
    if (!rst_n || link_reset || !in_init) begin
      phase1_sent <= 1'b0;
    end else if (phase1_send) begin
      phase1_sent <= 1'b1;
    end
  end

  // Find the lowest requested cause
  reg [3:0] cause_low;
  wire fresh_checked = rx_init && rx_fresh && !init_fresh && (in_init || (in_active && !rx_phase));
  wire committed = peer_heard || sent_new;
  wire peer_reset = fresh_checked && committed;
  wire causes_together = rst_n && !link_reset && !in_fatal &&
      $countones({fatal_input_bits, peer_reset}) > 1;

  always @(*) begin
    if (fatal_retry) begin
      cause_low = CAUSE_RETRY_EXHAUSTED;
    end else if (fatal_req_window) begin
      cause_low = CAUSE_REQ_WINDOW;
    end else if (fatal_ack_range) begin
      cause_low = CAUSE_ACK_RANGE;
    end else if (fatal_init_window) begin
      cause_low = CAUSE_INIT_WINDOW;
    end else if (peer_reset) begin
      cause_low = CAUSE_PEER_RESET;
    end else if (fatal_ecc) begin
      cause_low = CAUSE_ECC;
    end else begin
      cause_low = CAUSE_NONE;
    end
  end

  // Age the last reset
  reg [INIT_HOLDOFF_W:0] holdoff_age;
  reg [INIT_HOLDOFF_W-1:0] holdoff_length;

  always @(posedge clk) begin
    if (!rst_n) begin
      holdoff_age <= 1;
      holdoff_length <= HOLDOFF_RESET;
    end else if (link_reset) begin
      holdoff_age <= 1;
      holdoff_length <= init_holdoff;
    end else if (holdoff_age != {(INIT_HOLDOFF_W + 1) {1'b1}}) begin
      holdoff_age <= holdoff_age + 1'b1;
    end
  end

  // A verdict comes two cycles after the flit's last beat, so the hold-off
  // covers verdicts up to one cycle past its length.
  wire holding = holdoff_age <= {1'b0, holdoff_length} + 1'b1;

  // Flag the first cycle after a reset
  reg after_reset;

  always @(posedge clk) begin
    after_reset <= !rst_n || link_reset;
  end

  // Check states and transitions
  a_state_range :
  assert property (@(posedge clk) disable iff (!rst_n) link_state <= LINK_FATAL);

  a_reset_to_down :
  assert property (@(posedge clk) disable iff (!rst_n) after_reset |-> in_down);

  a_down_next :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      in_down |=> in_down || in_init || in_fatal);

  a_init_from :
  assert property (@(posedge clk) disable iff (!rst_n) in_init && !after_reset && !$past(
      in_init
  ) |-> $past(
      in_down
  ) || $past(
      in_retrain
  ) || $past(
      in_active
  ));

  a_active_from :
  assert property (@(posedge clk) disable iff (!rst_n) in_active && !after_reset && !$past(
      in_active
  ) |-> $past(
      in_init
  ));

  a_retrain_from :
  assert property (@(posedge clk) disable iff (!rst_n) in_retrain && !after_reset && !$past(
      in_retrain
  ) |-> ($past(
      in_init
  ) || $past(
      in_active
  )) && $past(
      phy_retrain_req
  ));

  // Hold retrain only while the request stands, because after an answer in the request's
  // first cycle the link leaves retrain on seeing the request low
  a_retrain_exit :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      in_retrain && phy_link_up && phy_retrain_req && !phy_retrain_done && !fatal_input
      |=> in_retrain);

  // Leave retrain in the cycle after the request is seen low
  a_retrain_leave :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      in_retrain && phy_link_up && !phy_retrain_req && !fatal_input && !peer_reset |=> in_init);

  a_link_down :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      !in_fatal && !phy_link_up && !fatal_input && !peer_reset |=> in_down);

  // Hold fatal until link reset
  a_fatal_hold :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) in_fatal |=> in_fatal);

  a_fatal_output :
  assert property (@(posedge clk) link_fatal == in_fatal);

  a_fatal_cause_set :
  assert property (@(posedge clk) disable iff (!rst_n) in_fatal == (fatal_cause != CAUSE_NONE));

  a_fatal_cause_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_fatal && $past(
      in_fatal
  ) && !after_reset |-> fatal_cause == $past(
      fatal_cause
  ));

  a_fatal_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !after_reset |-> fatal_event == (in_fatal && !$past(
      in_fatal
  )));

  a_fatal_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) fatal_event |-> fatal_cause == $past(
      cause_low
  ));

  a_fatal_entry :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      !in_fatal && (fatal_input || peer_reset) |=> in_fatal);

  // Check the init exchange
  a_open :
  assert property (@(posedge clk) disable iff (!rst_n) rx_open == (in_active || (in_init && init_phase)));

  a_active_ignores_phase1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_active && rx_init && rx_phase && quiet |=> in_active);

  a_active_phase0_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_active && rx_init && !rx_phase && !peer_reset && quiet |=> in_init && init_phase);

  a_active_fresh_phase0_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_active && rx_init && !rx_phase && rx_fresh && !peer_reset && quiet |=> init_fresh);

  a_init_fresh_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_init && fresh_checked && !committed && quiet |=>
      (in_init && init_fresh && init_phase) || link_activate);

  a_init_fresh_fatal :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_init && !init_fresh && rx_init && rx_fresh && rx_phase && committed && !link_reset |=>
      in_fatal);

  a_fresh_ignores_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_init && init_fresh && !init_phase && rx_init && !rx_fresh && quiet |=> !init_phase);

  a_phase_rise :
  assert property (@(posedge clk) disable iff (!rst_n) in_init && $past(
      in_init
  ) && init_phase && !$past(
      init_phase
  ) |-> $past(
      rx_init
  ));

  a_activate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) link_activate |-> in_active && $past(
      in_init
  ) && !init_fresh);

  a_activate_after_phase1 :
  assert property (@(posedge clk) disable iff (!rst_n) link_activate |-> $past(
      phase1_sent || phase1_send
  ));

  a_activate_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) in_active && $past(
      in_init
  ) && !after_reset |-> link_activate);

  a_fresh_rise :
  assert property (@(posedge clk) disable iff (!rst_n) init_fresh && !$past(
      init_fresh
  ) && !after_reset |-> $past(
      fresh_checked
  ));

  a_fresh_rise_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n) init_fresh && !$past(
      init_fresh
  ) && !after_reset |-> $past(
      !committed
  ));

  // Check the hold-off after a link reset
  a_holdoff_unheard :
  assert property (@(posedge clk) disable iff (!rst_n)
      holding |-> init_fresh && !init_phase && !in_active && !in_fatal);

  a_holdoff_drops_init :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      holding && rx_init |=> !init_phase && init_fresh);

  a_holdoff_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      !holding && in_init && init_fresh && !init_phase && rx_init && rx_fresh && quiet |=>
      init_phase);

  // Forbid a timeout while fresh
  a_timeout_not_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) init_timeout_event |-> $past(
      in_init && !init_fresh
  ));

  // Keep the state of the last cycle
  reg [2:0] state_last;

  always @(posedge clk) begin
    state_last <= link_state;
  end

  wire moved = rst_n && !after_reset;
  wire from_down = moved && state_last == LINK_DOWN;
  wire from_init = moved && state_last == LINK_INIT;
  wire from_active = moved && state_last == LINK_ACTIVE;
  wire from_retrain = moved && state_last == LINK_RETRAIN;

  // Cover every link state transition
  c_down_to_init :
  cover property (@(posedge clk) from_down && in_init);

  c_init_to_active :
  cover property (@(posedge clk) from_init && in_active);

  c_init_to_down :
  cover property (@(posedge clk) from_init && in_down);

  c_init_to_retrain :
  cover property (@(posedge clk) from_init && in_retrain);

  c_init_to_fatal :
  cover property (@(posedge clk) from_init && in_fatal);

  c_active_to_init :
  cover property (@(posedge clk) from_active && in_init);

  c_active_to_down :
  cover property (@(posedge clk) from_active && in_down);

  c_active_to_retrain :
  cover property (@(posedge clk) from_active && in_retrain);

  c_active_to_fatal :
  cover property (@(posedge clk) from_active && in_fatal);

  c_retrain_to_init :
  cover property (@(posedge clk) from_retrain && in_init);

  c_retrain_to_down :
  cover property (@(posedge clk) from_retrain && in_down);

  c_fatal_to_down :
  cover property (@(posedge clk) rst_n && state_last == LINK_FATAL && in_down);

  // Cover every fatal cause
  c_fatal_retry_exhausted :
  cover property (@(posedge clk) rst_n && fatal_event && fatal_cause == CAUSE_RETRY_EXHAUSTED);

  c_fatal_req_window :
  cover property (@(posedge clk) rst_n && fatal_event && fatal_cause == CAUSE_REQ_WINDOW);

  c_fatal_ack_range :
  cover property (@(posedge clk) rst_n && fatal_event && fatal_cause == CAUSE_ACK_RANGE);

  c_fatal_init_window :
  cover property (@(posedge clk) rst_n && fatal_event && fatal_cause == CAUSE_INIT_WINDOW);

  c_fatal_peer_reset :
  cover property (@(posedge clk) rst_n && fatal_event && fatal_cause == CAUSE_PEER_RESET);

  c_fatal_ecc :
  cover property (@(posedge clk) rst_n && fatal_event && fatal_cause == CAUSE_ECC);

  c_fatal_causes_together :
  cover property (@(posedge clk) causes_together);

  // Cover the init exchange cases
  c_init_timeout :
  cover property (@(posedge clk) rst_n && init_timeout_event);

  c_active_ignores_phase1 :
  cover property (@(posedge clk) in_active && rx_init && rx_phase && quiet);

  c_active_phase0_restart :
  cover property (@(posedge clk) in_active && rx_init && !rx_phase && !peer_reset && quiet);

  c_fresh_again :
  cover property (@(posedge clk) moved && init_fresh && !$past(init_fresh));

  // Cover a stale phase 1 init flit dropped in a hold-off
  c_holdoff_drops_phase1 :
  cover property (@(posedge clk) rst_n && !link_reset && holding && rx_init && rx_fresh && rx_phase);

endmodule

bind tlr_init tlr_init_sva #(
    .HOLDOFF_RESET(HOLDOFF_RESET)
) u_init_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .link_reset        (link_reset),
    .phy_link_up       (phy_link_up),
    .phy_retrain_req   (phy_retrain_req),
    .phy_retrain_done  (phy_retrain_done),
    .rx_init           (rx_init),
    .rx_noninit        (rx_noninit),
    .rx_fresh          (rx_fresh),
    .rx_phase          (rx_phase),
    .tx_boundary       (tx_boundary),
    .tx_sel            (tx_sel),
    .init_holdoff      (init_holdoff),
    .fatal_retry       (fatal_retry),
    .fatal_req_window  (fatal_req_window),
    .fatal_ack_range   (fatal_ack_range),
    .fatal_init_window (fatal_init_window),
    .fatal_ecc         (fatal_ecc),
    .link_state        (link_state),
    .link_fatal        (link_fatal),
    .rx_open           (rx_open),
    .init_fresh        (init_fresh),
    .init_phase        (init_phase),
    .link_activate     (link_activate),
    .init_timeout_event(init_timeout_event),
    .fatal_event       (fatal_event),
    .fatal_cause       (fatal_cause)
);
