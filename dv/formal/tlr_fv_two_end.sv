// Two link ends joined by lossy channels

module tlr_fv_two_end #(
    parameter SEQ_W = 4,
    parameter WINDOW = 4,
    parameter [31:0] RETRY_TIMEOUT = 32'd16,
    parameter [31:0] INIT_TIMEOUT = 32'd48,
    parameter [15:0] HOLDOFF_RESET
) (
    input wire clk,
    input wire rst_n,

    // Packers
    input  wire         offer_a,
    input  wire         offer_b,
    input  wire [511:0] tx_data_a,
    input  wire [511:0] tx_data_b,
    output wire         tx_sof_a,
    output wire         tx_sof_b,
    output wire         accept_a,
    output wire         accept_b,
    output wire [  7:0] accepted_a,
    output wire [  7:0] accepted_b,

    // Channel faults and PHY
    input  wire ready_a,
    input  wire ready_b,
    input  wire drop_ab,
    input  wire drop_ba,
    input  wire corrupt_ab,
    input  wire corrupt_ba,
    input  wire retrain_done_a,
    input  wire retrain_done_b,
    output wire retrain_req_a,
    output wire retrain_req_b,

    // Deliveries
    output wire [511:0] rx_data_a,
    output wire [511:0] rx_data_b,
    output wire         deliver_a,
    output wire         deliver_b,
    output wire [  7:0] delivered_a,
    output wire [  7:0] delivered_b
);

  localparam [11:0] REG_RETRY_TIMEOUT = 12'h008;
  localparam [11:0] REG_INIT_TIMEOUT = 12'h00C;

  // Program short timeouts on both ends after reset
  reg [2:0] apb_step_reg;
  wire apb_busy = rst_n && apb_step_reg < 3'd4;
  wire apb_access = apb_step_reg[0];
  wire [11:0] apb_addr = apb_step_reg[1] ? REG_INIT_TIMEOUT : REG_RETRY_TIMEOUT;
  wire [31:0] apb_data = apb_step_reg[1] ? INIT_TIMEOUT : RETRY_TIMEOUT;

  always @(posedge clk) begin
    if (!rst_n) apb_step_reg <= 3'd0;
    else if (apb_busy) apb_step_reg <= apb_step_reg + 3'd1;
  end

  // Count packer beats and accepted flits
  reg [1:0] beat_a_reg;
  reg [1:0] beat_b_reg;
  reg [7:0] accepted_a_reg;
  reg [7:0] accepted_b_reg;
  wire tx_valid_a = offer_a || beat_a_reg != 2'd0;
  wire tx_valid_b = offer_b || beat_b_reg != 2'd0;
  wire tx_ready_a;
  wire tx_ready_b;
  wire take_a = tx_valid_a && tx_ready_a;
  wire take_b = tx_valid_b && tx_ready_b;

  assign tx_sof_a = beat_a_reg == 2'd0;
  assign tx_sof_b = beat_b_reg == 2'd0;
  assign accept_a = take_a && tx_sof_a;
  assign accept_b = take_b && tx_sof_b;
  assign accepted_a = accepted_a_reg;
  assign accepted_b = accepted_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_a_reg <= 2'd0;
      beat_b_reg <= 2'd0;
      accepted_a_reg <= 8'd0;
      accepted_b_reg <= 8'd0;
    end else begin
      if (take_a) beat_a_reg <= beat_a_reg + 2'd1;
      if (take_b) beat_b_reg <= beat_b_reg + 2'd1;
      if (accept_a) accepted_a_reg <= accepted_a_reg + 8'd1;
      if (accept_b) accepted_b_reg <= accepted_b_reg + 8'd1;
    end
  end

  // Channels
  wire [511:0] phy_tx_data_a;
  wire [511:0] phy_tx_data_b;
  wire phy_tx_sof_a;
  wire phy_tx_sof_b;
  wire phy_tx_valid_a;
  wire phy_tx_valid_b;
  wire [511:0] chan_data_ab;
  wire [511:0] chan_data_ba;
  wire chan_sof_ab;
  wire chan_sof_ba;
  wire chan_valid_ab;
  wire chan_valid_ba;

  tlr_fv_channel u_chan_ab (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (phy_tx_data_a),
      .in_sof   (phy_tx_sof_a),
      .in_valid (phy_tx_valid_a && ready_a),
      .drop     (drop_ab),
      .corrupt  (corrupt_ab),
      .out_data (chan_data_ab),
      .out_sof  (chan_sof_ab),
      .out_valid(chan_valid_ab)
  );

  tlr_fv_channel u_chan_ba (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (phy_tx_data_b),
      .in_sof   (phy_tx_sof_b),
      .in_valid (phy_tx_valid_b && ready_b),
      .drop     (drop_ba),
      .corrupt  (corrupt_ba),
      .out_data (chan_data_ba),
      .out_sof  (chan_sof_ba),
      .out_valid(chan_valid_ba)
  );

  // Link ends
  wire rx_sof_a;
  wire rx_sof_b;
  wire rx_valid_a;
  wire rx_valid_b;

  tlr_top #(
      .SEQ_W        (SEQ_W),
      .WINDOW       (WINDOW),
      .HOLDOFF_RESET(HOLDOFF_RESET)
  ) u_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tx_data       (tx_data_a),
      .s_tx_sof        (tx_sof_a),
      .s_tx_valid      (tx_valid_a),
      .s_tx_ready      (tx_ready_a),
      .m_phy_tx_data   (phy_tx_data_a),
      .m_phy_tx_sof    (phy_tx_sof_a),
      .m_phy_tx_valid  (phy_tx_valid_a),
      .m_phy_tx_ready  (ready_a),
      .s_phy_rx_data   (chan_data_ba),
      .s_phy_rx_sof    (chan_sof_ba),
      .s_phy_rx_valid  (chan_valid_ba),
      .m_rx_data       (rx_data_a),
      .m_rx_sof        (rx_sof_a),
      .m_rx_valid      (rx_valid_a),
      .phy_link_up     (1'b1),
      .phy_retrain_done(retrain_done_a),
      .phy_retrain_req (retrain_req_a),
      .s_apb_psel      (apb_busy),
      .s_apb_penable   (apb_access),
      .s_apb_pwrite    (1'b1),
      .s_apb_paddr     (apb_addr),
      .s_apb_pwdata    (apb_data),
      .s_apb_pstrb     (4'hF),
      .s_apb_pprot     (3'd0),
      .s_apb_prdata    (),
      .s_apb_pready    (),
      .s_apb_pslverr   (),
      .irq             ()
  );

  tlr_top #(
      .SEQ_W        (SEQ_W),
      .WINDOW       (WINDOW),
      .HOLDOFF_RESET(HOLDOFF_RESET)
  ) u_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tx_data       (tx_data_b),
      .s_tx_sof        (tx_sof_b),
      .s_tx_valid      (tx_valid_b),
      .s_tx_ready      (tx_ready_b),
      .m_phy_tx_data   (phy_tx_data_b),
      .m_phy_tx_sof    (phy_tx_sof_b),
      .m_phy_tx_valid  (phy_tx_valid_b),
      .m_phy_tx_ready  (ready_b),
      .s_phy_rx_data   (chan_data_ab),
      .s_phy_rx_sof    (chan_sof_ab),
      .s_phy_rx_valid  (chan_valid_ab),
      .m_rx_data       (rx_data_b),
      .m_rx_sof        (rx_sof_b),
      .m_rx_valid      (rx_valid_b),
      .phy_link_up     (1'b1),
      .phy_retrain_done(retrain_done_b),
      .phy_retrain_req (retrain_req_b),
      .s_apb_psel      (apb_busy),
      .s_apb_penable   (apb_access),
      .s_apb_pwrite    (1'b1),
      .s_apb_paddr     (apb_addr),
      .s_apb_pwdata    (apb_data),
      .s_apb_pstrb     (4'hF),
      .s_apb_pprot     (3'd0),
      .s_apb_prdata    (),
      .s_apb_pready    (),
      .s_apb_pslverr   (),
      .irq             ()
  );

  // Count deliveries
  reg [7:0] delivered_a_reg;
  reg [7:0] delivered_b_reg;

  assign deliver_a = rx_valid_a && rx_sof_a;
  assign deliver_b = rx_valid_b && rx_sof_b;
  assign delivered_a = delivered_a_reg;
  assign delivered_b = delivered_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      delivered_a_reg <= 8'd0;
      delivered_b_reg <= 8'd0;
    end else begin
      if (deliver_a) delivered_a_reg <= delivered_a_reg + 8'd1;
      if (deliver_b) delivered_b_reg <= delivered_b_reg + 8'd1;
    end
  end

endmodule
