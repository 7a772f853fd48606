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
  retrain that keeps the buffered flits. After a link reset the end ignores
  received init flits for `INIT_HOLDOFF` cycles (256 from reset), so software
  can link reset a fatal end at once.
- Saturating counters per error class, first-error and fatal logs, interrupt
  status, enable and mask per severity, and CRC and ECC injection.
- `rtl/` (Verilog-2005, file list `rtl/tlr.f`), bound SystemVerilog checkers in
  `dv/checkers/`, the testbench in `dv/`, SymbiYosys harnesses in `dv/formal/`,
  Murphi models in `model/`, the ASAP7 flow set-up in `syn/`, the register
  header `sw/tlr_regs.h`.
- Documents: the specification `doc/interface.rst`, the test plan
  `doc/verification.rst`, the proofs `doc/formal.rst`, the layout
  `doc/layout.rst`, the models `doc/models.rst` and the design review table
  `doc/design_review.rst`.

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the released build and the reduced build (`SEQ_W=4`, `WINDOW=4`) |
| `make elab` | Yosys `read_slang` of the whole design, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Register header check, replay buffer unit testbench, then every top-level test on fixed seeds, `TEST_JOBS` at a time (all cores by default), on builds that count coverage |
| `make coverage` | `make test`, then line, branch and cover point coverage of `rtl/` from that run (test plan in `doc/verification.rst`) |
| `make formal` | The SymbiYosys proofs of CI on the reduced build, with the proof table (`doc/formal.rst`) |
| `make formal-deep` | The deep proof tasks, which take longer than about ten minutes each (outside CI) |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv`, each row applied to a copy and run against its simulation test or SymbiYosys task, `MUTANT_JOBS` rows at a time, with the proof of every row listed as equivalent run again |
| `make model` | The Murphi models with rumur (outside CI) |
| `make synth` | ASAP7 synthesis of `tlr_top` by the stock flow and slow-corner timing before placement (outside CI) |
| `make budget` | Port budgets of every unit in `syn/unit_budget.tcl`, from the synthesized `tlr_top` with its units kept (outside CI, `doc/layout.rst`) |
| `make pnr` | Layout of `tlr_top` flat and of each unit by the stock OpenROAD flow on ASAP7, and the results table (outside CI, `doc/layout.rst`) |
| `make gls` | Gate-level checks of the `make synth` netlist (outside CI) |

CI (`.ci/run`) runs `make lint`, `make elab`, `make test coverage` (one
invocation, so the test lists are simulated once), `make formal` and
`make mutants`. One run of `.ci/run` on a clean clone of this state with an
empty HOME, under `taskset -c 5,6,7` so that `nproc` reported three cores,
passed in 4,716 s after the package installation (lint and elab 6 s, test
and coverage 1,247 s, formal 545 s, mutants 2,918 s). Layout and synthesis
runs shared the machine's other cores. It was not measured on two cores
again.

`make elab`, `make synth`, `make budget`, `make pnr`, `make gls` and the
equivalence proofs of `make mutants` read the flow and its macro files from
the OpenROAD-flow-scripts installation named by `FLOW_HOME`, and `.ci/run`
stops at once when it is not set. The tests need Verilator 5.052 and zlib
(`zlib1g-dev`), the marked-flit proof needs the bitwuzla solver, and
`make mutants` uses `ccache` when it is installed.

## Measured results

All figures come from the commands named in the table. The latency, recovery
and fill targets are the requirements' and are checked by the testbench, which
fails a test that misses one.

| Measure | Target | Measured | Command |
| --- | --- | --- | --- |
| First beat on `s_tx` to first beat on `m_phy_tx`, error-free | at most 2 cycles | 2 cycles | `make test` (`full_rate`) |
| Last received beat to first beat on `m_rx` | at most 3 cycles | 3 cycles | `make test` (every test) |
| Offered PHY flit slots filled by a delivered protocol flit, per direction, error-free | at least 99% | 100.00% each way (2,600 slots) | `make test` (`full_rate`) |
| The same at one flit error in 1,000 each way, 100,000 flits each way | at least 93% | 96.37% A to B and 96.94% B to A (102,961 slots each way); 96.57% and 95.98% with random PHY stalls | `make test` (`soak_fill`) |
| Bad copy's last beat to the good copy's last `m_rx` beat, single errors, 64-cycle channel | at most 168 cycles | 165 cycles worst over 542 single errors | `make test` (`soak_fill` and the seven `soak` seeds at 64 cycles each way) |
| The same with both directions failing at once | at most 168 cycles | 159 cycles worst (26 samples in each of two seeds) | `make test` (`err_both_directions`) |
| Random soak, 20 seeds of 20,000 to 24,000 flits each way with their own delays, error mix, retrains, link drops, stored-bit upsets, PHY stalls and packer gaps | every flit delivered once, in order and intact | 20 of 20 seeds pass | `make test` (`soak`) |
| Top-level and unit tests | every test passes | 128 of 128 top-level tests pass, and the 9 replay buffer bench tests in each of its six builds, with no test listed as a known issue | `make test` |
| Line coverage of `rtl/` (one exclusion) | at least 90% | 100.0% (644 of 644 lines) | `make coverage` |
| Branch coverage of `rtl/` (one exclusion) | at least 90% | 100.0% (308 of 308 arms) | `make coverage` |
| Cover points of the test plan | all hit | 86 of 86 | `make coverage` |
| Proofs of CI at `SEQ_W=4`, `WINDOW=4` | every task passes | 13 of 13 tasks pass in 545 s on three cores: P1 proved by induction (marked flit, A to B) and bounded at 36 cycles, P3 and P4 proved by induction, P2 and P5 bounded at 24 and 40 cycles, P6 bounded at 85 cycles for a failing period of at most 12 cycles, and five witness tasks reached, one of them a delivery after a wrap and a replay | `make formal` |
| Deep proofs | every task passes | 3 of 3 pass in 1,443 s on one job: P1 bounded at 60 cycles with both packers and faults from reset, witnesses of a delivery after a wrap and of a retry across one. P7 (deadlock freedom) not proven | `make formal-deep` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 31 rows: 27 killed, 3 proved equivalent by their proofs run again (M11, M26, M30), 1 waived (M31), none surviving, in 2,918 s on three cores. M32, the row for the sequence wrap, is killed by `err_both_directions`, and no proof kills it | `make mutants` |
| Cells after synthesis, ASAP7 | none set | 64,551 (64,547 standard cells, 4 macros) | `make synth` |
| Worst setup slack at the slow corner before placement, 1,875 ps clock | not negative | +247.1 ps | `make synth` |
| Control outputs known after reset, netlist started from unknown state in Icarus | every cycle | 801 of 801 cycles | `make gls` |
| `err_random` (seed 101) and `err_ecc_single` (seed 152) on the synthesized netlist | pass | pass | `make gls` |
| Message model and escalation run | pass | pass (3.1 million and 1.6 million states, 173 s and 95 s) | `make model` |
| Pipeline model | pass | pass (0.19 million states) | `make model` |

The figures of `make test`, `make coverage`, `make formal` and `make mutants`
come from the run of `.ci/run` described above. `make synth` and `make gls`
ran on the RTL of this state. `make formal-deep` ran on the RTL before the
transmit unit's poison report moved to its output stage, which no harness can
reach, because the harnesses pass SEC-DED through. The message model and its escalation run were run after the init hold-off
was added to the message model, with `MODEL_TIME_LIMIT=1200`. The pipeline
model did not change and was not run again. The synthesis figures are for the
netlist before placement, with ideal clocks and no wire load, timed on data
pins with the reset input excluded.

## Layout

`make pnr` lays out `tlr_top` flat from its own configuration
(`syn/config.mk`, `syn/constraint.sdc`) and each of the seven units from one
configuration and one SDC (`syn/unit.mk`, `syn/unit.sdc`), at 1,875 ps. The
flat top is the run that times the paths between units with their wires. A
unit port to another unit gets its maximum delay from `syn/unit_budget.tcl`,
written by `make budget`, so that the unit segments of a path and a 60 ps
allowance on each net between units add up to at most one period. Every unit
segment gets at least its synthesized delay plus 50 ps. A port to
the top's own ports keeps 30% of the period, and every port has a minimum of
20 ps, measured from the clock at a register of the design. The flow repairs
hold to a margin of 15 ps in every design. `doc/layout.rst` describes the runs,
and `make pnr` prints the table (`scripts/pnr_table.py`).

| Design | Cells | Area (um2) | Util. | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted | Result | Budget |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tlr_top` | 70,028 and 4 macros | 16,512 | 41% | +52.6 | +22.1 | +437.6 | +16.0 | not routed | not routed | global routing only | top |
| `tlr_rx` | 32,280 | 4,856 | 42% | +50.4 | +10.5 | +126.9 | +14.9 | 0 | 0 | met | per port |
| `tlr_rbuf` | 22,166 and 4 macros | 9,123 | 36% | -73.9 | +31.3 | +119.6 | +5.7 | 0 | 0 | WC setup missed | per port |
| `tlr_tx` | 15,561 | 2,296 | 43% | +39.6 | +25.1 | +156.5 | +15.5 | 0 | 0 | met | per port |
| `tlr_csr` | 2,904 | 368 | 42% | +89.0 | +60.1 | +157.4 | +41.5 | 0 | 0 | met | per port |
| `tlr_lrsm` | 351 | 40 | 49% | +7.0 | +31.1 | +105.3 | +26.6 | 0 | 0 | met | per port |
| `tlr_rrsm` | 696 | 76 | 44% | +42.5 | +44.3 | +130.3 | +31.7 | 0 | 0 | met | per port |
| `tlr_init` | 613 | 69 | 46% | +53.2 | +47.2 | +245.1 | +33.3 | 0 | 0 | met | per port |

