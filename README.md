# Turangi-LLR

Turangi-LLR is a link-level retry controller for the device end of a coherent
accelerator link. It carries 256-byte flits as four 512-bit beats at 533 MHz,
protects every flit with zlib's CRC-32, keeps the last 64 sent flits in a
single-port SRAM under Hsiao SEC-DED, and recovers a lost or corrupted flit by
go-back-N replay. Repeated failures escalate to a PHY retrain and then to a
fatal error with a log that names every unacknowledged flit. An APB4 port gives
software the counters, logs, interrupt and error injection.

```
                 +-------------------------- tlr_top ---------------------------+
  s_tx  -------->| tlr_tx: skid, head (source choice, header stamp),           |--> m_phy_tx
  (packer)       |         output (CRC insert)                                  |
                 |    |  write            ^ replay FIFO          ^ requests     |
                 |    v                   |                      |              |
                 | tlr_rbuf: pointers, SEC-DED, 256x576 SRAM ---+   tlr_lrsm    |
                 |    ^ acknowledges                             tlr_rrsm       |
                 |    |                                              ^          |
  m_rx  <--------| tlr_rx: framing, running CRC, two-flit hold, sequence check  |<-- s_phy_rx
  (unpacker)     |                                                               |
                 | tlr_init: link state, init exchange      tlr_csr: APB4, irq   |<-> s_apb
                 +---------------------------------------------------------------+
                    phy_link_up, phy_retrain_done -> | -> phy_retrain_req, irq
```

## Features

- Flit format, ports, registers and every error outcome are specified in
  `doc/interface.rst`.
- Two register stages from `s_tx` to `m_phy_tx`, a registered `s_tx_ready`
  with a skid register, and a flit-boundary choice between init, retry request,
  retry acknowledge, replay, new flit and idle with no bubble.
- Receive framing by start mark, a CRC checked a beat at a time, a two-flit hold
  and delivery on `m_rx` three cycles after the last beat.
- Replay buffer of 64 flits in two `fakeram7_256x256` and two
  `fakeram7_256x32` macros, with SEC-DED encoded on write and corrected in its
  own stage on replay. A word with an uncorrectable error is never sent.
- Retry timeout and reissue, retrain after four tries, fatal after two failed
  retrains, and an init exchange with fresh and phase flags after link-up and
  retrain that keeps the buffered flits.
- Saturating counters per error class, first-error and fatal logs, interrupt
  status, enable and mask per severity, and CRC and ECC injection.
- `rtl/` (Verilog-2005, file list `rtl/tlr.f`), bound SystemVerilog checkers in
  `dv/checkers/`, the testbench in `dv/`, Murphi models in `model/`, the ASAP7
  flow set-up in `syn/`, the register header `sw/tlr_regs.h`.

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the released build and the reduced build (`SEQ_W=4`, `WINDOW=4`) |
| `make elab` | Yosys `read_slang` of the whole design, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Register header check, replay buffer unit testbench, then every top-level test on fixed seeds, `TEST_JOBS` at a time (all cores by default) |
| `make test` | Register header check, replay buffer unit testbench, then every top-level test on fixed seeds |
| `make coverage` | The checks of `make test` on a coverage build, then line, branch and cover point coverage of `rtl/` (the test plan is `doc/verification.rst`) |
| `make model` | The Murphi models with rumur (outside CI) |
| `make formal` | SymbiYosys proofs on the reduced build and the proof table, described in `doc/formal.rst` |
| `make synth` | ASAP7 synthesis by the stock flow and slow-corner timing before placement (outside CI; needs `FLOW_HOME`) |
| `make mutants` | The mutant table in `dv/mutants/mutants.tsv`, each row applied to a copy and run against its test, `MUTANT_JOBS` rows at a time (default one per core) |

One `make test` was measured with `TEST_JOBS=4` on a shared 8-core machine at
21 minutes, 7 of them in the build. Its tests used 1,000 CPU seconds in all, and
the longest (`soak_fill`) 118 seconds. Each test's log and seconds are kept in
`build/tb/logs` and in the summary table.
| `make gls` | Gate-level checks of the `make synth` netlist: reset from unknown state in Icarus, and the tests in `dv/gls/tests.list` on two netlist instances in Verilator (outside CI; needs `FLOW_HOME`) |
| `make mutants` | The mutant table in `dv/mutants/mutants.tsv`, each applied to a copy and run against its test (outside CI) |

`make elab` and `make synth` read the macro Liberty files from the
OpenROAD-flow-scripts installation named by `FLOW_HOME`. The tests need
Verilator 5.052 and zlib (`zlib1g-dev`).

## Measured results

All figures below come from the commands named in the table, run on this
repository's RTL. The latency and fill targets are the requirements' and are
measured by the testbench, which fails a test that misses one.

