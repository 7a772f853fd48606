// Random soak tests

localparam int SOAK_FLITS = 20_000;
localparam int FILL_FLITS = 100_000;
localparam int EVENT_RETRAIN = 0;
localparam int EVENT_DROP = 1;
localparam int EVENT_UPSET = 2;

// What one seed drew
int soak_retrains = 0;
int soak_drops = 0;
int soak_upsets = 0;
int soak_upsets_at[2];
int soak_retrains_at[2];
string soak_stall_names[4] = '{"pattern", "random", "none", "burst"};

int soak_test = 0;
bit soak_finished = 1'b0;

// Pick one entry of a small table of rates
function automatic int soak_pick(int first, int second, int third, int fourth);
  case ($urandom_range(3))
    0: return first;
    1: return second;
    2: return third;
    default: return fourth;
  endcase
endfunction

// Exclude recoveries that overlap a retrain, a link drop or a bring-up
function automatic void soak_note_disturbance();
  damage_cycles.push_back(watch_cycle);
endfunction

task automatic soak_wait_active(input string what);
  int waited = 0;
  while (!(active_a && active_b) && waited < 50_000) begin
    @(posedge clk);
    waited++;
  end
  expect_that(active_a && active_b, $sformatf("link not active again %0d cycles after %s", waited,
                                              what));
endtask

// Corrupt copies of one flit until its receiver retrains once
// Five bad copies are not always enough (see force_retrain), so up to ten are asked for, and the
// rest are cancelled at the request.
task automatic soak_retrain(input int receiver);
  int seq;
  bit ok;
  force_retrain(receiver, 10, "soak", "copies", " until it retrains", seq, ok);
  $display("[cycle %0d] soak: end %s retrains", cycle, end_name(receiver));
  soak_note_disturbance();
  soak_retrains_at[receiver]++;

  // Let the models see the request before waiting for the link to come back
  wait_cycles(2);
  soak_wait_active("a retrain");
  soak_note_disturbance();
endtask

// Drop the link at both ends
task automatic soak_drop();
  int cycles;
  cycles = $urandom_range(400, 20);
  $display("[cycle %0d] soak: link drop for %0d cycles", cycle, cycles);
  soak_note_disturbance();
  u_phy.link_drop(cycles);
  wait_cycles(cycles + 2);
  soak_wait_active("a link drop");
  soak_note_disturbance();
endtask

