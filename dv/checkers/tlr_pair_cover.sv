// Link pair cover points

module tlr_pair_cover (
    input wire clk,
    input wire rst_n_a,
    input wire rst_n_b,
    input wire retry_open_a,
    input wire retry_open_b,
    input wire replay_active_a,
    input wire replay_active_b,
    input wire rx_bad_a,
    input wire rx_bad_b,
    input wire request_wrap_a,
    input wire request_wrap_b,
    input wire retrain_req_a,
    input wire retrain_req_b,
    input wire retrain_done_a,
    input wire retrain_done_b
);

  wire running = rst_n_a && rst_n_b;

  // Cover both directions in retry at once
  c_both_retry_open :
  cover property (@(posedge clk) running && retry_open_a && retry_open_b);

  c_both_replaying :
  cover property (@(posedge clk) running && replay_active_a && replay_active_b);

  c_both_bad_with_retry_open :
  cover property (@(posedge clk) running && retry_open_a && retry_open_b && (rx_bad_a || rx_bad_b));

  // Cover a retry request reaching an end whose outstanding window spans the sequence wrap
  c_request_across_wrap :
  cover property (@(posedge clk) running && (request_wrap_a || request_wrap_b));

  // Cover a retrain answered in the cycle its request rises
  c_retrain_first_cycle :
  cover property (@(posedge clk) running && ($rose(retrain_req_a) && retrain_done_a ||
                                             $rose(retrain_req_b) && retrain_done_b));

endmodule

bind tlr_tb tlr_pair_cover u_pair_cover (
    .clk            (clk),
    .rst_n_a        (rst_n_a),
    .rst_n_b        (rst_n_b),
    .retry_open_a   (u_a.retry_open),
    .retry_open_b   (u_b.retry_open),
    .replay_active_a(u_a.replay_active),
    .replay_active_b(u_b.replay_active),
    .rx_bad_a       (u_a.rx_bad),
    .rx_bad_b       (u_b.rx_bad),
    .request_wrap_a (request_wrap_a),
    .request_wrap_b (request_wrap_b),
    .retrain_req_a  (retrain_req_a),
    .retrain_req_b  (retrain_req_b),
    .retrain_done_a (retrain_done_a),
    .retrain_done_b (retrain_done_b)
);
