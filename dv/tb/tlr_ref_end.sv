// Link end reference model

module tlr_ref_end #(
    parameter string NAME = "ref",
    parameter int WINDOW = 64,
    parameter int HOLDOFF_RESET = 256
) (
    input wire clk,
    input wire rst_n,

    // Packer
    input wire [511:0] s_tx_data,
    input wire         s_tx_sof,
    input wire         s_tx_valid,
    input wire         s_tx_ready,

    // PHY transmit
    input wire [511:0] m_phy_tx_data,
    input wire         m_phy_tx_sof,
    input wire         m_phy_tx_valid,
    input wire         m_phy_tx_ready,

    // PHY receive
    input wire [511:0] s_phy_rx_data,
    input wire         s_phy_rx_sof,
    input wire         s_phy_rx_valid,
    input wire         s_phy_rx_mark,

    // Unpacker
    input wire [511:0] m_rx_data,
    input wire         m_rx_sof,
    input wire         m_rx_valid,

    // PHY status
    input wire phy_link_up,
    input wire phy_retrain_req,

    // Register writes
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire [31:0] s_apb_prdata,
    input wire        s_apb_pready,

    // Accepted beats, for the scoreboard
    output reg         accept_valid,
    output reg         accept_first,
    output reg [  1:0] accept_index,
    output reg [  7:0] accept_seq,
    output reg [511:0] accept_data,
    output reg         clear,

    output reg       active,
    output reg [7:0] wr_ptr,
    output reg [7:0] ack_seen,
    output reg       request_across_wrap
);

  import "DPI-C" function int tlr_crc32(
    input bit [2047:0] flit,
    input int bytes
  );

  localparam int TYPE_PROTOCOL = 1;
  localparam int TYPE_IDLE = 2;
  localparam int TYPE_RETRY_REQ = 3;
  localparam int TYPE_RETRY_ACK = 4;
  localparam int TYPE_INIT = 5;

  // An idle header can be stamped before the flit accepted next to it is
  // counted, so its seq may trail the model's next number by this many.
  localparam int STAMP_SLACK = 2;
  localparam bit [63:0] ACK_FIELDS = 64'h1F_F000;

  // Fatal causes of the specification's table of errors
  localparam int CAUSE_RETRY = 1;
  localparam int CAUSE_REQUEST_WINDOW = 2;
  localparam int CAUSE_ACK_RANGE = 3;
  localparam int CAUSE_INIT_WINDOW = 4;
  localparam int CAUSE_PEER_RESET = 5;
  localparam int CAUSE_ECC = 6;

  // An end whose m_phy_tx stays idle this long with the link up and no retrain is taken as
  // fatal. Init and active leave only a few idle cycles after a state change.
  localparam int QUIET_CYCLES = 32;

  // A received flit that gives a cause must precede the first idle cycle by at most this many
  // cycles, and a cause that the end must act on stops m_phy_tx within MUST_CYCLES.
  localparam int CAUSE_LEAD = 48;
  localparam int MUST_CYCLES = 24;
  localparam int INIT_GUARD = 64;

  int errors = 0;
  string first_error = "";

  // Transmit side
  bit [2047:0] stored[256];
  bit tx_expect_sof = 1'b1;
  int tx_beat = 0;
  bit [7:0] tx_seq = '0;
  longint accepted_total = 0;
  int accepted_since_clear = 0;
  int unmarked_dropped = 0;
  int outstanding_max = 0;
  int ack_wraps = 0;
  int full_window_wraps = 0;
  bit window_stalled = 1'b0;
  longint window_stall_cycles = 0;

  // Flits on m_phy_tx
  bit [2047:0] sent_flit;
  int sent_beat = 0;
  bit sent_in_flit = 1'b0;
  int sent_type = 0;
  bit [7:0] sent_seq = '0;
  bit [7:0] first_unsent = '0;
  int type_count[8];
  bit allow_zero_lanes = 1'b0;
  bit [7:0] uncorrectable_seq = '0;
  int uncorrectable_beat = 0;
  int uncorrectable_lane = 0;
  int zero_lanes = 0;
  bit sent_zeroed = 1'b0;
  bit sent_replay = 1'b0;
  bit zeroed_flit_done = 1'b0;
  bit [7:0] replay_next = '0;
  bit replay_open = 1'b0;
  bit ack_sent_any = 1'b0;
  bit [7:0] last_ack_sent = '0;
  longint new_sent = 0;
  longint replayed = 0;

  // Receive side
  bit [2047:0] rx_flit;
  int rx_beat = 0;
  bit rx_in_flit = 1'b0;
  bit [7:0] rx_expected = '0;
  bit [7:0] expected_at_start = '0;
  bit rx_link_ok = 1'b0;
  bit delivered_any = 1'b0;
  longint delivered_total = 0;
  int deliver_beat = 0;
  longint good_received = 0;
  longint bad_received = 0;

  // Measurements
  longint cycle = 0;
  longint stall_total = 0;
  longint accept_cycle[256];
  longint accept_stall[256];
  longint rx_last_cycle[256];
  bit measure_latency = 1'b1;
  int tx_latency_max = -1;
  int rx_latency_max = -1;
  longint valid_gaps = 0;

  // Fill: deliveries whose copy left the peer inside its fill window
  bit rx_flit_mark = 1'b0;
  bit rx_mark[256];
  longint fill_delivered = 0;

  // Previous cycle
  bit prev_rst_n = 1'b1;
  bit prev_valid = 1'b0;
  bit prev_ready = 1'b0;
  bit prev_sof = 1'b0;
  bit [511:0] prev_data;
  bit link_reset_due = 1'b0;

  // Fatal causes seen, and the fatal state and log seen at the ports
  longint cause_times[1:6][$];
  int retrains = 0;
  bit prev_retrain_req = 1'b0;
  bit heard_non_init = 1'b0;
  bit sent_protocol = 1'b0;
  bit was_active = 1'b0;
  bit init_seen = 1'b0;
  bit init_window_bad = 1'b0;
  bit [7:0] last_init_seq = '0;
  longint last_rx_init_cycle = 0;
  int quiet_count = 0;
  longint last_sent_cycle = 0;
  bit fatal_seen = 1'b0;
  longint fatal_seen_cycle = 0;
  bit log_valid = 1'b0;
  bit [6:1] log_causes = '0;
  bit [6:1] fatal_causes = '0;
  bit [6:1] reset_causes = '0;
  int must_cause = 0;
  longint must_cycle = 0;
  string must_why = "";
  int fatals_seen = 0;
  int fatal_logs_checked = 0;
  int requests_across_wrap = 0;

  // Fail, rather than report, a flit with a zeroed word that a fatal error cuts short
  bit zeroed_flit_whole = 1'b0;
  int zeroed_flits_cut = 0;

  // Init hold-off after rst_n and after a link reset
  bit check_holdoff = 1'b1;
  bit [15:0] holdoff_reg = 16'(HOLDOFF_RESET);
  longint holdoff_start = 0;
  longint holdoff_end = -1;

  initial begin
    accept_valid = 1'b0;
    clear = 1'b0;
    active = 1'b0;
    wr_ptr = '0;
    ack_seen = 8'hff;
    request_across_wrap = 1'b0;
    for (int i = 0; i < 8; i++) type_count[i] = 0;
  end

  function automatic void fail(string message);
    $display("[cycle %0d] ERROR %s: %s", cycle, NAME, message);
    if (errors == 0) first_error = {NAME, ": ", message};
    errors++;
  endfunction

  function automatic int outstanding();
    return int'(8'(wr_ptr - ack_seen - 8'd1));
  endfunction

  // Allow one stored word of a flit to go out as zeros when it is next replayed
  function automatic void expect_uncorrectable(int seq, int beat, int lane);
    allow_zero_lanes   = 1'b1;
    uncorrectable_seq  = 8'(seq);
    uncorrectable_beat = beat;
    uncorrectable_lane = lane;
    $display("[cycle %0d] %s: word %0d of beat %0d of flit %0d may be uncorrectable", cycle, NAME,
             lane, beat, seq);
  endfunction

  // Tell whether a protocol flit with this seq would be a replay
  function automatic bit is_replay(bit [7:0] seq);
    return int'(8'(seq - first_unsent)) >= WINDOW;
  endfunction

  // Return the link state to its reset values
  function automatic void clear_state();
    tx_expect_sof = 1'b1;
    tx_beat = 0;
    wr_ptr = '0;
    ack_seen = 8'hff;
    accepted_since_clear = 0;
    first_unsent = '0;
    replay_open = 1'b0;
    ack_sent_any = 1'b0;
    sent_in_flit = 1'b0;
    sent_zeroed = 1'b0;
    zeroed_flit_done = 1'b0;
    rx_in_flit = 1'b0;
    rx_expected = '0;
    expected_at_start = '0;
    delivered_any = 1'b0;
    deliver_beat = 0;
    active = 1'b0;
    for (int i = 1; i <= 6; i++) cause_times[i].delete();
    retrains = 0;
    heard_non_init = 1'b0;
    sent_protocol = 1'b0;
    was_active = 1'b0;
    init_seen = 1'b0;
    init_window_bad = 1'b0;
    quiet_count = 0;
    fatal_seen = 1'b0;
    must_cause = 0;
  endfunction

  // Check the FATAL_LOG pointers against the model
  function automatic bit fatal_log_ok(int ack_ptr, int log_wr_ptr, output string why);
    int span;
    span = int'(8'(log_wr_ptr - ack_ptr));
    why  = "";
    if (log_wr_ptr[7:0] != wr_ptr) why = $sformatf("WR_PTR %0d, model %0d", log_wr_ptr, wr_ptr);
    else if (span > WINDOW)
      why = $sformatf("ACK_PTR %0d WR_PTR %0d span %0d", ack_ptr, log_wr_ptr, span);
    else if (int'(8'(ack_seen + 8'd1 - ack_ptr[7:0])) > span)
      why = $sformatf(
          "ACK_PTR %0d is past every acknowledge received (last %0d)", ack_ptr, ack_seen
      );
    return why == "";
  endfunction

  // Take beats from the packer
  function automatic void take_tx_beat();
    if (!(s_tx_valid && s_tx_ready)) return;
    if (tx_expect_sof) begin
      if (!s_tx_sof) begin
        unmarked_dropped++;
        return;
      end
      if (outstanding() >= WINDOW)
        fail($sformatf(
             "flit accepted with %0d unacknowledged (wr_ptr %0d, last ack %0d)",
             outstanding(),
             wr_ptr,
             ack_seen
             ));
      tx_seq = wr_ptr;
      wr_ptr = wr_ptr + 1;
      accepted_total++;
      accepted_since_clear++;
      if (outstanding() > outstanding_max) outstanding_max = outstanding();
      accept_cycle[tx_seq] = cycle;
      accept_stall[tx_seq] = stall_total;
      tx_expect_sof = 1'b0;
      tx_beat = 0;
    end else if (s_tx_sof) begin
      fail("packer start mark inside a flit");
    end
    stored[tx_seq][512*tx_beat+:512] = s_tx_data;
    accept_valid <= 1'b1;
    accept_first <= tx_beat == 0;
    accept_index <= 2'(tx_beat);
    accept_seq   <= tx_seq;
    accept_data  <= s_tx_data;
    if (tx_beat == 3) tx_expect_sof = 1'b1;
    else tx_beat++;
  endfunction

  // Check the acknowledge stamped into a header
  function automatic void check_ack(bit [31:0] header);
    bit [7:0] ack;
    ack = header[19:12];
    if (header[20]) begin
      if (!delivered_any) fail($sformatf("ack_valid set with nothing delivered (ack %0d)", ack));
      else if (int'(8'(rx_expected - 8'd1 - ack)) >= WINDOW)
        fail($sformatf(
             "ack %0d acknowledges past the last delivered flit %0d", ack, 8'(rx_expected - 8'd1)));
    end
  endfunction

  // Check the header of a flit leaving on m_phy_tx
  function automatic void check_header(bit [31:0] header);
    int type_code;
    bit [7:0] seq;
    bit [7:0] ack;
    int back;
    type_code = header[3:0];
    seq = header[11:4];
    ack = header[19:12];

    if (header[31:23] != 0) fail($sformatf("reserved header bits set: %08h", header));
    if (type_code < TYPE_PROTOCOL || type_code > TYPE_INIT)
      fail($sformatf("reserved type %0d sent", type_code));
    if (type_code != TYPE_INIT && header[22:21] != 0)
      fail($sformatf("fresh or phase set in a type %0d flit", type_code));
    check_ack(header);
    type_count[type_code[2:0]]++;

    case (type_code)
      TYPE_PROTOCOL: begin
        sent_protocol = 1'b1;
        back = int'(8'(wr_ptr - 8'd1 - seq));
        if (back >= WINDOW || back >= accepted_since_clear)
          fail($sformatf(
               "protocol flit seq %0d outside the outstanding range (wr_ptr %0d)", seq, wr_ptr));
        if (seq == first_unsent) begin
          first_unsent = first_unsent + 1;
          new_sent++;
          replay_open = 1'b0;
        end else if (int'(8'(seq - first_unsent)) < WINDOW) begin
          fail($sformatf("protocol flit seq %0d sent ahead of unsent seq %0d", seq, first_unsent));
        end else begin
          replayed++;
          replay_next = seq + 8'd1;
          if (replay_next == first_unsent) replay_open = 1'b0;
        end
      end
      TYPE_IDLE: begin
        if (int'(8'(wr_ptr - seq)) > STAMP_SLACK)
          fail($sformatf("idle flit seq %0d, next to assign %0d", seq, wr_ptr));
        if (replay_open)
          fail($sformatf("idle flit seq %0d sent before the replay reached %0d (next to replay %0d)",
                         seq, first_unsent, replay_next));
      end
      TYPE_RETRY_REQ: begin
        // Measure the lag from the previous flit's start, not from now. The
        // request is stamped at the boundary that ends that flit, and the PHY
        // can hold its last beat for any number of cycles while deliveries
        // go on, so the number may trail the current one by more than one.
        if (int'(8'(rx_expected - seq)) > int'(8'(rx_expected - expected_at_start)) + 1)
          fail($sformatf("retry request for %0d, expected receive number %0d", seq, rx_expected));

        // The expected number never falls, so the request must name a number after every
        // acknowledge sent before it. The peer can send at most WINDOW past the last one.
        if (ack_sent_any && int'(8'(seq - 8'd1 - last_ack_sent)) > WINDOW)
          fail($sformatf("retry request for %0d, last ack sent %0d", seq, last_ack_sent));
        if (header[20] && ack != 8'(seq - 8'd1))
          fail($sformatf("retry request for %0d carries ack %0d", seq, ack));
      end
      TYPE_RETRY_ACK: begin
        replay_next = seq;
        replay_open = seq != first_unsent;
        if (int'(8'(wr_ptr - seq)) > WINDOW)
          fail($sformatf("retry acknowledge for %0d outside the window (wr_ptr %0d)", seq, wr_ptr));
      end
      default: begin
        if (int'(8'(rx_expected - seq)) > 1)
          fail($sformatf("init flit seq %0d, expected receive number %0d", seq, rx_expected));
      end
    endcase
  endfunction

  // Measure the transmit latency of a first transmission
  function automatic void measure_tx(bit [7:0] seq);
    int latency;
    latency = int'(cycle - accept_cycle[seq] - (stall_total - accept_stall[seq]));
    if (measure_latency && latency > tx_latency_max) tx_latency_max = latency;
  endfunction

  // Follow flits on m_phy_tx
  function automatic void watch_phy_tx();
    bit presented;
    bit taken;
    bit [31:0] header;

    if (prev_valid && !prev_ready && m_phy_tx_valid &&
        (m_phy_tx_data != prev_data || m_phy_tx_sof != prev_sof))
      fail("m_phy_tx beat changed while held");
    presented = m_phy_tx_valid && !(prev_valid && !prev_ready);
    if (presented && m_phy_tx_sof && m_phy_tx_data[3:0] == TYPE_PROTOCOL &&
        m_phy_tx_data[11:4] == first_unsent)
      measure_tx(m_phy_tx_data[11:4]);

    taken = m_phy_tx_valid && m_phy_tx_ready;
    if (!taken) return;
    if (m_phy_tx_sof) begin
      if (zeroed_flit_done) fail("flit sent after the flit with an uncorrectable word");
      header = m_phy_tx_data[31:0];
      check_holdoff_flit(header);
      sent_type = header[3:0];
      sent_seq = header[11:4];
      sent_in_flit = 1'b1;
      sent_beat = 0;
      sent_zeroed = 1'b0;

      // Take a zero header as the replayed flit whose header word is uncorrectable. The
      // acknowledge is stamped at sending, so bits 20:12 may still be set.
      if (allow_zero_lanes && uncorrectable_beat == 0 && uncorrectable_lane == 0 &&
          (m_phy_tx_data[63:0] & ~ACK_FIELDS) == 0 && replay_next == uncorrectable_seq &&
          is_replay(
              uncorrectable_seq
          )) begin
        sent_type = TYPE_PROTOCOL;
        sent_seq = uncorrectable_seq;
        sent_replay = 1'b1;
        check_ack(header);
        type_count[TYPE_PROTOCOL]++;
        replayed++;
        replay_next = uncorrectable_seq + 8'd1;
      end else begin
        sent_replay = sent_type == TYPE_PROTOCOL && is_replay(sent_seq);
        check_header(header);
      end
      expected_at_start = rx_expected;
      if (header[20]) begin
        ack_sent_any  = 1'b1;
        last_ack_sent = header[19:12];
      end
      if (sent_type == TYPE_INIT) begin
        active = 1'b0;
        replay_open = 1'b0;
      end else if (sent_type >= TYPE_PROTOCOL && sent_type < TYPE_INIT) begin
        if (!active) begin
          init_seen = 1'b0;
          init_window_bad = 1'b0;
        end
        active = 1'b1;
        was_active = 1'b1;
      end
    end else if (!sent_in_flit) begin
      fail("m_phy_tx beat without a start mark where a flit must begin");
      return;
    end
    sent_flit[512*sent_beat+:512] = m_phy_tx_data;
    check_payload(m_phy_tx_data, sent_beat);
    if (sent_beat == 3) begin
      sent_in_flit = 1'b0;
      if (sent_zeroed) check_zeroed_crc();
    end else begin
      sent_beat++;
    end
  endfunction

  // Allow only fresh phase 0 init flits to start on m_phy_tx until the first cycle in which a
  // received init flit is taken again. A flit taken in that cycle can change a header only in
  // a later one, because m_phy_tx is driven from registers.
  function automatic void check_holdoff_flit(bit [31:0] header);
    if (!check_holdoff || cycle > holdoff_end) return;
    if (header[3:0] != TYPE_INIT || !header[21] || header[22])
      fail($sformatf(
           "type %0d flit (fresh %0d, phase %0d) sent in cycle %0d of a %0d-cycle hold-off",
           header[3:0],
           header[21],
           header[22],
           cycle - holdoff_start,
           holdoff_end - holdoff_start
           ));
  endfunction

  // Expect an inverted CRC on the flit that carried the zeroed word, and nothing after it
  function automatic void check_zeroed_crc();
    bit [31:0] expected;
    expected = ~tlr_crc32(sent_flit, 252);
    if (sent_flit[2047-:32] != expected)
      fail($sformatf(
           "flit %0d with a zeroed word carries CRC %08h, inverted zlib CRC %08h",
           sent_seq,
           sent_flit[2047-:32],
           expected
           ));
    allow_zero_lanes = 1'b0;
    zeroed_flit_done = 1'b1;
    note_cause(CAUSE_ECC, 1'b1, $sformatf("flit %0d sent with a zeroed word", sent_seq));
  endfunction

  // Check payload bytes 4 to 251 of a beat on m_phy_tx
  function automatic void check_payload(bit [511:0] data, int beat);
    bit [511:0] expected;
    bit [511:0] mask;
    bit [511:0] differ;
    bit [511:0] zero_mask;
    int lane;
    mask = '1;
    if (beat == 0) mask[31:0] = '0;
    if (beat == 3) mask[511:480] = '0;
    expected = sent_type == TYPE_PROTOCOL ? stored[sent_seq][512*beat+:512] : '0;
    differ = (data ^ expected) & mask;

    // Accept the declared uncorrectable word of a replayed copy sent as zeros, alone or with
    // the rest of its beat
    lane = uncorrectable_lane;
    zero_mask = mask;
    if (beat == 0) zero_mask[63:0] = ~ACK_FIELDS;
    if (allow_zero_lanes && sent_replay && sent_seq == uncorrectable_seq &&
        beat == uncorrectable_beat && (data[64*lane+:64] & zero_mask[64*lane+:64]) == 0 &&
        (expected[64*lane+:64] & mask[64*lane+:64]) != 0) begin
      if ((data & zero_mask) == 0) begin
        differ = '0;
        zero_lanes += 8;
      end else begin
        differ[64*lane+:64] = '0;
        zero_lanes++;
      end
      sent_zeroed = 1'b1;
    end
    if (differ != 0) begin
      bit [7:0] lanes_differ;
      bit [7:0] lanes_zero;
      for (int i = 0; i < 8; i++) begin
        lanes_differ[i] = differ[64*i+:64] != 0;
        lanes_zero[i]   = data[64*i+:64] == 0;
      end
      fail($sformatf(
           "type %0d flit seq %0d beat %0d payload differs from %s (lanes %08b, zero lanes %08b%s)",
           sent_type,
           sent_seq,
           beat,
           sent_type == TYPE_PROTOCOL ? "the accepted flit" : "zero",
           lanes_differ,
           lanes_zero,
           sent_replay ? ", replayed" : ""
           ));
    end
  endfunction

  // Apply an acknowledge heard from the peer
  function automatic void hear_ack(bit [7:0] ack);
    int advance;
    int held;
    advance = int'(8'(ack - ack_seen));
    held = outstanding();
    if (advance == 0 || advance > held) return;
    if (ack < ack_seen) begin
      ack_wraps++;
      if (held >= WINDOW - 4) full_window_wraps++;
    end
    ack_seen = ack;
  endfunction

  // Tell whether a number lies between the oldest unacknowledged and the next to assign
  function automatic bit in_window(bit [7:0] seq);
    return int'(8'(seq - ack_seen - 8'd1)) <= outstanding();
  endfunction

  // Tell whether a peer's expected number can start the init replay
  function automatic bit init_start_ok(bit [7:0] seq);
    return in_window(seq) || int'(8'(ack_seen + 8'd1 - seq)) <= WINDOW;
  endfunction

  function automatic string cause_list(bit [6:1] causes);
    string text;
    text = "";
    for (int i = 1; i <= 6; i++) if (causes[i]) text = {text, text == "" ? "" : " ", $sformatf("%0d", i)};
    return text == "" ? "none" : text;
  endfunction

  // Record a cause seen on a received or sent flit
  // A must cause is one that the model can tie to exactly one flit at an end whose state it
  // knows, so the end has to stop sending within MUST_CYCLES.
  function automatic void note_cause(int cause, bit must, string why);
    bit repeated;
    repeated = cause_times[cause].size() > 0 &&
        cause_times[cause][cause_times[cause].size()-1] >= cycle - CAUSE_LEAD;
    while (cause_times[cause].size() > 0 && cause_times[cause][0] < cycle - 4 * CAUSE_LEAD)
      void'(cause_times[cause].pop_front());
    cause_times[cause].push_back(cycle);
    if (must && must_cause == 0 && !fatal_seen) begin
      must_cause = cause;
      must_cycle = cycle;
      must_why   = why;
      $display("[cycle %0d] %s: fatal cause %0d due: %s", cycle, NAME, cause, why);
    end else if (!repeated) begin
      $display("[cycle %0d] %s: fatal cause %0d possible: %s", cycle, NAME, cause, why);
    end
  endfunction

  // Tell whether a received flit finds the end in a state the model knows
  function automatic bit state_known();
    return active && rx_link_ok && phy_link_up && !phy_retrain_req && !link_reset_due &&
        cycle - last_rx_init_cycle > INIT_GUARD;
  endfunction

  // List the causes that can explain a fatal error whose end stopped sending at a cycle
  // Causes 1 and 4 depend on timers and on which init flit the end accepted, so they are
  // allowed from the state that makes them possible rather than predicted to the cycle.
  function automatic bit [6:1] possible_causes(longint stopped);
    bit [6:1] causes;
    causes = '0;
    causes[CAUSE_RETRY] = retrains >= 2;
    causes[CAUSE_INIT_WINDOW] = init_window_bad || (init_seen && !init_start_ok(last_init_seq));
    causes[CAUSE_ECC] = allow_zero_lanes || sent_zeroed || zeroed_flit_done;
    for (int i = CAUSE_REQUEST_WINDOW; i <= CAUSE_PEER_RESET; i++)
      if (i != CAUSE_INIT_WINDOW)
        foreach (cause_times[i][j])
          if (cause_times[i][j] >= stopped - CAUSE_LEAD && cause_times[i][j] <= stopped)
            causes[i] = 1'b1;
    return causes;
  endfunction

  // Take a fatal error seen at the ports, and fail one that the specification does not call for
  // A fatal end stops sending, so the error lies after the last cycle with m_phy_tx_valid high.
  function automatic void observe_fatal(string how);
    bit [6:1] causes;
    longint stopped;
    if (fatal_seen) return;
    stopped = last_sent_cycle + 1;
    fatal_seen = 1'b1;
    fatal_seen_cycle = cycle;
    fatals_seen++;
    must_cause = 0;
    causes = possible_causes(stopped);
    fatal_causes = causes;
    $display("[cycle %0d] %s: fatal from cycle %0d (%s), causes the model allows: %s", cycle, NAME,
             stopped, how, cause_list(causes));
    if (sent_in_flit && !sent_zeroed)
      $display("[cycle %0d] %s: type %0d flit %0d cut after beat %0d", cycle, NAME, sent_type,
               sent_seq, sent_beat - 1);
    if (causes == 0)
      fail($sformatf(
           "fatal from cycle %0d (%s) with no cause (%0d retrains, ack_ptr %0d, wr_ptr %0d)",
           stopped,
           how,
           retrains,
           8'(ack_seen + 8'd1),
           wr_ptr
           ));
    if (!log_valid) begin
      log_valid  = 1'b1;
      log_causes = causes | reset_causes;
    end
  endfunction

  // Watch m_phy_tx for a fatal end, and check that a due cause stops it
  function automatic void watch_fatal();
    if (phy_retrain_req && !prev_retrain_req) retrains++;
    if (phy_link_up && !phy_retrain_req && !m_phy_tx_valid) quiet_count++;
    else quiet_count = 0;
    if (quiet_count == QUIET_CYCLES) observe_fatal("m_phy_tx idle with the link up");

    // Allow a few cycles for m_phy_tx to stop after a fatal state read over APB
    if (fatal_seen && m_phy_tx_valid && cycle > fatal_seen_cycle + 8)
      fail("m_phy_tx sends again after the end stopped as fatal");

    // Check that the flit with a zeroed word went out whole before the fatal error
    if (fatal_seen && cycle == fatal_seen_cycle + 8 && sent_in_flit && sent_zeroed) begin
      zeroed_flits_cut++;
      if (zeroed_flit_whole)
        fail($sformatf(
             "fatal error before flit %0d with a zeroed word was sent, cut after beat %0d",
             sent_seq,
             sent_beat - 1
             ));
      else
        $display("[cycle %0d] %s: flit %0d with a zeroed word cut after beat %0d by the fatal error",
                 cycle, NAME, sent_seq, sent_beat - 1);
    end
    if (m_phy_tx_valid) last_sent_cycle = cycle;
    if (must_cause != 0 && m_phy_tx_valid && cycle > must_cycle + MUST_CYCLES) begin
      fail($sformatf(
           "no fatal error %0d cycles after cause %0d (%s)", cycle - must_cycle, must_cause, must_why));
      must_cause = 0;
    end
  endfunction

  // Check the fatal state and log that software reads, and follow clears of the log
  function automatic void watch_apb_fatal();
    int cause;
    if (!(s_apb_psel && s_apb_penable && s_apb_pready)) return;
    if (s_apb_pwrite) begin
      if (s_apb_paddr == 12'h044 && s_apb_pstrb[0] && s_apb_pwdata[0]) begin
        log_valid = 1'b0;
        reset_causes = '0;
      end
      return;
    end
    if (s_apb_paddr == 12'h010 && s_apb_prdata[2:0] == 3'd4) observe_fatal("LINK_STATUS");
    if (s_apb_paddr != 12'h044 || !s_apb_prdata[0]) return;
    if (!log_valid && reset_causes != 0 && !fatal_seen) begin
      log_valid  = 1'b1;
      log_causes = reset_causes;
    end else if (!log_valid) begin
      observe_fatal("FATAL_LOG");
      log_valid  = 1'b1;
      log_causes = fatal_causes | reset_causes;
    end
    cause = s_apb_prdata[7:4];
    fatal_logs_checked++;
    if (cause < 1 || cause > 6 || !log_causes[cause])
      fail($sformatf(
           "FATAL_LOG cause %0d, the model allows %s", cause, cause_list(log_causes)));
  endfunction

  // Check the causes that a good received flit can give
  function automatic void check_rx_causes(int type_code, bit [31:0] header);
    bit [7:0] seq;
    bit [7:0] ack;
    int advance;
    seq = header[11:4];
    ack = header[19:12];

    // Acknowledge outside the outstanding range, before it is applied
    if (type_code != TYPE_INIT && header[20]) begin
      advance = int'(8'(ack - ack_seen));
      if (advance > outstanding())
        note_cause(CAUSE_ACK_RANGE,
                   state_known() && int'(8'(ack_seen - ack)) > WINDOW,
                   $sformatf("ack %0d, ack_ptr %0d, wr_ptr %0d", ack, 8'(ack_seen + 8'd1), wr_ptr));
    end
    if (type_code == TYPE_INIT) begin
      last_rx_init_cycle = cycle;

      // Take the peer's expected number from flits that an active end does not ignore
      if (!active || !header[22]) begin
        last_init_seq = seq;
        init_seen = 1'b1;
        if (!init_start_ok(seq)) init_window_bad = 1'b1;
      end

      // Fresh init flit after traffic, outside the hold-off
      if (header[21] && (heard_non_init || sent_protocol) && cycle >= holdoff_end - 1)
        note_cause(CAUSE_PEER_RESET,
                   sent_protocol && was_active && (!header[22] || !active) && rx_link_ok &&
                       phy_link_up && !phy_retrain_req && cycle > holdoff_end + 1,
                   $sformatf("fresh phase %0d init flit", header[22]));
    end else begin
      heard_non_init = 1'b1;
    end
  endfunction

  // Check a good retry request once its acknowledge is applied
  function automatic void check_rx_request(bit [7:0] seq);
    if (!in_window(seq))
      note_cause(CAUSE_REQUEST_WINDOW, state_known(), $sformatf(
                 "retry request for %0d, ack_ptr %0d, wr_ptr %0d", seq, 8'(ack_seen + 8'd1), wr_ptr));
    if (active && outstanding() > 0 && wr_ptr < 8'(ack_seen + 8'd1)) begin
      requests_across_wrap++;
      request_across_wrap <= 1'b1;
      $display("[cycle %0d] %s: retry request for %0d with the window from %0d to %0d", cycle, NAME,
               seq, 8'(ack_seen + 8'd1), wr_ptr);
    end
  endfunction

  // Follow flits on s_phy_rx
  function automatic void watch_phy_rx();
    bit [31:0] expected_crc;
    int type_code;
    if (!s_phy_rx_valid) return;
    if (s_phy_rx_sof) begin
      rx_flit[511:0] = s_phy_rx_data;
      rx_flit_mark = s_phy_rx_mark;
      rx_in_flit = 1'b1;
      rx_link_ok = phy_link_up && !phy_retrain_req;
      rx_beat = 1;
      return;
    end
    if (!rx_in_flit) return;
    if (!phy_link_up || phy_retrain_req) rx_link_ok = 1'b0;
    rx_flit[512*rx_beat+:512] = s_phy_rx_data;
    if (rx_beat < 3) begin
      rx_beat++;
      return;
    end
    rx_in_flit = 1'b0;
    expected_crc = tlr_crc32(rx_flit, 252);
    type_code = rx_flit[3:0];
    if (expected_crc != rx_flit[2047-:32] || type_code < TYPE_PROTOCOL ||
        type_code > TYPE_INIT) begin
      bad_received++;
      return;
    end
    good_received++;
    check_rx_causes(type_code, rx_flit[31:0]);
    if (type_code != TYPE_INIT && rx_flit[20]) hear_ack(rx_flit[19:12]);
    if (type_code == TYPE_RETRY_REQ) check_rx_request(rx_flit[11:4]);
    if (type_code == TYPE_PROTOCOL) begin
      rx_last_cycle[rx_flit[11:4]] = cycle;
      rx_mark[rx_flit[11:4]] = rx_flit_mark;
    end
  endfunction

  // Check deliveries on m_rx
  function automatic void watch_m_rx();
    bit [7:0] seq;
    int latency;
    if (deliver_beat > 0) begin
      if (!m_rx_valid || m_rx_sof) begin
        fail($sformatf(
             "m_rx beat %0d of a flit %s",
             deliver_beat,
             m_rx_valid ? "carries a start mark" : "missing"
             ));
        deliver_beat = 0;
      end else begin
        deliver_beat = deliver_beat == 3 ? 0 : deliver_beat + 1;
        return;
      end
    end
    if (!m_rx_valid) return;
    if (!m_rx_sof) begin
      fail("m_rx beat without a start mark");
      return;
    end
    seq = m_rx_data[11:4];
    if (m_rx_data[3:0] != TYPE_PROTOCOL) fail($sformatf("type %0d flit delivered", m_rx_data[3:0]));
    if (seq != rx_expected)
      fail($sformatf("delivered seq %0d, expected receive number %0d", seq, rx_expected));
    latency = int'(cycle - rx_last_cycle[seq]);
    if (measure_latency && latency > rx_latency_max) rx_latency_max = latency;
    rx_expected   = seq + 8'd1;
    delivered_any = 1'b1;
    retrains      = 0;
    delivered_total++;
    if (rx_mark[seq]) fill_delivered++;
    deliver_beat = 1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    accept_valid <= 1'b0;
    clear <= 1'b0;
    request_across_wrap <= 1'b0;

    if (!rst_n) begin
      if (!prev_rst_n && (s_tx_ready || m_phy_tx_valid || m_rx_valid || phy_retrain_req))
        fail("an output named by the reset rule is high in reset");
      clear_state();
      clear <= 1'b1;
      link_reset_due = 1'b0;
      // Start the hold-off from the reset value, counted from the last reset cycle
      holdoff_reg = 16'(HOLDOFF_RESET);
      holdoff_start = cycle;
      holdoff_end = HOLDOFF_RESET == 0 ? -1 : cycle + HOLDOFF_RESET;
      log_valid = 1'b0;
      reset_causes = '0;
    end else if (link_reset_due) begin
      if (s_tx_ready || m_phy_tx_valid || m_rx_valid)
        fail("s_tx_ready or a valid output is high during the link reset");
      link_reset_due = 1'b0;
      holdoff_start = cycle;
      holdoff_end = holdoff_reg == 0 ? -1 : cycle + holdoff_reg;
    end else begin
      watch_m_rx();
      take_tx_beat();
      watch_phy_tx();
      watch_phy_rx();
      watch_fatal();
      if (!phy_link_up || phy_retrain_req) active = 1'b0;
      if (m_phy_tx_valid && !m_phy_tx_ready) stall_total++;
      if (active && !m_phy_tx_valid) valid_gaps++;
      window_stalled = s_tx_valid && !s_tx_ready && outstanding() >= WINDOW;
      if (window_stalled) window_stall_cycles++;

      // Clear the link state in the cycle after a CTRL.LINK_RESET write
      if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
          s_apb_paddr == 12'h004 && s_apb_pstrb[0] && s_apb_pwdata[0]) begin
        // Keep the causes of a fatal error not yet seen, which its log outlives
        if (!fatal_seen && !log_valid) reset_causes = reset_causes | possible_causes(cycle);
        clear_state();
        clear <= 1'b1;
        link_reset_due = 1'b1;
      end
    end

    if (rst_n) watch_apb_fatal();

    // Take INIT_HOLDOFF writes, which apply from the next link reset
    if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
        s_apb_paddr == 12'h050) begin
      if (s_apb_pstrb[0]) holdoff_reg[7:0] = s_apb_pwdata[7:0];
      if (s_apb_pstrb[1]) holdoff_reg[15:8] = s_apb_pwdata[15:8];
    end

    prev_rst_n = rst_n;
    prev_retrain_req = phy_retrain_req && rst_n;
    prev_valid = m_phy_tx_valid && rst_n;
    prev_ready = m_phy_tx_ready;
    prev_sof   = m_phy_tx_sof;
    prev_data  = m_phy_tx_data;
  end

endmodule
