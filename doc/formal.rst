Formal proofs
=============

SymbiYosys proves the retry properties of Turangi-LLR on the reduced build
(``SEQ_W = 4``, ``WINDOW = 4``). Four harnesses in ``dv/formal`` drive the RTL
as it is. The receive harness holds ``tlr_rx`` alone, the buffer harness holds
``tlr_rbuf`` alone, the end harness holds one ``tlr_top`` whose peer sends
flits with any header, good or corrupted, and the pair harness holds two
``tlr_top`` instances back to back through a channel that can drop or corrupt
any flit in either direction.

Every property is also written as concurrent SVA and runs in every simulation
of ``make test``. ``dv/checkers/tlr_props_sva.sv`` is bound to ``tlr_top`` and
``dv/checkers/tlr_pair_props_sva.sv`` is bound to the testbench, where both ends
are visible.

Running the proofs
------------------

You run every task with ``make formal``, which calls ``scripts/formal.sh``. The
script runs the tasks in parallel, as many at a time as ``nproc`` reports (set
``FORMAL_JOBS`` to change this), prints a line as each task starts and ends, and
then prints the proof table. It exits non-zero when any task fails, times out,
ends undecided or cannot run. Each ``.sby`` file holds the depth and the time
limit (900 s) of its tasks. Results go to ``build/formal``, one folder per
task, with the counterexample trace of a failing task in its ``engine_0``
folder.

A reach task asserts the negation of a witness and passes only when the solver
finds a trace that breaks it. It shows that the bounded task beside it reaches
the situation it is meant to check.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Harness
     - Kind
     - SVA twin
   * - P1. The far end delivers the near end's accepted flits exactly once and
       in order, unless an end is fatal.
     - pair
     - bounded, depth 36
     - ``a_p1_order``
   * - P2. Nothing leaves on ``m_rx`` before its CRC and sequence checks pass.
     - receive
     - bounded, depth 24
     - ``a_p2_header``, ``a_p2_beat_order``, ``a_p2_crc``
   * - P3. A buffer entry is freed only by an acknowledge that covers it.
     - buffer, and pair
     - induction, and bounded at depth 36
     - ``a_p3_ack_covers``
   * - P4. At most ``WINDOW`` sequence numbers are outstanding.
     - end
     - induction
     - ``a_p4_window``
   * - P5. A wanted retry request leaves within 5 cycles, also with the window
       full and ``s_tx`` stalled.
     - end
     - bounded, depth 40
     - ``a_p5_retry_bound``
   * - P6. Once the channel is quiet, every accepted flit is delivered within
       48 cycles.
     - pair
     - not proven
     - ``a_p6_delivery``

P1 checks a tag that each accepted flit carries in byte 4, so a lost,
duplicated or reordered flit shows as a wrong tag or sequence number at the far
``m_rx``. The pair harness also checks the end-to-end form of P3: the oldest
unacknowledged number at one end is never past the number of flits delivered at
the other.

P2 checks the type, the sequence number and the beat order of every flit on
``m_rx``, and its CRC against a bit-serial CRC-32 written in the harness, not
against the RTL mask table.

P5 counts the cycles from the retry machine's request (``lrsm_req``) to the
first beat of the retry request on ``m_phy_tx``. PHY stall cycles are not
counted. A request that the retry machine withdraws before it is chosen, on
success or when the init replay takes its place at activation, stops the count.
The bound is tight, because a bound of 4 fails.

Environment and abstractions
----------------------------

These are the assumptions and abstractions under which the proofs hold.

- Payloads are zero apart from a header and a tag. The receive and end
  harnesses build each received flit from a free header with its correct CRC,
  and invert CRC bits to corrupt it. The receiver's CRC logic is not
  abstracted.
- The reference CRC is computed at elaboration, one constant per variable bit,
  from the bit-serial definition. It was checked against zlib's ``crc32`` on
  sample flits.
- The buffer and end harnesses use an open SRAM model that returns any word on
  a read. The pair harness keeps the 16 words that a window of four flits uses
  and the low 40 data bits and 8 check bits of each word. It asserts that every
  other written bit is zero and that no access falls outside the 16 words.
- Data registers without a reset start at zero: the receive data registers in
  the receive and end harnesses, and every register in the pair harness. An
  unwritten zero beat is not a valid flit, so a leak of one still fails the
  checks. Random initial values are covered by the simulations.
