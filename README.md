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
  retrain that keeps the buffered flits. After a link reset or a reset by
  `rst_n` the end ignores received init flits for `INIT_HOLDOFF` cycles (256
  from reset, and always 256 after `rst_n`), so software can link reset a fatal
  end at once, and a reset of one end alone needs a link reset of its fatal
  peer only.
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
| `make testbench` | Build the top-level testbench of `make test`, with its coverage counters, without running a test |
| `make test` | Register header check, replay buffer unit testbench, then every top-level test on fixed seeds, `TEST_JOBS` at a time (all cores by default), on builds that count coverage |
| `make coverage` | `make test`, then line, branch and cover point coverage of `rtl/` from that run (test plan in `doc/verification.rst`) |
| `make formal` | The SymbiYosys proofs of CI on the reduced build, with the proof table (`doc/formal.rst`) |
| `make formal-deep` | The deep proof tasks, which take longer than about ten minutes each (outside CI) |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv`, each row applied to a copy and run against its simulation test or SymbiYosys task, `MUTANT_JOBS` rows at a time, each copy built from the object cache of `make test`, with the proof of every row listed as equivalent run beside its test |
| `make model` | The Murphi models with rumur (outside CI) |
| `make synth` | ASAP7 synthesis of `tlr_top` by the stock flow and slow-corner timing before placement (outside CI) |
| `make budget` | Port budgets of every unit in `syn/unit_budget.tcl`, from the synthesized `tlr_top` with its units kept, or with `BUDGET_OPTIONS='--keep ...'` only the rows of new or renewed ports (outside CI, `doc/layout.rst`) |
| `make pnr` | Layout of each of the seven units of `tlr_top` by the stock OpenROAD flow on ASAP7, and the sign-off table of all seven (outside CI, `doc/layout.rst`) |
| `make pnr-top` | The flat `tlr_top` to global routing, timed from its global routes, with the delay of every net between units (outside CI, `doc/layout.rst`) |
| `make gls` | Gate-level checks of the `make synth` netlist (outside CI) |

CI (`.ci/run`) runs `make lint` and `make elab`, builds the top-level
testbench once (`make testbench`) while `make formal` starts, and then runs
`make test coverage` (one invocation on that build, so the test lists are
simulated once) and `make mutants` beside the proofs. Each stage prints its
lines under its own name, reports its own result and duration, and fails CI if
it fails. A mutant is built with the flags and object cache of `make test`, so
it compiles again only the generated files that its changed line touches.
One run of `.ci/run` on a clean clone of the code of this state with an empty
HOME, on the 8-core machine, passed in 776 s after 2 s of package installation
(lint and elab 2 s, testbench build 131 s, then formal 591 s, test and
coverage 500 s and mutants 643 s side by side), while `make gls` shared the
machine for its first 12 minutes. The requirements' limit for CI is half an
hour.

`make elab`, `make synth`, `make budget`, `make pnr`, `make pnr-top`,
`make gls` and the equivalence proofs of `make mutants` read the flow and its
macro files from the OpenROAD-flow-scripts installation named by `FLOW_HOME`,
and `.ci/run` stops at once when it is not set. The tests need Verilator 5.052
and zlib (`zlib1g-dev`), the marked-flit proof needs the bitwuzla solver, and
`make test` and `make mutants` use `ccache` when it is installed. `.ci/run`
installs it.

## Measured results

All figures come from the commands named in the table. The latency, recovery
and fill targets are the requirements' and are checked by the testbench, which
fails a test that misses one.

| Measure | Target | Measured | Command |
| --- | --- | --- | --- |
| First beat on `s_tx` to first beat on `m_phy_tx`, error-free | at most 2 cycles | 2 cycles | `make test` (`full_rate`) |
| Last received beat to first beat on `m_rx` | at most 3 cycles | 3 cycles | `make test` (every test) |
| Offered PHY flit slots filled by a delivered protocol flit, per direction, error-free | at least 99% | 100.00% each way (2,600 slots) | `make test` (`full_rate`) |
| The same at one flit error in 1,000 each way, 100,000 flits each way | at least 93% | 96.09% A to B and 96.49% B to A (103,453 slots each way); 96.85% and 96.17% with random PHY stalls | `make test` (`soak_fill`) |
| Bad copy's last beat to the good copy's last `m_rx` beat, single errors, 64-cycle channel | at most 168 cycles | 163 cycles worst over 581 single errors | `make test` (`soak_fill` and the seven `soak` seeds at 64 cycles each way) |
| The same with both directions failing at once | at most 168 cycles | 160 cycles worst (26 samples in each of two seeds) | `make test` (`err_both_directions`) |
| Random soak, 20 seeds of 20,000 to 24,000 flits each way with their own delays, error mix, retrains, link drops, stored-bit upsets, PHY stalls and packer gaps | every flit delivered once, in order and intact | 20 of 20 seeds pass | `make test` (`soak`) |
| Quiet-channel stress, 9 seeds of fault bursts and long quiet stretches at `RETRY_TIMEOUT` 1 to 32 | every flit delivered once, in order and intact, and no retry opening past the quiet-channel twin's settle time | 9 of 9 seeds pass; the twin's largest share of its settle time over the whole suite was 56% in the CI run of Release 1.3, not read again on this state | `make test` (`quiet_soak`) |
| Top-level and unit tests | every test passes | 150 of 150 top-level tests pass, and the 9 replay buffer bench tests in each of its six builds. No test is listed as a known issue | `make test` |
| Line coverage of `rtl/` (one exclusion) | at least 90% | 100.0% (646 of 646 lines) | `make coverage` |
| Branch coverage of `rtl/` (one exclusion) | at least 90% | 100.0% (312 of 312 arms) | `make coverage` |
| Cover points of the test plan | all hit | 90 of 90 | `make coverage` |
| Proofs of CI at `SEQ_W=4`, `WINDOW=4` | every task passes | 26 of 26 tasks pass in 591 s on two jobs: P1 proved by induction in each direction (marked flit) and bounded at 36 cycles, P3 and P4 proved by induction, P2 and P5 bounded at 24 and 40 cycles, P6 bounded at 85 cycles for a failing period of at most 12 cycles, the invariants of the two-part P7 proof proved by induction (`mark_control`), its two response stages bounded at 48 cycles from any state that meets them (`response_stage1`, 107 s, and `response_stage2`, 153 s), the link leaving retrain on a retrain answer in the request's first cycle bounded at 100 cycles (`deep_p7_answer`), the replay FIFO's order proved by induction at depths 1, 3, 4 and 5, and nine witness tasks reached, three of them the response part of P7 from its hardest starts | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 32 rows: 28 killed, 3 proved equivalent by their proofs run again (M11, M26, M30), 1 waived (M31), none surviving, in 643 s. Every row is placed by its old text and, where that text is on more than one line, an anchor. M32, the row for the sequence wrap, is killed by `err_retry_across_wrap`, and no proof kills it | `make mutants` |
| Deep proofs | every task passes | On Release 1.1, whose deep harness is this state's and whose RTL differs in `tlr_lrsm` and `tlr_init`, 6 of 7 tasks pass in 4,197 s on two jobs, with the PHY answering a retrain request in any cycle of the request: P1 bounded at 60 cycles with both packers and faults from reset (`deep_bmc`, 705 s), witnesses of a delivery after a wrap, of a retry across one and of a flit delivered across a retrain, one lost flit costing no retrain with `RETRY_TIMEOUT` 8 (`deep_p7_single`), and P7 at depth 184 for a burst up to a retrain (`deep_p7_burst`, 2,030 s). `deep_p7`, P7 at depth 212, reached its limit of 4,200 s at step 75, so it fails | `make formal-deep` |
| Cells after synthesis, ASAP7 | none set | 64,974 (64,970 standard cells, 4 macros) | `make synth` |
| Worst setup slack at the slow corner before placement, 1,875 ps clock | not negative | +279.7 ps | `make synth` |
| Control outputs known after reset, netlist started from unknown state in Icarus | every cycle | 801 of 801 cycles | `make gls` |
| `err_random` (seed 101) and `err_ecc_single` (seed 152) on the synthesized netlist | pass | pass (18,814 and 1,716 cycles) | `make gls` |
| Message model and escalation run | pass | pass (3.6 million and 1.6 million states, 182 s and 91 s) | `make model` |
| Pipeline model | pass | pass (0.19 million states, 65 s) | `make model` |

The figures of `make test`, `make coverage`, `make formal` and `make mutants`
come from the run of `.ci/run` described above, on this state. `make synth`
and `make gls` ran on the RTL and testbench of this state. `make formal-deep` was not run on this state. It
ran as a whole on the RTL and deep harness of Release 1.1, beside a layout run
and other proofs at a load average of 12 to 16. Its
script stopped before printing its table, because the script file was edited
while it ran, so the figures come from the result file of each task. All three
models were run with `MODEL_TIME_LIMIT=1200`, on a machine with little else
running, before this state, and the models have not changed since. The
synthesis figures are for the netlist before placement, with ideal clocks and
no wire load, timed on data pins with the reset input
excluded.

The flow maps the whole flattened design in one ABC pass, so the cell count of
`make synth` moves by up to about 600 cells when the netlist that reaches ABC
changes without any change of logic. Renaming the cells before ABC moved it by
152 cells on Release 1.0 and by 593 on Release 1.1, and a redundant wrap of
one counter in `tlr_init` moved it by 587. This is why Release 1.1 gave 65,388
cells against 64,742 for Release 1.0, although its only RTL change, the replay
FIFO's index wrap, adds seven generic gates before ABC. The same flow with
every module kept (`SYNTH_HIERARCHICAL=1` and `SYNTH_MINIMUM_KEEP_SIZE=0` on
the stock synthesis step) gives the same count for every unit of both
releases, except `tlr_fifo`, which is 4 cells smaller in Release 1.1 (10,685
against 10,689). Release 1.3 gave 64,705, and Release 1.4, whose RTL changes are in `tlr_lrsm`
and `tlr_init`, gives 64,974, as does this state, which keeps its RTL.

## Layout

The block is signed off unit by unit, as the requirements allow for a block
past 40,000 cells. `make pnr` lays out each of the seven units of `tlr_top`
from one configuration and one SDC (`syn/unit.mk`, `syn/unit.sdc`), at
1,875 ps, and passes only when all seven route every net with no DRC violation
and no negative setup or hold slack at WC and BC. The flat `tlr_top` is not
routed, because its detailed routing needs more memory than the machine has.
A unit port to another unit gets its maximum delay from `syn/unit_budget.tcl`,
written by `make budget`, so that the unit segments of a path and a 60 ps
allowance on each net between units add up to at most one period, and the unit
layouts sign off every path between units as long as no net between units takes
more than its allowance. Every unit segment gets at least its synthesized delay
plus 50 ps. A unit port to the top's own ports leaves 30% of the period outside
the block and gets the rest, with no allowance for the wire to the block's pin,
so the unit layouts do not sign off the paths from and to the block's pins.
Those are timed only in the flat top from its global routes (see Known issues).
Every port has a minimum of 20 ps, measured from the clock at a register of the
design.
The flow repairs hold to a margin of 15 ps in every unit. `make pnr-top` takes
the flat `tlr_top` to global routing and measures every net between units from
the global routes. `doc/layout.rst` describes both, and `make pnr` prints the
table (`scripts/pnr_table.py`).

| Design | Cells | Area (um2) | Util. | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted | Result | Budget |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tlr_rx` | 32,367 | 4,862 | 42% | +43.1 | +8.3 | +120.5 | +10.1 | 0 | 0 | met | per port |
| `tlr_rbuf` | 23,344 and 4 macros | 9,148 | 36% | +14.1 | +30.5 | +120.8 | +22.4 | 0 | 0 | met | per port |
| `tlr_tx` | 15,373 | 2,299 | 43% | +10.4 | +34.5 | +127.4 | +23.9 | 0 | 0 | met | per port |
| `tlr_csr` | 2,905 | 368 | 42% | +79.3 | +61.6 | +147.3 | +41.3 | 0 | 0 | met | per port |
| `tlr_lrsm` | 366 | 41 | 48% | +36.3 | +28.4 | +132.7 | +24.8 | 0 | 0 | met | per port |
| `tlr_rrsm` | 696 | 76 | 44% | +23.1 | +43.4 | +110.6 | +31.6 | 0 | 0 | met | per port |
| `tlr_init` | 667 | 73 | 45% | +81.9 | +50.4 | +231.2 | +34.1 | 0 | 0 | met | per port |

