// Formal property twins across the two link ends

module tlr_pair_props_sva #(
    parameter WINDOW = 64
) (
    input wire clk,

    // Sending end
    input wire         rst_n_tx,
    input wire         link_reset_tx,
    input wire [  2:0] link_state_tx,
    input wire [511:0] s_tx_data,
    input wire         s_tx_sof,
    input wire         s_tx_valid,
    input wire         s_tx_ready,
    input wire [ 15:0] retry_timeout_rx,

    // Receiving end
    input wire         rst_n_rx,
    input wire         link_reset_rx,
    input wire [  2:0] link_state_rx,
    input wire [511:0] m_rx_data,
    input wire         m_rx_sof,
    input wire         m_rx_valid,

    // Channel damage in either direction
    input int channel_delay,
    input int damage_count
);

  `include "tlr_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  // Stop checking for good at a reset, a link reset or a fatal error after
  // bring-up, because those may lose flits by design.
  bit armed = 1'b0;
  bit started = 1'b0;

  wire both_live = rst_n_tx && rst_n_rx && !link_reset_tx && !link_reset_rx;
  wire fatal = link_state_tx == LINK_FATAL || link_state_rx == LINK_FATAL;

  always @(posedge clk) begin
    if (!started && both_live) begin
      started <= 1'b1;
      armed <= 1'b1;
    end else if (started && (!both_live || fatal)) begin
      armed <= 1'b0;
    end
  end

  // Note the last cycle of damage or of a link out of ACTIVE
  longint cycle = 0;
  longint quiet_since = 0;
  int damage_seen = 0;

  wire unsettled = link_state_tx != LINK_ACTIVE || link_state_rx != LINK_ACTIVE ||
      damage_count != damage_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    damage_seen <= damage_count;
    if (unsettled) quiet_since <= cycle + 1;
  end

  // Queue every accepted flit with its payload and acceptance cycle
  bit [511:32] sent_payload[$];
  longint sent_cycle[$];
  bit [7:0] delivered = 8'd0;

  wire accept = armed && s_tx_valid && s_tx_ready && s_tx_sof;
  wire deliver = armed && m_rx_valid && m_rx_sof;

  always @(posedge clk) begin
    if (accept) begin
      sent_payload.push_back(s_tx_data[511:32]);
      sent_cycle.push_back(cycle);
    end
    if (deliver && sent_payload.size() != 0) begin
      void'(sent_payload.pop_front());
      void'(sent_cycle.pop_front());
      delivered <= delivered + 8'd1;
    end
  end

  wire pending = sent_payload.size() != 0;
  wire payload_match = pending && m_rx_data[511:32] == sent_payload[0];
  wire seq_match = m_rx_data[HDR_SEQ_LSB+:HDR_FIELD_W] == delivered;

  // Deliver every accepted flit once and in order
  a_p1_order :
  assert property (disable iff (!armed) deliver |-> payload_match && seq_match)
  else $error("delivered seq %0d is not accepted flit %0d (%0d pending)",
              m_rx_data[HDR_SEQ_LSB+:HDR_FIELD_W], delivered, sent_payload.size());

  // Deliver the oldest flit within a bound once the channel is quiet. The
  // bound allows one retry timeout for a lost request, three channel
  // crossings, a full window replayed at the PHY's pace and a flit-time margin.
  longint owed_since;
  longint bound;

  always @(*) begin
    owed_since = pending && sent_cycle[0] > quiet_since ? sent_cycle[0] : quiet_since;
    bound = longint'(retry_timeout_rx) + 3 * longint'(channel_delay) + 5 * WINDOW + 64;
  end

  a_p6_delivery :
  assert property (disable iff (!armed) pending && !unsettled |-> cycle - owed_since <= bound)
  else $error("oldest flit owed for %0d cycles, bound %0d", cycle - owed_since, bound);

endmodule

bind tlr_tb tlr_pair_props_sva #(
    .WINDOW(WINDOW)
) u_pair_props_ab (
    .clk             (clk),
    .rst_n_tx        (rst_n_a),
    .link_reset_tx   (u_a.link_reset),
    .link_state_tx   (u_a.link_state),
    .s_tx_data       (tx_data_a),
    .s_tx_sof        (tx_sof_a),
    .s_tx_valid      (tx_valid_a),
    .s_tx_ready      (tx_ready_a),
    .retry_timeout_rx(u_b.retry_timeout),
    .rst_n_rx        (rst_n_b),
    .link_reset_rx   (u_b.link_reset),
    .link_state_rx   (u_b.link_state),
    .m_rx_data       (rx_data_b),
    .m_rx_sof        (rx_sof_b),
    .m_rx_valid      (rx_valid_b),
    .channel_delay   (u_chan_ab.delay),
    .damage_count    (u_chan_ab.corrupted + u_chan_ab.dropped + u_chan_ab.cuts +
                      u_chan_ba.corrupted + u_chan_ba.dropped + u_chan_ba.cuts)
);

bind tlr_tb tlr_pair_props_sva #(
    .WINDOW(WINDOW)
) u_pair_props_ba (
    .clk             (clk),
    .rst_n_tx        (rst_n_b),
    .link_reset_tx   (u_b.link_reset),
    .link_state_tx   (u_b.link_state),
    .s_tx_data       (tx_data_b),
    .s_tx_sof        (tx_sof_b),
    .s_tx_valid      (tx_valid_b),
    .s_tx_ready      (tx_ready_b),
    .retry_timeout_rx(u_a.retry_timeout),
    .rst_n_rx        (rst_n_a),
    .link_reset_rx   (u_a.link_reset),
    .link_state_rx   (u_a.link_state),
    .m_rx_data       (rx_data_a),
    .m_rx_sof        (rx_sof_a),
    .m_rx_valid      (rx_valid_a),
    .channel_delay   (u_chan_ba.delay),
    .damage_count    (u_chan_ab.corrupted + u_chan_ab.dropped + u_chan_ab.cuts +
                      u_chan_ba.corrupted + u_chan_ba.dropped + u_chan_ba.cuts)
);
