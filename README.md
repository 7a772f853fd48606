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
| `make test` | Register header check, replay buffer unit testbench, then every top-level test on fixed seeds |
| `make model` | The Murphi models with rumur (outside CI) |
| `make synth` | ASAP7 synthesis by the stock flow and slow-corner timing before placement (outside CI; needs `FLOW_HOME`) |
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
| Protocol flits in offered PHY slots, error-free | at least 99% | 100.00% | `make test` (`full_rate`) |
| Protocol flits in offered PHY slots, one flit error in 1,000 each way | at least 93% | 98.0% to 99.6% per direction | `make test` (`err_random`) |
| Bad copy's last beat to the good copy's last `m_rx` beat, single errors, 64-cycle channel | at most 168 cycles | 159 cycles worst | `make test` (`err_random`) |
| The same with both directions failing at once | at most 168 cycles | 160 cycles worst | `make test` (`err_both_directions`) |
| Cells after synthesis, ASAP7 | none set | 64,412 | `make synth` |
| Worst setup slack at the slow corner before placement, 1,875 ps clock | not negative | +289 ps (worst path: APB address to read data, port to port) | `make synth` |
| Control outputs known after reset, netlist started from unknown state in Icarus | every cycle | 801 of 801 cycles | `make gls` |
| `err_random` (seed 101, one flit error in 1,000 each way) on the synthesized netlist | pass | pass, 18,349 cycles, 6 damaged flits recovered | `make gls` |
| Message model, pipeline model | pass | pass (3.9 million, 1.6 million and 0.22 million states) | `make model` |

The synthesis figures are for the netlist before placement, with ideal clocks
and no wire load, timed on data pins with the reset input excluded (its net has
no buffer tree before placement). `make pnr` is not built yet.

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
- No test in `make test` fails at this commit, so `dv/tests/known_issues.list`
  is empty.