Every unit was laid out again on the RTL of this state and on the committed
budget table, into one build folder, and `scripts/pnr_table.py` timed all
seven against that table and printed the rows above. The units ran side by
side with one to six threads beside tests, proofs and synthesis, each by
`make pnr UNITS=...`, and `tlr_rx` waited for the detailed routing of
`tlr_rbuf` to finish, because the two together need more memory than the
machine has (see `doc/layout.rst`). The layouts were made for Release 1.4,
whose RTL this state keeps unchanged. `tlr_lrsm` and `tlr_init` changed in that
release, and the five other units gave the same figures as their layouts
before. No ECO or metal change was made.

The committed budget table was written by `make budget
BUDGET_OPTIONS='--keep --renew tlr_lrsm,output,phy_retrain_req'`, which keeps
the points of the table before it and derives only the rows of new or renewed
ports (see `doc/layout.rst`). It ran on the RTL of this state before the
change of design review row C7, which touches no port of `tlr_lrsm`. It kept 98 of the 100 nets and changed
two rows: the gated `phy_retrain_req` of `tlr_lrsm` now has the 562.5 ps of a
top port instead of 1,290.2 ps, and the new `retrain_req` output, which feeds
`tlr_init` and `tlr_csr`, has the 1,290.2 ps that their unchanged input rows
give. Every segment of that synthesis has at least 67.7 ps over its
synthesized delay, more than the 50 ps margin.