| Measure | Target | Measured | Command |
| --- | --- | --- | --- |
| First beat on `s_tx` to first beat on `m_phy_tx`, error-free | at most 2 cycles | 2 cycles | `make test` (`full_rate`) |
| Last received beat to first beat on `m_rx` | at most 3 cycles | 3 cycles | `make test` (every test) |
| Offered PHY flit slots filled by a delivered protocol flit, per direction, error-free | at least 99% | 100.00% each way (2,600 slots) | `make test` (`full_rate`) |
| The same at one flit error in 1,000 each way, 100,000 flits each way | at least 93% | 96.33% and 96.40% (103,547 slots each way, 106 and 103 damaged flits), 96.84% and 96.13% with random PHY stalls | `make test` (`soak_fill`) |
| Bad copy's last beat to the good copy's last `m_rx` beat, single errors, 64-cycle channel | at most 168 cycles | 164 cycles worst over 567 single errors | `make test` (`soak_fill` and the `soak` seeds at 64 cycles each way) |
| The same with both directions failing at once | at most 168 cycles | 160 cycles worst | `make test` (`err_both_directions`) |
| Random soak: 20 seeds of 20,000 to 24,000 flits each way, each with its own channel delays, error mix, retrains, link drops, stored-bit upsets, PHY stalls and packer gaps | every flit delivered once, in order and intact | 20 of 20 seeds pass | `make test` (`soak`) |
| Cells after synthesis, ASAP7 | none set | 64,412 | `make synth` |
| Worst setup slack at the slow corner before placement, 1,875 ps clock | not negative | +289 ps (worst path: APB address to read data, port to port) | `make synth` |
| Line coverage of `rtl/`, one exclusion | at least 90% | 100.0% (628 of 628 lines) | `make coverage` |
| Branch coverage of `rtl/`, one exclusion | at least 90% | 100.0% (302 of 302 arms) | `make coverage` |
| Cover points of the test plan hit | all | 80 of 80 | `make coverage` |
| Control outputs known after reset, netlist started from unknown state in Icarus | every cycle | 801 of 801 cycles | `make gls` |
| `err_random` (seed 101, one flit error in 1,000 each way) on the synthesized netlist | pass | pass, 18,349 cycles, 6 damaged flits recovered | `make gls` |
| Message model, pipeline model | pass | pass (3.9 million, 1.6 million and 0.22 million states) | `make model` |

The synthesis figures are for the netlist before placement, with ideal clocks
and no wire load, timed on data pins with the reset input excluded (its net has
no buffer tree before placement). `make pnr` is not built yet.

## Mutants

`make mutants` applies each row of `dv/mutants/mutants.tsv` to its own copy of
the RTL, builds the testbench without C++ optimisation and runs the test named
in the row with a 120,000-cycle watchdog. A mutant is killed only by a failed
check, an assertion or the watchdog. A build error, a test name that runs
nothing, a wall-clock time-out or an unwaived survivor fails the run. The
builds share a ccache when `ccache` is installed, which leaves each mutant
build to compile only the files its change touches.

| Result | Mutants | How |
| --- | --- | --- |
| Killed | the other 26 | the row's test, by a check, an assertion or the watchdog |
| Proved equivalent | M11 | `scripts/mutant_eqy.sh M11` (eqy) |
| Proved equivalent | M26, M30 | `scripts/mutant_reset_proof.sh ID`, a miter of the unit and the mutant, reset together and proved by ABC (scorr, pdr) |
| Waived | M31 | `m_phy_tx_sof` differs only while `m_phy_tx_valid` is low, where the specification defines no value (`dv/mutants/waivers.tsv`) |

These mutants survived their first tests and are killed by tests written for
them.

| Mutant | Test | What fails |
| --- | --- | --- |
| M02 | `case_init_timeout` | the test's checks |
| M03 | `case_link_drop_bringup_after_link_reset` | the test's checks |
| M07 | `err_ecc_double` | assertion `a_poison_sent` of the transmit checker, on the first good replayed flit |
| M10 | `err_drop_in_replay_waiting` | assertion `a_replay_keeps_place` of the replay buffer checker |
| M16 | `rst_one_end_a` | the test's checks |
| M18 | `err_retrain_fatal` | four request flits after a retrain instead of three |
| M29 | `err_retrain_fatal` | five request flits before the first retrain after a successful retry |

