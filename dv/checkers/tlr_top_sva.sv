// Top-level retry path checks

module tlr_top_sva #(
    parameter SEQ_W = 8
) (
    input wire       clk,
    input wire       rst_n,
    input wire       link_reset,
    input wire [2:0] link_state,
    input wire       rx_bad,
    input wire       rx_lost,
    input wire       rx_retry_req,
    input wire       retry_open,
    input wire       tx_boundary,
    input wire [2:0] tx_sel,

    // Window of the retry machine's request check
    input wire [SEQ_W-1:0] rx_seq,
    input wire [SEQ_W-1:0] ack_ptr,
    input wire [SEQ_W-1:0] wr_ptr
);

  `include "tlr_defs.vh"

  wire active = rst_n && !link_reset && link_state == LINK_ACTIVE;

  // Choose a new retry request at the boundary of its own verdict cycle
  a_request_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    active && tx_boundary && (rx_bad || rx_lost) && !retry_open |-> tx_sel == SRC_RETRY_REQ)
  else $error("retry request not chosen in the cycle of its verdict (source %0d)", tx_sel);

  // Choose the retry acknowledge, or an own request ahead of it, in the verdict
  // cycle of a request inside the window
  wire [SEQ_W-1:0] request_offset = rx_seq - ack_ptr;
  wire [SEQ_W-1:0] window_span = wr_ptr - ack_ptr;
  wire request_inside = request_offset <= window_span;

  a_ack_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    active && tx_boundary && rx_retry_req && request_inside |->
        tx_sel inside {SRC_RETRY_REQ, SRC_RETRY_ACK})
  else $error("retry acknowledge not chosen in the cycle of its request (source %0d)", tx_sel);

endmodule

bind tlr_top tlr_top_sva #(.SEQ_W(SEQ_W)) u_top_sva (.*);