The flat `tlr_top`, taken to global routing by `make pnr-top` on the RTL of
this state (72,059 cells and the four macros, 26 minutes and 2.2 GB with two
threads), has +47.8 ps setup and +27.5 ps hold at WC and +413.2 ps and
+15.1 ps at BC, timed from its global routes, not from a routed layout. Its
worst setup path runs from `s_apb_paddr` through the read decode of `tlr_csr`
to `s_apb_prdata`, between two pins of the block. The worst setup path between
units has +118.6 ps at WC and starts at the `rst_n` input, and the worst one
that a register launches has +288.3 ps (from `wr_ptr` of `tlr_rbuf`). The
crossings on these paths take at most 10.9 ps, but 1,071 crossings on 502 of
the 1,219 nets between units take more than 60 ps (see Known issues).

## Known issues

Each line is a missed target, a test that fails, a weakness found or a check
not done.

- Property P7 (deadlock freedom: once the channel is quiet, the oldest owed
  flit is delivered within 80 cycles, or 100 with the P7 tasks'
  `RETRY_TIMEOUT` of 8, `INIT_TIMEOUT` of 28 and hold-off of 16, or an end is
  fatal) is not proven. Of its two-part proof, the invariants of both ends
  and both directions hold for a failing period of any length (`mark_control`,
  k-induction at depth 4). From any state that meets them, two response stages
  (`response_stage1` and `response_stage2`, 48 cycles at depth 50, at most 4
  PHY stall cycles and a retrain answer in the request's first or second
  cycle) show that within 48 cycles an end is fatal, B delivers, nothing is
  owed, a retry machine's count rises, an end enters retrain, a PHY stalls or
  the link state changes. Chained, the stages bound a wait at 36n + 22 stages,
  where n is two more than the number of times the retries close on an
  in-order flit other than the awaited delivery, and no proof bounds that
  number. With no such success the chain gives 4,512 cycles, not the 100 of
  P7. Two attempts to bound the retry openings on a quiet channel did not
  close it. A check that no retry opens after 32 quiet cycles fails on an init
  timeout after a late retrain of the peer, and one of openings on a receive
  verdict fails at 32 cycles from the start (a flit cut by a retrain) and at
  32 cycles after both ends are last active (a flit lost before the quiet
  period and found late). At 56 cycles after both ends are last active it
  passed every step up to 56 and was stopped undecided in step 57 after
  2,308 s. Even a pass leaves the chain unbounded, because periods with both
  ends active can follow one another, and a success clears the retrain count.
  A retry machine that reopens on every in-order idle flit, a deliberate test
  bug on a copy, passes `mark_control` and both stages, and only the undecided
  56-cycle check fails on it. The quiet-age checks ran before the retry
  machine learned to count a success outside the active state and to leave an
  activation that meets a pending retrain uncounted (design review rows C7 and
  C8), and were not run again. The specification now says that its
  response bound is checked in simulation only. The single response check of depth 110
  failed at step 101 in five runs, and its last start state was not
  classified (see `doc/formal.rst`).
  `deep_p7`, from reset with faults of every kind, reached step 75 of 212 in
  its 4,200 s, so `make formal-deep` fails as a whole. Interpolation and
  `abc pdr` ended undecided. `deep_p7_burst` passes at depth 184 for one fault
  pattern. No full proof reaches a sequence wrap, which needs about 111 cycles
  for the first and 175 for two. Wraps, and a retry across a wrap, are shown
  only by the reach tasks `mark_reach`, `deep_wrap` and `deep_retry`.
