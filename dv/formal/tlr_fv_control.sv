// Control invariants of one end

module tlr_fv_control #(
    parameter        SEQ_W         = 4,
    parameter        WINDOW        = 4,
    parameter [15:0] HOLDOFF_RESET = 16'd0
) (
    input wire clk,
    input wire rst_n,

    // Link state and PHY
    input wire [2:0] link_state,
    input wire       link_activate,
    input wire       retrain_req,

    // Programmed values
    input wire [15:0] retry_timeout,
    input wire [19:0] init_timeout,

    // Retry machine
    input wire        retry_open,
    input wire        retry_pending,
    input wire        ack_seen,
    input wire [ 2:0] tries,
    input wire [ 1:0] retrains,
    input wire        retry_timer_run,
    input wire [15:0] retry_timer,
    input wire        halt,
    input wire        lrsm_fatal,

    // Init exchange and hold-off
    input wire        init_fresh,
    input wire        init_phase,
    input wire [19:0] init_timer,
    input wire [15:0] holdoff_count,
    input wire        holdoff,

    // Transmit head and output
    input wire       head_valid,
    input wire [2:0] head_src,
    input wire [1:0] head_beat,
    input wire       head_fresh,
    input wire head_inject,
    input wire head_poison,
    input wire out_poison,

    // Replay reads
    input wire replay_stopped,
    input wire write_open,

    // Receive verdict and delivery
    input wire       deliver_verdict,
    input wire       out_busy,
    input wire [1:0] out_beat,

    // Receive header of the flit under way
    input wire [      1:0] rx_beat,
    input wire [SEQ_W-1:0] rx_expected,
    input wire [SEQ_W-1:0] rx_head_seq,
    input wire             rx_in_order,
    input wire             rx_duplicate
);

  localparam [2:0] LINK_DOWN = 3'd0;
  localparam [2:0] LINK_INIT = 3'd1;
  localparam [2:0] LINK_ACTIVE = 3'd2;
  localparam [2:0] LINK_RETRAIN = 3'd3;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [2:0] SRC_NEW = 3'd4;
  localparam [2:0] SRC_IDLE = 3'd5;

  localparam [SEQ_W-1:0] DUP_MIN = (1 << SEQ_W) - WINDOW;

  wire [SEQ_W-1:0] rx_distance = rx_head_seq - rx_expected;

  // Note a retrain state whose request has already fallen
  reg stale_reg;

  always @(posedge clk) stale_reg <= rst_n && link_state == LINK_RETRAIN && !retrain_req;

  always @(posedge clk) begin
    if (rst_n) begin
      // Retry counts and timer
      i_tries : assert (tries <= 3'd4);
      i_retrains : assert (retrains <= 2'd2);
      if (retry_timer_run) i_retry_timer : assert (retry_timer <= retry_timeout && retry_open);
      if (!retry_open) i_retry_closed : assert (tries == 3'd0 && !ack_seen && !retry_pending);
      if (retry_pending) i_retry_pending : assert (tries < 3'd4 && !retry_timer_run);
      if (halt) i_halt : assert (link_state == LINK_FATAL || lrsm_fatal);
      if (link_state == LINK_ACTIVE && retry_open && !halt)
        i_retry_live : assert (retry_timer_run || retry_pending || retrain_req || link_activate);

      // Init timer and hold-off
      i_init_timer : assert (init_timer < init_timeout);
      i_holdoff_count : assert (holdoff_count <= HOLDOFF_RESET);
      if (holdoff_count != 16'd0) i_holdoff_flag : assert (holdoff);
      if (holdoff && link_state != LINK_FATAL) begin
        i_holdoff_state : assert ((link_state == LINK_DOWN || link_state == LINK_INIT) &&
            init_fresh && !init_phase && init_timer == 20'd0);
        i_holdoff_retry : assert (!retry_open && !retry_pending && !retry_timer_run &&
            !retrain_req && tries == 3'd0 && retrains == 2'd0 && !halt);
      end

      // Transmit head source
      i_head_src : assert (head_src <= SRC_IDLE);

      // No injected or poisoned flit on its way
      i_tx_clean : assert (!head_inject && !head_poison && !out_poison);

      // Replay reads stop only on an ECC error, and a flit that is being
      // written is still in the head
      i_replay_running : assert (!replay_stopped);
      if (link_state != LINK_FATAL)
        i_write_open : assert (write_open == (head_valid && head_src == SRC_NEW &&
            (head_fresh ? head_beat != 2'd0 : head_beat != 2'd3)));

      // Start a delivery with every deliver verdict
      if (link_state != LINK_FATAL && deliver_verdict)
        i_deliver_verdict : assert (out_busy && out_beat == 2'd0);

      // Judge a flit under way against the expected number, which moves
      // only when a flit ends
      if (rx_beat != 2'd0)
        i_rx_order : assert (rx_in_order == (rx_distance == 0) &&
            rx_duplicate == (rx_distance >= DUP_MIN));

      // Active link after a finished exchange
      if (link_state == LINK_ACTIVE) i_active_fresh : assert (!init_fresh);

      // Retrain state and request
      i_retrain_stale : assert (!(stale_reg && link_state == LINK_RETRAIN && !retrain_req));
    end
  end

endmodule

bind tlr_top tlr_fv_control #(
    .SEQ_W        (SEQ_W),
    .WINDOW       (WINDOW),
    .HOLDOFF_RESET(HOLDOFF_RESET)
) u_control (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_state     (link_state),
    .link_activate  (link_activate),
    .retrain_req    (phy_retrain_req),
    .retry_timeout  (retry_timeout),
    .init_timeout   (init_timeout),
    .retry_open     (u_lrsm.open_reg),
    .retry_pending  (u_lrsm.pending_reg),
    .ack_seen       (u_lrsm.ack_seen_reg),
    .tries          (u_lrsm.tries_reg),
    .retrains       (u_lrsm.retrains_reg),
    .retry_timer_run(u_lrsm.timer_run_reg),
    .retry_timer    (u_lrsm.timer_reg),
    .halt           (u_lrsm.halt_reg),
    .lrsm_fatal     (u_lrsm.fatal_reg),
    .init_fresh     (u_init.fresh_reg),
    .init_phase     (u_init.phase_reg),
    .init_timer     (u_init.timer_reg),
    .holdoff_count  (u_init.holdoff_count_reg),
    .holdoff        (u_init.holdoff_reg),
    .head_valid     (u_tx.head_valid_reg),
    .head_src       (u_tx.head_src_reg),
    .head_beat      (u_tx.head_beat_reg),
    .head_fresh     (u_tx.head_fresh_reg),
    .head_inject    (u_tx.head_inject_reg),
    .head_poison    (u_tx.head_poison_reg),
    .out_poison     (u_tx.out_poison_reg),
    .replay_stopped (u_rbuf.stopped_reg),
    .write_open     (u_rbuf.wr_open_reg),
    .deliver_verdict(u_rx.deliver_reg),
    .out_busy       (u_rx.out_busy_reg),
    .out_beat       (u_rx.out_beat_reg),
    .rx_beat        (u_rx.beat_reg),
    .rx_expected    (u_rx.expected_reg),
    .rx_head_seq    (u_rx.hdr_seq_reg),
    .rx_in_order    (u_rx.hdr_in_order_reg),
    .rx_duplicate   (u_rx.hdr_duplicate_reg)
);
