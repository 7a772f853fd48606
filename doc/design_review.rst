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
     - ``bring_up`` and every other test's bring-up, the init checker, the
       message model
   * - R2
     - On a quiet link a corrupted idle starts a retry for ``E``, the sender has
       nothing to replay, and the retry escalates to fatal.
     - high
     - A retry also ends when a good idle flit carries the expected number.
     - ``err_idle_quiet``
   * - R3
     - A corrupted idle starts a retry for ``E``, flit ``E`` arrives and is
       delivered before the request leaves, and the request then acknowledges
       ``E`` while asking for it, which the peer finds outside its window.
     - high
     - The request's sequence field and its acknowledge are stamped in the same
       cycle. A request not yet chosen is withdrawn when its retry ends. The
       remote machine applies the request's own acknowledge before its window
       check.
     - ``err_idle_then_flit``
   * - R4
     - A spurious request rewinds the sender, acknowledges overtake the replay,
       and prefetched beats of freed entries are dropped, shifting every later
       replayed flit by two beats under a correct CRC.
     - high
     - An acknowledge never alters a replay in progress. Freed entries are not
       rewritten during a replay, and the far end discards the duplicates.
     - ``err_spurious_request``, the replay buffer bench
   * - R5
     - Choosing the next source before the packer's first beat is visible
       either halves the fill or lets a packer that pauses mid-flit block retry
       traffic.
     - high
     - ``s_tx`` has a start mark and the packer offers a flit's four beats back
       to back (asserted). A new flit is taken only if its marked first beat is
       valid when the choice is made, otherwise an idle flit is sent.
     - ``full_rate`` (fill and latency), the transmit checker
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
     - ``framing_cut``
   * - R8
     - After one end is reset alone, the peer is fatal and silent, and the reset
       end's init timeout then escalates to fatal too, so the ends take turns in
       fatal.
     - high
     - A fresh end has no init timeout. The link comes back once each fatal end
       has been link reset, in either order.
     - ``rst_one_end_a``, ``rst_one_end_b``
   * - R9
     - When both directions fail at once the good copy arrives 169 cycles after
       the bad one, over the 168-cycle target.
     - high
     - The next source is chosen while the fourth beat is in the head, and the
       retry machines' requests reach the arbiter in the cycle the verdict is
       registered.
     - ``err_both_directions`` (measures the recovery)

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
     - ``err_request_meets_new``, the replay buffer checker, the pipeline model
   * - S2
     - The link drops in the middle of an ``s_tx`` flit. Its last beats are
       never written, a later replay sends stale beats, and the packer's
       unmarked beat blocks ``s_tx``.
     - high
     - When the link leaves active during a new flit, ``tlr_tx`` accepts its
       remaining beats and writes them to the buffer without sending them.
     - ``err_drop_mid_flit``
   * - S3
     - A retry escalates to a retrain, and the first replayed copy after the
       init exchange is corrupted too. No retry acknowledge comes and no timer
       runs, so the link hangs.
     - high
     - On becoming active with a retry open, the local retry machine starts its
       timer and treats the retry acknowledge as already seen.
     - ``err_retrain_bad_replay``
   * - S4
     - The link drops during the first bring-up after one end became active but
       before its phase 1 flit arrived. The other end, still fresh, restarts
       with fresh phase 0 flits and the active end declares a false fatal.
     - high
     - A fresh phase 0 init flit is fatal only if a good non-init flit has come
       from the peer. Otherwise the end returns to init, keeps its buffer and
       sets its fresh flag again.
     - ``err_drop_in_bring_up``