- The reference model lets a retry request trail the expected number by the
  deliveries since the previous flit started, plus one, because a PHY stall
  can hold a request that was stamped at its boundary. It also fails a request
  whose number is not 1 to `WINDOW` + 1 after the last acknowledge its end
  sent. Two deliberate test bugs, each applied to a copy, stamp the request
  from a stale number: the model catches the one stamped from the number at
  activation in all 14 runs tried (before the acknowledge check joined), and
  the one stamped from the number of two flit boundaries earlier in all 14,
  11 of them only through the acknowledge check. A request stamped one flit
  boundary early cannot be told from one held by a PHY stall, and no test bug
  was run for it. The upper bound of `WINDOW` + 1 is reasoned from the window
  rule, not given by the specification.
- The simulation twin of P7, `a_p7_response`, checks a loose bound. At the
  suite's settings the formula of the specification gives 21,000 to 25,000
  cycles, most of it four `INIT_TIMEOUT` periods, so a recovery that is slow
  but ends within it is not flagged. The longest wait seen in `make test` was
  2.8% of its bound. Under continuous random errors every fault restarts the
  count, so in `err_random` and the soak it checks only the quiet stretches.
- The quiet-channel twin `a_quiet_no_retry` checks that no retry opens more
  than the two channel delays, the stall cycles and 64 cycles after the later
  of the last fault and the last cycle in which an end was out of the active
  state. Counted from the last fault alone, the property does not hold:
  a retrain that starts inside the quiet period sends the active peer back to
  init, the peer cuts the flit it is sending, and the first end opens a retry
  on the cut flit, 280 cycles into a stretch against a settle time of 128 in
  `quiet_soak` 7008 and up to 744 cycles in the probe behind
  `tests_quiet.list`. Every step follows the specification, and no stretch
  had openings that kept recurring, but the proofs do not bound these
  openings (see the P7 item).
