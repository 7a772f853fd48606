// Directed tests from the model-checking cases

import "DPI-C" function int tlr_crc32(
  input bit [2047:0] flit,
  input int bytes
);

// Flit headers sent on each m_phy_tx, with the cycle of their first beat
bit case_watch = 1'b0;
logic [31:0] case_tx_header[2][$];
longint case_tx_cycle[2][$];
longint case_accept_cycle[2][$];

// Receive filter per end: forged flits replace idles, and acknowledges can be held back
bit filter_on[2];
bit [2047:0] filter_queue[2][$];
int filter_hold_ack[2];
int filter_replaced[2];
bit filter_any[2];
bit filter_all[2];
logic [511:0] filter_beat_a;
logic [511:0] filter_beat_b;

int case_request = 0;
bit case_finished = 1'b0;

initial begin
  for (int e = 0; e < 2; e++) begin
    filter_on[e] = 1'b0;
    filter_hold_ack[e] = -1;
    filter_replaced[e] = 0;
    filter_any[e] = 1'b0;
    filter_all[e] = 1'b0;
  end
end

always @(negedge clk) begin
  if (case_watch) begin
    if (u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof) begin
      case_tx_header[0].push_back(u_a.m_phy_tx_data[31:0]);
      case_tx_cycle[0].push_back(cycle);
    end
    if (u_b.m_phy_tx_valid && u_b.m_phy_tx_ready && u_b.m_phy_tx_sof) begin
      case_tx_header[1].push_back(u_b.m_phy_tx_data[31:0]);
      case_tx_cycle[1].push_back(cycle);
    end
    if (u_a.s_tx_valid && u_a.s_tx_ready && u_a.s_tx_sof) case_accept_cycle[0].push_back(cycle);
    if (u_b.s_tx_valid && u_b.s_tx_ready && u_b.s_tx_sof) case_accept_cycle[1].push_back(cycle);
  end
end

// Start recording headers from now on
function automatic void case_watch_start();
  for (int e = 0; e < 2; e++) begin
    case_tx_header[e].delete();
    case_tx_cycle[e].delete();
    case_accept_cycle[e].delete();
  end
  case_watch = 1'b1;
endfunction

// Count recorded flits of one type, or of every type with -1
function automatic int case_count(int e, int type_code);
  int count = 0;
  for (int i = 0; i < case_tx_header[e].size(); i++)
  if (type_code < 0 || case_tx_header[e][i][3:0] == type_code) count++;
  return count;
endfunction

// Build a control flit with a good CRC
function automatic bit [2047:0] control_flit(int type_code, int seq, int ack, bit ack_valid);
  bit [2047:0] flit;
  flit = '0;
  flit[3:0] = 4'(type_code);
  flit[11:4] = 8'(seq);
  flit[19:12] = 8'(ack);
  flit[20] = ack_valid;
  flit[2047-:32] = tlr_crc32(flit, 252);
  return flit;
endfunction

// Drive one end's s_phy_rx from its channel, rewriting flits on the way
task automatic filter_run(input int e);
  bit [2047:0] flit_in;
  bit [2047:0] flit_out;
  logic [511:0] data;
  logic [511:0] beat_out;
  bit valid;
  bit sof;
  bit replace;
  bit changed;
  int beat;
  beat = -1;
  replace = 1'b0;
  changed = 1'b0;
  while (filter_on[e]) begin
    @(negedge clk);
    // Read the beat from the delay line, because the forced net also masks out_data
    valid = e ? u_chan_ab.out_valid : u_chan_ba.out_valid;
    sof   = e ? u_chan_ab.out_sof : u_chan_ba.out_sof;
    if (e) data = u_chan_ab.line_data[(u_chan_ab.head+1025-u_chan_ab.delay)%1024];
    else data = u_chan_ba.line_data[(u_chan_ba.head+1025-u_chan_ba.delay)%1024];
    beat_out = data;
    if (valid) begin
      if (sof) begin
        beat = 0;
        replace = 1'b0;
        changed = 1'b0;
        if (filter_queue[e].size() > 0 &&
            (data[3:0] == FLIT_IDLE || (filter_any[e] && data[3:0] != FLIT_INIT) ||
             filter_all[e])) begin
          flit_out = filter_queue[e].pop_front();
          replace  = 1'b1;
          filter_replaced[e]++;
          $display("[cycle %0d] flit type %0d seq %0d ack %0d placed on the way to end %s", cycle,
                   flit_out[3:0], flit_out[11:4], flit_out[19:12], end_name(e));
        end
      end else if (beat >= 0 && beat < 3) begin
        beat++;
      end else begin
        beat = -1;
      end
      if (beat >= 0) begin
        flit_in[512*beat+:512] = data;
        if (!replace) begin
          flit_out[512*beat+:512] = data;

          // Hold the acknowledge back, keeping the CRC good only if it was good
          if (beat == 0 && filter_hold_ack[e] >= 0 && data[3:0] != FLIT_INIT && data[20] &&
              data[19:12] != 8'(filter_hold_ack[e])) begin
            flit_out[19:12] = 8'(filter_hold_ack[e]);
            changed = 1'b1;
          end
          if (beat == 3 && changed && tlr_crc32(flit_in, 252) == flit_in[2047-:32])
            flit_out[2047-:32] = tlr_crc32(flit_out, 252);
        end
        beat_out = flit_out[512*beat+:512];
      end
    end
    if (e) begin
      filter_beat_b = beat_out;
      force phy_rx_data_b = filter_beat_b;
    end else begin
      filter_beat_a = beat_out;
      force phy_rx_data_a = filter_beat_a;
    end
  end
  if (e) release phy_rx_data_b;
  else release phy_rx_data_a;
endtask

// Forged flits take the place of idle flits, or with filter_any set of any flit
// other than an init flit, or with filter_all set of any flit
task automatic filter_start(input int e);
  filter_on[e] = 1'b1;
  filter_hold_ack[e] = -1;
  filter_queue[e].delete();
  fork
    filter_run(e);
  join_none
endtask

task automatic filter_stop(input int e);
  filter_on[e] = 1'b0;
  filter_any[e] = 1'b0;
  filter_all[e] = 1'b0;
  wait_cycles(2);
endtask

// Place flits on the way to an end and wait until the last has gone in
task automatic forge(input int e, input bit [2047:0] flit);
  filter_queue[e].push_back(flit);
endtask

task automatic wait_forged(input int e, input int count, input int timeout);
  int waited = 0;
  while (filter_replaced[e] < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  expect_that(filter_replaced[e] >= count, "forged flit never placed");
endtask

// Drop phy_link_up at one end only, leaving the channels alone
task automatic drop_link_end(input int e, input int cycles);
  if (e) force u_phy.link_up_b = 1'b0;
  else force u_phy.link_up_a = 1'b0;
  repeat (cycles) @(posedge clk);
  if (e) release u_phy.link_up_b;
  else release u_phy.link_up_a;
endtask

// Reset both ends and raise B's phy_link_up some cycles after A's
// Keep both links down until the hold-offs that rst_n starts are over. Otherwise B's hold-off
// drops A's phase 0 flits until A is in phase 1, and B never reaches phase 1 ahead of A.
task automatic link_up_b_late(input int lag);
  force u_phy.link_up_a = 1'b0;
  force u_phy.link_up_b = 1'b0;
  tb_reset_both();
  wait_cycles(300);
  release u_phy.link_up_a;
  wait_cycles(lag);
  release u_phy.link_up_b;
endtask

// Bring A up first and keep B in init until A's first flit other than init reaches it.
// Dropping A's phase 1 init flits does this, because B then activates on A's idle flits.
task automatic bring_up_a_first();
  u_chan_ab.quiet = 1'b1;
  u_chan_ba.quiet = 1'b1;
  link_up_b_late(100);
  while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
           u_a.m_phy_tx_data[3:0] == FLIT_INIT && u_a.m_phy_tx_data[22]))
    @(negedge clk);
  u_chan_ab.drop_next(FLIT_INIT, 1000);
  wait_model_active(0, 20000, "the first bring-up");
  u_chan_ab.drop_next(FLIT_INIT, 0);
  $display("[cycle %0d] A active, B %s", cycle, active_b ? "active" : "in init");
