// Register tests

localparam int REGISTER_COUNT = 16;

// Register map with reset values and writable bits
function automatic logic [11:0] register_address(int index);
  logic [11:0] map[REGISTER_COUNT] = '{
      ADDR_ID,
      ADDR_CTRL,
      ADDR_RETRY_TIMEOUT,
      ADDR_INIT_TIMEOUT,
      ADDR_LINK_STATUS,
      ADDR_INT_STATUS,
      ADDR_INT_ENABLE,
      ADDR_INT_MASK,
      ADDR_CNT_CRC,
      ADDR_CNT_REPLAY,
      ADDR_CNT_ECC_CORR,
      ADDR_CNT_ECC_UNCORR,
      ADDR_CNT_RETRAIN,
      ADDR_CNT_FATAL,
      ADDR_FIRST_ERR,
      ADDR_FATAL_LOG
  };
  return map[index];
endfunction

function automatic logic [31:0] register_reset(int index);
  logic [31:0] values[REGISTER_COUNT] = '{
      32'h544C_5201,
      0,
      512,
      4096,
      32'h20,
      0,
      32'h7,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };
  return values[index];
endfunction

function automatic string register_name(int index);
  string names[REGISTER_COUNT] = '{
      "ID",
      "CTRL",
      "RETRY_TIMEOUT",
      "INIT_TIMEOUT",
      "LINK_STATUS",
      "INT_STATUS",
      "INT_ENABLE",
      "INT_MASK",
      "CNT_CRC",
      "CNT_REPLAY",
      "CNT_ECC_CORR",
      "CNT_ECC_UNCORR",
      "CNT_RETRAIN",
      "CNT_FATAL",
      "FIRST_ERR",
      "FATAL_LOG"
  };
  return names[index];
endfunction

// Bits that read back what was written (CTRL and the W1C registers are tested apart)
function automatic logic [31:0] register_rw_mask(int index);
  case (register_address(
      index
  ))
    ADDR_RETRY_TIMEOUT: return 32'h0000_FFFF;
    ADDR_INIT_TIMEOUT: return 32'h000F_FFFF;
    ADDR_INT_ENABLE, ADDR_INT_MASK: return 32'h7;
    ADDR_CNT_CRC, ADDR_CNT_REPLAY, ADDR_CNT_ECC_CORR, ADDR_CNT_ECC_UNCORR, ADDR_CNT_RETRAIN,
    ADDR_CNT_FATAL:
    return 32'hFFFF_FFFF;
    default: return 0;
  endcase
endfunction

task automatic apb_access(input int e, input bit is_write, input logic [11:0] addr,
                          input logic [31:0] data, input logic [3:0] strb,
                          output logic [31:0] rdata, output bit slverr);
  if (e) u_apb_b.transfer(is_write, addr, data, strb, rdata, slverr);
  else u_apb_a.transfer(is_write, addr, data, strb, rdata, slverr);
endtask

// Check every register against its reset value; LINK_STATUS may already have left down
task automatic check_reset_values(input int e, input string when);
  logic [31:0] data;
  logic [31:0] mask;
  for (int i = 0; i < REGISTER_COUNT; i++) begin
    mask = register_address(i) == ADDR_LINK_STATUS ? 32'hFFFF_FFF8 : 32'hFFFF_FFFF;
    reg_expect(e, register_address(i), mask, register_reset(i), {register_name(i), " ", when});
  end
  reg_read(e, ADDR_LINK_STATUS, data);
  expect_that(data[2:0] <= STATE_INIT, $sformatf(
              "end %s state %0d right after reset", end_name(e), data[2:0]));
endtask

