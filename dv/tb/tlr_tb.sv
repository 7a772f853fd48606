// Back-to-back testbench

module tlr_tb;

  localparam int WINDOW = 64;

  bit clk = 1'b0;
  bit rst_n_a = 1'b0;
  bit rst_n_b = 1'b0;
  longint cycle = 0;
  longint watchdog = 2_000_000;
  string test_name = "";
  bit test_failed = 1'b0;
  string fail_reason = "";
  bit finishing = 1'b0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // End A
  wire [511:0] tx_data_a;
  wire         tx_sof_a;
  wire         tx_valid_a;
  wire         tx_ready_a;
  wire [511:0] phy_tx_data_a;
  wire         phy_tx_sof_a;
  wire         phy_tx_valid_a;
  wire         phy_tx_ready_a;
  wire [511:0] phy_rx_data_a;
  wire         phy_rx_sof_a;
  wire         phy_rx_valid_a;
  wire [511:0] rx_data_a;
  wire         rx_sof_a;
  wire         rx_valid_a;
  wire         link_up_a;
  wire         retrain_done_a;
  wire         retrain_req_a;
  wire         apb_psel_a;
  wire         apb_penable_a;
  wire         apb_pwrite_a;
  wire [ 11:0] apb_paddr_a;
  wire [ 31:0] apb_pwdata_a;
  wire [  3:0] apb_pstrb_a;
  wire [  2:0] apb_pprot_a;
  wire [ 31:0] apb_prdata_a;
  wire         apb_pready_a;
  wire         apb_pslverr_a;
  wire         irq_a;

  // End B
  wire [511:0] tx_data_b;
  wire         tx_sof_b;
  wire         tx_valid_b;
  wire         tx_ready_b;
  wire [511:0] phy_tx_data_b;
  wire         phy_tx_sof_b;
  wire         phy_tx_valid_b;
  wire         phy_tx_ready_b;
  wire [511:0] phy_rx_data_b;
  wire         phy_rx_sof_b;
  wire         phy_rx_valid_b;
  wire [511:0] rx_data_b;
  wire         rx_sof_b;
  wire         rx_valid_b;
  wire         link_up_b;
  wire         retrain_done_b;
  wire         retrain_req_b;
  wire         apb_psel_b;
  wire         apb_penable_b;
  wire         apb_pwrite_b;
  wire [ 11:0] apb_paddr_b;
  wire [ 31:0] apb_pwdata_b;
  wire [  3:0] apb_pstrb_b;
  wire [  2:0] apb_pprot_b;
  wire [ 31:0] apb_prdata_b;
  wire         apb_pready_b;
  wire         apb_pslverr_b;
  wire         irq_b;

  // Channel and model links
  wire         flush_ab;
  wire         flush_ba;
  wire         mark_ab;
  wire         mark_ba;
  wire         bad_copy_ab;
  wire [  7:0] bad_copy_seq_ab;
  wire         bad_copy_ba;
  wire [  7:0] bad_copy_seq_ba;
  wire         active_a;
  wire         active_b;
  wire         clear_a;
  wire         clear_b;
  wire [  7:0] wr_ptr_a;
  wire [  7:0] wr_ptr_b;
  wire [  7:0] ack_seen_a;
  wire [  7:0] ack_seen_b;
  wire         request_wrap_a;
  wire         request_wrap_b;
  wire         accept_valid_a;
  wire         accept_first_a;
  wire [  1:0] accept_index_a;
  wire [  7:0] accept_seq_a;
  wire [511:0] accept_data_a;
  wire         accept_valid_b;
  wire         accept_first_b;
  wire [  1:0] accept_index_b;
  wire [  7:0] accept_seq_b;
  wire [511:0] accept_data_b;

  // Devices under test
  tlr_top u_a (
      .clk             (clk),
      .rst_n           (rst_n_a),
      .s_tx_data       (tx_data_a),
      .s_tx_sof        (tx_sof_a),
      .s_tx_valid      (tx_valid_a),
      .s_tx_ready      (tx_ready_a),
      .m_phy_tx_data   (phy_tx_data_a),
      .m_phy_tx_sof    (phy_tx_sof_a),
      .m_phy_tx_valid  (phy_tx_valid_a),
      .m_phy_tx_ready  (phy_tx_ready_a),
      .s_phy_rx_data   (phy_rx_data_a),
      .s_phy_rx_sof    (phy_rx_sof_a),
      .s_phy_rx_valid  (phy_rx_valid_a),
      .m_rx_data       (rx_data_a),
      .m_rx_sof        (rx_sof_a),
      .m_rx_valid      (rx_valid_a),
      .phy_link_up     (link_up_a),
      .phy_retrain_done(retrain_done_a),
      .phy_retrain_req (retrain_req_a),
      .s_apb_psel      (apb_psel_a),
      .s_apb_penable   (apb_penable_a),
      .s_apb_pwrite    (apb_pwrite_a),
      .s_apb_paddr     (apb_paddr_a),
      .s_apb_pwdata    (apb_pwdata_a),
      .s_apb_pstrb     (apb_pstrb_a),
      .s_apb_pprot     (apb_pprot_a),
      .s_apb_prdata    (apb_prdata_a),
      .s_apb_pready    (apb_pready_a),
      .s_apb_pslverr   (apb_pslverr_a),
      .irq             (irq_a)
  );

  tlr_top u_b (
      .clk             (clk),
      .rst_n           (rst_n_b),
      .s_tx_data       (tx_data_b),
      .s_tx_sof        (tx_sof_b),
      .s_tx_valid      (tx_valid_b),
      .s_tx_ready      (tx_ready_b),
      .m_phy_tx_data   (phy_tx_data_b),
      .m_phy_tx_sof    (phy_tx_sof_b),
      .m_phy_tx_valid  (phy_tx_valid_b),
      .m_phy_tx_ready  (phy_tx_ready_b),
      .s_phy_rx_data   (phy_rx_data_b),
      .s_phy_rx_sof    (phy_rx_sof_b),
      .s_phy_rx_valid  (phy_rx_valid_b),
      .m_rx_data       (rx_data_b),
      .m_rx_sof        (rx_sof_b),
      .m_rx_valid      (rx_valid_b),
      .phy_link_up     (link_up_b),
      .phy_retrain_done(retrain_done_b),
      .phy_retrain_req (retrain_req_b),
      .s_apb_psel      (apb_psel_b),
      .s_apb_penable   (apb_penable_b),
      .s_apb_pwrite    (apb_pwrite_b),
      .s_apb_paddr     (apb_paddr_b),
      .s_apb_pwdata    (apb_pwdata_b),
      .s_apb_pstrb     (apb_pstrb_b),
      .s_apb_pprot     (apb_pprot_b),
      .s_apb_prdata    (apb_prdata_b),
      .s_apb_pready    (apb_pready_b),
      .s_apb_pslverr   (apb_pslverr_b),
      .irq             (irq_b)
  );

  // PHY and channels
  tlr_tb_phy u_phy (
      .clk           (clk),
      .rst_n_a       (rst_n_a),
      .rst_n_b       (rst_n_b),
      .retrain_req_a (retrain_req_a),
      .retrain_req_b (retrain_req_b),
      .link_up_a     (link_up_a),
      .link_up_b     (link_up_b),
      .retrain_done_a(retrain_done_a),
      .retrain_done_b(retrain_done_b),
      .tx_ready_a    (phy_tx_ready_a),
      .tx_ready_b    (phy_tx_ready_b),
      .flush_ab      (flush_ab),
      .flush_ba      (flush_ba)
  );

  tlr_tb_channel #(
      .NAME("chan_ab")
  ) u_chan_ab (
      .clk         (clk),
      .flush       (flush_ab),
      .in_data     (phy_tx_data_a),
      .in_sof      (phy_tx_sof_a),
      .in_valid    (phy_tx_valid_a && phy_tx_ready_a && rst_n_a),
      .in_ready    (phy_tx_ready_a),
      .out_data    (phy_rx_data_b),
      .out_sof     (phy_rx_sof_b),
      .out_valid   (phy_rx_valid_b),
      .out_mark    (mark_ab),
      .bad_copy    (bad_copy_ab),
      .bad_copy_seq(bad_copy_seq_ab)
  );

  tlr_tb_channel #(
      .NAME("chan_ba")
  ) u_chan_ba (
      .clk         (clk),
      .flush       (flush_ba),
      .in_data     (phy_tx_data_b),
      .in_sof      (phy_tx_sof_b),
      .in_valid    (phy_tx_valid_b && phy_tx_ready_b && rst_n_b),
      .in_ready    (phy_tx_ready_b),
      .out_data    (phy_rx_data_a),
      .out_sof     (phy_rx_sof_a),
      .out_valid   (phy_rx_valid_a),
      .out_mark    (mark_ba),
      .bad_copy    (bad_copy_ba),
      .bad_copy_seq(bad_copy_seq_ba)
  );

  // Packers and unpackers
  tlr_tb_agent #(
      .NAME("agent_a")
  ) u_agent_a (
      .clk     (clk),
      .rst_n   (rst_n_a),
      .tx_data (tx_data_a),
      .tx_sof  (tx_sof_a),
      .tx_valid(tx_valid_a),
      .tx_ready(tx_ready_a),
      .rx_data (rx_data_a),
      .rx_sof  (rx_sof_a),
      .rx_valid(rx_valid_a)
  );

  tlr_tb_agent #(
      .NAME("agent_b")
  ) u_agent_b (
      .clk     (clk),
      .rst_n   (rst_n_b),
      .tx_data (tx_data_b),
      .tx_sof  (tx_sof_b),
      .tx_valid(tx_valid_b),
      .tx_ready(tx_ready_b),
      .rx_data (rx_data_b),
      .rx_sof  (rx_sof_b),
      .rx_valid(rx_valid_b)
  );

  // Register masters
  tlr_tb_apb u_apb_a (
      .clk          (clk),
      .s_apb_psel   (apb_psel_a),
      .s_apb_penable(apb_penable_a),
      .s_apb_pwrite (apb_pwrite_a),
      .s_apb_paddr  (apb_paddr_a),
      .s_apb_pwdata (apb_pwdata_a),
      .s_apb_pstrb  (apb_pstrb_a),
      .s_apb_pprot  (apb_pprot_a),
      .s_apb_prdata (apb_prdata_a),
      .s_apb_pready (apb_pready_a),
      .s_apb_pslverr(apb_pslverr_a)
  );

  tlr_tb_apb u_apb_b (
      .clk          (clk),
      .s_apb_psel   (apb_psel_b),
      .s_apb_penable(apb_penable_b),
      .s_apb_pwrite (apb_pwrite_b),
      .s_apb_paddr  (apb_paddr_b),
      .s_apb_pwdata (apb_pwdata_b),
      .s_apb_pstrb  (apb_pstrb_b),
      .s_apb_pprot  (apb_pprot_b),
      .s_apb_prdata (apb_prdata_b),
      .s_apb_pready (apb_pready_b),
      .s_apb_pslverr(apb_pslverr_b)
  );

  // Reference models
  tlr_ref_end #(
      .NAME  ("ref_a"),
      .WINDOW(WINDOW)
  ) u_ref_a (
      .clk            (clk),
      .rst_n          (rst_n_a),
      .s_tx_data      (tx_data_a),
      .s_tx_sof       (tx_sof_a),
      .s_tx_valid     (tx_valid_a),
      .s_tx_ready     (tx_ready_a),
      .m_phy_tx_data  (phy_tx_data_a),
      .m_phy_tx_sof   (phy_tx_sof_a),
      .m_phy_tx_valid (phy_tx_valid_a),
      .m_phy_tx_ready (phy_tx_ready_a),
      .s_phy_rx_data  (phy_rx_data_a),
      .s_phy_rx_sof   (phy_rx_sof_a),
      .s_phy_rx_valid (phy_rx_valid_a),
      .s_phy_rx_mark  (mark_ba),
      .m_rx_data      (rx_data_a),
      .m_rx_sof       (rx_sof_a),
      .m_rx_valid     (rx_valid_a),
      .phy_link_up    (link_up_a),
      .phy_retrain_req(retrain_req_a),
      .s_apb_psel     (apb_psel_a),
      .s_apb_penable  (apb_penable_a),
      .s_apb_pwrite   (apb_pwrite_a),
      .s_apb_paddr    (apb_paddr_a),
      .s_apb_pwdata   (apb_pwdata_a),
      .s_apb_pstrb    (apb_pstrb_a),
      .s_apb_prdata   (apb_prdata_a),
      .s_apb_pready   (apb_pready_a),
      .accept_valid   (accept_valid_a),
      .accept_first   (accept_first_a),
      .accept_index   (accept_index_a),
      .accept_seq     (accept_seq_a),
      .accept_data    (accept_data_a),
      .clear          (clear_a),
      .active         (active_a),
      .wr_ptr         (wr_ptr_a),
      .ack_seen       (ack_seen_a),
      .request_across_wrap(request_wrap_a)
  );

  tlr_ref_end #(
      .NAME  ("ref_b"),
      .WINDOW(WINDOW)
  ) u_ref_b (
      .clk            (clk),
      .rst_n          (rst_n_b),
      .s_tx_data      (tx_data_b),
      .s_tx_sof       (tx_sof_b),
      .s_tx_valid     (tx_valid_b),
      .s_tx_ready     (tx_ready_b),
      .m_phy_tx_data  (phy_tx_data_b),
      .m_phy_tx_sof   (phy_tx_sof_b),
      .m_phy_tx_valid (phy_tx_valid_b),
      .m_phy_tx_ready (phy_tx_ready_b),
      .s_phy_rx_data  (phy_rx_data_b),
      .s_phy_rx_sof   (phy_rx_sof_b),
      .s_phy_rx_valid (phy_rx_valid_b),
      .s_phy_rx_mark  (mark_ab),
      .m_rx_data      (rx_data_b),
      .m_rx_sof       (rx_sof_b),
      .m_rx_valid     (rx_valid_b),
      .phy_link_up    (link_up_b),
      .phy_retrain_req(retrain_req_b),
      .s_apb_psel     (apb_psel_b),
      .s_apb_penable  (apb_penable_b),
      .s_apb_pwrite   (apb_pwrite_b),
      .s_apb_paddr    (apb_paddr_b),
      .s_apb_pwdata   (apb_pwdata_b),
      .s_apb_pstrb    (apb_pstrb_b),
      .s_apb_prdata   (apb_prdata_b),
      .s_apb_pready   (apb_pready_b),
      .accept_valid   (accept_valid_b),
      .accept_first   (accept_first_b),
      .accept_index   (accept_index_b),
      .accept_seq     (accept_seq_b),
      .accept_data    (accept_data_b),
      .clear          (clear_b),
      .active         (active_b),
      .wr_ptr         (wr_ptr_b),
      .ack_seen       (ack_seen_b),
      .request_across_wrap(request_wrap_b)
  );

  // Scoreboards
  tlr_tb_scoreboard #(
      .NAME("sb_ab")
  ) u_sb_ab (
      .clk           (clk),
      .accept_valid  (accept_valid_a),
      .accept_first  (accept_first_a),
      .accept_index  (accept_index_a),
      .accept_seq    (accept_seq_a),
      .accept_data   (accept_data_a),
      .sender_clear  (clear_a),
      .receiver_rst_n(rst_n_b),
      .receiver_clear(clear_b),
      .rx_data       (rx_data_b),
      .rx_sof        (rx_sof_b),
      .rx_valid      (rx_valid_b),
      .bad_copy      (bad_copy_ab),
      .bad_copy_seq  (bad_copy_seq_ab)
  );

  tlr_tb_scoreboard #(
      .NAME("sb_ba")
  ) u_sb_ba (
      .clk           (clk),
      .accept_valid  (accept_valid_b),
      .accept_first  (accept_first_b),
      .accept_index  (accept_index_b),
      .accept_seq    (accept_seq_b),
      .accept_data   (accept_data_b),
      .sender_clear  (clear_b),
      .receiver_rst_n(rst_n_a),
      .receiver_clear(clear_a),
      .rx_data       (rx_data_a),
      .rx_sof        (rx_sof_a),
      .rx_valid      (rx_valid_a),
      .bad_copy      (bad_copy_ba),
      .bad_copy_seq  (bad_copy_seq_ba)
  );

  // CRC monitors
  tlr_tb_crc #(
      .NAME("crc_phy_tx_a")
  ) u_crc_phy_tx_a (
      .clk  (clk),
      .rst_n(rst_n_a),
      .data (phy_tx_data_a),
      .sof  (phy_tx_sof_a),
      .valid(phy_tx_valid_a && phy_tx_ready_a)
  );

  tlr_tb_crc #(
      .NAME("crc_phy_tx_b")
  ) u_crc_phy_tx_b (
      .clk  (clk),
      .rst_n(rst_n_b),
      .data (phy_tx_data_b),
      .sof  (phy_tx_sof_b),
      .valid(phy_tx_valid_b && phy_tx_ready_b)
  );

  tlr_tb_crc #(
      .NAME("crc_rx_a")
  ) u_crc_rx_a (
      .clk  (clk),
      .rst_n(rst_n_a),
      .data (rx_data_a),
      .sof  (rx_sof_a),
      .valid(rx_valid_a)
  );

  tlr_tb_crc #(
      .NAME("crc_rx_b")
  ) u_crc_rx_b (
      .clk  (clk),
      .rst_n(rst_n_b),
      .data (rx_data_b),
      .sof  (rx_sof_b),
      .valid(rx_valid_b)
  );

  // Collect errors from every checker
  function automatic int checker_errors(output string first);
    int total;
    first = "";
    total = u_ref_a.errors + u_ref_b.errors + u_sb_ab.errors + u_sb_ba.errors +
        u_crc_phy_tx_a.errors + u_crc_phy_tx_b.errors + u_crc_rx_a.errors + u_crc_rx_b.errors +
        u_chan_ab.errors + u_chan_ba.errors + u_phy.errors + u_agent_a.errors + u_agent_b.errors;
    if (u_phy.errors > 0) first = u_phy.first_error;
    else if (u_chan_ab.errors > 0) first = u_chan_ab.first_error;
    else if (u_chan_ba.errors > 0) first = u_chan_ba.first_error;
    else if (u_ref_a.errors > 0) first = u_ref_a.first_error;
    else if (u_ref_b.errors > 0) first = u_ref_b.first_error;
    else if (u_crc_phy_tx_a.errors > 0) first = u_crc_phy_tx_a.first_error;
    else if (u_crc_phy_tx_b.errors > 0) first = u_crc_phy_tx_b.first_error;
    else if (u_crc_rx_a.errors > 0) first = u_crc_rx_a.first_error;
    else if (u_crc_rx_b.errors > 0) first = u_crc_rx_b.first_error;
    else if (u_sb_ab.errors > 0) first = u_sb_ab.first_error;
    else if (u_sb_ba.errors > 0) first = u_sb_ba.first_error;
    else if (u_agent_a.errors > 0) first = u_agent_a.first_error;
    else if (u_agent_b.errors > 0) first = u_agent_b.first_error;
    return total;
  endfunction

  // Record a test failure, keeping the first reason
  function automatic void tb_fail(string reason);
    $display("[cycle %0d] ERROR %s", cycle, reason);
    if (!test_failed) fail_reason = reason;
    test_failed = 1'b1;
  endfunction

  function automatic string metric_value(int value);
    return value < 0 ? "na" : $sformatf("%0d", value);
  endfunction

  function automatic int max2(int first, int second);
    return first > second ? first : second;
  endfunction

  // Fill per direction
  // A slot is four cycles with the sender's m_phy_tx_ready high inside the window. A filled slot
  // is a protocol flit delivered at the far m_rx whose delivered copy started inside the window.
  bit fill_used = 1'b0;
  int single_recovery_max = -1;
  int single_recovery_count = -1;

  function automatic void fill_start();
    u_chan_ab.window_start();
    u_chan_ba.window_start();
    u_ref_a.fill_delivered = 0;
    u_ref_b.fill_delivered = 0;
    fill_used = 1'b1;
    $display("[cycle %0d] fill window opened", cycle);
  endfunction

  function automatic void fill_stop();
    u_chan_ab.window_stop();
    u_chan_ba.window_stop();
    $display("[cycle %0d] fill window closed", cycle);
  endfunction

  function automatic longint fill_slots(bit b_to_a);
    return (b_to_a ? u_chan_ba.ready_cycles : u_chan_ab.ready_cycles) / 4;
  endfunction

  function automatic longint fill_flits(bit b_to_a);
    return b_to_a ? u_ref_a.fill_delivered : u_ref_b.fill_delivered;
  endfunction

  function automatic longint fill_errors(bit b_to_a);
    return b_to_a ? u_chan_ba.window_damaged : u_chan_ab.window_damaged;
  endfunction

  function automatic real fill_percent(bit b_to_a);
    longint slots;
    slots = fill_slots(b_to_a);
    return slots == 0 ? 0.0 : 100.0 * real'(fill_flits(b_to_a)) / real'(slots);
  endfunction

  // Report both directions and fail either below a target
  function automatic void fill_check(string what, real target);
    for (int b_to_a = 0; b_to_a < 2; b_to_a++) begin
      $display("%s: fill %s %0.2f%%, %0d flits in %0d slots, %0d damaged flits", what,
               b_to_a ? "B to A" : "A to B", fill_percent(b_to_a), fill_flits(b_to_a),
               fill_slots(b_to_a), fill_errors(b_to_a));
      if (fill_slots(b_to_a) == 0) tb_fail($sformatf("%s: no fill slot measured", what));
      else if (fill_percent(b_to_a) < target)
        tb_fail($sformatf(
                "%s: fill %s %0.2f%% below %0.0f%%",
                what,
                b_to_a ? "B to A" : "A to B",
                fill_percent(b_to_a),
                target
                ));
    end
  endfunction

  // Print the measurements and the verdict, then stop
  function automatic void end_test();
    string first;
    finishing = 1'b1;
    if (checker_errors(first) > 0 && !test_failed) tb_fail(first);

    $display("METRIC tx_latency_max %s", metric_value(max2(u_ref_a.tx_latency_max,
                                                           u_ref_b.tx_latency_max)));
    $display("METRIC rx_latency_max %s", metric_value(max2(u_ref_a.rx_latency_max,
                                                           u_ref_b.rx_latency_max)));
    if (single_recovery_count >= 0) begin
      $display("METRIC retry_recovery_max %s", metric_value(single_recovery_max));
      $display("METRIC recovery_samples %0d", single_recovery_count);
    end else begin
      $display("METRIC retry_recovery_max %s", metric_value(max2(u_sb_ab.recovery_max,
                                                                 u_sb_ba.recovery_max)));
      $display("METRIC recovery_samples %0d", u_sb_ab.recoveries + u_sb_ba.recoveries);
    end
    if (fill_used) begin
      $display("METRIC fill_ab %0.2f", fill_percent(1'b0));
      $display("METRIC fill_ba %0.2f", fill_percent(1'b1));
      $display("METRIC fill_slots_ab %0d", fill_slots(1'b0));
      $display("METRIC fill_slots_ba %0d", fill_slots(1'b1));
      $display("METRIC fill_errors_ab %0d", fill_errors(1'b0));
      $display("METRIC fill_errors_ba %0d", fill_errors(1'b1));
    end
    $display("METRIC flits_ab %0d", u_sb_ab.delivered);
    $display("METRIC flits_ba %0d", u_sb_ba.delivered);
    $display("METRIC cycles %0d", cycle);

    if (test_failed) $display("TEST FAILED %s: %s", test_name, fail_reason);
    else $display("TEST PASSED %s", test_name);
    $finish;
  endfunction

  // Stop at the first checker error
  always @(posedge clk) begin
    string first;
    if (!finishing && checker_errors(first) > 0) begin
      tb_fail(first);
      end_test();
    end
  end

  // Stop a test that runs too long
  always @(posedge clk) begin
    if (!finishing && cycle >= watchdog) begin
      tb_fail($sformatf("watchdog expired after %0d cycles", watchdog));
      end_test();
    end
  end

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Pulse the resets of both ends, or of one end
  task automatic tb_reset_both();
    int cycles;
    cycles = $urandom_range(8, 2);
    @(posedge clk);
    rst_n_a <= 1'b0;
    rst_n_b <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n_a <= 1'b1;
    rst_n_b <= 1'b1;
  endtask

  task automatic tb_reset_end(input bit end_b, input int cycles);
    @(posedge clk);
    if (end_b) rst_n_b <= 1'b0;
    else rst_n_a <= 1'b0;
    repeat (cycles) @(posedge clk);
    if (end_b) rst_n_b <= 1'b1;
    else rst_n_a <= 1'b1;
  endtask

  // Wait until both ends send flits other than init flits
  task automatic wait_link_active(input int timeout_cycles);
    int waited = 0;
    while (!(active_a && active_b) && waited < timeout_cycles) begin
      @(posedge clk);
      waited++;
    end
    if (!(active_a && active_b)) begin
      tb_fail($sformatf(
              "link not active after %0d cycles (A %0d, B %0d)", timeout_cycles, active_a, active_b
              ));
      return;
    end
    $display("[cycle %0d] link active", cycle);

    // Confirm with LINK_STATUS
    check_link_state(1'b0, 2);
    check_link_state(1'b1, 2);
  endtask

  // Read LINK_STATUS.STATE of one end
  task automatic check_link_state(input bit end_b, input int state);
    logic [31:0] status;
    bit slverr;
    if (end_b) u_apb_b.read(12'h010, status, slverr);
    else u_apb_a.read(12'h010, status, slverr);
    if (slverr || status[2:0] != state)
      tb_fail($sformatf(
              "end %s LINK_STATUS %08h (slverr %0d), STATE %0d expected",
              end_b ? "B" : "A",
              status,
              slverr,
              state
              ));
  endtask

  // Check a FATAL_LOG value read from one end against the models
  function automatic void check_fatal_log(input bit end_b, input bit [31:0] fatal_log);
    string why;
    int ack_ptr;
    int wr_ptr;
    ack_ptr = fatal_log[15:8];
    wr_ptr  = fatal_log[23:16];
    $display("[cycle %0d] end %s FATAL_LOG cause %0d range [%0d, %0d)", cycle, end_b ? "B" : "A",
             fatal_log[7:4], ack_ptr, wr_ptr);
    if (!fatal_log[0]) tb_fail("FATAL_LOG.VALID clear at a fatal error");
    if (end_b) begin
      if (!u_ref_b.fatal_log_ok(ack_ptr, wr_ptr, why)) tb_fail({"FATAL_LOG of B: ", why});
      if (!u_sb_ba.fatal_range_ok(ack_ptr, wr_ptr, why)) tb_fail({"FATAL_LOG of B: ", why});
    end else begin
      if (!u_ref_a.fatal_log_ok(ack_ptr, wr_ptr, why)) tb_fail({"FATAL_LOG of A: ", why});
      if (!u_sb_ab.fatal_range_ok(ack_ptr, wr_ptr, why)) tb_fail({"FATAL_LOG of A: ", why});
    end
  endfunction

  task automatic wait_delivered(input int a_to_b, input int b_to_a, input int timeout);
    int waited = 0;
    while ((u_agent_b.received_count < a_to_b || u_agent_a.received_count < b_to_a) &&
           waited < timeout) begin
      @(posedge clk);
      waited++;
      if (waited % 20000 == 0)
        $display(
            "[cycle %0d] delivered %0d of %0d A to B, %0d of %0d B to A",
            cycle,
            u_agent_b.received_count,
            a_to_b,
            u_agent_a.received_count,
            b_to_a
        );
    end
    if (u_agent_b.received_count < a_to_b || u_agent_a.received_count < b_to_a)
      tb_fail($sformatf(
              "delivered %0d of %0d A to B and %0d of %0d B to A in %0d cycles",
              u_agent_b.received_count,
              a_to_b,
              u_agent_a.received_count,
              b_to_a,
              timeout
              ));
  endtask

  // Count stored-bit upsets and beats that a test rewrote on their way to an end
  int stored_upsets = 0;
  int rewritten_beats = 0;

  always @(posedge clk) begin
    if (phy_rx_valid_a && phy_rx_data_a != u_chan_ba.driven_data) rewritten_beats++;
    if (phy_rx_valid_b && phy_rx_data_b != u_chan_ab.driven_data) rewritten_beats++;
  end

  // Invert one bit of a stored replay buffer word
  task automatic flip_stored_bit(input bit end_b, input int address, input int bit_index);
    stored_upsets++;
    if (end_b) begin
      if (bit_index < 256) u_b.u_rbuf.u_sram.u_data_lo.flip_bit(address, bit_index);
      else if (bit_index < 512) u_b.u_rbuf.u_sram.u_data_hi.flip_bit(address, bit_index - 256);
      else if (bit_index < 544) u_b.u_rbuf.u_sram.u_check_lo.flip_bit(address, bit_index - 512);
      else u_b.u_rbuf.u_sram.u_check_hi.flip_bit(address, bit_index - 544);
    end else begin
      if (bit_index < 256) u_a.u_rbuf.u_sram.u_data_lo.flip_bit(address, bit_index);
      else if (bit_index < 512) u_a.u_rbuf.u_sram.u_data_hi.flip_bit(address, bit_index - 256);
      else if (bit_index < 544) u_a.u_rbuf.u_sram.u_check_lo.flip_bit(address, bit_index - 512);
      else u_a.u_rbuf.u_sram.u_check_hi.flip_bit(address, bit_index - 544);
    end
  endtask

  `include "tests_basic.svh"
  `include "tests_error.svh"
  `include "tests_csr.svh"
  `include "tests_reset.svh"
  `include "tests_framing.svh"
  `include "tests_cases.svh"
  `include "tests_soak.svh"
  `include "tests_mutants.svh"
  `include "tests_coverage.svh"
  `include "tests_corners.svh"

  // Run the test named by +TEST
  initial begin
    bit found;
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    $display("TEST START %s", test_name);

    run_basic(test_name, found);
    if (!found) run_error(test_name, found);
    if (!found) run_csr(test_name, found);
    if (!found) run_reset(test_name, found);
    if (!found) run_framing(test_name, found);
    if (!found) run_cases(test_name, found);
    if (!found) run_soak(test_name, found);
    if (!found) run_mutants(test_name, found);
    if (!found) run_coverage(test_name, found);
    if (!found) run_corners(test_name, found);
    if (!found) tb_fail({"unknown test ", test_name});
    end_test();
  end

endmodule
