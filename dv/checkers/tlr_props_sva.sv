// Formal property twins for one link end

module tlr_props_sva #(
    parameter SEQ_W = 8,
    parameter WINDOW = 64,
    parameter RETRY_BOUND = 5
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    input wire [2:0] link_state,

    input wire [511:0] m_rx_data,
    input wire         m_rx_sof,
    input wire         m_rx_valid,

    input wire [511:0] m_phy_tx_data,
    input wire         m_phy_tx_sof,
    input wire         m_phy_tx_valid,
    input wire         m_phy_tx_ready,

    input wire [SEQ_W-1:0] wr_ptr,
    input wire [SEQ_W-1:0] ack_ptr,
    input wire             ack_valid,
    input wire [SEQ_W-1:0] ack_seq,

    input wire       lrsm_req,
    input wire       tx_boundary,
    input wire [2:0] tx_sel
);

  `include "tlr_defs.vh"
  `include "tlr_fv_crc32.vh"

  localparam [CRC_W-1:0] CRC_START = 32'hFFFF_FFFF;

  default clocking cb @(posedge clk);
  endclocking

  wire live = rst_n && !link_reset;

  // Follow each delivered flit with its own CRC and number
  reg [1:0] rx_beat;
  reg rx_in_flit;
  reg [CRC_W-1:0] rx_crc;
  reg [SEQ_W-1:0] delivered;

  wire rx_last = !m_rx_sof && rx_beat == 2'd3;
  wire [CRC_W-1:0] rx_crc_next = fv_crc_bits(m_rx_sof ? CRC_START : rx_crc, m_rx_data,
                                             rx_last ? 480 : 512);

  always @(posedge clk) begin
    if (!live) begin
      rx_beat <= 2'd0;
      rx_in_flit <= 1'b0;
      delivered <= {SEQ_W{1'b0}};
    end else if (m_rx_valid) begin
      rx_crc <= rx_crc_next;
      rx_beat <= m_rx_sof ? 2'd1 : rx_beat + 2'd1;
      rx_in_flit <= m_rx_sof || (rx_in_flit && rx_beat != 2'd3);
      if (m_rx_sof) delivered <= delivered + 1'b1;
    end else if (link_state == LINK_FATAL) begin
      rx_in_flit <= 1'b0;
    end
  end

  // Deliver only checked, in-order protocol flits
  a_p2_header :
  assert property (disable iff (!live) m_rx_valid && m_rx_sof |->
      m_rx_data[HDR_TYPE_LSB+:HDR_TYPE_W] == TYPE_PROTOCOL && m_rx_data[HDR_SEQ_LSB+:SEQ_W] == delivered)
  else $error("m_rx flit of type %0d seq %0d, expected a protocol flit seq %0d",
              m_rx_data[HDR_TYPE_LSB+:HDR_TYPE_W], m_rx_data[HDR_SEQ_LSB+:SEQ_W], delivered);

  a_p2_beat_order :
  assert property (disable iff (!live) m_rx_valid |-> (m_rx_sof ? !rx_in_flit : rx_in_flit))
  else $error("m_rx beat out of flit order");

  a_p2_crc :
  assert property (disable iff (!live) m_rx_valid && rx_in_flit && rx_last |->
      ~rx_crc_next == m_rx_data[CRC_LSB+:CRC_W])
  else $error("m_rx flit with CRC %08x, computed %08x", m_rx_data[CRC_LSB+:CRC_W], ~rx_crc_next);

  // Free entries only up to an acknowledged number that was outstanding
  a_p3_ack_covers :
  assert property (disable iff (!live) $past(live) && ack_ptr != $past(ack_ptr) |->
      $past(ack_valid) && ack_ptr == $past(ack_seq) + 1'b1 &&
      $past(ack_seq - ack_ptr) < $past(wr_ptr - ack_ptr))
  else $error("ack_ptr moved from %0d to %0d without a covering acknowledge", $past(ack_ptr), ack_ptr);

  // Keep at most a window outstanding
  wire [SEQ_W-1:0] outstanding = wr_ptr - ack_ptr;

  a_p4_window :
  assert property (disable iff (!live) {1'b0, outstanding} <= WINDOW)
  else $error("%0d sequence numbers outstanding", outstanding);

  // Time a wanted retry request until its first beat leaves, stopping the
  // clock when the retry machine withdraws it before it is chosen
  wire active = live && link_state == LINK_ACTIVE;
  wire chosen = tx_boundary && tx_sel == SRC_RETRY_REQ;
  wire request_sent = m_phy_tx_valid && m_phy_tx_ready && m_phy_tx_sof &&
      m_phy_tx_data[HDR_TYPE_LSB+:HDR_TYPE_W] == TYPE_RETRY_REQ;
  wire phy_stall = m_phy_tx_valid && !m_phy_tx_ready;
  reg in_flight;
  reg [4:0] wait_count;

  always @(posedge clk) begin
    if (!active || request_sent) begin
      in_flight <= 1'b0;
      wait_count <= 5'd0;
    end else begin
      if (chosen) in_flight <= 1'b1;
      if (!in_flight && !lrsm_req && !chosen) begin
        wait_count <= 5'd0;
      end else if (!phy_stall && wait_count != 5'd31) begin
        wait_count <= wait_count + 5'd1;
      end
    end
  end

  a_p5_retry_bound :
  assert property (disable iff (!live) wait_count <= RETRY_BOUND)
  else $error("retry request waiting %0d cycles", wait_count);

endmodule

bind tlr_top tlr_props_sva #(
    .SEQ_W (SEQ_W),
    .WINDOW(WINDOW)
) u_props_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_reset    (link_reset),
    .link_state    (link_state),
    .m_rx_data     (m_rx_data),
    .m_rx_sof      (m_rx_sof),
    .m_rx_valid    (m_rx_valid),
    .m_phy_tx_data (m_phy_tx_data),
    .m_phy_tx_sof  (m_phy_tx_sof),
    .m_phy_tx_valid(m_phy_tx_valid),
    .m_phy_tx_ready(m_phy_tx_ready),
    .wr_ptr        (wr_ptr),
    .ack_ptr       (ack_ptr),
    .ack_valid     (rx_ack),
    .ack_seq       (rx_ack_seq),
    .lrsm_req      (lrsm_req),
    .tx_boundary   (tx_boundary),
    .tx_sel        (tx_sel)
);
