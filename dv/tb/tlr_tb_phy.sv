// PHY model

module tlr_tb_phy (
    input wire clk,
    input wire rst_n_a,
    input wire rst_n_b,

    input  wire retrain_req_a,
    input  wire retrain_req_b,
    output reg  link_up_a,
    output reg  link_up_b,
    output wire retrain_done_a,
    output wire retrain_done_b,
    output reg  tx_ready_a,
    output reg  tx_ready_b,

    // Discard beats in flight
    output reg flush_ab,
    output reg flush_ba
);

  localparam int STALL_PATTERN = 0;
  localparam int STALL_RANDOM = 1;
  localparam int STALL_NONE = 2;
  localparam int STALL_BURST = 3;

  // Largest retrain answer delay, and the delay of every answer unless drawn
  int retrain_cycles = 200;
  bit answer_random = 1'b0;
  int stall_mode = STALL_PATTERN;
  bit link_enable = 1'b1;

  int errors = 0;
  string first_error = "";
  int drops = 0;

  // Retrains requested and answered in the request's first cycle, per end (0 for A, 1 for B)
  int retrains[2] = '{0, 0};
  int first_answers[2] = '{0, 0};

  int phase_a;
  int phase_b;
  longint cycle = 0;
  int drop_left = 0;
  int stall_left_a = 0;
  int stall_left_b = 0;
  int hold_left_b = 0;

  // Retrain state per end: cycles left to the answer of a retrain in progress, a request may
  // start a retrain (cleared by an answer until the request falls), the drawn delay of the next
  // answer, an answer due now from a countdown, and an answer due in a request's first cycle
  int retrain_left[2] = '{0, 0};
  bit armed[2] = '{1'b1, 1'b1};
  int next_delay[2] = '{0, 0};
  bit done_late[2];
  bit answer_first[2];

  // An end's phy_retrain_req counts from the cycle after the first clock edge at which its rst_n
  // is high, the first cycle in which the end can have raised it. Before that, from the start of
  // a run and from the cycle in which its rst_n falls, the request is ignored, the end gets no
  // answer, and its reset cancels a retrain in progress without an answer.
  bit [1:0] rst_n_last = 2'b00;
  wire [1:0] running = {rst_n_b, rst_n_a} & rst_n_last;
  wire [1:0] retrain_req = {retrain_req_b, retrain_req_a} & running;

  // Answer a request in the cycle it rises when its delay is 0
  assign retrain_done_a = running[0] && (done_late[0] || (retrain_req[0] && answer_first[0]));
  assign retrain_done_b = running[1] && (done_late[1] || (retrain_req[1] && answer_first[1]));

  initial begin
    string mode;
    void'($value$plusargs("RETRAIN_CYCLES=%d", retrain_cycles));
    if ($value$plusargs("PHY_STALL=%s", mode)) begin
      case (mode)
        "pattern": stall_mode = STALL_PATTERN;
        "random":  stall_mode = STALL_RANDOM;
        "none":    stall_mode = STALL_NONE;
        "burst":   stall_mode = STALL_BURST;
        default: begin
          errors++;
          first_error = {"phy: unknown PHY_STALL mode ", mode};
        end
      endcase
    end
    phase_a = $urandom_range(15);
    phase_b = $urandom_range(15);
    $display("phy: stall mode %0d, phases %0d and %0d", stall_mode, phase_a, phase_b);
    link_up_a = 1'b0;
    link_up_b = 1'b0;
    done_late = '{1'b0, 1'b0};
    answer_first = '{1'b0, 1'b0};
    tx_ready_a = 1'b0;
    tx_ready_b = 1'b0;
    flush_ab = 1'b1;
    flush_ba = 1'b1;
  end

  // Drop the link at both ends
  task automatic link_drop(input int cycles);
    drop_left = cycles;
    drops++;
  endtask

  // Draw a retrain answer delay: 0 and 1 a quarter of the time each, else 2 up to retrain_cycles
  function automatic int draw_delay();
    case ($urandom_range(3))
      0: return 0;
      1: return retrain_cycles < 1 ? retrain_cycles : 1;
      default: return retrain_cycles < 2 ? retrain_cycles : $urandom_range(retrain_cycles, 2);
    endcase
  endfunction

  // Draw the answer delay of every retrain from now on
  function automatic void random_answers();
    answer_random = 1'b1;
    for (int e = 0; e < 2; e++) next_delay[e] = draw_delay();
  endfunction

  function automatic int answer_delay(int e);
    if (!answer_random) return retrain_cycles;
    return next_delay[e];
  endfunction

  // One cycle of an end's retrain handling: start a retrain on a new request, or note an answer
  // given in the request's first cycle, then count the retrain down. Returns 1 when its answer
  // is due in the next cycle. An end in reset cancels its retrain.
  function automatic bit retrain_step(int e);
    string name;
    name = e ? "B" : "A";
    if (!running[e] && retrain_left[e] > 0) begin
      $display("[cycle %0d] phy: end %s reset, retrain cancelled %0d cycle(s) before its answer",
               cycle, name, retrain_left[e]);
      retrain_left[e] = 0;
    end
    if (!retrain_req[e]) armed[e] = 1'b1;
    if (retrain_req[e] && armed[e] && retrain_left[e] == 0) begin
      retrains[e]++;
      if (answer_first[e]) begin
        armed[e] = 1'b0;
        first_answers[e]++;
        $display("[cycle %0d] phy: end %s retrain answered in its first cycle", cycle, name);
      end else begin
        retrain_left[e] = answer_delay(e) > 0 ? answer_delay(e) : 1;
        if (answer_random)
          $display(
              "[cycle %0d] phy: end %s retrain answered after %0d cycle(s)",
              cycle,
              name,
              retrain_left[e]
          );
      end
      if (answer_random) next_delay[e] = draw_delay();
    end
    if (retrain_left[e] > 0) begin
      retrain_left[e]--;
      if (retrain_left[e] == 0) begin
        armed[e] = 1'b0;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Hold B's transmit ready low for a few cycles, which moves B's flit
  // boundaries against A's
  task automatic hold_tx_b(input int cycles);
    hold_left_b = cycles;
  endtask

  function automatic bit ready_slot(int phase);
    case (stall_mode)
      STALL_RANDOM: return $urandom_range(15) != 0;
      STALL_NONE:   return 1'b1;
      default:      return ((cycle + phase) % 16) != 0;
    endcase
  endfunction

  // Hold ready low for runs of 1 to 12 cycles, starting in one cycle in 64
  function automatic bit ready_burst(inout int left);
    if (left > 0) begin
      left--;
      return 1'b0;
    end
    if ($urandom_range(63) == 0) begin
      left = $urandom_range(11);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    bit down;
    bit retraining;
    bit done[2];

    cycle++;

    // Start and count down retrains, end A first
    for (int e = 0; e < 2; e++) done[e] = retrain_step(e);
    rst_n_last <= {rst_n_b, rst_n_a};

    // Drive link status
    if (drop_left > 0) drop_left--;
    down = drop_left > 0 || !link_enable;
    retraining = retrain_left[0] > 0 || retrain_left[1] > 0;
    link_up_a <= !down && !(retrain_left[1] > 0 && retrain_left[0] == 0);
    link_up_b <= !down && !(retrain_left[0] > 0 && retrain_left[1] == 0);
    for (int e = 0; e < 2; e++) begin
      done_late[e] <= done[e];
      answer_first[e] <= armed[e] && retrain_left[e] == 0 && answer_delay(e) == 0;
    end
    flush_ab <= down || retraining;
    flush_ba <= down || retraining;

    // Take beats 15 cycles in 16, or in bursts
    if (stall_mode == STALL_BURST) begin
      tx_ready_a <= ready_burst(stall_left_a);
      tx_ready_b <= ready_burst(stall_left_b);
    end else begin
      tx_ready_a <= ready_slot(phase_a);
      tx_ready_b <= ready_slot(phase_b);
    end
    if (hold_left_b > 0) begin
      hold_left_b--;
      tx_ready_b <= 1'b0;
    end
  end

endmodule
