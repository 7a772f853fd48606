Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan against the
requirements added four cases, and the Murphi models of the retry protocol and
the replay pipeline added their own. Each fault is listed below with its fix and
the test or run that covers it. Every test named here runs in ``make test``.

Severity follows the block's main job. A fault that can lose, duplicate,
reorder or corrupt a delivered flit, or hang the link, is high.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 40 6 30 19

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Both ends become active on the peer's first phase 1 init flit while more
       phase 1 flits are still in the channel. The next one sends an end back to
       init, or is fatal when fresh, and the ends bounce until the init timeout
       escalates to fatal.
     - high
     - An active end ignores phase 1 init flits. Only a phase 0 init flit sends
       it back to init. An end in phase 0 ignores non-init flits.
     - ``bring_up`` (assertion ``a_active_ignores_phase1``),
       ``case_phase1_after_activate``, the message model
   * - R2
     - On a quiet link a corrupted idle starts a retry for ``E``, the sender has
       nothing to replay, and the retry escalates to fatal.
     - high
     - A retry also ends when a good idle flit carries the expected number.
     - ``err_idle_quiet``, ``case_idle_retry_quiet``
   * - R3
     - A corrupted idle starts a retry for ``E``, flit ``E`` arrives and is
       delivered before the request leaves, and the request then acknowledges
       ``E`` while asking for it, which the peer finds outside its window.
     - high
     - The request's sequence field and its acknowledge are stamped in the same
       cycle. A request not yet chosen is withdrawn when its retry ends. The
       remote machine applies the request's own acknowledge before its window
       check.
     - ``err_idle_then_flit``, ``case_request_after_delivery``. The stamping
       and the order of acknowledge and window check are not visible at the
       ports while the withdrawal works, so they are covered by the transmit
       assertion ``a_retry_req_seq`` and the remote retry checker.
   * - R4
     - A spurious request rewinds the sender, acknowledges overtake the replay,
       and prefetched beats of freed entries are dropped, shifting every later
       replayed flit by two beats under a correct CRC.
     - high
     - An acknowledge never alters a replay in progress. Freed entries are not
       rewritten during a replay, and the far end discards the duplicates.
     - ``err_spurious_request`` at a 38-cycle channel (seed 134),
       ``case_ack_during_replay``, the replay buffer bench
   * - R5
     - Choosing the next source before the packer's first beat is visible
       either halves the fill or lets a packer that pauses mid-flit block retry
       traffic.
     - high
     - ``s_tx`` has a start mark and the packer offers a flit's four beats back
       to back (asserted). A new flit is taken only if its marked first beat is
       valid when the choice is made, otherwise an idle flit is sent.
     - ``full_rate`` (fill and latency), assertion ``a_priority``
   * - R6
     - A reset between beats 1 and 2 of an ``s_tx`` flit makes the block frame
       every later flit across two packer flits, each with a good CRC.
     - high
     - After a reset, a link reset or a fatal error, ``tlr_tx`` discards beats
       until a marked first beat.
     - ``sof_discipline``
   * - R7
     - A start mark on the second beat of flit ``n+1`` advances the hold write
       slot onto flit ``n``, which is then delivered corrupted after its CRC
       passed.
     - high
     - The hold write slot advances only after a complete flit.
     - ``framing_cut`` (assertion ``a_hold_no_overwrite``)
   * - R8
     - After one end is reset alone, the peer is fatal and silent, and the reset
       end's init timeout then escalates to fatal too, so the ends take turns in
       fatal.
     - high
     - A fresh end has no init timeout. The link comes back once each fatal end
       has been link reset, in either order.
     - ``rst_one_end_a``, ``rst_one_end_b``, ``case_reset_one_end``
   * - R9
     - When both directions fail at once the good copy arrives 169 cycles after
       the bad one, over the 168-cycle target.
     - high
     - The next source is chosen while the fourth beat is in the head, and the
       retry machines' requests reach the arbiter in the cycle the verdict is
       registered.
     - ``err_both_directions`` (measures the recovery). One extra register on
       the request path still fits the target at the alignments the tests
       reach, so the top-level assertions ``a_request_same_cycle`` and
       ``a_ack_same_cycle`` check the same-cycle choice directly.

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 6 30 19

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A rewind decoded while new flit ``E`` has only its first beat written
       lets replay reads run in PHY stall cycles and fetch beats 1 to 3 of flit
       ``E-64``, which then go out under a fresh CRC.
     - high
     - A rewind is applied only at a transmit flit boundary, when the new
       flit's four beats are written. An assertion checks that no read is issued
       for a flit whose beats are not all written.
     - ``err_request_meets_new``, ``case_replay_read_before_write``, the
       replay buffer assertion on unwritten reads, the pipeline model
   * - S2
     - The link drops in the middle of an ``s_tx`` flit. Its last beats are
       never written, a later replay sends stale beats, and the packer's
       unmarked beat blocks ``s_tx``.
     - high
     - When the link leaves active during a new flit, ``tlr_tx`` accepts its
       remaining beats and writes them to the buffer without sending them.
     - ``err_drop_mid_flit``, ``case_link_drop_mid_flit``
   * - S3
     - A retry escalates to a retrain, and the first replayed copy after the
       init exchange is corrupted too. No retry acknowledge comes and no timer
       runs, so the link hangs.
     - high
     - On becoming active with a retry open, the local retry machine starts its
       timer and treats the retry acknowledge as already seen.
     - ``err_retrain_bad_replay``, ``case_replay_error_after_retrain``. The
       timer start is not visible at the ports, because any later flit also
       causes a request at once, so assertion ``a_activate_timer`` covers it.
   * - S4
     - The link drops during the first bring-up after one end became active but
       before its phase 1 flit arrived. The other end, still fresh, restarts
       with fresh phase 0 flits and the active end declares a false fatal.
     - high
     - The suggested fix (fatal only if a good non-init flit has come from the
       peer) was shown by the message model to hang after a drop at both ends
       and to deliver a flit twice when the peer is reset after delivering it.
       A fresh init flit at a non-fresh end is fatal if the end has received a
       good non-init flit from the peer or has sent a protocol flit since its
       own reset. Otherwise the end returns to init, keeps its buffer and sets
       its fresh flag again.
     - ``case_link_drop_first_bringup_a`` to ``_c``, ``err_drop_in_bring_up``,
       the message model