- A `RETRY_TIMEOUT` shorter than the round trip of a request and its replay
  can turn one lost flit on a quiet channel into two retrains and a fatal
  error, as the escalation rules require. `quiet_soak` saw it with 1, 2 and 4
  at every channel delay tried, with 8 at one-way delays of 76 cycles and
  more, and with 16 at drawn delays up to 200. The specification allows any
  value but 0 and now advises at least the round trip.
- The 60 ps wire allowance of the port budgets does not hold for 502 of the
  1,219 nets between units in the flat `tlr_top` taken to global routing.
  1,071 crossings take more than 60 ps, the longest 436.2 ps. 946 of them are
  the write data from `tlr_tx` into `tlr_rbuf`, whose fan-out to the SRAM and
  the check-bit encoders the flow buffers on the top-level net, and the rest
  are control nets with many loads (up to 118.8 ps from `tlr_rbuf`). Every
  path through them has at least +295.1 ps of setup slack in the flat top of
  this state, so no path fails, but the composition of the unit budgets does
  not cover these nets. A budget that counts the fan-out buffers of a net has
  not been tried.
- Paths from and to the block's own pins are signed off by no unit layout. A
  unit port that connects to a port of the top gets the whole 1,312.5 ps that
  the top's 30% leaves inside the block, so the wire from the pin to the unit
  has no allowance, and the crossing report of `make pnr-top` does not measure
  it. These paths are timed only in the flat `tlr_top` from its global routes.
  In the `make pnr-top` run of this state they are the tightest of the block:
  the worst setup path, +47.8 ps at WC, runs from `s_apb_paddr` to
  `s_apb_prdata` through `tlr_csr`, and the worst hold path at WC, +27.5 ps,
  from `s_phy_rx_data` into `tlr_rx`. A wire allowance for these nets in the
  port budgets was not tried, because it narrows the budgets of all seven
  units at once.
