// One-way link channel

module tlr_tb_channel #(
    parameter string NAME = "channel",
    parameter int MAX_DELAY = 1024
) (
    input wire clk,
    input wire flush,

    // Beats taken by the PHY
    input wire [511:0] in_data,
    input wire         in_sof,
    input wire         in_valid,
    input wire         in_ready,

    // Beats at the receiver
    output reg [511:0] out_data,
    output reg         out_sof,
    output reg         out_valid,
    output reg         out_mark,

    // Last beat of a damaged protocol flit, whether or not it arrives
    output reg       bad_copy,
    output reg [7:0] bad_copy_seq
);

  int delay = 64;

  // Beat as driven, which a test that forces the receiver's net cannot mask
  bit [511:0] driven_data;
  int error_ppm = 0;
  int burst_ppm = 0;
  int drop_ppm = 0;
  bit quiet = 1'b0;

  int errors = 0;
  string first_error = "";
  int corrupted = 0;
  int dropped = 0;
  int flits = 0;

  // Fill window: ready cycles at the sender, and a mark on every beat of a flit started inside it
  // The window opens and closes at a first beat, so that it holds whole flits.
  bit measure = 1'b0;
  bit open_due = 1'b0;
  bit close_due = 1'b0;
  longint ready_cycles = 0;
  longint window_damaged = 0;

  // Directed damage requests
  int corrupt_type = -1;
  int corrupt_count = 0;
  int drop_type = -1;
  int drop_count = 0;
  int seq_request_value[$];
  int seq_request_left[$];
  int cut_seq_value = -1;
  int cut_beat = 1;
  int cuts = 0;
  int retype_from = -1;
  int retype_to = 0;
  int retype_count = 0;
  int retyped = 0;

  // Delay line
  bit [511:0] line_data[MAX_DELAY];
  bit line_sof[MAX_DELAY];
  bit line_valid[MAX_DELAY];
  bit line_bad[MAX_DELAY];
  bit [7:0] line_seq[MAX_DELAY];
  bit line_mark[MAX_DELAY];
  int head = 0;

  // Damage state of the flit being taken
  int beat = 0;
  bit flit_protocol = 1'b0;
  bit [7:0] flit_seq = '0;
  bit flit_drop = 1'b0;
  bit flit_damaged = 1'b0;
  bit flit_mark = 1'b0;
  bit flit_retype = 1'b0;
  bit [2047:0] retype_flit;
  int flip_beat = -1;
  int mark_beat = -1;
  int burst_left = 0;

  initial begin
    if ($value$plusargs("CHANNEL_DELAY=%d", delay)) $display("%s: delay %0d cycles", NAME, delay);
    void'($value$plusargs("ERROR_PPM=%d", error_ppm));
    void'($value$plusargs("BURST_PPM=%d", burst_ppm));
    void'($value$plusargs("DROP_PPM=%d", drop_ppm));
    if (delay < 2 || delay >= MAX_DELAY - 2) begin
      errors++;
      first_error = $sformatf("%s: delay %0d outside 2 to %0d", NAME, delay, MAX_DELAY - 3);
      delay = 64;
    end
    for (int i = 0; i < MAX_DELAY; i++) begin
      line_valid[i] = 1'b0;
      line_bad[i]   = 1'b0;
      line_mark[i]  = 1'b0;
    end
    out_valid = 1'b0;
    out_mark = 1'b0;
    out_sof = 1'b0;
    out_data = '0;
    bad_copy = 1'b0;
    bad_copy_seq = '0;
  end

  import "DPI-C" function int tlr_crc32(
    input bit [2047:0] flit,
    input int bytes
  );

  // Directed damage
  task automatic corrupt_next(input int type_code, input int count);
    corrupt_type  = type_code;
    corrupt_count = count;
  endtask

  task automatic drop_next(input int type_code, input int count);
    drop_type  = type_code;
    drop_count = count;
  endtask

  // Replace every pending sequence request with one for the next copy of a flit
  task automatic corrupt_seq(input int seq);
    corrupt_seq_copies(seq, 1);
  endtask

  // Replace every pending sequence request with one for the next copies of a flit, replays
  // included
  task automatic corrupt_seq_copies(input int seq, input int copies);
    cancel_seq_requests();
    add_seq_request(seq, copies);
  endtask

  // Add a request for the next copies of a flit, keeping the pending ones
  task automatic add_seq_request(input int seq, input int copies);
    if (copies <= 0 || seq < 0) return;
    seq_request_value.push_back(seq & 255);
    seq_request_left.push_back(copies);
  endtask

  function automatic void cancel_seq_requests();
    seq_request_value.delete();
    seq_request_left.delete();
  endfunction

  function automatic int seq_requests_pending();
    return seq_request_value.size();
  endfunction

  // Take one copy from the oldest request that names this flit
  function automatic bit take_seq_request(bit [7:0] seq);
    foreach (seq_request_value[i]) begin
      if (seq_request_value[i] == int'(seq)) begin
        seq_request_left[i]--;
        if (seq_request_left[i] <= 0) begin
          seq_request_value.delete(i);
          seq_request_left.delete(i);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Open and close the fill window
  function automatic void window_start();
    ready_cycles = 0;
    window_damaged = 0;
    open_due = 1'b1;
    close_due = 1'b0;
  endfunction

  function automatic void window_stop();
    open_due  = 1'b0;
    close_due = measure;
  endfunction

  // Move the start mark of one protocol flit: beat 0 loses it, or beat 1 to 3 gains one
  task automatic cut_seq(input int seq, input int at_beat);
    cut_seq_value = seq;
    cut_beat = at_beat;
  endtask

  // Give the next flits of one type another type code under a good CRC
  task automatic retype_next(input int type_code, input int new_code, input int count);
    retype_from  = type_code;
    retype_to    = new_code;
    retype_count = count;
  endtask

  // Set the random damage rates
  function automatic void set_rates(int error, int burst, int dropped);
    error_ppm = error;
    burst_ppm = burst;
    drop_ppm  = dropped;
  endfunction

  // Withdraw every random and directed damage
  task automatic cancel_damage();
    set_rates(0, 0, 0);
    cancel_seq_requests();
    corrupt_next(-1, 0);
    drop_next(-1, 0);
    cut_seq(-1, 1);
    retype_count = 0;
  endtask

  function automatic bit chance(int ppm);
    return !quiet && ppm > 0 && $urandom_range(999_999) < ppm;
  endfunction

  function automatic bit [511:0] flip_one(bit [511:0] value);
    int bit_index;
    bit_index = $urandom_range(511);
    value[bit_index] = ~value[bit_index];
    return value;
  endfunction

  // Decide the fate of a flit at its first beat
  function automatic void choose_damage(bit [511:0] first_beat);
    int type_code;
    bit corrupt;
    type_code = first_beat[3:0];
    flit_protocol = type_code == 1;
    flit_seq = first_beat[11:4];
    flit_drop = 1'b0;
    flit_damaged = 1'b0;
    corrupt = 1'b0;
    flits++;

    if (drop_count > 0 && (drop_type < 0 || drop_type == type_code)) begin
      drop_count--;
      flit_drop = 1'b1;
    end else if (chance(drop_ppm)) begin
      flit_drop = 1'b1;
    end

    if (flit_protocol && take_seq_request(flit_seq)) begin
      corrupt = 1'b1;
    end else if (corrupt_count > 0 && (corrupt_type < 0 || corrupt_type == type_code)) begin
      corrupt_count--;
      corrupt = 1'b1;
    end else if (chance(error_ppm)) begin
      corrupt = 1'b1;
    end
    flip_beat = corrupt ? $urandom_range(3) : -1;

    mark_beat = -1;
    if (cut_seq_value >= 0 && flit_protocol && flit_seq == cut_seq_value[7:0]) begin
      cut_seq_value = -1;
      mark_beat = cut_beat;
      cuts++;
      corrupt = 1'b1;
    end

    flit_retype = 1'b0;
    if (retype_count > 0 && retype_from == type_code && !flit_drop && !corrupt) begin
      retype_count--;
      retyped++;
      flit_retype = 1'b1;
      corrupt = 1'b1;
    end

    if (burst_left == 0 && chance(burst_ppm)) burst_left = $urandom_range(8, 2);

    if (flit_drop) begin
      dropped++;
      flit_damaged = 1'b1;
    end else if (corrupt) begin
      corrupted++;
      flit_damaged = 1'b1;
    end

    flit_mark = measure;
    if (measure && flit_damaged) window_damaged++;
  endfunction

  // Take, damage and delay beats
  // A beat taken in cycle c is sampled by the receiver in cycle c + delay.
  always @(posedge clk) begin
    int tail;
    bit [511:0] data;
    bit keep;
    bit mark;
    bit start;

    tail = (head + MAX_DELAY - delay + 2) % MAX_DELAY;
    if (flush) begin
      for (int i = 0; i < MAX_DELAY; i++) begin
        line_valid[i] = 1'b0;
        line_bad[i]   = 1'b0;
      end
      beat = 0;
      burst_left = 0;
    end

    out_data <= line_data[tail];
    driven_data <= line_data[tail];
    out_sof <= line_sof[tail] && line_valid[tail];
    out_valid <= line_valid[tail];
    out_mark <= line_mark[tail] && line_valid[tail];
    bad_copy <= line_bad[tail];
    bad_copy_seq <= line_seq[tail];

    if (in_valid && in_sof && !flush) begin
      if (open_due) measure = 1'b1;
      if (close_due) measure = 1'b0;
      open_due  = 1'b0;
      close_due = 1'b0;
    end
    if (measure && in_ready) ready_cycles++;

    data = in_data;
    keep = in_valid && !flush;
    mark = 1'b0;
    start = in_sof;
    if (keep) begin
      if (in_sof || beat >= 4) begin
        beat = 0;
        choose_damage(in_data);
      end
      if (flit_drop) keep = 1'b0;
      if (beat == flip_beat) data = flip_one(data);
      if (beat == mark_beat) start = beat != 0;

      // Rewrite the type and then the CRC over the flit as it will arrive
      if (flit_retype) begin
        if (beat == 0) data[3:0] = 4'(retype_to);
        retype_flit[512*beat+:512] = data;
        if (beat == 3) data[511:480] = tlr_crc32(retype_flit, 252);
      end
      if (burst_left > 0) begin
        data = flip_one(data);
        burst_left--;
        if (!flit_damaged) begin
          corrupted++;
          if (flit_mark) window_damaged++;
        end
        flit_damaged = 1'b1;
      end
      mark = beat == 3 && flit_damaged && flit_protocol;
      beat++;
    end

    head = (head + 1) % MAX_DELAY;
    line_data[head] = data;
    line_sof[head] = start;
    line_valid[head] = keep;
    line_bad[head] = mark;
    line_seq[head] = flit_seq;
    line_mark[head] = flit_mark;
  end

endmodule