The `tlr_top` row is timed from its global routes (`TIMING_STAGE=grt`),
because its detailed routing needs more memory than the machine has (see
Known issues). Its worst path between two units has +462.6 ps at WC setup
(from `u_rx` `rx_seq` to the replay FIFO of `u_rbuf`), +100.0 ps at WC hold,
+1,134.3 ps at BC setup and +21.1 ps at BC hold, so no path between units
needs a repair in the RTL. Every unit row is timed against the budget table of
this state by the corner script of `make pnr`, which applies the committed
constraints to the routed database. `tlr_rx`, `tlr_rbuf` and `tlr_tx` were
laid out on the table before the 50 ps segment margin, and the four small
units on this one.
`tlr_top` and `tlr_tx` were laid out on the RTL before the transmit unit's
poison report moved to its output stage (one register and one gate).

## Known issues

Each line is a missed target, a test that fails, a weakness found or a check
not done.

- `tlr_top` has no routed layout, so `make pnr` does not pass and the block is
  not released. Two attempts were made. The flat top, laid out on the RTL
  before the transmit unit's poison report moved to its output stage, reaches
  global routing in 86 minutes and 2.2 GB with 70,028 cells and the four
  macros. Its best figures, timed from the global routes, are +52.6 ps WC
  setup (from `rst_n` into the replay FIFO of `u_rbuf`), +22.1 ps WC hold,
  +437.6 ps BC setup and +16.0 ps BC hold, with +462.6 ps on the worst path
  between units. Its detailed routing needs more than the 20 GB a layout may
  take: an earlier run held 24 GB, all of the machine's memory, at 70% of its
  first pass, and the router's memory follows the routed share of the design.
  The stock flow's hierarchical mode, with each unit's routed layout as a
  block, was also tried outside this state's scripts. It reached global
  routing in 22 minutes and 1.4 GB, but missed WC setup by 115.3 ps on a
  path from the `rst_n` input through `tlr_rx`, `tlr_rrsm` and `tlr_tx` into
  `tlr_rbuf`. Its worst path between units (from `rx_seq` to `replay_pop`)
  met WC setup by 56.9 ps with 216.7 ps of wire against the 180 ps allowed,
  and the units' supply pins lie under their own metal where the top's power
  grid cannot reach them. Its detailed routing passed 5 GB before
  10% of its first pass and was stopped. It is not part of this state.
