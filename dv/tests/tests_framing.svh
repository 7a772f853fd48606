// Framing tests

// Cut flits with stray and missing start marks behind a flit waiting for delivery
task automatic test_framing_cut();
  int flits = 600;
  int rounds = 8;
  tb_reset_both();
  wait_link_active(20_000);
  u_agent_a.start_random(flits, 1'b1);
  u_agent_b.start_random(flits, 1'b1);

  // Mark one flit of each direction a few flits ahead of the packer
  for (int round = 0; round < rounds; round++) begin
    wait_both_sent(40 + 60 * round);
    u_chan_ab.cut_seq((u_agent_a.sent_count + 6) % 256, round % 4);
    u_chan_ba.cut_seq((u_agent_b.sent_count + 6) % 256, (round + 1) % 4);
    $display("[cycle %0d] round %0d: start mark moved to beats %0d and %0d", cycle, round,
             round % 4, (round + 1) % 4);
    repeat (400) @(posedge clk);
  end

  wait_delivered(flits, flits, 200_000);
  wait_drained(20_000);
  if (u_chan_ab.cuts != rounds || u_chan_ba.cuts != rounds)
    tb_fail($sformatf("only %0d and %0d of %0d flits cut", u_chan_ab.cuts, u_chan_ba.cuts,
                      rounds));
endtask

task automatic run_framing(input string name, output bit found);
  found = 1'b1;
  case (name)
    "framing_cut": test_framing_cut();
    default: found = 1'b0;
  endcase
endtask