endtask

// Wait for an end's first non-init flit after a reset, as seen by its model
task automatic wait_model_active(input int e, input int timeout, input string what);
  int waited = 0;
  while (!(e ? active_b : active_a) && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  expect_that(e ? active_b : active_a, $sformatf("end %s not active for %s", end_name(e), what));
endtask

// Both ends active with no fatal error, then new traffic both ways
task automatic expect_link_back(input string what);
  wait_state(0, STATE_ACTIVE, 20000, what);
  wait_state(1, STATE_ACTIVE, 20000, what);
  send_and_settle(40, 40);
endtask

// Retry on a quiet link ends on a matching idle
task automatic case_idle_retry_quiet();
  logic [31:0] count;
  int requests;
  int sent;
  int damaged;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(20, 20);
  for (int variant = 0; variant < 3; variant++) begin
    wait_cycles(300);
    reg_read(0, ADDR_CNT_CRC, count);
    requests = watch_count[0][SIDE_TX][FLIT_RETRY_REQ];
    damaged  = u_chan_ab.corrupted + u_chan_ba.corrupted;
    $display(
        "[cycle %0d] variant %0d: corrupt one idle to A (1 and 2 also lose A's request or B's acknowledge)",
        cycle, variant);
    if (variant == 1) u_chan_ab.corrupt_next(FLIT_RETRY_REQ, 1);
    u_chan_ba.corrupt_next(FLIT_IDLE, 1);

    // Arm the acknowledge damage once the idle is taken, since a channel holds one request
    if (variant == 2) begin
      while (u_chan_ba.corrupted == damaged - u_chan_ab.corrupted) @(posedge clk);
      u_chan_ba.corrupt_next(FLIT_RETRY_ACK, 1);
    end
    wait_flits(0, SIDE_TX, FLIT_RETRY_REQ, requests + 1, 1000, "the retry request");
    expect_that(watch_last_seq[0][SIDE_TX][FLIT_RETRY_REQ] == (u_agent_b.sent_count & 255),
                "the request does not carry A's expected number");
    wait_cycles(2000);

    // Check one request, or two after a lost request or acknowledge
    sent = watch_count[0][SIDE_TX][FLIT_RETRY_REQ] - requests;
    $display("[cycle %0d] %0d requests sent", cycle, sent);
    expect_that(variant == 0 ? sent == 1 : sent >= 1 && sent <= 2, $sformatf(
                "variant %0d: %0d retry requests", variant, sent));
    expect_that(u_chan_ab.corrupted + u_chan_ba.corrupted == damaged + (variant == 0 ? 1 : 2),
                $sformatf("variant %0d: the flits asked for were not all corrupted", variant));
    // The lost acknowledge reaches A after its retry has ended, so A counts a second retry
    reg_expect(0, ADDR_CNT_CRC, 32'hFFFF_FFFF, count + (variant == 2 ? 2 : 1),
               "one corrected CRC error per retry");
    reg_expect(0, ADDR_LINK_STATUS, 32'h0000_001F, 32'h0000_0002, "active with the retry closed");
  end
  reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain");
  reg_expect(0, ADDR_FATAL_LOG, 32'h1, 0, "no fatal log");
  expect_healthy("retry on a quiet link");
endtask

// Retry request withdrawn after the expected flit arrives
task automatic case_request_after_delivery();
  int seq;
  int requests;
  int checked;
  int replays;
  int received;
  int idles;
  longint armed;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(20, 20);
  for (int round = 0; round < 4; round++) begin
    wait_cycles(300 + 3 * round);
    seq = u_ref_b.wr_ptr;
    requests = watch_count[0][SIDE_TX][FLIT_RETRY_REQ];
    replays = u_ref_b.replayed;
    received = u_agent_a.received_count;

    // Corrupt one of B's idles and start flit E right behind it
    do
    @(negedge clk);
    while (!(u_b.m_phy_tx_valid && u_b.m_phy_tx_ready && u_b.m_phy_tx_sof &&
             u_b.m_phy_tx_data[3:0] == FLIT_IDLE));
    u_chan_ba.corrupt_next(FLIT_IDLE, 1);
    idles = watch_count[1][SIDE_TX][FLIT_IDLE];
    armed = cycle;
    u_agent_b.start_random(1, 1'b1);
    $display("[cycle %0d] round %0d: idle to A corrupted, flit %0d behind it", cycle, round, seq);

    // Stall A's transmitter so that E is in before A's next flit boundary
    fork
      begin
        while (cycle < armed + u_chan_ba.delay - 2) @(posedge clk);
        hold_ready(0, 24);
      end
    join_none
    wait_flits(1, SIDE_TX, FLIT_PROTOCOL, watch_count[1][SIDE_TX][FLIT_PROTOCOL] + 1, 100,
               "flit E from B");
    expect_that(watch_count[1][SIDE_TX][FLIT_IDLE] == idles + 1,
                "flit E did not follow the corrupted idle");

    // Watch every request A sends meanwhile
    checked = requests;
    for (int wait_cycle = 0; wait_cycle < 1500; wait_cycle++) begin
      @(posedge clk);
      if (watch_count[0][SIDE_TX][FLIT_RETRY_REQ] > checked) begin
        checked = watch_count[0][SIDE_TX][FLIT_RETRY_REQ];
        expect_that(
            watch_last_seq[0][SIDE_TX][FLIT_RETRY_REQ] == 8'(seq + 1) &&
                        watch_last_ack[0][SIDE_TX][FLIT_RETRY_REQ] == seq,
            $sformatf(
            "request for %0d with ack %0d after flit %0d was delivered",
            watch_last_seq[0][SIDE_TX][FLIT_RETRY_REQ],
            watch_last_ack[0][SIDE_TX][FLIT_RETRY_REQ],
            seq
            ));
      end
    end
    $display("[cycle %0d] %0d requests sent", cycle, checked - requests);
    expect_that(u_agent_a.received_count == received + 1, "flit E not delivered once");
    expect_that(u_ref_b.replayed == replays, "B replayed flits before E + 1");
    reg_expect(0, ADDR_LINK_STATUS, 32'h0000_000F, 32'h0000_0002, "A active with its retry closed");
    reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at B");
  end
  expect_healthy("request after delivery");
endtask

// Acknowledge overtaking a replay
task automatic case_ack_during_replay();
  int seq;
  int received;
  int replays;
  int acks;
  int first;
  int sent;
  longint ack_cycle;
  longint replay_cycle[2];
  longint accept;
  error_bring_up();
  set_retry_timeout(2000);
  send_and_settle(20, 20);
  seq = u_ref_a.wr_ptr;
  received = u_agent_b.received_count;

  // Hold B's acknowledge at E - 1 while B delivers E and E + 1
  filter_start(0);
  filter_hold_ack[0] = 8'(seq - 1);
  u_agent_a.start_random(2, 1'b1);
  while (u_agent_b.received_count < received + 2) @(posedge clk);
  wait_cycles(20);
  expect_that(u_ref_a.outstanding() == 2, $sformatf(
              "A heard an acknowledge of E (%0d outstanding)", u_ref_a.outstanding()));

  // Spurious request for E from B
  case_watch_start();
  replays = u_ref_a.replayed;
  acks = watch_count[0][SIDE_TX][FLIT_RETRY_ACK];
  forge(0, control_flit(FLIT_RETRY_REQ, seq, seq - 1, 1'b1));
  wait_flits(0, SIDE_TX, FLIT_RETRY_ACK, acks + 1, 500, "the retry acknowledge");
  ack_cycle = watch_last_cycle[0][SIDE_TX][FLIT_RETRY_ACK];
  u_agent_a.start_random(1, 1'b1);
  while (cycle < ack_cycle + 2) @(posedge clk);
  filter_hold_ack[0] = 8'(seq + 1);
  $display("[cycle %0d] acknowledge of %0d released", cycle, seq + 1);
  wait_quiet_delivery(5000);
  filter_stop(0);

  // Check the replay and the next new flit
  first = -1;
  sent = 0;
  replay_cycle[0] = 0;
  replay_cycle[1] = 0;
  for (int i = 0; i < case_tx_header[0].size(); i++) begin
    if (case_tx_header[0][i][3:0] == FLIT_RETRY_ACK && first < 0) first = i;
    if (first >= 0 && i > first && case_tx_header[0][i][3:0] == FLIT_PROTOCOL) begin
      if (sent < 2) begin
        expect_that(
            case_tx_header[0][i][11:4] == 8'(seq + sent), $sformatf(
            "flit %0d sent where replayed flit %0d was due", case_tx_header[0][i][11:4], seq + sent
            ));
        replay_cycle[sent] = case_tx_cycle[0][i];
      end else if (sent == 2) begin
        expect_that(case_tx_header[0][i][11:4] == 8'(seq + 2), $sformatf(
                    "next new flit %0d, expected %0d", case_tx_header[0][i][11:4], seq + 2));
      end
      sent++;
    end
  end
  expect_that(sent == 3, $sformatf("%0d protocol flits after the retry acknowledge", sent));
  expect_that(u_ref_a.replayed == replays + 2, $sformatf(
              "%0d flits replayed, expected 2", u_ref_a.replayed - replays));
  accept = case_accept_cycle[0].size() > 0 ? case_accept_cycle[0][0] : 0;
  $display("replays at cycles %0d and %0d, new flit accepted at %0d", replay_cycle[0],
           replay_cycle[1], accept);
  expect_that(accept > replay_cycle[1] && replay_cycle[1] > 0,
              "a new flit was taken from s_tx during the replay");
  expect_that(u_agent_b.received_count == received + 3, "B delivered a replayed copy");
  expect_healthy("acknowledge during replay");
endtask

// Replay read of a flit still being written
task automatic case_replay_read_before_write();
  int seq;
  int received;
  int placed;
  int copies;
  error_bring_up();
  send_and_settle(20, 20);
  force u_phy.tx_ready_a = 1'b1;
  filter_start(0);
  for (int offset = 0; offset < 4; offset++) begin
    wait_cycles(100);
    case_watch_start();
    seq = u_ref_a.wr_ptr;
    received = u_agent_b.received_count;
    placed = filter_replaced[0];
    u_agent_a.start_random(1, 1'b1);
    do @(negedge clk); while (!(u_a.s_tx_valid && u_a.s_tx_ready && u_a.s_tx_sof));
    repeat (offset + 1) @(negedge clk);

    // Stall the PHY and let a request for E arrive in the stall
    force u_phy.tx_ready_a = 1'b0;
    forge(0, control_flit(FLIT_RETRY_REQ, seq, seq - 1, u_ref_b.delivered_any));
    wait_forged(0, placed + 1, 40);
    repeat (6) @(negedge clk);
    $display("[cycle %0d] offset %0d: request for %0d placed in the stall", cycle, offset, seq);
    force u_phy.tx_ready_a = 1'b1;

    wait_quiet_delivery(5000);
    wait_cycles(200);
    copies = 0;
    for (int i = 0; i < case_tx_header[0].size(); i++)
    if (case_tx_header[0][i][3:0] == FLIT_PROTOCOL && case_tx_header[0][i][11:4] == seq) copies++;
    expect_that(copies == 2, $sformatf("flit %0d sent %0d times, expected 2", seq, copies));
    expect_that(case_count(0, FLIT_RETRY_ACK) == 1, "no single retry acknowledge");
    expect_that(u_agent_b.received_count == received + 1, "flit E not delivered once");
  end
  filter_stop(0);
  release u_phy.tx_ready_a;
  send_and_settle(30, 30);
  expect_healthy("replay read before write");
endtask

// Link drop in the middle of an s_tx flit
task automatic case_link_drop_mid_flit();
  int seq;
  int beats;
  int down_cycles;
  int first;
  error_bring_up();
  send_and_settle(20, 0);
  u_agent_b.start_random(600, 1'b1);
  for (int round = 0; round < 3; round++) begin
    wait_cycles(50 + 7 * round);
    u_agent_a.start_random(1, 1'b1);

    // Drop A's link in the cycle after the first beat of E is accepted
    do @(negedge clk); while (!(u_a.s_tx_valid && u_a.s_tx_ready && u_a.s_tx_sof));
    seq = u_ref_a.wr_ptr;
    @(negedge clk);
    force u_phy.link_up_a = 1'b0;
    $display("[cycle %0d] round %0d: A's link dropped after the first beat of flit %0d", cycle,
             round, seq);

    beats = 1;
    down_cycles = 0;
    while (down_cycles < 40) begin
      if (down_cycles > 0) @(negedge clk);
      down_cycles++;
      if (beats < 4) begin
        expect_that(u_a.s_tx_ready, $sformatf("s_tx_ready low for beat %0d of E", beats));
        if (u_a.s_tx_valid && u_a.s_tx_ready) beats++;
      end
      if (u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
          u_a.m_phy_tx_data[3:0] == FLIT_PROTOCOL && u_a.m_phy_tx_data[11:4] == seq)
        tb_fail("flit E sent on m_phy_tx while the link is down");
      if (down_cycles > 2 && u_a.m_phy_tx_valid)
        tb_fail("m_phy_tx_valid high while the link is down");
    end
    expect_that(beats == 4, $sformatf("only %0d beats of E accepted after the drop", beats));
    release u_phy.link_up_a;
    case_watch_start();
    wait_state(0, STATE_ACTIVE, 5000, "A after the link drop");

    // Check that E is the first flit replayed after the exchange
    wait_cycles(300);
    first = -1;
    for (int i = 0; i < case_tx_header[0].size(); i++)
    if (first < 0 && case_tx_header[0][i][3:0] == FLIT_PROTOCOL) first = case_tx_header[0][i][11:4];
    expect_that(first == seq, $sformatf(
                "first protocol flit after the drop %0d, expected %0d", first, seq));
    u_agent_a.start_random(20, 1'b1);
    wait_cycles(400);
  end
  wait_quiet_delivery(20000);
  expect_healthy("link drop mid flit");
endtask

// Phase 1 init flits in flight after activation
task automatic case_phase1_after_activate();
  int rises[2];
  bit was_active[2];
  bit late_init;
  logic [31:0] status;
  for (int e = 0; e < 2; e++) begin
    rises[e] = 0;
    was_active[e] = 1'b0;
  end
  late_init = 1'b0;
  $display("phase 1 after activation: channel delay %0d", u_chan_ab.delay);
  u_agent_a.start_random(400, 1'b1);
  u_agent_b.start_random(400, 1'b1);
  case_watch_start();
  tb_reset_both();

  // Count activations until every flit is in
  while (u_agent_a.received_count < 400 || u_agent_b.received_count < 400) begin
    @(posedge clk);
    for (int e = 0; e < 2; e++) begin
      if ((e ? active_b : active_a) && !was_active[e]) rises[e]++;
      was_active[e] = e ? active_b : active_a;
    end
    if (cycle > 200_000) break;
  end
  expect_that(u_agent_a.received_count == 400 && u_agent_b.received_count == 400,
              "flits offered from the start not all delivered");

  // Look for init flits after each end's first non-init flit
  for (int e = 0; e < 2; e++) begin
    bit seen_other = 1'b0;
    for (int i = 0; i < case_tx_header[e].size(); i++) begin
      if (case_tx_header[e][i][3:0] != FLIT_INIT) seen_other = 1'b1;
      else if (seen_other) late_init = 1'b1;
    end
    $display("end %s became active %0d times", end_name(e), rises[e]);
    expect_that(rises[e] == 1, $sformatf("end %s became active %0d times", end_name(e), rises[e]));
    reg_read(e, ADDR_LINK_STATUS, status);
    expect_that(status[2:0] == STATE_ACTIVE, $sformatf(
                "end %s in state %0d", end_name(e), status[2:0]));
  end
  expect_that(!late_init, "an end sent init flits again after becoming active");
  wait_drained(20000);
  expect_healthy("phase 1 after activation");
endtask

// Error in the first replayed flit after a retrain, twice, so the retry state must be cleared
task automatic case_replay_error_after_retrain();
  int seq;
  int requests;
  longint arrival;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(70, 0);
  for (int round = 0; round < 2; round++) begin
    u_agent_a.start_random(30, 1'b1);
    wait_cycles(30);
    seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
    requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
    $display("[cycle %0d] round %0d: corrupt five copies of flit %0d, then the first replay",
             cycle, round, seq);
    corrupt_copies(1'b1, seq, 5);
    while (!u_b.phy_retrain_req) @(posedge clk);
    expect_that(watch_count[1][SIDE_TX][FLIT_RETRY_REQ] - requests == 4, $sformatf(
                "round %0d: retrain after %0d requests, expected 4",
                round,
                watch_count[1][SIDE_TX][FLIT_RETRY_REQ] - requests
                ));

    // Corrupt the first flit replayed after the exchange
    requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
    corrupt_copies(1'b1, seq, 1);
    while (!(u_chan_ab.bad_copy && u_chan_ab.bad_copy_seq == seq)) @(posedge clk);
    arrival = cycle;
    wait_flits(1, SIDE_TX, FLIT_RETRY_REQ, requests + 1, 300, "the request after the retrain");
    $display("[cycle %0d] request left %0d cycles after the bad replayed copy", cycle,
             watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ] - arrival);
    expect_that(watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ] - arrival <= 16,
                "no request at once after the bad first replay after a retrain");
    wait_quiet_delivery(20000);
    reg_expect(1, ADDR_LINK_STATUS, 32'h0000_001F, 32'h0000_0002, "B active with the retry closed");
    reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, round + 1, "one retrain per round");
    reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error");
    wait_cycles(500);
  end
  set_retry_timeout(512);
  expect_healthy("error after retrain");
endtask

// Reset of one end in mid traffic, with a prompt and a late link reset
task automatic case_reset_one_end();
  logic [31:0] log;
  int other_init;
  error_bring_up();
  send_and_settle(20, 20);
  for (int run = 0; run < 2; run++) begin
    u_agent_a.start_random(300, 1'b1);
    u_agent_b.start_random(300, 1'b1);
    wait_cycles(300 + $urandom_range(7));
    $display("[cycle %0d] run %0d: reset B alone", cycle, run);
    tb_reset_end(1'b1, 4);
    wait_state(0, STATE_FATAL, 5000, "A after B's reset");
    reg_read(0, ADDR_FATAL_LOG, log);
    $display("[cycle %0d] A FATAL_LOG %08h", cycle, log);
    expect_that(log[0] && log[7:4] == 5, $sformatf("A FATAL_LOG %08h, expected cause 5", log));
    expect_fatal_log(0, log);
    reg_write(0, ADDR_FATAL_LOG, 32'h1);

    // Let more than four retry timeouts pass in the second run
    if (run == 1) begin
      case_watch_start();
      wait_cycles(4 * 512 + 1500);
      other_init = 0;
      for (int i = 0; i < case_tx_header[1].size(); i++)
      if (case_tx_header[1][i][3:0] != FLIT_INIT || case_tx_header[1][i][22:21] != 2'b01)
        other_init++;
      expect_that(case_count(1, FLIT_INIT) > 100 && other_init == 0, $sformatf(
                  "B sent %0d fresh phase 0 init flits and %0d other flits while A was fatal",
                  case_count(
                      1, FLIT_INIT
                  ) - other_init,
                  other_init
                  ));
      expect_that(!u_b.phy_retrain_req, "B requests a retrain while A is fatal");
      reg_expect(1, ADDR_LINK_STATUS, 32'h27, 32'h21, "B waits fresh in init");
    end
    reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at B");
    reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at B");

    $display("[cycle %0d] link reset of A", cycle);
    reg_write(0, ADDR_CTRL, 32'h1);
    wait_state(0, STATE_ACTIVE, 10000, "A after its link reset");
    wait_state(1, STATE_ACTIVE, 10000, "B after A's link reset");
    wait_quiet_delivery(40000);
    reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, run + 1, "one fatal error at A per run");
  end
  send_and_settle(50, 50);
  reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "B never went fatal");
endtask

// Link drop during the first bring-up, at B alone (0), at both ends (1), or after A's first flit (2)
task automatic case_link_drop_first_bringup(input int scenario);
  logic [31:0] log;
  int fresh_after;
  int protocol;
  $display("[cycle %0d] scenario %s", cycle, scenario == 0 ? "A" : scenario == 1 ? "B" : "C");
  bring_up_a_first();
  if (scenario == 2) begin
    protocol = u_ref_a.type_count[FLIT_PROTOCOL];
    u_agent_a.start_random(1, 1'b1);
    while (u_ref_a.type_count[FLIT_PROTOCOL] == protocol) @(posedge clk);
  end
  expect_that(!active_b, "B already active when A became active");
  reg_expect(1, ADDR_LINK_STATUS, 32'h27, 32'h21, "B fresh in init at the drop");
  case_watch_start();
  if (scenario == 1) begin
    u_phy.link_drop(10);
    wait_cycles(10);
  end else begin
    drop_link_end(1, 10);
  end

  if (scenario < 2) begin
    // Wait for A's answer to B's fresh init flit, because B can be active again before it
    for (int waited = 0; waited < 2000; waited++) begin
      if (u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
          u_a.m_phy_tx_data[3:0] == FLIT_INIT && u_a.m_phy_tx_data[21])
        break;
      @(negedge clk);
    end
    wait_state(0, STATE_ACTIVE, 5000, "A after the drop");
    wait_state(1, STATE_ACTIVE, 5000, "B after the drop");
    reg_read(0, ADDR_FATAL_LOG, log);
    $display("[cycle %0d] A FATAL_LOG %08h", cycle, log);
    fresh_after = 0;
    for (int i = 0; i < case_tx_header[0].size(); i++)
    if (case_tx_header[0][i][3:0] == FLIT_INIT && case_tx_header[0][i][21]) fresh_after++;
    expect_that(fresh_after > 0, "A never set its fresh flag again");
    reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A");
    reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at B");
    send_and_settle(40, 40);
  end else begin
    wait_state(0, STATE_FATAL, 5000, "A after B came back fresh");
    reg_read(0, ADDR_FATAL_LOG, log);
    expect_that(log[0] && log[7:4] == 5, $sformatf("A FATAL_LOG %08h, expected cause 5", log));
    expect_fatal_log(0, log);
    recover_fatal_ends("the link after A's link reset");
    send_and_settle(40, 40);
  end
endtask

// Reset of one end by rst_n while the peer's fresh phase 1 init flits are still in flight
task automatic case_link_reset_stale_init();
  logic [31:0] log;
  int stale;
  bring_up_a_first();
  u_agent_a.start_random(1, 1'b1);
  while (u_ref_a.type_count[FLIT_PROTOCOL] == 0) @(posedge clk);
  wait_cycles(8);
  expect_that(!active_b, "B already active when A sent its first flit");

  // Reset A alone and count B's phase 1 init flits that reach it afterwards
  $display("[cycle %0d] reset A alone while B is in its first exchange", cycle);
  stale = 0;
  fork
    begin
      while (rst_n_a) @(negedge clk);
      while (!rst_n_a) @(negedge clk);
      repeat (255) begin
        if (u_a.s_phy_rx_valid && u_a.s_phy_rx_sof && u_a.s_phy_rx_data[3:0] == FLIT_INIT &&
            u_a.s_phy_rx_data[22])
          stale++;
        @(negedge clk);
      end
    end
  join_none
  tb_reset_end(1'b0, 4);
  wait_delivered(1, 0, 2000);

  // Expect B to declare fatal on A's fresh phase 0 flits and A to wait fresh in init
  wait_state(1, STATE_FATAL, 5000, "B on A's fresh phase 0 init flit");
  reg_read(1, ADDR_FATAL_LOG, log);
  $display("[cycle %0d] B FATAL_LOG %08h", cycle, log);
  expect_that(log[0] && log[7:4] == 5, $sformatf("B FATAL_LOG %08h, expected cause 5", log));
  expect_fatal_log(1, log);
  wait_cycles(300);
  $display("[cycle %0d] %0d phase 1 init flits of B reached A in its hold-off", cycle, stale);
  expect_that(stale > 0, "no phase 1 init flit of B reached A after its reset");
  reg_expect(0, ADDR_LINK_STATUS, 32'h27, 32'h21, "A waits fresh in init");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A");

  // Link reset B alone and expect the link back
  reg_write(1, ADDR_CTRL, 32'h1);
  wait_state(0, STATE_ACTIVE, 5000, "A after B's link reset");
  wait_state(1, STATE_ACTIVE, 5000, "B after its link reset");
  send_and_settle(40, 40);
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "A never went fatal");
  reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 1, "one fatal error at B");
endtask

// Acknowledge that passes a pending rewind, then an init target
task automatic case_rewind_target_acknowledged();
  logic [31:0] log;
  int seq;
  int received;
  int placed;
  int copies;
  error_bring_up();
  send_and_settle(20, 20);

  // Scenario A: request for E and an acknowledge of E before A's next flit boundary
  seq = u_ref_a.wr_ptr;
  received = u_agent_b.received_count;
  filter_start(0);
  filter_hold_ack[0] = 8'(seq - 1);
  u_agent_a.start_random(1, 1'b1);
  while (u_agent_b.received_count < received + 1) @(posedge clk);
  wait_cycles(20);
  case_watch_start();
  placed = filter_replaced[0];
  forge(0, control_flit(FLIT_RETRY_REQ, seq, seq - 1, 1'b1));
  forge(0, control_flit(FLIT_IDLE, u_ref_b.wr_ptr, seq, 1'b1));
  fork
    hold_ready(0, 30);
  join_none
  wait_forged(0, placed + 2, 40);

  // Raise the held acknowledge to E, because B's flits still in the channel carry E - 1
  filter_hold_ack[0] = seq;
  wait_cycles(40);
  filter_stop(0);
  u_agent_a.start_random(1, 1'b1);
  wait_quiet_delivery(5000);
  copies = 0;
  for (int i = 0; i < case_tx_header[0].size(); i++)
    if (case_tx_header[0][i][3:0] == FLIT_PROTOCOL && case_tx_header[0][i][11:4] == seq) copies++;
  expect_that(copies == 1, $sformatf("flit %0d replayed %0d times, expected once", seq, copies));
  expect_that(u_agent_b.received_count == received + 2, "B did not deliver exactly E and E + 1");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A in scenario A");

  // Report and clear a fatal error so that scenario B starts from a working link
  reg_read(0, ADDR_FATAL_LOG, log);
  if (log[0]) begin
    $display("[cycle %0d] A FATAL_LOG %08h after scenario A", cycle, log);
    reg_write(0, ADDR_FATAL_LOG, 32'h1);
    recover_fatal_ends("the link after scenario A");
    reg_write(0, ADDR_CNT_FATAL, 0);
    reg_write(1, ADDR_CNT_FATAL, 0);
  end

  // Scenario B: B drops while E is in flight behind A's last phase 1 init flits
  $display("[cycle %0d] scenario B", cycle);
  received = u_agent_b.received_count;
  seq = u_ref_a.wr_ptr;
  fork
    drop_link_end(0, 10);
    drop_link_end(1, 10);
  join
  u_agent_a.start_random(1, 1'b1);
  wait_model_active(0, 5000, "the exchange after both drops");
  for (int waited = 0; waited < 2000 && u_ref_a.wr_ptr == seq; waited++) @(posedge clk);
  expect_that(u_ref_a.wr_ptr != seq, "flit E not taken after the exchange");
  drop_link_end(1, 6);
  wait_state(0, STATE_ACTIVE, 10000, "A after B's drop");
  wait_state(1, STATE_ACTIVE, 10000, "B after its drop");
  u_agent_a.start_random(1, 1'b1);
  wait_quiet_delivery(10000);
  expect_that(u_agent_b.received_count == received + 2, "B did not deliver exactly E and E + 1");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A in scenario B");
  expect_healthy("acknowledge past a rewind target");
endtask

// A reset end whose first fresh phase 0 init flit is lost
task automatic case_reset_skips_phase0();
  logic [31:0] log;
  logic [31:0] status;
  error_bring_up();
  send_and_settle(20, 20);

  // Put B back into its init exchange with a flit of A delivered
  u_agent_a.start_random(1, 1'b1);
  wait_quiet_delivery(5000);
  case_watch_start();
  drop_link_end(1, 10);
  while (!(u_b.m_phy_tx_valid && u_b.m_phy_tx_sof && u_b.m_phy_tx_data[3:0] == FLIT_INIT &&
           u_b.m_phy_tx_data[22]))
    @(posedge clk);
  reg_read(1, ADDR_LINK_STATUS, status);
  $display("[cycle %0d] B sends phase 1 init flits (LINK_STATUS %08h), reset A alone", cycle,
           status);

  // Lose A's first fresh phase 0 init flit
  tb_reset_end(1'b0, 4);
  u_chan_ab.corrupt_next(FLIT_INIT, 1);

  // A fresh B lets A activate into a window error. A non-fresh B is ignored by the fresh A
  // and must itself declare a peer reset on A's next fresh init flit.
  if (status[5]) begin
    wait_state(0, STATE_FATAL, 5000, "A on B's fresh init flit");
    reg_read(0, ADDR_FATAL_LOG, log);
    $display("[cycle %0d] A FATAL_LOG %08h", cycle, log);
    expect_that(log[0] && (log[7:4] == 3 || log[7:4] == 4), $sformatf(
                "A FATAL_LOG %08h, expected cause 3 or 4", log));
    expect_fatal_log(0, log);
    wait_cycles(200);
    reg_write(0, ADDR_CTRL, 32'h1);
  end
  wait_state(1, STATE_FATAL, 5000, "B on A's fresh phase 0 init flit");
  reg_read(1, ADDR_FATAL_LOG, log);
  $display("[cycle %0d] B FATAL_LOG %08h", cycle, log);
  expect_that(log[0] && log[7:4] == 5, $sformatf("B FATAL_LOG %08h, expected cause 5", log));
  expect_fatal_log(1, log);
  if (!status[5]) reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A");
  recover_fatal_ends("the link after the link resets");
  send_and_settle(40, 40);
endtask

// Rising edges of A's phy_link_up and phy_retrain_req
longint case_link_up_cycle = 0;
longint case_retrain_cycle = 0;
bit case_link_up_last = 1'b0;
bit case_retrain_last = 1'b0;

always @(negedge clk) begin
  if (u_a.phy_link_up && !case_link_up_last) case_link_up_cycle = cycle;
  if (u_a.phy_retrain_req && !case_retrain_last) case_retrain_cycle = cycle;
  case_link_up_last = u_a.phy_link_up;
  case_retrain_last = u_a.phy_retrain_req;
end

// Non-fresh init timeout at A, counted from its entry to init, twice
task automatic case_init_timeout();
  localparam int Timeout = 600;
  localparam int Slack = 10;
  logic [31:0] status;
  longint dropped;
  longint entered;
  longint polled;
  int elapsed;
  error_bring_up();
  reg_write(0, ADDR_INIT_TIMEOUT, Timeout);
  send_and_settle(20, 20);
  for (int round = 0; round < 2; round++) begin
    reg_write(0, ADDR_CNT_RETRAIN, 0);
    reg_write(1, ADDR_CNT_RETRAIN, 0);

    // Start traffic both ways, after a varied wait so a free-running timer has a new phase
    wait_cycles(150 + 233 * round + $urandom_range(40));
    u_agent_a.start_random(30, 1'b1);
    u_agent_b.start_random(30, 1'b1);
    wait_cycles(120);

    // Drop both ends and lose every init flit from B to A
    u_chan_ba.drop_next(FLIT_INIT, 1_000_000);
    dropped = cycle;
    u_phy.link_drop(10);
    while (case_link_up_cycle <= dropped + 1 && cycle < dropped + 200) @(posedge clk);
    expect_that(case_link_up_cycle > dropped + 1, "A's link never came back after the drop");

    // A enters init in the cycle after it samples phy_link_up high
    entered = case_link_up_cycle + 1;
    do
    reg_read(0, ADDR_LINK_STATUS, status);
    while (status[2:0] != STATE_INIT && cycle < entered + 50);
    polled = cycle;
    $display("[cycle %0d] round %0d: A in init from cycle %0d (LINK_STATUS %08h at %0d)", cycle,
             round, entered, status, polled);
    expect_that(status[2:0] == STATE_INIT && !status[5], $sformatf(
                "A LINK_STATUS %08h, expected non-fresh init", status));

    // Time the retrain request from the entry to init
    while (case_retrain_cycle <= entered && cycle < entered + Timeout + 2000) @(posedge clk);
    elapsed = int'(case_retrain_cycle - entered);
    $display("[cycle %0d] round %0d: retrain request %0d cycles after entry to init", cycle, round,
             elapsed);
    expect_that(case_retrain_cycle > entered && elapsed >= Timeout && elapsed <= Timeout + Slack,
                $sformatf(
                "round %0d: retrain request %0d cycles after entry to init, expected %0d to %0d",
                round,
                elapsed,
                Timeout,
                Timeout + Slack
                ));
    expect_that(case_retrain_cycle >= polled, "A left init before LINK_STATUS read it");

    // Let the retrain run its exchange unharmed
    u_chan_ba.drop_next(FLIT_INIT, 0);
    wait_state(0, STATE_ACTIVE, 10000, "A after the retrain");
    wait_state(1, STATE_ACTIVE, 10000, "B after A's retrain");
    wait_quiet_delivery(20000);
    reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 1, "one retrain at A");
    reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at B");
    send_and_settle(20, 20);
  end
  expect_healthy("init timeout");
endtask

// First-exchange link drop after both ends were fatal and link reset
task automatic case_link_drop_bringup_after_link_reset();
  logic [31:0] log;
  int fresh_after;
  int protocol;
  error_bring_up();
  send_and_settle(20, 20);

  // Make both ends fatal with retry requests outside their windows
  filter_start(0);
  filter_start(1);
  forge(0, control_flit(FLIT_RETRY_REQ, u_ref_a.wr_ptr + 10, u_ref_a.wr_ptr - 1, 1'b1));
  forge(1, control_flit(FLIT_RETRY_REQ, u_ref_b.wr_ptr + 10, u_ref_b.wr_ptr - 1, 1'b1));
  wait_state(0, STATE_FATAL, 5000, "A on a request outside its window");
  wait_state(1, STATE_FATAL, 5000, "B on a request outside its window");
  filter_stop(0);
  filter_stop(1);
  for (int e = 0; e < 2; e++) begin
    reg_read(e, ADDR_FATAL_LOG, log);
    $display("[cycle %0d] end %s FATAL_LOG %08h", cycle, end_name(e), log);
    expect_that(log[0] && log[7:4] == 2, $sformatf(
                "end %s FATAL_LOG %08h, expected cause 2", end_name(e), log));
    expect_fatal_log(e, log);
    reg_write(e, ADDR_FATAL_LOG, 32'h1);
    reg_write(e, ADDR_CNT_FATAL, 0);
  end

  // Wait out the channel before the link resets
  wait_cycles(u_chan_ab.delay + 100);

  // Turn the init hold-off off at both ends. The channel is already empty, and
  // B's hold-off would drop A's phase 0 flits until A is in phase 1, so B could
  // never reach phase 1 ahead of A as this case needs.
  reg_write(0, ADDR_INIT_HOLDOFF, 0);
  reg_write(1, ADDR_INIT_HOLDOFF, 0);

  // Link reset A, then B, and bring A up first as after a late reset of B
  u_chan_ab.quiet = 1'b1;
  u_chan_ba.quiet = 1'b1;
  $display("[cycle %0d] link reset of A, then of B", cycle);
  protocol = u_ref_a.type_count[FLIT_PROTOCOL];
  reg_write(0, ADDR_CTRL, 32'h1);
  wait_cycles(100);
  reg_write(1, ADDR_CTRL, 32'h1);
  while (!(u_a.m_phy_tx_valid && u_a.m_phy_tx_ready && u_a.m_phy_tx_sof &&
           u_a.m_phy_tx_data[3:0] == FLIT_INIT && u_a.m_phy_tx_data[22]))
    @(negedge clk);
  u_chan_ab.drop_next(FLIT_INIT, 1000);
  wait_model_active(0, 20000, "the exchange after the link resets");
  u_chan_ab.drop_next(FLIT_INIT, 0);
  $display("[cycle %0d] A active, B %s", cycle, active_b ? "active" : "in init");
  expect_that(!active_b, "B already active when A became active");
  expect_that(u_ref_a.type_count[FLIT_PROTOCOL] == protocol,
              "A sent a protocol flit since its link reset");

  // Drop both ends before A's first flit other than init reaches B
  case_watch_start();
  u_phy.link_drop(10);
  wait_cycles(10);
  reg_expect(1, ADDR_LINK_STATUS, 32'h20, 32'h20, "B still fresh after the drop");

  wait_state(0, STATE_ACTIVE, 5000, "A after the drop");
  wait_state(1, STATE_ACTIVE, 5000, "B after the drop");
  fresh_after = 0;
  for (int i = 0; i < case_tx_header[0].size(); i++)
    if (case_tx_header[0][i][3:0] == FLIT_INIT && case_tx_header[0][i][21]) fresh_after++;
  expect_that(fresh_after > 0, "A never set its fresh flag again");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at A");
  reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at B");
  u_chan_ab.quiet = 1'b0;
  u_chan_ba.quiet = 1'b0;
  send_and_settle(40, 40);
  expect_healthy("link drop in the exchange after a link reset");
endtask

task automatic run_cases(input string name, output bit found);
  found = 1'b1;
  case (name)
    "case_idle_retry_quiet": case_request = 1;
    "case_request_after_delivery": case_request = 2;
    "case_ack_during_replay": case_request = 3;
    "case_replay_read_before_write": case_request = 4;
    "case_link_drop_mid_flit": case_request = 5;
    "case_phase1_after_activate": case_request = 6;
    "case_replay_error_after_retrain": case_request = 7;
    "case_reset_one_end": case_request = 8;
    "case_link_drop_first_bringup_a": case_request = 9;
    "case_link_drop_first_bringup_b": case_request = 13;
    "case_link_drop_first_bringup_c": case_request = 14;
    "case_link_reset_stale_init": case_request = 10;
    "case_rewind_target_acknowledged": case_request = 11;
    "case_reset_skips_phase0": case_request = 12;
    "case_init_timeout": case_request = 15;
    "case_link_drop_bringup_after_link_reset": case_request = 16;
    default: found = 1'b0;
  endcase
  if (!found) return;
  wait (case_finished);
endtask

// Start the requested test
initial begin
  wait (case_request == 1);
  case_idle_retry_quiet();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 2);
  case_request_after_delivery();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 3);
  case_ack_during_replay();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 4);
  case_replay_read_before_write();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 5);
  case_link_drop_mid_flit();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 6);
  case_phase1_after_activate();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 7);
  case_replay_error_after_retrain();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 8);
  case_reset_one_end();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 9);
  case_link_drop_first_bringup(0);
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 13);
  case_link_drop_first_bringup(1);
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 14);
  case_link_drop_first_bringup(2);
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 10);
  case_link_reset_stale_init();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 11);
  case_rewind_target_acknowledged();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 12);
  case_reset_skips_phase0();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 15);
  case_init_timeout();
  case_finished = 1'b1;
end

initial begin
  wait (case_request == 16);
  case_link_drop_bringup_after_link_reset();
  case_finished = 1'b1;
end