- `tlr_rbuf` misses WC setup by 73.9 ps (TNS -91,177 ps) on its per-port
  budget, from the `replay_pop` input into the replay FIFO registers, so
  `make pnr` fails for it as well. The budget gives that input an arrival of
  1,493.2 ps, which leaves 382 ps for a pop that enables over a thousand FIFO
  flops, and the flow's buffering of that fan-out is not in the synthesized
  delay the budget is derived from. The path is the tail of the tightest
  chain between units (from the `rst_n` input through `rx_retry_req` and
  `rewind_pending`), which has +52.6 ps in the global-routed flat top. It was
  laid out on the table before the segment margin, where it missed by 53 ps.
  A repair needs either a register on the pop inside `tlr_rbuf`, at the cost
  of one cycle of replay start that the recovery target (165 of 168 cycles
  worst) may not allow, or a budget that counts fan-out. Neither was tried.
- The 50 ps segment margin of the port budgets leaves 11.5 ps of flat slack
  on the tightest path, from the reset input through `rx_retry_req`,
  `rewind_pending` and `replay_pop` into `tlr_rbuf`. `tlr_rx`, `tlr_rbuf` and
  `tlr_tx` were laid out on the table before the margin and are timed against
  this one.
- `tlr_lrsm` meets WC setup by only 7.0 ps on its port-to-port path from
  `rx_lost` to `lrsm_req`, because the flow repairs timing only to zero slack.
- `.ci/run` was last measured on two cores at 6,139 s, on the state before
  the fatal-cause check, the new tests and the shared formal harness, which is
  more than the 90 minutes aimed at for two cores, though inside CI's limit of
  120 minutes. On three cores this state took 4,716 s. `make mutants` takes
  the largest share, because every mutant compiles the testbench with a cache
  that starts empty in a clean clone, and M32 alone took 1,134 s.