You can run part of the table with `MUTANT_IDS` (for example
`MUTANT_IDS="M20 M27"`) or `MUTANT_UNITS`. On an 8-core machine shared with
other builds at a load average of 24 to 32, `make mutants` with
`MUTANT_JOBS=8` took 54 minutes over the whole table (43 CPU minutes, with
95.3% of the 2,728 compiles taken from the ccache). In that run M20 and M27
hung their tests until the wall-clock limit, because an unoptimised build does
not reach the default watchdog of 2,000,000 cycles in time. With the
120,000-cycle watchdog they were run again alone (`MUTANT_JOBS=2`, 16 minutes,
most of it the first build) and are killed by the check that the link comes
up.
`make gls` uses the netlist that `make synth` left in the build folder, and
synthesizes first if there is none or if the RTL is newer. The X check holds
reset for four cycles on two back-to-back netlist instances with the ASAP7 cell
models and the SRAM models, all starting from unknown values, then brings the
link up, sends flits with one injected CRC error and reads registers. The
control outputs (`s_tx_ready`, `m_phy_tx_valid`, `m_phy_tx_sof`, `m_rx_valid`,
`m_rx_sof`, `phy_retrain_req`, `irq`, `s_apb_pready` and `s_apb_pslverr`) must
be known in every cycle after reset. The top-level tests run the testbench
without the bound checkers, which name RTL internals, on cells that Yosys
rebuilds from their Liberty functions. The platform's cell models also build in
Verilator, but with them the testbench never brought the link up. On this
machine `make gls` took 19 minutes with one build job: 2 minutes for the X
check, 17 minutes to flatten the netlist and build the testbench, and seconds
for the tests. The largest build process needed about 2 GB, so you should keep
`BUILD_JOBS` low while a layout runs.

## Known issues

Each line is a missed target, a test that fails, a weakness found or a
feature not built yet.

- Line and branch coverage, the test plan's cover points and the SymbiYosys
  proofs at `SEQ_W=4`, `WINDOW=4` are not built yet, and `make pnr` does not
  exist yet.
- `make mutants` has not been run over the whole table since its watchdog was
  shortened. Its time on two cores has not been measured, because a run with
  `MUTANT_JOBS=2` under `taskset -c 0,1` was stopped after 50 minutes in its
  first build, on a machine at a load average near 30.
- The SymbiYosys proofs at `SEQ_W=4`, `WINDOW=4` are not built yet, and
  `make pnr` does not exist yet.
- After a link drop, the end that replays can send one idle flit ahead of its
  activation replay. The peer counts it as a lost flit, and with four tries of
  a retry used it requests a retrain that was not needed
  (`cov_activate_tries_max`, a known issue).
- No test reaches a retry request in the cycle of the activation rewind, an
  injection bit written in the cycle the block clears it, or several events or
  fatal causes in one cycle. Assertions check these cases if they occur.
- `make mutants` is not part of CI yet, and it does not pass. Its table
  (`dv/mutants/mutants.tsv`, 30 rows) was run against this RTL: 22 mutants are
  killed and 8 survive. M02, M03 and M16 survived their first tests and are
  killed by tests written for them (`case_init_timeout`,
  `case_link_drop_bringup_after_link_reset`, `rst_one_end_a`). M11 is proved
  equivalent by eqy (`scripts/mutant_eqy.sh M11`, 21 minutes). The survivors
  M07, M10, M18, M26, M29, M30 and M31 change logic that appears unreachable or
  overwritten before use, but they have neither a test that kills them nor a
  proof, and none is waived. A full run took about 40 minutes on 8 cores.
- After a fatal error, software must wait one channel delay plus 20 cycles
  before the link reset, or a stale init flit of the old exchange can complete
  the new one (found by the message model, stated in the specification).
- A reset end whose phase 0 init flits are all lost is detected only by its
  own acknowledge-range or init-window fatal error, and the link then needs two
  link resets.
- `FATAL_LOG.WR_PTR` can exceed `LINK_STATUS.WR_PTR` by one, when a first beat
  accepted just before the fatal error could not be written.
- The Murphi message model runs at 2-bit sequence numbers with two tries and
  one retrain, and leaves out timing; `doc/models.rst` lists what it leaves out.
- A first beat offered while idle flits are being sent waits for the next flit
  boundary, so the time from valid to the PHY is 2 to 5 cycles; the time from
  acceptance is always 2.
- After an init exchange with flits outstanding, each end sends one or two
  idle flits ahead of its init replay. Their sequence number is the next one to
  assign, so the peer takes them as a lost flit and sends a retry request, and
  every outstanding flit is replayed a second time. Delivery stays exactly once
  and in order, but each link drop or retrain costs a redundant replay of up to
  64 flits (seen in `soak` seed 1005 around cycle 77000).
- No test in `make test` fails at this commit, so `dv/tests/known_issues.list`
  is empty.
- An end answers a retry request outside its window with a retry acknowledge
  before it declares fatal cause 2, where the specification sends none
  (`cov_fatal_clear_meets_event`, a known issue).
- `cov_activate_tries_max` and `cov_fatal_clear_meets_event` are the tests in
  `dv/tests/known_issues.list`.
