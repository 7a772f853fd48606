// Coverage closure tests

// Flits with a reserved type under a good CRC, one in each direction
task automatic test_reserved_type();
  error_bring_up();
  send_and_settle(70, 0);

  // Retype a protocol flit from A and an idle flit from B
  u_chan_ab.retype_next(FLIT_PROTOCOL, 6, 1);
  u_chan_ba.retype_next(FLIT_IDLE, 0, 1);
  u_agent_a.start_random(40, 1'b1);
  wait_quiet_delivery(20000);
  expect_that(u_chan_ab.retyped == 1 && u_chan_ba.retyped == 1, $sformatf(
              "%0d and %0d flits retyped, one each expected", u_chan_ab.retyped, u_chan_ba.retyped
              ));

  // Check that each was counted as a corrected error
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "B recovers from the reserved protocol flit");
  reg_expect(0, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "A recovers from the reserved idle flit");
  expect_healthy("reserved types");
endtask

// Print the first flits other than init flits that an end sent since the watch started
function automatic void print_first_flits(int e, int count);
  int shown = 0;
  for (int i = 0; i < case_tx_header[e].size() && shown < count; i++) begin
    if (case_tx_header[e][i][3:0] == FLIT_INIT) continue;
    $display("[cycle %0d] end %s sent type %0d seq %0d ack %0d", case_tx_cycle[e][i], end_name(e),
             case_tx_header[e][i][3:0], case_tx_header[e][i][11:4], case_tx_header[e][i][19:12]);
    shown++;
  end
endfunction