// Flip one stored bit of a flit whose first copy is damaged, so its replay reads the bit
task automatic soak_upset(input int e);
  int seq;
  int beat;
  int bit_index;
  int waited = 0;
  seq = (e ? int'(u_ref_b.wr_ptr) : int'(u_ref_a.wr_ptr)) + 2;
  seq &= 255;
  beat = $urandom_range(3);
  bit_index = $urandom_range(575);
  if (e) u_chan_ba.corrupt_seq(seq);
  else u_chan_ab.corrupt_seq(seq);

  // Wait for the first copy to leave
  while (8'(seq - (e ? u_ref_b.first_unsent : u_ref_a.first_unsent)) < 8'd128 && waited < 50_000)
  begin
    @(posedge clk);
    waited++;
  end
  expect_that(waited < 50_000, $sformatf("flit %0d of end %s never sent", seq, end_name(e)));
  wait_cycles(12);
  $display("[cycle %0d] soak: flip bit %0d of beat %0d of stored flit %0d at end %s", cycle,
           bit_index, beat, seq, end_name(e));
  flip_stored_bit(e[0], {seq[5:0], 2'(beat)}, bit_index);
  soak_upsets_at[e]++;
endtask

// Spread the drawn events over the traffic, one at a time
task automatic soak_disturb(input int flits);
  int events[$];
  int total;
  for (int i = 0; i < soak_retrains; i++) events.push_back(EVENT_RETRAIN);
  for (int i = 0; i < soak_drops; i++) events.push_back(EVENT_DROP);
  for (int i = 0; i < soak_upsets; i++) events.push_back(EVENT_UPSET);
  events.shuffle();
  total = events.size();
  for (int k = 0; k < total; k++) begin
    int due;
    due = (k + 1) * flits / (total + 1);
    while (u_agent_a.sent_count < due || u_agent_b.sent_count < due) @(posedge clk);
    case (events[k])
      EVENT_RETRAIN: soak_retrain($urandom_range(1));
      EVENT_DROP: soak_drop();
      default: soak_upset($urandom_range(1));
    endcase
  end
endtask

// One seed: draw the channel, the error mix, the PHY and the packer, then run traffic
task automatic test_soak();
  int flits;
  int max_gap;
  bit offer_always;
  bit at_64;
  logic [31:0] value;

  // Draw the set-up
  if (!$test$plusargs("CHANNEL_DELAY")) begin
    u_chan_ab.delay = $urandom_range(100, 2);
    u_chan_ba.delay = $urandom_range(100, 2);
  end
  at_64 = u_chan_ab.delay == 64 && u_chan_ba.delay == 64;
  u_chan_ab.error_ppm = soak_pick(0, 300, 1000, 2000);
  u_chan_ba.error_ppm = soak_pick(0, 300, 1000, 2000);
  u_chan_ab.burst_ppm = soak_pick(0, 0, 100, 300);
  u_chan_ba.burst_ppm = soak_pick(0, 0, 100, 300);
  u_chan_ab.drop_ppm = soak_pick(0, 0, 100, 300);
  u_chan_ba.drop_ppm = soak_pick(0, 0, 100, 300);
  if (u_chan_ab.error_ppm + u_chan_ab.burst_ppm + u_chan_ab.drop_ppm == 0)
    u_chan_ab.error_ppm = 1000;
  if (u_chan_ba.error_ppm + u_chan_ba.burst_ppm + u_chan_ba.drop_ppm == 0)
    u_chan_ba.error_ppm = 1000;
  soak_retrains = $urandom_range(2);
  soak_drops = $urandom_range(2);
  soak_upsets = $urandom_range(4);

  // Draw every retrain answer delay from 0 up to retrain_cycles
  u_phy.random_answers();

  // Keep burst stalls off the 64-cycle seeds, whose recovery is held to the target
  if (!$test$plusargs("PHY_STALL")) u_phy.stall_mode = $urandom_range(at_64 ? 2 : 3);
  offer_always = $urandom_range(2) == 0;
  max_gap = offer_always ? 0 : $urandom_range(16, 1);
  u_agent_a.max_gap = max_gap;
  u_agent_b.max_gap = max_gap;
  flits = SOAK_FLITS + 1000 * $urandom_range(4);
  for (int e = 0; e < 2; e++) begin
    soak_upsets_at[e]  = 0;
    soak_retrains_at[e] = 0;
  end

  $display("soak: channel delay %0d A to B, %0d B to A", u_chan_ab.delay, u_chan_ba.delay);
  $display("soak: A to B flit errors %0d ppm, bursts %0d ppm, drops %0d ppm", u_chan_ab.error_ppm,
           u_chan_ab.burst_ppm, u_chan_ab.drop_ppm);
  $display("soak: B to A flit errors %0d ppm, bursts %0d ppm, drops %0d ppm", u_chan_ba.error_ppm,
           u_chan_ba.burst_ppm, u_chan_ba.drop_ppm);
  $display("soak: %0d forced retrains, %0d link drops, %0d stored bit upsets", soak_retrains,
           soak_drops, soak_upsets);
  $display("soak: retrain answers 0 to %0d cycles after the request rises", u_phy.retrain_cycles);
  $display("soak: PHY stall %s, packer %s, %0d flits each way",
           soak_stall_names[u_phy.stall_mode], offer_always ? "always offering" : $sformatf(
           "gaps up to %0d cycles", max_gap), flits);

  // Run traffic with the events alongside
  error_bring_up();
  soak_note_disturbance();
  u_agent_a.start_random(flits, offer_always);
  u_agent_b.start_random(flits, offer_always);
  soak_disturb(flits);
  while (u_agent_a.to_send > 0 || u_agent_b.to_send > 0) begin
    wait_cycles(100);
    if (cycle % 20_000 < 100)
      $display("[cycle %0d] sent %0d and %0d", cycle, u_agent_a.sent_count, u_agent_b.sent_count);
  end
  u_chan_ab.quiet = 1'b1;
  u_chan_ba.quiet = 1'b1;
  wait_quiet_delivery(100_000);

  // Check delivery, counters and recovery
  $display("soak: delivered %0d A to B and %0d B to A, %0d and %0d damaged flits",
           u_sb_ab.delivered, u_sb_ba.delivered, u_chan_ab.corrupted + u_chan_ab.dropped,
           u_chan_ba.corrupted + u_chan_ba.dropped);
  expect_that(u_sb_ab.delivered == flits && u_sb_ba.delivered == flits, $sformatf(
              "delivered %0d and %0d of %0d", u_sb_ab.delivered, u_sb_ba.delivered, flits));
  for (int e = 0; e < 2; e++) begin
    reg_read(e, ADDR_CNT_ECC_CORR, value);
    $display("soak: end %s corrected %0d words for %0d upsets", end_name(e), value,
             soak_upsets_at[e]);
    expect_that(soak_upsets_at[e] == 0 || value > 0, $sformatf(
                "end %s corrected no word after %0d upsets", end_name(e), soak_upsets_at[e]));
    reg_expect(e, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFF, 0, "no uncorrectable word");
    reg_read(e, ADDR_CNT_RETRAIN, value);
    $display("soak: end %s retrained %0d times, %0d forced, %0d answered in the first cycle",
             end_name(e), value, soak_retrains_at[e], u_phy.first_answers[e]);
    expect_that(value >= soak_retrains_at[e], $sformatf(
                "end %s counted %0d retrains for %0d forced", end_name(e), value,
                soak_retrains_at[e]));
  end
  $display("soak: retry recovery max %0d cycles over %0d single errors, %0d over all %0d",
           recovery_clean_max, recovery_clean_samples, recovery_max, recovery_samples);
  single_recovery_max   = recovery_clean_samples > 0 ? recovery_clean_max : -1;
  single_recovery_count = recovery_clean_samples;
  if (!at_64)
    $display("soak: two channel delays plus 40 is %0d cycles here, checked only at 64 each way",
             u_chan_ab.delay + u_chan_ba.delay + 40);
  if (at_64)
    expect_that(recovery_clean_max <= RECOVERY_TARGET, $sformatf(
                "retry recovery %0d cycles over %0d", recovery_clean_max, RECOVERY_TARGET));
  expect_healthy("soak");
endtask

// Quiet stretch stress: fault bursts of every channel kind, each followed by a long quiet stretch
int quiet_timeouts[6] = '{1, 2, 4, 8, 16, 512};

// Draw one direction's delay, short or long
function automatic int quiet_draw_delay();
  return $urandom_range(1) ? $urandom_range(16, 2) : $urandom_range(200, 64);
endfunction

// Set one channel's random damage rates
function automatic void quiet_rates(bit b_to_a, int error_ppm, int burst_ppm, int drop_ppm);
  if (b_to_a) u_chan_ba.set_rates(error_ppm, burst_ppm, drop_ppm);
  else u_chan_ab.set_rates(error_ppm, burst_ppm, drop_ppm);
endfunction

// Ask one channel for directed damage of a drawn kind
task automatic quiet_directed(input bit b_to_a);
  int seq;
  int type_code;
  int kind;
  int reserved;
  seq = (b_to_a ? int'(u_ref_b.wr_ptr) : int'(u_ref_a.wr_ptr)) + $urandom_range(3);
  type_code = $urandom_range(4, 1);
  kind = $urandom_range(4);
  case (kind)
    0: if (b_to_a) u_chan_ba.corrupt_next(type_code, $urandom_range(3, 1));
       else u_chan_ab.corrupt_next(type_code, $urandom_range(3, 1));
    1: if (b_to_a) u_chan_ba.drop_next(type_code, $urandom_range(3, 1));
       else u_chan_ab.drop_next(type_code, $urandom_range(3, 1));
    2: if (b_to_a) u_chan_ba.cut_seq(seq, $urandom_range(3));
       else u_chan_ab.cut_seq(seq, $urandom_range(3));
    3: begin
      reserved = $urandom_range(1) ? 0 : $urandom_range(15, 6);
      if (b_to_a) u_chan_ba.retype_next(type_code, reserved, 1);
      else u_chan_ab.retype_next(type_code, reserved, 1);
    end
    default: if (b_to_a) u_chan_ba.corrupt_seq_copies(seq, $urandom_range(3, 1));
             else u_chan_ab.corrupt_seq_copies(seq, $urandom_range(3, 1));
  endcase
endtask

// Withdraw every damage request of one channel
task automatic quiet_cancel(input bit b_to_a);
  if (b_to_a) u_chan_ba.cancel_damage();
  else u_chan_ab.cancel_damage();
endtask

// Tell whether an end is fatal. The synthesized netlist keeps no state names,
// so its build takes the fatal errors that the reference models saw at the ports.
function automatic bit end_fatal(int e);
`ifdef TLR_NETLIST
  return e ? u_ref_b.fatal_seen : u_ref_a.fatal_seen;
`else
  return (e ? u_b.link_state : u_a.link_state) == STATE_FATAL;
`endif
endfunction

function automatic bit quiet_fatal();
  return end_fatal(0) || end_fatal(1);
endfunction

// Check the fatal logs and link reset every fatal end
// A peer that the link reset sends fatal (peer reset) is link reset too, and its log is not
// checked.
int quiet_recoveries = 0;

task automatic quiet_recover();
  logic [31:0] value;
  for (int e = 0; e < 2; e++) quiet_cancel(e[0]);
  u_chan_ab.quiet = 1'b1;
  u_chan_ba.quiet = 1'b1;
  wait_cycles(500);
  for (int e = 0; e < 2; e++) begin
    if (!end_fatal(e)) continue;
    reg_read(e, ADDR_FATAL_LOG, value);
    $display("[cycle %0d] quiet soak: end %s FATAL_LOG %08h", cycle, end_name(e), value);
    expect_fatal_log(e, value);
  end
  quiet_recoveries++;
  recover_fatal_ends("quiet soak");

  // Clear the logs, including that of a peer which the link reset made fatal
  for (int e = 0; e < 2; e++) reg_write(e, ADDR_FATAL_LOG, 1);
endtask

task automatic test_quiet_soak();
  int timeout;
  int rounds;
  int burst_cycles;
  int quiet_cycles;
  int flits;
  bit recover;
  logic [31:0] value;

  // Draw the set-up
  if (!$value$plusargs("QUIET_RETRY_TIMEOUT=%d", timeout))
    timeout = quiet_timeouts[$urandom_range(5)];
  if (!$value$plusargs("QUIET_ROUNDS=%d", rounds)) rounds = 40;
  recover = $test$plusargs("QUIET_RECOVER");
  if (!$test$plusargs("CHANNEL_DELAY")) begin
    u_chan_ab.delay = quiet_draw_delay();
    u_chan_ba.delay = quiet_draw_delay();
  end
  u_phy.random_answers();
  if (!$test$plusargs("PHY_STALL")) u_phy.stall_mode = $urandom_range(3);
  $display("quiet soak: channel delay %0d A to B, %0d B to A, retry timeout %0d, PHY stall %s",
           u_chan_ab.delay, u_chan_ba.delay, timeout, soak_stall_names[u_phy.stall_mode]);

  error_bring_up();
  set_retry_timeout(timeout);
  flits = 0;

  // Alternate fault bursts and quiet stretches
  for (int round = 0; round < rounds && !(quiet_fatal() && !recover); round++) begin
    int offered;
    burst_cycles = $urandom_range(400, 8);
    quiet_cycles = $urandom_range(6000, 1500);
    offered = $urandom_range(3) == 0 ? 0 : $urandom_range(400, 20);
    u_agent_a.max_gap = $urandom_range(8);
    u_agent_b.max_gap = $urandom_range(8);
    if (quiet_fatal()) quiet_recover();
    if (offered > 0) begin
      u_agent_a.start_random(offered, $urandom_range(1));
      u_agent_b.start_random(offered, $urandom_range(1));
      flits += offered;
    end
    $display("[cycle %0d] quiet soak: round %0d, burst %0d cycles, quiet %0d cycles, %0d flits",
             cycle, round, burst_cycles, quiet_cycles, offered);

    // Damage in both directions
    u_chan_ab.quiet = 1'b0;
    u_chan_ba.quiet = 1'b0;
    for (int e = 0; e < 2; e++)
      quiet_rates(e[0], soak_pick(0, 2000, 20000, 100000), soak_pick(0, 0, 2000, 20000),
                  soak_pick(0, 0, 2000, 20000));
    for (int k = 0; k < burst_cycles && !quiet_fatal(); k += 8) begin
      if ($urandom_range(15) == 0) quiet_directed($urandom_range(1));
      wait_cycles(8);
    end
    if (!quiet_fatal() && $urandom_range(5) == 0) soak_drop();

    // Quiet stretch
    for (int e = 0; e < 2; e++) quiet_cancel(e[0]);
    u_chan_ab.quiet = 1'b1;
    u_chan_ba.quiet = 1'b1;
    for (int k = 0; k < quiet_cycles && !quiet_fatal(); k += 100) wait_cycles(100);
  end

  // Check delivery unless an end went fatal
  if (recover && quiet_fatal()) quiet_recover();
  if (quiet_fatal()) begin
    for (int e = 0; e < 2; e++) begin
      reg_read(e, ADDR_FATAL_LOG, value);
      $display("quiet soak: end %s FATAL_LOG %08h", end_name(e), value);
    end
    tb_fail("quiet soak: an end went fatal");
    return;
  end
  wait_quiet_delivery(100_000);
  $display("quiet soak: delivered %0d A to B and %0d B to A of %0d, %0d fatal errors recovered",
           u_sb_ab.delivered, u_sb_ba.delivered, flits, quiet_recoveries);
  if (quiet_recoveries == 0) begin
    expect_that(u_sb_ab.delivered == flits && u_sb_ba.delivered == flits, $sformatf(
                "delivered %0d and %0d of %0d", u_sb_ab.delivered, u_sb_ba.delivered, flits));
    expect_healthy("quiet soak");
  end
endtask

task automatic run_soak(input string name, output bit found);
  found = 1'b1;
  case (name)
    "soak": soak_test = 1;
    "soak_fill": soak_test = 2;
    "quiet_soak": soak_test = 3;
    default: found = 1'b0;
  endcase
  if (!found) return;
  wait (soak_finished);
endtask

// Start the requested test in its own process
initial begin
  wait (soak_test == 1);
  test_soak();
  soak_finished = 1'b1;
end

initial begin
  wait (soak_test == 2);
  test_random("soak_fill", FILL_FLITS, 1'b1);
  soak_finished = 1'b1;
end

initial begin
  wait (soak_test == 3);
  test_quiet_soak();
  soak_finished = 1'b1;
end

// Flit trace between +TRACE_FROM and +TRACE_TO, for reducing a failing seed
longint trace_from = -1;
longint trace_to = -1;
int trace_beat[2][3];
bit [2047:0] trace_flit[2][3];
bit trace_link[2];
string trace_sides[3] = '{"sends", "receives", "delivers"};

initial begin
  void'($value$plusargs("TRACE_FROM=%d", trace_from));
  void'($value$plusargs("TRACE_TO=%d", trace_to));
  for (int e = 0; e < 2; e++) for (int side = 0; side < 3; side++) trace_beat[e][side] = -1;
end

// Print a flit once its last beat is seen
function automatic void trace_take(int e, int side, bit valid, bit sof, logic [511:0] data);
  bit [2047:0] flit;
  string notes;
  if (!valid) return;
  if (sof) trace_beat[e][side] = 0;
  else if (trace_beat[e][side] < 0) return;
  trace_flit[e][side][512*trace_beat[e][side]+:512] = data;
  if (trace_beat[e][side] < 3) begin
    trace_beat[e][side]++;
    return;
  end
  trace_beat[e][side] = -1;
  flit = trace_flit[e][side];
  notes = "";
  if (!flit[20]) notes = {notes, ", no ack"};
  if (flit[3:0] == FLIT_INIT)
    notes = {notes, $sformatf(", fresh %0d phase %0d", flit[21], flit[22])};
  if (tlr_crc32(flit, 252) != flit[2047-:32]) notes = {notes, ", bad CRC"};
  $display("[cycle %0d] trace: %s %s type %0d seq %0d ack %0d%s", cycle, end_name(e),
           trace_sides[side], flit[3:0], flit[11:4], flit[19:12], notes);
endfunction

always @(negedge clk) begin
  if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_to) begin
    trace_take(0, 0, u_a.m_phy_tx_valid && u_a.m_phy_tx_ready, u_a.m_phy_tx_sof,
               u_a.m_phy_tx_data);
    trace_take(1, 0, u_b.m_phy_tx_valid && u_b.m_phy_tx_ready, u_b.m_phy_tx_sof,
               u_b.m_phy_tx_data);
    trace_take(0, 1, u_a.s_phy_rx_valid, u_a.s_phy_rx_sof, u_a.s_phy_rx_data);
    trace_take(1, 1, u_b.s_phy_rx_valid, u_b.s_phy_rx_sof, u_b.s_phy_rx_data);
    trace_take(0, 2, u_a.m_rx_valid, u_a.m_rx_sof, u_a.m_rx_data);
    trace_take(1, 2, u_b.m_rx_valid, u_b.m_rx_sof, u_b.m_rx_data);
    if (trace_link[0] != (link_up_a && !retrain_req_a) || trace_link[1] != (link_up_b &&
                                                                            !retrain_req_b))
      $display("[cycle %0d] trace: link up %0d and %0d, retrain request %0d and %0d", cycle,
               link_up_a, link_up_b, retrain_req_a, retrain_req_b);
    trace_link[0] = link_up_a && !retrain_req_a;
    trace_link[1] = link_up_b && !retrain_req_b;
  end
end