Model findings
--------------

The models in ``model/`` found the faults below beyond those already listed.
``doc/models.rst`` gives each counterexample.

.. list-table::
   :header-rows: 1
   :widths: 5 40 6 30 19

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - An acknowledge that arrives between a retry request and its rewind
       frees the rewind target. A rewind clamped to the acknowledge pointer
       would skip flits, and a later check would call the request outside the
       window.
     - high
     - The request is checked when it is decoded, and the replay starts at the
       target. Freed entries are intact because no new flit is written while a
       rewind is pending or a replay runs.
     - ``case_rewind_target_acknowledged``, the message model
   * - M2
     - An acknowledge taken in init passes the peer's stored expected number,
       and the check at activation declares a false init window error.
     - high
     - At activation a number that an acknowledge has passed starts the replay
       at the acknowledge pointer.
     - ``case_rewind_target_acknowledged``, the message model
   * - M3
     - A fatal end that is link reset while its peer's init flits of the old
       exchange are still in the channel completes the new exchange on a stale
       flit, and an old acknowledge frees a flit that was never delivered.
     - high
     - After a link reset the end ignores init flits for ``INIT_HOLDOFF``
       cycles (256 by default), which must cover the round trip, and keeps
       sending its own phase 0 flits. Software no longer waits.
     - ``rst_link_reset_after_fatal``, assertions
       ``a_holdoff_unheard``, ``a_holdoff_drops_init`` and
       ``a_holdoff_over``, the message model
   * - M4
     - A reset end whose first phase 0 flits are lost never sends phase 0, so
       its peer never sees the reset.
     - medium
     - None needed for data. The reset end declares fatal on the peer's
       acknowledge or expected number, and the link recovers after two link
       resets.
     - ``case_reset_skips_phase0``

Closure findings
----------------

The random soak, the coverage closure tests, the proofs, a probe of the
testbench's PHY model and directed cases worked through the retry and init
timers found faults in the RTL after the block was complete. None loses,
duplicates or reorders a flit. C3 hangs the link, and C7 and C8 can turn a
recovery into a fatal error. The response
stages of the P7 proof found no hang that a reset trace reaches (see the proofs
document).

