// APB registers, counters and logs

module tlr_csr #(
    parameter        SEQ_W         = 8,
    parameter [15:0] HOLDOFF_RESET = 16'd256
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire irq,

    // Control and configuration
    output wire        link_reset,
    output wire [15:0] retry_timeout,
    output wire [19:0] init_timeout,
    output wire [15:0] init_holdoff,

    // Injection
    output wire inject_crc,
    input  wire crc_injected,
    output wire inject_ecc_single,
    output wire inject_ecc_double,
    input  wire ecc_injected,

    // Status
    input wire [      2:0] link_state,
    input wire             init_fresh,
    input wire             retry_open,
    input wire             phy_retrain_req,
    input wire [SEQ_W-1:0] rx_expected,
    input wire [SEQ_W-1:0] wr_ptr,
    input wire [SEQ_W-1:0] ack_ptr,
    input wire             first_pending,

    // Events
    input wire             crc_corrected,
    input wire [SEQ_W-1:0] crc_corrected_seq,
    input wire             replay_event,
    input wire [SEQ_W-1:0] replay_seq,
    input wire             ecc_corrected,
    input wire             ecc_uncorrectable,
    input wire [SEQ_W-1:0] ecc_seq,
    input wire             retrain_event,
    input wire [SEQ_W-1:0] retrain_seq,
    input wire             fatal_event,
    input wire [      3:0] fatal_cause
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "tlr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COUNTERS = 6;
  localparam BYTES = APB_DATA_W / 8;

  // LINK_STATUS fields
  localparam STATUS_STATE_LSB = 0;
  localparam STATUS_RETRY_OPEN_BIT = 3;
  localparam STATUS_RETRAIN_REQ_BIT = 4;
  localparam STATUS_FRESH_BIT = 5;
  localparam STATUS_EXPECTED_LSB = 8;
  localparam STATUS_WR_PTR_LSB = 16;
  localparam STATUS_ACK_PTR_LSB = 24;

  // Log fields
  localparam LOG_VALID_BIT = 0;
  localparam FIRST_CLASS_LSB = 1;
  localparam FIRST_SEQ_LSB = 8;
  localparam FATAL_CAUSE_LSB = 4;
  localparam FATAL_ACK_PTR_LSB = 8;
  localparam FATAL_WR_PTR_LSB = 16;

  // Accept and ignore the protection type
  wire unused_pprot = ^s_apb_pprot;

  reg link_reset_reg;
  reg inject_crc_reg;
  reg inject_single_reg;
  reg inject_double_reg;
  reg [RETRY_TIMEOUT_W-1:0] retry_timeout_reg;
  reg [INIT_TIMEOUT_W-1:0] init_timeout_reg;
  reg [INIT_HOLDOFF_W-1:0] init_holdoff_reg;
  reg [SEV_W-1:0] int_status_reg;
  reg [SEV_W-1:0] int_enable_reg;
  reg [SEV_W-1:0] int_mask_reg;
  reg irq_reg;
  reg [COUNTERS*APB_DATA_W-1:0] count_reg;
  reg first_valid_reg;
  reg [CLASS_W-1:0] first_class_reg;
  reg [SEQ_W-1:0] first_seq_reg;
  reg fatal_valid_reg;
  reg [CAUSE_W-1:0] fatal_cause_reg;
  reg [SEQ_W-1:0] fatal_ack_reg;
  reg [SEQ_W-1:0] fatal_wr_reg;

  // Qualify the APB phases
  wire access = rst_n && s_apb_psel && s_apb_penable;
  wire write_access = access && s_apb_pwrite;
  wire read_access = access && !s_apb_pwrite;

  // Decode the address
  wire hit_id = s_apb_paddr == REG_ID;
  wire hit_ctrl = s_apb_paddr == REG_CTRL;
  wire hit_retry_timeout = s_apb_paddr == REG_RETRY_TIMEOUT;
  wire hit_init_timeout = s_apb_paddr == REG_INIT_TIMEOUT;
  wire hit_link_status = s_apb_paddr == REG_LINK_STATUS;
  wire hit_int_status = s_apb_paddr == REG_INT_STATUS;
  wire hit_int_enable = s_apb_paddr == REG_INT_ENABLE;
  wire hit_int_mask = s_apb_paddr == REG_INT_MASK;
  wire hit_first_err = s_apb_paddr == REG_FIRST_ERR;
  wire hit_fatal_log = s_apb_paddr == REG_FATAL_LOG;
  wire hit_init_holdoff = s_apb_paddr == REG_INIT_HOLDOFF;

  wire [COUNTERS-1:0] hit_count;
  assign hit_count[CLASS_CRC] = s_apb_paddr == REG_CNT_CRC;
  assign hit_count[CLASS_REPLAY] = s_apb_paddr == REG_CNT_REPLAY;
  assign hit_count[CLASS_ECC_CORR] = s_apb_paddr == REG_CNT_ECC_CORR;
  assign hit_count[CLASS_ECC_UNCORR] = s_apb_paddr == REG_CNT_ECC_UNCORR;
  assign hit_count[CLASS_RETRAIN] = s_apb_paddr == REG_CNT_RETRAIN;
  assign hit_count[CLASS_FATAL] = s_apb_paddr == REG_CNT_FATAL;

  wire hit_read_only = hit_id || hit_link_status;
  wire hit_any = hit_read_only || hit_ctrl || hit_retry_timeout || hit_init_timeout ||
      hit_int_status || hit_int_enable || hit_int_mask || (|hit_count) || hit_first_err ||
      hit_fatal_log || hit_init_holdoff;

  // Flag unmapped, unaligned and read-only writes
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access && (!hit_any || (s_apb_pwrite && hit_read_only));

  wire low_byte_write = write_access && s_apb_pstrb[0];

  // Hold control and injection bits
  wire ctrl_write = low_byte_write && hit_ctrl;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_reset_reg <= 1'b0;
      inject_crc_reg <= 1'b0;
      inject_single_reg <= 1'b0;
      inject_double_reg <= 1'b0;
    end else begin
      link_reset_reg <= ctrl_write && s_apb_pwdata[CTRL_LINK_RESET_BIT];
      if (ctrl_write) begin
        inject_crc_reg <= s_apb_pwdata[CTRL_INJ_CRC_BIT];
        inject_single_reg <= s_apb_pwdata[CTRL_INJ_ECC_SINGLE_BIT];
        inject_double_reg <= s_apb_pwdata[CTRL_INJ_ECC_DOUBLE_BIT];
      end else begin
        if (crc_injected) begin
          inject_crc_reg <= 1'b0;
        end
        if (ecc_injected) begin
          inject_single_reg <= 1'b0;
          inject_double_reg <= 1'b0;
        end
      end
    end
  end

  // Expand the byte strobes over the timeout bits
  wire [INIT_TIMEOUT_W-1:0] byte_mask;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < INIT_TIMEOUT_W; bit_index = bit_index + 1) begin : g_mask
      assign byte_mask[bit_index] = s_apb_pstrb[bit_index/8];
    end
  endgenerate

  // Write the timeouts and the hold-off
  wire retry_timeout_write = write_access && hit_retry_timeout;
  wire init_timeout_write = write_access && hit_init_timeout;
  wire init_holdoff_write = write_access && hit_init_holdoff;

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_timeout_reg <= RETRY_TIMEOUT_RESET;
      init_timeout_reg  <= INIT_TIMEOUT_RESET;
      init_holdoff_reg  <= HOLDOFF_RESET;
    end else begin
      if (retry_timeout_write) begin
        retry_timeout_reg <= (retry_timeout_reg & ~byte_mask[RETRY_TIMEOUT_W-1:0]) |
            (s_apb_pwdata[RETRY_TIMEOUT_W-1:0] & byte_mask[RETRY_TIMEOUT_W-1:0]);
      end
      if (init_timeout_write) begin
        init_timeout_reg <= (init_timeout_reg & ~byte_mask[INIT_TIMEOUT_W-1:0]) |
            (s_apb_pwdata[INIT_TIMEOUT_W-1:0] & byte_mask[INIT_TIMEOUT_W-1:0]);
      end
      if (init_holdoff_write) begin
        init_holdoff_reg <= (init_holdoff_reg & ~byte_mask[INIT_HOLDOFF_W-1:0]) |
            (s_apb_pwdata[INIT_HOLDOFF_W-1:0] & byte_mask[INIT_HOLDOFF_W-1:0]);
      end
    end
  end

  // Gather events by severity
  wire [SEV_W-1:0] severity_event;
  assign severity_event[SEV_LOW] = crc_corrected || replay_event || ecc_corrected;
  assign severity_event[SEV_MEDIUM] = retrain_event;
  assign severity_event[SEV_HIGH] = ecc_uncorrectable || fatal_event;

  // Update interrupt status, enable and mask
  wire [SEV_W-1:0] status_clear = (low_byte_write && hit_int_status) ?
      s_apb_pwdata[SEV_W-1:0] : {SEV_W{1'b0}};
  wire [SEV_W-1:0] int_status_next = (int_status_reg & ~status_clear) |
      (severity_event & int_enable_reg);
  wire [SEV_W-1:0] int_mask_next = (low_byte_write && hit_int_mask) ?
      s_apb_pwdata[SEV_W-1:0] : int_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {SEV_W{1'b0}};
      int_enable_reg <= {SEV_W{1'b1}};
      int_mask_reg <= {SEV_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      int_status_reg <= int_status_next;
      if (low_byte_write && hit_int_enable) begin
        int_enable_reg <= s_apb_pwdata[SEV_W-1:0];
      end
      int_mask_reg <= int_mask_next;

      // Take irq from the next status and mask, so it changes in the same cycle
      // as the registers it reflects.
      irq_reg <= |(int_status_next & ~int_mask_next);
    end
  end

  // Index counter events by class
  wire [COUNTERS-1:0] count_event;
  assign count_event[CLASS_CRC] = crc_corrected;
  assign count_event[CLASS_REPLAY] = replay_event;
  assign count_event[CLASS_ECC_CORR] = ecc_corrected;
  assign count_event[CLASS_ECC_UNCORR] = ecc_uncorrectable;
  assign count_event[CLASS_RETRAIN] = retrain_event;
  assign count_event[CLASS_FATAL] = fatal_event;

  // Increment each write data byte once for all counters
  wire [APB_DATA_W-1:0] data_plus_one;
  wire [BYTES-1:0] data_byte_full;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_data_byte
      assign data_plus_one[8*byte_index+:8] = s_apb_pwdata[8*byte_index+:8] + 8'd1;
      assign data_byte_full[byte_index] = &s_apb_pwdata[8*byte_index+:8];
    end
  endgenerate

  // Count with saturation and write plus increment
  //
  // Increment each byte on its own and take the carry from the byte all-ones
  // flags. The APB decode then only steers byte muxes ahead of a 4-bit carry
  // chain, instead of feeding a 32-bit incrementer.
  wire [COUNTERS*APB_DATA_W-1:0] count_next;

  genvar count_index;
  generate
    for (count_index = 0; count_index < COUNTERS; count_index = count_index + 1) begin : g_count
      wire [APB_DATA_W-1:0] current = count_reg[APB_DATA_W*count_index+:APB_DATA_W];
      wire [BYTES-1:0] byte_write = {BYTES{write_access && hit_count[count_index]}} & s_apb_pstrb;
      wire [APB_DATA_W-1:0] base;
      wire [APB_DATA_W-1:0] base_plus_one;
      wire [BYTES-1:0] base_full;
      wire [APB_DATA_W-1:0] incremented;

      // Merge written bytes with the count
      for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_byte
        wire [7:0] current_byte = current[8*byte_index+:8];
        assign base[8*byte_index+:8] = byte_write[byte_index] ?
            s_apb_pwdata[8*byte_index+:8] : current_byte;
        assign base_plus_one[8*byte_index+:8] = byte_write[byte_index] ?
            data_plus_one[8*byte_index+:8] : current_byte + 8'd1;
        assign base_full[byte_index] = byte_write[byte_index] ?
            data_byte_full[byte_index] : &current_byte;
      end

      // Carry across bytes and hold at all ones
      wire [BYTES-1:0] carry = {&base_full[2:0], &base_full[1:0], base_full[0], 1'b1};
      wire saturated = &base_full;

      for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_step
        assign incremented[8*byte_index+:8] = (carry[byte_index] && !saturated) ?
            base_plus_one[8*byte_index+:8] : base[8*byte_index+:8];
      end

      assign count_next[APB_DATA_W*count_index+:APB_DATA_W] = count_event[count_index] ?
          incremented : base;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNTERS * APB_DATA_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  // Pick the lowest event class
  reg [CLASS_W-1:0] event_class;
  reg [  SEQ_W-1:0] event_seq;

  always @* begin
    if (crc_corrected) begin
      event_class = CLASS_CRC;
      event_seq   = crc_corrected_seq;
    end else if (replay_event) begin
      event_class = CLASS_REPLAY;
      event_seq   = replay_seq;
    end else if (ecc_corrected) begin
      event_class = CLASS_ECC_CORR;
      event_seq   = ecc_seq;
    end else if (ecc_uncorrectable) begin
      event_class = CLASS_ECC_UNCORR;
      event_seq   = ecc_seq;
    end else if (retrain_event) begin
      event_class = CLASS_RETRAIN;
      event_seq   = retrain_seq;
    end else begin
      event_class = CLASS_FATAL;
      event_seq   = ack_ptr;
    end
  end

  // Capture the first error
  wire first_clear = low_byte_write && hit_first_err && s_apb_pwdata[LOG_VALID_BIT];

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
      first_class_reg <= {CLASS_W{1'b0}};
      first_seq_reg   <= {SEQ_W{1'b0}};
    end else if ((|count_event) && (!first_valid_reg || first_clear)) begin
      first_valid_reg <= 1'b1;
      first_class_reg <= event_class;
      first_seq_reg   <= event_seq;
    end else if (first_clear) begin
      first_valid_reg <= 1'b0;
      first_class_reg <= {CLASS_W{1'b0}};
      first_seq_reg   <= {SEQ_W{1'b0}};
    end
  end

  // Count an accepted flit that FATAL kept from being written, because it is
  // lost like the stored ones and the log must name it.
  wire [SEQ_W-1:0] fatal_wr_ptr = wr_ptr + {{(SEQ_W - 1) {1'b0}}, first_pending};

  // Capture the fatal log
  wire fatal_clear = low_byte_write && hit_fatal_log && s_apb_pwdata[LOG_VALID_BIT];

  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_valid_reg <= 1'b0;
      fatal_cause_reg <= {CAUSE_W{1'b0}};
      fatal_ack_reg   <= {SEQ_W{1'b0}};
      fatal_wr_reg    <= {SEQ_W{1'b0}};
    end else if (fatal_event && (!fatal_valid_reg || fatal_clear)) begin
      fatal_valid_reg <= 1'b1;
      fatal_cause_reg <= fatal_cause;
      fatal_ack_reg   <= ack_ptr;
      fatal_wr_reg    <= fatal_wr_ptr;
    end else if (fatal_clear) begin
      fatal_valid_reg <= 1'b0;
      fatal_cause_reg <= {CAUSE_W{1'b0}};
      fatal_ack_reg   <= {SEQ_W{1'b0}};
      fatal_wr_reg    <= {SEQ_W{1'b0}};
    end
  end

  // Select read data
  reg [APB_DATA_W-1:0] read_data;

  always @* begin
    read_data = {APB_DATA_W{1'b0}};
    case (s_apb_paddr)
      REG_ID: read_data = ID_VALUE;
      REG_CTRL: begin
        read_data[CTRL_INJ_CRC_BIT] = inject_crc_reg;
        read_data[CTRL_INJ_ECC_SINGLE_BIT] = inject_single_reg;
        read_data[CTRL_INJ_ECC_DOUBLE_BIT] = inject_double_reg;
      end
      REG_RETRY_TIMEOUT: read_data[RETRY_TIMEOUT_W-1:0] = retry_timeout_reg;
      REG_INIT_TIMEOUT: read_data[INIT_TIMEOUT_W-1:0] = init_timeout_reg;
      REG_LINK_STATUS: begin
        read_data[STATUS_STATE_LSB+:LINK_STATE_W] = link_state;
        read_data[STATUS_RETRY_OPEN_BIT] = retry_open;
        read_data[STATUS_RETRAIN_REQ_BIT] = phy_retrain_req;
        read_data[STATUS_FRESH_BIT] = init_fresh;
        read_data[STATUS_EXPECTED_LSB+:SEQ_W] = rx_expected;
        read_data[STATUS_WR_PTR_LSB+:SEQ_W] = wr_ptr;
        read_data[STATUS_ACK_PTR_LSB+:SEQ_W] = ack_ptr;
      end
      REG_INT_STATUS: read_data[SEV_W-1:0] = int_status_reg;
      REG_INT_ENABLE: read_data[SEV_W-1:0] = int_enable_reg;
      REG_INT_MASK: read_data[SEV_W-1:0] = int_mask_reg;
      REG_CNT_CRC: read_data = count_reg[APB_DATA_W*CLASS_CRC+:APB_DATA_W];
      REG_CNT_REPLAY: read_data = count_reg[APB_DATA_W*CLASS_REPLAY+:APB_DATA_W];
      REG_CNT_ECC_CORR: read_data = count_reg[APB_DATA_W*CLASS_ECC_CORR+:APB_DATA_W];
      REG_CNT_ECC_UNCORR: read_data = count_reg[APB_DATA_W*CLASS_ECC_UNCORR+:APB_DATA_W];
      REG_CNT_RETRAIN: read_data = count_reg[APB_DATA_W*CLASS_RETRAIN+:APB_DATA_W];
      REG_CNT_FATAL: read_data = count_reg[APB_DATA_W*CLASS_FATAL+:APB_DATA_W];
      REG_FIRST_ERR: begin
        read_data[LOG_VALID_BIT] = first_valid_reg;
        read_data[FIRST_CLASS_LSB+:CLASS_W] = first_class_reg;
        read_data[FIRST_SEQ_LSB+:SEQ_W] = first_seq_reg;
      end
      REG_FATAL_LOG: begin
        read_data[LOG_VALID_BIT] = fatal_valid_reg;
        read_data[FATAL_CAUSE_LSB+:CAUSE_W] = fatal_cause_reg;
        read_data[FATAL_ACK_PTR_LSB+:SEQ_W] = fatal_ack_reg;
        read_data[FATAL_WR_PTR_LSB+:SEQ_W] = fatal_wr_reg;
      end
      REG_INIT_HOLDOFF: read_data[INIT_HOLDOFF_W-1:0] = init_holdoff_reg;
      default: read_data = {APB_DATA_W{1'b0}};
    endcase
  end

  // Drive outputs
  assign s_apb_prdata = read_access ? read_data : {APB_DATA_W{1'b0}};
  assign irq = irq_reg && rst_n;
  assign link_reset = link_reset_reg;
  assign retry_timeout = retry_timeout_reg;
  assign init_timeout = init_timeout_reg;
  assign init_holdoff = init_holdoff_reg;
  assign inject_crc = inject_crc_reg;
  assign inject_ecc_single = inject_single_reg;
  assign inject_ecc_double = inject_double_reg;


endmodule
