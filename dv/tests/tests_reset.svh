// Reset tests

bit reset_seen_a = 1'b0;
bit reset_seen_b = 1'b0;
int reset_cycle[2] = '{0, 0};

// Name the outputs that the reset rule holds low and that are high at an end
function automatic string reset_outputs_high(int e);
  string names;
  names = "";
  if (e ? u_b.s_tx_ready : u_a.s_tx_ready) names = {names, " s_tx_ready"};
  if (e ? u_b.m_phy_tx_valid : u_a.m_phy_tx_valid) names = {names, " m_phy_tx_valid"};
  if (e ? u_b.m_rx_valid : u_a.m_rx_valid) names = {names, " m_rx_valid"};
  if (e ? u_b.phy_retrain_req : u_a.phy_retrain_req) names = {names, " phy_retrain_req"};
  if (e ? u_b.s_apb_pready : u_a.s_apb_pready) names = {names, " s_apb_pready"};
  if (e ? u_b.irq : u_a.irq) names = {names, " irq"};
  return names;
endfunction

// Check the reset rule in every reset cycle, the first included
// The check starts in the second cycle of the first reset, because the outputs are random
// until that reset has reached their registers.
always @(negedge clk) begin
  string high;
  for (int e = 0; e < 2; e++) begin
    if (e ? rst_n_b : rst_n_a) begin
      reset_cycle[e] = 0;
    end else begin
      reset_cycle[e]++;
      high = reset_outputs_high(e);
      if (e ? reset_seen_b : reset_seen_a)
        expect_that(high == "", $sformatf("end %s reset cycle %0d:%s high with rst_n low",
                                          end_name(e), reset_cycle[e], high));
    end
  end
end

always @(posedge clk) begin
  if (!rst_n_a) reset_seen_a <= 1'b1;
  if (!rst_n_b) reset_seen_b <= 1'b1;
end

