// Gate-level reset check from unknown state

`timescale 1ns / 1ps

module tlr_gls_xcheck;

  parameter RESET_CYCLES = 4;
  parameter RUN_CYCLES = 800;
  parameter LINK_UP_CYCLE = 8;
  parameter ACTIVE_TIMEOUT = 400;
  parameter FLITS = 12;
  parameter CHANNEL_DELAY = 4;

  localparam CONTROLS = 9;
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_CTRL = 12'h004;
  localparam [11:0] ADDR_LINK_STATUS = 12'h010;
  localparam [11:0] ADDR_CNT_CRC = 12'h020;
  localparam [31:0] ID_VALUE = 32'h544C5201;
  localparam [2:0] STATE_ACTIVE = 3'd2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = -RESET_CYCLES;
  integer failures = 0;

  always #1 clk = ~clk;

  // Inputs of both ends
  reg  [511:0] tx_data_a;
  reg          tx_sof_a;
  reg          tx_valid_a;
  reg          phy_tx_ready_a;
  reg  [511:0] phy_rx_data_a;
  reg          phy_rx_sof_a;
  reg          phy_rx_valid_a;
  reg          link_up_a;
  reg          apb_psel_a;
  reg          apb_penable_a;
  reg          apb_pwrite_a;
  reg  [ 11:0] apb_paddr_a;
  reg  [ 31:0] apb_pwdata_a;
  reg  [  3:0] apb_pstrb_a;

  reg  [511:0] tx_data_b;
  reg          tx_sof_b;
  reg          tx_valid_b;
  reg          phy_tx_ready_b;
  reg  [511:0] phy_rx_data_b;
  reg          phy_rx_sof_b;
  reg          phy_rx_valid_b;
  reg          link_up_b;
  reg          apb_psel_b;
  reg          apb_penable_b;
  reg          apb_pwrite_b;
  reg  [ 11:0] apb_paddr_b;
  reg  [ 31:0] apb_pwdata_b;
  reg  [  3:0] apb_pstrb_b;

  // Outputs of both ends
  wire         tx_ready_a;
  wire [511:0] phy_tx_data_a;
  wire         phy_tx_sof_a;
  wire         phy_tx_valid_a;
  wire [511:0] rx_data_a;
  wire         rx_sof_a;
  wire         rx_valid_a;
  wire         retrain_req_a;
  wire [ 31:0] apb_prdata_a;
  wire         apb_pready_a;
  wire         apb_pslverr_a;
  wire         irq_a;

  wire         tx_ready_b;
  wire [511:0] phy_tx_data_b;
  wire         phy_tx_sof_b;
  wire         phy_tx_valid_b;
  wire [511:0] rx_data_b;
  wire         rx_sof_b;
  wire         rx_valid_b;
  wire         retrain_req_b;
  wire [ 31:0] apb_prdata_b;
  wire         apb_pready_b;
  wire         apb_pslverr_b;
  wire         irq_b;

  tlr_top u_a (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .phy_retrain_done(1'b0),
      .phy_retrain_req (retrain_req_a),
      .s_apb_psel      (apb_psel_a),
      .s_apb_penable   (apb_penable_a),
      .s_apb_pwrite    (apb_pwrite_a),
      .s_apb_paddr     (apb_paddr_a),
      .s_apb_pwdata    (apb_pwdata_a),
      .s_apb_pstrb     (apb_pstrb_a),
      .s_apb_pprot     (3'b000),
      .s_apb_prdata    (apb_prdata_a),
      .s_apb_pready    (apb_pready_a),
      .s_apb_pslverr   (apb_pslverr_a),
      .irq             (irq_a)
  );

  tlr_top u_b (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .phy_retrain_done(1'b0),
      .phy_retrain_req (retrain_req_b),
      .s_apb_psel      (apb_psel_b),
      .s_apb_penable   (apb_penable_b),
      .s_apb_pwrite    (apb_pwrite_b),
      .s_apb_paddr     (apb_paddr_b),
      .s_apb_pwdata    (apb_pwdata_b),
      .s_apb_pstrb     (apb_pstrb_b),
      .s_apb_pprot     (3'b000),
      .s_apb_prdata    (apb_prdata_b),
      .s_apb_pready    (apb_pready_b),
      .s_apb_pslverr   (apb_pslverr_b),
      .irq             (irq_b)
  );

  wire [CONTROLS-1:0] control_a = {
    tx_ready_a,
    phy_tx_valid_a,
    phy_tx_sof_a,
    rx_valid_a,
    rx_sof_a,
    retrain_req_a,
    irq_a,
    apb_pready_a,
    apb_pslverr_a
  };

  wire [CONTROLS-1:0] control_b = {
    tx_ready_b,
    phy_tx_valid_b,
    phy_tx_sof_b,
    rx_valid_b,
    rx_sof_b,
    retrain_req_b,
    irq_b,
    apb_pready_b,
    apb_pslverr_b
  };

  wire [2*CONTROLS-1:0] controls = {control_a, control_b};

  function [8*16-1:0] control_name;
    input integer index;
    begin
      case (index)
        8: control_name = "s_tx_ready";
        7: control_name = "m_phy_tx_valid";
        6: control_name = "m_phy_tx_sof";
        5: control_name = "m_rx_valid";
        4: control_name = "m_rx_sof";
        3: control_name = "phy_retrain_req";
        2: control_name = "irq";
        1: control_name = "s_apb_pready";
        default: control_name = "s_apb_pslverr";
      endcase
    end
  endfunction

  // Sample just before each rising edge
  // Every input changes on the falling edge, so the sample sees the settled
  // response of the netlist to this cycle's inputs.
  reg                 checking = 1'b0;
  reg [CONTROLS-1:0]  unknown_seen_a = 0;
  reg [CONTROLS-1:0]  unknown_seen_b = 0;
  integer             checked_cycles = 0;
  integer             unknown_cycles = 0;
  integer             data_unknown_beats = 0;
  reg                 fire_tx_a = 1'b0;
  reg                 fire_tx_b = 1'b0;
  reg [513:0]         beat_ab = 514'd0;
  reg [513:0]         beat_ba = 514'd0;
  integer             delivered_a = 0;
  integer             delivered_b = 0;
  integer             bit_index;

  always @(negedge clk) begin
    #0.9;

    // Check the control outputs
    if (checking) begin
      checked_cycles = checked_cycles + 1;
      if (^{control_a, control_b} === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        for (bit_index = 0; bit_index < CONTROLS; bit_index = bit_index + 1) begin
          if (control_a[bit_index] !== 1'b0 && control_a[bit_index] !== 1'b1 &&
              !unknown_seen_a[bit_index]) begin
            unknown_seen_a[bit_index] = 1'b1;
            $display("xcheck: end A %0s is %b at cycle %0d", control_name(bit_index),
                     control_a[bit_index], cycle);
          end
          if (control_b[bit_index] !== 1'b0 && control_b[bit_index] !== 1'b1 &&
              !unknown_seen_b[bit_index]) begin
            unknown_seen_b[bit_index] = 1'b1;
            $display("xcheck: end B %0s is %b at cycle %0d", control_name(bit_index),
                     control_b[bit_index], cycle);
          end
        end
      end

      // Check beats that carry data
      if ((phy_tx_valid_a === 1'b1 && ^phy_tx_data_a === 1'bx) ||
          (phy_tx_valid_b === 1'b1 && ^phy_tx_data_b === 1'bx) ||
          (rx_valid_a === 1'b1 && ^rx_data_a === 1'bx) ||
          (rx_valid_b === 1'b1 && ^rx_data_b === 1'bx)) begin
        if (data_unknown_beats == 0)
          $display("xcheck: unknown bits in a valid data beat at cycle %0d", cycle);
        data_unknown_beats = data_unknown_beats + 1;
      end
    end

    // Record transfers of this cycle
    fire_tx_a = tx_valid_a === 1'b1 && tx_ready_a === 1'b1;
    fire_tx_b = tx_valid_b === 1'b1 && tx_ready_b === 1'b1;
    beat_ab = {phy_tx_valid_a === 1'b1 && phy_tx_ready_a === 1'b1, phy_tx_sof_a, phy_tx_data_a};
    beat_ba = {phy_tx_valid_b === 1'b1 && phy_tx_ready_b === 1'b1, phy_tx_sof_b, phy_tx_data_b};
    if (rx_valid_a === 1'b1 && rx_sof_a === 1'b1) delivered_a = delivered_a + 1;
    if (rx_valid_b === 1'b1 && rx_sof_b === 1'b1) delivered_b = delivered_b + 1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking && cycle % 100 == 0) $display("xcheck: cycle %0d", cycle);
  end

  // Carry beats between the ends with a fixed delay
  reg [513:0] channel_ab[0:CHANNEL_DELAY-1];
  reg [513:0] channel_ba[0:CHANNEL_DELAY-1];
  integer stage;

  initial begin
    for (stage = 0; stage < CHANNEL_DELAY; stage = stage + 1) begin
      channel_ab[stage] = 514'd0;
      channel_ba[stage] = 514'd0;
    end
  end

  always @(negedge clk) begin
    for (stage = CHANNEL_DELAY - 1; stage > 0; stage = stage - 1) begin
      channel_ab[stage] <= channel_ab[stage-1];
      channel_ba[stage] <= channel_ba[stage-1];
    end
    channel_ab[0] <= beat_ab;
    channel_ba[0] <= beat_ba;
    {phy_rx_valid_b, phy_rx_sof_b, phy_rx_data_b} <= channel_ab[CHANNEL_DELAY-1];
    {phy_rx_valid_a, phy_rx_sof_a, phy_rx_data_a} <= channel_ba[CHANNEL_DELAY-1];
  end

  // Stall the PHY one cycle in sixteen
  always @(negedge clk) begin
    phy_tx_ready_a <= (cycle % 16) != 5;
    phy_tx_ready_b <= (cycle % 16) != 11;
  end

  // Send flits from both packers
  integer to_send_a = 0;
  integer to_send_b = 0;
  integer beat_a = 0;
  integer beat_b = 0;
  integer sent_a = 0;
  integer sent_b = 0;

  always @(negedge clk) begin
    if (fire_tx_a) begin
      beat_a = (beat_a + 1) % 4;
      if (beat_a == 0) begin
        to_send_a = to_send_a - 1;
        sent_a = sent_a + 1;
      end
    end
    tx_valid_a <= to_send_a > 0;
    tx_sof_a <= beat_a == 0;
    tx_data_a <= {16{sent_a[15:0], 14'd0, beat_a[1:0]}};

    if (fire_tx_b) begin
      beat_b = (beat_b + 1) % 4;
      if (beat_b == 0) begin
        to_send_b = to_send_b - 1;
        sent_b = sent_b + 1;
      end
    end
    tx_valid_b <= to_send_b > 0;
    tx_sof_b <= beat_b == 0;
    tx_data_b <= {16{~sent_b[15:0], 14'd0, beat_b[1:0]}};
  end

  // Run one APB transfer on one end
  // A missing pready counts as an error instead of a wait, because the block
  // has no wait states.
  task apb_transfer;
    input end_b;
    input write;
    input [11:0] address;
    input [31:0] write_data;
    output [31:0] read_data;
    output error;
    begin
      @(negedge clk);
      if (end_b) begin
        apb_psel_b <= 1'b1;
        apb_pwrite_b <= write;
        apb_paddr_b <= address;
        apb_pwdata_b <= write_data;
        apb_pstrb_b <= write ? 4'hf : 4'h0;
      end else begin
        apb_psel_a <= 1'b1;
        apb_pwrite_a <= write;
        apb_paddr_a <= address;
        apb_pwdata_a <= write_data;
        apb_pstrb_a <= write ? 4'hf : 4'h0;
      end

      @(negedge clk);
      if (end_b) apb_penable_b <= 1'b1;
      else apb_penable_a <= 1'b1;

      #0.95;
      read_data = end_b ? apb_prdata_b : apb_prdata_a;
      error = end_b ? apb_pslverr_b : apb_pslverr_a;
      if ((end_b ? apb_pready_b : apb_pready_a) !== 1'b1) begin
        $display("xcheck: end %0s no pready at 0x%03h", end_b ? "B" : "A", address);
        error = 1'bx;
      end

      @(negedge clk);
      if (end_b) begin
        apb_psel_b <= 1'b0;
        apb_penable_b <= 1'b0;
        apb_pwrite_b <= 1'b0;
      end else begin
        apb_psel_a <= 1'b0;
        apb_penable_a <= 1'b0;
        apb_pwrite_a <= 1'b0;
      end
    end
  endtask

  reg [31:0] read_data;
  reg        read_error;

  task apb_read;
    input end_b;
    input [11:0] address;
    begin
      apb_transfer(end_b, 1'b0, address, 32'd0, read_data, read_error);
      $display("xcheck: end %0s read 0x%03h = %h, pslverr %b", end_b ? "B" : "A", address,
               read_data, read_error);
      if (^read_data === 1'bx || read_error !== 1'b0) begin
        $display("xcheck: end %0s read of 0x%03h not clean", end_b ? "B" : "A", address);
        failures = failures + 1;
      end
    end
  endtask

  task apb_write;
    input end_b;
    input [11:0] address;
    input [31:0] write_data;
    begin
      apb_transfer(end_b, 1'b1, address, write_data, read_data, read_error);
      $display("xcheck: end %0s write 0x%03h = %h, pslverr %b", end_b ? "B" : "A", address,
               write_data, read_error);
      if (read_error !== 1'b0) failures = failures + 1;
    end
  endtask

  function active;
    input [31:0] status;
    begin
      active = status[2:0] === STATE_ACTIVE;
    end
  endfunction

  // Judge one result line
  task verdict;
    input pass;
    input [8*64-1:0] what;
    begin
      $display("xcheck: %0s %0s", pass ? "PASS" : "FAIL", what);
      if (!pass) failures = failures + 1;
    end
  endtask

  integer active_cycle = -1;
  integer unknown_at_start = 0;
  reg [31:0] status_a;
  reg [31:0] status_b;

  initial begin
    // Hold every input idle
    tx_data_a = 512'd0;
    tx_sof_a = 1'b0;
    tx_valid_a = 1'b0;
    phy_tx_ready_a = 1'b1;
    phy_rx_data_a = 512'd0;
    phy_rx_sof_a = 1'b0;
    phy_rx_valid_a = 1'b0;
    link_up_a = 1'b0;
    apb_psel_a = 1'b0;
    apb_penable_a = 1'b0;
    apb_pwrite_a = 1'b0;
    apb_paddr_a = 12'd0;
    apb_pwdata_a = 32'd0;
    apb_pstrb_a = 4'd0;
    tx_data_b = 512'd0;
    tx_sof_b = 1'b0;
    tx_valid_b = 1'b0;
    phy_tx_ready_b = 1'b1;
    phy_rx_data_b = 512'd0;
    phy_rx_sof_b = 1'b0;
    phy_rx_valid_b = 1'b0;
    link_up_b = 1'b0;
    apb_psel_b = 1'b0;
    apb_penable_b = 1'b0;
    apb_pwrite_b = 1'b0;
    apb_paddr_b = 12'd0;
    apb_pwdata_b = 32'd0;
    apb_pstrb_b = 4'd0;
    $display("xcheck: reset held for %0d cycles, every register starts unknown", RESET_CYCLES);

    // Confirm that the netlist starts from unknown values
    // A start with every output known would make the whole check vacuous.
    #0.5;
    for (bit_index = 0; bit_index < 2 * CONTROLS; bit_index = bit_index + 1)
      if (controls[bit_index] !== 1'b0 && controls[bit_index] !== 1'b1)
        unknown_at_start = unknown_at_start + 1;
    $display("xcheck: %0d of %0d control outputs unknown before the first clock edge",
             unknown_at_start, 2 * CONTROLS);
    verdict(unknown_at_start > 0, "start from unknown state");

    // Check the reset values in the last reset cycle
    repeat (RESET_CYCLES - 1) @(negedge clk);
    #0.9;
    verdict({tx_ready_a, phy_tx_valid_a, rx_valid_a, retrain_req_a, irq_a, apb_pready_a,
             tx_ready_b, phy_tx_valid_b, rx_valid_b, retrain_req_b, irq_b, apb_pready_b} === 12'd0,
            "outputs low in the last reset cycle");

    // Release reset and start checking
    @(negedge clk);
    rst_n <= 1'b1;
    checking <= 1'b1;

    // Read the identifier right after reset
    apb_read(1'b0, ADDR_ID);
    verdict(read_data === ID_VALUE, "ID read right after reset");

    // Raise the link at both ends
    while (cycle < LINK_UP_CYCLE) @(negedge clk);
    link_up_a <= 1'b1;
    link_up_b <= 1'b1;

    // Poll LINK_STATUS until both ends are active
    while (active_cycle < 0 && cycle < LINK_UP_CYCLE + ACTIVE_TIMEOUT) begin
      apb_transfer(1'b0, 1'b0, ADDR_LINK_STATUS, 32'd0, status_a, read_error);
      apb_transfer(1'b1, 1'b0, ADDR_LINK_STATUS, 32'd0, status_b, read_error);
      if (active(status_a) && active(status_b)) active_cycle = cycle;
      repeat (8) @(negedge clk);
    end
    $display("xcheck: LINK_STATUS A %h, B %h", status_a, status_b);
    verdict(active_cycle >= 0, "link active at both ends");
    if (active_cycle >= 0) $display("xcheck: link active by cycle %0d", active_cycle);

    // Corrupt the first flit from A, then send flits both ways
    apb_write(1'b0, ADDR_CTRL, 32'h2);
    to_send_a = FLITS;
    to_send_b = FLITS;

    // Run out the check and read the counters
    while (cycle < RUN_CYCLES - 20) @(negedge clk);
    apb_read(1'b1, ADDR_CNT_CRC);
    apb_read(1'b0, ADDR_LINK_STATUS);
    apb_read(1'b1, ADDR_LINK_STATUS);
    while (cycle < RUN_CYCLES) @(negedge clk);
    #0.95;
    checking = 1'b0;

    // Report
    $display("xcheck: %0d cycles checked after reset, %0d with an unknown control output",
             checked_cycles, unknown_cycles);
    $display("xcheck: flits sent %0d A to B and %0d B to A, delivered %0d and %0d", sent_a, sent_b,
             delivered_b, delivered_a);
    verdict(checked_cycles >= RUN_CYCLES && unknown_cycles == 0,
            "every control output known in every cycle after reset");
    verdict(data_unknown_beats == 0, "no unknown bits in valid data beats");
    verdict(delivered_b == FLITS && delivered_a == FLITS, "every flit delivered once");
    if (failures == 0) $display("xcheck: result PASS");
    else $display("xcheck: result FAIL, %0d failed checks", failures);
    $finish;
  end

endmodule
