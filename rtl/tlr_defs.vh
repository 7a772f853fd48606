// Turangi-LLR shared definitions
//
// Included inside a module body, after its parameter list. Every unit that
// includes it declares the parameters SEQ_W and WINDOW.

// Every unit includes the whole table and uses only part of it, so unused
// parameters are expected here.
/* verilator lint_off UNUSEDPARAM */

// Beat and flit geometry
localparam BEAT_W = 512;
localparam BEAT_BYTES = 64;
localparam FLIT_BEATS = 4;
localparam BEAT_IDX_W = 2;
localparam FLIT_BYTES = 256;
localparam CRC_W = 32;

// Bytes of beat 3 covered by the CRC (flit bytes 192 to 251)
localparam LAST_BEAT_CRC_BYTES = 60;

// CRC field in beat 3 (flit bytes 252 to 255, least significant byte first)
localparam CRC_LSB = 480;

// Header word (flit bytes 0 to 3 of beat 0, little endian)
localparam HDR_W = 32;
localparam HDR_TYPE_LSB = 0;
localparam HDR_TYPE_W = 4;
localparam HDR_SEQ_LSB = 4;
localparam HDR_ACK_LSB = 12;
localparam HDR_FIELD_W = 8;
localparam HDR_ACK_VALID_BIT = 20;
localparam HDR_FRESH_BIT = 21;
localparam HDR_PHASE_BIT = 22;

// Flit types
localparam [3:0] TYPE_PROTOCOL = 4'h1;
localparam [3:0] TYPE_IDLE = 4'h2;
localparam [3:0] TYPE_RETRY_REQ = 4'h3;
localparam [3:0] TYPE_RETRY_ACK = 4'h4;
localparam [3:0] TYPE_INIT = 4'h5;

// Link states
localparam LINK_STATE_W = 3;
localparam [2:0] LINK_DOWN = 3'd0;
localparam [2:0] LINK_INIT = 3'd1;
localparam [2:0] LINK_ACTIVE = 3'd2;
localparam [2:0] LINK_RETRAIN = 3'd3;
localparam [2:0] LINK_FATAL = 3'd4;

// Transmit sources, in priority order
localparam SRC_W = 3;
localparam [2:0] SRC_INIT = 3'd0;
localparam [2:0] SRC_RETRY_REQ = 3'd1;
localparam [2:0] SRC_RETRY_ACK = 3'd2;
localparam [2:0] SRC_REPLAY = 3'd3;
localparam [2:0] SRC_NEW = 3'd4;
localparam [2:0] SRC_IDLE = 3'd5;

// Fatal causes
localparam CAUSE_W = 4;
localparam [3:0] CAUSE_NONE = 4'd0;
localparam [3:0] CAUSE_RETRY_EXHAUSTED = 4'd1;  // retries and retrains
localparam [3:0] CAUSE_REQ_WINDOW = 4'd2;
localparam [3:0] CAUSE_ACK_RANGE = 4'd3;
localparam [3:0] CAUSE_INIT_WINDOW = 4'd4;
localparam [3:0] CAUSE_PEER_RESET = 4'd5;
localparam [3:0] CAUSE_ECC = 4'd6;

// Error classes of the counters and the first-error log
localparam CLASS_W = 3;
localparam [2:0] CLASS_CRC = 3'd0;
localparam [2:0] CLASS_REPLAY = 3'd1;
localparam [2:0] CLASS_ECC_CORR = 3'd2;
localparam [2:0] CLASS_ECC_UNCORR = 3'd3;
localparam [2:0] CLASS_RETRAIN = 3'd4;
localparam [2:0] CLASS_FATAL = 3'd5;

// Severity classes (interrupt status, enable and mask bits)
localparam SEV_W = 3;
localparam SEV_LOW = 0;
localparam SEV_MEDIUM = 1;
localparam SEV_HIGH = 2;

// SEC-DED geometry of a stored beat
localparam LANE_W = 64;
localparam CHECK_W = 8;
localparam LANES = 8;
localparam WORD_W = 576;

// Register map (byte offsets)
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_CTRL = 12'h004;
localparam [11:0] REG_RETRY_TIMEOUT = 12'h008;
localparam [11:0] REG_INIT_TIMEOUT = 12'h00C;
localparam [11:0] REG_LINK_STATUS = 12'h010;
localparam [11:0] REG_INT_STATUS = 12'h014;
localparam [11:0] REG_INT_ENABLE = 12'h018;
localparam [11:0] REG_INT_MASK = 12'h01C;
localparam [11:0] REG_CNT_CRC = 12'h020;
localparam [11:0] REG_CNT_REPLAY = 12'h024;
localparam [11:0] REG_CNT_ECC_CORR = 12'h028;
localparam [11:0] REG_CNT_ECC_UNCORR = 12'h02C;
localparam [11:0] REG_CNT_RETRAIN = 12'h030;
localparam [11:0] REG_CNT_FATAL = 12'h034;
localparam [11:0] REG_FIRST_ERR = 12'h040;
localparam [11:0] REG_FATAL_LOG = 12'h044;
localparam [11:0] REG_INIT_HOLDOFF = 12'h050;

// Register fields
localparam [31:0] ID_VALUE = 32'h544C_5201;
localparam CTRL_LINK_RESET_BIT = 0;
localparam CTRL_INJ_CRC_BIT = 1;
localparam CTRL_INJ_ECC_SINGLE_BIT = 2;
localparam CTRL_INJ_ECC_DOUBLE_BIT = 3;
localparam RETRY_TIMEOUT_W = 16;
localparam INIT_TIMEOUT_W = 20;
localparam INIT_HOLDOFF_W = 16;
localparam [15:0] RETRY_TIMEOUT_RESET = 16'd512;
localparam [19:0] INIT_TIMEOUT_RESET = 20'd4096;

/* verilator lint_on UNUSEDPARAM */
