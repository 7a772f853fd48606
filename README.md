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
| `make formal` | SymbiYosys proofs on the reduced build, with the proof table (`doc/formal.rst`) |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv`, each row applied to a copy and run against its simulation test or SymbiYosys task, `MUTANT_JOBS` rows at a time, with the proof of every row listed as equivalent run again |
| `make model` | The Murphi models with rumur (outside CI) |
| `make synth` | ASAP7 synthesis of `tlr_top` by the stock flow and slow-corner timing before placement (outside CI) |
| `make budget` | Port budgets of every unit in `syn/unit_budget.tcl`, from the synthesized `tlr_top` with its units kept (outside CI, `doc/layout.rst`) |
| `make pnr` | Layout of `tlr_top` flat and of each unit by the stock OpenROAD flow on ASAP7, and the results table (outside CI, `doc/layout.rst`) |
| `make gls` | Gate-level checks of the `make synth` netlist (outside CI) |

CI (`.ci/run`) runs `make lint`, `make elab`, `make test coverage` (one
invocation, so the test lists are simulated once), `make formal` and
`make mutants`. One run of `.ci/run` on a clean clone of this state with an
empty HOME took 1,904 s after the package installation on the 8-core machine
(lint and elab 6 s, test and coverage 830 s, formal 508 s, mutants 560 s),
with layout runs sharing the machine.

Under `taskset -c 6,7`, which makes `nproc` report two cores, a run of the
earlier state without the quiet-channel proof took 2,955 s after the package
installation (lint and elab 4 s, test and coverage 1,272 s, formal 210 s,
mutants 1,463 s), with layout runs sharing the machine. The quiet-channel proof
alone took 491 s on two cores, so a two-core run of this state should take
about 55 minutes, well inside 120.

`make elab`, `make synth`, `make budget`, `make pnr`, `make gls` and the
equivalence proofs of `make mutants` read the flow and its macro files from
the OpenROAD-flow-scripts installation named by `FLOW_HOME`. The tests need
Verilator 5.052 and zlib (`zlib1g-dev`), and `make mutants` uses `ccache` when
it is installed.

## Measured results

All figures come from the commands named in the table. The latency, recovery
and fill targets are the requirements' and are checked by the testbench, which
fails a test that misses one.

| Measure | Target | Measured | Command |
| --- | --- | --- | --- |
| First beat on `s_tx` to first beat on `m_phy_tx`, error-free | at most 2 cycles | 2 cycles | `make test` (`full_rate`) |
| Last received beat to first beat on `m_rx` | at most 3 cycles | 3 cycles | `make test` (every test) |
| Offered PHY flit slots filled by a delivered protocol flit, per direction, error-free | at least 99% | 100.00% each way (2,600 slots) | `make test` (`full_rate`) |
| The same at one flit error in 1,000 each way, 100,000 flits each way | at least 93% | 96.37% A to B and 96.94% B to A (102,961 slots each way, 105 and 87 damaged flits); 96.57% and 95.98% with random PHY stalls (101 and 114 damaged flits) | `make test` (`soak_fill`) |
| Bad copy's last beat to the good copy's last `m_rx` beat, single errors, 64-cycle channel | at most 168 cycles | 165 cycles worst over 542 single errors | `make test` (`soak_fill` and the seven `soak` seeds at 64 cycles each way) |
| The same with both directions failing at once | at most 168 cycles | 159 cycles worst (26 samples in each of two seeds) | `make test` (`err_both_directions`) |
| Random soak, 20 seeds of 20,000 to 24,000 flits each way with their own delays, error mix, retrains, link drops, stored-bit upsets, PHY stalls and packer gaps | every flit delivered once, in order and intact | 20 of 20 seeds pass | `make test` (`soak`) |
| Line coverage of `rtl/` (one exclusion) | at least 90% | 100.0% (627 of 627 lines) | `make coverage` |
| Branch coverage of `rtl/` (one exclusion) | at least 90% | 100.0% (300 of 300 arms) | `make coverage` |
| Cover points of the test plan | all hit | 80 of 80 | `make coverage` |
| Proofs at `SEQ_W=4`, `WINDOW=4` | every task passes | 11 of 11 tasks pass in 508 s: P3 and P4 proved by induction, P1, P2 and P5 bounded at 36, 24 and 40 cycles, P6 bounded at 85 cycles for a failing period of at most 12 cycles | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 30 rows: 26 killed, 3 proved equivalent (M11, M26, M30), 1 waived (M31), none surviving, in 560 s, before row M32 was added and before the proofs were run by `make mutants`. M11, M26, M30 and M32 alone, with the proofs run: M32 killed and 3 proofs passing, in 1,494 s at `MUTANT_JOBS=2` | `make mutants` |
| Cells after synthesis, ASAP7 | none set | 64,490 (64,486 standard cells, 4 macros) | `make synth` |
| Worst setup slack at the slow corner before placement, 1,875 ps clock | not negative | +233 ps | `make synth` |
| Control outputs known after reset, netlist started from unknown state in Icarus | every cycle | 801 of 801 cycles | `make gls` |
| `err_random` (seed 101) and `err_ecc_single` (seed 152) on the synthesized netlist | pass | pass | `make gls` |
| Message model, escalation run, pipeline model | pass | pass (3.1 million, 1.6 million and 0.19 million states) | `make model` |

The figures of `make test`, `make coverage`, `make formal` and `make mutants`
come from one run of `.ci/run` on this repository, on the 8-core machine with a
layout running beside it. `make model` ran on the models of this state. The
message model and its escalation run were run again after the init hold-off
was added to the message model, and took 173 s and 95 s with
`MODEL_TIME_LIMIT=1200`. The pipeline model did not change, and its run took
270 s of wall time on a machine loaded about twice over.
`make synth` and `make gls` ran on the RTL of this state before `tlr_rrsm`
lost a register that duplicated its rewind target, and before the init
hold-off was added. ABC proved the
`tlr_rrsm` of that run and the present one equivalent, so the netlist was not
rebuilt. The synthesis figures are for the netlist
before placement, with ideal clocks and no wire load, timed on data pins with
the reset input excluded.

## Layout

The synthesized `tlr_top` is 64,490 cells, past the 40,000 that the flow is
expected to take whole. `make pnr` lays out each of the seven units on its own
from one configuration (`syn/unit.mk`) and one SDC (`syn/unit.sdc`) at
1,875 ps, and `tlr_top` flat from its own (`syn/config.mk` and
`syn/constraint.sdc`). A unit port to another unit gets its maximum delay from
`syn/unit_budget.tcl`, written by `make budget`, so that the unit segments of a
path and a 60 ps allowance on each net between units add up to at most one
period. A port to the top's own ports keeps 30% of the period, and every port
has a minimum of 20 ps, measured from the clock at a register of the unit.
`tlr_rbuf` is laid out with its four SRAM macros. `doc/layout.rst` describes
the runs. The table is printed by `make pnr` (`scripts/pnr_table.py`), and the
last column gives the budget a unit was laid out with.

| Unit | Cells | Area (um2) | Util. | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted | Result | Budget |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tlr_top` | not run | | | | | | | | | | top |
| `tlr_rx` | 32,421 | 4,868 | 42% | +418 | -0.7 (TNS -2.1) | +655 | +6 | 0 | 0 | hold missed | 30% |
| `tlr_rbuf` (with 4 macros) | 21,585 | 9,047 | 36% | +418 | +44 | +573 | +1 | 0 | 0 | met | 30% |
| `tlr_tx` | 15,352 | 2,281 | 43% | +234 | +29 | +515 | +19 | 0 | 0 | met | 30% |
| `tlr_csr` | 3,305 | 388 | 42% | +80 | +71 | +150 | +44 | 0 | 0 | met | per port |
| `tlr_lrsm` | 353 | 40 | 49% | +6 | +33 | +98 | +27 | 0 | 0 | met | per port |
| `tlr_rrsm` | 693 | 75 | 44% | +38 | +46 | +124 | +32 | 0 | 0 | met | per port |
| `tlr_init` | 487 | 53 | 47% | +114 | +50 | +205 | +34 | 0 | 0 | met | per port |

