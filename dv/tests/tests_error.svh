// Error and retry tests

// Each test runs in its own initial process. Verilator inlines tasks into their caller, and
// one dispatch process calling every test becomes a C++ coroutine too large to compile.

// Register offsets and codes used by the error, register and reset tests
localparam logic [11:0] ADDR_ID = 12'h000;
localparam logic [11:0] ADDR_CTRL = 12'h004;
localparam logic [11:0] ADDR_RETRY_TIMEOUT = 12'h008;
localparam logic [11:0] ADDR_INIT_TIMEOUT = 12'h00C;
localparam logic [11:0] ADDR_LINK_STATUS = 12'h010;
localparam logic [11:0] ADDR_INT_STATUS = 12'h014;
localparam logic [11:0] ADDR_INT_ENABLE = 12'h018;
localparam logic [11:0] ADDR_INT_MASK = 12'h01C;
localparam logic [11:0] ADDR_CNT_CRC = 12'h020;
localparam logic [11:0] ADDR_CNT_REPLAY = 12'h024;
localparam logic [11:0] ADDR_CNT_ECC_CORR = 12'h028;
localparam logic [11:0] ADDR_CNT_ECC_UNCORR = 12'h02C;
localparam logic [11:0] ADDR_CNT_RETRAIN = 12'h030;
localparam logic [11:0] ADDR_CNT_FATAL = 12'h034;
localparam logic [11:0] ADDR_FIRST_ERR = 12'h040;
localparam logic [11:0] ADDR_FATAL_LOG = 12'h044;
localparam logic [11:0] ADDR_INIT_HOLDOFF = 12'h050;

localparam int STATE_DOWN = 0;
localparam int STATE_INIT = 1;
localparam int STATE_ACTIVE = 2;
localparam int STATE_RETRAIN = 3;
localparam int STATE_FATAL = 4;

localparam int FLIT_PROTOCOL = 1;
localparam int FLIT_IDLE = 2;
localparam int FLIT_RETRY_REQ = 3;
localparam int FLIT_RETRY_ACK = 4;
localparam int FLIT_INIT = 5;

localparam int SIDE_TX = 0;
localparam int SIDE_RX = 1;
localparam int SIDE_DELIVER = 2;

localparam int RECOVERY_TARGET = 168;
localparam int FILL_TARGET_PERCENT = 93;

// Flit watch per end and side
int watch_beat[2][3];
logic [31:0] watch_header[2][3];
logic [511:0] watch_data[2][3][4];
int watch_count[2][3][8];
longint watch_last_cycle[2][3][8];
int watch_last_seq[2][3][8];
int watch_last_ack[2][3][8];
longint watch_first_sof_cycle[2][3];

// Retry recovery per receiving end
longint recovery_start[2][256];
bit recovery_open[2][256];
int recovery_max = 0;
int recovery_clean_max = 0;
int recovery_samples = 0;
int recovery_clean_samples = 0;
int damaged_copies[2][256];
int recovered_flits[2][256];
longint damage_cycles[$];
int damage_seen_ab = 0;
int damage_seen_ba = 0;

longint watch_cycle = 0;

// Loop bounds kept in variables so that Verilator does not unroll the test loops
int end_count = 2;
int last_counter = ADDR_CNT_FATAL;

function automatic void expect_that(bit ok, string what);
  if (!ok) tb_fail(what);
endfunction

function automatic string end_name(int e);
  return e ? "B" : "A";
endfunction

// Frame one beat of a watched port
function automatic void watch_take(int e, int side, bit sof, logic [511:0] data);
  int type_code;
  if (sof) begin
    watch_beat[e][side] = 0;
    watch_header[e][side] = data[31:0];
    watch_first_sof_cycle[e][side] = watch_cycle;
  end else if (watch_beat[e][side] < 0 || watch_beat[e][side] >= 3) begin
    return;
  end else begin
    watch_beat[e][side]++;
  end
  watch_data[e][side][watch_beat[e][side]] = data;
  if (watch_beat[e][side] != 3) return;

  watch_beat[e][side] = -1;
  type_code = watch_header[e][side][3:0] < 8 ? int'(watch_header[e][side][3:0]) : 0;
  watch_count[e][side][type_code]++;
  watch_last_cycle[e][side][type_code] = watch_cycle;
  watch_last_seq[e][side][type_code]   = watch_header[e][side][11:4];
  watch_last_ack[e][side][type_code]   = watch_header[e][side][19:12];

  if (side == SIDE_DELIVER) close_recovery(e, watch_header[e][side][11:4]);
endfunction

// Open and close recovery measurements
function automatic void open_recovery(int e, int seq);
  if (recovery_open[e][seq]) return;

  // Skip a damaged duplicate of a delivered flit, or its seq would next close 256 flits later
  if (!(e ? u_sb_ab.waiting(8'(seq)) : u_sb_ba.waiting(8'(seq)))) return;
  recovery_open[e][seq]  = 1'b1;
  recovery_start[e][seq] = watch_cycle;
endfunction

function automatic void close_recovery(int e, int seq);
  int span;
  int others;
  if (!recovery_open[e][seq]) return;
  recovery_open[e][seq] = 1'b0;
  span = int'(watch_cycle - recovery_start[e][seq]);
  others = 0;
  foreach (damage_cycles[i]) if (damage_cycles[i] >= recovery_start[e][seq] - 300) others++;
  recovery_samples++;
  recovered_flits[e][seq]++;
  if (span > recovery_max) recovery_max = span;
  if (others <= 1) begin
    recovery_clean_samples++;
    if (span > recovery_clean_max) recovery_clean_max = span;
  end
  $display("[%0t] recovery of flit %0d at end %s: %0d cycles%s", $time, seq, end_name(e), span,
           others <= 1 ? "" : " (overlapping damage)");
endfunction

function automatic void reset_recovery();
  recovery_max = 0;
  recovery_clean_max = 0;
  recovery_samples = 0;
  recovery_clean_samples = 0;
  for (int e = 0; e < 2; e++) begin
    for (int s = 0; s < 256; s++) begin
      recovery_open[e][s] = 1'b0;
      damaged_copies[e][s] = 0;
      recovered_flits[e][s] = 0;
    end
  end
endfunction

initial begin
  for (int e = 0; e < 2; e++) begin
    for (int side = 0; side < 3; side++) begin
      watch_beat[e][side] = -1;
      for (int t = 0; t < 8; t++) begin
        watch_count[e][side][t] = 0;
        watch_last_cycle[e][side][t] = 0;
      end
    end
    for (int s = 0; s < 256; s++) begin
      recovery_open[e][s] = 1'b0;
      damaged_copies[e][s] = 0;
      recovered_flits[e][s] = 0;
    end
  end
end

// Sample every watched port in the middle of the cycle
always @(negedge clk) begin
  watch_cycle = cycle;
  if (u_a.m_phy_tx_valid && u_a.m_phy_tx_ready)
    watch_take(0, SIDE_TX, u_a.m_phy_tx_sof, u_a.m_phy_tx_data);
  if (u_b.m_phy_tx_valid && u_b.m_phy_tx_ready)
    watch_take(1, SIDE_TX, u_b.m_phy_tx_sof, u_b.m_phy_tx_data);
  if (u_a.s_phy_rx_valid) watch_take(0, SIDE_RX, u_a.s_phy_rx_sof, u_a.s_phy_rx_data);
  if (u_b.s_phy_rx_valid) watch_take(1, SIDE_RX, u_b.s_phy_rx_sof, u_b.s_phy_rx_data);
  if (u_a.m_rx_valid) watch_take(0, SIDE_DELIVER, u_a.m_rx_sof, u_a.m_rx_data);
  if (u_b.m_rx_valid) watch_take(1, SIDE_DELIVER, u_b.m_rx_sof, u_b.m_rx_data);
  if (u_chan_ab.bad_copy) begin
    damaged_copies[1][u_chan_ab.bad_copy_seq]++;
    open_recovery(1, u_chan_ab.bad_copy_seq);
  end
  if (u_chan_ba.bad_copy) begin
    damaged_copies[0][u_chan_ba.bad_copy_seq]++;
    open_recovery(0, u_chan_ba.bad_copy_seq);
  end

  // Note every damaged flit, protocol or control, at the time it enters a channel
  while (damage_seen_ab < u_chan_ab.corrupted + u_chan_ab.dropped) begin
    damage_seen_ab++;
    damage_cycles.push_back(watch_cycle);
  end
  while (damage_seen_ba < u_chan_ba.corrupted + u_chan_ba.dropped) begin
    damage_seen_ba++;
    damage_cycles.push_back(watch_cycle);
  end
  while (damage_cycles.size() > 0 && damage_cycles[0] < watch_cycle - 2000)
  void'(damage_cycles.pop_front());
end

// Register access helpers
task automatic reg_read(input int e, input logic [11:0] addr, output logic [31:0] data);
  bit slverr;
  if (e) u_apb_b.read(addr, data, slverr);
  else u_apb_a.read(addr, data, slverr);
  expect_that(!slverr, $sformatf("end %s read of 0x%03h answered with pslverr", end_name(e), addr));
endtask

