// Receive check harness

module tlr_fv_rx (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    input wire [2:0] link_state,
    input wire       rx_open,

    input wire        s_phy_rx_sof,
    input wire        s_phy_rx_valid,
    input wire [ 7:0] rx_head,
    input wire [31:0] rx_crc_error
);

  localparam SEQ_W = 4;
  localparam WINDOW = 4;
  localparam [3:0] TYPE_PROTOCOL = 4'h1;
  localparam [2:0] LINK_FATAL = 3'd4;

  `include "tlr_fv_crc32.vh"

  // Start in reset
  reg started = 1'b0;
  reg fatal_reg;

  always @(posedge clk) started <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n || link_reset) fatal_reg <= 1'b0;
    else if (link_state == LINK_FATAL) fatal_reg <= 1'b1;
  end

  // Keep FATAL until a reset, as the link state machine does
  always @(*) begin
    if (!started) assume (!rst_n);
    assume (link_state <= LINK_FATAL);
    if (fatal_reg) assume (link_state == LINK_FATAL);
  end

  // Send flits of a free type and number with the right CRC plus a free error
  reg [1:0] send_beat_reg;
  reg [7:0] send_head_reg;

  wire [511:0] first_beat = {504'd0, rx_head};
  wire send_last = !s_phy_rx_sof && send_beat_reg == 2'd3;
  wire [511:0] s_phy_rx_data = s_phy_rx_sof ? first_beat :
      (send_last ? {fv_crc_flit({{(4*FV_VAR_W-8){1'b0}}, send_head_reg}) ^ rx_crc_error, 480'd0} : 512'd0);

  always @(posedge clk) begin
    if (s_phy_rx_valid) begin
      send_beat_reg <= s_phy_rx_sof ? 2'd1 : send_beat_reg + 2'd1;
      if (s_phy_rx_sof) send_head_reg <= rx_head;
    end
  end

  wire [511:0] m_rx_data;
  wire         m_rx_sof;
  wire         m_rx_valid;

  tlr_rx #(
      .SEQ_W (SEQ_W),
      .WINDOW(WINDOW)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_reset    (link_reset),
      .s_phy_rx_data (s_phy_rx_data),
      .s_phy_rx_sof  (s_phy_rx_sof),
      .s_phy_rx_valid(s_phy_rx_valid),
      .m_rx_data     (m_rx_data),
      .m_rx_sof      (m_rx_sof),
      .m_rx_valid    (m_rx_valid),
      .link_state    (link_state),
      .rx_open       (rx_open),
      .rx_bad        (),
      .rx_deliver    (),
      .rx_lost       (),
      .rx_idle_match (),
      .rx_retry_req  (),
      .rx_retry_ack  (),
      .rx_init       (),
      .rx_noninit    (),
      .rx_ack        (),
      .rx_seq        (),
      .rx_ack_seq    (),
      .rx_fresh      (),
      .rx_phase      (),
      .rx_expected   (),
      .rx_ack_valid  ()
  );

  // Collect the bits of each delivered flit that can differ from zero
  reg [1:0] beat_reg;
  reg in_flit_reg;
  reg [3*FV_VAR_W-1:0] bits_reg;
  reg [SEQ_W-1:0] delivered_reg;

  wire [FV_VAR_W-1:0] beat_bits = {m_rx_data[511:480], m_rx_data[FV_HEAD_W-1:0]};
  wire last_beat = !m_rx_sof && beat_reg == 2'd3;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      beat_reg <= 2'd0;
      in_flit_reg <= 1'b0;
      delivered_reg <= {SEQ_W{1'b0}};
    end else if (m_rx_valid) begin
      beat_reg <= m_rx_sof ? 2'd1 : beat_reg + 2'd1;
      in_flit_reg <= m_rx_sof || (in_flit_reg && beat_reg != 2'd3);
      case (m_rx_sof ? 2'd0 : beat_reg)
        2'd0: bits_reg[FV_VAR_W-1:0] <= beat_bits;
        2'd1: bits_reg[2*FV_VAR_W-1:FV_VAR_W] <= beat_bits;
        default: bits_reg[3*FV_VAR_W-1:2*FV_VAR_W] <= beat_bits;
      endcase
      if (m_rx_sof) begin
        delivered_reg <= delivered_reg + 1'b1;
      end
    end else if (link_state == LINK_FATAL) begin
      in_flit_reg <= 1'b0;
    end
  end

  // Check type and number on beat 0, the beat order, and the CRC on beat 3
  wire head_ok = m_rx_data[3:0] == TYPE_PROTOCOL && m_rx_data[4+:SEQ_W] == delivered_reg;
  wire order_ok = m_rx_sof ? !in_flit_reg : in_flit_reg;
  wire crc_ok = !(in_flit_reg && last_beat) ||
      fv_crc_flit({32'd0, m_rx_data[FV_HEAD_W-1:0], bits_reg}) == m_rx_data[511:480];

  always @(posedge clk) begin
    if (started && rst_n && m_rx_valid) begin
      p2_header : assert (!m_rx_sof || head_ok);
      p2_beat_order : assert (order_ok);
      p2_crc : assert (crc_ok);
    end
  end

  // Witness a delivery after a bad flit, which the reach task must find
  reg bad_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) bad_seen_reg <= 1'b0;
    else if (u_rx.rx_bad) bad_seen_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (started && rst_n) w_delivery_after_bad : assert (!(m_rx_valid && m_rx_sof && bad_seen_reg));
  end

endmodule