- The APB port is idle in the end harness. In the pair harness it programs
  ``RETRY_TIMEOUT`` to 16 and ``INIT_TIMEOUT`` to 48 after reset and is then
  idle, so there is no link reset or injection.
- The pair is reset once at the start. The link stays up, ``phy_retrain_done``
  comes only while the end requests a retrain, the PHY can stall either end in
  any cycle, and the channel has no delay.

Results
-------

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Depth
     - Result
     - 8 cores, 3 jobs (s)
     - 2 cores, 2 jobs (s)
   * - ``rbuf_prove``
     - induction
     - unbounded
     - PASS
     - 9
     - 4
   * - ``end_window``
     - induction
     - unbounded
     - PASS
     - 285
     - 56
   * - ``end_retry``
     - bounded
     - 40
     - PASS
     - 189
     - 97
   * - ``end_reach``
     - reach
     - 40
     - REACHED
     - 96
     - 45
   * - ``rx_bmc``
     - bounded
     - 24
     - PASS
     - 103
     - 61
   * - ``rx_reach``
     - reach
     - 24
     - REACHED
     - 12
     - 8
   * - ``pair_bmc``
     - bounded
     - 36
     - PASS
     - 217
     - 135
   * - ``pair_reach``
     - reach
     - 36
     - REACHED
     - 188
     - 105
   * - ``pair_recovery``
     - reach
     - 36
     - REACHED
     - 152
     - 85

The whole of ``make formal`` took 437 s with three jobs on the eight-core
project machine and 330 s under ``taskset -c 0,1``, which gives two jobs. The
machine was shared with other work during both runs, so the times are longer
than on an idle machine and vary from run to run. Three jobs rather than
``nproc`` were used on the eight-core machine because it was shared.

Checking the SVA twins
----------------------

Each twin was shown to fire by a deliberate test bug applied to a copy of the
repository, never to the product. For P1, P2, P4 and P5 the copy's file list
held only the two new checkers, so that an older assertion could not stop the
test first, and for P4 the copy's reference model did not stop the test at the
acceptance of a flit into a full window. Each run used one test of the suite
with its seed from the test lists.

.. list-table::
   :header-rows: 1

   * - Twin
     - Deliberate test bug
     - Test, seed
     - Fired at cycle
   * - ``a_p1_order``
     - ``tlr_rx`` also takes a flit one ahead of the expected number as in order
     - ``err_random``, 101
     - 2297
   * - ``a_p2_crc``
     - ``tlr_rx`` ignores the CRC verdict
     - ``err_random``, 101
     - 2295
   * - ``a_p3_ack_covers``
     - ``tlr_rbuf`` moves ``ack_ptr`` one past the acknowledged number
     - ``full_rate``, 11
     - 1001
   * - ``a_p4_window``
     - ``tlr_tx`` ignores ``window_full``
     - ``window``, 21
     - 1615
   * - ``a_p5_retry_bound``
     - ``tlr_tx`` puts a new flit ahead of a retry request
     - ``err_random``, 101
     - 2315
   * - ``a_p6_delivery``
     - ``tlr_lrsm`` never reissues a request on timeout
     - ``err_corrupt_request``, 121
     - 4595

The P5 run was made with a bound of 12 cycles, before the bound was tightened
to 5, and fired at 13. ``err_request_window_held`` keeps end A's window full
with its packer waiting for its whole run, so ``a_p5_retry_bound`` also watches
requests and timeout reissues made in that state in simulation.

What is not proven
------------------

P6 is not proven. The two ends need about 30 cycles to finish the init exchange
and deliver a first flit, so a trace that holds a quiet period of 48 cycles
after a delivered flit is longer than the depth that the pair harness reaches
within the time limit. The bound of 48 cycles was never reached by a run, so
it is the harness's value and not a measured one. In simulation the twin
``a_p6_delivery`` checks a looser bound that allows for the channel delay.

P1 holds for every trace of 36 cycles from reset, which covers the init
exchange and the first flits in each direction, with faults at any point. The
reach tasks find a flit delivered at each end at step 33 and a delivery after a
retry that succeeded at step 32. A run to 48 cycles had reached only step 39
after seven minutes, so the depth stays at 36.

Induction with ``abc pdr`` did not converge for the pair in a run of about 20
minutes, nor for P2 and P5 in runs of about 10 minutes, which is why those
properties are bounded.
