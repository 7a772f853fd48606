// Replay buffer unit testbench

module tb_rbuf;

  parameter SEQ_W = 8;
  parameter WINDOW = 64;

  localparam SEQ_MOD = 1 << SEQ_W;
  localparam BEAT_W = 512;
  localparam WORD_W = 576;

  // Clock
  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Replay buffer ports
  logic              rst_n;
  logic              link_reset;
  logic              halt;
  logic              wr_en;
  logic              wr_first;
  logic [       1:0] wr_beat;
  logic [BEAT_W-1:0] wr_data;
  logic [ SEQ_W-1:0] wr_ptr;
  logic [ SEQ_W-1:0] ack_ptr;
  logic              window_full;
  logic              ack_valid;
  logic [ SEQ_W-1:0] ack_seq;
  logic              ack_error;
  logic              rewind;
  logic [ SEQ_W-1:0] rewind_seq;
  logic              replay_active;
  logic              replay_valid;
  logic [BEAT_W-1:0] replay_data;
  logic              replay_sof;
  logic              replay_poison;
  logic              replay_pop;
  logic              inject_ecc_single;
  logic              inject_ecc_double;
  logic              ecc_injected;
  logic              ecc_corrected;
  logic              ecc_uncorrectable;
  logic [ SEQ_W-1:0] ecc_seq;

  tlr_rbuf #(
      .SEQ_W (SEQ_W),
      .WINDOW(WINDOW)
  ) u_rbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset       (link_reset),
      .halt             (halt),
      .wr_en            (wr_en),
      .wr_first         (wr_first),
      .wr_beat          (wr_beat),
      .wr_data          (wr_data),
      .wr_ptr           (wr_ptr),
      .ack_ptr          (ack_ptr),
      .window_full      (window_full),
      .ack_valid        (ack_valid),
      .ack_seq          (ack_seq),
      .ack_error        (ack_error),
      .rewind           (rewind),
      .rewind_seq       (rewind_seq),
      .replay_active    (replay_active),
      .replay_valid     (replay_valid),
      .replay_data      (replay_data),
      .replay_sof       (replay_sof),
      .replay_poison    (replay_poison),
      .replay_pop       (replay_pop),
      .inject_ecc_single(inject_ecc_single),
      .inject_ecc_double(inject_ecc_double),
      .ecc_injected     (ecc_injected),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_seq          (ecc_seq)
  );

  // Standalone SEC-DED pair
  logic [63:0] enc_data;
  logic [ 7:0] enc_check;
  logic [71:0] dec_codeword;
  logic [63:0] dec_data;
  logic        dec_single;
  logic        dec_double;

  tlr_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  tlr_secded_dec u_dec (
      .codeword(dec_codeword),
      .data_out(dec_data),
      .single  (dec_single),
      .double  (dec_double)
  );

  // Activity counts of the running test
  int count_beats;
  int count_rewinds;
  int count_events;
  int count_poisoned;
  int count_ack_errors;
  int count_link_resets;

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;
  int test_errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("  error at %0t: %s", $time, message);
  endtask

  task automatic start_test(input string name);
    $display("running %s", name);
    test_errors = errors;
    count_beats = 0;
    count_rewinds = 0;
    count_events = 0;
    count_poisoned = 0;
    count_ack_errors = 0;
    count_link_resets = 0;
  endtask

  task automatic end_test(input string name);
    if (count_beats != 0 || count_rewinds != 0)
      $display(
          "  %0d rewinds, %0d beats replayed, %0d poisoned, %0d ECC events, %0d ack errors, %0d link resets",
          count_rewinds,
          count_beats,
          count_poisoned,
          count_events,
          count_ack_errors,
          count_link_resets
      );
    if (errors == test_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - test_errors);
    end
  endtask

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int i = 0; i < BEAT_W / 32; i++) beat[32*i+:32] = $urandom;
    return beat;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // Reference model state
  logic [BEAT_W-1:0] model_data[SEQ_MOD][4];
  logic [WORD_W-1:0] model_flips[256];
  int model_wr;
  int model_ack;
  int write_left;
  int write_seq;
  bit expect_ack_error;
  bit expect_injected;
  bit hold_active;

  // Expected replay beats and ECC events, in read order
  typedef struct {
    logic [BEAT_W-1:0] data;
    bit sof;
    bit poison;
    int seq;
  } beat_t;

  typedef struct {
    bit corrected;
    bit uncorrectable;
    int seq;
  } event_t;

  beat_t expected_beats[$];
  event_t expected_events[$];

  // Knobs of the random traffic, in percent per cycle
  int new_rate;
  int beat_rate;
  int ack_rate;
  int bad_ack_rate;
  int rewind_rate;
  int pop_rate;
  int halt_rate;
  int link_reset_rate;
  int inject_rate;
  int flip_rate;
  int flip_double_rate;

  // Full-rate monitor
  bit check_bubbles;
  int bubbles;

  function automatic int outstanding();
    return (model_wr - model_ack + SEQ_MOD) % SEQ_MOD;
  endfunction

  function automatic int word_address(input int seq, input int beat);
    return ((seq % WINDOW) << 2) | beat;
  endfunction

  function automatic int lane_flips(input logic [WORD_W-1:0] mask, input int lane);
    return $countones(mask[64*lane+:64]) + $countones(mask[512+8*lane+:8]);
  endfunction

  // Upsets through the SRAM models
  task automatic flip_stored_bit(input int address, input int bit_index);
    if (bit_index < 256) u_rbuf.u_sram.u_data_lo.flip_bit(address, bit_index);
    else if (bit_index < 512) u_rbuf.u_sram.u_data_hi.flip_bit(address, bit_index - 256);
    else if (bit_index < 544) u_rbuf.u_sram.u_check_lo.flip_bit(address, bit_index - 512);
    else u_rbuf.u_sram.u_check_hi.flip_bit(address, bit_index - 544);
    model_flips[address][bit_index] = ~model_flips[address][bit_index];
  endtask

  function automatic int lane_bit(input int lane, input int position);
    return (position < 64) ? 64 * lane + position : 512 + 8 * lane + position - 64;
  endfunction

  // Build the expected replay from a rewind
  task automatic plan_replay(input int start);
    expected_beats.delete();
    expected_events.delete();
    hold_active = 1'b0;
    for (int seq = start; seq != model_wr; seq = (seq + 1) % SEQ_MOD) begin
      bit flit_poisoned = 1'b0;
      for (int beat = 0; beat < 4; beat++) begin
        logic [WORD_W-1:0] mask = model_flips[word_address(seq, beat)];
        bit corrected = 1'b0;
        bit uncorrectable = 1'b0;
        beat_t entry;
        for (int lane = 0; lane < 8; lane++) begin
          if (lane_flips(mask, lane) == 1) corrected = 1'b1;
          if (lane_flips(mask, lane) >= 2) uncorrectable = 1'b1;
        end
        entry.data = uncorrectable ? '0 : model_data[seq][beat];
        entry.sof = beat == 0;
        entry.poison = uncorrectable;
        entry.seq = seq;
        expected_beats.push_back(entry);
        if (corrected || uncorrectable) expected_events.push_back('{corrected, uncorrectable, seq});
        if (uncorrectable) flit_poisoned = 1'b1;
      end
      if (flit_poisoned) begin
        if ((seq + 1) % SEQ_MOD != model_wr) hold_active = 1'b1;
        break;
      end
    end
  endtask

  task automatic model_link_reset();
    model_wr   = 0;
    model_ack  = 0;
    write_left = 0;
    expected_beats.delete();
    expected_events.delete();
    hold_active = 1'b0;
    expect_ack_error = 1'b0;
  endtask

  // Compare registered outputs with the model
  task automatic check_outputs();
    if (wr_ptr != model_wr[SEQ_W-1:0])
      fail($sformatf("wr_ptr %0d, expected %0d", wr_ptr, model_wr));
    if (ack_ptr != model_ack[SEQ_W-1:0])
      fail($sformatf("ack_ptr %0d, expected %0d", ack_ptr, model_ack));
    if (window_full != (outstanding() == WINDOW))
      fail($sformatf("window_full %0d at outstanding %0d", window_full, outstanding()));
    if (ack_error != expect_ack_error) fail($sformatf("ack_error %0d", ack_error));
    if (ack_error) count_ack_errors++;
    if (replay_active != (expected_beats.size() != 0 || hold_active))
      fail($sformatf("replay_active %0d with %0d beats due", replay_active, expected_beats.size()));
    if (replay_valid && expected_beats.size() == 0) fail("replay beat beyond the expected replay");
    if (check_bubbles && !replay_valid && expected_beats.size() != 0) bubbles++;

    if (ecc_corrected || ecc_uncorrectable) begin
      if (expected_events.size() == 0) begin
        fail($sformatf("unexpected ECC event for flit %0d", ecc_seq));
      end else begin
        event_t next = expected_events.pop_front();
        count_events++;
        if (ecc_corrected != next.corrected || ecc_uncorrectable != next.uncorrectable ||
            ecc_seq != next.seq[SEQ_W-1:0])
          fail($sformatf(
               "ECC event %0d%0d flit %0d, expected %0d%0d flit %0d",
               ecc_corrected,
               ecc_uncorrectable,
               ecc_seq,
               next.corrected,
               next.uncorrectable,
               next.seq
               ));
      end
    end
  endtask

  // Cycle phases
  task automatic begin_cycle();
    @(negedge clk);
    check_outputs();
    // Clear an injection request once it has been used, as the register block does
    if (expect_injected) begin
      inject_ecc_single = 1'b0;
      inject_ecc_double = 1'b0;
    end
    link_reset = 1'b0;
    wr_en = 1'b0;
    wr_first = 1'b0;
    wr_beat = 2'd0;
    ack_valid = 1'b0;
    rewind = 1'b0;
    replay_pop = 1'b0;
    expect_ack_error = 1'b0;
    expect_injected = 1'b0;
  endtask

  task automatic end_cycle();
    #1;
    if (ecc_injected != expect_injected) fail($sformatf("ecc_injected %0d", ecc_injected));
  endtask

  // Actions within a cycle, each also applied to the model
  task automatic do_link_reset();
    link_reset = 1'b1;
    count_link_resets++;
    model_link_reset();
  endtask

  task automatic do_write_beat();
    int beat = (write_left == 0) ? 0 : 4 - write_left;
    logic [BEAT_W-1:0] data = random_beat();
    if (beat == 0) begin
      write_seq  = model_wr;
      model_wr   = (model_wr + 1) % SEQ_MOD;
      write_left = 4;
    end
    data[3:0] = 4'h1;
    data[11:4] = 8'(write_seq);
    data[20:12] = '0;
    wr_en = 1'b1;
    wr_first = beat == 0;
    wr_beat = 2'(beat);
    wr_data = data;
    model_data[write_seq][beat] = data;
    model_flips[word_address(write_seq, beat)] = '0;
    if (beat == 0 && (inject_ecc_single || inject_ecc_double)) begin
      expect_injected = 1'b1;
      model_flips[word_address(write_seq, 0)][0] = 1'b1;
      if (inject_ecc_double) model_flips[word_address(write_seq, 0)][1] = 1'b1;
    end
    write_left--;
  endtask

  task automatic do_ack(input int distance);
    int value = (model_ack - 1 + distance + SEQ_MOD) % SEQ_MOD;
    ack_valid = 1'b1;
    ack_seq   = SEQ_W'(value);
    if (distance <= outstanding()) model_ack = (value + 1) % SEQ_MOD;
    else expect_ack_error = 1'b1;
  endtask

  task automatic do_rewind(input int start);
    rewind = 1'b1;
    rewind_seq = SEQ_W'(start);
    count_rewinds++;
    plan_replay(start);
  endtask

  task automatic do_pop();
    beat_t next;
    replay_pop = 1'b1;
    if (expected_beats.size() == 0) return;
    next = expected_beats.pop_front();
    count_beats++;
    if (next.poison) count_poisoned++;
    if (replay_data !== next.data || replay_sof !== next.sof || replay_poison !== next.poison)
      fail($sformatf(
           "replay beat of flit %0d: sof %0d poison %0d data %s, expected sof %0d poison %0d",
           next.seq,
           replay_sof,
           replay_poison,
           (replay_data === next.data) ? "ok" : "wrong",
           next.sof,
           next.poison
           ));
    if (expected_beats.size() == 0 && expected_events.size() != 0)
      fail($sformatf("%0d ECC events missing at the end of the replay", expected_events.size()));
  endtask

  // Upset a stored word of a complete flit while no replay runs
  task automatic random_flip(input bit make_double);
    int flits = outstanding() - ((write_left != 0) ? 1 : 0);
    int seq;
    int address;
    int lane;
    int first;
    int second;
    if (flits <= 0) return;
    seq = (model_ack + $urandom_range(flits - 1)) % SEQ_MOD;
    address = word_address(seq, $urandom_range(3));
    if (model_flips[address] != '0) return;
    lane  = $urandom_range(7);
    first = $urandom_range(71);
    flip_stored_bit(address, lane_bit(lane, first));
    if (make_double) begin
      do second = $urandom_range(71); while (second == first);
      flip_stored_bit(address, lane_bit(lane, second));
    end
  endtask

  // One cycle of random traffic
  task automatic random_cycle();
    bit start_allowed;
    begin_cycle();

    if ($urandom_range(999) < link_reset_rate) begin
      do_link_reset();
      end_cycle();
      return;
    end

    if ($urandom_range(99) < halt_rate) halt = ~halt;

    // Acknowledge against the flits assigned before this cycle
    if ($urandom_range(99) < ack_rate) begin
      if ($urandom_range(99) < bad_ack_rate && outstanding() < SEQ_MOD - 1)
        do_ack($urandom_range(SEQ_MOD - 1, outstanding() + 1));
      else do_ack($urandom_range(outstanding()));
    end

    // Write the next beat, or start a flit when the transmitter could
    start_allowed = !replay_active && !window_full && !halt;
    if (write_left != 0) begin
      if ($urandom_range(99) < beat_rate) do_write_beat();
    end else if (start_allowed && $urandom_range(99) < new_rate) begin
      if ($urandom_range(99) < inject_rate) begin
        if ($urandom_range(99) < flip_double_rate) inject_ecc_double = 1'b1;
        else inject_ecc_single = 1'b1;
      end
      do_write_beat();
    end

    // Pop ahead of a rewind, which flushes what is left
    if (replay_valid && $urandom_range(99) < pop_rate) do_pop();

    // Rewind only at a flit boundary
    if (write_left == 0 && !wr_first && $urandom_range(999) < rewind_rate)
      do_rewind((model_ack + $urandom_range(outstanding())) % SEQ_MOD);

    if (!replay_active && !rewind && !wr_en && write_left == 0 && $urandom_range(999) < flip_rate)
      random_flip($urandom_range(99) < flip_double_rate);

    end_cycle();
  endtask

  task automatic set_knobs(input int new_pct, input int beat_pct, input int ack_pct,
                           input int rewind_permille, input int pop_pct);
    new_rate = new_pct;
    beat_rate = beat_pct;
    ack_rate = ack_pct;
    rewind_rate = rewind_permille;
    pop_rate = pop_pct;
    bad_ack_rate = 0;
    halt_rate = 0;
    link_reset_rate = 0;
    inject_rate = 0;
    flip_rate = 0;
    flip_double_rate = 0;
  endtask

  // Finish any partial flit and replay, then leave the unit idle
  task automatic drain();
    int cycles = 0;
    halt = 1'b0;
    while ((write_left != 0 || replay_active || replay_valid) && cycles < 4000) begin
      begin_cycle();
      if (write_left != 0) do_write_beat();
      else if (hold_active && expected_beats.size() == 0) do_link_reset();
      if (replay_valid) do_pop();
      end_cycle();
      cycles++;
    end
    if (cycles >= 4000) fail("unit did not drain");
  endtask

  task automatic reset_unit();
    begin_cycle();
    do_link_reset();
    end_cycle();
  endtask

  // SEC-DED tests
  task automatic test_secded();
    logic [63:0] data;
    logic [71:0] codeword;
    start_test("secded_single");
    for (int word = 0; word < 200; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : random_word();
      enc_data = data;
      #1;
      codeword = {enc_check, data};
      dec_codeword = codeword;
      #1;
      if (dec_data != data || dec_single || dec_double) fail("clean word not passed through");
      for (int position = 0; position < 72; position++) begin
        dec_codeword = codeword ^ (72'd1 << position);
        #1;
        if (dec_data != data || !dec_single || dec_double)
          fail($sformatf("single error at bit %0d not corrected", position));
      end
    end
    end_test("secded_single");

    start_test("secded_double");
    for (int word = 0; word < 200; word++) begin
      data = random_word();
      enc_data = data;
      #1;
      codeword = {enc_check, data};
      for (int sample = 0; sample < 100; sample ++) begin
        int first = $urandom_range(71);
        int second;
        do second = $urandom_range(71); while (second == first);
        dec_codeword = codeword ^ (72'd1 << first) ^ (72'd1 << second);
        #1;
        if (!dec_double || dec_single)
          fail($sformatf("double error at bits %0d and %0d not detected", first, second));
      end
    end
    end_test("secded_double");
  endtask

  // Rewind at a flit boundary, then replay at one beat per cycle
  task automatic test_full_rate(input int stall_period);
    int flits = (WINDOW < 6) ? WINDOW : 6;
    int late = 0;
    string name = (stall_period == 0) ? "rbuf_full_rate" : "rbuf_full_rate_stalls";
    start_test(name);
    reset_unit();
    for (int round = 0; round < 4; round++) begin
      drain();
      for (int flit = 0; flit < flits; flit++) begin
        while (window_full) begin
          begin_cycle();
          do_ack(outstanding());
          end_cycle();
        end
        for (int beat = 0; beat < 4; beat++) begin
          begin_cycle();
          do_write_beat();
          if (flit == flits - 1 && beat == 3)
            do_rewind((model_wr - flits + round + SEQ_MOD) % SEQ_MOD);
          end_cycle();
        end
      end
      // The retry acknowledge occupies three more cycles before the next boundary
      for (int slot = 0; slot < 3; slot++) begin
        begin_cycle();
        end_cycle();
      end
      begin_cycle();
      if (!replay_valid || !replay_sof) late++;
      bubbles = 0;
      check_bubbles = 1'b1;
      for (int cycle = 1; expected_beats.size() != 0 && cycle < 400; cycle++) begin
        if (replay_valid && (stall_period == 0 || cycle % stall_period != 0)) do_pop();
        end_cycle();
        begin_cycle();
      end
      check_bubbles = 1'b0;
      end_cycle();
      if (late != 0) fail("first replayed beat not ready at the next flit boundary");
      if (bubbles != 0) fail($sformatf("%0d bubbles in the replay", bubbles));
    end
    drain();
    end_test(name);
  endtask

  task automatic run_random(input string name, input int cycles);
    start_test(name);
    for (int cycle = 0; cycle < cycles; cycle++) random_cycle();
    drain();
    end_test(name);
  endtask

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    process::self().srandom(seed);
    $display("tb_rbuf SEQ_W=%0d WINDOW=%0d seed %0d", SEQ_W, WINDOW, seed);

    rst_n = 1'b0;
    link_reset = 1'b0;
    halt = 1'b0;
    wr_en = 1'b0;
    wr_first = 1'b0;
    wr_beat = 2'd0;
    wr_data = '0;
    ack_valid = 1'b0;
    ack_seq = '0;
    rewind = 1'b0;
    rewind_seq = '0;
    replay_pop = 1'b0;
    inject_ecc_single = 1'b0;
    inject_ecc_double = 1'b0;
    check_bubbles = 1'b0;
    for (int address = 0; address < 256; address++) model_flips[address] = '0;
    model_link_reset();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    test_secded();

    test_full_rate(0);
    test_full_rate(16);

    reset_unit();
    set_knobs(40, 80, 3, 6, 70);
    run_random("rbuf_random", cycles);

    set_knobs(60, 90, 5, 15, 50);
    halt_rate = 1;
    link_reset_rate = 1;
    run_random("rbuf_halt_link_reset", cycles / 2);

    reset_unit();
    set_knobs(40, 80, 8, 8, 70);
    bad_ack_rate = 5;
    run_random("rbuf_ack_range", cycles / 2);
    bad_ack_rate = 0;

    reset_unit();
    set_knobs(40, 80, 8, 10, 70);
    inject_rate = 20;
    flip_rate   = 30;
    run_random("rbuf_ecc_single", cycles);

    reset_unit();
    set_knobs(40, 80, 8, 10, 70);
    inject_rate = 10;
    flip_rate = 20;
    flip_double_rate = 40;
    link_reset_rate = 2;
    run_random("rbuf_ecc_double", cycles);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
