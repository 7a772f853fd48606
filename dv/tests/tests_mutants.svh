// Tests aimed at faults that other tests let through

// Look for a first beat of A that waits in the skid behind a replay. The
// synthesized netlist keeps no register names, so its build never finds one.
function automatic bit first_beat_behind_replay();
`ifdef TLR_NETLIST
  return 1'b0;
`else
  return u_a.u_tx.skid_valid_reg && u_a.u_tx.skid_first_reg && u_a.replay_active;
`endif
endfunction

// Link drop during a replay while a new first beat waits in the skid, so that
// the drained flit is written with the replay still pending
task automatic test_drop_in_replay_waiting_flit();
  int acks;
  int caught = 0;
  int rounds = 0;
  error_bring_up();
  send_and_settle(70, 0);
  u_agent_a.start_random(3000, 1'b1);
  while (caught < 3 && rounds < 40 && u_agent_a.to_send > 200) begin
    rounds++;
    wait_cycles(300 + $urandom_range(7));

    // Move B's flit boundaries one cycle against A's, so that B's request
    // meets every phase of A's boundaries over four rounds
    u_phy.hold_tx_b(1);
    wait_cycles(20);

    // Start a replay at A
    acks = watch_count[0][SIDE_TX][FLIT_RETRY_ACK];
    u_chan_ab.corrupt_next(FLIT_PROTOCOL, 1);
    wait_flits(0, SIDE_TX, FLIT_RETRY_ACK, acks + 1, 1000, "the retry acknowledge");

    // Drop the link only when a first beat was caught by the rewind
    if (!first_beat_behind_replay()) continue;
    caught++;
    $display("[cycle %0d] round %0d: first beat waits behind the replay, drop the link", cycle,
             rounds);
    wait_cycles(8);
    u_phy.link_drop(100);
  end
  $display("[cycle %0d] %0d of %0d rounds dropped the link with a first beat waiting", cycle,
           caught, rounds);
  expect_that(caught > 0, "no round caught a first beat behind the replay");
  wait_quiet_delivery(40000);
  expect_healthy("link drop in replay with a waiting flit");
endtask

int mutants_test = 0;
bit mutants_finished = 1'b0;

task automatic run_mutants(input string name, output bit found);
  found = 1'b1;
  case (name)
    "err_drop_in_replay_waiting": mutants_test = 1;
    default: found = 1'b0;
  endcase
  if (!found) return;
  wait (mutants_finished);
endtask

// Start the requested test
initial begin
  wait (mutants_test == 1);
  test_drop_in_replay_waiting_flit();
  mutants_finished = 1'b1;
end
