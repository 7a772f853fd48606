// Single-cycle corner tests

localparam int CORNER_REQUEST_AT_ACTIVATE = 0;
localparam int CORNER_INJECT_AT_CLEAR = 1;
localparam int CORNER_EVENTS_TOGETHER = 2;
localparam int CORNER_CAUSES_TOGETHER = 3;
localparam int CORNER_ECC_AT_CLEAR = 4;
localparam int CORNER_STEP_AT_LINK_RESET = 5;
localparam int CORNER_SUCCESS_OUTSIDE_ACTIVE = 6;
localparam int CORNER_REWIND_AT_LINK_RESET = 7;

string corner_request = "";
int corner_test = 0;
bit corner_finished = 1'b0;

// Count corner cycles at A
int corner_hits[8];
logic [5:0] corner_events_last;
logic [4:0] corner_causes_last;

// Last-cycle values and the last cases seen at A
logic [7:0] corner_expected_last;
bit corner_link_reset_last = 1'b0;
bit corner_rst_n_last = 1'b0;
bit corner_success_due = 1'b0;
logic [15:0] corner_success_timer;
int corner_success_state = -1;
longint corner_rewind_cycle = -1;
bit corner_rewind_written = 1'b0;

initial for (int i = 0; i < 8; i++) corner_hits[i] = 0;

// The synthesized netlist keeps no checker names, so its build counts nothing.
`ifndef TLR_NETLIST
always @(negedge clk) if (corner_test != 0) begin
  if (u_a.u_rrsm.u_sva.request_at_activate) begin
    corner_hits[CORNER_REQUEST_AT_ACTIVATE]++;
    $display("[cycle %0d] A decodes a retry request for %0d in its activation cycle", cycle,
             u_a.u_rrsm.u_sva.rx_seq);
  end
  if (u_a.u_csr.u_csr_sva.inject_write_at_clear) begin
    corner_hits[CORNER_INJECT_AT_CLEAR]++;
    $display("[cycle %0d] A takes a write of INJ_CRC in the cycle it clears the bit", cycle);
  end
  if (u_a.u_csr.u_csr_sva.ecc_write_at_clear) begin
    corner_hits[CORNER_ECC_AT_CLEAR]++;
    $display("[cycle %0d] A takes a write of INJ_ECC_SINGLE in the cycle it clears the bit",
             cycle);
  end
  if (u_a.u_csr.u_csr_sva.events_together) begin
    corner_hits[CORNER_EVENTS_TOGETHER]++;
    corner_events_last = u_a.u_csr.u_csr_sva.count_event;
    $display("[cycle %0d] A counts events of classes %06b in one cycle", cycle,
             corner_events_last);
  end
  if (u_a.u_init.u_init_sva.causes_together) begin
    corner_hits[CORNER_CAUSES_TOGETHER]++;
    corner_causes_last = {
      u_a.u_init.u_init_sva.fatal_ecc,
      u_a.u_init.u_init_sva.peer_reset,
      u_a.u_init.u_init_sva.fatal_init_window,
      u_a.u_init.u_init_sva.fatal_ack_range,
      u_a.u_init.u_init_sva.fatal_req_window
    };
    $display("[cycle %0d] A meets fatal causes %05b (causes 6 to 2) in one cycle", cycle,
             corner_causes_last);
  end
end

// Compare with the last cycle's values before taking this cycle's
always @(negedge clk) begin
  // Expected number stepped in the link reset cycle
  if (corner_test != 0 && corner_rst_n_last && !corner_link_reset_last &&
      u_a.u_rx.u_rx_sva.link_reset && !u_a.u_rx.u_rx_sva.fatal &&
      u_a.u_rx.u_rx_sva.rx_expected != corner_expected_last + 8'(u_a.u_rx.u_rx_sva.rx_deliver))
  begin
    corner_hits[CORNER_STEP_AT_LINK_RESET]++;
    $display("[cycle %0d] A steps its expected number from %0d to %0d in its link reset cycle",
             cycle, corner_expected_last, u_a.u_rx.u_rx_sva.rx_expected);
  end

  // Retry success that stops the timer outside ACTIVE
  if (corner_success_due) begin
    corner_success_due = 1'b0;
    if (!u_a.u_lrsm.u_sva.timer_run_reg) begin
      corner_hits[CORNER_SUCCESS_OUTSIDE_ACTIVE]++;
      $display("[cycle %0d] A's retry timer stopped by a success in state %0d, value %0d then %0d",
               cycle, corner_success_state, corner_success_timer, u_a.u_lrsm.u_sva.timer_reg);
    end
  end
  if (corner_test != 0 && u_a.u_lrsm.u_sva.run && !u_a.u_lrsm.u_sva.active &&
      !u_a.u_lrsm.u_sva.link_activate && !u_a.u_lrsm.u_sva.init_timeout_event &&
      u_a.u_lrsm.u_sva.success && u_a.u_lrsm.u_sva.timer_run_reg) begin
    corner_success_due = 1'b1;
    corner_success_timer = u_a.u_lrsm.u_sva.timer_reg;
    corner_success_state = int'(u_a.u_lrsm.u_sva.link_state);
  end

  // Rewind with a NEW flit partly written
  if (u_a.u_rbuf.u_sva.rewind) begin
    corner_rewind_cycle = cycle;
    corner_rewind_written = u_a.u_rbuf.u_sva.wr_en && u_a.u_rbuf.u_sva.wr_beat == 2'd3;
  end
  if (corner_test != 0 && u_a.u_rbuf.u_sva.rst_n && u_a.u_rbuf.u_sva.rewind &&
      u_a.u_rbuf.u_sva.link_reset && u_a.u_rbuf.u_sva.partial_reg &&
      !(u_a.u_rbuf.u_sva.wr_en && u_a.u_rbuf.u_sva.wr_beat == 2'd3)) begin
    corner_hits[CORNER_REWIND_AT_LINK_RESET]++;
    $display("[cycle %0d] A rewinds in its link reset cycle with beats 0 to %0d of a flit written",
             cycle, u_a.u_rbuf.u_sva.next_beat_reg - 2'd1);
  end

  corner_expected_last = u_a.u_rx.u_rx_sva.rx_expected;
  corner_link_reset_last = u_a.u_rx.u_rx_sva.link_reset;
  corner_rst_n_last = u_a.u_rx.u_rx_sva.rst_n;
end
`endif

