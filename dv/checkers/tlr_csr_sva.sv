// Register block checker

module tlr_csr_sva #(
    parameter SEQ_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire [ 2:0] s_apb_pprot,
    input wire        s_apb_pready,
    input wire        s_apb_pslverr,

    input wire irq,
    input wire link_reset,
    input wire inject_crc,
    input wire crc_injected,
    input wire inject_ecc_single,
    input wire inject_ecc_double,
    input wire ecc_injected,

    input wire             fatal_event,
    input wire [      3:0] fatal_cause,
    input wire [SEQ_W-1:0] ack_ptr,
    input wire [SEQ_W-1:0] wr_ptr,
    input wire             first_pending,

    input wire [      2:0] int_status_reg,
    input wire [      2:0] int_mask_reg,
    input wire [      5:0] count_event,
    input wire [ 6*32-1:0] count_reg,
    input wire             first_valid_reg,
    input wire [      2:0] first_class_reg,
    input wire [SEQ_W-1:0] first_seq_reg,
    input wire             fatal_valid_reg,
    input wire [      3:0] fatal_cause_reg,
    input wire [SEQ_W-1:0] fatal_ack_reg,
    input wire [SEQ_W-1:0] fatal_wr_reg
);

  `include "tlr_defs.vh"

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire write_access = access && s_apb_pwrite;

  // Group the fields that must hold together
  wire [15:0] controls = {s_apb_paddr, s_apb_pwrite, s_apb_pprot};
  wire [35:0] write_data = {s_apb_pwdata, s_apb_pstrb};
  wire [CLASS_W+SEQ_W-1:0] first_log = {first_class_reg, first_seq_reg};
  wire [CAUSE_W+2*SEQ_W-1:0] fatal_log = {fatal_cause_reg, fatal_ack_reg, fatal_wr_reg};
  wire [SEQ_W-1:0] logged_wr_ptr = wr_ptr + {{(SEQ_W - 1) {1'b0}}, first_pending};
  wire [CAUSE_W+2*SEQ_W-1:0] fatal_source = {fatal_cause, ack_ptr, logged_wr_ptr};

  // Decode log clears and control writes from the bus
  wire first_clear = write_access && (s_apb_paddr == REG_FIRST_ERR) && s_apb_pstrb[0] &&
      s_apb_pwdata[0];
  wire fatal_clear = write_access && (s_apb_paddr == REG_FATAL_LOG) && s_apb_pstrb[0] &&
      s_apb_pwdata[0];
  wire ctrl_write = write_access && (s_apb_paddr == REG_CTRL) && s_apb_pstrb[0];
  wire fatal_capture_due = fatal_event && (!fatal_valid_reg || fatal_clear);
  wire link_reset_write = rst_n && ctrl_write && s_apb_pwdata[CTRL_LINK_RESET_BIT];
  wire inject_write_at_clear = crc_injected && ctrl_write && s_apb_pwdata[CTRL_INJ_CRC_BIT];
  wire ecc_write_at_clear = ecc_injected && ctrl_write &&
      (s_apb_pwdata[CTRL_INJ_ECC_SINGLE_BIT] || s_apb_pwdata[CTRL_INJ_ECC_DOUBLE_BIT]);
  wire events_together = $countones(count_event) > 1;

  // Check ready and irq in reset
  pready_reset :
  assert property (disable iff (1'b0) s_apb_pready == rst_n);

  irq_reset :
  assert property (disable iff (1'b0) !rst_n |-> !irq);

  // Check the APB protocol
  penable_psel :
  assert property (s_apb_penable |-> s_apb_psel);

  access_after_setup :
  assert property (access |-> $past(setup));

  setup_to_access :
  assert property (setup |=> access);

  setup_stable :
  assert property (setup |=> $stable(controls));

  write_data_stable :
  assert property (setup && s_apb_pwrite |=> $stable(write_data));

  pslverr_access :
  assert property (s_apb_pslverr |-> access);

  // Check the link reset pulse
  link_reset_pulse :
  assert property (disable iff (1'b0) link_reset |=> !link_reset);

  link_reset_cause :
  assert property (link_reset |-> $past(link_reset_write));

  link_reset_follows :
  assert property (link_reset_write |=> link_reset);

  // Check injection set and clear
  inject_set :
  assert property (!inject_crc && !ctrl_write |=> !inject_crc);

  inject_clear :
  assert property (crc_injected && !ctrl_write |=> !inject_crc);

  inject_write_wins :
  assert property (inject_write_at_clear |=> inject_crc);

  ecc_write_wins :
  assert property (ecc_write_at_clear |=>
      inject_ecc_single == $past(s_apb_pwdata[CTRL_INJ_ECC_SINGLE_BIT]) &&
      inject_ecc_double == $past(s_apb_pwdata[CTRL_INJ_ECC_DOUBLE_BIT]));

  // Check irq against status and mask
  irq_status_mask :
  assert property (irq == |(int_status_reg & ~int_mask_reg));

  // Check that counters move by one step or by a write
  //
  // The previous values are kept in flops here because Verilator shares one
  // $past temporary between generate iterations on a local wire.
  genvar index;
  generate
    for (index = 0; index < 6; index = index + 1) begin : g_count
      wire [31:0] count = count_reg[32*index+:32];
      wire count_write = write_access && (s_apb_paddr == REG_CNT_CRC + 12'd4 * index);
      reg [31:0] count_before;
      reg write_before;
      reg step_before;
      reg checked;

      always @(posedge clk) begin
        count_before <= count;
        write_before <= count_write;
        step_before <= count_event[index] && (count != 32'hFFFF_FFFF);
        checked <= rst_n;
      end

      count_step :
      assert property (checked && !write_before |-> count == count_before + {31'd0, step_before});
    end
  endgenerate

  // Check that logs capture and hold
  first_hold :
  assert property (first_valid_reg && !first_clear |=> first_valid_reg && $stable(first_log));

  first_capture :
  assert property ((|count_event) && (!first_valid_reg || first_clear) |=> first_valid_reg);

  fatal_hold :
  assert property (fatal_valid_reg && !fatal_clear |=> fatal_valid_reg && $stable(fatal_log));

  fatal_capture :
  assert property (fatal_capture_due |=> fatal_valid_reg && (fatal_log == $past(fatal_source)));

  // Flag the first cycle after each reset
  reg after_rst_n;
  reg after_link_reset;

  always @(posedge clk) begin
    after_rst_n <= !rst_n;
    after_link_reset <= rst_n && link_reset;
  end

  // Cover counter saturation, one counter at a time
  c_crc_count_saturated :
  cover property (count_event[CLASS_CRC] && count_reg[32*CLASS_CRC+:32] == 32'hFFFF_FFFF);

  c_replay_count_saturated :
  cover property (count_event[CLASS_REPLAY] && count_reg[32*CLASS_REPLAY+:32] == 32'hFFFF_FFFF);

  c_ecc_corr_count_saturated :
  cover property (count_event[CLASS_ECC_CORR] && count_reg[32*CLASS_ECC_CORR+:32] == 32'hFFFF_FFFF);

  c_ecc_uncorr_count_saturated :
  cover property (count_event[CLASS_ECC_UNCORR] &&
      count_reg[32*CLASS_ECC_UNCORR+:32] == 32'hFFFF_FFFF);

  c_retrain_count_saturated :
  cover property (count_event[CLASS_RETRAIN] && count_reg[32*CLASS_RETRAIN+:32] == 32'hFFFF_FFFF);

  c_fatal_count_saturated :
  cover property (count_event[CLASS_FATAL] && count_reg[32*CLASS_FATAL+:32] == 32'hFFFF_FFFF);

  // Cover APB transfers right after each reset
  c_apb_after_rst_n :
  cover property (disable iff (1'b0) rst_n && after_rst_n && s_apb_psel);

  c_apb_after_link_reset :
  cover property (after_link_reset && s_apb_psel);

  // Cover log clears that meet a new event
  c_first_clear_meets_event :
  cover property (first_clear && (|count_event));

  c_fatal_clear_meets_event :
  cover property (fatal_clear && fatal_valid_reg && fatal_event);

  // Cover an injection write against its clear, and events that meet
  c_inject_write_at_clear :
  cover property (inject_write_at_clear);

  c_ecc_write_at_clear :
  cover property (ecc_write_at_clear);

  c_events_together :
  cover property (events_together);

  c_irq :
  cover property (irq);

endmodule

bind tlr_csr tlr_csr_sva #(.SEQ_W(SEQ_W)) u_csr_sva (.*);
