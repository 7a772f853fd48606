// Error-free tests

// Wait until every accepted flit is delivered and acknowledged
task automatic wait_drained(input int timeout);
  int waited = 0;
  while (waited < timeout && !(u_agent_a.to_send == 0 && !tx_valid_a &&
                               u_agent_b.to_send == 0 && !tx_valid_b &&
                               u_sb_ab.pending() == 0 && u_sb_ba.pending() == 0 &&
                               u_ref_a.outstanding() == 0 && u_ref_b.outstanding() == 0)) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= timeout)
    tb_fail($sformatf(
            {
              "not drained after %0d cycles: %0d and %0d undelivered, ",
              "%0d and %0d unacknowledged"
            },
            timeout,
            u_sb_ab.pending(),
            u_sb_ba.pending(),
            u_ref_a.outstanding(),
            u_ref_b.outstanding()
            ));
  else
    $display(
        "[cycle %0d] drained, %0d A to B and %0d B to A delivered",
        cycle,
        u_sb_ab.delivered,
        u_sb_ba.delivered
    );
endtask

task automatic wait_both_sent(input int count);
  while (u_agent_a.sent_count < count || u_agent_b.sent_count < count) @(posedge clk);
endtask

// Send random traffic under agent gaps
task automatic test_bring_up();
  int flits;
  flits = $urandom_range(500, 300);
  tb_reset_both();
  wait_link_active(20_000);
  $display("[cycle %0d] sending %0d flits each way", cycle, flits);
  u_agent_a.start_random(flits, 1'b0);
  u_agent_b.start_random(flits, 1'b0);
  wait_delivered(flits, flits, 200_000);
  wait_drained(20_000);
  if (u_ref_a.type_count[3] + u_ref_b.type_count[3] > 0)
    tb_fail("retry request sent on an error-free link");
endtask

// Measure latency and fill with both agents always offering
task automatic test_full_rate();
  int flits = 3000;
  longint gaps_a;
  longint gaps_b;
  tb_reset_both();
  wait_link_active(20_000);
  u_agent_a.start_random(flits, 1'b1);
  u_agent_b.start_random(flits, 1'b1);

  // Measure fill while both agents are offering
  wait_both_sent(200);
  fill_start();
  gaps_a = u_ref_a.valid_gaps;
  gaps_b = u_ref_b.valid_gaps;
  wait_both_sent(flits - 200);
  fill_stop();
  gaps_a = u_ref_a.valid_gaps - gaps_a;
  gaps_b = u_ref_b.valid_gaps - gaps_b;

  wait_delivered(flits, flits, 100_000);
  wait_drained(20_000);

  // Check the targets
  $display("full_rate: transmit latency %0d and %0d, receive latency %0d and %0d",
           u_ref_a.tx_latency_max, u_ref_b.tx_latency_max, u_ref_a.rx_latency_max,
           u_ref_b.rx_latency_max);
  if (u_ref_a.tx_latency_max > 2 || u_ref_b.tx_latency_max > 2)
    tb_fail($sformatf(
            "transmit latency %0d, target 2", max2(u_ref_a.tx_latency_max, u_ref_b.tx_latency_max)
            ));
  if (u_ref_a.rx_latency_max > 3 || u_ref_b.rx_latency_max > 3)
    tb_fail($sformatf(
            "receive latency %0d, target 3", max2(u_ref_a.rx_latency_max, u_ref_b.rx_latency_max)));
  if (u_ref_a.tx_latency_max < 0 || u_ref_a.rx_latency_max < 0) tb_fail("no latency sample taken");
  fill_check("full_rate", 99.0);
  if (gaps_a + gaps_b > 0)
    tb_fail($sformatf("m_phy_tx_valid low for %0d and %0d cycles while active", gaps_a, gaps_b));
endtask

// Fill the window on a long channel and wrap the acknowledge
task automatic test_window();
  int flits = 1600;
  if (u_chan_ab.delay < 150) begin
    u_chan_ab.delay = 150;
    u_chan_ba.delay = 150;
  end
  $display("window: channel delay %0d cycles", u_chan_ab.delay);
  tb_reset_both();
  wait_link_active(20_000);
  u_agent_a.start_random(flits, 1'b1);
  u_agent_b.start_random(flits, 1'b1);
  wait_delivered(flits, flits, 200_000);
  wait_drained(20_000);

  $display("window: most unacknowledged %0d and %0d, stalled %0d and %0d cycles",
           u_ref_a.outstanding_max, u_ref_b.outstanding_max, u_ref_a.window_stall_cycles,
           u_ref_b.window_stall_cycles);
  $display("window: acknowledge wraps %0d and %0d, %0d and %0d with a full window",
           u_ref_a.ack_wraps, u_ref_b.ack_wraps, u_ref_a.full_window_wraps,
           u_ref_b.full_window_wraps);
  if (u_ref_a.outstanding_max != WINDOW || u_ref_b.outstanding_max != WINDOW)
    tb_fail("window never filled");
  if (u_ref_a.window_stall_cycles == 0 || u_ref_b.window_stall_cycles == 0)
    tb_fail("transmitter never stalled on the window");
  if (u_ref_a.full_window_wraps < 3 || u_ref_b.full_window_wraps < 3)
    tb_fail("fewer than three acknowledge wraps with a full window");
endtask

// Saturate one direction so acknowledges ride on idle flits only
task automatic test_one_way();
  int flits = 1200;
  if (u_chan_ab.delay < 150) begin
    u_chan_ab.delay = 150;
    u_chan_ba.delay = 150;
  end
  tb_reset_both();
  wait_link_active(20_000);
  u_agent_a.start_random(flits, 1'b1);
  wait_delivered(flits, 0, 200_000);
  wait_drained(20_000);
  $display("one_way: most unacknowledged %0d, %0d acknowledge wraps with a full window",
           u_ref_a.outstanding_max, u_ref_a.full_window_wraps);
  if (u_ref_a.outstanding_max != WINDOW) tb_fail("window never filled");
  if (u_ref_a.full_window_wraps < 3)
    tb_fail("fewer than three acknowledge wraps with a full window");
  if (u_ref_b.type_count[1] != 0) tb_fail("protocol flit sent by the quiet end");
endtask

// Leave the link quiet, then resume
task automatic test_idle_link();
  int quiet_cycles = 60_000;
  int idle_a;
  int idle_b;
  longint gaps;
  tb_reset_both();
  wait_link_active(20_000);
  u_agent_a.start_random(100, 1'b0);
  u_agent_b.start_random(100, 1'b0);
  wait_delivered(100, 100, 50_000);
  wait_drained(20_000);

  // Expect idle flits only
  idle_a = u_ref_a.type_count[2];
  idle_b = u_ref_b.type_count[2];
  gaps   = u_ref_a.valid_gaps + u_ref_b.valid_gaps;
  $display("[cycle %0d] quiet for %0d cycles", cycle, quiet_cycles);
  wait_cycles(quiet_cycles);
  idle_a = u_ref_a.type_count[2] - idle_a;
  idle_b = u_ref_b.type_count[2] - idle_b;
  gaps   = u_ref_a.valid_gaps + u_ref_b.valid_gaps - gaps;
  $display("[cycle %0d] %0d and %0d idle flits sent while quiet", cycle, idle_a, idle_b);
  if (!active_a || !active_b) tb_fail("link left the active state while quiet");
  if (gaps > 0) tb_fail($sformatf("m_phy_tx_valid low for %0d cycles on the quiet link", gaps));

  // Expect one idle flit per four beats taken, 15 beats in 16
  if (idle_a < quiet_cycles * 15 / 64 - 2 || idle_b < quiet_cycles * 15 / 64 - 2)
    tb_fail("idle flits do not fill the quiet link");
  check_link_state(1'b0, 2);
  check_link_state(1'b1, 2);

  // Resume traffic
  u_agent_a.start_random(300, 1'b0);
  u_agent_b.start_random(300, 1'b1);
  wait_delivered(400, 400, 100_000);
  wait_drained(20_000);
  if (u_ref_a.type_count[3] + u_ref_b.type_count[3] > 0)
    tb_fail("retry request sent on an error-free link");
endtask

// Offer unmarked beats where a flit must begin
task automatic test_sof_discipline();
  int junk_a;
  int junk_b;
  junk_a = $urandom_range(6, 1);
  junk_b = $urandom_range(6, 1);

  // Offer junk before the first flit after reset
  u_agent_a.offer_unmarked(junk_a);
  u_agent_b.offer_unmarked(junk_b);
  u_agent_a.start_random(50, 1'b0);
  u_agent_b.start_random(50, 1'b1);
  tb_reset_both();
  wait_link_active(20_000);
  wait_delivered(50, 50, 50_000);
  $display("[cycle %0d] first flits delivered after %0d and %0d unmarked beats", cycle, junk_a,
           junk_b);

  // Offer junk between flits
  repeat (5) begin
    int beats;
    beats = $urandom_range(3, 1);
    u_agent_a.offer_unmarked(beats);
    junk_a += beats;
    beats = $urandom_range(3, 1);
    u_agent_b.offer_unmarked(beats);
    junk_b += beats;
    u_agent_a.start_random(20, 1'b0);
    u_agent_b.start_random(20, 1'b1);
    wait_drained(50_000);
  end

  // Cut flits by a reset of both ends
  u_agent_a.start_random(200, 1'b1);
  u_agent_b.start_random(200, 1'b1);
  u_agent_a.wait_sent(u_agent_a.sent_count + 30);
  while (!(tx_valid_a && !tx_sof_a && tx_valid_b && !tx_sof_b)) @(posedge clk);
  $display("[cycle %0d] reset of both ends inside a flit", cycle);
  tb_reset_both();
  wait_link_active(20_000);
  wait_drained(100_000);

  $display("sof_discipline: %0d and %0d unmarked beats offered, %0d and %0d dropped", junk_a,
           junk_b, u_ref_a.unmarked_dropped, u_ref_b.unmarked_dropped);
  if (u_agent_a.unmarked_taken != junk_a || u_agent_b.unmarked_taken != junk_b)
    tb_fail("unmarked beats not all accepted");
endtask

task automatic run_basic(input string name, output bit found);
  found = 1'b1;
  case (name)
    "bring_up": test_bring_up();
    "full_rate": test_full_rate();
    "window": test_window();
    "one_way": test_one_way();
    "idle_link": test_idle_link();
    "sof_discipline": test_sof_discipline();
    default: found = 1'b0;
  endcase
endtask