// Reset values, also after every register was changed
task automatic test_csr_reset_values();
  $display("[cycle %0d] reset values after the first reset", cycle);
  u_phy.link_enable = 1'b0;
  tb_reset_both();
  check_reset_values(0, "after reset");
  check_reset_values(1, "after reset");

  $display("[cycle %0d] change every writable register, then reset again", cycle);
  for (int e = 0; e < 2; e++)
    for (int i = 0; i < REGISTER_COUNT; i++)
      if (register_rw_mask(i) != 0) reg_write(e, register_address(i), 32'h1234_5675 + i);
  tb_reset_both();
  check_reset_values(0, "after the second reset");
  check_reset_values(1, "after the second reset");

  $display("[cycle %0d] bring the link up", cycle);
  u_phy.link_enable = 1'b1;
  wait_link_active(20000);
  wait_cycles(200);

  // The replay at activation is the only event of a clean bring-up
  for (int e = 0; e < 2; e++) begin
    for (int i = 8; i < REGISTER_COUNT; i++) begin
      case (register_address(
          i
      ))
        ADDR_CNT_REPLAY:
        reg_expect(e, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 1, "one replay at activation");
        ADDR_FIRST_ERR:
        reg_expect(e, ADDR_FIRST_ERR, 32'hFFFF_FFFF, 32'h3, "activation replay of 0 logged");
        default:
        reg_expect(e, register_address(i), 32'hFFFF_FFFF, 0, {register_name(i), " after bring-up"});
      endcase
    end
    reg_expect(e, ADDR_INT_STATUS, 32'h7, 32'h1, "low severity from the activation replay");
    reg_expect(e, ADDR_LINK_STATUS, 32'hFFFF_FF3F, 32'h2, "active with all pointers zero");
  end
endtask

// Write and read back every RW register under every pattern
task automatic test_csr_read_write();
  logic [31:0] patterns[5] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_0001, 32'h0};
  logic [31:0] mask;
  error_bring_up();
  for (int e = 0; e < 2; e++) begin
    $display("[cycle %0d] end %s: read and write", cycle, end_name(e));
    for (int i = 0; i < REGISTER_COUNT; i++) begin
      mask = register_rw_mask(i);
      if (mask == 0) continue;
      foreach (patterns[p]) begin
        if (e) u_apb_b.prot = 3'(p);
        else u_apb_a.prot = 3'(p);
        reg_write(e, register_address(i), patterns[p]);
        reg_expect(e, register_address(i), mask, patterns[p], {register_name(i), " read back"});
      end
      reg_write(e, register_address(i), register_reset(i));
    end
    reg_expect(e, ADDR_ID, 32'hFFFF_FFFF, 32'h544C_5201, "ID");
  end
  u_apb_a.prot = 0;
  u_apb_b.prot = 0;

  // Set and clear an injection bit on an idle link
  reg_write(0, ADDR_CTRL, 32'h2);
  reg_expect(0, ADDR_CTRL, 32'hF, 32'h2, "INJ_CRC held with no flit to send");
  reg_write(0, ADDR_CTRL, 32'h0);
  reg_expect(0, ADDR_CTRL, 32'hF, 32'h0, "INJ_CRC cleared by software");
  send_and_settle(20, 20);
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 0, "no CRC error after a cleared injection");
  expect_healthy("read and write");
endtask

// Byte strobes
task automatic test_csr_strobe();
  logic [31:0] expected;
  logic [31:0] data;
  error_bring_up();
  for (int e = 0; e < 2; e++) begin
    $display("[cycle %0d] end %s: byte strobes", cycle, end_name(e));
    for (int strb = 0; strb < 16; strb++) begin
      reg_write(e, ADDR_CNT_RETRAIN, 32'h1122_3344);
      if (e) u_apb_b.write_strb(ADDR_CNT_RETRAIN, 32'hAABB_CCDD, 4'(strb));
      else u_apb_a.write_strb(ADDR_CNT_RETRAIN, 32'hAABB_CCDD, 4'(strb));
      expected = {
        strb[3] ? 8'hAA : 8'h11,
        strb[2] ? 8'hBB : 8'h22,
        strb[1] ? 8'hCC : 8'h33,
        strb[0] ? 8'hDD : 8'h44
      };
      reg_expect(e, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, expected, $sformatf(
                 "CNT_RETRAIN, strobe %b", 4'(strb)));
    end
    reg_write(e, ADDR_CNT_RETRAIN, 0);

    // Only the low byte of RETRY_TIMEOUT, then the high byte
    if (e) u_apb_b.write_strb(ADDR_RETRY_TIMEOUT, 32'hFFFF_FF55, 4'b0001);
    else u_apb_a.write_strb(ADDR_RETRY_TIMEOUT, 32'hFFFF_FF55, 4'b0001);
    reg_expect(e, ADDR_RETRY_TIMEOUT, 32'hFFFF, 32'h0255, "RETRY_TIMEOUT low byte");
    if (e) u_apb_b.write_strb(ADDR_RETRY_TIMEOUT, 32'h0000_0300, 4'b0010);
    else u_apb_a.write_strb(ADDR_RETRY_TIMEOUT, 32'h0000_0300, 4'b0010);
    reg_expect(e, ADDR_RETRY_TIMEOUT, 32'hFFFF, 32'h0355, "RETRY_TIMEOUT high byte");
    reg_write(e, ADDR_RETRY_TIMEOUT, 512);

    // A link reset needs byte 0
    if (e) u_apb_b.write_strb(ADDR_CTRL, 32'h1, 4'b1110);
    else u_apb_a.write_strb(ADDR_CTRL, 32'h1, 4'b1110);
    wait_cycles(4);
    reg_read(e, ADDR_LINK_STATUS, data);
    expect_that(data[2:0] == STATE_ACTIVE, "CTRL write without byte 0 reset the link");
  end
  send_and_settle(20, 20);
  expect_healthy("strobes");
endtask

// pslverr on unmapped, unaligned and read-only accesses
task automatic test_csr_slverr();
  logic [11:0] bad[] = '{
      12'h038,
      12'h03C,
      12'h048,
      12'h04C,
      12'h080,
      12'h100,
      12'h800,
      12'hFFC,
      12'h001,
      12'h002,
      12'h003,
      12'h005,
      12'h009,
      12'h00E,
      12'h021,
      12'h043
  };
  logic [31:0] previous[REGISTER_COUNT];
  logic [31:0] data;
  bit slverr;
  error_bring_up();
  for (int e = 0; e < 2; e++) begin
    $display("[cycle %0d] end %s: error responses", cycle, end_name(e));
    for (int i = 0; i < REGISTER_COUNT; i++) reg_read(e, register_address(i), previous[i]);
    foreach (bad[i]) begin
      apb_access(e, 1'b0, bad[i], 0, 0, data, slverr);
      expect_that(slverr && data == 0, $sformatf(
                  "end %s read of 0x%03h: pslverr %0d data %08h", end_name(e), bad[i], slverr, data
                  ));
      apb_access(e, 1'b1, bad[i], 32'hFFFF_FFFF, 4'hF, data, slverr);
      expect_that(slverr, $sformatf("end %s write of 0x%03h without pslverr", end_name(e), bad[i]));
    end
    apb_access(e, 1'b1, ADDR_ID, 32'h0, 4'hF, data, slverr);
    expect_that(slverr, "write to ID without pslverr");
    apb_access(e, 1'b1, ADDR_LINK_STATUS, 32'hFFFF_FFFF, 4'hF, data, slverr);
    expect_that(slverr, "write to LINK_STATUS without pslverr");
    apb_access(e, 1'b1, ADDR_FIRST_ERR, 32'h0, 4'hF, data, slverr);
    expect_that(!slverr, "write to FIRST_ERR answered with pslverr");
    apb_access(e, 1'b1, ADDR_FATAL_LOG, 32'h0, 4'hF, data, slverr);
    expect_that(!slverr, "write to FATAL_LOG answered with pslverr");

    // Nothing changed
    for (int i = 0; i < REGISTER_COUNT; i++) begin
      reg_read(e, register_address(i), data);
      expect_that(
          data == previous[i], $sformatf(
          "end %s %s changed from %08h to %08h", end_name(e), register_name(i), previous[i], data));
    end
  end
  send_and_settle(20, 20);
  expect_healthy("error responses");
endtask

// Inject a CRC error at an end and wait until the peer has its flit
task automatic inject_crc(input int e, output int seq);
  int previous;
  seq = e ? u_ref_b.wr_ptr : u_ref_a.wr_ptr;
  if (e) u_crc_phy_tx_b.allow_inverted = 1'b1;
  else u_crc_phy_tx_a.allow_inverted = 1'b1;
  reg_write(e, ADDR_CTRL, 32'h2);
  if (e) begin
    previous = u_agent_a.received_count;
    u_agent_b.start_random(1, 1'b1);
    while (u_agent_a.received_count == previous) @(posedge clk);
  end else begin
    previous = u_agent_b.received_count;
    u_agent_a.start_random(1, 1'b1);
    while (u_agent_b.received_count == previous) @(posedge clk);
  end
  wait_cycles(300);
  u_crc_phy_tx_a.allow_inverted = 1'b0;
  u_crc_phy_tx_b.allow_inverted = 1'b0;
endtask

// Corrupt the next new flit of A in the channel so that it is replayed from the buffer
task automatic replay_next_flit(output int seq);
  int previous;
  seq = u_ref_a.wr_ptr;
  u_chan_ab.corrupt_seq(seq);
  previous = u_agent_b.received_count;
  u_agent_a.start_random(1, 1'b1);
  while (u_agent_b.received_count == previous) @(posedge clk);
  wait_cycles(300);
endtask

// Every counter, saturation and the injection bits
task automatic test_csr_counters();
  int seq;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(10, 10);

  $display("[cycle %0d] CRC injection", cycle);
  inject_crc(0, seq);
  reg_expect(0, ADDR_CTRL, 32'hF, 0, "INJ_CRC cleared after use");
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "peer counts the injected CRC error");
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 1, "one replay");
  inject_crc(1, seq);
  reg_expect(0, ADDR_CNT_CRC, 32'hFFFF_FFFF, 1, "A counts B's injected CRC error");
  reg_expect(1, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 1, "B replays once");

  $display("[cycle %0d] ECC single, not replayed", cycle);
  reg_write(0, ADDR_CTRL, 32'h4);
  send_and_settle(3, 0);
  reg_expect(0, ADDR_CTRL, 32'hF, 0, "INJ_ECC_SINGLE cleared after use");
  reg_expect(0, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFF, 0, "no count without a replay");

  $display("[cycle %0d] ECC single, replayed", cycle);
  reg_write(0, ADDR_CTRL, 32'h4);
  replay_next_flit(seq);
  reg_expect(0, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFF, 1, "one corrected word when replayed");
  reg_expect(0, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFF, 0, "no uncorrectable word");

  $display("[cycle %0d] saturation", cycle);
  reg_write(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFE);
  reg_write(1, ADDR_CNT_CRC, 32'hFFFF_FFFE);
  reg_write(0, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFE);
  inject_crc(0, seq);
  inject_crc(0, seq);
  reg_write(0, ADDR_CTRL, 32'h4);
  replay_next_flit(seq);
  reg_write(0, ADDR_CTRL, 32'h4);
  replay_next_flit(seq);
  reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "CNT_REPLAY saturated");
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "CNT_CRC saturated");
  reg_expect(0, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "CNT_ECC_CORR saturated");

  $display("[cycle %0d] retrain", cycle);
  reg_write(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFE);
  seq = u_ref_a.wr_ptr;
  fork
    corrupt_copies(1'b1, seq, 5);
  join_none
  send_and_settle(1, 0);
  disable fork;
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "CNT_RETRAIN counted once");
  reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 0, "no fatal error after one retrain");
  expect_healthy("counters");
endtask

// ECC double injection: fatal when the flit is replayed, with the high severity and the log
task automatic test_csr_ecc_double();
  int seq;
  logic [31:0] log;
  error_bring_up();
  send_and_settle(10, 10);
  reg_write(0, ADDR_CTRL, 32'hC);
  reg_expect(0, ADDR_CTRL, 32'hC, 32'hC, "both ECC injection bits set");
  seq = u_ref_a.wr_ptr;
  allow_uncorrectable(0, seq, 0, 0);
  u_chan_ab.corrupt_seq(seq);
  u_agent_a.start_random(1, 1'b1);
  wait_state(0, STATE_FATAL, 3000, "the replayed double error");
  reg_expect(0, ADDR_CTRL, 32'hC, 0, "both ECC bits cleared by one injection");
  reg_expect(0, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFF, 1, "one uncorrectable word");
  reg_expect(0, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFF, 0, "no corrected word");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 1, "one fatal error");
  reg_read(0, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 6 && log[15:8] == seq && log[23:16] == ((seq + 1) & 255),
              $sformatf("FATAL_LOG %08h, expected cause 6 from %0d to %0d", log, seq, seq + 1));
  expect_fatal_log(0, log);
  // The replay that reads the bad word is counted, and so logged, before the word itself
  reg_expect(0, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(seq), 4'h0, 3'd1, 1'b1},
             "first error the replay of the uncorrectable flit");
  reg_expect(0, ADDR_INT_STATUS, 32'h4, 32'h4, "high severity status");
  expect_that(u_a.irq, "irq low after a fatal error");
endtask

// First-error log and fatal log hold until cleared
task automatic test_csr_logs();
  int seq;
  int first;
  logic [31:0] log;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(10, 10);

  $display("[cycle %0d] first-error log", cycle);
  inject_crc(0, first);
  reg_expect(1, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(first), 4'h0, 3'd0, 1'b1},
             "B logs the CRC error");
  reg_expect(0, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(first), 4'h0, 3'd1, 1'b1},
             "A logs the replay");
  inject_crc(0, seq);
  reg_expect(1, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(first), 4'h0, 3'd0, 1'b1},
             "B holds its first error");
  reg_expect(0, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(first), 4'h0, 3'd1, 1'b1},
             "A holds its first error");
  reg_write(1, ADDR_FIRST_ERR, 32'hFFFF_FFFE);
  reg_expect(1, ADDR_FIRST_ERR, 32'h1, 1, "VALID kept by a write of 0");
  reg_write(1, ADDR_FIRST_ERR, 32'h1);
  reg_expect(1, ADDR_FIRST_ERR, 32'h1, 0, "VALID cleared by a write of 1");
  inject_crc(0, seq);
  reg_expect(1, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(seq), 4'h0, 3'd0, 1'b1},
             "B logs the next error");

  $display("[cycle %0d] fatal log", cycle);
  reg_write(0, ADDR_CTRL, 32'h8);
  seq = u_ref_a.wr_ptr;
  allow_uncorrectable(0, seq, 0, 0);
  u_chan_ab.corrupt_seq(seq);
  u_agent_a.start_random(1, 1'b1);
  wait_state(0, STATE_FATAL, 3000, "the first fatal error");
  reg_read(0, ADDR_FATAL_LOG, log);
  expect_that(log[7:0] == 8'h61 && log[15:8] == seq, $sformatf(
              "FATAL_LOG %08h after the ECC error", log));
  expect_fatal_log(0, log);

  // Recover both ends by link reset; the log survives
  reg_write(0, ADDR_CTRL, 32'h1);
  wait_state(1, STATE_FATAL, 3000, "B seeing A's fresh init after traffic");
  reg_expect(1, ADDR_FATAL_LOG, 32'hF1, 32'h51, "B fatal cause 5");
  reg_write(1, ADDR_CTRL, 32'h1);
  wait_state(0, STATE_ACTIVE, 5000, "A after both link resets");
  wait_state(1, STATE_ACTIVE, 5000, "B after both link resets");
  reg_expect(0, ADDR_FATAL_LOG, 32'hFFFF_FFFF, log, "FATAL_LOG kept through the link reset");

  // A second fatal error does not overwrite the held log
  reg_write(0, ADDR_CTRL, 32'h8);
  seq = u_ref_a.wr_ptr;
  allow_uncorrectable(0, seq, 0, 0);
  u_chan_ab.corrupt_seq(seq);
  u_agent_a.start_random(1, 1'b1);
  wait_state(0, STATE_FATAL, 3000, "the second fatal error");
  reg_expect(0, ADDR_FATAL_LOG, 32'hFFFF_FFFF, log, "FATAL_LOG held over a second fatal error");
  reg_expect(0, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 2, "two fatal errors counted");
  reg_write(0, ADDR_FATAL_LOG, 32'h1);
  reg_expect(0, ADDR_FATAL_LOG, 32'h1, 0, "FATAL_LOG cleared by a write of 1");
endtask

// Interrupt enable, mask and status per severity
task automatic test_csr_irq();
  int seq;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(10, 10);

  $display("[cycle %0d] low severity disabled", cycle);
  reg_write(0, ADDR_INT_ENABLE, 32'h6);
  inject_crc(1, seq);
  reg_expect(0, ADDR_INT_STATUS, 32'h7, 0, "no status with the low severity disabled");
  expect_that(!u_a.irq, "irq with nothing captured");

  $display("[cycle %0d] low severity enabled, masked and unmasked", cycle);
  reg_write(0, ADDR_INT_ENABLE, 32'h7);
  reg_write(0, ADDR_INT_MASK, 32'h1);
  inject_crc(1, seq);
  reg_expect(0, ADDR_INT_STATUS, 32'h7, 1, "low severity captured");
  expect_that(!u_a.irq, "irq while the low severity is masked");
  reg_write(0, ADDR_INT_MASK, 32'h6);
  wait_cycles(2);
  expect_that(u_a.irq, "no irq with the low severity unmasked");
  reg_write(0, ADDR_INT_STATUS, 32'h6);
  reg_expect(0, ADDR_INT_STATUS, 32'h7, 1, "W1C of other bits keeps the low bit");
  reg_write(0, ADDR_INT_STATUS, 32'h1);
  reg_expect(0, ADDR_INT_STATUS, 32'h7, 0, "low bit cleared");
  wait_cycles(2);
  expect_that(!u_a.irq, "irq after the status was cleared");

  $display("[cycle %0d] medium severity from a retrain", cycle);
  reg_write(1, ADDR_INT_STATUS, 32'h7);
  reg_write(1, ADDR_INT_ENABLE, 32'h2);
  reg_write(1, ADDR_INT_MASK, 32'h2);
  seq = u_ref_a.wr_ptr;
  fork
    corrupt_copies(1'b1, seq, 5);
  join_none
  send_and_settle(1, 0);
  disable fork;
  reg_expect(1, ADDR_INT_STATUS, 32'h7, 32'h2, "medium severity only");
  expect_that(!u_b.irq, "irq while the medium severity is masked");
  reg_write(1, ADDR_INT_MASK, 32'h5);
  wait_cycles(2);
  expect_that(u_b.irq, "no irq with the medium severity unmasked");
  reg_write(1, ADDR_INT_STATUS, 32'h2);
  wait_cycles(2);
  expect_that(!u_b.irq, "irq after the medium bit was cleared");

  $display("[cycle %0d] high severity from a fatal error", cycle);
  reg_write(0, ADDR_INT_ENABLE, 32'h4);
  reg_write(0, ADDR_INT_MASK, 32'h4);
  reg_write(0, ADDR_INT_STATUS, 32'h7);
  reg_expect(0, ADDR_INT_STATUS, 32'h7, 32'h0, "status clear before the fatal error");
  reg_write(0, ADDR_CTRL, 32'h8);
  seq = u_ref_a.wr_ptr;
  allow_uncorrectable(0, seq, 0, 0);
  u_chan_ab.corrupt_seq(seq);
  u_agent_a.start_random(1, 1'b1);
  wait_state(0, STATE_FATAL, 3000, "the fatal error");
  reg_expect(0, ADDR_INT_STATUS, 32'h7, 32'h4, "high severity only");
  expect_that(!u_a.irq, "irq while the high severity is masked");
  reg_write(0, ADDR_INT_MASK, 32'h0);
  wait_cycles(2);
  expect_that(u_a.irq, "no irq with the high severity unmasked");
  reg_write(0, ADDR_INT_STATUS, 32'h4);
  wait_cycles(2);
  expect_that(!u_a.irq, "irq after the high bit was cleared");
endtask

// Find the last access cycle that still reads a register's old value after an event at A.
// The event is B's retry request for a CRC error injected at A; the offset is counted from the
// request's last beat on B's m_phy_tx, which is deterministic through the channel.
task automatic find_event_cycle(input logic [11:0] addr, input logic [31:0] mask,
                                output int offset);
  logic [31:0] previous;
  logic [31:0] data;
  bit slverr;
  int requests;
  int seq;
  offset = -1;
  for (int probe = u_chan_ba.delay - 2; probe <= u_chan_ba.delay + 14; probe++) begin
    reg_write(0, ADDR_INT_STATUS, 32'h7);
    reg_write(0, ADDR_FIRST_ERR, 32'h1);
    reg_read(0, addr, previous);
    requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
    fork
      inject_crc(0, seq);
    join_none
    while (watch_count[1][SIDE_TX][FLIT_RETRY_REQ] == requests) @(posedge clk);
    u_apb_a.transfer_at(watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ] + probe, 1'b0, addr, 0, 0,
                        data, slverr);
    wait fork;
    if ((data & mask) == (previous & mask)) offset = probe;
    else break;
  end
  $display("[cycle %0d] register 0x%03h changes after offset %0d", cycle, addr, offset);
  expect_that(offset >= 0, $sformatf("no change of register 0x%03h seen after the event", addr));
endtask

// Place one access at a given offset from B's retry request
task automatic access_at_event(input int offset, input bit is_write, input logic [11:0] addr,
                               input logic [31:0] data);
  logic [31:0] unused;
  bit slverr;
  int requests;
  int seq;
  requests = watch_count[1][SIDE_TX][FLIT_RETRY_REQ];
  fork
    inject_crc(0, seq);
  join_none
  while (watch_count[1][SIDE_TX][FLIT_RETRY_REQ] == requests) @(posedge clk);
  u_apb_a.transfer_at(watch_last_cycle[1][SIDE_TX][FLIT_RETRY_REQ] + offset, is_write, addr, data,
                      4'hF, unused, slverr);
  wait fork;
endtask

// APB writes that meet a counter increment, a status bit or a log capture in the same cycle
task automatic test_csr_same_cycle();
  int offset;
  int seq;
  logic [31:0] log;
  // Keep the PHY ready high, because its stalls move the event by a cycle or two between probes
  u_phy.stall_mode = u_phy.STALL_NONE;
  error_bring_up();
  send_and_settle(10, 10);

  $display("[cycle %0d] counter write against its increment", cycle);
  find_event_cycle(ADDR_CNT_REPLAY, 32'hFFFF_FFFF, offset);
  if (offset >= 0) begin
    access_at_event(offset, 1'b1, ADDR_CNT_REPLAY, 1000);
    reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 1001,
               "write in the increment cycle takes the value plus one");
    access_at_event(offset + 1, 1'b1, ADDR_CNT_REPLAY, 2000);
    reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 2000, "write after the increment");
    access_at_event(offset - 1, 1'b1, ADDR_CNT_REPLAY, 3000);
    reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 3001, "write ahead of the increment");
    reg_write(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF);
    access_at_event(offset, 1'b1, ADDR_CNT_REPLAY, 32'hFFFF_FFFF);
    reg_expect(0, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
               "write of the maximum in the increment cycle");
  end

  $display("[cycle %0d] status W1C against a low severity event", cycle);
  find_event_cycle(ADDR_INT_STATUS, 32'h1, offset);
  if (offset >= 0) begin
    reg_write(0, ADDR_INT_STATUS, 32'h7);
    access_at_event(offset, 1'b1, ADDR_INT_STATUS, 32'h1);
    reg_expect(0, ADDR_INT_STATUS, 32'h1, 32'h1,
               "low bit stays set when cleared in the event cycle");
    reg_write(0, ADDR_INT_STATUS, 32'h7);
    access_at_event(offset + 1, 1'b1, ADDR_INT_STATUS, 32'h1);
    reg_expect(0, ADDR_INT_STATUS, 32'h1, 32'h0, "low bit cleared after the event");
  end

  $display("[cycle %0d] first-error W1C against a new event", cycle);
  find_event_cycle(ADDR_FIRST_ERR, 32'h1, offset);
  if (offset >= 0) begin
    seq = u_ref_a.wr_ptr;
    access_at_event(offset, 1'b1, ADDR_FIRST_ERR, 32'h1);
    reg_expect(0, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(seq), 4'h0, 3'd1, 1'b1},
               "log cleared and the new replay captured");
    access_at_event(offset + 1, 1'b1, ADDR_FIRST_ERR, 32'h1);
    reg_expect(0, ADDR_FIRST_ERR, 32'h1, 0, "log cleared after the event");
  end
  expect_healthy("same cycle");
endtask

// First-error log of a retrain and of a fatal error
// B also counts a replay at each activation. Its log is cleared only once that count is seen,
// so that the next retrain, and then the fatal error, is the first event it logs.
task automatic test_csr_first_escalation();
  int seq;
  int waited;
  logic [31:0] replays;
  logic [31:0] log;
  error_bring_up();
  set_retry_timeout(300);
  send_and_settle(70, 10);
  reg_expect(1, ADDR_FIRST_ERR, 32'h1, 0, "B's first-error log empty before the damage");

  // Damage every copy of one flit
  u_agent_a.start_random(20, 1'b1);
  wait_cycles(30);
  seq = (watch_last_seq[0][SIDE_TX][FLIT_PROTOCOL] + 3) & 255;
  $display("[cycle %0d] corrupt every copy of flit %0d to B", cycle, seq);
  fork
    corrupt_copies(1'b1, seq, 100);
  join_none

  // Check the log at each retrain
  for (int retrain = 0; retrain < 2; retrain++) begin
    wait_retrain_req(1'b1, 20000, $sformatf("retrain %0d", retrain + 1));
    $display("[cycle %0d] retrain %0d", cycle, retrain + 1);
    wait_cycles(8);
    reg_expect(1, ADDR_FIRST_ERR, 32'hFF0F, {16'h0, 8'(seq), 4'h0, 3'd4, 1'b1}, $sformatf(
               "retrain %0d logged with B's expected number", retrain + 1));

    // Clear the log after the activation replay
    wait_state(1, STATE_ACTIVE, 20000, $sformatf("B active after retrain %0d", retrain + 1));
    waited = 0;
    reg_read(1, ADDR_CNT_REPLAY, replays);
    while (replays != retrain + 1 && waited < 100) begin
      reg_read(1, ADDR_CNT_REPLAY, replays);
      waited++;
    end
    expect_that(replays == retrain + 1, $sformatf(
                "CNT_REPLAY %0d after activation %0d, expected %0d", replays, retrain + 1,
                retrain + 1));
    reg_write(1, ADDR_FIRST_ERR, 32'h1);
    reg_expect(1, ADDR_FIRST_ERR, 32'h1, 0, $sformatf(
               "log cleared after the activation that follows retrain %0d", retrain + 1));
  end

  // Check the log at the fatal error
  wait_state(1, STATE_FATAL, 20000, "B fatal after two failed retrains");
  disable fork;
  $display("[cycle %0d] B fatal, acknowledge pointer %0d in the model", cycle,
           8'(u_ref_b.ack_seen + 8'd1));
  reg_expect(1, ADDR_FIRST_ERR, 32'hFF0F,
             {16'h0, 8'(u_ref_b.ack_seen + 8'd1), 4'h0, 3'd5, 1'b1},
             "fatal error logged with B's acknowledge pointer");
  reg_read(1, ADDR_FATAL_LOG, log);
  expect_that(log[0] && log[7:4] == 1, $sformatf("FATAL_LOG %08h, expected cause 1", log));
  expect_fatal_log(1, log);

  // Check that nothing else was counted
  reg_expect(1, ADDR_CNT_CRC, 32'hFFFF_FFFF, 0, "no corrected CRC error");
  reg_expect(1, ADDR_CNT_REPLAY, 32'hFFFF_FFFF, 2, "one replay per activation");
  reg_expect(1, ADDR_CNT_ECC_CORR, 32'hFFFF_FFFF, 0, "no corrected word");
  reg_expect(1, ADDR_CNT_ECC_UNCORR, 32'hFFFF_FFFF, 0, "no uncorrectable word");
  reg_expect(1, ADDR_CNT_RETRAIN, 32'hFFFF_FFFF, 2, "two retrains counted");
  reg_expect(1, ADDR_CNT_FATAL, 32'hFFFF_FFFF, 1, "one fatal error counted");
endtask

string csr_request = "";
int csr_test = 0;
bit csr_finished = 1'b0;

task automatic run_csr(input string name, output bit found);
  found = 1'b1;
  case (name)
    "csr_reset_values": csr_test = 1;
    "csr_read_write": csr_test = 2;
    "csr_strobe": csr_test = 3;
    "csr_slverr": csr_test = 4;
    "csr_counters": csr_test = 5;
    "csr_ecc_double": csr_test = 6;
    "csr_logs": csr_test = 7;
    "csr_irq": csr_test = 8;
    "csr_same_cycle": csr_test = 9;
    "csr_first_escalation": csr_test = 10;
    default: found = 1'b0;
  endcase
  if (!found) return;
  csr_request = name;
  wait (csr_finished);
endtask

// Start the requested test
initial begin
  wait (csr_test == 1);
  test_csr_reset_values();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 2);
  test_csr_read_write();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 3);
  test_csr_strobe();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 4);
  test_csr_slverr();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 5);
  test_csr_counters();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 6);
  test_csr_ecc_double();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 7);
  test_csr_logs();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 8);
  test_csr_irq();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 9);
  test_csr_same_cycle();
  csr_finished = 1'b1;
end

initial begin
  wait (csr_test == 10);
  test_csr_first_escalation();
  csr_finished = 1'b1;
end