- Property P7 (deadlock freedom: once the channel is quiet, the oldest owed flit
  is delivered within 80 cycles or an end is fatal) is not proven. Two
  unbounded attempts with `abc pdr` were stopped undecided after 26 and 34
  minutes, a bounded run with faults only in the first 24 cycles was stopped at
  step 95 of 104, and `deep_bmc` (`make formal-deep`) is bounded at 60 cycles,
  short of the bound of 80. No full proof reaches a sequence wrap, which
  needs about 111 cycles for the first and 175 for two. Wraps, and a retry
  across a wrap, are shown only by the reach tasks `mark_reach`, `deep_wrap`
  and `deep_retry`.
- Property P6 (delivery within 48 cycles once the channel stops failing) is
  proved only for a failing period of at most 12 cycles after the link comes
  up, with one packer offering, bounded at 85 cycles.
- Property P1 is proved without a depth bound only from end A to end B, and
  only with the constant CRC, pass-through SEC-DED and 16-word SRAM models, no
  channel delay and no link reset or injection. The other direction follows
  from the symmetry of the harness and was not run. The proof needs the
  bitwuzla solver. P2 and P5 are bounded proofs because induction did not
  converge.
- No proof kills mutant M32 (a window check without modulo arithmetic, wrong
  only once the window spans the wrap). Its only effect is a false fatal error,
  and every pair harness stops checking once an end is fatal. `pair_bmc` at
  depth 36 passes on it. In `make mutants` its row names `err_both_directions`,
  which kills it through an assertion of `tlr_rrsm_sva`. Run by hand on a
  mutated copy, `err_retry_across_wrap` fails on the same assertion, and with
  the assertions' stop turned off the reference model fails it too, on a fatal
  error without a cause (see the test plan). The mutant table still names
  `err_both_directions`.
- `err_ack_wrap` is kept as it was and still damages only one of the two flits
  it aims at the sequence wrap, because it asks with `corrupt_seq`, which
  replaces the pending request. The channel model now holds several requests,
  and `err_retry_across_wrap` uses this to damage flits 255 and 0 in both
  directions while the window spans the wrap.
- The reference model checks fatal errors against the causes it has seen, but
  it allows causes 1 and 4 from the state that makes them possible and does not
  predict when they must occur. It also counts flits that an end in init may
  ignore. A fatal error that the specification does not call for can therefore
  pass under these wider conditions.
- The equivalence proofs of M11, M26 and M30 are sequential miters from reset
  proved by ABC (`scripts/mutant_reset_proof.sh`), not eqy. eqy split
  `tlr_rbuf` with M11 into 15,114 partitions and would have taken about an hour
  in every `make mutants`.
- Mutant M31 is waived: it changes `m_phy_tx_sof` only while `m_phy_tx_valid`
  is low, where the specification defines no value.
- No test writes `INJ_ECC_DOUBLE` in its clear cycle, or meets pairs of event
  classes or fatal causes other than those of `cov_events_together` and
  `cov_fatal_causes_together` in one cycle. Assertions check these cases if
  they occur.
- A reset of one end alone by `rst_n` starts no init hold-off, so the reset
  end can still complete its exchange on an init flit that its peer sent before
  the reset. The peer then declares fatal, and the link may need a link reset
  of both ends. A link reset of the reset end right after `rst_n` avoids this.
- A reset end whose phase 0 init flits are all lost is detected only by its
  own acknowledge-range or init-window fatal error, and the link then needs two
  link resets.
- `FATAL_LOG.WR_PTR` can exceed `LINK_STATUS.WR_PTR` by one, when a first beat
  accepted just before the fatal error could not be written.
- With the platform's ASAP7 cell models, the gate-level testbench in Verilator
  never brought the link up, while the same netlist comes up in Icarus and with
  cells that Yosys builds from their Liberty functions. `make gls` uses the
  latter, and the cause was not found. Only `err_random` and `err_ecc_single`
  run at gate level.
- The Murphi message model runs at 2-bit sequence numbers with two tries and
  one retrain, and leaves out timing. `doc/models.rst` lists what it leaves out.
- A first beat offered while idle flits are being sent waits for the next flit
  boundary, so the time from valid to the PHY is 2 to 5 cycles. The time from
  acceptance is always 2.
- The quiet harness's SRAM models are variants of the pair ones. After the
  two-end block moved into `tlr_fv_two_end`, `quiet_bmc` takes 570 s in
  `make formal` on two jobs, against 378 s before, although ABC shows the two
  models sequentially equivalent. The marked-flit model was not shown
  equivalent to its earlier form, and its proof and its two deliberate test
  bugs were run again instead.

## Release

This state is not release 1.0. Lint, elab, test, coverage, formal and
mutants pass in CI, and the tests, the models and the proofs have found no
data corruption or hang. `make pnr` fails, because `tlr_top` has no routed
layout and `tlr_rbuf` misses WC setup on its per-port budget (see Known
issues). The other six units meet every target, and `tlr_rx` meets hold at
both corners. Deadlock freedom (P7) is not
proven.
