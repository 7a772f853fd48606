// Receive path checker

module tlr_rx_sva #(
    parameter SEQ_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    input wire       m_rx_sof,
    input wire       m_rx_valid,
    input wire [2:0] link_state,

    input wire             rx_bad,
    input wire             rx_deliver,
    input wire             rx_lost,
    input wire             rx_idle_match,
    input wire             rx_retry_req,
    input wire             rx_retry_ack,
    input wire             rx_init,
    input wire             rx_noninit,
    input wire             rx_ack,
    input wire [SEQ_W-1:0] rx_expected,
    input wire             rx_ack_valid,

    // Hold buffer internals
    input wire       hold_wr_en,
    input wire       hold_wr_slot,
    input wire       deliver_next,
    input wire       out_busy,
    input wire       out_slot,
    input wire [1:0] out_beat,

    // Framing and header internals
    input wire flit_cut,
    input wire flit_done,
    input wire stray_report,
    input wire crc_good,
    input wire hdr_known,
    input wire hdr_protocol,
    input wire hdr_retry_req,
    input wire hdr_retry_ack,
    input wire hdr_in_order,
    input wire hdr_duplicate,
    input wire flit_open
);

  `include "tlr_defs.vh"

  wire fatal = link_state == LINK_FATAL;
  wire abort = !rst_n || link_reset || fatal;

  // Track the m_rx beat position
  reg [1:0] m_rx_beat;

  always @(posedge clk) begin
    if (abort) begin
      m_rx_beat <= 2'd0;
    end else if (m_rx_valid) begin
      m_rx_beat <= m_rx_beat + 2'd1;
    end
  end

  // Track hold slots waiting for delivery
  reg [1:0] slot_waiting;

  always @(posedge clk) begin
    if (abort) begin
      slot_waiting <= 2'b00;
    end else begin
      if (out_busy && (out_beat == 2'd3)) begin
        slot_waiting[out_slot] <= 1'b0;
      end
      if (deliver_next) begin
        slot_waiting[hold_wr_slot] <= 1'b1;
      end
    end
  end

  // Group the verdicts
  wire [6:0] verdict_class = {
    rx_bad, rx_deliver, rx_lost, rx_idle_match, rx_retry_req, rx_retry_ack, rx_init
  };
  wire any_event = (|verdict_class) || rx_noninit || rx_ack;

  // Check m_rx framing
  a_m_rx_sof_first :
  assert property (@(posedge clk) disable iff (abort) m_rx_valid |-> (m_rx_sof == (m_rx_beat == 2'd0)));

  a_m_rx_back_to_back :
  assert property (@(posedge clk) disable iff (abort) (m_rx_beat != 2'd0) |-> m_rx_valid);

  // Deliver only after a good verdict
  a_m_rx_quiet_in_reset :
  assert property (@(posedge clk) abort |-> !m_rx_valid);

  a_m_rx_after_deliver :
  assert property (@(posedge clk) disable iff (!rst_n) m_rx_valid && m_rx_sof |-> $past(
      rx_deliver
  ));

  a_deliver_starts_m_rx :
  assert property (@(posedge clk) disable iff (!rst_n) rx_deliver |=> (m_rx_valid && m_rx_sof) || abort);

  // Allow one verdict class per flit
  a_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(verdict_class));

  a_noninit_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_deliver || rx_lost || rx_idle_match || rx_retry_req || rx_retry_ack || rx_ack)
      |-> rx_noninit);

  a_noninit_good :
  assert property (@(posedge clk) disable iff (!rst_n) rx_noninit |-> !rx_bad && !rx_init);

  a_no_event_in_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |-> !any_event);

  // Move the expected number only on delivery. The link reset cycle gates the
  // delivery off but can still step the number, which the reset then clears.
  a_expected_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_reset
  ) && !link_reset && $past(
      rst_n
  ) && !fatal |-> rx_expected == $past(
      rx_expected
  ) + {{(SEQ_W - 1) {1'b0}}, rx_deliver});

  a_ack_valid_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_reset
  ) && $past(
      rst_n
  ) && !fatal && !$past(
      rx_ack_valid
  ) && rx_ack_valid |-> rx_deliver);

  a_ack_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_reset
  ) && $past(
      rst_n
  ) && $past(
      rx_ack_valid
  ) |-> rx_ack_valid);

  // Keep hold writes off waiting flits
  a_hold_no_overwrite :
  assert property (@(posedge clk) disable iff (abort) hold_wr_en |-> !slot_waiting[hold_wr_slot]);

  a_hold_one_delivery :
  assert property (@(posedge clk) disable iff (abort) deliver_next |-> !out_busy || (out_beat == 2'd3));

  // Cover framing errors and bad flits
  wire flit_bad_crc = flit_done && !crc_good;

  c_rx_cut_flit :
  cover property (@(posedge clk) flit_cut);

  c_rx_stray_beat :
  cover property (@(posedge clk) stray_report);

  c_rx_bad_crc :
  cover property (@(posedge clk) flit_bad_crc);

  c_rx_reserved_type :
  cover property (@(posedge clk) flit_done && crc_good && !hdr_known);

  c_rx_corrupt_retry_req :
  cover property (@(posedge clk) flit_bad_crc && hdr_retry_req);

  c_rx_corrupt_retry_ack :
  cover property (@(posedge clk) flit_bad_crc && hdr_retry_ack);

  // Cover the sequence verdicts
  c_rx_duplicate :
  cover property (@(posedge clk) flit_open && hdr_protocol && !hdr_in_order && hdr_duplicate);

  c_rx_lost :
  cover property (@(posedge clk) rx_lost);

  c_rx_idle_match :
  cover property (@(posedge clk) rx_idle_match);

endmodule

bind tlr_rx tlr_rx_sva #(
    .SEQ_W(SEQ_W)
) u_rx_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_reset   (link_reset),
    .m_rx_sof     (m_rx_sof),
    .m_rx_valid   (m_rx_valid),
    .link_state   (link_state),
    .rx_bad       (rx_bad),
    .rx_deliver   (rx_deliver),
    .rx_lost      (rx_lost),
    .rx_idle_match(rx_idle_match),
    .rx_retry_req (rx_retry_req),
    .rx_retry_ack (rx_retry_ack),
    .rx_init      (rx_init),
    .rx_noninit   (rx_noninit),
    .rx_ack       (rx_ack),
    .rx_expected  (rx_expected),
    .rx_ack_valid (rx_ack_valid),
    .hold_wr_en   (hold_wr_en),
    .hold_wr_slot (hold_wr_slot_reg),
    .deliver_next (deliver_next),
    .out_busy     (out_busy_reg),
    .out_slot     (out_slot_reg),
    .out_beat     (out_beat_reg),
    .flit_cut     (flit_cut),
    .flit_done    (flit_done),
    .stray_report (stray_report),
    .crc_good     (crc_good),
    .hdr_known    (hdr_known_reg),
    .hdr_protocol (hdr_protocol_reg),
    .hdr_retry_req(hdr_retry_req_reg),
    .hdr_retry_ack(hdr_retry_ack_reg),
    .hdr_in_order (hdr_in_order_reg),
    .hdr_duplicate(hdr_duplicate_reg),
    .flit_open    (flit_open)
);