task automatic reg_write(input int e, input logic [11:0] addr, input logic [31:0] data);
  bit slverr;
  if (e) u_apb_b.write_resp(addr, data, 4'hF, slverr);
  else u_apb_a.write_resp(addr, data, 4'hF, slverr);
  expect_that(!slverr, $sformatf("end %s write of 0x%03h answered with pslverr", end_name(e), addr
              ));
endtask

task automatic reg_expect(input int e, input logic [11:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input string what);
  logic [31:0] data;
  reg_read(e, addr, data);
  expect_that((data & mask) == (value & mask), $sformatf(
              "end %s %s: read 0x%08h at 0x%03h, expected 0x%08h under mask 0x%08h",
              end_name(
                  e
              ),
              what,
              data,
              addr,
              value,
              mask
              ));
endtask

task automatic link_status(input int e, output int state, output int expected, output int wr_ptr,
                           output int ack_ptr);
  logic [31:0] data;
  reg_read(e, ADDR_LINK_STATUS, data);
  state = data[2:0];
  expected = data[15:8];
  wr_ptr = data[23:16];
  ack_ptr = data[31:24];
endtask

// Wait until an end has sent or received count flits of a type in total
task automatic wait_flits(input int e, input int side, input int type_code, input int count,
                          input int timeout, input string what);
  int waited = 0;
  while (watch_count[e][side][type_code] < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  expect_that(watch_count[e][side][type_code] >= count, $sformatf(
              "timeout after %0d cycles waiting for %s", timeout, what));
endtask

// Wait until every flit accepted at either end has been delivered at the other
task automatic wait_quiet_delivery(input int timeout);
  int waited = 0;
  while (waited < timeout && (u_agent_a.to_send > 0 || u_agent_b.to_send > 0 || tx_valid_a ||
                              tx_valid_b || u_sb_ab.pending() > 0 || u_sb_ba.pending() > 0)) begin
    @(posedge clk);
    waited++;
  end
  expect_that(waited < timeout, $sformatf(
              "delivery stalled: %0d and %0d flits to send, %0d A to B and %0d B to A undelivered",
              u_agent_a.to_send,
              u_agent_b.to_send,
              u_sb_ab.pending(),
              u_sb_ba.pending()
              ));
  wait_cycles(20);
endtask

// Wait for an end to reach a link state, polling LINK_STATUS
task automatic wait_state(input int e, input int state, input int timeout, input string what);
  int now_state;
  int expected;
  int wr_ptr;
  int ack_ptr;
  longint start;
  start = cycle;
  do begin
    link_status(e, now_state, expected, wr_ptr, ack_ptr);
  end while (now_state != state && cycle - start < timeout);
  expect_that(
      now_state == state, $sformatf(
      "end %s did not reach state %0d for %s (state %0d)", end_name(e), state, what, now_state));
endtask

// Check that neither end went fatal or retrained and both are active
task automatic expect_healthy(input string what);
  logic [31:0] data;
  for (int e = 0; e < 2; e++) begin
    reg_expect(e, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, {what, ": no fatal error"});
    reg_read(e, ADDR_LINK_STATUS, data);
    expect_that(data[2:0] == STATE_ACTIVE, $sformatf(
                "%s: end %s in state %0d, not active", what, end_name(e), data[2:0]));
  end
endtask

// Check a fatal end's logged pointers against the model and the scoreboard
function automatic void expect_fatal_log(int e, logic [31:0] log);
  string why;
  bit ok;
  ok = e ? u_ref_b.fatal_log_ok(log[15:8], log[23:16], why) :
      u_ref_a.fatal_log_ok(log[15:8], log[23:16], why);
  expect_that(ok, $sformatf("end %s FATAL_LOG %08h: %s", end_name(e), log, why));
  ok = e ? u_sb_ba.fatal_range_ok(log[15:8], log[23:16], why) :
      u_sb_ab.fatal_range_ok(log[15:8], log[23:16], why);
  expect_that(ok, $sformatf("end %s FATAL_LOG %08h: %s", end_name(e), log, why));
endfunction

// Let the models see one stored word of an end go out as zeros with an inverted CRC
function automatic void allow_uncorrectable(int e, int seq, int beat, int lane);
  if (e) begin
    u_ref_b.expect_uncorrectable(seq, beat, lane);
    u_crc_phy_tx_b.expect_uncorrectable(seq, beat, lane);
  end else begin
    u_ref_a.expect_uncorrectable(seq, beat, lane);
    u_crc_phy_tx_a.expect_uncorrectable(seq, beat, lane);
  end
endfunction

// Set both ends' retry timeout
task automatic set_retry_timeout(input int cycles);
  reg_write(0, ADDR_RETRY_TIMEOUT, cycles);
  reg_write(1, ADDR_RETRY_TIMEOUT, cycles);
endtask

// Bring both ends up with the link active
task automatic error_bring_up();
  u_chan_ab.quiet = 1'b1;
  u_chan_ba.quiet = 1'b1;
  tb_reset_both();
  wait_link_active(20000);
  u_chan_ab.quiet = 1'b0;
  u_chan_ba.quiet = 1'b0;
  reset_recovery();

  // Clear the activation replay from the counters and logs
  for (int e = 0; e < end_count; e++) begin
    for (int addr = ADDR_CNT_CRC; addr <= last_counter; addr += 4) reg_write(e, 12'(addr), 0);
    reg_write(e, ADDR_FIRST_ERR, 1);
    reg_write(e, ADDR_FATAL_LOG, 1);
    reg_write(e, ADDR_INT_STATUS, 7);
  end
  $display("[cycle %0d] link active, counters and logs cleared", cycle);
endtask

// Send flits from A and let every one arrive, so the link is quiet afterwards
task automatic send_and_settle(input int from_a, input int from_b);
  if (from_a > 0) u_agent_a.start_random(from_a, 1'b1);
  if (from_b > 0) u_agent_b.start_random(from_b, 1'b1);
  wait_quiet_delivery(20000 + 20 * (from_a + from_b));
  wait_cycles(400);
endtask

// Ask for damage to every copy of one flit in one direction, up to a number of copies
task automatic corrupt_copies(input bit to_b, input int seq, input int copies);
  for (int copy = 0; copy < copies; copy++) begin
    int start;
    if (to_b) u_chan_ab.corrupt_seq(seq);
    else u_chan_ba.corrupt_seq(seq);
    start = to_b ? u_chan_ab.corrupted : u_chan_ba.corrupted;
    while ((to_b ? u_chan_ab.corrupted : u_chan_ba.corrupted) == start) @(posedge clk);
  end
endtask

// Force a retrain of one end
// Up to the given number of copies of one flit are damaged, and the rest are cancelled once the
// end raises phy_retrain_req. A bad copy that arrives while an earlier retry still waits for its
// acknowledge is only counted, so four tries can take more than four bad copies.
task automatic force_retrain(input int receiver, input int copies, input string label,
                             input string copies_text, input string tail, output int seq,
                             output bit ok);
  int waited = 0;
  string name;
  name = end_name(receiver);
  seq  = (receiver ? int'(u_ref_a.wr_ptr) : int'(u_ref_b.wr_ptr)) + 2;
  seq &= 255;
  $display("[cycle %0d] %s: corrupt %s of flit %0d to end %s%s", cycle, label, copies_text, seq,
           name, tail);
  if (receiver) u_chan_ab.corrupt_seq_copies(seq, copies);
  else u_chan_ba.corrupt_seq_copies(seq, copies);
  while (!(receiver ? retrain_req_b : retrain_req_a) && waited < 50_000) begin
    @(posedge clk);
    waited++;
  end
  u_chan_ab.cancel_seq_requests();
  u_chan_ba.cancel_seq_requests();
  ok = waited < 50_000;
  expect_that(
      ok, $sformatf(
      "%s: end %s did not retrain after up to %0d bad copies of flit %0d", label, name, copies, seq
      ));
endtask

// Hold an end's PHY ready low for a number of cycles
task automatic hold_ready(input int e, input int cycles);
  if (e) force u_phy.tx_ready_b = 1'b0;
  else force u_phy.tx_ready_a = 1'b0;
  repeat (cycles) @(posedge clk);
  if (e) release u_phy.tx_ready_b;
  else release u_phy.tx_ready_a;
endtask

// Random errors in both directions
task automatic test_random(input string name, input int flits, input bit check_fill);
  if (u_chan_ab.error_ppm == 0 && u_chan_ab.burst_ppm == 0 && u_chan_ab.drop_ppm == 0) begin
    u_chan_ab.error_ppm = 1000;
    u_chan_ba.error_ppm = 1000;
  end
  $display("%s: %0d flits each way, error %0d ppm, burst %0d ppm, drop %0d ppm", name, flits,
           u_chan_ab.error_ppm, u_chan_ab.burst_ppm, u_chan_ab.drop_ppm);
  error_bring_up();
  u_agent_a.start_random(flits, 1'b1);
  u_agent_b.start_random(flits, 1'b1);

  // Measure fill while both agents still have flits to offer
  wait_both_sent(100);
  fill_start();
  while (u_agent_a.to_send > 100 && u_agent_b.to_send > 100) begin
    wait_cycles(100);
    if (u_agent_a.sent_count % 1000 < 25)
      $display("[cycle %0d] sent %0d and %0d", cycle, u_agent_a.sent_count, u_agent_b.sent_count);
  end
  fill_stop();
  while (u_agent_a.to_send > 0 || u_agent_b.to_send > 0) wait_cycles(100);
  u_chan_ab.quiet = 1'b1;
  u_chan_ba.quiet = 1'b1;
  wait_quiet_delivery(100000);

  $display("%s: %0d damaged flits in all", name,
           u_chan_ab.corrupted + u_chan_ab.dropped + u_chan_ba.corrupted + u_chan_ba.dropped);
  $display("%s: retry recovery max %0d cycles over %0d single errors, %0d over all %0d", name,
           recovery_clean_max, recovery_clean_samples, recovery_max, recovery_samples);
  if (check_fill) fill_check(name, real'(FILL_TARGET_PERCENT));
  single_recovery_max   = recovery_clean_max;
  single_recovery_count = recovery_clean_samples;
  expect_that(recovery_clean_samples > 0, "no single-error recovery was measured");
  expect_that(recovery_clean_max <= RECOVERY_TARGET, $sformatf(
              "retry recovery %0d cycles over %0d", recovery_clean_max, RECOVERY_TARGET));
  expect_healthy(name);
endtask

// Both directions fail at once
task automatic test_both_directions();
  int seq_a;
  int seq_b;
  error_bring_up();
  u_agent_a.start_random(1200, 1'b1);
  u_agent_b.start_random(1200, 1'b1);
  wait_cycles(600);
  for (int round = 0; round < 16; round++) begin
    seq_a = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 6) & 255;
    seq_b = (watch_last_seq[1][SIDE_TX][FLIT_PROTOCOL] + 6) & 255;
    $display("[%0t] round %0d: corrupt A flit %0d and B flit %0d", $time, round, seq_a, seq_b);
    u_chan_ab.corrupt_seq(seq_a);
    u_chan_ba.corrupt_seq(seq_b);
    wait_cycles(500 + $urandom_range(16));
  end
  wait_quiet_delivery(50000);
  $display("both directions: retry recovery max %0d cycles over %0d recoveries", recovery_max,
           recovery_samples);
  expect_that(recovery_samples >= 20, $sformatf("only %0d recoveries measured", recovery_samples));
  expect_that(recovery_max <= RECOVERY_TARGET, $sformatf(
              "retry recovery %0d cycles over %0d", recovery_max, RECOVERY_TARGET));
  expect_healthy("both directions");
endtask

// Corrupted retry request, once with traffic and once on a quiet link
task automatic test_corrupt_request();
  int requests;
  error_bring_up();
  set_retry_timeout(400);
  send_and_settle(100, 0);

  // Lose the request for a protocol flit
  u_agent_a.start_random(200, 1'b1);
  wait_cycles(100);
  u_chan_ba.corrupt_next(FLIT_RETRY_REQ, 1);
  u_chan_ab.corrupt_next(FLIT_PROTOCOL, 1);
  wait_quiet_delivery(20000);
  expect_that(u_chan_ba.corrupted == 1, "the retry request was never corrupted");
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 1, "one replay after the repeated request");
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "one corrected CRC error");

  // Lose the request for an idle on a quiet link
  wait_cycles(400);
  requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  u_chan_ba.corrupt_next(FLIT_RETRY_REQ, 1);
  u_chan_ab.corrupt_next(FLIT_IDLE, 1);
  wait_flits(1, SIDE_TX, FLIT_RETRY_REQ, requests + 1, 2000, "the request after a corrupted idle");
  wait_cycles(2000);
  reg_expect(1, ADDR_LINK_STATUS, 32'h0000_0008, 0, "retry closed on a quiet link");
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain on a quiet link");
  send_and_settle(50, 50);
  expect_healthy("corrupted retry request");
endtask

// Corrupted retry acknowledge, with traffic and on a quiet link
task automatic test_corrupt_ack();
  int acks;
  error_bring_up();
  set_retry_timeout(400);
  send_and_settle(100, 0);

  u_agent_a.start_random(200, 1'b1);
  wait_cycles(100);
  u_chan_ab.corrupt_next(FLIT_PROTOCOL, 1);
  while (u_chan_ab.corrupted == 0) @(posedge clk);
  u_chan_ab.corrupt_next(FLIT_RETRY_ACK, 1);
  wait_quiet_delivery(20000);
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "one corrected CRC error");

  // Quiet link: idle lost, then its retry acknowledge lost
  wait_cycles(400);
  acks = u_chan_ab.corrupted;
  u_chan_ab.corrupt_next(FLIT_IDLE, 1);
  while (u_chan_ab.corrupted == acks) @(posedge clk);
  u_chan_ab.corrupt_next(FLIT_RETRY_ACK, 1);
  wait_cycles(3000);
  expect_that(u_chan_ab.corrupted == acks + 2,
              "the retry acknowledge on the quiet link was not corrupted");
  reg_expect(1, ADDR_LINK_STATUS, 32'h0000_0008, 0, "retry closed on a quiet link");
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain on a quiet link");
  send_and_settle(50, 50);
  expect_healthy("corrupted retry acknowledge");
endtask

// Error in a replayed flit: the receiver asks again as soon as the bad copy arrives
task automatic test_replayed_flit();
  int seq;
  int requests;
  longint arrival;
  error_bring_up();
  set_retry_timeout(4000);
  send_and_settle(80, 0);
  u_agent_a.start_random(300, 1'b1);
  wait_cycles(60);
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 4) & 255;
  $display("[%0t] corrupt the first two copies of flit %0d", $time, seq);
  requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  corrupt_copies(1'b1, seq, 2);
  while (!(u_chan_ab.bad_copy && u_chan_ab.bad_copy_seq == seq)) @(posedge clk);
  arrival = cycle;
  wait_flits(1, SIDE_TX, FLIT_RETRY_REQ, requests + 2, 200, "the second retry request");
  $display("[%0t] second request left %0d cycles after the bad replayed copy", $time,
           watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ] - arrival);
  expect_that(watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ] - arrival <= 16,
              "the request after a bad replayed flit did not leave at once");
  wait_quiet_delivery(20000);
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 2, "two replays");
  expect_healthy("replayed flit");
endtask

// Full window across the sequence wrap, with errors at the wrap
// The copy of flit 0 that follows the damaged 255 is discarded by B in any case, so the damage
// for 0 is requested only once A has acknowledged the retry, and it hits the replayed copy.
// The flit from B is damaged while A's acknowledges wrap, because B's 300 flits are all sent
// soon after.
task automatic test_ack_wrap();
  int acks;
  int waited;
  error_bring_up();
  u_agent_a.start_random(900, 1'b1);
  u_agent_b.start_random(300, 1'b0);

  // Damage the first copy of flit 255
  acks = watch_count[0][SIDE_TX][FLIT_RETRY_ACK];
  u_chan_ab.add_seq_request(255, 1);
  waited = 0;
  while (u_chan_ab.seq_requests_pending() > 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  expect_that(waited < 20000, "flit 255 never entered the channel from A to B");
  $display("[cycle %0d] flit 255 damaged, A at %0d with %0d outstanding", cycle, u_ref_a.wr_ptr,
           u_ref_a.outstanding());

  // Damage the next protocol flit from B
  u_chan_ba.corrupt_next(FLIT_PROTOCOL, 1);

  // Damage the replayed copy of flit 0 once A acknowledges the retry
  waited = 0;
  while (watch_count[0][SIDE_TX][FLIT_RETRY_ACK] == acks && waited < 5000) begin
    @(negedge clk);
    waited++;
  end
  expect_that(waited < 5000, "A sent no retry acknowledge after flit 255 was damaged");
  u_chan_ab.add_seq_request(0, 1);
  waited = 0;
  while (u_chan_ab.seq_requests_pending() > 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  expect_that(waited < 5000, "no copy of flit 0 entered the channel after the retry acknowledge");
  $display("[cycle %0d] flit 0 damaged, A at %0d with %0d outstanding", cycle, u_ref_a.wr_ptr,
           u_ref_a.outstanding());

  wait_quiet_delivery(50000);

  // Check the window, the damage and the recoveries
  $display("ack wrap: at most %0d outstanding, %0d acknowledge wraps, %0d with a full window",
           u_ref_a.outstanding_max, u_ref_a.ack_wraps, u_ref_a.full_window_wraps);
  $display("ack wrap: flit 255 damaged %0d and recovered %0d times, flit 0 damaged %0d and recovered %0d times, %0d flits damaged from B, %0d requests across the wrap at A",
           damaged_copies[1][255], recovered_flits[1][255], damaged_copies[1][0],
           recovered_flits[1][0], u_chan_ba.corrupted, u_ref_a.requests_across_wrap);
  expect_that(u_ref_a.outstanding_max == 64, $sformatf(
              "window never filled (%0d)", u_ref_a.outstanding_max));
  expect_that(u_ref_a.full_window_wraps > 0, "no full window was seen across the sequence wrap");
  expect_that(u_chan_ab.corrupted == 2, $sformatf(
              "%0d copies damaged from A to B, 2 expected", u_chan_ab.corrupted));
  expect_that(u_chan_ba.corrupted == 1, $sformatf(
              "%0d flits damaged from B to A, 1 expected", u_chan_ba.corrupted));
  for (int target = 0; target < 2; target++) begin
    int seq;
    seq = target ? 0 : 255;
    expect_that(damaged_copies[1][seq] == 1, $sformatf(
                "flit %0d damaged %0d times, once expected", seq, damaged_copies[1][seq]));
    expect_that(recovered_flits[1][seq] == 1, $sformatf(
                "flit %0d recovered %0d times at B, once expected", seq, recovered_flits[1][seq]));
  end
  expect_that(u_ref_a.requests_across_wrap > 0,
              "no retry request reached A while its window spanned the wrap");
  expect_healthy("ack wrap");
endtask

// Retries across the sequence wrap in both directions
// Flit 255 is damaged twice and flit 0 three times each way, so two requests for 255 reach a
// sender whose window spans the wrap, and the third copy of 0 is hit after 255 got through.
task automatic test_retry_across_wrap();
  int waited;
  logic [31:0] replays;
  error_bring_up();
  u_agent_a.start_random(700, 1'b1);
  u_agent_b.start_random(700, 1'b1);

  // Place the requests once flit 0 of the first lap has left both ends
  while (u_ref_a.accepted_since_clear < 100 || u_ref_b.accepted_since_clear < 100) @(posedge clk);
  $display("[cycle %0d] damage flits 255 and 0 both ways (A at %0d, B at %0d)", cycle,
           u_ref_a.wr_ptr, u_ref_b.wr_ptr);
  u_chan_ab.add_seq_request(255, 2);
  u_chan_ab.add_seq_request(0, 3);
  u_chan_ba.add_seq_request(255, 2);
  u_chan_ba.add_seq_request(0, 3);

  // Wait until every damage request has been used
  waited = 0;
  while ((u_chan_ab.seq_requests_pending() > 0 || u_chan_ba.seq_requests_pending() > 0) &&
         waited < 30000) begin
    @(posedge clk);
    waited++;
  end
  expect_that(waited < 30000, $sformatf(
              "damage requests left unused: %0d A to B, %0d B to A",
              u_chan_ab.seq_requests_pending(),
              u_chan_ba.seq_requests_pending()
              ));
  wait_quiet_delivery(50000);

  // Check that each sender took requests with its window across the wrap
  $display("retry across wrap: %0d and %0d requests reached A and B across the wrap, %0d and %0d damaged copies",
           u_ref_a.requests_across_wrap, u_ref_b.requests_across_wrap, u_chan_ab.corrupted,
           u_chan_ba.corrupted);
  expect_that(u_chan_ab.corrupted == 5 && u_chan_ba.corrupted == 5, $sformatf(
              "%0d and %0d copies damaged, 5 each way expected", u_chan_ab.corrupted,
              u_chan_ba.corrupted));
  expect_that(u_ref_a.requests_across_wrap > 0,
              "no retry request reached A while its window spanned the wrap");
  expect_that(u_ref_b.requests_across_wrap > 0,
              "no retry request reached B while its window spanned the wrap");
  for (int e = 0; e < end_count; e++) begin
    reg_read(e, ADDR_CNT_REPLAY, replays);
    $display("end %s: %0d replays", end_name(e), replays);
    expect_that(replays >= 3, $sformatf("end %s replayed %0d times, at least 3 expected",
                                        end_name(e), replays));
  end
  expect_healthy("retry across wrap");
endtask

// Repeated and overlapping requests: lost acknowledges make the receiver time out and ask again
// A sends enough flits to outlast the fourth round, whose flit is three past the last one sent.
// With 400, A had sent its last flit before the fourth round in most seeds, so that round damaged
// nothing and the test saw only seven requests.
task automatic test_repeated_requests();
  int seq;
  error_bring_up();
  set_retry_timeout(100);
  send_and_settle(80, 0);
  u_agent_a.start_random(800, 1'b1);
  u_agent_b.start_random(200, 1'b1);
  for (int round = 0; round < 4; round++) begin
    wait_cycles(300);
    seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
    $display("[%0t] round %0d: flit %0d, with its retry acknowledge lost", $time, round, seq);
    u_chan_ab.corrupt_seq(seq);
    u_chan_ab.corrupt_next(FLIT_RETRY_ACK, 1 + round % 2);
    wait_cycles(600);
  end
  wait_quiet_delivery(50000);
  expect_that(watch_count[1][SIDE_TX][FLIT_RETRY_REQ] >= 8, $sformatf(
              "only %0d requests, so no request repeated", watch_count[1][SIDE_TX][FLIT_RETRY_REQ]
              ));
  set_retry_timeout(512);
  expect_healthy("repeated requests");
endtask

// A request arriving while a replay is running
task automatic test_request_during_replay();
  int seq;
  int acks;
  error_bring_up();
  set_retry_timeout(4000);
  send_and_settle(80, 0);
  u_agent_a.start_random(2000, 1'b1);
  for (int round = 0; round < 4; round++) begin
    wait_cycles(200);
    seq  = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
    acks = watch_count[0][SIDE_TX][FLIT_RETRY_ACK];
    u_chan_ab.corrupt_seq(seq);
    wait_flits(0, SIDE_TX, FLIT_RETRY_ACK, acks + 1, 1000, "the retry acknowledge");

    // Hit the replay a few flits in, so the new request meets the running replay
    u_chan_ab.corrupt_seq((seq + 3 + round) & 255);
    wait_cycles(600);
  end
  wait_quiet_delivery(50000);
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 8, "two replays per round");
  expect_healthy("request during replay");
endtask

// Last flit of a burst dropped, recovered by the next idle
task automatic test_dropped_last();
  int last;
  error_bring_up();
  send_and_settle(20, 0);
  for (int burst = 0; burst < 4; burst++) begin
    last = (u_ref_a.wr_ptr + 7) & 255;
    u_agent_a.start_random(8, 1'b1);

    // Arm the drop once the flit ahead of the last one has entered the channel
    do
    @(negedge clk);
    while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
             u_a.m_phy_tx_data[3:0] == FLIT_PROTOCOL && u_a.m_phy_tx_data[11:4] == 8'(last - 1)));
    @(posedge clk);
    u_chan_ab.drop_next(FLIT_PROTOCOL, 1);
    wait_quiet_delivery(5000);
    expect_that(u_chan_ab.dropped == burst + 1, "the last flit of the burst was not dropped");
    wait_cycles(300);
  end
  expect_that(recovery_max <= RECOVERY_TARGET, $sformatf(
              "dropped last flit recovered in %0d cycles", recovery_max));
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 4, "four corrected errors");
  expect_healthy("dropped last flit");
endtask

// R2: corrupted idle on a quiet link ends with the next good idle
task automatic test_idle_quiet();
  int requests;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(30, 30);
  for (int round = 0; round < 3; round++) begin
    requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
    u_chan_ab.corrupt_next(FLIT_IDLE, 1);
    wait_flits(1, SIDE_TX, FLIT_RETRY_REQ, requests + 1, 1000, "the request for the next number");
    expect_that(watch_last_seq[1][SIDE_TX][FLIT_RETRY_REQ] == (u_agent_a.sent_count & 255),
                "the request does not carry the next number");
    wait_cycles(3000);
    expect_that(watch_count[1][SIDE_TX][FLIT_RETRY_REQ] <= requests + 2,
                "the retry on a quiet link kept repeating");
    reg_expect(1, ADDR_LINK_STATUS, 32'h0000_000F, 32'h0000_0002, "active with the retry closed");
  end
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain");
  send_and_settle(40, 40);
  expect_healthy("corrupted idle on a quiet link");
endtask

// R3: flit E arrives after a corrupted idle and is delivered ahead of the request
task automatic test_idle_then_flit();
  int previous;
  error_bring_up();
  send_and_settle(10, 0);
  for (int hold = 0; hold <= 12; hold += 2) begin
    previous = u_chan_ab.corrupted;
    u_chan_ab.corrupt_next(FLIT_IDLE, 1);
    u_agent_a.start_random(1, 1'b1);
    while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_sof && u_a.m_phy_tx_data[3:0] == FLIT_PROTOCOL))
    @(posedge clk);
    wait_cycles(u_chan_ab.delay);
    if (hold > 0) hold_ready(1, hold);
    wait_quiet_delivery(5000);
    wait_cycles(600);
  end
  send_and_settle(20, 20);
  expect_healthy("flit after a corrupted idle");
endtask

// R4: early retry timeout sends a spurious request, and acknowledges overtake the replay
task automatic test_spurious_request();
  error_bring_up();
  set_retry_timeout(90);
  send_and_settle(80, 0);
  u_agent_a.start_random(600, 1'b1);
  u_agent_b.start_random(300, 1'b1);
  for (int round = 0; round < 5; round++) begin
    wait_cycles(400);
    u_chan_ab.corrupt_next(FLIT_PROTOCOL, 1);
  end
  wait_quiet_delivery(50000);
  set_retry_timeout(512);
  expect_healthy("spurious request");
endtask

// Review case S1: request for E meets new flit E with the PHY stalled
task automatic test_request_meets_new_flit();
  int seq;
  int requests;
  longint request_cycle;
  error_bring_up();
  set_retry_timeout(2000);
  send_and_settle(130, 0);
  for (int offset = -8; offset <= 8; offset++) begin
    seq = u_agent_a.sent_count & 255;
    requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
    u_chan_ab.corrupt_next(FLIT_IDLE, 1);
    wait_flits(1, SIDE_TX, FLIT_RETRY_REQ, requests + 1, 1000, "the request for E");
    request_cycle = watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ];

    // Start flit E so its first beat meets the request at A, and stall A's PHY after it
    u_chan_ab.corrupt_seq(seq);
    while (cycle < request_cycle + u_chan_ba.delay + offset) @(posedge clk);
    u_agent_a.start_random(1, 1'b1);
    while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
             u_a.m_phy_tx_data[3:0] == FLIT_PROTOCOL))
    @(posedge clk);
    hold_ready(0, 4);
    wait_quiet_delivery(6000);
    wait_cycles(400);
  end
  expect_healthy("request meets new flit");
endtask

// Review case S2: link drop in the middle of an s_tx flit
task automatic test_drop_mid_flit();
  int beats;
  int stuck;
  error_bring_up();
  send_and_settle(70, 0);
  for (int cut = 1; cut <= 3; cut++) begin
    u_agent_a.start_random(40, 1'b1);
    wait_cycles(60);

    // Cut after beat cut-1 of a flit is accepted
    beats = 0;
    while (1) begin
      @(negedge clk);
      if (u_a.s_tx_valid && u_a.s_tx_ready) beats = u_a.s_tx_sof ? 1 : beats + 1;
      if (beats == cut) break;
    end
    @(posedge clk);
    u_phy.link_drop(300);
    stuck = 0;
    while (beats < 4 && stuck < 40) begin
      @(negedge clk);
      if (u_a.s_tx_valid && u_a.s_tx_ready) beats++;
      stuck++;
    end
    expect_that(beats == 4, $sformatf("s_tx blocked after a link drop at beat %0d", cut));
    wait_quiet_delivery(20000);
    wait_cycles(300);
  end
  expect_healthy("link drop mid flit");
endtask

// Review case S3: after a retrain the first replayed copy of E is bad too
task automatic test_retrain_then_bad_replay();
  int seq;
  int requests;
  longint arrival;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(70, 0);
  u_agent_a.start_random(30, 1'b1);
  wait_cycles(30);
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
  $display("[%0t] corrupt six copies of flit %0d", $time, seq);
  corrupt_copies(1'b1, seq, 5);
  while (!u_b.phy_retrain_req) @(posedge clk);
  requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  corrupt_copies(1'b1, seq, 1);
  while (!(u_chan_ab.bad_copy && u_chan_ab.bad_copy_seq == seq)) @(posedge clk);
  arrival = cycle;
  wait_flits(1, SIDE_TX, FLIT_RETRY_REQ, requests + 1, 300, "the request after the retrain");
  $display("[%0t] request left %0d cycles after the bad copy", $time,
           watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ] - arrival);
  expect_that(watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ] - arrival <= 16,
              "no request at once after the bad first replay after a retrain");
  wait_quiet_delivery(20000);
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 1, "one retrain");
  set_retry_timeout(512);
  expect_healthy("bad replay after retrain");
endtask

// Review case S4: link drop after one end became active in the first bring-up
task automatic test_drop_in_bring_up();
  for (int lag = 0; lag < 3; lag++) begin
    int after;
    after = lag * 20;
    $display("[%0t] bring-up with B late, drop %0d cycles after A turns active", $time, after);
    u_chan_ab.quiet = 1'b1;
    u_chan_ba.quiet = 1'b1;
    fork
      tb_reset_both();
      tb_reset_end(1'b1, 100);
    join
    u_agent_a.start_random(20, 1'b1);
    u_agent_b.start_random(20, 1'b1);

    // Wait for A's first flit other than init
    while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_sof && u_a.m_phy_tx_data[3:0] != FLIT_INIT))
    @(posedge clk);
    wait_cycles(after);
    u_phy.link_drop(150);
    wait_quiet_delivery(30000);
    expect_healthy($sformatf("link drop in bring-up, lag %0d", after));
  end
endtask

// Double-bit upset in a buffered flit, hit by the replay after two good flits
task automatic test_ecc_double();
  int seq;
  int upset;
  int state;
  int expected;
  int wr_ptr;
  int ack_ptr;
  int delivered;
  logic [31:0] log;
  error_bring_up();
  send_and_settle(70, 0);
  u_agent_a.start_random(60, 1'b1);
  wait_cycles(40);

  // Corrupt flit seq in the channel so the replay starts two flits ahead of the upset one
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 4) & 255;
  upset = (seq + 2) & 255;
  u_chan_ab.corrupt_seq(seq);
  while (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] != upset) @(posedge clk);
  wait_cycles(8);

  // Flip two bits of one lane of beat 2 in the stored copy
  $display("[%0t] replay from flit %0d, flip two stored bits of flit %0d", $time, seq, upset);
  allow_uncorrectable(0, upset, 2, 3);
  flip_stored_bit(1'b0, {upset[5:0], 2'd2}, 64 * 3 + 5);
  flip_stored_bit(1'b0, {upset[5:0], 2'd2}, 64 * 3 + 40);
  wait_state(0, STATE_FATAL, 3000, "the double-bit upset");
  wait_cycles(u_chan_ab.delay + 200);

  // Check the fatal log and counters of A
  reg_read(0, ADDR_FATAL_LOG, log);
  link_status(0, state, expected, wr_ptr, ack_ptr);
  $display("[%0t] fatal log %08h", $time, log);
  expect_that(log[0] && log[7:4] == 6, $sformatf("fatal log %08h, expected cause 6", log));
  expect_that(log[15:8] == seq, $sformatf(
              "fatal log acknowledge pointer %0d, expected %0d", log[15:8], seq));
  expect_fatal_log(0, log);
  reg_expect(0, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFF, 1, "one uncorrectable word");
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 1, "one replay");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 1, "one fatal error");
  reg_expect(0, ADDR_INT_STATUS, 32'h4, 32'h4, "high severity status");

  // Check that B took the two good replayed flits and nothing from the upset one on
  link_status(1, state, expected, wr_ptr, ack_ptr);
  delivered = watch_count[1][SIDE_DELIVER][FLIT_PROTOCOL];
  $display("[%0t] B expects flit %0d after %0d deliveries, last delivered %0d", $time, expected,
           delivered, watch_last_seq[1][SIDE_DELIVER][FLIT_PROTOCOL]);
  expect_that(watch_last_seq[1][SIDE_DELIVER][FLIT_PROTOCOL] == ((upset - 1) & 255),
              $sformatf("last flit delivered at B is %0d, expected %0d",
                        watch_last_seq[1][SIDE_DELIVER][FLIT_PROTOCOL], (upset - 1) & 255));
  expect_that(expected == upset, $sformatf("B expects flit %0d, expected %0d", expected, upset));
  wait_cycles(1000);
  expect_that(watch_count[1][SIDE_DELIVER][FLIT_PROTOCOL] == delivered,
              "B delivered a flit after A went fatal");
endtask

// Single-bit upsets corrected during a replay
task automatic test_ecc_single();
  int seq;
  error_bring_up();
  send_and_settle(70, 0);
  u_agent_a.start_random(60, 1'b1);
  wait_cycles(40);
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 4) & 255;
  u_chan_ab.corrupt_seq(seq);
  while (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] != seq) @(posedge clk);
  wait_cycles(8);

  // Flip one bit in each of three words of the stored flit
  flip_stored_bit(1'b0, {seq[5:0], 2'd0}, 100);
  flip_stored_bit(1'b0, {seq[5:0], 2'd1}, 300);
  flip_stored_bit(1'b0, {seq[5:0], 2'd3}, 520);
  wait_quiet_delivery(10000);
  reg_expect(0, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFF, 3, "three corrected words");
  reg_expect(0, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFF, 0, "no uncorrectable word");
  expect_healthy("single-bit upsets");
endtask

// Wait for B's retrain request to change to a level, counting the time
task automatic wait_retrain_req(input bit level, input int timeout, input string what);
  int waited = 0;
  while (u_b.phy_retrain_req != level && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  expect_that(u_b.phy_retrain_req == level, $sformatf("timeout after %0d cycles waiting for %s",
                                                       timeout, what));
endtask

// Corrupt every copy of one flit from A and follow B's retry through two retrains to fatal.
// The replay at each activation counts as the first try after a retrain, so three request
// flits follow each retrain.
task automatic expect_retry_escalation(input string phase);
  int seq;
  int requests;
  int counted;
  logic [31:0] log;
  u_agent_a.start_random(20, 1'b1);
  wait_cycles(30);
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
  $display("[%0t] %s: corrupt every copy of flit %0d", $time, phase, seq);
  fork
    corrupt_copies(1'b1, seq, 100);
  join_none

  // Count the requests ahead of each retrain
  requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  for (int retrain = 0; retrain < 2; retrain++) begin
    wait_retrain_req(1'b1, 20000, $sformatf("%s: retrain %0d", phase, retrain + 1));
    counted = watch_count[1][SIDE_TX][FLIT_RETRY_REQ] - requests;
    $display("[%0t] %s: retrain %0d after %0d request flits", $time, phase, retrain + 1, counted);
    expect_that(counted == (retrain == 0 ? 4 : 3), $sformatf(
                "%s: retrain %0d followed %0d request flits, expected %0d", phase, retrain + 1,
                counted, retrain == 0 ? 4 : 3));
    wait_retrain_req(1'b0, 20000, $sformatf("%s: end of retrain %0d", phase, retrain + 1));
    requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  end

  // Count the requests after the second retrain
  wait_state(1, STATE_FATAL, 20000, {phase, ": two failed retrains"});
  disable fork;
  counted = watch_count[1][SIDE_TX][FLIT_RETRY_REQ] - requests;
  $display("[%0t] %s: fatal after %0d request flits", $time, phase, counted);
  expect_that(counted == 3, $sformatf(
              "%s: fatal followed %0d request flits after the second retrain, expected 3", phase,
              counted));
  expect_that(!u_b.phy_retrain_req, {phase, ": a third retrain was requested"});

  // Check the fatal log and counters of B
  reg_read(1, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 1, $sformatf("%s: fatal log %08h, expected cause 1", phase,
                                                 log));
  expect_fatal_log(1, log);
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 2, {phase, ": two retrains"});
  reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 1, {phase, ": one fatal error"});
  reg_expect(1, ADDR_INT_STATUS, 32'h6, 32'h6, {phase, ": medium and high severity status"});
endtask

// Every copy of E corrupted: retrain after four tries, fatal after two retrains, both from
// reset and after a retry that succeeded
task automatic test_retrain_fatal();
  int seq;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(70, 0);
  expect_retry_escalation("from reset");

  // Let the old exchange leave the channels before the new bring-up
  wait_cycles(u_chan_ab.delay + 100);
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(70, 0);

  // Recover one flit with a single retry
  u_agent_a.start_random(20, 1'b1);
  wait_cycles(30);
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
  $display("[%0t] after a retry: corrupt one copy of flit %0d", $time, seq);
  corrupt_copies(1'b1, seq, 1);
  wait_quiet_delivery(20000);
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "one corrected CRC error");
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain");
  expect_retry_escalation("after a retry");
endtask

// Link drop during a replay
task automatic test_drop_in_replay();
  int acks;
  error_bring_up();
  send_and_settle(70, 0);
  u_agent_a.start_random(300, 1'b1);
  u_agent_b.start_random(100, 1'b1);
  for (int round = 0; round < 3; round++) begin
    wait_cycles(300);
    acks = watch_count[0][SIDE_TX][FLIT_RETRY_ACK];
    u_chan_ab.corrupt_next(FLIT_PROTOCOL, 1);
    wait_flits(0, SIDE_TX, FLIT_RETRY_ACK, acks + 1, 1000, "the retry acknowledge");
    wait_cycles(4 + 8 * round);
    u_phy.link_drop(80 + 40 * round);
  end
  wait_quiet_delivery(30000);
  expect_healthy("link drop in replay");
endtask

// Retrain finishing while the other end replays
task automatic test_retrain_in_replay();
  int seq;
  int acks;
  error_bring_up();
  set_retry_timeout(200);
  send_and_settle(70, 0);
  u_agent_a.start_random(200, 1'b1);
  u_agent_b.start_random(400, 1'b1);
  wait_cycles(100);

  // Drive B's retry for flit seq to a retrain while A replays another flit to B
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
  fork
    corrupt_copies(1'b1, seq, 5);
  join_none
  while (!u_b.phy_retrain_req) @(posedge clk);
  acks = watch_count[1][SIDE_TX][FLIT_RETRY_ACK];
  u_chan_ba.corrupt_next(FLIT_PROTOCOL, 1);
  wait_quiet_delivery(40000);
  disable fork;
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 1, "one retrain");
  set_retry_timeout(512);
  expect_healthy("retrain during replay");
endtask

// Wait for an end to send its first flit other than an init flit again, and note the replay it
// owes then, from the peer's expected number up to its own next number
task automatic wait_init_replay(input int e, output int first_seq, output int next_seq);
  int waited = 0;
  while ((e ? active_b : active_a) && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  waited = 0;
  while (!(e ? active_b : active_a) && waited < 40000) begin
    @(negedge clk);
    waited++;
  end
  first_seq = e ? int'(u_ref_a.rx_expected) : int'(u_ref_b.rx_expected);
  next_seq  = e ? int'(u_ref_b.wr_ptr) : int'(u_ref_a.wr_ptr);
  $display("[cycle %0d] end %s active again, replay owed from %0d up to %0d", cycle, end_name(e),
           first_seq, next_seq);
endtask

// Print the flits other than init flits that an end sent since the watch started
function automatic void print_sent_after_init(int e, int count);
  int shown = 0;
  bit init_seen = 1'b0;
  for (int i = 0; i < case_tx_header[e].size() && shown < count; i++) begin
    if (case_tx_header[e][i][3:0] == FLIT_INIT) begin
      init_seen = 1'b1;
      continue;
    end
    if (!init_seen) continue;
    $display("[cycle %0d] end %s sent type %0d seq %0d ack %0d", case_tx_cycle[e][i], end_name(e),
             case_tx_header[e][i][3:0], case_tx_header[e][i][11:4], case_tx_header[e][i][19:12]);
    shown++;
  end
endfunction

// Check what an end sent after its init exchange on a clean channel: no retry request, retry
// acknowledges only for the replay's first number ahead of the replay, the owed flits once each
// and in order ahead of the first new flit, and no protocol flit twice. Copies are counted only
// until 192 numbers have been used, so that a long round cannot wrap the sequence numbers.
function automatic void check_init_replay(int e, int first_seq, int next_seq, bit ack_wanted,
                                          string what);
  int acks_ahead;
  int start = -1;
  bit init_seen = 1'b0;
  int owed;
  int replayed = 0;
  int fresh = 0;
  int duplicates = 0;
  int late_acks = 0;
  int requests = 0;
  string first_request = "";
  string first_duplicate = "";
  string first_late_ack = "";
  string first_misorder = "";
  bit replay_done;
  int copies[256];
  owed = (next_seq - first_seq) & 255;
  replay_done = owed == 0;
  acks_ahead = 0;
  for (int s = 0; s < 256; s++) copies[s] = 0;

  for (int i = 0; i < case_tx_header[e].size(); i++) begin
    logic [31:0] header;
    int seq;
    longint sent;
    header = case_tx_header[e][i];
    seq = header[11:4];
    sent = case_tx_cycle[e][i];
    if (header[3:0] == FLIT_INIT) begin
      init_seen = 1'b1;
      if (start >= 0)
        tb_fail($sformatf("%s: end %s sent an init flit in cycle %0d after it became active", what,
                          end_name(e), sent));
      continue;
    end
    if (!init_seen) continue;
    if (start < 0) start = i;

    case (header[3:0])
      FLIT_RETRY_REQ: begin
        if (requests == 0) first_request = $sformatf("for %0d in cycle %0d", seq, sent);
        requests++;
      end
      FLIT_RETRY_ACK: begin
        if (replayed == 0 && seq == first_seq) begin
          acks_ahead++;
        end else begin
          if (late_acks == 0)
            first_late_ack = $sformatf("for %0d in cycle %0d after %0d replayed flits", seq, sent,
                                       replayed);
          late_acks++;
        end
      end
      FLIT_PROTOCOL: begin
        if (replay_done && seq == ((next_seq + fresh) & 255)) fresh++;
        if (owed + fresh < 192) begin
          copies[seq]++;
          if (copies[seq] > 1) begin
            if (duplicates == 0) first_duplicate = $sformatf("%0d again in cycle %0d", seq, sent);
            duplicates++;
          end
        end
        if (!replay_done) begin
          if (seq != ((first_seq + replayed) & 255) && first_misorder == "")
            first_misorder = $sformatf(
                "%0d in cycle %0d where replayed flit %0d was due",
                seq,
                sent,
                (first_seq + replayed) & 255
            );
          replayed++;
          replay_done = replayed >= owed;
        end
      end
      default: ;
    endcase
  end

  $display("%s: end %s replayed %0d of %0d flits from %0d after %0d retry acknowledges", what,
           end_name(e), replayed, owed, first_seq, acks_ahead);
  $display("%s: end %s sent %0d retry requests and %0d protocol flits twice", what, end_name(e),
           requests, duplicates);
  expect_that(start >= 0, $sformatf("%s: end %s sent nothing after its init flits", what,
                                    end_name(e)));
  expect_that(!ack_wanted || acks_ahead > 0, $sformatf(
              "%s: end %s sent no retry acknowledge for %0d ahead of its replay", what, end_name(e),
              first_seq));
  expect_that(requests == 0, $sformatf(
              "%s: end %s sent a retry request %s after a clean init exchange (%0d in all)",
              what,
              end_name(e),
              first_request,
              requests
              ));
  expect_that(first_misorder == "", $sformatf("%s: end %s sent flit %s", what, end_name(e),
                                              first_misorder));
  expect_that(replay_done, $sformatf("%s: end %s replayed %0d of the %0d flits from %0d", what,
                                     end_name(e), replayed, owed, first_seq));
  expect_that(late_acks == 0, $sformatf("%s: end %s sent a retry acknowledge %s (%0d in all)",
                                        what, end_name(e), first_late_ack, late_acks));
  expect_that(duplicates == 0, $sformatf("%s: end %s sent flit %s (%0d flits twice in all)",
                                         what, end_name(e), first_duplicate, duplicates));
endfunction

// Flits outstanding both ways, then a link drop, a forced retrain or a drop with both windows
// full. The init exchange runs over a clean channel, so no end may ask for a retry after it.
localparam int INIT_EVENT_DROP = 0;
localparam int INIT_EVENT_RETRAIN = 1;
localparam int INIT_EVENT_FULL = 2;

task automatic test_init_no_extra_retry(input int event_kind, input string name);
  int rounds;
  int first_seq[2];
  int next_seq[2];
  logic [31:0] replays[2];
  logic [31:0] value;
  int retrains[2];
  int flits;
  rounds = event_kind == INIT_EVENT_RETRAIN ? 2 : 3;
  error_bring_up();
  send_and_settle(20, 20);

  for (int round = 0; round < rounds; round++) begin
    int waited;
    int seq;
    int down;
    retrains = u_phy.retrains;

    // Keep both agents offering through the retry that leads to the retrain
    flits = event_kind == INIT_EVENT_RETRAIN ? 400 : 160;
    u_agent_a.start_random(flits, 1'b1);
    u_agent_b.start_random(flits, 1'b1);
    wait_cycles($urandom_range(500, 300));

    // Drive the link out of active
    case (event_kind)
      INIT_EVENT_RETRAIN: begin
        seq = (u_ref_a.wr_ptr + 2) & 255;
        $display("[cycle %0d] %s round %0d: corrupt five copies of flit %0d to B", cycle, name,
                 round, seq);
        u_chan_ab.corrupt_seq_copies(seq, 5);
        waited = 0;
        while (!u_b.phy_retrain_req && waited < 20000) begin
          @(negedge clk);
          waited++;
        end
        expect_that(u_b.phy_retrain_req, $sformatf("%s: B did not retrain", name));
        u_chan_ab.cancel_seq_requests();
        $display("[cycle %0d] %s round %0d: B retrains, A holds %0d and B %0d unacknowledged",
                 cycle, name, round, u_ref_a.outstanding(), u_ref_b.outstanding());
      end
      default: begin
        if (event_kind == INIT_EVENT_FULL) begin
          waited = 0;
          while (!(u_ref_a.window_stalled && u_ref_b.window_stalled) && waited < 20000) begin
            @(negedge clk);
            waited++;
          end
          expect_that(u_ref_a.window_stalled && u_ref_b.window_stalled, $sformatf(
                      "%s: both windows never full with the packers waiting", name));
        end
        down = $urandom_range(300, 20);
        $display("[cycle %0d] %s round %0d: link drop for %0d cycles", cycle, name, round, down);
        $display("[cycle %0d] %s round %0d: A holds %0d and B %0d unacknowledged", cycle, name,
                 round, u_ref_a.outstanding(), u_ref_b.outstanding());
        u_phy.link_drop(down);
      end
    endcase
    case_watch_start();

    // Note the replay each end owes when it turns active again
    fork
      wait_init_replay(0, first_seq[0], next_seq[0]);
      wait_init_replay(1, first_seq[1], next_seq[1]);
      begin
        reg_read(0, ADDR_CNT_REPLAY, replays[0]);
        reg_read(1, ADDR_CNT_REPLAY, replays[1]);
      end
    join
    wait_quiet_delivery(30000);
    wait_cycles(400);

    // Check both ends against the replay each owed
    for (int e = 0; e < 2; e++) begin
      string what;
      what = $sformatf("%s round %0d", name, round);
      expect_that(next_seq[e] != first_seq[e], $sformatf(
                  "%s: end %s owed no replay, so the round proves nothing", what, end_name(e)));
      print_sent_after_init(e, 4);
      check_init_replay(e, first_seq[e], next_seq[e], 1'b0, what);
      reg_expect(e, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, replays[e] + 1,
                 {what, ": one replay at activation"});
    end
    expect_that(u_phy.retrains[0] == retrains[0] && u_phy.retrains[1] == retrains[1] +
                    (event_kind == INIT_EVENT_RETRAIN), $sformatf(
                "%s round %0d: %0d and %0d retrains, %0d and %0d expected",
                name,
                round,
                u_phy.retrains[0] - retrains[0],
                u_phy.retrains[1] - retrains[1],
                0,
                event_kind == INIT_EVENT_RETRAIN
                ));
  end

  // Count the retries: none after a drop, one closed per forced retrain
  reg_expect(0, ADDR_CNT_CRC, 32'hFFFF_FFFF, 0, "no retry at A");
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, event_kind == INIT_EVENT_RETRAIN ? rounds : 0,
             "one retry per forced retrain at B");
  reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at A");
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, event_kind == INIT_EVENT_RETRAIN ? rounds : 0,
             "only the forced retrains at B");
  for (int e = 0; e < 2; e++) begin
    reg_read(e, ADDR_LINK_STATUS, value);
    expect_that(!value[3], $sformatf("%s: end %s still has a retry open", name, end_name(e)));
  end
  expect_healthy(name);
endtask

// Count the cycles up to the first beat of A's next retry request, leaving out those in which
// A's PHY holds a beat, and tell whether A's window is full with its packer waiting then
task automatic time_request_at_a(input int limit, output int span, output bit window_held);
  span = 0;
  window_held = 1'b0;
  while (span <= limit) begin
    @(negedge clk);
    if (u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
        u_a.m_phy_tx_data[3:0] == FLIT_RETRY_REQ) begin
      span++;
      window_held = u_ref_a.outstanding() == WINDOW && u_a.s_tx_valid && !u_a.s_tx_ready;
      $display("[cycle %0d] A's retry request for %0d leaves, window %0d, s_tx %s", cycle,
               u_a.m_phy_tx_data[11:4], u_ref_a.outstanding(), window_held ? "waiting" : "moving");
      return;
    end
    if (!(u_a.m_phy_tx_valid && !u_a.m_phy_tx_ready)) span++;
  end
endtask

// Retry requests wanted while A's window stays full and A's packer waits, for hundreds of
// cycles. B's acknowledges to A are held at the last one A heard, so A's window cannot drain.

// Allow 3 cycles for the receive checks of the bad copy and then the 5 cycles of property P5
localparam int REQUEST_BOUND = 8;

task automatic test_request_window_held();
  int rounds = 8;
  int lost = 0;
  bit lose;
  int held;
  int span;
  int reissue_span;
  int lapse;
  int broken;
  bit window_held;
  bit holding;
  longint first_request;
  logic [31:0] value;
  error_bring_up();
  set_retry_timeout(400);
  send_and_settle(20, 20);

  filter_start(0);
  filter_hold_ack[0] = u_ref_a.ack_seen;
  $display("[cycle %0d] acknowledges to A held at %0d", cycle, u_ref_a.ack_seen);
  u_agent_a.start_random(400, 1'b1);
  u_agent_b.start_random(4000, 1'b1);
  while (!u_ref_a.window_stalled) @(negedge clk);
  $display("[cycle %0d] A's window full with its packer waiting", cycle);

  // Count the cycles in which the window is not full with the packer waiting
  broken  = 0;
  holding = 1'b1;
  fork
    while (holding) begin
      @(negedge clk);
      if (holding && !(u_ref_a.outstanding() == WINDOW && u_a.s_tx_valid && !u_a.s_tx_ready))
        broken++;
    end
  join_none

  for (int round = 0; round < rounds; round++) begin
    held = $urandom_range(800, 200);
    lose = round % 3 == 2;
    wait_cycles(held);
    $display("[cycle %0d] round %0d: window full for %0d cycles, corrupt a flit to A", cycle,
             round, held);
    if (lose) begin
      $display("[cycle %0d] round %0d: corrupt A's request as well", cycle, round);
      u_chan_ab.corrupt_next(FLIT_RETRY_REQ, 1);
      lost++;
    end
    u_chan_ba.corrupt_next(FLIT_PROTOCOL, 1);
    while (!u_chan_ba.bad_copy) @(negedge clk);

    // Time the request from the bad copy's last beat
    time_request_at_a(200, span, window_held);
    $display("[cycle %0d] round %0d: request %0d cycles after the bad copy", cycle, round, span);
    expect_that(span <= REQUEST_BOUND, $sformatf(
                "round %0d: retry request %0d cycles after the bad copy, bound %0d", round, span,
                REQUEST_BOUND));
    expect_that(window_held, $sformatf(
                "round %0d: the request left without a full window and a waiting packer", round));

    // Time the reissue of the lost request against the retry timeout
    if (lose) begin
      first_request = cycle;
      time_request_at_a(600, reissue_span, window_held);
      lapse = int'(cycle - first_request);
      $display("[cycle %0d] round %0d: request sent again %0d cycles after the lost one", cycle,
               round, lapse);
      expect_that(lapse >= 400 && reissue_span <= 400 + REQUEST_BOUND, $sformatf(
                  "round %0d: request sent again after %0d cycles (%0d counted), timeout 400",
                  round, lapse, reissue_span));
      expect_that(window_held, $sformatf(
                  "round %0d: the second request left without a full window and a waiting packer",
                  round));
    end

    // Wait for the retry to close
    lapse = 0;
    do begin
      reg_read(0, ADDR_LINK_STATUS, value);
      lapse++;
    end while (value[3] && lapse < 1000);
    expect_that(!value[3], $sformatf("round %0d: A's retry did not close", round));
  end

  // Let the acknowledges through and drain
  holding = 1'b0;
  $display("[cycle %0d] window held full in all but %0d cycles, acknowledges released", cycle,
           broken);
  expect_that(broken == 0, $sformatf(
              "A's window was not full with the packer waiting in %0d cycles", broken));
  filter_hold_ack[0] = -1;
  wait_quiet_delivery(60000);
  filter_stop(0);
  expect_that(u_chan_ab.corrupted == lost && u_chan_ba.corrupted == rounds, $sformatf(
              "%0d requests and %0d flits to A corrupted, %0d and %0d asked for",
              u_chan_ab.corrupted, u_chan_ba.corrupted, lost, rounds));
  $display("request with a full window: retry recovery max %0d cycles over %0d single errors",
           recovery_clean_max, recovery_clean_samples);
  single_recovery_max   = recovery_clean_max;
  single_recovery_count = recovery_clean_samples;
  expect_that(recovery_clean_samples == rounds - lost, $sformatf(
              "%0d single-error recoveries measured, %0d expected", recovery_clean_samples,
              rounds - lost));
  expect_that(recovery_clean_max <= RECOVERY_TARGET, $sformatf(
              "retry recovery %0d cycles over %0d", recovery_clean_max, RECOVERY_TARGET));
  reg_expect(0, ADDR_CNT_CRC, 32'hFFFF_FFFF, rounds, "one corrected error per round");
  reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain");
  expect_healthy("request with a full window");
endtask

// Count the flits other than init flits that have reached an end
function automatic int heard_other(int e);
  int count = 0;
  for (int t = FLIT_PROTOCOL; t < FLIT_INIT; t++) count += watch_count[e][SIDE_RX][t];
  return count;
endfunction

// A retry request that arrives in the cycle its receiver turns active. A hears one init flit
// from B and none after it, so A becomes active on B's first flit other than an init flit,
// which the filter turns into a retry request.
task automatic test_request_at_activation();
  int rounds = 3;
  int seq;
  int next;
  int peer_seq;
  int peer_next;
  int placed;
  int inits;
  int others;
  int requests;
  int phase1_index;
  longint arrival;
  longint phase1_cycle;
  string what;
  error_bring_up();
  send_and_settle(20, 20);

  for (int round = 0; round < rounds; round++) begin
    int flits;
    flits = 4 + 12 * round;

    // Leave flits from A unacknowledged at the drop, with nothing outstanding at B
    u_agent_a.start_random(flits, 1'b1);
    while (u_agent_a.to_send > 0 || tx_valid_a) @(negedge clk);
    wait_cycles(4);
    $display("[cycle %0d] round %0d: link drop with %0d flits of A unacknowledged", cycle, round,
             u_ref_a.outstanding());
    u_phy.link_drop(100);
    wait_cycles(8);
    case_watch_start();
    seq = u_ref_b.rx_expected;
    next = u_ref_a.wr_ptr;
    peer_seq = u_ref_a.rx_expected;
    peer_next = u_ref_b.wr_ptr;
    inits = watch_count[0][SIDE_RX][FLIT_INIT];
    others = heard_other(0);
    requests = watch_count[0][SIDE_RX][FLIT_RETRY_REQ];

    // Pass B's first init flit to A and drop the rest. Arm the drop a cycle after that flit's
    // first beat, which the channel has taken by then, so that it does not hit the flit itself.
    while (!(u_b.m_phy_tx_valid && u_b.m_phy_tx_ready && u_b.m_phy_tx_sof &&
             u_b.m_phy_tx_data[3:0] == FLIT_INIT))
    @(negedge clk);
    @(negedge clk);
    u_chan_ba.drop_next(FLIT_INIT, 100000);

    // Turn B's first flit after its init flits, the retry acknowledge of its
    // init replay, into a retry request for the first flit A owes
    filter_start(0);
    filter_any[0] = 1'b1;
    placed = filter_replaced[0];
    forge(0, control_flit(FLIT_RETRY_REQ, seq, seq - 1, u_ref_b.delivered_any));
    wait_forged(0, placed + 1, 5000);
    while (watch_count[0][SIDE_RX][FLIT_RETRY_REQ] == requests) @(negedge clk);
    arrival = watch_last_cycle[0][SIDE_RX][FLIT_RETRY_REQ];
    u_chan_ba.drop_next(FLIT_INIT, 0);

    // Check that A had sent a whole phase 1 init flit and heard nothing else from B. The flit
    // after the phase 1 flit has started only once the phase 1 flit is out.
    phase1_index = -1;
    for (int i = 0; i < case_tx_header[0].size() && phase1_index < 0; i++)
    if (case_tx_header[0][i][3:0] == FLIT_INIT && case_tx_header[0][i][22]) phase1_index = i;
    phase1_cycle = -1;
    if (phase1_index >= 0 && phase1_index + 1 < case_tx_header[0].size())
      phase1_cycle = case_tx_cycle[0][phase1_index+1];
    $display("[cycle %0d] round %0d: request for %0d reached A after %0d init flit", arrival,
             round, seq, watch_count[0][SIDE_RX][FLIT_INIT] - inits);
    $display("[cycle %0d] round %0d: A's phase 1 init flit was out", phase1_cycle, round);
    expect_that(watch_count[0][SIDE_RX][FLIT_INIT] == inits + 1 && heard_other(0) == others + 1 &&
                phase1_cycle >= 0 && phase1_cycle < arrival, $sformatf(
                "round %0d: A was not waiting for its activation when the request came", round));

    wait_state(0, STATE_ACTIVE, 5000, "A after the request");
    wait_state(1, STATE_ACTIVE, 5000, "B after the exchange");
    wait_quiet_delivery(20000);
    wait_cycles(400);
    filter_stop(0);

    // Check the answer: a retry acknowledge for the request ahead of one replay, no request
    print_sent_after_init(0, 6);
    print_sent_after_init(1, 4);
    what = $sformatf("request at activation round %0d", round);
    check_init_replay(0, seq, next, 1'b1, what);
    check_init_replay(1, peer_seq, peer_next, 1'b0, what);
  end
  reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at A");
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at B");
  expect_healthy("request at activation");
endtask

// Retrains answered in the cycle the request rises, at B, A, B and A in turn, with traffic both
// ways. Each retrain comes from up to five bad copies of one flit (force_retrain).
task automatic test_retrain_first_cycle();
  int forced[2];
  int answers[2];
  int retrains[2];
  int inits[2];
  int flits;
  logic [31:0] value;
  u_phy.retrain_cycles = 0;
  flits = 3000;
  error_bring_up();
  set_retry_timeout(200);
  send_and_settle(70, 70);
  u_agent_a.start_random(flits, 1'b1);
  u_agent_b.start_random(flits, 1'b1);
  for (int e = 0; e < 2; e++) forced[e] = 0;

  for (int round = 0; round < 4; round++) begin
    int receiver;
    int seq;
    int waited;
    bit ok;
    receiver = round % 2 == 0 ? 1 : 0;
    wait_cycles(400);

    // Drive the receiver's retry to a retrain
    answers  = u_phy.first_answers;
    retrains = u_phy.retrains;
    force_retrain(receiver, 5, $sformatf("round %0d", round), "five copies", "", seq, ok);
    if (!ok) break;
    forced[receiver]++;
    for (int e = 0; e < 2; e++) inits[e] = watch_count[e][SIDE_TX][FLIT_INIT];

    // Check the answer once the PHY has taken it
    wait_cycles(2);
    expect_that(
        u_phy.first_answers[receiver] == answers[receiver] + 1, $sformatf(
        "round %0d: end %s retrain not answered in its first cycle", round, end_name(receiver)));
    expect_that(u_phy.retrains[0] + u_phy.retrains[1] == retrains[0] + retrains[1] + 1, $sformatf(
                "round %0d: %0d retrains at A and %0d at B, expected one at %s", round,
                u_phy.retrains[0] - retrains[0],
                u_phy.retrains[1] - retrains[1],
                end_name(receiver)));

    // Wait for both ends to send init flits and come back
    waited = 0;
    while (!(watch_count[0][SIDE_TX][FLIT_INIT] > inits[0] &&
             watch_count[1][SIDE_TX][FLIT_INIT] > inits[1] && active_a && active_b) &&
           waited < 50_000) begin
      @(posedge clk);
      waited++;
    end
    expect_that(waited < 50_000, $sformatf(
                "round %0d: link not active again %0d cycles after the retrain of end %s", round,
                waited, end_name(receiver)));
    if (waited >= 50_000) break;
    $display("[cycle %0d] round %0d: end %s answered in its first cycle, active again after %0d",
             cycle, round, end_name(receiver), waited);
  end

  // Check delivery and the counters
  while (u_agent_a.to_send > 0 || u_agent_b.to_send > 0) wait_cycles(100);
  wait_quiet_delivery(50_000);
  $display("retrain first cycle: delivered %0d A to B and %0d B to A", u_sb_ab.delivered,
           u_sb_ba.delivered);
  expect_that(u_sb_ab.delivered == flits + 70 && u_sb_ba.delivered == flits + 70, $sformatf(
              "delivered %0d and %0d of %0d", u_sb_ab.delivered, u_sb_ba.delivered, flits + 70));
  for (int e = 0; e < 2; e++) begin
    reg_read(e, ADDR_CNT_RETRAIN, value);
    $display("retrain first cycle: end %s retrained %0d times, %0d forced, %0d in the first cycle",
             end_name(e), value, forced[e], u_phy.first_answers[e]);
    expect_that(value == forced[e] && forced[e] == 2, $sformatf(
                "end %s counted %0d retrains for %0d forced", end_name(e), value, forced[e]));
  end
  expect_healthy("retrain first cycle");
endtask

// Drive A's s_phy_rx from the test instead of the channel from B
logic [511:0] drive_beat;
longint drive_last_cycle = -1;

// Tell whether the channel to A presents a first beat or nothing in this cycle. Read the delay
// line, because the forced net also masks the channel's output.
function automatic bit channel_boundary_a();
  int index;
  index = (u_chan_ba.head + 1025 - u_chan_ba.delay) % 1024;
  return !u_chan_ba.line_valid[index] || u_chan_ba.line_sof[index];
endfunction

// Take over at a flit boundary of the channel, so that A sees no partial flit
task automatic drive_hold();
  int waited = 0;
  @(negedge clk);
  while (!channel_boundary_a() && waited < 100) begin
    @(negedge clk);
    waited++;
  end
  expect_that(waited < 100, "no flit boundary on the way to A");

  // Mark A's receiver as forged for the pair checkers, as the receive filter does
  filter_on[0] = 1'b1;
  drive_beat = '0;
  force phy_rx_data_a = drive_beat;
  force phy_rx_sof_a = 1'b0;
  force phy_rx_valid_a = 1'b0;
endtask

// Give s_phy_rx back to the channel. Call it only while A drops received beats (link down or
// retrain), because the channel can be partway through a flit.
task automatic drive_release();
  release phy_rx_data_a;
  release phy_rx_sof_a;
  release phy_rx_valid_a;
  filter_on[0] = 1'b0;
endtask

// Send one flit to A in four consecutive cycles and note the cycle of its last beat
task automatic drive_flit(input bit [2047:0] flit);
  for (int beat = 0; beat < 4; beat++) begin
    @(negedge clk);
    drive_beat = flit[512*beat+:512];
    force phy_rx_data_a = drive_beat;
    if (beat == 0) force phy_rx_sof_a = 1'b1;
    else force phy_rx_sof_a = 1'b0;
    force phy_rx_valid_a = 1'b1;
  end
  drive_last_cycle = cycle;
  @(negedge clk);
  force phy_rx_sof_a = 1'b0;
  force phy_rx_valid_a = 1'b0;
endtask

// Count the flits other than init flits that an end has sent
function automatic int sent_other(int e);
  int count = 0;
  for (int t = FLIT_PROTOCOL; t < FLIT_INIT; t++) count += watch_count[e][SIDE_TX][t];
  return count;
endfunction

// Wait for A's phy_retrain_req to reach a level
task automatic wait_retrain_a(input bit level, input int timeout, input string what);
  int waited = 0;
  while (u_a.phy_retrain_req != level && waited < timeout) begin
    @(negedge clk);
    waited++;
  end
  expect_that(u_a.phy_retrain_req == level, $sformatf(
              "timeout after %0d cycles waiting for %s", timeout, what));
endtask

// Hold back B's own retry. A flit of A's cut when A leaves active opens one, and its retrain
// would take A's link down.
localparam int PEER_RETRY_TIMEOUT = 16'hFFFF;

// Retry tries after an init timeout that meets the end of the exchange
localparam int TRIES_RETRY_TIMEOUT = 100;
localparam int TRIES_INIT_TIMEOUT = 200;
localparam int TRIES_FIRST_OFFSET = 196;
localparam int TRIES_LAST_OFFSET = 208;

// Time the requests by their first beats. A request counts as sent when it is chosen, which can
// be up to two cycles before its first beat, and the next one waits for a flit boundary.
localparam int TRIES_EARLY = 2;
localparam int TRIES_SLACK = 8;

// Flag an activation of A in a cycle with its retrain request high, which only the checker's
// inputs show. The netlist keeps no checker, so its build never flags one and the test fails.
bit tries_watch = 1'b0;
int tries_races = 0;

`ifndef TLR_NETLIST
always @(negedge clk) begin
  if (tries_watch && u_a.u_lrsm.u_sva.link_activate && u_a.u_lrsm.u_sva.phy_retrain_req) begin
    tries_races++;
    $display("[cycle %0d] A turns active with its retrain request high", cycle);
  end
end
`endif

// One round: a retry opened by an idle flit three numbers ahead, a peer's phase 0 init flit, and
// its phase 1 flit with its last beat a given number of cycles after the phase 0 flit's
task automatic tries_round(input int offset, output bit timed_out, output bit plain,
                           output bit race);
  int expected;
  int next;
  int requests;
  int counted;
  int races;
  int sent;
  int inits;
  int gap;
  string note;
  longint phase0_cycle;
  longint phase1_cycle;
  longint rise;
  longint fall;
  longint active_cycle;
  longint last_request;
  string what;
  what = $sformatf("offset %0d", offset);
  error_bring_up();
  reg_write(0, ADDR_RETRY_TIMEOUT, TRIES_RETRY_TIMEOUT);
  reg_write(0, ADDR_INIT_TIMEOUT, TRIES_INIT_TIMEOUT);
  reg_write(1, ADDR_RETRY_TIMEOUT, PEER_RETRY_TIMEOUT);
  wait_cycles(20);
  expected = u_ref_a.rx_expected;
  next = u_ref_a.wr_ptr;
  drive_hold();
  wait_cycles(20);

  // Open a retry at A
  requests = watch_count[0][SIDE_TX][FLIT_RETRY_REQ];
  drive_flit(control_flit(FLIT_IDLE, expected + 3, 0, 1'b0));
  wait_flits(0, SIDE_TX, FLIT_RETRY_REQ, requests + 1, 50, {what, ": A's retry request"});
  expect_that(watch_last_seq[0][SIDE_TX][FLIT_RETRY_REQ] == expected, $sformatf(
              "%s: A asked for %0d, expected %0d", what, watch_last_seq[0][SIDE_TX][FLIT_RETRY_REQ],
              expected));

  // Send A back to init and place the peer's phase 1 flit. Count A's flits other than init from
  // its first init flit on, because a flit that A had started before the phase 0 flit still ends.
  races = tries_races;
  inits = watch_count[0][SIDE_TX][FLIT_INIT];
  sent = sent_other(0);
  tries_watch = 1'b1;
  drive_flit(init_flit(next, 1'b0, 1'b0));
  phase0_cycle = drive_last_cycle;
  for (int waited = 0; waited < offset - 5; waited++) begin
    @(negedge clk);
    if (watch_count[0][SIDE_TX][FLIT_INIT] == inits) sent = sent_other(0);
  end
  expect_that(watch_count[0][SIDE_TX][FLIT_INIT] > inits, {what, ": A sent no init flit"});
  drive_flit(init_flit(next, 1'b0, 1'b1));
  phase1_cycle = drive_last_cycle;
  expect_that(phase1_cycle - phase0_cycle == offset, $sformatf(
              "%s: phase 1 flit %0d cycles after the phase 0 flit", what,
              phase1_cycle - phase0_cycle));
  wait_cycles(40);
  tries_watch = 1'b0;

  // Sort the round by what reached the ports first
  timed_out = case_retrain_cycle > phase0_cycle;
  race = tries_races > races;
  plain = timed_out && case_retrain_cycle < phase1_cycle;
  if (!timed_out) begin
    $display("[cycle %0d] %s: exchange complete, no retrain request", cycle, what);
    expect_that(sent_other(0) > sent, {what, ": A neither turned active nor retrained"});
    u_phy.link_drop(20);
    wait_cycles(2);
    drive_release();
    return;
  end
  if (race) note = ", A turned active in its escalation";
  else note = "";
  $display("[cycle %0d] %s: retrain request %0d and %0d cycles after the phase 0 and 1 flits%s",
           cycle, what, case_retrain_cycle - phase0_cycle, case_retrain_cycle - phase1_cycle, note);
  expect_that(sent_other(0) == sent, {what, ": A sent a flit other than init before it retrained"});

  // Answer the retrain and complete the next exchange
  wait_retrain_a(1'b0, u_phy.retrain_cycles + 100, {what, ": the answer to A's retrain"});
  fall = cycle;
  requests = watch_count[0][SIDE_TX][FLIT_RETRY_REQ];
  inits = watch_count[0][SIDE_TX][FLIT_INIT];
  wait_flits(0, SIDE_TX, FLIT_INIT, inits + 1, 100, {what, ": A's init flit after the retrain"});
  sent = sent_other(0);
  drive_flit(init_flit(next, 1'b0, 1'b0));
  wait_cycles(8);
  drive_flit(init_flit(next, 1'b0, 1'b1));
  while (sent_other(0) == sent && cycle < fall + TRIES_INIT_TIMEOUT) @(negedge clk);
  active_cycle = cycle;
  expect_that(sent_other(0) > sent, {what, ": A not active after the exchange"});
  $display("[cycle %0d] %s: A active after the retrain", cycle, what);

  // Time each request up to the next retrain request
  counted = 0;
  last_request = active_cycle;
  rise = case_retrain_cycle;
  while (case_retrain_cycle == rise && cycle < active_cycle + 6 * TRIES_RETRY_TIMEOUT) begin
    @(negedge clk);
    if (watch_count[0][SIDE_TX][FLIT_RETRY_REQ] > requests + counted) begin
      counted++;
      gap = int'(watch_first_sof_cycle[0][SIDE_TX] - last_request);
      last_request = watch_first_sof_cycle[0][SIDE_TX];
      $display("[cycle %0d] %s: request %0d for %0d, %0d cycles after the %s", cycle, what,
               counted, watch_last_seq[0][SIDE_TX][FLIT_RETRY_REQ], gap,
               counted == 1 ? "activation" : "one before");
      expect_that(watch_last_seq[0][SIDE_TX][FLIT_RETRY_REQ] == expected, $sformatf(
                  "%s: request %0d asked for %0d, expected %0d", what, counted,
                  watch_last_seq[0][SIDE_TX][FLIT_RETRY_REQ], expected));
      if (counted > 1)
        expect_that(gap >= TRIES_RETRY_TIMEOUT - TRIES_EARLY &&
                        gap <= TRIES_RETRY_TIMEOUT + TRIES_SLACK, $sformatf(
                    "%s: request %0d %0d cycles after the one before, expected %0d to %0d", what,
                    counted, gap, TRIES_RETRY_TIMEOUT - TRIES_EARLY,
                    TRIES_RETRY_TIMEOUT + TRIES_SLACK));
    end
  end
  expect_that(case_retrain_cycle > rise, $sformatf(
              "%s: no retrain request within %0d cycles of the activation", what,
              6 * TRIES_RETRY_TIMEOUT));
  gap = int'(case_retrain_cycle - last_request);
  $display("[cycle %0d] %s: retrain request after %0d requests, %0d cycles after the last",
           cycle, what, counted, gap);
  expect_that(counted == 3, $sformatf(
              "%s: %0d retry requests between the init replay and the retrain, expected 3", what,
              counted));
  expect_that(gap >= TRIES_RETRY_TIMEOUT - TRIES_EARLY && gap <= TRIES_RETRY_TIMEOUT + TRIES_SLACK,
              $sformatf("%s: retrain request %0d cycles after the last one, expected %0d to %0d",
                        what, gap, TRIES_RETRY_TIMEOUT - TRIES_EARLY,
                        TRIES_RETRY_TIMEOUT + TRIES_SLACK));
  reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 2, {what, ": the init timeout and four tries"});
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, {what, ": no retrain at B"});
  drive_release();
endtask

// Sweep the phase 1 flit across A's init timeout. Each retrain must be followed by the init
// replay and three requests, both where A turns active in its escalation cycle and where the
// flit arrives five cycles later.
task automatic test_init_timeout_tries();
  int race_offset = -1;
  int timeouts = 0;
  bit timed_out[int];
  bit plain[int];
  bit race;
  u_phy.stall_mode = u_phy.STALL_NONE;
  for (int offset = TRIES_FIRST_OFFSET; offset <= TRIES_LAST_OFFSET; offset++) begin
    bit round_timed_out;
    bit round_plain;
    tries_round(offset, round_timed_out, round_plain, race);
    timed_out[offset] = round_timed_out;
    plain[offset] = round_plain;
    if (round_timed_out) timeouts++;
    if (race) begin
      if (race_offset < 0) race_offset = offset;
      $display("[cycle %0d] race offset %0d", cycle, offset);
    end
    wait_cycles(u_chan_ab.delay + 100);
  end

  $display("init timeout tries: %0d of %0d offsets timed out, race at offset %0d", timeouts,
           TRIES_LAST_OFFSET - TRIES_FIRST_OFFSET + 1, race_offset);
  expect_that(race_offset >= 0, "no offset made A turn active in its escalation cycle");
  if (race_offset < 0) return;
  expect_that(race_offset + 5 <= TRIES_LAST_OFFSET && plain[race_offset+5], $sformatf(
              "offset %0d, five cycles after the race, was not a plain init timeout",
              race_offset + 5));
  expect_that(!timed_out[TRIES_FIRST_OFFSET], $sformatf(
              "offset %0d timed out, so the sweep starts too late", TRIES_FIRST_OFFSET));
endtask

// INIT_TIMEOUT written during a non-fresh exchange
// Round 0 writes a value the exchange has already run past, round 1 one it has not reached.
localparam int TIMEOUT_WRITE_AT = 2000;

// Allow the register write, the timer compare and the request register, plus the receive
// pipeline where the timeout is measured from the phase 0 flit
localparam int TIMEOUT_WRITE_SLACK = 10;

task automatic test_init_timeout_write();
  int written;
  int elapsed;
  int late;
  longint start;
  longint write_cycle;
  logic [31:0] status;
  logic [31:0] unused;
  bit slverr;
  error_bring_up();
  reg_expect(0, ADDR_INIT_TIMEOUT, 32'hFFFF_FFFF, 4096, "INIT_TIMEOUT reset value");
  send_and_settle(20, 20);

  for (int round = 0; round < 2; round++) begin
    int next;
    written = round == 0 ? 1000 : 3000;
    next = u_ref_a.wr_ptr;

    // Send A back to init with a phase 0 flit and nothing after it
    reg_write(1, ADDR_RETRY_TIMEOUT, PEER_RETRY_TIMEOUT);
    drive_hold();
    wait_cycles(20);
    drive_flit(init_flit(next, 1'b0, 1'b0));
    start = drive_last_cycle;
    wait_cycles(50);
    reg_read(0, ADDR_LINK_STATUS, status);
    $display("[cycle %0d] round %0d: phase 0 flit in cycle %0d, LINK_STATUS %08h", cycle, round,
             start, status);
    expect_that(status[2:0] == STATE_INIT && !status[5], $sformatf(
                "round %0d: A LINK_STATUS %08h, expected non-fresh init", round, status));

    // Lower INIT_TIMEOUT partway through the exchange
    u_apb_a.transfer_at(start + TIMEOUT_WRITE_AT, 1'b1, ADDR_INIT_TIMEOUT, written, 4'hF, unused,
                        slverr);
    write_cycle = u_apb_a.last_access_cycle;
    expect_that(!slverr && write_cycle == start + TIMEOUT_WRITE_AT, $sformatf(
                "round %0d: INIT_TIMEOUT write in cycle %0d (pslverr %0d), wanted %0d", round,
                write_cycle, slverr, start + TIMEOUT_WRITE_AT));
    expect_that(case_retrain_cycle <= start, $sformatf(
                "round %0d: retrain request in cycle %0d, before the write", round,
                case_retrain_cycle));
    $display("[cycle %0d] round %0d: INIT_TIMEOUT = %0d written in cycle %0d", cycle, round,
             written, write_cycle);

    // Time the retrain request
    while (case_retrain_cycle <= start && cycle < start + 4096 + 100) @(negedge clk);
    elapsed = int'(case_retrain_cycle - start);
    late = int'(case_retrain_cycle - write_cycle);
    if (case_retrain_cycle <= start) begin
      tb_fail($sformatf("round %0d: no retrain request within %0d cycles of the phase 0 flit",
                        round, 4096 + 100));
    end else begin
      $display("[cycle %0d] round %0d: retrain request %0d cycles in, %0d after the write", cycle,
               round, elapsed, late);
    end
    if (round == 0) begin
      expect_that(case_retrain_cycle > start && late >= 0 && late <= TIMEOUT_WRITE_SLACK &&
                      elapsed <= 4096, $sformatf(
                  "round %0d: retrain request %0d cycles after the write of %0d, expected 0 to %0d",
                  round, late, written, TIMEOUT_WRITE_SLACK));
    end else begin
      expect_that(case_retrain_cycle > start && elapsed >= written && elapsed <= written +
                      TIMEOUT_WRITE_SLACK, $sformatf(
                  "round %0d: retrain request %0d cycles into the exchange, expected %0d to %0d",
                  round, elapsed, written, written + TIMEOUT_WRITE_SLACK));
    end

    // Let the retrain run its exchange with B
    drive_release();
    wait_state(0, STATE_ACTIVE, 10000, "A after the retrain");
    wait_state(1, STATE_ACTIVE, 10000, "B after A's retrain");
    reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, round + 1, "one retrain at A per round");
    reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at B");
    reg_write(0, ADDR_INIT_TIMEOUT, 4096);
    reg_write(1, ADDR_RETRY_TIMEOUT, 512);
    send_and_settle(20, 20);
  end
  expect_healthy("init timeout write");
endtask

string error_request = "";
int error_test = 0;
bit error_finished = 1'b0;

task automatic run_error(input string name, output bit found);
  found = 1'b1;
  case (name)
    "err_random": error_test = 1;
    "err_random_burst": error_test = 2;
    "err_both_directions": error_test = 3;
    "err_corrupt_request": error_test = 4;
    "err_corrupt_ack": error_test = 5;
    "err_replayed_flit": error_test = 6;
    "err_ack_wrap": error_test = 7;
    "err_repeated_requests": error_test = 8;
    "err_request_in_replay": error_test = 9;
    "err_dropped_last": error_test = 10;
    "err_idle_quiet": error_test = 11;
    "err_idle_then_flit": error_test = 12;
    "err_spurious_request": error_test = 13;
    "err_request_meets_new": error_test = 14;
    "err_drop_mid_flit": error_test = 15;
    "err_retrain_bad_replay": error_test = 16;
    "err_drop_in_bring_up": error_test = 17;
    "err_ecc_double": error_test = 18;
    "err_ecc_single": error_test = 19;
    "err_retrain_fatal": error_test = 20;
    "err_drop_in_replay": error_test = 21;
    "err_retrain_in_replay": error_test = 22;
    "err_init_no_extra_retry_drop": error_test = 23;
    "err_init_no_extra_retry_retrain": error_test = 24;
    "err_init_no_extra_retry_full": error_test = 25;
    "err_request_window_held": error_test = 26;
    "err_request_at_activation": error_test = 27;
    "err_retry_across_wrap": error_test = 28;
    "err_ecc_double_whole_flit": error_test = 29;
    "err_retrain_first_cycle": error_test = 30;
    "err_init_timeout_tries": error_test = 31;
    "err_init_timeout_write": error_test = 32;
    default: found = 1'b0;
  endcase
  if (!found) return;
  error_request = name;
  wait (error_finished);
endtask

// Start the requested test
initial begin
  wait (error_test == 1);
  test_random(error_request, 4000, 1'b1);
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 2);
  test_random(error_request, 3000, 1'b0);
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 3);
  test_both_directions();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 4);
  test_corrupt_request();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 5);
  test_corrupt_ack();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 6);
  test_replayed_flit();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 7);
  test_ack_wrap();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 8);
  test_repeated_requests();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 9);
  test_request_during_replay();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 10);
  test_dropped_last();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 11);
  test_idle_quiet();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 12);
  test_idle_then_flit();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 13);
  test_spurious_request();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 14);
  test_request_meets_new_flit();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 15);
  test_drop_mid_flit();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 16);
  test_retrain_then_bad_replay();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 17);
  test_drop_in_bring_up();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 18);
  test_ecc_double();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 19);
  test_ecc_single();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 20);
  test_retrain_fatal();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 21);
  test_drop_in_replay();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 22);
  test_retrain_in_replay();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 23);
  test_init_no_extra_retry(INIT_EVENT_DROP, error_request);
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 24);
  test_init_no_extra_retry(INIT_EVENT_RETRAIN, error_request);
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 25);
  test_init_no_extra_retry(INIT_EVENT_FULL, error_request);
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 26);
  test_request_window_held();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 27);
  test_request_at_activation();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 28);
  test_retry_across_wrap();
  error_finished = 1'b1;
end

// The uncorrectable word of err_ecc_double, with the model failing a cut flit
initial begin
  wait (error_test == 29);
  u_ref_a.zeroed_flit_whole = 1'b1;
  test_ecc_double();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 30);
  test_retrain_first_cycle();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 31);
  test_init_timeout_tries();
  error_finished = 1'b1;
end

initial begin
  wait (error_test == 32);
  test_init_timeout_write();
  error_finished = 1'b1;
end