// Build an init flit with a good CRC
function automatic bit [2047:0] init_flit(int seq, bit fresh, bit phase);
  bit [2047:0] flit;
  flit = '0;
  flit[3:0] = 4'(FLIT_INIT);
  flit[11:4] = 8'(seq);
  flit[21] = fresh;
  flit[22] = phase;
  flit[2047-:32] = tlr_crc32(flit, 252);
  return flit;
endfunction

// Drop the link and pass B's init flits to A only from B's first phase 1 flit on
// A's PHY is stalled so that this flit's first beat reaches A at a chosen phase (0 to 3) of A's
// flit boundaries, because the activation cycle depends on that phase.
task automatic phase1_first(input int phase, input bit forge_first, input bit [2047:0] first,
                            output longint arrival);
  longint sent;
  longint last_a;
  int shift;
  u_phy.link_drop(100);
  u_chan_ba.drop_next(FLIT_INIT, 100000);
  wait_cycles(8);
  case_watch_start();

  // Pass B's first phase 1 flit
  while (!(u_b.m_phy_tx_valid && u_b.m_phy_tx_ready && u_b.m_phy_tx_sof &&
           u_b.m_phy_tx_data[3:0] == FLIT_INIT && u_b.m_phy_tx_data[22]))
    @(negedge clk);
  u_chan_ba.drop_next(FLIT_INIT, 0);
  if (forge_first) begin
    filter_all[0] = 1'b1;
    forge(0, first);
  end
  sent = cycle;

  // Set the phase
  last_a = case_tx_cycle[0][case_tx_cycle[0].size()-1];
  shift = int'((sent + u_chan_ba.delay - last_a) % 4);
  shift = (shift - phase + 4) % 4;
  $display("[cycle %0d] B's first phase 1 init flit sent, A stalled %0d cycles", cycle, shift);
  if (shift > 0) hold_ready(0, shift);

  while (!(u_a.s_phy_rx_valid && u_a.s_phy_rx_sof)) @(negedge clk);
  arrival = cycle;
  @(negedge clk);
endtask

