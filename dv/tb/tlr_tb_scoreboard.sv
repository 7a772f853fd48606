// End-to-end delivery scoreboard

module tlr_tb_scoreboard #(
    parameter string NAME = "sb"
) (
    input wire clk,

    // Beats accepted at the sender
    input wire         accept_valid,
    input wire         accept_first,
    input wire [  1:0] accept_index,
    input wire [  7:0] accept_seq,
    input wire [511:0] accept_data,
    input wire         sender_clear,

    // Flits delivered at the receiver
    input wire         receiver_rst_n,
    input wire         receiver_clear,
    input wire [511:0] rx_data,
    input wire         rx_sof,
    input wire         rx_valid,

    // Damaged copies from the channel
    input wire       bad_copy,
    input wire [7:0] bad_copy_seq
);

  typedef struct {
    bit [7:0]    seq;
    bit [2047:0] data;
    bit          orphan;
    bit          damaged;
    longint      damaged_cycle;
  } entry_t;

  int errors = 0;
  string first_error = "";

  entry_t expected[$];
  longint accepted = 0;
  longint delivered = 0;
  longint lost = 0;
  int recovery_max = -1;
  int recoveries = 0;

  bit [2047:0] flit;
  int beat = 0;
  longint cycle = 0;

  function automatic void fail(string message);
    $display("[cycle %0d] ERROR %s: %s", cycle, NAME, message);
    if (errors == 0) first_error = {NAME, ": ", message};
    errors++;
  endfunction

  // Count flits accepted and not yet delivered, leaving out those a reset may have lost
  function automatic int pending();
    int count = 0;
    foreach (expected[i]) if (!expected[i].orphan) count++;
    return count;
  endfunction

  // Tell whether a flit with this seq is accepted and not yet delivered
  function automatic bit waiting(bit [7:0] seq);
    foreach (expected[i]) if (!expected[i].orphan && expected[i].seq == seq) return 1'b1;
    return 1'b0;
  endfunction

  // Mark every flit in flight as possibly lost
  function automatic void flush();
    foreach (expected[i]) expected[i].orphan = 1'b1;
  endfunction

  // Check that every undelivered flit lies in [ack_ptr, wr_ptr)
  function automatic bit fatal_range_ok(int ack_ptr, int wr_ptr, output string why);
    int span;
    span = int'(8'(wr_ptr - ack_ptr));
    why  = "";
    foreach (expected[i]) begin
      if (!expected[i].orphan && int'(8'(expected[i].seq - ack_ptr[7:0])) >= span) begin
        why = $sformatf(
            "undelivered seq %0d outside FATAL_LOG range [%0d, %0d)",
            expected[i].seq,
            ack_ptr,
            wr_ptr
        );
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Compare payload bytes 4 to 251 and the sequence number
  function automatic bit same_flit(entry_t entry, bit [2047:0] data);
    return entry.seq == data[11:4] && entry.data[2015:32] == data[2015:32];
  endfunction

  function automatic void deliver(bit [2047:0] data);
    while (expected.size() > 0 && expected[0].orphan && !same_flit(
        expected[0], data
    )) begin
      void'(expected.pop_front());
      lost++;
    end
    if (expected.size() == 0) begin
      fail($sformatf("seq %0d delivered, nothing outstanding", data[11:4]));
      return;
    end
    if (!same_flit(expected[0], data)) begin
      fail($sformatf(
           "seq %0d delivered, expected seq %0d%s",
           data[11:4],
           expected[0].seq,
           expected[0].seq == data[11:4] ? " (payload differs)" : ""
           ));
      void'(expected.pop_front());
      return;
    end
    if (expected[0].damaged) begin
      recoveries++;
      if (cycle - expected[0].damaged_cycle > recovery_max)
        recovery_max = int'(cycle - expected[0].damaged_cycle);
    end
    void'(expected.pop_front());
    delivered++;
  endfunction

  always @(posedge clk) begin
    entry_t entry;
    cycle++;

    // Record sender flits
    // A beat accepted in the cycle of a clear is dropped by it, so flush after recording.
    if (accept_valid) begin
      if (accept_first) begin
        entry.seq = accept_seq;
        entry.data = '0;
        entry.orphan = 1'b0;
        entry.damaged = 1'b0;
        entry.damaged_cycle = 0;
        expected.push_back(entry);
        accepted++;
      end
      if (expected.size() > 0) expected[$].data[512*accept_index+:512] = accept_data;
    end
    if (sender_clear) flush();

    // Note the first damaged copy of an undelivered flit
    if (bad_copy) begin
      foreach (expected[i]) begin
        if (!expected[i].orphan && expected[i].seq == bad_copy_seq) begin
          if (!expected[i].damaged) begin
            expected[i].damaged = 1'b1;
            expected[i].damaged_cycle = cycle;
          end
          break;
        end
      end
    end

    // Collect delivered flits
    if (!receiver_rst_n || receiver_clear) begin
      beat = 0;
    end else if (rx_valid) begin
      if (rx_sof) beat = 0;
      if (rx_sof || beat > 0) begin
        flit[512*beat+:512] = rx_data;
        if (beat == 3) begin
          deliver(flit);
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  end

endmodule
