// Replay buffer acknowledge harness

module tlr_fv_rbuf (
    input wire clk,
    input wire rst_n,
    input wire link_reset,
    input wire halt,

    input wire       wr_en,
    input wire       wr_first,
    input wire [1:0] wr_beat,

    input wire       ack_valid,
    input wire [3:0] ack_seq,

    input wire       rewind,
    input wire [3:0] rewind_seq,
    input wire       replay_pop
);

  localparam SEQ_W = 4;
  localparam WINDOW = 4;

  // Start in reset
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  wire [SEQ_W-1:0] wr_ptr;
  wire [SEQ_W-1:0] ack_ptr;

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
      .wr_data          (512'd0),
      .wr_ptr           (wr_ptr),
      .ack_ptr          (ack_ptr),
      .window_full      (),
      .ack_valid        (ack_valid),
      .ack_seq          (ack_seq),
      .ack_error        (),
      .rewind           (rewind),
      .rewind_seq       (rewind_seq),
      .replay_active    (),
      .replay_valid     (),
      .replay_data      (),
      .replay_sof       (),
      .replay_poison    (),
      .replay_pop       (replay_pop),
      .inject_ecc_single(1'b0),
      .inject_ecc_double(1'b0),
      .ecc_injected     (),
      .ecc_corrected    (),
      .ecc_uncorrectable(),
      .ecc_seq          ()
  );

  // Keep the previous cycle
  reg live_reg = 1'b0;
  reg ack_valid_reg;
  reg [SEQ_W-1:0] ack_seq_reg;
  reg [SEQ_W-1:0] ack_ptr_reg;
  reg [SEQ_W-1:0] wr_ptr_reg;

  always @(posedge clk) begin
    live_reg <= rst_n && !link_reset;
    ack_valid_reg <= ack_valid;
    ack_seq_reg <= ack_seq;
    ack_ptr_reg <= ack_ptr;
    wr_ptr_reg <= wr_ptr;
  end

  // Free entries only up to an acknowledged number that was outstanding
  wire [SEQ_W-1:0] acked_span = ack_seq_reg - ack_ptr_reg;
  wire [SEQ_W-1:0] sent_span = wr_ptr_reg - ack_ptr_reg;
  wire freed = ack_ptr != ack_ptr_reg;
  wire covered = ack_valid_reg && ack_ptr == ack_seq_reg + 1'b1 && acked_span < sent_span;

  always @(posedge clk) begin
    if (started && live_reg && rst_n && !link_reset) begin
      p3_ack_covers : assert (!freed || covered);
    end
  end

endmodule