- The pair checkers may not count a beat that a test rewrites on its way to an
  end as a fault. The testbench counts such beats with a blocking increment in
  a clocked block, at the same clock edge at which the checker copies the
  count, so whether the checker sees the change depends on the order in which
  the simulator runs the two blocks. A directed test that drove end A's
  receiver without the receive filter's flag stopped on `a_quiet_no_retry`
  (B to A, a retry opened 120 cycles into a quiet stretch that should have
  ended at the rewritten beat, seed 1 at a 9-cycle channel). The tests that
  drive a receiver set that flag, which ends the quiet stretch. The cause was
  not confirmed by a probe, and the count was not changed.
- The flat `tlr_top` is timed only from its global routes. Its detailed routing
  needs more than the 20 GB a layout may take (an earlier run, synthesized flat,
  held 24 GB at 70% of its first pass), so the wires between units are measured
  from global routes, not from a routed layout.
- Property P6 (delivery within 48 cycles once the channel stops failing) is
  proved only for a failing period of at most 12 cycles after the link comes
  up, with one packer offering, bounded at 85 cycles.
- Property P1 is proved without a depth bound in each direction
  (`mark_prove` and `mark_prove_ba`) only with the constant CRC, pass-through
  SEC-DED and 16-word SRAM models, no channel delay and no link reset or
  injection. The proofs need the bitwuzla solver. P2 and P5 are bounded proofs because induction did not
  converge.
- Every proof harness sets `HOLDOFF_RESET` to 0, so no proof of `make formal`
  but `mark_control` and `response_reach` covers the init hold-off that a reset
  by `rst_n` starts. The P7 tasks and the two-part P7 proof set it to 16. Simulation covers the hold-off of 256 after `rst_n` in every test.
- No proof kills mutant M32 (a window check without modulo arithmetic, wrong
  only once the window spans the wrap). Its only effect is a false fatal error,
  and every pair harness stops checking once an end is fatal. `pair_bmc` at
  depth 36 passes on it. Its row names `err_retry_across_wrap`, which kills it
  through an assertion of `tlr_rrsm_sva`.
- `err_ack_wrap` needs a long channel: at 100 cycles (seed 404, run by hand)
  the window of end A reaches only 52 and the test fails its window check. Its
  list seed runs at 150 cycles.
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
- M32 compiles the whole testbench in `make mutants`, because the mutant
  removes variables of the model and so changes the header that every
  generated file includes.
- No test writes `INJ_ECC_DOUBLE` in its clear cycle, or meets pairs of event
  classes or fatal causes other than those of `cov_events_together` and
  `cov_fatal_causes_together` in one cycle. Assertions check these cases if
  they occur.
- No test reads `FIRST_ERR` holding class 3, an uncorrectable word. The replay
  that reads the word is counted, and so logged, first, and the one test that
  clears the log in the cycle of an uncorrectable word also has a corrected
  word in that beat, which takes the log. The bound checker of `tlr_csr`
  checks that the log captures and holds an event, but not the class or the
  number it takes, so these are checked only where a test reads the log.
- The hold-off after a reset by `rst_n` always lasts 256 cycles, enough for two
  channel delays of up to 240 cycles in total. On a longer link, write
  `INIT_HOLDOFF` and link reset an end once after resetting it alone by
  `rst_n`.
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
- `quiet_bmc` is the longest task of `make formal`. No other ABC solver,
  stronger register merging, single output, `smtbmc yices`, `btormc` or
  smaller stamp table was faster. The quiet harness's SRAM models are variants
  of the pair ones. The marked-flit model was not shown equivalent to its form
  before the two-end block moved into `tlr_fv_two_end`, and its proof and its
  two deliberate test bugs were run again instead.
- The message model takes 182 s in `make model` on an idle machine, but took
  320 s on a machine shared with three layouts, more than the script's default
  limit of 300 s. On a busy machine it needs `MODEL_TIME_LIMIT` above 300.