// Link reset every fatal end until both are active again
task automatic recover_fatal_ends(input string what);
  logic [31:0] data;
  for (int round = 0; round < 2; round++) begin
    for (int e = 0; e < 2; e++) begin
      reg_read(e, ADDR_LINK_STATUS, data);
      if (data[2:0] == STATE_FATAL) begin
        $display("[cycle %0d] link reset of fatal end %s", cycle, end_name(e));
        reg_write(e, ADDR_CTRL, 32'h1);
      end
    end
    wait_cycles(2000);
  end
  wait_state(0, STATE_ACTIVE, 10000, what);
  wait_state(1, STATE_ACTIVE, 10000, what);
endtask

// rst_n of one end alone in mid-traffic
task automatic test_reset_one_end(input int e);
  int peer;
  logic [31:0] log;
  peer = 1 - e;
  error_bring_up();
  send_and_settle(20, 20);
  reg_write(e, ADDR_INIT_TIMEOUT, 600);
  reg_write(peer, ADDR_INIT_TIMEOUT, 600);
  u_agent_a.start_random(300, 1'b1);
  u_agent_b.start_random(300, 1'b1);
  wait_cycles(300 + $urandom_range(7));

  $display("[cycle %0d] reset end %s alone", cycle, end_name(e));
  tb_reset_end(e[0], 4);
  wait_state(peer, STATE_FATAL, 5000, "the peer of a reset end");
  reg_read(peer, ADDR_FATAL_LOG, log);
  $display("[cycle %0d] end %s FATAL_LOG %08h", cycle, end_name(peer), log);
  expect_that(log[0] && log[7:4] == 5, $sformatf("FATAL_LOG %08h, expected cause 5", log));
  expect_fatal_log(peer, log);

  // The reset end must not time out into fatal while its peer waits for software
  wait_cycles(4000);
  reg_expect(e, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at the reset end");
  reg_expect(e, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at the reset end");
  reg_expect(e, ADDR_LINK_STATUS, 32'h27, 32'h21, "the reset end waits fresh in init");

  recover_fatal_ends("the link after the peer's link reset");
  wait_quiet_delivery(40000);
  send_and_settle(50, 50);
  reg_expect(e, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "the reset end never went fatal");
endtask

// Link reset of one end alone in mid-traffic
task automatic test_link_reset_one_end();
  logic [31:0] log;
  error_bring_up();
  send_and_settle(20, 20);
  reg_write(0, ADDR_CNT_RETRAIN, 32'h77);
  reg_write(0, ADDR_INT_MASK, 32'h5);
  reg_write(0, ADDR_RETRY_TIMEOUT, 700);
  u_agent_a.start_random(300, 1'b1);
  u_agent_b.start_random(300, 1'b1);
  wait_cycles(300 + $urandom_range(7));

  $display("[cycle %0d] link reset of A alone", cycle);
  reg_write(0, ADDR_CTRL, 32'h1);
  reg_expect(0, ADDR_LINK_STATUS, 32'hFFFF_0020, 32'h0000_0020, "fresh with pointers at zero");
  reg_expect(0, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 32'h77, "counter kept by the link reset");
  reg_expect(0, ADDR_INT_MASK, 32'h7, 32'h5, "INT_MASK kept by the link reset");
  reg_expect(0, ADDR_RETRY_TIMEOUT, 32'hFFFF, 700, "RETRY_TIMEOUT kept by the link reset");
  wait_state(1, STATE_FATAL, 5000, "B after A's link reset");
  reg_read(1, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 5, $sformatf("B FATAL_LOG %08h, expected cause 5", log));
  expect_fatal_log(1, log);
  recover_fatal_ends("the link after B's link reset");
  wait_quiet_delivery(40000);
  send_and_settle(50, 50);
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "A never went fatal");
endtask

// Accesses on every port in the first cycle after rst_n and after a link reset
task automatic test_first_cycle();
  logic [31:0] data;
  bit slverr;
  longint first;
  error_bring_up();
  u_agent_a.start_random(400, 1'b1);
  u_agent_b.start_random(400, 1'b1);

  for (int e = 0; e < 2; e++) begin
    wait_cycles(200);

    // Write in the first cycle after rst_n, with the setup phase in the last reset cycle
    @(negedge clk);
    first = cycle + 1 + 4;
    $display("[cycle %0d] reset end %s, first cycle out of reset %0d", cycle, end_name(e), first);
    fork
      tb_reset_end(e[0], 4);
    join_none
    if (e) u_apb_b.transfer_at(first, 1'b1, ADDR_INT_MASK, 32'h5, 4'hF, data, slverr);
    else u_apb_a.transfer_at(first, 1'b1, ADDR_INT_MASK, 32'h5, 4'hF, data, slverr);
    expect_that(!slverr, "write in the first cycle after reset answered with pslverr");
    expect_that(
        (e ? rst_n_b : rst_n_a) && (e ? u_apb_b.last_access_cycle : u_apb_a.last_access_cycle) == first,
        "the write did not complete in the first cycle after reset");
    reg_expect(e, ADDR_INT_MASK, 32'h7, 32'h5, "INT_MASK written in the first cycle after reset");

    // Read in the first cycle after a second reset
    @(negedge clk);
    first = cycle + 1 + 3;
    fork
      tb_reset_end(e[0], 3);
    join_none
    if (e) u_apb_b.transfer_at(first, 1'b0, ADDR_INT_ENABLE, 0, 0, data, slverr);
    else u_apb_a.transfer_at(first, 1'b0, ADDR_INT_ENABLE, 0, 0, data, slverr);
    expect_that(!slverr && data == 32'h7, $sformatf(
                "read in the first cycle after reset: %08h", data));
    expect_that((e ? u_apb_b.last_access_cycle : u_apb_a.last_access_cycle) == first,
                "the read did not complete in the first cycle after reset");

    recover_fatal_ends("the link after a reset of one end");
  end

  // Link reset: the reset cycle and the first cycle after it
  for (int e = 0; e < 2; e++) begin
    longint access;
    wait_cycles(300);
    reg_write(e, ADDR_INT_MASK, 32'h0);
    @(negedge clk);
    access = cycle + 4;
    $display("[cycle %0d] link reset of end %s in cycle %0d", cycle, end_name(e), access + 1);
    fork
      begin
        while (cycle < access + 1) @(negedge clk);
        if (e)
          expect_that(!u_b.s_tx_ready && !u_b.m_phy_tx_valid && !u_b.m_rx_valid,
                      "end B handshake output high in the link reset cycle");
        else
          expect_that(!u_a.s_tx_ready && !u_a.m_phy_tx_valid && !u_a.m_rx_valid,
                      "end A handshake output high in the link reset cycle");
      end
    join_none
    if (e)
      u_apb_b.transfer_pair_at(access, 1'b1, ADDR_CTRL, 32'h1, 1'b1, ADDR_INT_MASK, 32'h3, data,
                               slverr);
    else
      u_apb_a.transfer_pair_at(access, 1'b1, ADDR_CTRL, 32'h1, 1'b1, ADDR_INT_MASK, 32'h3, data,
                               slverr);
    expect_that(!slverr, "write in the first cycle after a link reset answered with pslverr");
    reg_expect(e, ADDR_INT_MASK, 32'h7, 32'h3,
               "INT_MASK written in the first cycle after a link reset");
    reg_expect(e, ADDR_LINK_STATUS, 32'hFFFF_0020, 32'h0000_0020, "fresh with pointers at zero");
    wait fork;
    recover_fatal_ends("the link after a link reset");
  end
  wait_quiet_delivery(60000);
  send_and_settle(40, 40);
endtask

// Count the peer's init flits that reach a reset end in its hold-off
int holdoff_init_seen = 0;
int holdoff_fresh_phase1_seen = 0;

task automatic count_holdoff_flits(input int e, input int cycles);
  holdoff_init_seen = 0;
  holdoff_fresh_phase1_seen = 0;
  while (!(e ? rst_n_b : rst_n_a)) @(negedge clk);
  repeat (cycles) begin
    @(negedge clk);
    if (e ? (u_b.s_phy_rx_valid && u_b.s_phy_rx_sof && u_b.s_phy_rx_data[3:0] == FLIT_INIT) :
            (u_a.s_phy_rx_valid && u_a.s_phy_rx_sof && u_a.s_phy_rx_data[3:0] == FLIT_INIT)) begin
      holdoff_init_seen++;
      if (e ? (u_b.s_phy_rx_data[21] && u_b.s_phy_rx_data[22]) :
              (u_a.s_phy_rx_data[21] && u_a.s_phy_rx_data[22]))
        holdoff_fresh_phase1_seen++;
    end
  end
endtask

// Reset one end by rst_n, then link reset its peer only if the peer declares fatal
// The reset end must come back without a fatal error of its own, whatever the peer sent
// before the reset.
task automatic reset_end_peer_recovers(input int e, input bit peer_must_fail, input string what);
  int peer;
  int fatal_before;
  longint start;
  bit peer_fatal;
  logic [31:0] data;
  logic [31:0] log;
  peer = 1 - e;
  reg_read(peer, ADDR_CNT_FATAL, data);
  fatal_before = data;

  // Reset the end and count stale init flits through its hold-off
  $display("[cycle %0d] %s: reset end %s alone", cycle, what, end_name(e));
  fork
    count_holdoff_flits(e, 256);
  join_none
  tb_reset_end(e[0], 4);

  // Wait for the peer to declare fatal or for both ends to be active
  start = cycle;
  peer_fatal = 1'b0;
  do begin
    reg_read(peer, ADDR_LINK_STATUS, data);
    peer_fatal = data[2:0] == STATE_FATAL;
  end while (!peer_fatal && !(active_a && active_b && cycle - start > 600) && cycle - start < 6000);
  expect_that(peer_fatal || !peer_must_fail, $sformatf(
              "%s: end %s not fatal after the reset of end %s (state %0d)", what, end_name(peer),
              end_name(e), data[2:0]));

  // Link reset the fatal peer at once
  if (peer_fatal) begin
    reg_read(peer, ADDR_FATAL_LOG, log);
    $display("[cycle %0d] %s: end %s fatal with FATAL_LOG %08h", cycle, what, end_name(peer), log);
    expect_that(log[0] && log[7:4] == 5, $sformatf(
                "%s: end %s FATAL_LOG %08h, expected cause 5", what, end_name(peer), log));
    expect_fatal_log(peer, log);
    reg_expect(e, ADDR_LINK_STATUS, 32'h27, 32'h21, {what, ": the reset end waits fresh in init"});
    $display("[cycle %0d] %s: link reset of end %s only", cycle, what, end_name(peer));
    reg_write(peer, ADDR_FATAL_LOG, 1);
    reg_write(peer, ADDR_CTRL, 32'h1);
  end else begin
    $display("[cycle %0d] %s: end %s went fresh and answered", cycle, what, end_name(peer));
  end

  // Expect both ends active with no further fatal error
  start = cycle;
  do begin
    wait_cycles(50);
    for (int i = 0; i < 2; i++) begin
      reg_read(i, ADDR_LINK_STATUS, data);
      if (data[2:0] == STATE_FATAL) begin
        reg_read(i, ADDR_FATAL_LOG, log);
        tb_fail($sformatf("%s: end %s fatal after the link reset of end %s only, FATAL_LOG %08h",
                          what, end_name(i), end_name(peer), log));
      end
    end
  end while (!test_failed && !(active_a && active_b) && cycle - start < 10000);
  wait_state(e, STATE_ACTIVE, 100, {what, ": the reset end"});
  wait_state(peer, STATE_ACTIVE, 100, {what, ": the peer"});
  $display("[cycle %0d] %s: link active, %0d init flits of end %s reached end %s in its hold-off, %0d of them fresh phase 1",
           cycle, what, holdoff_init_seen, end_name(peer), end_name(e), holdoff_fresh_phase1_seen);

  // Deliver everything and check the fatal counts
  wait_quiet_delivery(40000);
  send_and_settle(50, 50);
  reg_expect(e, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, {what, ": no fatal error at the reset end"});
  reg_expect(peer, ADDR_CNT_FATAL, 32'hFFFF_FFFF, fatal_before + peer_fatal, {
             what, ": one fatal error at most at the peer"});
endtask

// rst_n of one end just after the bring-up and again in mid-traffic, with only the peer link reset
task automatic test_reset_one_end_holdoff();
  int e;
  int offset;
  e = $urandom_range(1);
  u_chan_ab.quiet = 1'b1;
  u_chan_ba.quiet = 1'b1;

  // Reset an end while the peer's fresh init flits are still in the channel
  tb_reset_both();
  u_agent_a.start_random(200, 1'b1);
  u_agent_b.start_random(200, 1'b1);
  while (!(e ? active_b : active_a)) @(posedge clk);
  offset = $urandom_range(12);
  $display("[cycle %0d] end %s active, reset in %0d cycles", cycle, end_name(e), offset);
  wait_cycles(offset);
  reset_end_peer_recovers(e, 1'b0, "first bring-up");
  if (u_chan_ab.delay >= 32 && u_chan_ba.delay >= 32)
    expect_that(holdoff_fresh_phase1_seen > 0,
                "no fresh phase 1 init flit reached the reset end in its hold-off");

  // Reset the other end in mid-traffic
  u_agent_a.start_random(300, 1'b1);
  u_agent_b.start_random(300, 1'b1);
  wait_cycles(300 + $urandom_range(7));
  reset_end_peer_recovers(1 - e, 1'b1, "mid-traffic");
  $display("[cycle %0d] %0d flits A to B and %0d B to A delivered, %0d and %0d lost to the resets",
           cycle, u_sb_ab.delivered, u_sb_ba.delivered, u_sb_ab.lost, u_sb_ba.lost);
endtask

// Reset one end by rst_n while its retrain request waits for the PHY, in mid-traffic
task automatic reset_in_retrain(input int e);
  int peer;
  int seq;
  int peer_fatal;
  bit ok;
  bit slverr;
  longint first;
  logic [31:0] data;
  logic [31:0] log;
  peer = 1 - e;
  reg_read(peer, ADDR_CNT_FATAL, data);
  peer_fatal = data;

  // Drive the end into a retrain with traffic both ways
  u_agent_a.start_random(1000, 1'b1);
  u_agent_b.start_random(1000, 1'b1);
  wait_cycles(300 + $urandom_range(7));
  force_retrain(e, 5, $sformatf("end %s", end_name(e)), "five copies", " until it retrains", seq,
                ok);
  if (!ok) return;
  wait_cycles(10 + $urandom_range(20));

  // Reset the end with its request high, and write in the first cycle after the reset
  @(negedge clk);
  expect_that((e ? u_b.phy_retrain_req : u_a.phy_retrain_req) && u_phy.retrain_left[e] > 0,
              $sformatf("end %s retrain request not waiting for the PHY before its reset",
                        end_name(e)));
  expect_that((e ? u_agent_b.to_send : u_agent_a.to_send) > 0 &&
                  (e ? u_agent_a.to_send : u_agent_b.to_send) > 0,
              "traffic finished before the reset");
  first = cycle + 1 + 4;
  $display("[cycle %0d] reset end %s with phy_retrain_req high, first cycle out of reset %0d",
           cycle, end_name(e), first);
  fork
    tb_reset_end(e[0], 4);
  join_none
  if (e) u_apb_b.transfer_at(first, 1'b1, ADDR_INT_MASK, 32'h5, 4'hF, data, slverr);
  else u_apb_a.transfer_at(first, 1'b1, ADDR_INT_MASK, 32'h5, 4'hF, data, slverr);
  wait fork;
  expect_that(!slverr, "write in the first cycle after reset answered with pslverr");
  expect_that(
      (e ? rst_n_b : rst_n_a) && (e ? u_apb_b.last_access_cycle : u_apb_a.last_access_cycle) == first,
      "the write did not complete in the first cycle after reset");
  reg_expect(e, ADDR_INT_MASK, 32'h7, 32'h5, "INT_MASK written in the first cycle after reset");
  reg_expect(e, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "retrain counter cleared by the reset");

  // Expect the peer fatal with a peer reset cause
  wait_state(peer, STATE_FATAL, 5000, "the peer of the end reset in retrain");
  reg_read(peer, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 5, $sformatf("FATAL_LOG %08h, expected cause 5", log));
  expect_fatal_log(peer, log);
  reg_expect(e, ADDR_LINK_STATUS, 32'h27, 32'h21, "the reset end waits fresh in init");

  // Bring the link back and deliver everything
  recover_fatal_ends("the link after the reset in retrain");
  wait_quiet_delivery(40000);
  send_and_settle(50, 50);
  reg_expect(e, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error at the reset end");
  reg_expect(e, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 0, "no retrain at the reset end after its reset");
  reg_expect(peer, ADDR_CNT_FATAL, 32'hFFFF_FFFF, peer_fatal + 1, "one fatal error at the peer");
  $display("[cycle %0d] end %s reset in retrain: %0d flits A to B and %0d B to A delivered",
           cycle, end_name(e), u_sb_ab.delivered, u_sb_ba.delivered);
endtask

// rst_n of A and then of B while each waits for a late retrain answer
task automatic test_reset_during_retrain();
  // Answer retrains late, so that the request is still high when the reset comes
  u_phy.retrain_cycles = 5000;
  error_bring_up();
  set_retry_timeout(200);
  send_and_settle(20, 20);
  for (int e = 0; e < end_count; e++) begin
    reset_in_retrain(e);
    if (test_failed) break;
  end
endtask

string reset_request = "";
int reset_test = 0;
bit reset_finished = 1'b0;

task automatic run_reset(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rst_one_end_a": reset_test = 1;
    "rst_one_end_b": reset_test = 2;
    "rst_link_reset": reset_test = 3;
    "rst_first_cycle": reset_test = 4;
    "rst_one_end_holdoff": reset_test = 5;
    "rst_during_retrain": reset_test = 6;
    default: found = 1'b0;
  endcase
  if (!found) return;
  reset_request = name;
  wait (reset_finished);
endtask

// Start the requested test
initial begin
  wait (reset_test == 1);
  test_reset_one_end(0);
  reset_finished = 1'b1;
end

initial begin
  wait (reset_test == 2);
  test_reset_one_end(1);
  reset_finished = 1'b1;
end

initial begin
  wait (reset_test == 3);
  test_link_reset_one_end();
  reset_finished = 1'b1;
end

initial begin
  wait (reset_test == 4);
  test_first_cycle();
  reset_finished = 1'b1;
end

initial begin
  wait (reset_test == 5);
  test_reset_one_end_holdoff();
  reset_finished = 1'b1;
end

initial begin
  wait (reset_test == 6);
  test_reset_during_retrain();
  reset_finished = 1'b1;
end
