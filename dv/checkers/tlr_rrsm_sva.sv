// Remote retry machine checker

module tlr_rrsm_sva #(
    parameter SEQ_W  = 8,
    parameter WINDOW = 64
) (
    input wire             clk,
    input wire             rst_n,
    input wire             link_reset,
    input wire [      2:0] link_state,
    input wire             rx_retry_req,
    input wire [SEQ_W-1:0] rx_seq,
    input wire             link_activate,
    input wire [SEQ_W-1:0] activate_seq,
    input wire [SEQ_W-1:0] ack_ptr,
    input wire [SEQ_W-1:0] wr_ptr,
    input wire             tx_boundary,
    input wire [      2:0] tx_sel,
    input wire             rrsm_ack_req,
    input wire [SEQ_W-1:0] rrsm_ack_seq,
    input wire             rewind,
    input wire [SEQ_W-1:0] rewind_seq,
    input wire             rewind_pending,
    input wire             req_window_error,
    input wire             init_window_error,
    input wire             replay_event,
    input wire [SEQ_W-1:0] replay_seq
);

  localparam [2:0] LINK_ACTIVE = 3'd2;
  localparam [2:0] SRC_RETRY_ACK = 3'd2;
  localparam MODULUS = 1 << SEQ_W;

  default clocking cb @(posedge clk);
  endclocking

  wire run = rst_n && !link_reset;
  wire active = link_state == LINK_ACTIVE;
  wire asked = active && rx_retry_req;
  wire ack_chosen = tx_boundary && tx_sel == SRC_RETRY_ACK;
  wire [SEQ_W-1:0] outstanding = wr_ptr - ack_ptr;

  // Compute the reference window check in integers
  function automatic bit outside(input int seq, input int low, input int high);
    int offset;
    int span;
    offset = (seq - low + MODULUS) % MODULUS;
    span   = (high - low + MODULUS) % MODULUS;
    return offset > span;
  endfunction

  // Track the rewind target and the request awaiting its check
  reg  [SEQ_W-1:0] target_reg;
  reg              check_reg;
  reg  [SEQ_W-1:0] check_seq_reg;
  reg              req_fail_reg;
  reg              init_check_reg;
  reg              init_own_reg;
  reg  [SEQ_W-1:0] init_seq_reg;
  reg              init_fail_reg;

  // Only a request inside the window is answered and rewound
  wire request = asked && outside(rx_seq, ack_ptr, wr_ptr) == 1'b0;
  wire start = request || link_activate;
  wire request_at_activate = request && link_activate;

  // Pick the activation target from the pointers one cycle after activation
  wire             init_inside = !outside(init_seq_reg, ack_ptr, wr_ptr);
  wire             init_passed = ((ack_ptr - init_seq_reg + MODULUS) % MODULUS) <= WINDOW;
  wire [SEQ_W-1:0] init_target = init_inside ? init_seq_reg : ack_ptr;
  wire             init_choose = init_own_reg && !request;
  wire [SEQ_W-1:0] target_now = request ? rx_seq : (init_choose ? init_target : target_reg);

  always @(posedge clk) begin
    if (request || init_choose) begin
      target_reg <= target_now;
    end
    if (link_activate) begin
      init_seq_reg <= activate_seq;
    end
    check_seq_reg <= rx_seq;
    if (!run) begin
      check_reg <= 1'b0;
      req_fail_reg <= 1'b0;
      init_check_reg <= 1'b0;
      init_own_reg <= 1'b0;
      init_fail_reg <= 1'b0;
    end else begin
      check_reg <= asked;
      req_fail_reg <= check_reg && outside(check_seq_reg, ack_ptr, wr_ptr);
      init_check_reg <= link_activate;
      init_own_reg <= link_activate && !request;
      init_fail_reg <= init_check_reg && !init_inside && !init_passed;
    end
  end

  // Buffer pointers
  a_outstanding :
  assert property (disable iff (!rst_n) outstanding <= WINDOW)
  else $error("outstanding above the window");

  // Retry acknowledge request
  a_ack_active :
  assert property (disable iff (!rst_n) rrsm_ack_req |-> active)
  else $error("rrsm_ack_req outside ACTIVE");

  a_ack_raise :
  assert property (disable iff (!rst_n) request |-> rrsm_ack_req && rrsm_ack_seq == rx_seq)
  else $error("retry request not answered in the verdict cycle");

  a_ack_chosen :
  assert property (disable iff (!rst_n) ack_chosen |-> rrsm_ack_req)
  else $error("retry acknowledge chosen while not requested");

  a_ack_held :
  assert property (disable iff (!rst_n)
    run && rrsm_ack_req && !ack_chosen |=> rrsm_ack_req || !active)
  else $error("rrsm_ack_req dropped before it was chosen");

  a_ack_seq_held :
  assert property (disable iff (!rst_n)
    run && rrsm_ack_req && !ack_chosen |=> !rrsm_ack_req || rx_retry_req || $stable(
      rrsm_ack_seq
  ))
  else $error("rrsm_ack_seq changed with no newer request");

  a_ack_drop :
  assert property (disable iff (!rst_n) run && ack_chosen |=> !rrsm_ack_req || rx_retry_req)
  else $error("rrsm_ack_req held after it was chosen");

  a_ack_cause :
  assert property (disable iff (!rst_n) run && !rrsm_ack_req |=> !rrsm_ack_req || request ||
      init_own_reg)
  else $error("rrsm_ack_req rose with no retry request or activation");

  a_init_ack :
  assert property (disable iff (!rst_n) run && active && init_choose |->
      rrsm_ack_req && rrsm_ack_seq == init_target)
  else $error("init replay without a retry acknowledge of its first number");

  // Rewind
  a_rewind_boundary :
  assert property (disable iff (!rst_n) rewind |-> tx_boundary && rewind_pending && active)
  else $error("rewind away from a flit boundary");

  a_rewind_start :
  assert property (disable iff (!rst_n) start |-> rewind_pending)
  else $error("rewind_pending low on a request or activation");

  a_rewind_taken :
  assert property (disable iff (!rst_n)
    rewind_pending && tx_boundary && active && !link_activate |-> rewind)
  else $error("pending rewind skipped a flit boundary");

  a_rewind_after_activate :
  assert property (disable iff (!rst_n) link_activate |-> !rewind && rewind_pending)
  else $error("rewind in the activation cycle");

  a_init_target_inside :
  assert property (disable iff (!rst_n) run && init_choose && rewind |-> !outside(
      rewind_seq, ack_ptr, wr_ptr
  ))
  else $error("activation rewind to %0d outside %0d..%0d", rewind_seq, ack_ptr, wr_ptr);

  a_rewind_held :
  assert property (disable iff (!rst_n) run && rewind_pending && !rewind |=> rewind_pending)
  else $error("rewind_pending dropped before the rewind");

  a_rewind_clear :
  assert property (disable iff (!rst_n)
    run && (rewind || !rewind_pending) |=> rewind_pending == start)
  else $error("rewind_pending with no request or activation");

  a_rewind_seq :
  assert property (disable iff (!rst_n) rewind |-> rewind_seq == target_now)
  else $error("rewind to %0d, newest target %0d", rewind_seq, target_now);

  a_replay_event :
  assert property (disable iff (!rst_n) run && rewind |=> replay_event && replay_seq == $past(
      rewind_seq
  ))
  else $error("rewind without replay_event");

  a_replay_cause :
  assert property (disable iff (!rst_n) replay_event |-> $past(rewind))
  else $error("replay_event without a rewind");

  // Window checks
  a_req_window :
  assert property (disable iff (!rst_n) run |-> req_window_error == req_fail_reg)
  else $error("req_window_error %0d, reference %0d", req_window_error, req_fail_reg);

  a_init_window :
  assert property (disable iff (!rst_n) run |-> init_window_error == init_fail_reg)
  else $error("init_window_error %0d, reference %0d", init_window_error, init_fail_reg);

  // Cover requests, rewinds and window checks
  c_request_served :
  cover property (disable iff (!run) request);

  c_rewind_at_activate :
  cover property (disable iff (!run) init_choose && init_inside);

  c_request_at_activate :
  cover property (disable iff (!run) request_at_activate);

  c_rewind_target_passed :
  cover property (disable iff (!run) init_choose && !init_inside && init_passed);

  c_req_window_error :
  cover property (disable iff (!run) req_window_error);

  c_init_window_error :
  cover property (disable iff (!run) init_window_error);

endmodule

bind tlr_rrsm tlr_rrsm_sva #(
    .SEQ_W (SEQ_W),
    .WINDOW(WINDOW)
) u_sva (.*);