- The committed budget table keeps the points of a table derived before the
  retrain exit repair of `tlr_init`. `make budget` with `--keep`, on this
  state's RTL before the change of row C7, kept 98 of its 100 nets, changed
  only the two retrain request rows of `tlr_lrsm`, and found every segment of
  that synthesis at least 67.7 ps over its synthesized delay. It was not run
  again after that change, nor after the changes of rows C8 and C9, which
  touch no port.
- `phy_retrain_req` in the cycles of a reset is checked only by the reset
  check of the testbench, which runs in every test, and by no assertion of a
  bound checker.
- With `--keep`, `make budget` lists kept nets that sit on a top output's
  bound with +0.0 ps among its tightest nets. The list is for information, and
  the segment check still enforces every margin.
- The unit layouts of this state were made by `make pnr UNITS=...` runs into
  one build folder, and the first part of `tlr_rx` by the flow's `grt` target
  with the same variables, so that `tlr_rx` and `tlr_rbuf` would not route at
  the same time. `make pnr` was not run once over all seven. The table script
  read all seven from that folder and timed them against the committed tables.
- The FIFO order proofs use 8-bit words, and the order of the replay FIFO's
  words has no assertion of its own in simulation. P1 at the far end checks it.

## Release

This state is Release 1.5. Its RTL is that of Release 1.4. It adds the test
`csr_first_escalation`, which reads the first-error log after a retrain and
after a fatal error that are each the first event logged. A mutant that
inverts the retrain branch of the log's class select, so that a first retrain
is logged as a fatal error and a first fatal error as a retrain, passed every
test of Release 1.4. It is now row M33 of the mutant table, killed by that
test. The test plan says which classes
of the log the tests read, and its cover table gives the hits of this state,
written by `scripts/cover_hits.py` from the coverage files of each test.
Because the RTL is unchanged, the unit layouts, the flat top and the budget
table of Release 1.4 stand for this state, and `make synth` and `make gls` were
run again on it. Every check below passed on the state named beside it, apart
from the listed known issues, and the tests, the models and the proofs know of
no data corruption or hang.

Release 1.4 changed the RTL of `tlr_lrsm` and `tlr_init`. The retry machine no
longer takes an activation in the cycle after an init timeout escalated to a
retrain as the init replay, so every retrain starts its tries at zero (design
review row C8), and the init exchange timer is compared by magnitude, so an
`INIT_TIMEOUT` written lower during an exchange applies at once (row C9).

| Check | Command | Result | State it ran on |
| --- | --- | --- | --- |
| Lint, elaboration, top-level and unit tests, coverage, proofs of CI, mutants | `.ci/run` (`make lint`, `make elab`, `make test coverage`, `make formal`, `make mutants`) | passed in 776 s | this state |
| Unit layouts of all seven units, every net routed, no DRC violation, no negative slack at WC and BC, all timed against one budget table | `make pnr` (by units into one build folder) and `scripts/pnr_table.py` | 7 of 7 meet every target | RTL of Release 1.4, which is this state's, committed budget table |
| Port budgets, keeping the committed points | `make budget BUDGET_OPTIONS='--keep --renew tlr_lrsm,output,phy_retrain_req'` | 2 rows changed, every segment at least 67.7 ps over its synthesized delay | RTL of Release 1.3 before the change of row C7, whose ports are this state's |
| Synthesis of the full-size design | `make synth` | 64,974 cells, +279.7 ps | RTL of this state |
| Netlist from unknown state and two tests at gate level | `make gls` | pass | netlist of `make synth` of this state, testbench of this state |
| Murphi models | `make model` | pass | models of this state, unchanged since Release 1.0 |
| Flat top from global routes | `make pnr-top` | met at WC and BC (+47.8 ps and +413.2 ps setup), 502 nets over the wire allowance | RTL of Release 1.4, which is this state's |
| Deep proofs | `make formal-deep` | 6 of 7 tasks pass, `deep_p7` stopped at step 75 | RTL of Release 1.1, which differs from this state's in `tlr_lrsm` and `tlr_init`, and the deep harness of this state |

The known issues above remain. Deadlock freedom (P7) is not proven, the flat
top is neither routed nor within the wire allowance on every net between
units, the paths from and to the block's pins are timed only in the flat top,
and the other items are listed with their reasons.
