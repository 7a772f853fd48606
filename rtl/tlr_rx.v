// Receive path

module tlr_rx #(
    parameter SEQ_W  = 8,
    parameter WINDOW = 64
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    // PHY
    input wire [511:0] s_phy_rx_data,
    input wire         s_phy_rx_sof,
    input wire         s_phy_rx_valid,

    // Unpacker
    output wire [511:0] m_rx_data,
    output wire         m_rx_sof,
    output wire         m_rx_valid,

    // Link state
    input wire [2:0] link_state,
    input wire       rx_open,

    // Verdicts
    output wire             rx_bad,
    output wire             rx_deliver,
    output wire             rx_lost,
    output wire             rx_idle_match,
    output wire             rx_retry_req,
    output wire             rx_retry_ack,
    output wire             rx_init,
    output wire             rx_noninit,
    output wire             rx_ack,
    output wire [SEQ_W-1:0] rx_seq,
    output wire [SEQ_W-1:0] rx_ack_seq,
    output wire             rx_fresh,
    output wire             rx_phase,

    // Receive state
    output wire [SEQ_W-1:0] rx_expected,
    output wire             rx_ack_valid
);

  `include "tlr_defs.vh"

  localparam HOLD_BEATS = 2 * FLIT_BEATS;
  localparam HOLD_IDX_W = BEAT_IDX_W + 1;
  localparam integer DUP_MIN = (1 << SEQ_W) - WINDOW;
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = {BEAT_IDX_W{1'b1}};
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // Gate on link state
  wire link_taking = (link_state == LINK_INIT) || (link_state == LINK_ACTIVE);
  wire link_live = rst_n && !link_reset;
  wire event_enable = link_live && (link_state != LINK_FATAL);

  // Register the input beat
  reg [BEAT_W-1:0] in_data_reg;
  reg in_sof_reg;
  reg in_valid_reg;

  always @(posedge clk) begin
    in_data_reg <= s_phy_rx_data;
    in_sof_reg  <= s_phy_rx_sof;
  end

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_phy_rx_valid && link_taking;
    end
  end

  // Frame by start mark
  reg [BEAT_IDX_W-1:0] beat_reg;
  reg sync_reg;

  wire beat_take = in_valid_reg && link_taking;
  wire beat_start = beat_take && in_sof_reg;
  wire beat_cont = beat_take && !in_sof_reg && (beat_reg != 0);
  wire flit_cut = beat_start && (beat_reg != 0);
  wire flit_done = beat_cont && (beat_reg == LAST_BEAT);
  wire beat_stray = beat_take && !in_sof_reg && (beat_reg == 0);
  wire stray_report = beat_stray && sync_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset || !link_taking) begin
      beat_reg <= 0;
      sync_reg <= 1'b0;
    end else begin
      if (beat_start) begin
        beat_reg <= 1;
      end else if (beat_cont) begin
        beat_reg <= beat_reg + 1'b1;
      end

      if (flit_done) begin
        sync_reg <= 1'b1;
      end else if (stray_report) begin
        sync_reg <= 1'b0;
      end
    end
  end

  // Run the CRC a beat at a time
  reg  [CRC_W-1:0] crc_reg;
  wire [CRC_W-1:0] crc_beat_in = beat_start ? CRC_INIT : crc_reg;
  wire [CRC_W-1:0] crc_beat_out;
  wire [CRC_W-1:0] crc_tail_out;

  tlr_crc32_beat #(
      .BYTES(BEAT_BYTES)
  ) u_crc_beat (
      .crc_in (crc_beat_in),
      .data   (in_data_reg),
      .crc_out(crc_beat_out)
  );

  tlr_crc32_beat #(
      .BYTES(LAST_BEAT_CRC_BYTES)
  ) u_crc_tail (
      .crc_in (crc_reg),
      .data   (in_data_reg[CRC_LSB-1:0]),
      .crc_out(crc_tail_out)
  );

  always @(posedge clk) begin
    if (beat_start || beat_cont) begin
      crc_reg <= crc_beat_out;
    end
  end

  // Check the beat-3 CRC
  wire crc_good = (~crc_tail_out) == in_data_reg[CRC_LSB+:CRC_W];

  // Decode the header on beat 0
  reg [SEQ_W-1:0] expected_reg;
  reg ack_valid_reg;

  wire [HDR_TYPE_W-1:0] head_type = in_data_reg[HDR_TYPE_LSB+:HDR_TYPE_W];
  wire [SEQ_W-1:0] head_seq = in_data_reg[HDR_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] head_ack = in_data_reg[HDR_ACK_LSB+:SEQ_W];
  wire [SEQ_W-1:0] head_distance = head_seq - expected_reg;

  reg hdr_protocol_reg;
  reg hdr_idle_reg;
  reg hdr_retry_req_reg;
  reg hdr_retry_ack_reg;
  reg hdr_init_reg;
  reg hdr_known_reg;
  reg hdr_ack_valid_reg;
  reg hdr_fresh_reg;
  reg hdr_phase_reg;
  reg hdr_in_order_reg;
  reg hdr_duplicate_reg;
  reg [SEQ_W-1:0] hdr_seq_reg;
  reg [SEQ_W-1:0] hdr_ack_reg;

  // The distance is taken against the expected number when beat 0 arrives.
  // This is safe because the previous flit's verdict, the only thing that
  // moves the expected number, is registered no later than that cycle.
  always @(posedge clk) begin
    if (beat_start) begin
      hdr_protocol_reg <= head_type == TYPE_PROTOCOL;
      hdr_idle_reg <= head_type == TYPE_IDLE;
      hdr_retry_req_reg <= head_type == TYPE_RETRY_REQ;
      hdr_retry_ack_reg <= head_type == TYPE_RETRY_ACK;
      hdr_init_reg <= head_type == TYPE_INIT;
      hdr_known_reg <= (head_type >= TYPE_PROTOCOL) && (head_type <= TYPE_INIT);
      hdr_ack_valid_reg <= in_data_reg[HDR_ACK_VALID_BIT];
      hdr_fresh_reg <= in_data_reg[HDR_FRESH_BIT];
      hdr_phase_reg <= in_data_reg[HDR_PHASE_BIT];
      hdr_in_order_reg <= head_distance == 0;
      hdr_duplicate_reg <= head_distance >= DUP_MIN[SEQ_W-1:0];
      hdr_seq_reg <= head_seq;
      hdr_ack_reg <= head_ack;
    end
  end

  // Classify the flit
  wire flit_good = flit_done && crc_good && hdr_known_reg;
  wire flit_open = flit_good && !hdr_init_reg && rx_open;
  wire seq_lost = (hdr_protocol_reg && !hdr_in_order_reg && !hdr_duplicate_reg) ||
      (hdr_idle_reg && !hdr_in_order_reg);

  wire bad_next = flit_cut || stray_report || (flit_done && !(crc_good && hdr_known_reg));
  wire init_next = flit_good && hdr_init_reg;
  wire deliver_next = flit_open && hdr_protocol_reg && hdr_in_order_reg;
  wire lost_next = flit_open && seq_lost;
  wire idle_match_next = flit_open && hdr_idle_reg && hdr_in_order_reg;
  wire retry_req_next = flit_open && hdr_retry_req_reg;
  wire retry_ack_next = flit_open && hdr_retry_ack_reg;
  wire ack_next = flit_open && hdr_ack_valid_reg;

  // Register the verdict
  reg bad_reg;
  reg deliver_reg;
  reg lost_reg;
  reg idle_match_reg;
  reg retry_req_reg;
  reg retry_ack_reg;
  reg init_reg;
  reg noninit_reg;
  reg ack_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] ack_seq_reg;
  reg fresh_reg;
  reg phase_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      bad_reg <= 1'b0;
      deliver_reg <= 1'b0;
      lost_reg <= 1'b0;
      idle_match_reg <= 1'b0;
      retry_req_reg <= 1'b0;
      retry_ack_reg <= 1'b0;
      init_reg <= 1'b0;
      noninit_reg <= 1'b0;
      ack_reg <= 1'b0;
    end else begin
      bad_reg <= bad_next;
      deliver_reg <= deliver_next;
      lost_reg <= lost_next;
      idle_match_reg <= idle_match_next;
      retry_req_reg <= retry_req_next;
      retry_ack_reg <= retry_ack_next;
      init_reg <= init_next;
      noninit_reg <= flit_open;
      ack_reg <= ack_next;
    end
  end

  // Latch the header fields
  always @(posedge clk) begin
    if (flit_done) begin
      seq_reg <= hdr_seq_reg;
      ack_seq_reg <= hdr_ack_reg;
      fresh_reg <= hdr_fresh_reg;
      phase_reg <= hdr_phase_reg;
    end
  end

  // Track the expected number
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      expected_reg  <= 0;
      ack_valid_reg <= 1'b0;
    end else if (deliver_next) begin
      expected_reg  <= expected_reg + 1'b1;
      ack_valid_reg <= 1'b1;
    end
  end

  // Hold two flits
  reg [BEAT_W-1:0] hold_reg[0:HOLD_BEATS-1];
  reg hold_wr_slot_reg;

  wire hold_wr_en = beat_start || beat_cont;
  wire [BEAT_IDX_W-1:0] hold_wr_beat = beat_start ? {BEAT_IDX_W{1'b0}} : beat_reg;
  wire [HOLD_IDX_W-1:0] hold_wr_index = {hold_wr_slot_reg, hold_wr_beat};

  always @(posedge clk) begin
    if (hold_wr_en) begin
      hold_reg[hold_wr_index] <= in_data_reg;
    end
  end

  // Advance the write slot on complete flits only, so a cut flit's slot is
  // reused and a flit waiting for delivery is never overwritten.
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      hold_wr_slot_reg <= 1'b0;
    end else if (flit_done) begin
      hold_wr_slot_reg <= !hold_wr_slot_reg;
    end
  end

  // Deliver on m_rx
  reg out_busy_reg;
  reg out_slot_reg;
  reg [BEAT_IDX_W-1:0] out_beat_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg out_sof_reg;
  reg out_valid_reg;

  wire [HOLD_IDX_W-1:0] hold_rd_index = {out_slot_reg, out_beat_reg};

  always @(posedge clk) begin
    if (!rst_n || link_reset || !event_enable) begin
      out_busy_reg <= 1'b0;
      out_beat_reg <= 0;
    end else if (deliver_next) begin
      out_busy_reg <= 1'b1;
      out_beat_reg <= 0;
    end else if (out_busy_reg) begin
      out_beat_reg <= out_beat_reg + 1'b1;
      if (out_beat_reg == LAST_BEAT) begin
        out_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (deliver_next) begin
      out_slot_reg <= hold_wr_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || link_reset || !event_enable) begin
      out_valid_reg <= 1'b0;
      out_sof_reg   <= 1'b0;
    end else begin
      out_valid_reg <= out_busy_reg;
      out_sof_reg   <= out_busy_reg && (out_beat_reg == 0);
    end
  end

  always @(posedge clk) begin
    if (out_busy_reg) begin
      out_data_reg <= hold_reg[hold_rd_index];
    end
  end

  // Drive the outputs
  // The verdict pulses and m_rx are gated in FATAL as well as in reset,
  // because the state can turn FATAL at the edge that loads a verdict.
  assign m_rx_data = out_data_reg;
  assign m_rx_sof = out_sof_reg;
  assign m_rx_valid = out_valid_reg && event_enable;

  assign rx_bad = bad_reg && event_enable;
  assign rx_deliver = deliver_reg && event_enable;
  assign rx_lost = lost_reg && event_enable;
  assign rx_idle_match = idle_match_reg && event_enable;
  assign rx_retry_req = retry_req_reg && event_enable;
  assign rx_retry_ack = retry_ack_reg && event_enable;
  assign rx_init = init_reg && event_enable;
  assign rx_noninit = noninit_reg && event_enable;
  assign rx_ack = ack_reg && event_enable;
  assign rx_seq = seq_reg;
  assign rx_ack_seq = ack_seq_reg;
  assign rx_fresh = fresh_reg;
  assign rx_phase = phase_reg;

  assign rx_expected = expected_reg;
  assign rx_ack_valid = ack_valid_reg;

endmodule
