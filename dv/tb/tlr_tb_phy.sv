// PHY model

module tlr_tb_phy (
    input wire clk,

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
  int retrains_a = 0;
  int retrains_b = 0;
  int first_answers_a = 0;
  int first_answers_b = 0;
  int drops = 0;

  int phase_a;
  int phase_b;
  longint cycle = 0;
  int drop_left = 0;
  int retrain_left_a = 0;
  int retrain_left_b = 0;
  bit armed_a = 1'b1;
  bit armed_b = 1'b1;
  int stall_left_a = 0;
  int stall_left_b = 0;
  int hold_left_b = 0;
  int next_delay_a = 0;
  int next_delay_b = 0;
  bit done_late_a;
  bit done_late_b;
  bit answer_first_a;
  bit answer_first_b;

  // Answer a request in the cycle it rises when its delay is 0
  assign retrain_done_a = done_late_a || (retrain_req_a && answer_first_a);
  assign retrain_done_b = done_late_b || (retrain_req_b && answer_first_b);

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
    done_late_a = 1'b0;
    done_late_b = 1'b0;
    answer_first_a = 1'b0;
    answer_first_b = 1'b0;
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
    next_delay_a  = draw_delay();
    next_delay_b  = draw_delay();
  endfunction

  function automatic int answer_delay(bit end_b);
    if (!answer_random) return retrain_cycles;
    return end_b ? next_delay_b : next_delay_a;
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
    bit done_a;
    bit done_b;

    cycle++;
    done_a = 1'b0;
    done_b = 1'b0;

    // Start retrains, or note an answer given in the request's first cycle
    if (!retrain_req_a) armed_a = 1'b1;
    if (!retrain_req_b) armed_b = 1'b1;
    if (retrain_req_a && armed_a && retrain_left_a == 0) begin
      retrains_a++;
      if (answer_first_a) begin
        armed_a = 1'b0;
        first_answers_a++;
        $display("[cycle %0d] phy: end A retrain answered in its first cycle", cycle);
      end else begin
        retrain_left_a = answer_delay(1'b0) > 0 ? answer_delay(1'b0) : 1;
        if (answer_random)
          $display("[cycle %0d] phy: end A retrain answered after %0d cycle(s)", cycle,
                   retrain_left_a);
      end
      if (answer_random) next_delay_a = draw_delay();
    end
    if (retrain_req_b && armed_b && retrain_left_b == 0) begin
      retrains_b++;
      if (answer_first_b) begin
        armed_b = 1'b0;
        first_answers_b++;
        $display("[cycle %0d] phy: end B retrain answered in its first cycle", cycle);
      end else begin
        retrain_left_b = answer_delay(1'b1) > 0 ? answer_delay(1'b1) : 1;
        if (answer_random)
          $display("[cycle %0d] phy: end B retrain answered after %0d cycle(s)", cycle,
                   retrain_left_b);
      end
      if (answer_random) next_delay_b = draw_delay();
    end

    // Count down retrains
    if (retrain_left_a > 0) begin
      retrain_left_a--;
      if (retrain_left_a == 0) begin
        done_a  = 1'b1;
        armed_a = 1'b0;
      end
    end
    if (retrain_left_b > 0) begin
      retrain_left_b--;
      if (retrain_left_b == 0) begin
        done_b  = 1'b1;
        armed_b = 1'b0;
      end
    end

    // Drive link status
    if (drop_left > 0) drop_left--;
    down = drop_left > 0 || !link_enable;
    link_up_a <= !down && !(retrain_left_b > 0 && retrain_left_a == 0);
    link_up_b <= !down && !(retrain_left_a > 0 && retrain_left_b == 0);
    done_late_a <= done_a;
    done_late_b <= done_b;
    answer_first_a <= armed_a && retrain_left_a == 0 && answer_delay(1'b0) == 0;
    answer_first_b <= armed_b && retrain_left_b == 0 && answer_delay(1'b1) == 0;
    flush_ab <= down || retrain_left_a > 0 || retrain_left_b > 0;
    flush_ba <= down || retrain_left_a > 0 || retrain_left_b > 0;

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
