// Formal property twins across the two link ends

module tlr_pair_props_sva #(
    parameter WINDOW = 64,
    parameter HOLDOFF_RESET = 256,
    parameter string NAME = "A to B"
) (
    input wire clk,

    // Sending end
    input wire         rst_n_tx,
    input wire         link_reset_tx,
    input wire [  2:0] link_state_tx,
    input wire [511:0] s_tx_data,
    input wire         s_tx_sof,
    input wire         s_tx_valid,
    input wire         s_tx_ready,
    input wire [ 15:0] retry_timeout_rx,
    input wire         phy_link_up_tx,
    input wire         phy_retrain_req_tx,
    input wire         phy_tx_ready_tx,
    input wire         injected_tx,
    input wire         apb_write_tx,
    input wire [ 11:0] apb_paddr_tx,
    input wire [ 31:0] apb_pwdata_tx,
    input wire [  3:0] apb_pstrb_tx,

    // Receiving end
    input wire         rst_n_rx,
    input wire         link_reset_rx,
    input wire [  2:0] link_state_rx,
    input wire [511:0] m_rx_data,
    input wire         m_rx_sof,
    input wire         m_rx_valid,
    input wire         phy_link_up_rx,
    input wire         phy_retrain_req_rx,
    input wire         phy_tx_ready_rx,
    input wire         retry_open_rx,
    input wire         injected_rx,
    input wire         apb_write_rx,
    input wire [ 11:0] apb_paddr_rx,
    input wire [ 31:0] apb_pwdata_rx,
    input wire [  3:0] apb_pstrb_rx,

    // Channel damage in either direction
    input int channel_delay,
    input int damage_count,

    // Other faults and the PHY's answer time
    input int return_delay,
    input int stored_upsets,
    input int rewritten_beats,
    input int retrain_cycles,

    // A test forging or rewriting beats at either end's receiver
    input bit forging
);

  `include "tlr_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  // Stop checking for good at a reset, a link reset or a fatal error after
  // bring-up, because those may lose flits by design.
  bit armed = 1'b0;
  bit started = 1'b0;

  wire both_live = rst_n_tx && rst_n_rx && !link_reset_tx && !link_reset_rx;
  wire fatal = link_state_tx == LINK_FATAL || link_state_rx == LINK_FATAL;

  always @(posedge clk) begin
    if (!started && both_live) begin
      started <= 1'b1;
      armed <= 1'b1;
    end else if (started && (!both_live || fatal)) begin
      armed <= 1'b0;
    end
  end

  // Note the last cycle of damage or of a link out of ACTIVE
  longint cycle = 0;
  longint quiet_since = 0;
  int damage_seen = 0;

  wire unsettled = link_state_tx != LINK_ACTIVE || link_state_rx != LINK_ACTIVE ||
      damage_count != damage_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    damage_seen <= damage_count;
    if (unsettled) quiet_since <= cycle + 1;
  end

  // Queue every accepted flit with its payload and acceptance cycle
  bit [511:32] sent_payload[$];
  longint sent_cycle[$];
  bit [7:0] delivered = 8'd0;

  wire accept = armed && s_tx_valid && s_tx_ready && s_tx_sof;
  wire deliver = armed && m_rx_valid && m_rx_sof;

  always @(posedge clk) begin
    if (accept) begin
      sent_payload.push_back(s_tx_data[511:32]);
      sent_cycle.push_back(cycle);
    end
    if (deliver && sent_payload.size() != 0) begin
      void'(sent_payload.pop_front());
      void'(sent_cycle.pop_front());
      delivered <= delivered + 8'd1;
    end
  end

  wire pending = sent_payload.size() != 0;
  wire payload_match = pending && m_rx_data[511:32] == sent_payload[0];
  wire seq_match = m_rx_data[HDR_SEQ_LSB+:HDR_FIELD_W] == delivered;

  // Deliver every accepted flit once and in order
  a_p1_order :
  assert property (disable iff (!armed) deliver |-> payload_match && seq_match)
  else $error("delivered seq %0d is not accepted flit %0d (%0d pending)",
              m_rx_data[HDR_SEQ_LSB+:HDR_FIELD_W], delivered, sent_payload.size());

  // Deliver the oldest flit within a bound once the channel is quiet. The
  // bound allows one retry timeout for a lost request, three channel
  // crossings, a full window replayed at the PHY's pace and a flit-time margin.
  longint owed_since;
  longint bound;

  always @(*) begin
    owed_since = pending && sent_cycle[0] > quiet_since ? sent_cycle[0] : quiet_since;
    bound = longint'(retry_timeout_rx) + 3 * longint'(channel_delay) + 5 * WINDOW + 64;
  end

  a_p6_delivery :
  assert property (disable iff (!armed) pending && !unsettled |-> cycle - owed_since <= bound)
  else $error("oldest flit owed for %0d cycles, bound %0d", cycle - owed_since, bound);

  // Follow each end's programmed timeouts and hold-off
  wire [15:0] retry_timeout_tx_reg;
  wire [15:0] retry_timeout_rx_reg;
  wire [19:0] init_timeout_tx_reg;
  wire [19:0] init_timeout_rx_reg;
  wire [15:0] init_holdoff_tx_reg;
  wire [15:0] init_holdoff_rx_reg;

  tlr_pair_regs #(
      .HOLDOFF_RESET(HOLDOFF_RESET)
  ) u_regs_tx (
      .clk          (clk),
      .rst_n        (rst_n_tx),
      .write        (apb_write_tx),
      .addr         (apb_paddr_tx),
      .data         (apb_pwdata_tx),
      .strobe       (apb_pstrb_tx),
      .retry_timeout(retry_timeout_tx_reg),
      .init_timeout (init_timeout_tx_reg),
      .init_holdoff (init_holdoff_tx_reg)
  );

  tlr_pair_regs #(
      .HOLDOFF_RESET(HOLDOFF_RESET)
  ) u_regs_rx (
      .clk          (clk),
      .rst_n        (rst_n_rx),
      .write        (apb_write_rx),
      .addr         (apb_paddr_rx),
      .data         (apb_pwdata_rx),
      .strobe       (apb_pstrb_rx),
      .retry_timeout(retry_timeout_rx_reg),
      .init_timeout (init_timeout_rx_reg),
      .init_holdoff (init_holdoff_rx_reg)
  );

  // Faults that restart the P7 count
  // The PHY takes phy_link_up low at one end only while the other end retrains.
  // Any other low phy_link_up is a link drop, or a test holding the link down.
  int upsets_seen = 0;
  int rewritten_seen = 0;
  int channel_delay_seen = 0;
  int return_delay_seen = 0;

  wire link_dropped = (!phy_link_up_tx && !phy_retrain_req_rx) ||
      (!phy_link_up_rx && !phy_retrain_req_tx);
  wire fault = !rst_n_tx || !rst_n_rx || link_reset_tx || link_reset_rx || fatal ||
      damage_count != damage_seen || stored_upsets != upsets_seen ||
      rewritten_beats != rewritten_seen || injected_tx || injected_rx || link_dropped ||
      channel_delay != channel_delay_seen || return_delay != return_delay_seen;

  always @(posedge clk) begin
    upsets_seen <= stored_upsets;
    rewritten_seen <= rewritten_beats;
    channel_delay_seen <= channel_delay;
    return_delay_seen <= return_delay;
  end

  // Queue the acceptance cycle of every flit owed in this direction
  // A reset, link reset or fatal error of the sending end loses its flits by
  // design, so the queue starts again. The receiving end's reset keeps it,
  // because the sender then either replays or declares fatal.
  longint stall_total = 0;
  longint owed_cycle[$];
  longint owed_stalls[$];
  longint restart_cycle = 0;
  longint restart_stalls = 0;
  longint holdoff_end = 0;
  longint retrain_last = -1;

  wire sender_lost = !rst_n_tx || link_reset_tx || link_state_tx == LINK_FATAL;
  wire accept_any = s_tx_valid && s_tx_ready && s_tx_sof;
  wire deliver_any = m_rx_valid && m_rx_sof;
  wire retraining = link_state_tx == LINK_RETRAIN || link_state_rx == LINK_RETRAIN;

  always @(posedge clk) begin
    longint holdoff;
    stall_total <= stall_total + longint'(!phy_tx_ready_tx) + longint'(!phy_tx_ready_rx);
    if (sender_lost) begin
      owed_cycle.delete();
      owed_stalls.delete();
    end else begin
      if (accept_any) begin
        owed_cycle.push_back(cycle);
        owed_stalls.push_back(stall_total);
      end
      if (deliver_any && owed_cycle.size() != 0) begin
        void'(owed_cycle.pop_front());
        void'(owed_stalls.pop_front());
      end
    end
    if (fault || deliver_any) begin
      restart_cycle  <= cycle;
      restart_stalls <= stall_total;
    end
    if (retraining) retrain_last <= cycle;

    // Note when the longest hold-off in force ends
    // The link reset flags are not yet known in the first cycle of reset.
    holdoff = holdoff_end;
    if (!rst_n_tx || !rst_n_rx) holdoff = max2(holdoff, cycle + HOLDOFF_RESET);
    if (rst_n_tx && link_reset_tx)
      holdoff = max2(holdoff, cycle + longint'(init_holdoff_tx_reg));
    if (rst_n_rx && link_reset_rx)
      holdoff = max2(holdoff, cycle + longint'(init_holdoff_rx_reg));
    holdoff_end <= holdoff;
  end

  function automatic longint max2(longint first, longint second);
    return first > second ? first : second;
  endfunction

  // Deliver the oldest owed flit within the response bound while no fault is
  // injected and neither end is fatal (P7). The count starts at the latest of
  // the last fault, the flit's acceptance and the delivery ahead of it, and a
  // link that leaves ACTIVE on its own does not restart it. The bound is
  //   H + 12 T + 4 (R + I) + 2 (Dab + Dba) + 4 WINDOW + S + 64
  // T and I are the larger programmed RETRY_TIMEOUT and INIT_TIMEOUT of the
  // two ends, R the PHY's longest retrain answer, Dab and Dba the one-way
  // delays, S the stall cycles of both PHYs since the count started, and H
  // the part of a hold-off still to run when it started.
  // The receiving end's retry sends at most four requests, waiting T after
  // each, before each of its two retrains and after the second (12 T). Each
  // retrain waits for the PHY's answer and for an exchange that ends or times
  // out within I, and the sending end's own retry can add two retrains of its
  // own (4 (R + I)). After the last exchange a request and its replay cross
  // the channel once each way, behind at most a full window of duplicates,
  // and 64 cycles cover the flit boundaries and the pipelines.
  longint p7_from;
  longint p7_wait;
  longint p7_stalls;
  longint p7_holdoff;
  longint p7_bound;
  longint retry_timeout_max;
  longint init_timeout_max;

  always @(*) begin
    if (owed_cycle.size() != 0 && owed_cycle[0] > restart_cycle) begin
      p7_from   = owed_cycle[0];
      p7_stalls = stall_total - owed_stalls[0];
    end else begin
      p7_from   = restart_cycle;
      p7_stalls = stall_total - restart_stalls;
    end
    p7_wait = cycle - p7_from;
    p7_holdoff = holdoff_end > p7_from ? holdoff_end - p7_from : 0;
    retry_timeout_max = max2(longint'(retry_timeout_tx_reg), longint'(retry_timeout_rx_reg));
    init_timeout_max = max2(longint'(init_timeout_tx_reg), longint'(init_timeout_rx_reg));
    p7_bound = p7_holdoff + 12 * retry_timeout_max +
        4 * (longint'(retrain_cycles) + init_timeout_max) +
        2 * (longint'(channel_delay) + longint'(return_delay)) + 4 * WINDOW + p7_stalls + 64;
  end

  wire p7_live = started && owed_cycle.size() != 0 && !fault;

  a_p7_response :
  assert property (p7_live |-> p7_wait <= p7_bound)
  else $error("%s: oldest flit owed for %0d cycles since cycle %0d, bound %0d", NAME, p7_wait,
              p7_from, p7_bound);

  // Cover a count that runs through a retrain and ends in a delivery
  c_p7_through_retrain :
  cover property (p7_live && deliver_any && retrain_last >= p7_from);

  // Keep the longest wait against its bound for the end of the run
  real worst_share = -1.0;
  longint worst_wait = 0;
  longint worst_bound = 0;
  longint worst_cycle = 0;

  always @(posedge clk) begin
    if (p7_live && real'(p7_wait) / real'(p7_bound) > worst_share) begin
      worst_share <= real'(p7_wait) / real'(p7_bound);
      worst_wait  <= p7_wait;
      worst_bound <= p7_bound;
      worst_cycle <= cycle;
    end
  end

  final begin
    if (worst_share < 0.0) $display("P7 %s: no flit owed", NAME);
    else
      $display("P7 %s: longest wait %0d cycles of a bound of %0d (%0.1f%%) at cycle %0d", NAME,
               worst_wait, worst_bound, 100.0 * worst_share, worst_cycle);
  end

  // Open no retry once the channel has been quiet and both ends active for
  // the settle time. The count starts in the cycle after the later of the
  // last fault and the last cycle in which an end was out of ACTIVE, because
  // a retrain that starts inside the stretch cuts flits and can open a retry
  // at the peer long after the last fault. The settle time is
  //   Dab + Dba + S + QUIET_MARGIN
  // where Dab and Dba are the one-way delays and S the stall cycles of both
  // PHYs since the count started. A flit damaged just before the count starts
  // is found one forward delay later, or at the next flit when it was
  // dropped, and a request in flight the other way can make the sender rewind
  // one return delay later, whose replay then needs one more forward delay.
  localparam longint QUIET_MARGIN = 64;

  longint fault_stalls = 0;
  longint quiet_from = 0;
  longint quiet_stalls_from = 0;
  longint active_from = 0;
  longint quiet_age;
  longint quiet_stalls;
  longint quiet_settle;
  bit settling = 1'b1;
  bit retry_open_last = 1'b0;

  // A flit forged at a receiver ends a quiet stretch as a channel fault does
  wire quiet_fault = fault || forging;
  wire both_active = link_state_tx == LINK_ACTIVE && link_state_rx == LINK_ACTIVE;

  always @(posedge clk) begin
    retry_open_last <= retry_open_rx;
    if (quiet_fault) fault_stalls <= stall_total;
    if (!both_active) active_from <= cycle + 1;
    if (quiet_fault || !both_active) begin
      settling <= 1'b1;
      quiet_from <= cycle + 1;
      quiet_stalls_from <= stall_total;
    end else begin
      settling <= 1'b0;
    end
  end

  always @(*) begin
    quiet_age = cycle - quiet_from;
    quiet_stalls = stall_total - quiet_stalls_from;
    quiet_settle = longint'(channel_delay) + longint'(return_delay) + quiet_stalls + QUIET_MARGIN;
  end

  wire retry_opens = retry_open_rx && !retry_open_last;
  wire retry_closes = !retry_open_rx && retry_open_last;
  wire quiet_live = started && !quiet_fault && !settling;

  a_quiet_no_retry :
  assert property (quiet_live && retry_opens |-> quiet_age <= quiet_settle)
  else $error("%s: retry opened %0d cycles into a quiet stretch from cycle %0d, settle time %0d",
              NAME, quiet_age, quiet_from, quiet_settle);

  // Cover a retry that opens late in a quiet stretch, past a quarter of the settle time
  c_quiet_late_retry :
  cover property (quiet_live && retry_opens && 4 * quiet_age > quiet_settle);

  // Keep the latest opening against its settle time for the end of the run
  real quiet_worst_share = -1.0;
  longint quiet_worst_age = 0;
  longint quiet_worst_settle = 0;
  longint quiet_worst_cycle = 0;
  int quiet_openings = 0;

  always @(posedge clk) begin
    if (quiet_live && retry_opens) begin
      quiet_openings <= quiet_openings + 1;
      if (real'(quiet_age) / real'(quiet_settle) > quiet_worst_share) begin
        quiet_worst_share  <= real'(quiet_age) / real'(quiet_settle);
        quiet_worst_age    <= quiet_age;
        quiet_worst_settle <= quiet_settle;
        quiet_worst_cycle  <= cycle;
      end
    end
  end

  // Trace every stretch with an opening under +QUIET_PROBE
  // A stretch runs from one fault to the next, through retrains of its own.
  bit quiet_probe = 1'b0;
  bit retrain_req_last = 1'b0;
  longint stretch_from = 0;
  longint stretch_latest = -1;
  longint stretch_latest_active = 0;
  longint stretch_stalls = 0;
  longint stretch_inactive = 0;
  int stretch_openings = 0;
  int stretch_successes = 0;
  int stretch_retrains = 0;
  int stretch_delivered = 0;

  initial quiet_probe = $test$plusargs("QUIET_PROBE");

  always @(posedge clk) retrain_req_last <= phy_retrain_req_rx;

  function automatic void stretch_report(longint last_cycle);
    if (!quiet_probe || stretch_openings == 0) return;
    $display("QUIET %s from %0d to %0d latest %0d active %0d stalls %0d delays %0d %0d %s", NAME,
             stretch_from, last_cycle, stretch_latest, stretch_latest_active, stretch_stalls,
             channel_delay, return_delay, $sformatf(
             "timeout %0d openings %0d successes %0d retrains %0d inactive %0d delivered %0d",
             retry_timeout_rx_reg, stretch_openings, stretch_successes, stretch_retrains,
             stretch_inactive, stretch_delivered));
  endfunction

  always @(posedge clk) begin
    if (quiet_fault) begin
      stretch_report(cycle);
      stretch_from <= cycle + 1;
      stretch_latest <= -1;
      stretch_openings <= 0;
      stretch_successes <= 0;
      stretch_retrains <= 0;
      stretch_inactive <= 0;
      stretch_delivered <= 0;
    end else if (started) begin
      if (!both_active) stretch_inactive <= stretch_inactive + 1;
      if (deliver_any) stretch_delivered <= stretch_delivered + 1;
      if (phy_retrain_req_rx && !retrain_req_last) stretch_retrains <= stretch_retrains + 1;
      if (retry_closes && !fatal) stretch_successes <= stretch_successes + 1;
      if (retry_opens) begin
        stretch_openings <= stretch_openings + 1;
        stretch_latest <= cycle - stretch_from;
        stretch_latest_active <= cycle - active_from;
        stretch_stalls <= stall_total - fault_stalls;
        if (quiet_probe)
          $display("[cycle %0d] QUIET %s opening %0d, %0d cycles after a fault, active %0d",
                   cycle, NAME, stretch_openings + 1, cycle - stretch_from, cycle - active_from);
      end
    end
  end

  final begin
    stretch_report(cycle);
    if (quiet_worst_share < 0.0) $display("Quiet %s: no retry opened in a quiet stretch", NAME);
    else
      $display("Quiet %s: latest of %0d openings %0d cycles of a settle time of %0d (%0.1f%%) %s",
               NAME, quiet_openings, quiet_worst_age, quiet_worst_settle, 100.0 * quiet_worst_share,
               $sformatf("at cycle %0d", quiet_worst_cycle));
  end

endmodule

// Programmed timeouts and hold-off of one end, from its APB writes
module tlr_pair_regs #(
    parameter HOLDOFF_RESET = 256
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write,
    input  wire [11:0] addr,
    input  wire [31:0] data,
    input  wire [ 3:0] strobe,
    output reg  [15:0] retry_timeout,
    output reg  [19:0] init_timeout,
    output reg  [15:0] init_holdoff
);

  `include "tlr_defs.vh"

  function automatic logic [31:0] merged(logic [31:0] old_value);
    logic [31:0] value;
    value = old_value;
    for (int i = 0; i < 4; i++) if (strobe[i]) value[8*i+:8] = data[8*i+:8];
    return value;
  endfunction

  always @(posedge clk) begin
    logic [31:0] retry_value;
    logic [31:0] init_value;
    logic [31:0] holdoff_value;
    retry_value = merged(32'(retry_timeout));
    init_value = merged(32'(init_timeout));
    holdoff_value = merged(32'(init_holdoff));
    if (!rst_n) begin
      retry_timeout <= RETRY_TIMEOUT_RESET;
      init_timeout  <= INIT_TIMEOUT_RESET;
      init_holdoff  <= 16'(HOLDOFF_RESET);
    end else if (write) begin
      case (addr)
        REG_RETRY_TIMEOUT: retry_timeout <= retry_value[15:0];
        REG_INIT_TIMEOUT: init_timeout <= init_value[19:0];
        REG_INIT_HOLDOFF: init_holdoff <= holdoff_value[15:0];
        default: ;
      endcase
    end
  end

endmodule

bind tlr_tb tlr_pair_props_sva #(
    .WINDOW(WINDOW),
    .NAME  ("A to B")
) u_pair_props_ab (
    .clk               (clk),
    .rst_n_tx          (rst_n_a),
    .link_reset_tx     (u_a.link_reset),
    .link_state_tx     (u_a.link_state),
    .s_tx_data         (tx_data_a),
    .s_tx_sof          (tx_sof_a),
    .s_tx_valid        (tx_valid_a),
    .s_tx_ready        (tx_ready_a),
    .retry_timeout_rx  (u_b.retry_timeout),
    .phy_link_up_tx    (link_up_a),
    .phy_retrain_req_tx(retrain_req_a),
    .phy_tx_ready_tx   (phy_tx_ready_a),
    .injected_tx       (u_a.u_csr.crc_injected || u_a.u_csr.ecc_injected),
    .apb_write_tx      (apb_psel_a && apb_penable_a && apb_pwrite_a),
    .apb_paddr_tx      (apb_paddr_a),
    .apb_pwdata_tx     (apb_pwdata_a),
    .apb_pstrb_tx      (apb_pstrb_a),
    .rst_n_rx          (rst_n_b),
    .link_reset_rx     (u_b.link_reset),
    .link_state_rx     (u_b.link_state),
    .m_rx_data         (rx_data_b),
    .m_rx_sof          (rx_sof_b),
    .m_rx_valid        (rx_valid_b),
    .phy_link_up_rx    (link_up_b),
    .phy_retrain_req_rx(retrain_req_b),
    .phy_tx_ready_rx   (phy_tx_ready_b),
    .retry_open_rx     (u_b.retry_open),
    .injected_rx       (u_b.u_csr.crc_injected || u_b.u_csr.ecc_injected),
    .apb_write_rx      (apb_psel_b && apb_penable_b && apb_pwrite_b),
    .apb_paddr_rx      (apb_paddr_b),
    .apb_pwdata_rx     (apb_pwdata_b),
    .apb_pstrb_rx      (apb_pstrb_b),
    .channel_delay     (u_chan_ab.delay),
    .damage_count      (u_chan_ab.corrupted + u_chan_ab.dropped + u_chan_ab.cuts +
                        u_chan_ba.corrupted + u_chan_ba.dropped + u_chan_ba.cuts),
    .return_delay      (u_chan_ba.delay),
    .stored_upsets     (stored_upsets),
    .rewritten_beats   (rewritten_beats),
    .retrain_cycles    (u_phy.retrain_cycles),
    .forging           (filter_on[0] || filter_on[1])
);

bind tlr_tb tlr_pair_props_sva #(
    .WINDOW(WINDOW),
    .NAME  ("B to A")
) u_pair_props_ba (
    .clk               (clk),
    .rst_n_tx          (rst_n_b),
    .link_reset_tx     (u_b.link_reset),
    .link_state_tx     (u_b.link_state),
    .s_tx_data         (tx_data_b),
    .s_tx_sof          (tx_sof_b),
    .s_tx_valid        (tx_valid_b),
    .s_tx_ready        (tx_ready_b),
    .retry_timeout_rx  (u_a.retry_timeout),
    .phy_link_up_tx    (link_up_b),
    .phy_retrain_req_tx(retrain_req_b),
    .phy_tx_ready_tx   (phy_tx_ready_b),
    .injected_tx       (u_b.u_csr.crc_injected || u_b.u_csr.ecc_injected),
    .apb_write_tx      (apb_psel_b && apb_penable_b && apb_pwrite_b),
    .apb_paddr_tx      (apb_paddr_b),
    .apb_pwdata_tx     (apb_pwdata_b),
    .apb_pstrb_tx      (apb_pstrb_b),
    .rst_n_rx          (rst_n_a),
    .link_reset_rx     (u_a.link_reset),
    .link_state_rx     (u_a.link_state),
    .m_rx_data         (rx_data_a),
    .m_rx_sof          (rx_sof_a),
    .m_rx_valid        (rx_valid_a),
    .phy_link_up_rx    (link_up_a),
    .phy_retrain_req_rx(retrain_req_a),
    .phy_tx_ready_rx   (phy_tx_ready_a),
    .retry_open_rx     (u_a.retry_open),
    .injected_rx       (u_a.u_csr.crc_injected || u_a.u_csr.ecc_injected),
    .apb_write_rx      (apb_psel_a && apb_penable_a && apb_pwrite_a),
    .apb_paddr_rx      (apb_paddr_a),
    .apb_pwdata_rx     (apb_pwdata_a),
    .apb_pstrb_rx      (apb_pstrb_a),
    .channel_delay     (u_chan_ba.delay),
    .damage_count      (u_chan_ab.corrupted + u_chan_ab.dropped + u_chan_ab.cuts +
                        u_chan_ba.corrupted + u_chan_ba.dropped + u_chan_ba.cuts),
    .return_delay      (u_chan_ab.delay),
    .stored_upsets     (stored_upsets),
    .rewritten_beats   (rewritten_beats),
    .retrain_cycles    (u_phy.retrain_cycles),
    .forging           (filter_on[0] || filter_on[1])
);
