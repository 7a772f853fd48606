// Flit CRC monitor

module tlr_tb_crc #(
    parameter string NAME = "crc",
    parameter bit ALLOW_CUT = 1'b1
) (
    input wire         clk,
    input wire         rst_n,
    input wire [511:0] data,
    input wire         sof,
    input wire         valid
);

  import "DPI-C" function int tlr_crc32(
    input bit [2047:0] flit,
    input int bytes
  );

  int errors = 0;
  string first_error = "";
  int checked = 0;
  int inverted = 0;
  int cut = 0;
  bit allow_inverted = 1'b0;

  // One flit with a zeroed uncorrectable word may carry an inverted CRC
  bit allow_zeroed = 1'b0;
  bit [7:0] zeroed_seq = '0;
  int zeroed_beat = 0;
  int zeroed_lane = 0;

  bit [2047:0] flit;
  int beat = 0;
  bit in_flit = 1'b0;
  longint cycle = 0;

  function automatic void fail(string message);
    $display("[cycle %0d] ERROR %s: %s", cycle, NAME, message);
    if (errors == 0) first_error = {NAME, ": ", message};
    errors++;
  endfunction

  function automatic void expect_uncorrectable(int seq, int beat, int lane);
    allow_zeroed = 1'b1;
    zeroed_seq   = 8'(seq);
    zeroed_beat  = beat;
    zeroed_lane  = lane;
  endfunction

  // Match the flit that carries the declared zeroed word
  function automatic bit zeroed_flit();
    bit header_zero;
    header_zero = zeroed_beat == 0 && zeroed_lane == 0;

    // Leave out the acknowledge stamped into a zeroed header word
    if (!allow_zeroed || (flit[512*zeroed_beat+64*zeroed_lane+:64] &
                          (header_zero ? ~64'h1F_F000 : ~64'h0)) != 0)
      return 1'b0;
    return header_zero || (flit[3:0] == 4'd1 && flit[11:4] == zeroed_seq);
  endfunction

  // Check one whole flit against zlib
  function automatic void check_flit();
    bit [31:0] expected;
    bit [31:0] carried;
    expected = tlr_crc32(flit, 252);
    carried  = flit[2047-:32];
    checked++;
    if (carried == expected) return;
    if (carried == ~expected) begin
      inverted++;
      if (zeroed_flit()) begin
        allow_zeroed = 1'b0;
        return;
      end
      if (!allow_inverted)
        fail($sformatf("flit type %0d seq %0d carries an inverted CRC", flit[3:0], flit[11:4]));
      return;
    end
    fail($sformatf(
         "flit type %0d seq %0d CRC %08h, zlib gives %08h", flit[3:0], flit[11:4], carried, expected
         ));
  endfunction

  // Frame beats into flits
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (in_flit) cut++;
      in_flit <= 1'b0;
      beat <= 0;
    end else if (valid) begin
      if (sof) begin
        if (in_flit) begin
          cut++;
          if (!ALLOW_CUT) fail($sformatf("start mark on beat %0d", beat));
        end
        flit[511:0] = data;
        in_flit <= 1'b1;
        beat <= 1;
      end else if (!in_flit) begin
        fail("beat without a start mark where a flit must begin");
      end else begin
        flit[512*beat+:512] = data;
        if (beat == 3) begin
          check_flit();
          in_flit <= 1'b0;
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end
    end
  end

endmodule
