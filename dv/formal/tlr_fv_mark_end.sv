// Per-end invariants of the marked-flit proof

module tlr_fv_mark_end (
    input wire clk,
    input wire rst_n,

    input wire [2:0] link_state,
    input wire       link_activate,
    input wire       rewind_pending,

    // Transmit head and packer
    input wire         head_valid,
    input wire [  2:0] head_src,
    input wire [  1:0] head_beat,
    input wire [511:0] head_data,
    input wire [  1:0] in_count,
    input wire         skid_valid,
    input wire         skid_first,

    // Replay stream
    input wire [   2:0] fifo_count,
    input wire [   1:0] fifo_rd_index,
    input wire [   1:0] fifo_wr_index,
    input wire [2055:0] fifo_words,
    input wire [   1:0] rd_beat,
    input wire          corr_valid,
    input wire          corr_sof,
    input wire [ 511:0] corr_data,
    input wire          sram_valid,
    input wire          sram_sof,

    // SRAM model
    input wire         ram_lo_first,
    input wire [ 39:0] ram_hi_read,
    input wire [159:0] ram_hi_words
);

  localparam ENTRY_W = 514;
  localparam [2:0] LINK_ACTIVE = 3'd2;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [2:0] SRC_REPLAY = 3'd3;
  localparam [2:0] SRC_NEW = 3'd4;

  // Link state
  always @(posedge clk) begin
    if (rst_n) begin
      if (link_activate)
        i_activate : assert (link_state == LINK_ACTIVE || link_state == LINK_FATAL);
      i_state : assert (link_state <= LINK_FATAL);
    end
  end

  // Keep the payload zero outside the header, as the buffer model requires
  wire [3:0] fifo_first;

  genvar entry;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_zero
      wire [ENTRY_W-1:0] word = fifo_words[entry*ENTRY_W+:ENTRY_W];

      assign fifo_first[entry] = word[512];

      always @(posedge clk) begin
        if (rst_n) begin
          i_fifo_high : assert (word[511:40] == 472'd0);
          i_ram_high : assert (ram_hi_words[entry*40+:40] == 40'd0);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      i_head_high : assert (head_data[511:40] == 472'd0);
      if (head_valid && head_src == SRC_NEW && head_beat != 2'd0)
        i_head_body : assert (head_data[39:0] == 40'd0);
      i_ram_read_high : assert (ram_hi_read == 40'd0);
      i_corr_high : assert (corr_data[511:40] == 472'd0);
      if (!corr_sof) i_corr_body : assert (corr_data[39:0] == 40'd0);
      if (sram_valid) i_sram_first : assert (sram_sof == ram_lo_first);
    end
  end

  // Keep the replay stream in step with its flit beats
  wire replay_head = head_valid && head_src == SRC_REPLAY && head_beat != 2'd3;
  wire [1:0] stream_beat = replay_head ? head_beat + 2'd1 : 2'd0;
  wire [1:0] corr_beat = stream_beat + fifo_count[1:0];
  wire [1:0] sram_beat = corr_beat + {1'b0, corr_valid};
  wire [1:0] issue_beat = sram_beat + {1'b0, sram_valid};
  wire stream_live = link_state == LINK_ACTIVE && !rewind_pending;

  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_stream
      wire [1:0] index = fifo_rd_index + entry;
      wire [1:0] beat = stream_beat + entry;

      always @(posedge clk) begin
        if (rst_n && stream_live && entry < fifo_count) begin
          i_stream_fifo : assert (fifo_first[index] == (beat == 2'd0));
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      i_stream_fill : assert (fifo_count <= 3'd4);
      i_fifo_index : assert (fifo_wr_index == fifo_rd_index + fifo_count[1:0]);
      if (stream_live) begin
        i_stream_issue : assert (rd_beat == issue_beat);
        if (corr_valid) i_stream_corr : assert (corr_sof == (corr_beat == 2'd0));
        if (sram_valid) i_stream_sram : assert (sram_sof == (sram_beat == 2'd0));
      end
    end
  end

  // Keep the packer beats in step with the flit in the head
  wire new_open = head_valid && head_src == SRC_NEW && head_beat != 2'd3;
  wire [1:0] new_beat = new_open ? head_beat + 2'd1 : 2'd0;

  always @(posedge clk) begin
    if (rst_n && link_state != LINK_FATAL) begin
      i_packer_count : assert (in_count == new_beat + {1'b0, skid_valid});
      if (skid_valid) i_packer_skid : assert (skid_first == (new_beat == 2'd0));
    end
  end

endmodule

bind tlr_top tlr_fv_mark_end u_mark_end (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_state    (link_state),
    .link_activate (link_activate),
    .rewind_pending(rewind_pending),
    .head_valid    (u_tx.head_valid_reg),
    .head_src      (u_tx.head_src_reg),
    .head_beat     (u_tx.head_beat_reg),
    .head_data     (u_tx.head_data_reg),
    .in_count      (u_tx.in_count_reg),
    .skid_valid    (u_tx.skid_valid_reg),
    .skid_first    (u_tx.skid_first_reg),
    .fifo_count    (u_rbuf.u_fifo.count_reg),
    .fifo_rd_index (u_rbuf.u_fifo.rd_index_reg),
    .fifo_wr_index (u_rbuf.u_fifo.wr_index_reg),
    .fifo_words    ({
      u_rbuf.u_fifo.mem_reg[3],
      u_rbuf.u_fifo.mem_reg[2],
      u_rbuf.u_fifo.mem_reg[1],
      u_rbuf.u_fifo.mem_reg[0]
    }),
    .rd_beat       (u_rbuf.rd_beat_reg),
    .corr_valid    (u_rbuf.corr_valid_reg),
    .corr_sof      (u_rbuf.corr_sof_reg),
    .corr_data     (u_rbuf.corr_data_reg),
    .sram_valid    (u_rbuf.sram_valid_reg),
    .sram_sof      (u_rbuf.sram_sof_reg),
    .ram_lo_first  (u_rbuf.u_sram.u_data_lo.rd_first_reg),
    .ram_hi_read   (u_rbuf.u_sram.u_data_hi.rd_keep_reg),
    .ram_hi_words  ({
      u_rbuf.u_sram.u_data_hi.mem[3],
      u_rbuf.u_sram.u_data_hi.mem[2],
      u_rbuf.u_sram.u_data_hi.mem[1],
      u_rbuf.u_sram.u_data_hi.mem[0]
    })
);
