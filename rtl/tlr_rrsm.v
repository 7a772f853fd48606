// Remote retry machine

module tlr_rrsm #(
    parameter SEQ_W  = 8,
    parameter WINDOW = 64
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    // Link state
    input wire [2:0] link_state,

    // Retry request and init rewind
    input wire             rx_retry_req,
    input wire [SEQ_W-1:0] rx_seq,
    input wire             link_activate,
    input wire [SEQ_W-1:0] activate_seq,

    // Replay buffer pointers
    input wire [SEQ_W-1:0] ack_ptr,
    input wire [SEQ_W-1:0] wr_ptr,

    // Flit boundary choice
    input wire       tx_boundary,
    input wire [2:0] tx_sel,

    // Retry acknowledge request
    output wire             rrsm_ack_req,
    output wire [SEQ_W-1:0] rrsm_ack_seq,

    // Rewind
    output wire             rewind,
    output wire [SEQ_W-1:0] rewind_seq,
    output wire             rewind_pending,

    // Errors and events
    output wire             req_window_error,
    output wire             init_window_error,
    output wire             replay_event,
    output wire [SEQ_W-1:0] replay_seq
);

  `include "tlr_defs.vh"

  localparam [SEQ_W-1:0] WINDOW_SEQ = WINDOW[SEQ_W-1:0];

  reg              ack_pending_reg;
  reg  [SEQ_W-1:0] req_seq_reg;
  reg              rewind_pending_reg;
  reg  [SEQ_W-1:0] rewind_seq_reg;
  reg              req_check_reg;
  reg              init_check_reg;
  reg              init_target_reg;
  reg  [SEQ_W-1:0] peer_seq_reg;
  reg              req_window_error_reg;
  reg              init_window_error_reg;
  reg              replay_event_reg;
  reg  [SEQ_W-1:0] replay_seq_reg;

  // Decode requests
  wire             active = (link_state == LINK_ACTIVE);
  wire             asked = active && rx_retry_req;
  wire             ack_chosen = tx_boundary && (tx_sel == SRC_RETRY_ACK);

  // Check a sequence number against the outstanding range
  function outside_window;
    input [SEQ_W-1:0] seq;
    input [SEQ_W-1:0] low;
    input [SEQ_W-1:0] high;
    reg [SEQ_W-1:0] offset;
    reg [SEQ_W-1:0] span;
    begin
      offset = seq - low;
      span = high - low;
      outside_window = (offset > span);
    end
  endfunction

  // Answer and rewind only for a request inside the window, checked in the
  // verdict cycle so the retry acknowledge is not delayed. The request's own
  // acknowledge is X - 1, so applying it first cannot change the outcome.
  wire request = asked && !outside_window(rx_seq, ack_ptr, wr_ptr);
  wire start = request || link_activate;

  // Check the request again one cycle late for the fatal error, after the
  // buffer has applied the acknowledge carried by the same flit
  wire req_outside = outside_window(req_seq_reg, ack_ptr, wr_ptr);

  // Check the peer's expected number one cycle after activation, once an
  // acknowledge taken in the activation cycle has reached ack_ptr. A number
  // that an acknowledge has already passed replays from ack_ptr instead.
  // An out-of-window number also rewinds to ack_ptr, so the buffer never
  // reads unwritten entries in the cycles before the link turns fatal.
  wire [SEQ_W-1:0] peer_lag = ack_ptr - peer_seq_reg;
  wire init_outside = outside_window(peer_seq_reg, ack_ptr, wr_ptr);
  wire init_passed = peer_lag <= WINDOW_SEQ;
  wire [SEQ_W-1:0] init_target = init_outside ? ack_ptr : peer_seq_reg;

  // Drive the arbiter straight from the verdict flop, bypassing the
  // pending registers, so the request and the rewind reach it in the
  // verdict cycle. Hold the rewind in the activation cycle because its
  // target is chosen in the next one. The init replay gets a retry
  // acknowledge like any other, which covers its read latency and tells the
  // peer where the replay starts. Every acknowledge carries the rewind target.
  wire init_ack = active && init_target_reg;
  assign rrsm_ack_req = (active && ack_pending_reg) || request || init_ack;
  assign rewind_pending = rewind_pending_reg || start;
  assign rewind = active && tx_boundary && rewind_pending && !link_activate;
  assign rewind_seq = request ? rx_seq : (init_target_reg ? init_target : rewind_seq_reg);
  assign rrsm_ack_seq = rewind_seq;

  // Track requests, rewinds and checks
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      ack_pending_reg <= 1'b0;
      rewind_pending_reg <= 1'b0;
      req_check_reg <= 1'b0;
      init_check_reg <= 1'b0;
      init_target_reg <= 1'b0;
      req_window_error_reg <= 1'b0;
      init_window_error_reg <= 1'b0;
      replay_event_reg <= 1'b0;
    end else begin
      ack_pending_reg <= rrsm_ack_req && !ack_chosen;
      rewind_pending_reg <= rewind_pending && !rewind;
      req_check_reg <= asked;
      req_window_error_reg <= req_check_reg && req_outside;
      init_check_reg <= link_activate;
      init_target_reg <= link_activate && !request;
      init_window_error_reg <= init_check_reg && init_outside && !init_passed;
      replay_event_reg <= rewind;
    end
  end

  // Hold the sequence numbers
  always @(posedge clk) begin
    if (asked) begin
      req_seq_reg <= rx_seq;
    end

    if (link_activate) begin
      peer_seq_reg <= activate_seq;
    end

    if (request || init_target_reg) begin
      rewind_seq_reg <= rewind_seq;
    end

    if (rewind) begin
      replay_seq_reg <= rewind_seq;
    end
  end

  assign req_window_error = req_window_error_reg;
  assign init_window_error = init_window_error_reg;
  assign replay_event = replay_event_reg;
  assign replay_seq = replay_seq_reg;

endmodule