.. list-table::
   :header-rows: 1
   :widths: 5 40 6 30 19

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - After an init exchange with flits outstanding, an end sends one or two
       idle flits while its rewind waits for the first replayed flit. The idle
       carries the next number to assign, so the peer takes it as a lost flit
       and every outstanding flit is replayed twice. With four tries used, the
       peer retrains instead.
     - medium
     - The init replay is sent behind a retry acknowledge of its first
       number, as a replay that answers a request is, and no flit starts in
       the activation cycle, whose rewind target is chosen one cycle later.
       The acknowledge covers the buffer's read latency, so no idle goes out
       ahead of the replay. An idle that names the replay's first flit would
       end the peer's retry early and clear its escalation count, so that fix
       was rejected.
     - ``soak`` seed 1005, ``cov_activate_tries_max``, assertions
       ``a_idle_no_replay``, ``a_activate_hold`` and ``a_init_ack``, and the
       idle checks of both Murphi models
   * - C2
     - A retry request outside the window was answered with a retry
       acknowledge, and the rewind read unwritten entries, in the cycles before
       fatal cause 2 stopped the end.
     - medium
     - The request is checked against the window in its verdict cycle, and
       only a request inside the window is acknowledged and rewound.
     - ``cov_fatal_clear_meets_event``
   * - C3
     - The PHY pulses ``phy_retrain_done`` in the first cycle of
       ``phy_retrain_req``, while the end is still active or in init. The end
       enters retrain in the next cycle, after the answer, and waits there for
       a pulse that never comes, with the request already low.
     - high
     - The end also leaves retrain once the request has fallen. The
       specification allows the answer in any cycle of the request, including
       its first.
     - ``deep_p7_answer`` (``make formal``), which fails at step 95 on the RTL
       before the fix, ``err_retrain_first_cycle``, which fails there on the
       assertion ``a_retrain_leave`` (and without it on the reference model), and
       ``mark_control``, whose induction fails at ``i_retrain_stale``
   * - C4
     - The replay FIFO let a pop make room for a push into a full FIFO, which
       put ``replay_pop`` on the write enable of every entry. ``tlr_rbuf``
       then missed WC setup by 73.9 ps in its unit layout.
     - low
     - A full FIFO refuses a push. The read credit of the replay buffer keeps
       the FIFO from being pushed while full.
     - assertion ``a_no_overflow`` of ``tlr_fifo_sva`` in every test,
       ``make pnr``
   * - C5
     - ``tlr_fifo`` advanced its indices by a plain increment, which wraps at
       the depth only when the depth is a power of two. At a depth of 3 the
       fourth push would write past the last entry, and the pop would read
       it. The replay FIFO has a depth of 4, so the block was not affected.
     - low
     - The indices wrap at ``DEPTH`` for any depth, and the FIFO checker
       asserts that they stay below it.
     - ``fifo_depth1``, ``fifo_depth3``, ``fifo_depth4`` and ``fifo_depth5``
       (``make formal``), and assertion ``a_index_range`` of ``tlr_fifo_sva``
       in every test. ``fifo_depth3`` fails with the plain increment.
   * - C6
     - An end is reset by ``rst_n`` while its ``phy_retrain_req`` waits for
       the PHY. The request came straight from its flop, so it stayed high in
       the first cycle of the reset, although the specification holds it low
       while ``rst_n`` is low. A PHY could answer that cycle.
     - low
     - ``tlr_lrsm`` gates the port with ``rst_n``, like the other outputs of
       the reset rule, and gives ``tlr_init`` and ``tlr_csr`` the flop itself
       on a port of its own (``retrain_req``). Both units are in reset in the
       same cycle. Gated on their net as well, the request missed WC setup by
       48.1 ps in the unit layout, because the net's budget point is only
       about 22 ps after ``rst_n`` arrives. Only the port budgets of the two
       outputs changed.
     - ``rst_during_retrain`` (seed 310), which fails in the first reset cycle
       of end A before the repair, and ``make pnr UNITS=tlr_lrsm``
   * - C7
     - A retry's fourth try times out and the end escalates to a retrain. The
       awaited flit ``E`` had already arrived whole, and its delivery verdict
       lands in the first cycle of the retrain. The retry machine counted a
       success only in the active state, so ``E`` was delivered but the retry
       stayed open with its retrain counted. At a ``RETRY_TIMEOUT`` of one
       cycle the tries after the next exchange time out again and the end
       declares fatal (cause 1) after a recovery that the specification ends
       at the delivery.
     - medium
     - ``tlr_lrsm`` counts a success in any state but after a fatal
       declaration. The retry machine checker expects the same and allows
       the retry to close outside the active state only on a success.
     - ``quiet_soak`` seed 6002 with ``+QUIET_RECOVER``, whose reference model
       finds no cause for end A's fatal error in cycle 15,211 before the
       repair
   * - C8
     - A retry is open and the end is sent back to init. The peer's phase 1
       flit completes the non-fresh exchange in the cycle after its init
       timeout expired, because the timeout is reported a cycle late. The
       retry machine escalates to a retrain, and the link is active for one
       cycle before it leaves. The retry machine took that activation as the
       init replay, so the retrain started its tries at one, and only two
       retry requests followed the next init replay before the next retrain.
     - medium
     - ``tlr_lrsm`` leaves an activation uncounted while its retrain request
       is set, because the link leaves in the next cycle and sends no replay.
       Assertions ``a_activate_seen`` and ``a_activate_timer`` exclude that
       cycle as well.
     - ``err_init_timeout_tries`` (seed 161), which finds two requests where
       three are due at the race offset before the repair, and assertion
       ``a_timer_sent`` of ``tlr_lrsm_sva``
   * - C9
     - Software lowers ``INIT_TIMEOUT`` during a non-fresh exchange that has
       already run longer than the new value. ``tlr_init`` compared its
       up-counting timer for equality with the register, so the exchange
       timed out only after the 20-bit counter wrapped, about 2\ :sup:`20`
       cycles later.
     - low
     - The timer is compared by magnitude, so a write applies at once. The
       retry timer and the hold-off load their register when they start and
       had no such case.
     - ``err_init_timeout_write`` (seed 162), which finds no retrain request
       within 4,196 cycles of the exchange's start before the repair
