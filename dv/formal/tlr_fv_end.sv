// Single link end harness

module tlr_fv_end (
    input wire clk,
    input wire rst_n,

    input wire packer_offer,

    input wire phy_link_up,
    input wire phy_retrain_done,
    input wire m_phy_tx_ready,

    input wire        s_phy_rx_sof,
    input wire        s_phy_rx_valid,
    input wire [23:0] rx_head,
    input wire        rx_corrupt
);

  localparam SEQ_W = 4;
  localparam WINDOW = 4;
  localparam RETRY_BOUND = 5;
  localparam [3:0] TYPE_RETRY_REQ = 4'h3;
  localparam [2:0] LINK_ACTIVE = 3'd2;
  localparam [2:0] SRC_RETRY_REQ = 3'd1;

  `include "tlr_fv_crc32.vh"

  // Start in reset
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Offer four-beat flits, holding valid to the last beat
  reg [1:0] packer_beat_reg;
  wire s_tx_valid = packer_offer || packer_beat_reg != 2'd0;
  wire s_tx_sof = packer_beat_reg == 2'd0;
  wire s_tx_ready;

  always @(posedge clk) begin
    if (!rst_n) packer_beat_reg <= 2'd0;
    else if (s_tx_valid && s_tx_ready) packer_beat_reg <= packer_beat_reg + 2'd1;
  end

  // Receive flits of a free header with the right CRC, or with one CRC bit inverted
  reg [1:0] rx_beat_reg;
  reg [23:0] rx_head_reg;

  always @(posedge clk) begin
    if (s_phy_rx_valid) begin
      rx_beat_reg <= s_phy_rx_sof ? 2'd1 : rx_beat_reg + 2'd1;
      if (s_phy_rx_sof) rx_head_reg <= rx_head;
    end
  end

  wire rx_last = !s_phy_rx_sof && rx_beat_reg == 2'd3;
  wire [31:0] rx_crc = fv_crc_flit({{(4*FV_VAR_W-24){1'b0}}, rx_head_reg}) ^ {31'd0, rx_corrupt};
  wire [511:0] s_phy_rx_data = s_phy_rx_sof ? {488'd0, rx_head} : (rx_last ? {rx_crc, 480'd0} : 512'd0);
  wire [511:0] m_phy_tx_data;
  wire         m_phy_tx_sof;
  wire         m_phy_tx_valid;

  tlr_top #(
      .SEQ_W        (SEQ_W),
      .WINDOW       (WINDOW),
      .HOLDOFF_RESET(16'd0)
  ) u_top (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tx_data       (512'd0),
      .s_tx_sof        (s_tx_sof),
      .s_tx_valid      (s_tx_valid),
      .s_tx_ready      (s_tx_ready),
      .m_phy_tx_data   (m_phy_tx_data),
      .m_phy_tx_sof    (m_phy_tx_sof),
      .m_phy_tx_valid  (m_phy_tx_valid),
      .m_phy_tx_ready  (m_phy_tx_ready),
      .s_phy_rx_data   (s_phy_rx_data),
      .s_phy_rx_sof    (s_phy_rx_sof),
      .s_phy_rx_valid  (s_phy_rx_valid),
      .m_rx_data       (),
      .m_rx_sof        (),
      .m_rx_valid      (),
      .phy_link_up     (phy_link_up),
      .phy_retrain_done(phy_retrain_done),
      .phy_retrain_req (),
      .s_apb_psel      (1'b0),
      .s_apb_penable   (1'b0),
      .s_apb_pwrite    (1'b0),
      .s_apb_paddr     (12'd0),
      .s_apb_pwdata    (32'd0),
      .s_apb_pstrb     (4'd0),
      .s_apb_pprot     (3'd0),
      .s_apb_prdata    (),
      .s_apb_pready    (),
      .s_apb_pslverr   (),
      .irq             ()
  );

  // Outstanding numbers
  wire [SEQ_W-1:0] outstanding = u_top.wr_ptr - u_top.ack_ptr;

  // Time a wanted retry request until its first beat leaves. A request that
  // the retry machine withdraws before it is chosen (on success, or when the
  // init replay takes its place at activation) stops the clock, and so do PHY
  // stall cycles.
  wire active = rst_n && u_top.link_state == LINK_ACTIVE;
  wire chosen = u_top.tx_boundary && u_top.tx_sel == SRC_RETRY_REQ;
  wire request_sent = m_phy_tx_valid && m_phy_tx_ready && m_phy_tx_sof &&
      m_phy_tx_data[3:0] == TYPE_RETRY_REQ;
  wire phy_stall = m_phy_tx_valid && !m_phy_tx_ready;
  reg in_flight_reg;
  reg [4:0] wait_count_reg;

  always @(posedge clk) begin
    if (!active || request_sent) begin
      in_flight_reg <= 1'b0;
      wait_count_reg <= 5'd0;
    end else begin
      if (chosen) in_flight_reg <= 1'b1;
      if (!in_flight_reg && !u_top.lrsm_req && !chosen) begin
        wait_count_reg <= 5'd0;
      end else if (!phy_stall && wait_count_reg != 5'd31) begin
        wait_count_reg <= wait_count_reg + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      p4_window : assert (outstanding <= WINDOW);
      p5_retry_bound : assert (wait_count_reg <= RETRY_BOUND);
    end
  end

  // Witness a retry request leaving while the window is full and the packer
  // is held off, which the reach task must find
  always @(posedge clk) begin
    if (started && rst_n) begin
      w_request_while_full : assert (!(request_sent && u_top.window_full && s_tx_valid && !s_tx_ready));
    end
  end

endmodule
