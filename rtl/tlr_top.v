// Turangi-LLR link-level retry controller

module tlr_top #(
    parameter        SEQ_W         = 8,
    parameter        WINDOW        = 64,
    parameter [15:0] HOLDOFF_RESET = 16'd256
) (
    input wire clk,
    input wire rst_n,

    // Packer
    input  wire [511:0] s_tx_data,
    input  wire         s_tx_sof,
    input  wire         s_tx_valid,
    output wire         s_tx_ready,

    // PHY transmit
    output wire [511:0] m_phy_tx_data,
    output wire         m_phy_tx_sof,
    output wire         m_phy_tx_valid,
    input  wire         m_phy_tx_ready,

    // PHY receive
    input wire [511:0] s_phy_rx_data,
    input wire         s_phy_rx_sof,
    input wire         s_phy_rx_valid,

    // Unpacker
    output wire [511:0] m_rx_data,
    output wire         m_rx_sof,
    output wire         m_rx_valid,

    // PHY status and control
    input  wire phy_link_up,
    input  wire phy_retrain_done,
    output wire phy_retrain_req,

    // Registers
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

    output wire irq
);

  `include "tlr_defs.vh"

  // Configuration and control
  wire                       link_reset;
  wire [RETRY_TIMEOUT_W-1:0] retry_timeout;
  wire [ INIT_TIMEOUT_W-1:0] init_timeout;
  wire [ INIT_HOLDOFF_W-1:0] init_holdoff;
  wire                       inject_crc;
  wire                       inject_ecc_single;
  wire                       inject_ecc_double;
  wire                       crc_injected;
  wire                       ecc_injected;

  // Link state
  wire [   LINK_STATE_W-1:0] link_state;
  wire                       link_fatal;
  wire                       rx_open;
  wire                       init_fresh;
  wire                       init_phase;
  wire                       link_activate;
  wire [          SEQ_W-1:0] activate_seq;
  wire                       init_timeout_event;
  wire                       fatal_event;
  wire [        CAUSE_W-1:0] fatal_cause;

  // Receive verdicts
  wire                       rx_bad;
  wire                       rx_deliver;
  wire                       rx_lost;
  wire                       rx_idle_match;
  wire                       rx_retry_req;
  wire                       rx_retry_ack;
  wire                       rx_init;
  wire                       rx_noninit;
  wire                       rx_ack;
  wire [          SEQ_W-1:0] rx_seq;
  wire [          SEQ_W-1:0] rx_ack_seq;
  wire                       rx_fresh;
  wire                       rx_phase;
  wire [          SEQ_W-1:0] rx_expected;
  wire                       rx_ack_valid;

  // Transmit arbitration
  wire                       tx_boundary;
  wire [          SRC_W-1:0] tx_sel;
  wire                       poison_sent;
  wire                       first_pending;

  // Local retry
  wire                       lrsm_req;
  wire                       retry_open;
  wire                       lrsm_fatal;
  wire                       crc_corrected;
  wire [          SEQ_W-1:0] crc_corrected_seq;
  wire                       retrain_req;
  wire                       retrain_event;

  // Remote retry
  wire                       rrsm_ack_req;
  wire [          SEQ_W-1:0] rrsm_ack_seq;
  wire                       rewind;
  wire                       rewind_pending;
  wire [          SEQ_W-1:0] rewind_seq;
  wire                       req_window_error;
  wire                       init_window_error;
  wire                       replay_event;
  wire [          SEQ_W-1:0] replay_seq;

  // Replay buffer
  wire                       buf_wr_en;
  wire                       buf_wr_first;
  wire [     BEAT_IDX_W-1:0] buf_wr_beat;
  wire [         BEAT_W-1:0] buf_wr_data;
  wire [          SEQ_W-1:0] wr_ptr;
  wire [          SEQ_W-1:0] ack_ptr;
  wire                       window_full;
  wire                       ack_error;
  wire                       replay_active;
  wire                       replay_valid;
  wire [         BEAT_W-1:0] replay_data;
  wire                       replay_sof;
  wire                       replay_poison;
  wire                       replay_pop;
  wire                       ecc_corrected;
  wire                       ecc_uncorrectable;
  wire [          SEQ_W-1:0] ecc_seq;

  tlr_tx #(
      .SEQ_W (SEQ_W),
      .WINDOW(WINDOW)
  ) u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_reset    (link_reset),
      .s_tx_data     (s_tx_data),
      .s_tx_sof      (s_tx_sof),
      .s_tx_valid    (s_tx_valid),
      .s_tx_ready    (s_tx_ready),
      .m_phy_tx_data (m_phy_tx_data),
      .m_phy_tx_sof  (m_phy_tx_sof),
      .m_phy_tx_valid(m_phy_tx_valid),
      .m_phy_tx_ready(m_phy_tx_ready),
      .link_state    (link_state),
      .link_activate (link_activate),
      .init_fresh    (init_fresh),
      .init_phase    (init_phase),
      .lrsm_req      (lrsm_req),
      .rrsm_ack_req  (rrsm_ack_req),
      .rrsm_ack_seq  (rrsm_ack_seq),
      .rewind_pending(rewind_pending),
      .rx_expected   (rx_expected),
      .rx_ack_valid  (rx_ack_valid),
      .replay_active (replay_active),
      .replay_valid  (replay_valid),
      .replay_data   (replay_data),
      .replay_sof    (replay_sof),
      .replay_poison (replay_poison),
      .replay_pop    (replay_pop),
      .wr_ptr        (wr_ptr),
      .window_full   (window_full),
      .buf_wr_en     (buf_wr_en),
      .buf_wr_first  (buf_wr_first),
      .buf_wr_beat   (buf_wr_beat),
      .buf_wr_data   (buf_wr_data),
      .tx_boundary   (tx_boundary),
      .tx_sel        (tx_sel),
      .inject_crc    (inject_crc),
      .crc_injected  (crc_injected),
      .poison_sent   (poison_sent),
      .first_pending (first_pending)
  );

  tlr_rbuf #(
      .SEQ_W (SEQ_W),
      .WINDOW(WINDOW)
  ) u_rbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset       (link_reset),
      .halt             (link_fatal),
      .wr_en            (buf_wr_en),
      .wr_first         (buf_wr_first),
      .wr_beat          (buf_wr_beat),
      .wr_data          (buf_wr_data),
      .wr_ptr           (wr_ptr),
      .ack_ptr          (ack_ptr),
      .window_full      (window_full),
      .ack_valid        (rx_ack),
      .ack_seq          (rx_ack_seq),
      .ack_error        (ack_error),
      .rewind           (rewind),
      .rewind_seq       (rewind_seq),
      .replay_active    (replay_active),
      .replay_valid     (replay_valid),
      .replay_data      (replay_data),
      .replay_sof       (replay_sof),
      .replay_poison    (replay_poison),
      .replay_pop       (replay_pop),
      .inject_ecc_single(inject_ecc_single),
      .inject_ecc_double(inject_ecc_double),
      .ecc_injected     (ecc_injected),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_seq          (ecc_seq)
  );

  tlr_rx #(
      .SEQ_W (SEQ_W),
      .WINDOW(WINDOW)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_reset    (link_reset),
      .s_phy_rx_data (s_phy_rx_data),
      .s_phy_rx_sof  (s_phy_rx_sof),
      .s_phy_rx_valid(s_phy_rx_valid),
      .m_rx_data     (m_rx_data),
      .m_rx_sof      (m_rx_sof),
      .m_rx_valid    (m_rx_valid),
      .link_state    (link_state),
      .rx_open       (rx_open),
      .rx_bad        (rx_bad),
      .rx_deliver    (rx_deliver),
      .rx_lost       (rx_lost),
      .rx_idle_match (rx_idle_match),
      .rx_retry_req  (rx_retry_req),
      .rx_retry_ack  (rx_retry_ack),
      .rx_init       (rx_init),
      .rx_noninit    (rx_noninit),
      .rx_ack        (rx_ack),
      .rx_seq        (rx_seq),
      .rx_ack_seq    (rx_ack_seq),
      .rx_fresh      (rx_fresh),
      .rx_phase      (rx_phase),
      .rx_expected   (rx_expected),
      .rx_ack_valid  (rx_ack_valid)
  );

  tlr_lrsm #(
      .SEQ_W(SEQ_W)
  ) u_lrsm (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_reset        (link_reset),
      .link_state        (link_state),
      .link_activate     (link_activate),
      .rx_bad            (rx_bad),
      .rx_lost           (rx_lost),
      .rx_deliver        (rx_deliver),
      .rx_idle_match     (rx_idle_match),
      .rx_retry_ack      (rx_retry_ack),
      .rx_seq            (rx_seq),
      .rx_expected       (rx_expected),
      .tx_boundary       (tx_boundary),
      .tx_sel            (tx_sel),
      .retry_timeout     (retry_timeout),
      .init_timeout_event(init_timeout_event),
      .phy_retrain_req   (phy_retrain_req),
      .phy_retrain_done  (phy_retrain_done),
      .lrsm_req          (lrsm_req),
      .retry_open        (retry_open),
      .lrsm_fatal        (lrsm_fatal),
      .crc_corrected     (crc_corrected),
      .crc_corrected_seq (crc_corrected_seq),
      .retrain_req       (retrain_req),
      .retrain_event     (retrain_event)
  );

  tlr_rrsm #(
      .SEQ_W (SEQ_W),
      .WINDOW(WINDOW)
  ) u_rrsm (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset       (link_reset),
      .link_state       (link_state),
      .rx_retry_req     (rx_retry_req),
      .rx_seq           (rx_seq),
      .link_activate    (link_activate),
      .activate_seq     (activate_seq),
      .ack_ptr          (ack_ptr),
      .wr_ptr           (wr_ptr),
      .tx_boundary      (tx_boundary),
      .tx_sel           (tx_sel),
      .rrsm_ack_req     (rrsm_ack_req),
      .rrsm_ack_seq     (rrsm_ack_seq),
      .rewind           (rewind),
      .rewind_seq       (rewind_seq),
      .rewind_pending   (rewind_pending),
      .req_window_error (req_window_error),
      .init_window_error(init_window_error),
      .replay_event     (replay_event),
      .replay_seq       (replay_seq)
  );

  tlr_init #(
      .SEQ_W        (SEQ_W),
      .HOLDOFF_RESET(HOLDOFF_RESET)
  ) u_init (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_reset        (link_reset),
      .phy_link_up       (phy_link_up),
      .phy_retrain_req   (retrain_req),
      .phy_retrain_done  (phy_retrain_done),
      .rx_init           (rx_init),
      .rx_noninit        (rx_noninit),
      .rx_seq            (rx_seq),
      .rx_fresh          (rx_fresh),
      .rx_phase          (rx_phase),
      .tx_boundary       (tx_boundary),
      .tx_sel            (tx_sel),
      .init_timeout      (init_timeout),
      .init_holdoff      (init_holdoff),
      .fatal_retry       (lrsm_fatal),
      .fatal_req_window  (req_window_error),
      .fatal_ack_range   (ack_error),
      .fatal_init_window (init_window_error),
      .fatal_ecc         (poison_sent),
      .link_state        (link_state),
      .link_fatal        (link_fatal),
      .rx_open           (rx_open),
      .init_fresh        (init_fresh),
      .init_phase        (init_phase),
      .link_activate     (link_activate),
      .activate_seq      (activate_seq),
      .init_timeout_event(init_timeout_event),
      .fatal_event       (fatal_event),
      .fatal_cause       (fatal_cause)
  );

  tlr_csr #(
      .SEQ_W        (SEQ_W),
      .HOLDOFF_RESET(HOLDOFF_RESET)
  ) u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .link_reset       (link_reset),
      .retry_timeout    (retry_timeout),
      .init_timeout     (init_timeout),
      .init_holdoff     (init_holdoff),
      .inject_crc       (inject_crc),
      .crc_injected     (crc_injected),
      .inject_ecc_single(inject_ecc_single),
      .inject_ecc_double(inject_ecc_double),
      .ecc_injected     (ecc_injected),
      .link_state       (link_state),
      .init_fresh       (init_fresh),
      .retry_open       (retry_open),
      .phy_retrain_req  (retrain_req),
      .rx_expected      (rx_expected),
      .wr_ptr           (wr_ptr),
      .ack_ptr          (ack_ptr),
      .first_pending    (first_pending),
      .crc_corrected    (crc_corrected),
      .crc_corrected_seq(crc_corrected_seq),
      .replay_event     (replay_event),
      .replay_seq       (replay_seq),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_seq          (ecc_seq),
      .retrain_event    (retrain_event),
      .retrain_seq      (rx_expected),
      .fatal_event      (fatal_event),
      .fatal_cause      (fatal_cause)
  );

endmodule
