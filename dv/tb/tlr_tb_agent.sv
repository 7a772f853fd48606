// Packer and unpacker model

module tlr_tb_agent #(
    parameter string NAME = "agent"
) (
    input wire clk,
    input wire rst_n,

    // Packer
    output reg  [511:0] tx_data,
    output reg          tx_sof,
    output reg          tx_valid,
    input  wire         tx_ready,

    // Unpacker
    input wire [511:0] rx_data,
    input wire         rx_sof,
    input wire         rx_valid
);

  int errors = 0;
  string first_error = "";

  // Offer state
  int to_send = 0;
  bit always_offer = 1'b0;
  int max_gap = 6;
  int unmarked_left = 0;

  // Progress
  int sent_count = 0;
  int unmarked_taken = 0;
  int received_count = 0;
  int received_beats = 0;

  int beat = 0;
  int gap = 0;
  int beat_in = 0;

  initial begin
    tx_valid = 1'b0;
    tx_sof   = 1'b0;
    tx_data  = '0;
  end

  // Queue random flits
  task automatic start_random(input int flits, input bit offer_always);
    always_offer = offer_always;
    to_send += flits;
  endtask

  // Queue beats without a start mark ahead of the next flit
  task automatic offer_unmarked(input int beats);
    unmarked_left += beats;
  endtask

  task automatic wait_sent(input int count);
    while (sent_count < count) @(posedge clk);
  endtask

  function automatic bit [511:0] random_beat();
    bit [511:0] value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  // Offer beats
  always @(posedge clk) begin
    bit taken;
    taken = tx_valid && tx_ready && rst_n;

    if (taken) begin
      if (tx_sof) sent_count++;
      if (unmarked_left > 0 && beat == 0 && !tx_sof) begin
        unmarked_taken++;
        unmarked_left--;
      end else if (beat == 3) begin
        beat = 0;
        gap  = always_offer ? 0 : ($urandom_range(3) == 0 ? $urandom_range(max_gap) : 0);
      end else begin
        beat++;
      end
    end

    if (!tx_valid || taken) begin
      if (beat != 0 || unmarked_left > 0) begin
        tx_data  <= random_beat();
        tx_sof   <= 1'b0;
        tx_valid <= 1'b1;
      end else if (gap > 0) begin
        gap--;
        tx_valid <= 1'b0;
      end else if (to_send > 0) begin
        to_send--;
        tx_data  <= random_beat();
        tx_sof   <= 1'b1;
        tx_valid <= 1'b1;
      end else begin
        tx_valid <= 1'b0;
        tx_sof   <= 1'b0;
      end
    end
  end

  // Count delivered flits
  always @(posedge clk) begin
    if (rx_valid) begin
      received_beats++;
      if (rx_sof) beat_in = 1;
      else if (beat_in > 0) begin
        beat_in++;
        if (beat_in == 4) begin
          received_count++;
          beat_in = 0;
        end
      end
    end
  end

endmodule
