// Transmit path checker

module tlr_tx_sva #(
    parameter SEQ_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    input wire [511:0] s_tx_data,
    input wire         s_tx_sof,
    input wire         s_tx_valid,
    input wire         s_tx_ready,

    input wire [511:0] m_phy_tx_data,
    input wire         m_phy_tx_sof,
    input wire         m_phy_tx_valid,
    input wire         m_phy_tx_ready,

    input wire [2:0] link_state,
    input wire       link_activate,

    input wire lrsm_req,
    input wire rrsm_ack_req,
    input wire rewind_pending,

    input wire replay_active,
    input wire replay_valid,
    input wire replay_sof,
    input wire replay_poison,
    input wire replay_pop,

    input wire [SEQ_W-1:0] wr_ptr,
    input wire             window_full,
    input wire             buf_wr_en,
    input wire             buf_wr_first,
    input wire [      1:0] buf_wr_beat,
    input wire [    511:0] buf_wr_data,

    input wire       tx_boundary,
    input wire [2:0] tx_sel,
    input wire       inject_crc,
    input wire       crc_injected,
    input wire       poison_last,
    input wire       poison_sent,
    input wire       first_pending,

    // Skid and head registers inside the unit
    input wire skid_valid_reg,
    input wire skid_first_reg,
    input wire head_valid_reg
);

  `include "tlr_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || link_reset);

  wire link_init = link_state == LINK_INIT;
  wire link_active = link_state == LINK_ACTIVE;
  wire link_open = link_init || link_active;
  wire link_fatal = link_state == LINK_FATAL;

  wire in_take = s_tx_valid && s_tx_ready;
  wire sent = m_phy_tx_valid && m_phy_tx_ready;
  wire out_stall = m_phy_tx_valid && !m_phy_tx_ready;

  // Track packer framing
  logic [1:0] pack_count;
  wire pack_first = pack_count == 2'd0;
  wire pack_keep = in_take && !(pack_first && !s_tx_sof);

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) pack_count <= 2'd0;
    else if (pack_keep) pack_count <= pack_count + 2'd1;
  end

  // Track flits on the PHY
  logic [1:0] sent_count;
  logic [3:0] sent_type;
  logic       sent_cut;
  logic [2:0] last_state;
  wire        enter_quiet = !link_open && (last_state == LINK_INIT || last_state == LINK_ACTIVE);
  wire        leave_active = link_init && last_state == LINK_ACTIVE && sent_type != TYPE_INIT;

  always_ff @(posedge clk) last_state <= link_state;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      sent_count <= 2'd0;
      sent_type  <= TYPE_IDLE;
      sent_cut   <= 1'b0;
    end else begin
      if (sent) sent_count <= m_phy_tx_sof ? 2'd1 : sent_count + 2'd1;
      if (sent && m_phy_tx_sof) sent_type <= m_phy_tx_data[3:0];
      if (sent && m_phy_tx_sof) sent_cut <= 1'b0;
      else if (enter_quiet || leave_active) sent_cut <= 1'b1;
    end
  end

  // Track the flit chosen last
  logic [2:0] chosen_src;
  logic       chosen_poison;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      chosen_src <= SRC_IDLE;
      chosen_poison <= 1'b0;
    end else if (tx_boundary) begin
      chosen_src <= tx_sel;
      chosen_poison <= replay_pop && replay_poison;
    end else if (replay_pop && replay_poison) begin
      chosen_poison <= 1'b1;
    end
  end

  // Queue kept packer beats until the buffer write
  logic [511:0] pend_data                          [2];
  logic [  1:0] pend_count;
  wire  [  1:0] pend_pop = {1'b0, buf_wr_en};
  wire          pend_slot = pend_count != pend_pop;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      pend_count <= 2'd0;
    end else begin
      if (buf_wr_en) pend_data[0] <= pend_data[1];
      if (pack_keep) pend_data[pend_slot] <= s_tx_data;
      pend_count <= pend_count + {1'b0, pack_keep} - pend_pop;
    end
  end

  // Count buffer writes within a flit
  logic [1:0] write_beat;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) write_beat <= 2'd0;
    else if (buf_wr_en) write_beat <= buf_wr_beat + 2'd1;
  end

  // Delay the packer data by two cycles
  logic [511:HDR_W] packer_d1;
  logic [511:HDR_W] packer_d2;
  logic             stall_d1;
  logic             active_d1;

  always_ff @(posedge clk) begin
    packer_d1 <= s_tx_data[511:HDR_W];
    packer_d2 <= packer_d1;
    stall_d1  <= out_stall;
    active_d1 <= link_active;
  end

  wire new_on_phy = m_phy_tx_valid && m_phy_tx_sof && m_phy_tx_data[3:0] == TYPE_PROTOCOL &&
      m_phy_tx_data[511:HDR_W] == packer_d2;

  // Compute the expected choice
  wire new_ready = (skid_valid_reg ? skid_first_reg : (in_take && pack_first && s_tx_sof)) &&
      !window_full && !replay_active && !rewind_pending;
  wire replay_ready = replay_valid && replay_sof && !rewind_pending;
  logic [2:0] expect_sel;

  always_comb begin
    if (lrsm_req) expect_sel = SRC_RETRY_REQ;
    else if (rrsm_ack_req) expect_sel = SRC_RETRY_ACK;
    else if (replay_ready) expect_sel = SRC_REPLAY;
    else if (new_ready) expect_sel = SRC_NEW;
    else expect_sel = SRC_IDLE;
  end

  // Decode a sent header
  wire [SEQ_W-1:0] sent_seq = m_phy_tx_data[HDR_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] sent_ack = m_phy_tx_data[HDR_ACK_LSB+:SEQ_W];
  wire sent_ack_valid = m_phy_tx_data[HDR_ACK_VALID_BIT];
  // A replayed flit whose first beat was uncorrectable goes out with type 0 and is not control
  wire [3:0] sent_type_now = m_phy_tx_sof ? m_phy_tx_data[3:0] : sent_type;
  wire sent_control = sent_type_now inside {TYPE_IDLE, TYPE_RETRY_REQ, TYPE_RETRY_ACK, TYPE_INIT};

  // Ports closed in reset
  a_reset_quiet :
  assert property (disable iff (1'b0) (!rst_n || link_reset) |-> !s_tx_ready && !m_phy_tx_valid)
  else $error("port open during reset");

  // Packer contract
  a_packer_hold :
  assert property (s_tx_valid && !s_tx_ready |=> s_tx_valid && $stable(
      s_tx_data
  ) && $stable(
      s_tx_sof
  ))
  else $error("packer changed a beat that was not taken");

  a_packer_burst :
  assert property (!link_fatal && !pack_first |-> s_tx_valid)
  else $error("packer dropped valid inside a flit");

  // PHY handshake
  a_phy_hold :
  assert property (out_stall |=> $changed(
      link_state
  ) || (m_phy_tx_valid && $stable(
      m_phy_tx_data
  ) && $stable(
      m_phy_tx_sof
  )))
  else $error("PHY beat changed while stalled");

  a_phy_sof :
  assert property (sent && m_phy_tx_sof |-> sent_count == 2'd0 || sent_cut)
  else $error("start of flit after %0d beats", sent_count);

  a_phy_body :
  assert property (sent && !m_phy_tx_sof |-> sent_count != 2'd0 && !sent_cut)
  else $error("beat sent outside a flit");

  a_quiet_states :
  assert property (!link_open |-> !m_phy_tx_valid && !tx_boundary)
  else $error("transmit active in link state %0d", link_state);

  a_init_only :
  assert property (link_init && m_phy_tx_valid |-> (m_phy_tx_sof ? m_phy_tx_data[3:0] : sent_type) ==
      TYPE_INIT)
  else $error("non-init beat sent in INIT");

  // First beat caught by a link change
  a_drain_first :
  assert property (!link_active && !link_fatal && skid_valid_reg && skid_first_reg &&
      (!head_valid_reg || !link_init) |=> buf_wr_first || link_fatal)
  else $error("accepted first beat left in the skid outside ACTIVE");

  a_accept_flagged :
  assert property (in_take && pack_first && s_tx_sof |=> first_pending)
  else $error("accepted first beat neither written nor flagged");

  a_fatal_closed :
  assert property (link_fatal |-> !s_tx_ready && !buf_wr_en)
  else $error("transfer in FATAL");

  // Flit boundary choice
  a_boundary_pulse :
  assert property (tx_boundary |=> !tx_boundary)
  else $error("boundary in two consecutive cycles");

  a_activate_hold :
  assert property (link_activate |-> !tx_boundary)
  else $error("flit started in the activation cycle");

  // An idle names the next number to assign, which is only true with no
  // replay to come. A replay stopped at an uncorrectable flit has no more to
  // send, and the link goes fatal behind it.
  logic poison_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset || !link_active) poison_seen_reg <= 1'b0;
    else if (poison_last) poison_seen_reg <= 1'b1;
  end

  a_idle_no_replay :
  assert property (tx_boundary && link_active && tx_sel == SRC_IDLE |->
      !rewind_pending && (!replay_active || poison_last || poison_seen_reg))
  else $error("idle flit chosen while a replay is pending or running");

  a_init_choice :
  assert property (tx_boundary && link_init |-> tx_sel == SRC_INIT)
  else $error("source %0d chosen in INIT", tx_sel);

  a_priority :
  assert property (tx_boundary && link_active |-> tx_sel == expect_sel)
  else $error("source %0d chosen, %0d expected", tx_sel, expect_sel);

  a_new_allowed :
  assert property (tx_boundary && tx_sel == SRC_NEW |->
      !window_full && !replay_active && !rewind_pending)
  else $error("NEW chosen while blocked");

  a_replay_start :
  assert property (tx_boundary && tx_sel == SRC_REPLAY |-> replay_pop && replay_sof)
  else $error("replay chosen without its first beat");

  a_pop_valid :
  assert property (replay_pop |-> replay_valid)
  else $error("replay FIFO popped while empty");

  // Two-cycle NEW latency
  a_new_latency :
  assert property (tx_boundary && tx_sel == SRC_NEW && !skid_valid_reg |->
      ##2 (stall_d1 || !active_d1 || !link_active || new_on_phy))
  else $error("NEW flit not on the PHY two cycles after the choice");

  // Header stamping
  a_retry_req_seq :
  assert property (sent && m_phy_tx_sof && m_phy_tx_data[3:0] == TYPE_RETRY_REQ && sent_ack_valid |->
      sent_seq == sent_ack + 1'b1)
  else $error("retry request seq %0d with ack %0d", sent_seq, sent_ack);

  a_control_payload :
  assert property (sent && sent_control |->
      (m_phy_tx_sof ? m_phy_tx_data[511:HDR_W] == '0 :
       (sent_count == 2'd3 ? m_phy_tx_data[CRC_LSB-1:0] == '0 : m_phy_tx_data == '0)))
  else $error("control flit with a payload");

  // One buffer write per kept beat
  a_write_first :
  assert property (buf_wr_en |-> buf_wr_first == (buf_wr_beat == 2'd0))
  else $error("first write flag on beat %0d", buf_wr_beat);

  a_write_order :
  assert property (buf_wr_en |-> buf_wr_beat == write_beat)
  else $error("buffer write of beat %0d, beat %0d expected", buf_wr_beat, write_beat);

  a_write_pending :
  assert property (pend_count <= 2'd2 && !(buf_wr_en && pend_count == 2'd0))
  else $error("buffer writes out of step with the packer");

  a_write_data :
  assert property (buf_wr_en |-> buf_wr_data[479:HDR_W] == pend_data[0][479:HDR_W] &&
      (buf_wr_first || buf_wr_data[HDR_W-1:0] == pend_data[0][HDR_W-1:0]) &&
      (buf_wr_beat == 2'd3 || buf_wr_data[511:480] == pend_data[0][511:480]))
  else $error("buffer write data differs from the packer beat");

  a_write_header :
  assert property (buf_wr_first |-> buf_wr_data[3:0] == TYPE_PROTOCOL &&
      buf_wr_data[HDR_SEQ_LSB+:SEQ_W] == wr_ptr && buf_wr_data[HDR_ACK_VALID_BIT:HDR_ACK_LSB] == '0)
  else $error("stored header wrong");

  // Injection and poison
  a_crc_injected :
  assert property (crc_injected |->
      tx_boundary && inject_crc && (tx_sel == SRC_NEW || tx_sel == SRC_REPLAY))
  else $error("CRC injection on a flit that is not a protocol flit");

  a_poison_last :
  assert property (poison_last |-> chosen_src == SRC_REPLAY && chosen_poison)
  else $error("poison found in a clean flit");

  a_poison_sent :
  assert property (poison_sent |-> sent && sent_count == 2'd3 && !m_phy_tx_sof)
  else $error("poison reported on a beat that does not end a flit");

  // Cover the transmit choices
  wire choose = tx_boundary && link_active;

  c_src_init :
  cover property (tx_boundary && link_init && tx_sel == SRC_INIT);

  c_src_retry_req :
  cover property (choose && tx_sel == SRC_RETRY_REQ);

  c_src_retry_ack :
  cover property (choose && tx_sel == SRC_RETRY_ACK);

  c_src_replay :
  cover property (choose && tx_sel == SRC_REPLAY);

  c_src_new :
  cover property (choose && tx_sel == SRC_NEW);

  c_src_idle :
  cover property (choose && tx_sel == SRC_IDLE);

  // Request out past a full window and a stalled packer
  c_req_window_full_stalled :
  cover property (choose && tx_sel == SRC_RETRY_REQ && window_full && s_tx_valid && !s_tx_ready);

  // Cover injection, poison and framing on the transmit side
  c_crc_injected_new :
  cover property (crc_injected && tx_sel == SRC_NEW);

  c_crc_injected_replay :
  cover property (crc_injected && tx_sel == SRC_REPLAY);

  c_poison_sent :
  cover property (poison_sent);

  c_tx_stray_beat :
  cover property (in_take && pack_first && !s_tx_sof);

  c_tx_cut_flit :
  cover property ((enter_quiet || leave_active) && sent_count != 2'd0);

  c_tx_drain_new :
  cover property (!link_active && !link_fatal && buf_wr_en && !buf_wr_first);

endmodule

bind tlr_tx tlr_tx_sva #(.SEQ_W(SEQ_W)) u_sva (.*);
