// Transmit path

module tlr_tx #(
    parameter SEQ_W  = 8,
    // Only the buffer needs the window size, because it drives window_full.
    /* verilator lint_off UNUSEDPARAM */
    parameter WINDOW = 64
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    // Packer
    input  wire [511:0] s_tx_data,
    input  wire         s_tx_sof,
    input  wire         s_tx_valid,
    output wire         s_tx_ready,

    // PHY
    output wire [511:0] m_phy_tx_data,
    output wire         m_phy_tx_sof,
    output wire         m_phy_tx_valid,
    input  wire         m_phy_tx_ready,

    // Link state and init flit flags
    input wire [2:0] link_state,
    input wire       link_activate,
    input wire       init_fresh,
    input wire       init_phase,

    // Retry machines
    input wire             lrsm_req,
    input wire             rrsm_ack_req,
    input wire [SEQ_W-1:0] rrsm_ack_seq,
    input wire             rewind_pending,

    // Receive state stamped into every flit
    input wire [SEQ_W-1:0] rx_expected,
    input wire             rx_ack_valid,

    // Replay FIFO
    input  wire         replay_active,
    input  wire         replay_valid,
    input  wire [511:0] replay_data,
    input  wire         replay_sof,
    input  wire         replay_poison,
    output wire         replay_pop,

    // Replay buffer write
    input  wire [SEQ_W-1:0] wr_ptr,
    input  wire             window_full,
    output wire             buf_wr_en,
    output wire             buf_wr_first,
    output wire [      1:0] buf_wr_beat,
    output wire [    511:0] buf_wr_data,

    // Flit boundary choice
    output wire       tx_boundary,
    output wire [2:0] tx_sel,

    // Injection and uncorrectable replay
    input  wire inject_crc,
    output wire crc_injected,
    output wire poison_sent,

    // Accepted flit still without a sequence number
    output wire first_pending
);

  // The shared include also carries register map constants unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tlr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [CRC_W-1:0] CRC_START = {CRC_W{1'b1}};
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = {BEAT_IDX_W{1'b1}};
  localparam [BEAT_IDX_W-1:0] BEAT_ONE = 1;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam ACK_FIELD_LSB = HDR_ACK_LSB;
  localparam ACK_FIELD_MSB = HDR_ACK_VALID_BIT;
  localparam HDR_FLAG_LSB = HDR_PHASE_BIT + 1;

  // Widen a sequence number to its header field
  function [HDR_FIELD_W-1:0] seq_field;
    input [SEQ_W-1:0] value;
    begin
      seq_field = {HDR_FIELD_W{1'b0}};
      seq_field[SEQ_W-1:0] = value;
    end
  endfunction

  // Input stage
  reg                   ready_reg;
  reg  [BEAT_IDX_W-1:0] in_count_reg;
  reg                   skid_valid_reg;
  reg                   skid_first_reg;
  reg  [    BEAT_W-1:0] skid_data_reg;

  // Head stage
  reg                   head_valid_reg;
  reg  [    BEAT_W-1:0] head_data_reg;
  reg  [BEAT_IDX_W-1:0] head_beat_reg;
  reg  [     SRC_W-1:0] head_src_reg;
  reg                   head_fresh_reg;
  reg                   head_inject_reg;
  reg                   head_poison_reg;

  // Output stage
  reg                   out_valid_reg;
  reg  [    BEAT_W-1:0] out_data_reg;
  reg                   out_sof_reg;
  reg                   out_init_reg;
  reg                   out_poison_reg;
  reg  [     CRC_W-1:0] crc_reg;

  // Decode link state
  wire                  link_init = link_state == LINK_INIT;
  wire                  link_active = link_state == LINK_ACTIVE;
  wire                  link_fatal = link_state == LINK_FATAL;
  wire                  link_open = link_init || link_active;

  // Close the packer port in reset and FATAL
  assign s_tx_ready = ready_reg && rst_n && !link_reset && !link_fatal;

  // Gate valid with the link state as well, because the output flop still
  // holds a beat in the first cycle of DOWN, RETRAIN or FATAL. Only init
  // flits leave in INIT, and one under way keeps going after activation.
  assign m_phy_tx_valid = out_valid_reg && rst_n && !link_reset &&
      (link_active || (link_init && out_init_reg));
  assign m_phy_tx_data = out_data_reg;
  assign m_phy_tx_sof = out_sof_reg;

  wire out_stall = m_phy_tx_valid && !m_phy_tx_ready;

  // Frame packer beats
  wire in_take = s_tx_valid && s_tx_ready;
  wire in_first = in_count_reg == {BEAT_IDX_W{1'b0}};
  wire in_drop = in_take && in_first && !s_tx_sof;
  wire in_keep = in_take && !in_drop;

  // Pick the oldest packer beat
  wire new_valid = skid_valid_reg || in_keep;
  wire new_first = skid_valid_reg ? skid_first_reg : in_first;
  wire [BEAT_W-1:0] new_data = skid_valid_reg ? skid_data_reg : s_tx_data;

  // Classify the flit in the head
  wire head_last = head_beat_reg == LAST_BEAT;
  wire head_is_new = head_src_reg == SRC_NEW;
  wire head_is_replay = head_src_reg == SRC_REPLAY;
  wire head_is_init = head_src_reg == SRC_INIT;
  wire head_sendable = link_active || (link_init && head_is_init);

  // The head waits for the next beat of its own flit, so a flit never has a
  // gap inside the head. Only the replay FIFO can actually run dry here.
  wire follow_valid = head_is_new ? new_valid : (head_is_replay ? replay_valid : 1'b1);

  // Finish a NEW flit into the buffer after the link leaves ACTIVE, because
  // its first beat already holds a sequence number. Any other flit is cut.
  wire head_drain = head_valid_reg && !head_sendable && head_is_new && !head_last && !link_fatal;
  wire head_cut = head_valid_reg && !head_sendable && !head_drain;

  // Start a first beat that missed the last boundary as a NEW flit once the
  // link is out of ACTIVE, because it has been accepted and its remaining
  // beats must be taken and stored. This goes ahead of the INIT boundary.
  wire head_free = !head_valid_reg || head_cut;
  wire drain_start = !link_active && !link_fatal && head_free && new_valid && new_first;

  // Advance the head. Nothing starts in the activation cycle, because the
  // retry acknowledge of the init replay only gets its number in the next one.
  // An idle there would carry the next number to assign, which the peer takes
  // as a lost flit while the replay is still to come.
  wire head_to_out = head_valid_reg && head_sendable && !out_stall && (head_last || follow_valid);
  wire head_done = head_to_out && head_last;
  wire boundary = link_open && !drain_start && !link_activate && (!head_valid_reg || head_done);
  wire head_start = boundary || drain_start;
  wire head_follow = head_valid_reg && !head_last && follow_valid &&
      ((head_sendable && !out_stall) || head_drain);

  // Choose the next source
  wire replay_ready = replay_valid && replay_sof && !rewind_pending;
  wire new_ready = new_valid && new_first && !window_full && !replay_active && !rewind_pending;
  reg [SRC_W-1:0] choice;

  always @(*) begin
    if (!link_active) choice = SRC_INIT;
    else if (lrsm_req) choice = SRC_RETRY_REQ;
    else if (rrsm_ack_req) choice = SRC_RETRY_ACK;
    else if (replay_ready) choice = SRC_REPLAY;
    else if (new_ready) choice = SRC_NEW;
    else choice = SRC_IDLE;
  end

  wire choose_new = choice == SRC_NEW;
  wire choose_replay = choice == SRC_REPLAY;
  wire choose_protocol = choose_new || choose_replay;

  assign tx_boundary = boundary;
  assign tx_sel = choice;
  assign crc_injected = boundary && choose_protocol && inject_crc;

  // Stamp the header of the flit entering the head
  wire [SRC_W-1:0] start_src = drain_start ? SRC_NEW : choice;
  reg [HDR_TYPE_W-1:0] stamp_type;
  reg [HDR_FIELD_W-1:0] stamp_seq;
  wire [SEQ_W-1:0] ack_seq = rx_expected - SEQ_ONE;

  always @(*) begin
    case (start_src)
      SRC_INIT: begin
        stamp_type = TYPE_INIT;
        stamp_seq  = seq_field(rx_expected);
      end
      SRC_RETRY_REQ: begin
        stamp_type = TYPE_RETRY_REQ;
        stamp_seq  = seq_field(rx_expected);
      end
      SRC_RETRY_ACK: begin
        stamp_type = TYPE_RETRY_ACK;
        stamp_seq  = seq_field(rrsm_ack_seq);
      end
      SRC_REPLAY: begin
        stamp_type = replay_data[HDR_TYPE_LSB+:HDR_TYPE_W];
        stamp_seq  = replay_data[HDR_SEQ_LSB+:HDR_FIELD_W];
      end
      SRC_NEW: begin
        stamp_type = TYPE_PROTOCOL;
        stamp_seq  = seq_field(wr_ptr);
      end
      default: begin
        stamp_type = TYPE_IDLE;
        stamp_seq  = seq_field(wr_ptr);
      end
    endcase
  end

  wire stamp_init = start_src == SRC_INIT;
  wire stamp_fresh = stamp_init && init_fresh;
  wire stamp_phase = stamp_init && init_phase;
  wire [HDR_W-1:0] header = {
    {(HDR_W - HDR_FLAG_LSB) {1'b0}},
    stamp_phase,
    stamp_fresh,
    rx_ack_valid,
    seq_field(ack_seq),
    stamp_seq,
    stamp_type
  };

  // Select the beat entering the head
  wire load_new = head_start ? (choose_new || drain_start) : head_is_new;
  wire load_replay = head_start ? choose_replay : head_is_replay;
  wire [BEAT_W-1:0] load_body = load_new ? new_data : (load_replay ? replay_data : {BEAT_W{1'b0}});
  wire [BEAT_W-1:0] load_data = head_start ? {load_body[BEAT_W-1:HDR_W], header} : load_body;
  wire new_used = load_new && (head_start || head_follow);

  assign replay_pop = load_replay && (head_start || head_follow);

  // Predict the head for the ready flop
  wire head_valid_next = head_start || head_follow || (head_valid_reg && !head_cut && !head_done);
  wire [BEAT_IDX_W-1:0] head_beat_next = head_start ? {BEAT_IDX_W{1'b0}} :
      (head_follow ? head_beat_reg + BEAT_ONE : head_beat_reg);

  // Offer ready for beats 1 to 3 of a flit under way, for a first beat that
  // meets the next boundary, and for an unmarked beat to be dropped. A first
  // beat is taken only at a boundary so that it leaves two cycles later, and
  // one that misses its boundary waits in the skid.
  wire skid_valid_next = new_valid && !new_used;
  wire [BEAT_IDX_W-1:0] in_count_next = in_keep ? in_count_reg + BEAT_ONE : in_count_reg;
  wire in_midflit_next = in_count_next != {BEAT_IDX_W{1'b0}};
  wire boundary_next = !head_valid_next || head_beat_next == LAST_BEAT;
  wire first_next = link_active && boundary_next && !window_full && !replay_active &&
      !rewind_pending;
  wire drop_next = in_first && s_tx_valid && !s_tx_sof && !in_take;
  wire ready_next = !link_fatal && !skid_valid_next && (in_midflit_next || first_next || drop_next);

  // Register the input stage
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      ready_reg <= 1'b0;
      in_count_reg <= {BEAT_IDX_W{1'b0}};
      skid_valid_reg <= 1'b0;
      skid_first_reg <= 1'b0;
    end else begin
      ready_reg <= ready_next;
      in_count_reg <= in_count_next;
      skid_valid_reg <= skid_valid_next;
      if (!skid_valid_reg) skid_first_reg <= in_first;
    end
  end

  always @(posedge clk) begin
    if (!skid_valid_reg) skid_data_reg <= s_tx_data;
  end

  // Register the head stage
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      head_valid_reg <= 1'b0;
      head_beat_reg <= {BEAT_IDX_W{1'b0}};
      head_src_reg <= SRC_IDLE;
      head_fresh_reg <= 1'b0;
      head_inject_reg <= 1'b0;
      head_poison_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
      head_beat_reg  <= head_beat_next;
      head_fresh_reg <= head_start || head_follow;
      if (head_start) begin
        head_src_reg <= start_src;
        head_inject_reg <= crc_injected;
        head_poison_reg <= choose_replay && replay_poison;
      end else if (head_follow && head_is_replay) begin
        head_poison_reg <= head_poison_reg || replay_poison;
      end
    end
  end

  always @(posedge clk) begin
    if (head_start || head_follow) head_data_reg <= load_data;
  end

  // Write NEW beats to the buffer in their first head cycle
  wire head_first = head_beat_reg == {BEAT_IDX_W{1'b0}};

  assign buf_wr_en = head_valid_reg && head_fresh_reg && head_is_new && !link_fatal && !link_reset;
  assign buf_wr_first = buf_wr_en && head_first;
  assign buf_wr_beat = head_beat_reg;
  assign buf_wr_data = {
    head_data_reg[BEAT_W-1:ACK_FIELD_MSB+1],
    head_first ? {(ACK_FIELD_MSB - ACK_FIELD_LSB + 1) {1'b0}} :
        head_data_reg[ACK_FIELD_MSB:ACK_FIELD_LSB],
    head_data_reg[ACK_FIELD_LSB-1:0]
  };

  // Flag a first beat that is accepted but not yet written, so that the
  // fatal log still counts it when FATAL blocks the write.
  assign first_pending = (skid_valid_reg && skid_first_reg) ||
      (head_valid_reg && head_fresh_reg && head_is_new && head_first);

  // Run the CRC between head and output
  wire [CRC_W-1:0] crc_in = head_first ? CRC_START : crc_reg;
  wire [CRC_W-1:0] crc_beat;
  wire [CRC_W-1:0] crc_tail;

  tlr_crc32_beat #(
      .BYTES(BEAT_BYTES)
  ) u_crc_beat (
      .crc_in (crc_in),
      .data   (head_data_reg),
      .crc_out(crc_beat)
  );

  tlr_crc32_beat #(
      .BYTES(LAST_BEAT_CRC_BYTES)
  ) u_crc_tail (
      .crc_in (crc_reg),
      .data   (head_data_reg[CRC_LSB-1:0]),
      .crc_out(crc_tail)
  );

  // Invert every CRC bit of an injected or poisoned flit
  wire crc_spoil = head_inject_reg || head_poison_reg;
  wire [CRC_W-1:0] crc_field = ~crc_tail ^ {CRC_W{crc_spoil}};
  wire [BEAT_W-1:0] out_data_next = head_last ? {crc_field, head_data_reg[CRC_LSB-1:0]} :
      head_data_reg;

  // Report the poisoned flit once its last beat has left, because the end
  // stops sending as soon as it is fatal
  wire poison_last = head_to_out && head_last && head_poison_reg;

  assign poison_sent = out_poison_reg && m_phy_tx_valid && m_phy_tx_ready;

  // Register the output stage
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      out_valid_reg <= 1'b0;
      out_sof_reg   <= 1'b0;
      out_init_reg  <= 1'b0;
      out_poison_reg <= 1'b0;
    end else if (head_to_out) begin
      out_valid_reg <= 1'b1;
      out_sof_reg   <= head_first;
      out_init_reg  <= head_is_init;
      out_poison_reg <= poison_last;
    end else if (!out_stall) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (head_to_out) begin
      out_data_reg <= out_data_next;
      crc_reg <= crc_beat;
    end
  end

endmodule