// Retry request in the activation cycle
// A hears B first in phase 1, so A activates on sending its own phase 1 flit, and B's next init
// flit is replaced by a request. Only one phase in four meets the activation cycle, so the
// rounds step through the phases and the strict checks apply to the rounds that met it.
task automatic test_request_in_activation();
  int rounds = 8;
  int hits_before;
  int hit_rounds = 0;
  int seq;
  int next;
  int owed_to_b;
  int peer_seq;
  int peer_next;
  int placed;
  int requests;
  longint arrival;
  string what;
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  send_and_settle(20, 20);

  for (int round = 0; round < rounds; round++) begin
    // Leave delivered flits unacknowledged
    u_agent_a.start_random(30, 1'b1);
    while (u_agent_a.to_send > 0 || tx_valid_a) @(negedge clk);
    wait_cycles(4);
    filter_start(0);
    hits_before = corner_hits[CORNER_REQUEST_AT_ACTIVATE];
    requests = watch_count[0][SIDE_RX][FLIT_RETRY_REQ];
    phase1_first(round % 4, 1'b0, '0, arrival);

    // Request A's oldest held flit
    seq = (u_ref_a.ack_seen + 1) & 255;
    next = u_ref_a.wr_ptr;
    owed_to_b = u_ref_b.rx_expected;
    peer_seq = u_ref_a.rx_expected;
    peer_next = u_ref_b.wr_ptr;
    $display("[cycle %0d] round %0d: phase %0d, request for %0d, B expects %0d, A next %0d",
             arrival, round, round % 4, seq, owed_to_b, next);
    expect_that(seq != owed_to_b, $sformatf(
                "round %0d: A holds no flit that B has delivered", round));
    filter_all[0] = 1'b1;
    placed = filter_replaced[0];
    forge(0, control_flit(FLIT_RETRY_REQ, seq, seq - 1, u_ref_b.delivered_any));
    wait_forged(0, placed + 1, 5000);
    while (watch_count[0][SIDE_RX][FLIT_RETRY_REQ] == requests) @(negedge clk);
    filter_all[0] = 1'b0;

    wait_state(0, STATE_ACTIVE, 5000, "A after the request");
    wait_state(1, STATE_ACTIVE, 5000, "B after the exchange");
    wait_quiet_delivery(20000);
    wait_cycles(400);
    filter_stop(0);
    print_sent_after_init(0, 6);

    // Check the rounds that met it
    if (corner_hits[CORNER_REQUEST_AT_ACTIVATE] > hits_before) begin
      hit_rounds++;
      what = $sformatf("request in the activation cycle, round %0d", round);
      check_init_replay(0, seq, next, 1'b1, what);
      check_init_replay(1, peer_seq, peer_next, 1'b0, what);
    end else begin
      $display("[cycle %0d] round %0d: the request missed A's activation cycle", cycle, round);
    end
    expect_healthy($sformatf("round %0d", round));
  end

  $display("[cycle %0d] %0d of %0d rounds met the activation cycle", cycle, hit_rounds, rounds);
  expect_that(hit_rounds > 0, "no retry request met A's activation cycle");
  reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at A");
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at B");
endtask

// Corrupt A's next flit and wait for B's request
task automatic replay_from_request(output int seq, output longint request_cycle);
  int requests;
  seq = u_ref_a.wr_ptr;
  requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  u_chan_ab.corrupt_seq(seq);
  u_agent_a.start_random(1, 1'b1);
  while (watch_count[1][SIDE_TX][FLIT_RETRY_REQ] == requests) @(posedge clk);
  request_cycle = watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ];
endtask

// Wait for a quiet link
task automatic settle_replay();
  wait_quiet_delivery(20000);
  wait_cycles(300);
endtask

// INJ_CRC written in its clear cycle
// The injection is placed on a replayed flit, because the replay follows B's request through
// the channel and its choice lies a fixed number of cycles after the request.
task automatic test_inject_write_at_clear();
  int offset;
  int seq;
  int inverted;
  logic [31:0] data;
  logic [31:0] count;
  longint request_cycle;
  bit slverr;
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(10, 0);
  u_crc_phy_tx_a.allow_inverted = 1'b1;

  // Find the clear cycle
  offset = -1;
  for (int probe = u_chan_ba.delay - 2; probe <= u_chan_ba.delay + 40; probe++) begin
    replay_from_request(seq, request_cycle);
    reg_write(0, ADDR_CTRL, 32'h2);
    u_apb_a.transfer_at(request_cycle + probe, 1'b0, ADDR_CTRL, 0, 4'hF, data, slverr);
    settle_replay();
    if (!data[1]) break;
    offset = probe;
  end
  $display("[cycle %0d] INJ_CRC cleared %0d cycles after B's request", cycle, offset);
  expect_that(offset >= u_chan_ba.delay - 2 && offset < u_chan_ba.delay + 40,
              "no cycle found that clears INJ_CRC");
  reg_expect(0, ADDR_CTRL, 32'h2, 0, "INJ_CRC cleared after the probes");

  // Write the bit in that cycle
  reg_write(1, ADDR_CNT_CRC, 0);
  reg_write(0, ADDR_CNT_REPLAY, 0);
  inverted = u_crc_phy_tx_a.inverted;
  replay_from_request(seq, request_cycle);
  reg_write(0, ADDR_CTRL, 32'h2);
  u_apb_a.transfer_at(request_cycle + offset, 1'b1, ADDR_CTRL, 32'h2, 4'hF, data, slverr);
  expect_that(!slverr, "CTRL write answered with pslverr");
  settle_replay();
  $display("[cycle %0d] %0d flits with an inverted CRC from A after the write", cycle,
           u_crc_phy_tx_a.inverted - inverted);
  expect_that(corner_hits[CORNER_INJECT_AT_CLEAR] > 0, "the write missed the clear cycle");
  expect_that(u_crc_phy_tx_a.inverted - inverted == 2, $sformatf(
              "%0d replays of flit %0d with an inverted CRC, 2 expected",
              u_crc_phy_tx_a.inverted - inverted,
              seq
              ));
  reg_expect(0, ADDR_CTRL, 32'h2, 0, "INJ_CRC cleared by the second injection");
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 3, "three replays of the flit");
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "one corrected retry at B");
  reg_read(1, ADDR_CNT_RETRAIN, count);
  expect_that(count == 0, $sformatf("CNT_RETRAIN %0d at B", count));
  u_crc_phy_tx_a.allow_inverted = 1'b0;
  expect_healthy("INJ_CRC written in its clear cycle");
endtask

// INJ_ECC_SINGLE written in its clear cycle
// The injection is placed on a new flit that A's packer offers once A sends its retry
// acknowledge. The flit waits for the replay, so its write lies a fixed number of cycles after
// the acknowledge.
task automatic ecc_clear_round(input int offset, input bit is_write, output logic [31:0] data);
  int seq;
  longint request_cycle;
  longint ack_cycle;
  bit slverr;
  replay_from_request(seq, request_cycle);
  reg_write(0, ADDR_CTRL, 32'h4);
  while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
           u_a.m_phy_tx_data[3:0] == FLIT_RETRY_ACK))
    @(negedge clk);
  ack_cycle = cycle;
  u_agent_a.start_random(1, 1'b1);
  u_apb_a.transfer_at(ack_cycle + offset, is_write, ADDR_CTRL, 32'h4, 4'hF, data, slverr);
  expect_that(!slverr, "CTRL access answered with pslverr");
endtask

task automatic test_ecc_write_at_clear();
  int offset;
  int seq;
  logic [31:0] data;
  logic [31:0] count;
  longint request_cycle;
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(10, 0);

  // Find the clear cycle
  offset = -1;
  for (int probe = 4; probe <= 40; probe++) begin
    ecc_clear_round(probe, 1'b0, data);
    settle_replay();
    if (!data[2]) break;
    offset = probe;
  end
  $display("[cycle %0d] INJ_ECC_SINGLE cleared %0d cycles after A's retry acknowledge", cycle,
           offset);
  expect_that(offset >= 4 && offset < 40, "no cycle found that clears INJ_ECC_SINGLE");
  reg_expect(0, ADDR_CTRL, 32'h4, 0, "INJ_ECC_SINGLE cleared after the probes");

  // Write the bit in that cycle
  ecc_clear_round(offset, 1'b1, data);
  settle_replay();
  expect_that(corner_hits[CORNER_ECC_AT_CLEAR] > 0, "the write missed the clear cycle");
  reg_expect(0, ADDR_CTRL, 32'h4, 32'h4, "INJ_ECC_SINGLE still set after the write");

  // Check that the next flit takes it
  reg_read(0, ADDR_CNT_ECC_CORR, count);
  replay_from_request(seq, request_cycle);
  settle_replay();
  reg_expect(0, ADDR_CTRL, 32'h4, 0, "INJ_ECC_SINGLE cleared by the next flit");
  reg_expect(0, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFF, count + 1,
             "the next flit's replay corrects the injected word");
  expect_healthy("INJ_ECC_SINGLE written in its clear cycle");
endtask

// Upset words of beat 0 of a stored flit
task automatic flip_words(input int seq, input int singles[$], input int double_lane);
  foreach (singles[i]) flip_stored_bit(1'b0, {seq[5:0], 2'd0}, 64 * singles[i]);
  if (double_lane >= 0) begin
    flip_stored_bit(1'b0, {seq[5:0], 2'd0}, 64 * double_lane);
    flip_stored_bit(1'b0, {seq[5:0], 2'd0}, 64 * double_lane + 1);
  end
endtask

// Replay one flit with upsets
task automatic replay_with_upsets(input int singles[$], input int double_lane, output int seq,
                                  output longint request_cycle);
  int sent;
  int requests;
  seq = u_ref_a.wr_ptr;
  sent = watch_count[0][SIDE_TX][FLIT_PROTOCOL];
  requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  u_chan_ab.corrupt_seq(seq);
  u_agent_a.start_random(1, 1'b1);
  while (watch_count[0][SIDE_TX][FLIT_PROTOCOL] == sent) @(posedge clk);
  flip_words(seq, singles, double_lane);
  if (double_lane >= 0) allow_uncorrectable(0, seq, 0, double_lane);
  while (watch_count[1][SIDE_TX][FLIT_RETRY_REQ] == requests) @(posedge clk);
  request_cycle = watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ];
endtask

// Events of two classes in one cycle
// One replayed beat holds an uncorrectable and a corrected word. FIRST_ERR is cleared in that
// cycle, because the replay event ahead of it would otherwise hold the log.
task automatic test_events_together();
  int offset;
  int seq;
  int singles[$];
  logic [31:0] previous[6];
  logic [31:0] data;
  logic [31:0] log;
  longint request_cycle;
  bit slverr;
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  send_and_settle(10, 0);

  // Find the counting cycle
  offset = -1;
  singles = '{0};
  for (int probe = u_chan_ba.delay - 2; probe <= u_chan_ba.delay + 40; probe++) begin
    reg_read(0, ADDR_CNT_ECC_CORR, previous[0]);
    replay_with_upsets(singles, -1, seq, request_cycle);
    u_apb_a.transfer_at(request_cycle + probe, 1'b0, ADDR_CNT_ECC_CORR, 0, 4'hF, data, slverr);
    settle_replay();
    if (data != previous[0]) break;
    offset = probe;
  end
  $display("[cycle %0d] corrected word counted %0d cycles after B's request", cycle, offset);
  expect_that(offset >= u_chan_ba.delay - 2 && offset < u_chan_ba.delay + 40,
              "no cycle found that counts the corrected word");

  // Replay both words
  // The double error is placed in lane 0 because the models take a zeroed header only from a
  // zeroed lane 0.
  for (int i = 0; i < 6; i++) reg_read(0, 12'(ADDR_CNT_CRC + 4 * i), previous[i]);
  reg_write(0, ADDR_FATAL_LOG, 1);
  singles = '{1};
  replay_with_upsets(singles, 0, seq, request_cycle);
  u_apb_a.transfer_at(request_cycle + offset, 1'b1, ADDR_FIRST_ERR, 32'h1, 4'hF, data, slverr);
  wait_state(0, STATE_FATAL, 3000, "the uncorrectable word");
  expect_that(corner_hits[CORNER_EVENTS_TOGETHER] > 0, "no two events met in one cycle");
  expect_that(corner_events_last == 6'b001100, $sformatf(
              "classes %06b met, ECC corrected and uncorrectable expected", corner_events_last));

  // Check counters and logs
  reg_expect(0, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFF, previous[2] + 1, "one more corrected word");
  reg_expect(0, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFF, previous[3] + 1,
             "one more uncorrectable word");
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, previous[1] + 1, "one more replay");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, previous[5] + 1, "one fatal error");
  reg_expect(0, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(seq), 4'h0, 3'd2, 1'b1},
             "FIRST_ERR takes the corrected word of the two");
  reg_read(0, ADDR_FATAL_LOG, log);
  expect_that(log[7:4] == 6, $sformatf("FATAL_LOG %08h, expected cause 6", log));
  expect_fatal_log(0, log);

  // Wait out the channel before the link reset, as software must
  wait_cycles(100);
  recover_fatal_ends("the link after the uncorrectable word");
  send_and_settle(20, 20);
endtask

// Fatal causes 4 and 5 in one cycle
// A first hears a forged phase 1 init flit with a peer number outside its window, then a fresh
// phase 0 init flit. In one phase of four the window check fails as the fresh flit is decoded.
task automatic test_fatal_causes_together();
  int rounds = 8;
  int hits_before;
  int hit_rounds = 0;
  logic [31:0] log;
  longint arrival;
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  send_and_settle(20, 20);

  for (int round = 0; round < rounds; round++) begin
    for (int e = 0; e < 2; e++) reg_write(e, ADDR_FATAL_LOG, 1);
    filter_start(0);
    hits_before = corner_hits[CORNER_CAUSES_TOGETHER];
    phase1_first(round % 4, 1'b1, init_flit((u_ref_a.wr_ptr + 100) & 255, 1'b0, 1'b1), arrival);
    forge(0, init_flit(0, 1'b1, 1'b0));
    $display("[cycle %0d] round %0d: phase %0d, peer number %0d and a fresh flit on the way",
             arrival, round, round % 4, (u_ref_a.wr_ptr + 100) & 255);
    wait_state(0, STATE_FATAL, 5000, "A after the forged init flits");
    filter_stop(0);
    reg_read(0, ADDR_FATAL_LOG, log);
    expect_fatal_log(0, log);

    // Check the logged cause
    if (corner_hits[CORNER_CAUSES_TOGETHER] > hits_before) begin
      hit_rounds++;
      $display("[cycle %0d] round %0d: both causes in one cycle, FATAL_LOG %08h", cycle, round,
               log);
      expect_that(corner_causes_last == 5'b01100, $sformatf(
                  "round %0d: causes %05b met, 4 and 5 expected", round, corner_causes_last));
      expect_that(log[0] && log[7:4] == 4, $sformatf(
                  "round %0d: FATAL_LOG %08h after causes 4 and 5 in one cycle, cause 4 expected",
                  round,
                  log
                  ));
    end else begin
      $display("[cycle %0d] round %0d: the causes came in different cycles (cause %0d logged)",
               cycle, round, log[7:4]);
      expect_that(log[0] && (log[7:4] == 4 || log[7:4] == 5), $sformatf(
                  "round %0d: FATAL_LOG %08h, cause 4 or 5 expected", round, log));
    end

    // Wait out the channel before the link reset, as software must
    wait_cycles(100);
    recover_fatal_ends("the link after the forged init flits");
    send_and_settle(10, 10);
  end

  $display("[cycle %0d] %0d of %0d rounds met both causes in one cycle", cycle, hit_rounds,
           rounds);
  expect_that(hit_rounds > 0, "no round met both fatal causes in one cycle");
endtask

// Forge an acknowledge outside A's range
task automatic forge_bad_ack(output longint arrival);
  int arrivals;
  bit [2047:0] flit;
  flit = control_flit(FLIT_IDLE, u_ref_a.rx_expected, (u_ref_a.wr_ptr + 100) & 255, 1'b1);
  arrivals = watch_count[0][SIDE_RX][FLIT_IDLE];
  filter_start(0);
  filter_all[0] = 1'b1;
  forge(0, flit);
  while (watch_count[0][SIDE_RX][FLIT_IDLE] == arrivals ||
         watch_last_ack[0][SIDE_RX][FLIT_IDLE] != flit[19:12])
    @(negedge clk);
  filter_all[0] = 1'b0;
  arrival = watch_last_cycle[0][SIDE_RX][FLIT_IDLE];
endtask

// Note A's first fatal cycle
longint fatal_cycle_a = -1;

task automatic watch_fatal_a();
  fatal_cycle_a = -1;
`ifndef TLR_NETLIST
  fork
    begin
      while (!u_a.u_init.u_init_sva.in_fatal) @(negedge clk);
      fatal_cycle_a = cycle;
    end
  join_none
`endif
endtask

// Link reset fatal ends at once
task automatic link_reset_fatal_ends(input int timeout, output int resets_b);
  logic [31:0] status;
  logic [31:0] log;
  longint start;
  start = cycle;
  resets_b = 0;
  do begin
    reg_read(1, ADDR_LINK_STATUS, status);
    if (status[2:0] == STATE_FATAL) begin
      reg_read(1, ADDR_FATAL_LOG, log);
      $display("[cycle %0d] B fatal with FATAL_LOG %08h, link reset at once", cycle, log);
      expect_that(log[0] && log[7:4] == 5, $sformatf("B FATAL_LOG %08h, expected cause 5", log));
      expect_fatal_log(1, log);
      reg_write(1, ADDR_FATAL_LOG, 1);
      reg_write(1, ADDR_CTRL, 32'h1);
      resets_b++;
    end
    reg_read(0, ADDR_LINK_STATUS, status);
    if (status[2:0] == STATE_FATAL) begin
      $display("[cycle %0d] A fatal again, link reset at once", cycle);
      reg_write(0, ADDR_CTRL, 32'h1);
    end
    reg_read(1, ADDR_LINK_STATUS, status);
  end while (!(active_a && active_b && status[2:0] == STATE_ACTIVE) && cycle - start < timeout);
  wait_state(0, STATE_ACTIVE, 100, "A after the link resets");
  wait_state(1, STATE_ACTIVE, 100, "B after the link resets");
endtask

// Link reset in the cycle after a fatal error
// A sends its first flit while B still sends fresh phase 1 init flits, and A is made fatal and
// link reset at once. B's phase 1 flits still in the 100-cycle channel reach A in its hold-off.
task automatic test_link_reset_after_fatal();
  int offset;
  int resets_b;
  int stale;
  longint arrival;
  longint reset_cycle;
  logic [31:0] log;
  logic [31:0] data;
  bit slverr;
  u_phy.stall_mode = u_phy.STALL_NONE;
  expect_that(u_chan_ab.delay == 100 && u_chan_ba.delay == 100,
              "run with +CHANNEL_DELAY=100");

  // Measure the fatal delay
  error_bring_up();
  send_and_settle(10, 10);
  watch_fatal_a();
  forge_bad_ack(arrival);
  wait_state(0, STATE_FATAL, 2000, "the acknowledge outside the range");
  filter_stop(0);
  offset = int'(fatal_cycle_a - arrival);
  $display("[cycle %0d] A fatal %0d cycles after the last beat of the bad acknowledge", cycle,
           offset);
  expect_that(offset >= 3 && offset < 20, $sformatf("fatal offset %0d out of reach", offset));
  wait_cycles(250);
  recover_fatal_ends("the link after the measuring round");

  // Bring A up first
  bring_up_a_first();
  u_ref_a.check_holdoff = 1'b1;
  u_ref_b.check_holdoff = 1'b1;
  u_agent_a.start_random(1, 1'b1);
  while (u_ref_a.type_count[FLIT_PROTOCOL] == 0) @(posedge clk);
  expect_that(!active_b, "B already active when A sent its first flit");

  // Make A fatal and link reset it
  watch_fatal_a();
  forge_bad_ack(arrival);
  u_apb_a.transfer_at(arrival + offset, 1'b1, ADDR_CTRL, 32'h1, 4'hF, data, slverr);
  reset_cycle = arrival + offset + 1;
  filter_stop(0);
  $display("[cycle %0d] A fatal in cycle %0d, link reset in cycle %0d", cycle, fatal_cycle_a,
           reset_cycle);
  expect_that(!slverr && fatal_cycle_a == reset_cycle - 1, $sformatf(
              "link reset in cycle %0d, A fatal in cycle %0d", reset_cycle, fatal_cycle_a));
  reg_read(0, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 3 && log[23:8] == 16'h0100, $sformatf(
              "A FATAL_LOG %08h, expected cause 3 with ACK_PTR 0 and WR_PTR 1", log));
  reg_write(0, ADDR_FATAL_LOG, 1);

  // Count stale phase 1 flits at A
  stale = 0;
  fork
    begin
      repeat (2 * u_chan_ba.delay + 20) begin
        @(negedge clk);
        if (u_a.s_phy_rx_valid && u_a.s_phy_rx_sof && u_a.s_phy_rx_data[3:0] == FLIT_INIT &&
            u_a.s_phy_rx_data[22])
          stale++;
      end
    end
  join_none

  // Recover and send both ways
  link_reset_fatal_ends(20000, resets_b);
  $display("[cycle %0d] link active again, %0d phase 1 init flits of B reached A after its reset, %0d link resets of B",
           cycle, stale, resets_b);
  expect_that(stale > 0, "no phase 1 init flit of B reached A after its link reset");
  send_and_settle(60, 60);
  wait_state(0, STATE_ACTIVE, 100, "A after the traffic");
  wait_state(1, STATE_ACTIVE, 100, "B after the traffic");
  $display("[cycle %0d] %0d flits A to B and %0d B to A delivered since the bring-up", cycle,
           u_sb_ab.delivered, u_sb_ba.delivered);
endtask

// Recover B's fatal error after A's link reset
task automatic corner_link_back(input string what);
  logic [31:0] log;
  wait_state(1, STATE_FATAL, 5000, {"B after ", what});
  reg_read(1, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 5, $sformatf("B FATAL_LOG %08h, expected cause 5", log));
  expect_fatal_log(1, log);
  reg_write(1, ADDR_FATAL_LOG, 1);
  recover_fatal_ends({"the link after ", what});
  send_and_settle(20, 20);
endtask

// Delivery verdict in the link reset cycle
// B's next flit reaches A's s_phy_rx one channel delay after it leaves B, so the link reset can
// be placed from its first beat on B's m_phy_tx. Rounds place it 2, 1 and 0 cycles after the
// last beat and stop at the first that meets the verdict.
task automatic test_delivery_at_link_reset();
  int gap;
  int hit_gap = -1;
  int seq;
  int received;
  int hits_before;
  int rx_beats;
  int resets_b = 0;
  longint sent;
  longint last_beat;
  longint reset_cycle;
  logic [31:0] data;
  bit slverr;
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  send_and_settle(10, 10);

  for (int round = 0; round < 3 && hit_gap < 0; round++) begin
    gap = 2 - round;
    seq = u_ref_b.wr_ptr;
    received = u_agent_a.received_count;
    hits_before = corner_hits[CORNER_STEP_AT_LINK_RESET];

    // Time the link reset from B's flit
    u_agent_b.start_random(1, 1'b1);
    do @(negedge clk);
    while (!(u_b.m_phy_tx_valid && u_b.m_phy_tx_ready && u_b.m_phy_tx_sof &&
             u_b.m_phy_tx_data[3:0] == FLIT_PROTOCOL));
    sent = cycle;
    last_beat = sent + 3 + u_chan_ba.delay;
    reset_cycle = last_beat + gap;

    // Count m_rx beats at A around the link reset
    rx_beats = 0;
    fork
      while (cycle < reset_cycle + 20) begin
        @(negedge clk);
        if (u_a.m_rx_valid) rx_beats++;
      end
    join_none
    u_apb_a.transfer_at(reset_cycle - 1, 1'b1, ADDR_CTRL, 32'h1, 4'hF, data, slverr);
    expect_that(!slverr, "CTRL write answered with pslverr");
    while (cycle < reset_cycle + 22) @(posedge clk);
    $display("[cycle %0d] round %0d: flit %0d from B, last beat at A in cycle %0d, link reset in cycle %0d",
             cycle, round, seq, watch_last_cycle[0][SIDE_RX][FLIT_PROTOCOL], reset_cycle);
    expect_that(watch_last_seq[0][SIDE_RX][FLIT_PROTOCOL] == seq &&
                watch_last_cycle[0][SIDE_RX][FLIT_PROTOCOL] == last_beat, $sformatf(
                "flit %0d: last beat at A in cycle %0d, expected %0d", seq,
                watch_last_cycle[0][SIDE_RX][FLIT_PROTOCOL], last_beat));
    expect_that(rx_beats == 0 && u_agent_a.received_count == received, $sformatf(
                "%0d beats on A's m_rx around its link reset", rx_beats));
    reg_expect(0, ADDR_LINK_STATUS, 32'h0000_FF20, 32'h0000_0020,
               "A fresh with its expected number at zero");
    if (corner_hits[CORNER_STEP_AT_LINK_RESET] > hits_before) hit_gap = gap;
    else $display("[cycle %0d] round %0d: no verdict in the link reset cycle", cycle, round);

    // Bring the link back
    corner_link_back("A's link reset");
    resets_b++;
  end

  $display("[cycle %0d] verdict met the link reset %0d cycles after the last beat", cycle,
           hit_gap);
  expect_that(hit_gap >= 0, "no delivery verdict met A's link reset cycle");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A");
  reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, resets_b, "one fatal error at B per round");
endtask

// Open a retry at A for B's next flit and wait for its replay to leave B
task automatic replay_to_a(output int seq, output longint sent);
  seq = u_ref_b.wr_ptr;
  u_chan_ba.corrupt_seq(seq);
  u_agent_b.start_random(1, 1'b1);
  do @(negedge clk);
  while (!(u_b.m_phy_tx_valid && u_b.m_phy_tx_ready && u_b.m_phy_tx_sof &&
           u_b.m_phy_tx_data[3:0] == FLIT_RETRY_ACK));
  expect_that(u_b.m_phy_tx_data[11:4] == seq, $sformatf(
              "retry acknowledge for %0d, expected %0d", u_b.m_phy_tx_data[11:4], seq));
  sent = cycle;
endtask

// Retry success outside ACTIVE
// Part one drops A's link after the last beat of the replayed flit. Part two puts a forged
// phase 0 init flit in place of B's retry acknowledge, so the replayed flit right behind it is
// the first flit other than init that A hears in phase 1.
task automatic test_success_outside_active();
  int drop;
  int hit_drop = -1;
  int hit_state = -1;
  int seq;
  int received;
  int hits_before;
  int placed;
  int acks;
  longint sent;
  longint last_beat;
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  set_retry_timeout(2000);
  send_and_settle(10, 10);

  // Drop A's link after the replayed flit
  for (int round = 0; round < 3 && hit_drop < 0; round++) begin
    drop = round + 1;
    received = u_agent_a.received_count;
    hits_before = corner_hits[CORNER_SUCCESS_OUTSIDE_ACTIVE];
    replay_to_a(seq, sent);
    do @(negedge clk);
    while (!(u_b.m_phy_tx_valid && u_b.m_phy_tx_ready && u_b.m_phy_tx_sof &&
             u_b.m_phy_tx_data[3:0] == FLIT_PROTOCOL && u_b.m_phy_tx_data[11:4] == seq));
    last_beat = cycle + 3 + u_chan_ba.delay;
    while (cycle < last_beat + drop) @(negedge clk);
    force u_phy.link_up_a = 1'b0;
    $display("[cycle %0d] round %0d: A's link dropped %0d cycles after the last beat of flit %0d",
             cycle, round, drop, seq);
    wait_cycles(10);
    release u_phy.link_up_a;
    expect_that(watch_last_seq[0][SIDE_RX][FLIT_PROTOCOL] == seq &&
                watch_last_cycle[0][SIDE_RX][FLIT_PROTOCOL] == last_beat, $sformatf(
                "flit %0d: last beat at A in cycle %0d, expected %0d", seq,
                watch_last_cycle[0][SIDE_RX][FLIT_PROTOCOL], last_beat));

    wait_state(0, STATE_ACTIVE, 5000, "A after its link drop");
    wait_state(1, STATE_ACTIVE, 5000, "B after A's link drop");
    wait_quiet_delivery(5000);
    expect_that(u_agent_a.received_count == received + 1, $sformatf(
                "%0d flits delivered at A, expected 1", u_agent_a.received_count - received));
    reg_expect(0, ADDR_LINK_STATUS, 32'h0000_001F, 32'h0000_0002, "A active with its retry closed");
    if (corner_hits[CORNER_SUCCESS_OUTSIDE_ACTIVE] > hits_before) begin
      hit_drop  = drop;
      hit_state = corner_success_state;
    end else begin
      $display("[cycle %0d] round %0d: no success outside ACTIVE", cycle, round);
    end
    send_and_settle(10, 10);
  end
  $display("[cycle %0d] link drop %0d cycles after the last beat met the success in state %0d",
           cycle, hit_drop, hit_state);
  expect_that(hit_drop > 0 && hit_state == STATE_DOWN, $sformatf(
              "no success in DOWN after a link drop (state %0d)", hit_state));

  // Send A back to init in place of B's retry acknowledge
  hit_state = -1;
  filter_start(0);
  for (int round = 0; round < 2 && hit_state < 0; round++) begin
    received = u_agent_a.received_count;
    hits_before = corner_hits[CORNER_SUCCESS_OUTSIDE_ACTIVE];
    acks = watch_count[0][SIDE_RX][FLIT_RETRY_ACK];
    replay_to_a(seq, sent);

    // Arm the filter between the first beat of the flit ahead and that of the acknowledge
    while (cycle < sent + u_chan_ba.delay - 2) @(posedge clk);
    placed = filter_replaced[0];
    filter_all[0] = 1'b1;
    forge(0, init_flit(u_ref_b.rx_expected, 1'b0, 1'b0));
    wait_forged(0, placed + 1, 20);
    filter_all[0] = 1'b0;
    $display("[cycle %0d] round %0d: phase 0 init flit in place of B's retry acknowledge of %0d",
             cycle, round, seq);

    wait_state(0, STATE_ACTIVE, 5000, "A after the forged init flit");
    wait_quiet_delivery(5000);
    expect_that(watch_count[0][SIDE_RX][FLIT_RETRY_ACK] == acks,
                "B's retry acknowledge reached A");
    expect_that(u_agent_a.received_count == received + 1, $sformatf(
                "%0d flits delivered at A, expected 1", u_agent_a.received_count - received));
    reg_expect(0, ADDR_LINK_STATUS, 32'h0000_001F, 32'h0000_0002, "A active with its retry closed");
    reg_expect(1, ADDR_LINK_STATUS, 32'h0000_0007, 32'h0000_0002, "B active");
    if (corner_hits[CORNER_SUCCESS_OUTSIDE_ACTIVE] > hits_before) hit_state = corner_success_state;
    else $display("[cycle %0d] round %0d: no success outside ACTIVE", cycle, round);
    send_and_settle(10, 10);
  end
  filter_stop(0);
  $display("[cycle %0d] replayed flit after the forged init flit met the success in state %0d",
           cycle, hit_state);
  expect_that(hit_state == STATE_INIT, $sformatf(
              "no success in INIT after the forged init flit (state %0d)", hit_state));
  expect_healthy("success outside ACTIVE");
endtask

// Place B's idle flits to A at a phase of A's flit boundaries: the first beat of an idle
// arrives phase cycles after a first beat that A sends
task automatic align_rx_phase(input int phase);
  longint tx_first;
  longint rx_first;
  int shift;
  do @(negedge clk); while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof));
  tx_first = cycle;
  do @(negedge clk); while (!(u_a.s_phy_rx_valid && u_a.s_phy_rx_sof));
  rx_first = cycle;
  shift = (int'((rx_first - tx_first) % 4) - phase + 4) % 4;
  if (shift > 0) hold_ready(0, shift);
  wait_cycles(8);
endtask

// Send new flits from A and place a retry request for the first behind it
// With reset_after above zero, A is link reset that many cycles after the flit's first beat.
task automatic request_behind_new_flit(input int phase, input int reset_after, output int seq,
                                       output longint first, output longint request_last);
  int placed;
  logic [31:0] data;
  bit slverr;
  align_rx_phase(phase);
  placed = filter_replaced[0];
  seq = u_ref_a.wr_ptr;
  u_agent_a.start_random(8, 1'b1);
  do @(negedge clk); while (!(u_a.s_tx_valid && u_a.s_tx_ready && u_a.s_tx_sof));
  @(posedge clk);
  forge(0, control_flit(FLIT_RETRY_REQ, seq, seq - 1, u_ref_b.delivered_any));
  do @(negedge clk);
  while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
           u_a.m_phy_tx_data[3:0] == FLIT_PROTOCOL));
  first = cycle;
  expect_that(u_a.m_phy_tx_data[11:4] == seq, $sformatf(
              "first new flit %0d, expected %0d", u_a.m_phy_tx_data[11:4], seq));
  if (reset_after > 0) begin
    u_apb_a.transfer_at(first + reset_after - 1, 1'b1, ADDR_CTRL, 32'h1, 4'hF, data, slverr);
    expect_that(!slverr, "CTRL write answered with pslverr");
  end
  wait_forged(0, placed + 1, 40);
  wait_cycles(40);
  request_last = watch_last_cycle[0][SIDE_RX][FLIT_RETRY_REQ];
endtask

// Rewind in the link reset cycle
// A measures the cycle of the rewind behind its first new flit, and in the next round is link
// reset in that cycle. Rounds step through the phases of the request against A's boundaries
// and stop at the first that meets the case.
task automatic test_rewind_at_link_reset();
  int phase;
  int hit_phase = -1;
  int seq;
  int offset;
  int hits_before;
  longint first;
  longint request_last;
  logic [31:0] replays;
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  send_and_settle(10, 10);
  filter_start(0);

  for (int round = 0; round < 4 && hit_phase < 0; round++) begin
    phase = (round + 1) % 4;

    // Measure the rewind
    reg_read(0, ADDR_CNT_REPLAY, replays);
    corner_rewind_cycle = -1;
    request_behind_new_flit(phase, 0, seq, first, request_last);
    offset = int'(corner_rewind_cycle - first);
    $display("[cycle %0d] round %0d: phase %0d, flit %0d first sent in cycle %0d, request's last beat %0d cycles later, rewind %0d cycles later%s",
             cycle, round, phase, seq, first, request_last - first, offset,
             corner_rewind_written ? " with its last beat written" : "");
    wait_quiet_delivery(5000);
    reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, replays + 1, "one replay per request");
    if (corner_rewind_cycle < first || !corner_rewind_written) continue;

    // Link reset A in the rewind cycle
    reg_read(0, ADDR_CNT_REPLAY, replays);
    hits_before = corner_hits[CORNER_REWIND_AT_LINK_RESET];
    corner_rewind_cycle = -1;
    request_behind_new_flit(phase, offset, seq, first, request_last);
    $display("[cycle %0d] round %0d: flit %0d first sent in cycle %0d, request's last beat %0d cycles later, link reset in cycle %0d, rewind in cycle %0d",
             cycle, round, seq, first, request_last - first, first + offset, corner_rewind_cycle);
    reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, replays, "no replay counted at the link reset");
    reg_expect(0, ADDR_LINK_STATUS, 32'hFFFF_0020, 32'h0000_0020,
               "A fresh with its pointers at zero");
    if (corner_hits[CORNER_REWIND_AT_LINK_RESET] > hits_before) hit_phase = phase;
    else $display("[cycle %0d] round %0d: the link reset missed the rewind", cycle, round);
    corner_link_back("A's link reset");
  end
  filter_stop(0);
  $display("[cycle %0d] rewind met the link reset at phase %0d", cycle, hit_phase);
  expect_that(hit_phase >= 0, "no rewind met A's link reset cycle");

  // Replay a flit from the cleared buffer
  reg_read(0, ADDR_CNT_REPLAY, replays);
  replay_from_request(seq, first);
  settle_replay();
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, replays + 1, "one replay after the link resets");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A");
endtask

task automatic run_corners(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_request_in_activation": corner_test = 1;
    "cov_inject_write_at_clear": corner_test = 2;
    "cov_events_together": corner_test = 3;
    "cov_fatal_causes_together": corner_test = 4;
    "rst_link_reset_after_fatal": corner_test = 5;
    "cov_ecc_write_at_clear": corner_test = 6;
    "cov_delivery_at_link_reset": corner_test = 7;
    "cov_success_outside_active": corner_test = 8;
    "cov_rewind_at_link_reset": corner_test = 9;
    default: found = 1'b0;
  endcase
  if (!found) return;
  corner_request = name;
  wait (corner_finished);
endtask

// Start the requested test
initial begin
  wait (corner_test == 1);
  test_request_in_activation();
  corner_finished = 1'b1;
end

initial begin
  wait (corner_test == 2);
  test_inject_write_at_clear();
  corner_finished = 1'b1;
end

initial begin
  wait (corner_test == 3);
  test_events_together();
  corner_finished = 1'b1;
end

initial begin
  wait (corner_test == 4);
  test_fatal_causes_together();
  corner_finished = 1'b1;
end

initial begin
  wait (corner_test == 5);
  test_link_reset_after_fatal();
  corner_finished = 1'b1;
end

initial begin
  wait (corner_test == 6);
  test_ecc_write_at_clear();
  corner_finished = 1'b1;
end

initial begin
  wait (corner_test == 7);
  test_delivery_at_link_reset();
  corner_finished = 1'b1;
end

initial begin
  wait (corner_test == 8);
  test_success_outside_active();
  corner_finished = 1'b1;
end

initial begin
  wait (corner_test == 9);
  test_rewind_at_link_reset();
  corner_finished = 1'b1;
end