Every unit is routed with no DRC violation and no unrouted net, and total
negative setup slack is zero at both corners. Six units meet every slack
target. `tlr_rx`, routed to the end for the first time, misses hold at the slow
corner by 0.7 ps on input ports `s_phy_rx_data` into `in_data_reg`, so
`make pnr` fails (see Known issues). The units marked 30% were laid out with
the earlier budget of 30% of the period on every port and no hold margin in
the unit flow, `tlr_tx` on the RTL of this state and the others on RTL they
share with it. The units marked per port ran on this state with the 15 ps hold
margin. The tightest of them is `tlr_lrsm`, whose path from `rx_bad` to
`lrsm_req` meets its budget by 5.6 ps.

## Known issues

Each line is a missed target, a test that fails, a weakness found or a check
not done.

- `make pnr` does not pass. `tlr_rx` (32,421 cells) is routed with no DRC
  violation, but its worst hold slack at the slow corner is -0.7 ps (total
  -2.1 ps), on input paths from `s_phy_rx_data` through one input buffer into
  `in_data_reg`. The capture flops' clock arrives about 20 ps after that of the
  register whose clock pin the port budget is measured from, and the flow's
  hold repair, run before detailed routing, left +2.5 ps that the routed
  parasitics took away. This was the third run of the unit and the first to
  finish. A hold margin for the flow's repair step is the likely remedy and was
  not tried, because a run takes about three hours on the shared machine.