// Link drop after the fourth request of one retry, before its replay arrives
task automatic test_activate_tries_max();
  int seq;
  int requests;
  int waited;
  error_bring_up();
  send_and_settle(70, 0);
  u_agent_a.start_random(40, 1'b1);
  wait_cycles(30);

  // Corrupt the first copy of flit seq and the replays after three requests
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
  requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  fork
    corrupt_copies(1'b1, seq, 4);
  join_none

  // Drop the link once the fourth request is out
  waited = 0;
  while (watch_count[1][SIDE_TX][FLIT_RETRY_REQ] < requests + 4 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  expect_that(waited < 5000, "B did not send four retry requests");
  $display("[cycle %0d] fourth request of flit %0d sent, link drop", cycle, seq);
  case_watch_start();
  u_phy.link_drop(100);
  wait_quiet_delivery(30000);
  disable fork;
  print_first_flits(0, 6);

  // Check that the replay after the init exchange closed the retry without a retrain
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain");
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "one corrected retry");
  expect_healthy("link drop after the fourth request");
endtask

// Link drop while one end retrains
task automatic test_retrain_link_drop();
  int seq;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(70, 0);
  u_agent_a.start_random(40, 1'b1);
  wait_cycles(30);

  // Drive B to a retrain at the top of its counter, and drop the link in the retrain
  reg_write(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF);
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
  fork
    corrupt_copies(1'b1, seq, 5);
  join_none
  while (!u_b.phy_retrain_req) @(posedge clk);
  wait_cycles(50);
  $display("[cycle %0d] B retrains, link drop", cycle);
  u_phy.link_drop(300);
  wait_quiet_delivery(40000);
  disable fork;

  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "CNT_RETRAIN held at the top");
  set_retry_timeout(512);
  expect_healthy("link drop in a retrain");
endtask

// The uncorrectable and fatal counters held at their maximum by an ECC double error
task automatic test_counter_saturation();
  int seq;
  logic [31:0] log;
  error_bring_up();
  send_and_settle(10, 10);

  // Preset both counters one below and at the top
  reg_write(0, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFE);
  reg_write(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF);

  // Replay a flit stored with a double error, twice over two link resets
  for (int round = 0; round < 2; round++) begin
    reg_write(0, ADDR_CTRL, 32'h8);
    seq = u_ref_a.wr_ptr;
    allow_uncorrectable(0, seq, 0, 0);
    u_chan_ab.corrupt_seq(seq);
    u_agent_a.start_random(1, 1'b1);
    wait_state(0, STATE_FATAL, 3000, "the replayed double error");
    reg_read(0, ADDR_FATAL_LOG, log);
    expect_fatal_log(0, log);
    reg_write(0, ADDR_FATAL_LOG, 1);

    // Wait out the channel before the link reset, as software must
    wait_cycles(100);
    if (round == 0) recover_fatal_ends("recovery after the first double error");
  end

  reg_expect(0, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "CNT_ECC_UNCORR saturated");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "CNT_FATAL saturated");
endtask

// Fresh init flit from a reset peer while this end waits in init
task automatic test_peer_reset_in_init();
  logic [31:0] log;
  error_bring_up();
  send_and_settle(40, 40);

  // Drop the link and reset B while both ends are down
  $display("[cycle %0d] link drop, reset of B while down", cycle);
  u_phy.link_drop(300);
  wait_cycles(50);
  tb_reset_end(1'b1, 4);
  wait_state(0, STATE_FATAL, 5000, "the peer reset seen in init");
  reg_read(0, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 5, $sformatf("FATAL_LOG %08h, expected cause 5", log));
  expect_fatal_log(0, log);

  // Wait out the channel before the link reset, as software must
  wait_cycles(100);
  recover_fatal_ends("the link after a peer reset in init");
  send_and_settle(40, 40);
endtask

// Non-fresh phase 0 init flit whose expected number lies outside the window
task automatic test_init_window();
  int wr_ptr;
  logic [31:0] log;
  error_bring_up();
  send_and_settle(40, 0);

  // Send A back to init with a peer number far ahead of its last assigned flit
  wr_ptr = u_ref_a.wr_ptr;
  filter_start(0);
  forge(0, control_flit(FLIT_INIT, (wr_ptr + 100) & 255, 0, 1'b0));
  wait_forged(0, 1, 5000);
  wait_state(0, STATE_FATAL, 5000, "the peer number outside the window");
  filter_stop(0);
  reg_read(0, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 4, $sformatf("FATAL_LOG %08h, expected cause 4", log));
  expect_fatal_log(0, log);

  wait_cycles(100);
  recover_fatal_ends("the link after an init window error");
  send_and_settle(40, 40);
endtask

// CRC injection set while a replay runs lands on a replayed flit
task automatic test_inject_crc_replay();
  int acks;
  logic [31:0] count;
  error_bring_up();
  send_and_settle(70, 0);
  u_agent_a.start_random(200, 1'b1);
  wait_cycles(200);

  // Start a replay at A, then set the injection
  acks = watch_count[0][SIDE_TX][FLIT_RETRY_ACK];
  u_chan_ab.corrupt_next(FLIT_PROTOCOL, 1);
  wait_flits(0, SIDE_TX, FLIT_RETRY_ACK, acks + 1, 2000, "A's retry acknowledge");
  u_crc_phy_tx_a.allow_inverted = 1'b1;
  reg_write(0, ADDR_CTRL, 32'h2);
  wait_quiet_delivery(30000);
  u_crc_phy_tx_a.allow_inverted = 1'b0;

  reg_expect(0, ADDR_CTRL, 32'h2, 0, "INJ_CRC cleared after use");
  expect_that(u_crc_phy_tx_a.inverted == 1, $sformatf(
              "%0d flits with an inverted CRC from A, one expected", u_crc_phy_tx_a.inverted));

  // Check B, which retries twice if the injection missed the flit that closed the first retry
  reg_read(1, ADDR_CNT_CRC, count);
  expect_that(count == 1 || count == 2, $sformatf("CNT_CRC %0d at B, 1 or 2 expected", count));
  expect_healthy("CRC injection during a replay");
endtask

// Retry requests from an end whose window is full and whose packer waits
task automatic test_request_full_window();
  error_bring_up();
  u_agent_a.start_random(900, 1'b1);
  u_agent_b.start_random(900, 1'b1);
  wait_cycles(1500);
  for (int round = 0; round < 6; round++) begin
    $display("[cycle %0d] round %0d: corrupt a flit to A", cycle, round);
    u_chan_ba.corrupt_next(FLIT_PROTOCOL, 1);
    wait_cycles(1200);
  end
  wait_quiet_delivery(80000);
  expect_that(u_ref_a.outstanding_max == 64, $sformatf(
              "A's window never filled (%0d)", u_ref_a.outstanding_max));
  expect_healthy("requests with a full window");
endtask

// Acknowledge that passes the peer's expected number before activation
task automatic test_rewind_target_passed();
  int seq;
  int received;
  error_bring_up();
  send_and_settle(20, 20);

  // Send flit E and let B's acknowledge of it reach A
  seq = u_ref_a.wr_ptr;
  received = u_agent_b.received_count;
  u_agent_a.start_random(1, 1'b1);
  while (u_agent_b.received_count == received) @(posedge clk);
  wait_cycles(u_chan_ba.delay + 10);

  // Send A back to init with E, which A has already seen acknowledged, as the peer number
  $display("[cycle %0d] init flit with expected number %0d on the way to A", cycle, seq);
  filter_start(0);
  forge(0, control_flit(FLIT_INIT, seq, 0, 1'b0));
  wait_forged(0, 1, 5000);
  wait_cycles(200);
  filter_stop(0);

  wait_state(0, STATE_ACTIVE, 5000, "A after the exchange");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A");
  send_and_settle(40, 40);
  expect_healthy("peer number passed by an acknowledge");
endtask

// Forge a flit that makes A fatal and place one APB access of A relative to its arrival
task automatic forged_fatal(input bit [2047:0] flit, input int offset, input bit is_write,
                            input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata);
  int type_code;
  int arrivals;
  bit slverr;
  type_code = flit[3:0];
  arrivals = watch_count[0][SIDE_RX][type_code];
  filter_start(0);
  forge(0, flit);
  // Wait for this flit by its acknowledge field, because idle flits of the peer arrive too
  while (watch_count[0][SIDE_RX][type_code] == arrivals ||
         watch_last_seq[0][SIDE_RX][type_code] != flit[11:4] ||
         watch_last_ack[0][SIDE_RX][type_code] != flit[19:12])
    @(posedge clk);
  u_apb_a.transfer_at(watch_last_cycle[0][SIDE_RX][type_code] + offset, is_write, addr, data,
                      4'hF, rdata, slverr);
  expect_that(!slverr, "access next to the fatal error answered with pslverr");
  wait_state(0, STATE_FATAL, 2000, "the forged flit");
  filter_stop(0);

  // Wait out the channel before the link reset, as software must
  wait_cycles(100);
  recover_fatal_ends("the link after a forged flit");
endtask

// Retry request outside A's window
function automatic bit [2047:0] request_outside();
  return control_flit(FLIT_RETRY_REQ, (u_ref_a.wr_ptr + 100) & 255, 0, 1'b0);
endfunction

// Idle flit with an acknowledge outside A's outstanding range
function automatic bit [2047:0] ack_outside();
  return control_flit(FLIT_IDLE, u_ref_b.wr_ptr, (u_ref_a.wr_ptr + 100) & 255, 1'b1);
endfunction

// FATAL_LOG cleared in the cycle a new fatal error is logged, the error made by a forged flit
task automatic test_fatal_clear_meets_event(input bit by_ack);
  int offset;
  logic [31:0] previous;
  logic [31:0] data;
  logic [31:0] log;
  error_bring_up();
  send_and_settle(10, 10);

  // Find the cycle that counts the fatal error, the last that still reads the old count
  offset = -1;
  for (int probe = 3; probe <= 12; probe++) begin
    reg_read(0, ADDR_CNT_FATAL, previous);
    forged_fatal(by_ack ? ack_outside() : request_outside(), probe, 1'b0, ADDR_CNT_FATAL, 0, data);
    if (data != previous) break;
    offset = probe;
  end
  $display("[cycle %0d] fatal error counted at offset %0d", cycle, offset);
  expect_that(offset >= 0 && offset < 12, "no cycle found that counts the fatal error");

  // Clear the held log in that cycle, with other pointers than the log holds
  send_and_settle(5, 0);
  reg_read(0, ADDR_FATAL_LOG, previous);
  expect_that(previous[0], "FATAL_LOG of the last probe not held");
  forged_fatal(by_ack ? ack_outside() : request_outside(), offset, 1'b1, ADDR_FATAL_LOG, 32'h1,
               data);
  reg_read(0, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == (by_ack ? 3 : 2) && log[23:8] != previous[23:8], $sformatf(
              "FATAL_LOG %08h after a clear in the capture cycle, held %08h", log, previous));

  // Clear it one cycle later, which leaves the log empty
  forged_fatal(by_ack ? ack_outside() : request_outside(), offset + 1, 1'b1, ADDR_FATAL_LOG,
               32'h1, data);
  reg_expect(0, ADDR_FATAL_LOG, 32'h1, 0, "FATAL_LOG cleared after the capture");
  send_and_settle(20, 20);
endtask

string coverage_request = "";
int coverage_test = 0;
bit coverage_finished = 1'b0;

task automatic run_coverage(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_reserved_type": coverage_test = 1;
    "cov_activate_tries_max": coverage_test = 2;
    "cov_retrain_link_drop": coverage_test = 3;
    "cov_counter_saturation": coverage_test = 4;
    "cov_peer_reset_in_init": coverage_test = 5;
    "cov_init_window": coverage_test = 6;
    "cov_inject_crc_replay": coverage_test = 7;
    "cov_request_full_window": coverage_test = 8;
    "cov_rewind_target_passed": coverage_test = 9;
    "cov_fatal_clear_meets_event": coverage_test = 10;
    "cov_fatal_clear_ack_range": coverage_test = 11;
    default: found = 1'b0;
  endcase
  if (!found) return;
  coverage_request = name;
  wait (coverage_finished);
endtask

// Start the requested test
initial begin
  wait (coverage_test == 1);
  test_reserved_type();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 2);
  test_activate_tries_max();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 3);
  test_retrain_link_drop();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 4);
  test_counter_saturation();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 5);
  test_peer_reset_in_init();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 6);
  test_init_window();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 7);
  test_inject_crc_replay();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 8);
  test_request_full_window();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 9);
  test_rewind_target_passed();
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 10);
  test_fatal_clear_meets_event(1'b0);
  coverage_finished = 1'b1;
end

initial begin
  wait (coverage_test == 11);
  test_fatal_clear_meets_event(1'b1);
  coverage_finished = 1'b1;
end