- `tlr_rx`, `tlr_rbuf` and `tlr_tx` have not been laid out with their
  per-port budgets, which are tighter than 30% of the period on some
  ports. The flat layout of `tlr_top`, the only run that times the paths
  between units with their wires, has not been run on this state, so the 60 ps
  wire allowance is an estimate.
- The budget shares a path's slack among its units in proportion to their
  synthesized delay, so a short port-to-port path gets a small margin for the
  buffers and wires that layout adds. `tlr_lrsm` met its `rx_bad` to
  `lrsm_req` budget by 5.6 ps.
- Property P6 of `make formal` (delivery within 48 cycles once the channel
  stops failing) is proved only in part: by the quiet-channel harness, bounded
  at 85 cycles, for a failing period of at most 12 cycles after the link comes
  up, with one packer offering. Longer failing periods, after which a retry
  can run out of tries and retrain, faults during the first init exchange and
  both packers offering at once are not covered (`doc/formal.rst`). P1 (exactly
  once and in order) is proved only to 36 cycles, and P2 and P5 are bounded
  proofs because induction did not converge.
- The single-cycle corner tests reach a retry request decoded in the
  activation cycle (`cov_request_in_activation`), an `INJ_CRC`
  and an `INJ_ECC_SINGLE` write in their clear cycles
  (`cov_inject_write_at_clear`, `cov_ecc_write_at_clear`), ECC corrected and
  uncorrectable events in one cycle (`cov_events_together`) and fatal causes 4
  and 5 in one cycle (`cov_fatal_causes_together`). No test writes
  `INJ_ECC_DOUBLE` in its clear cycle, or meets other classes or causes in one
  cycle. Assertions check these cases if they occur.
- The specification does not say how an end in init treats a retry request
  that arrives after it has heard its peer and before it has sent its phase 1
  flit. The RTL leaves it unserved and replays from the peer's expected number.
- `rst_link_reset_after_fatal` fails on this RTL, which has no init hold-off
  after a link reset, and is listed in `dv/tests/known_issues.list`.
- Mutant M31 is waived: it changes `m_phy_tx_sof` only while `m_phy_tx_valid`
  is low, where the specification defines no value.
- `err_ack_wrap` damages only one of the two flits it aims at the sequence wrap.
  The channel model holds one damage request at a time, and the request for
  flit 0 replaces the one for flit 255 before that flit is sent. The test does
  not kill mutant M32 (a window check without modulo arithmetic), which
  `err_both_directions` and 17 other entries of the lists kill. No task of
  `make formal` kills M32, because the pair harness stops checking once an end
  is fatal (see the test plan).
- With the platform's ASAP7 cell models, the gate-level testbench in Verilator
  never brought the link up, while the same netlist comes up in Icarus and with
  cells that Yosys builds from their Liberty functions. `make gls` uses the
  latter, and the cause was not found.
- Only `err_random` and `err_ecc_single` run at gate level.
- A reset of one end alone by `rst_n` starts no init hold-off, so the reset
  end can still complete its exchange on an init flit that its peer sent before
  the reset. The peer then declares fatal, and the link may need a link reset
  of both ends. A link reset of the reset end right after `rst_n` avoids this.
- No test yet link resets an end within a round trip of its fatal error. The
  init hold-off is checked by the assertions of `tlr_init_sva` in the tests
  that link reset an end, and by the message model.
- A reset end whose phase 0 init flits are all lost is detected only by its
  own acknowledge-range or init-window fatal error, and the link then needs two
  link resets.
- `FATAL_LOG.WR_PTR` can exceed `LINK_STATUS.WR_PTR` by one, when a first beat
  accepted just before the fatal error could not be written.
- The Murphi message model runs at 2-bit sequence numbers with two tries and
  one retrain, and leaves out timing. `doc/models.rst` lists what it leaves out.
- A first beat offered while idle flits are being sent waits for the next flit
  boundary, so the time from valid to the PHY is 2 to 5 cycles. The time from
  acceptance is always 2.

## Release

This state is not release 1.0. Lint, elab, test, coverage, formal and mutants
pass in CI, `make gls` passes, and every unit is routed, but `make pnr` fails
on the 0.7 ps hold miss of `tlr_rx` at the slow corner. The known issues above
hold no data corruption or hang found by the tests, the models or the proofs.
Property P6 is proved only for a failing period of at most 12 cycles.
