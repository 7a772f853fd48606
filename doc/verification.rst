Verification plan
=================

Turangi-LLR is verified at the top level with two ``tlr_top`` instances (end A
and end B) connected back to back through two channel models. Each channel
delays beats by a set number of cycles (64 unless a test sets
``+CHANNEL_DELAY``) and can flip bits, corrupt bursts, drop flits, move start
marks and rewrite the type of a flit under a good CRC. It holds any number of
requests to damage given protocol flits, each for a set number of copies. A PHY model drives
``phy_link_up``, ``phy_retrain_done`` and ``m_phy_tx_ready``, and it can drop the
link and stall the transmit side. An agent per end sends random flits under
backpressure and takes delivered flits.

Expected behaviour comes from the specification, never from the RTL:

- ``tlr_ref_end`` is a transaction-level model of one link end. It watches the
  ports of its end, checks every flit that the end sends and delivers, checks
  every fatal error against the causes it has seen (see `Fatal causes`_), and
  measures the latencies.
- ``tlr_tb_scoreboard`` checks, per direction, that every accepted flit reaches
  the far ``m_rx`` exactly once, in order and intact, and measures the retry
  recovery.
- ``tlr_tb_crc`` checks the CRC of every flit on each ``m_phy_tx`` and ``m_rx``
  against zlib's ``crc32``, called over DPI-C.
- Bound checkers in ``dv/checkers`` hold the concurrent assertions and the
  cover points of each unit. ``tlr_pair_cover`` watches both ends at once.

The replay buffer also has a bench of its own (``dv/unit/rbuf``), run at the
released size and at ``SEQ_W = 4``, ``WINDOW = 4``.

PHY model
---------

The PHY model answers every retrain request with one ``phy_retrain_done``
pulse, a number of cycles after the cycle in which ``phy_retrain_req`` rises.
At an answer delay of 0 the pulse comes in that same cycle, through a
combinational path from the request in the model, and at 1 it comes in the
next cycle. The delay is the model's ``retrain_cycles``, 200 unless
``+RETRAIN_CYCLES`` or the test sets it, and every test except the soak uses
that one delay for every retrain. No test answers later than
``retrain_cycles``, so it is also the largest delay of a run.

While an answer is two or more cycles away, the model holds the peer's
``phy_link_up`` low and both channels discard the beats in flight, from the
cycle after the request rises to the cycle before the answer. At delays 0 and
1 the answer comes before the model's registered link status can change. The
peer's link then stays up, no beat is discarded, and the peer learns of the
retrain only from the ``phase`` 0 init flits of the end that retrained.

The model takes the ``rst_n`` of each end and ignores that end's
``phy_retrain_req`` while ``rst_n`` is low and in the cycle in which it rises.
Such a request starts no retrain, is not counted and gets no
``phy_retrain_done``, so the random value of the request's register before the
first reset gets no answer either. A reset of one end cancels its retrain in
progress without an answer, because the specification allows
``phy_retrain_done`` only while the request is high.

The soak draws the delay of each retrain on its own, as below, with
``retrain_cycles`` at 200. The weight on 0 and 1 is there because only these
delays keep the peer's link up, and only 0 takes the retraining end out of
retrain on a low request, the path on which the proofs found a hang.

.. list-table::
   :header-rows: 1

   * - Answer delay
     - Chance
     - Peer's ``phy_link_up`` and beats in flight
   * - 0
     - 1 in 4
     - up, kept
   * - 1
     - 1 in 4
     - up, kept
   * - 2 to ``retrain_cycles``, uniform
     - 1 in 2
     - low and discarded for one cycle less than the delay

Running the checks
------------------

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Command
     - What it runs
     - It fails when
   * - ``make test``
     - The register header check, the replay buffer bench and every test in
       ``dv/tests/*.list`` on its fixed seeds, on builds that count line and
       cover point coverage
     - a test fails that is not in ``dv/tests/known_issues.list``
   * - ``make coverage``
     - ``make test``, then the line, branch and cover point report of its run
     - ``make test`` fails, a passing test left no coverage file, line or
       branch coverage is below 90%, a cover point is not hit, or an exclusion
       has no reason
   * - ``make formal``
     - The SymbiYosys proofs at ``SEQ_W = 4``, ``WINDOW = 4``
     - a property fails or is undecided
   * - ``make model``
     - The Murphi models (outside CI)
     - a model check fails or runs past its time limit
   * - ``make mutants``
     - Every row of the mutant table on its own mutated copy, and the proof
       of every row listed as equivalent
     - a row is neither killed, nor proved equivalent in the same run, nor
       waived (see Mutants)

A test passes when it prints ``TEST PASSED``, no checker has reported an error
and the cycle watchdog has not expired. You can run one test with
``bash scripts/run_tests.sh NAME``, and ``dv/tests/known_issues.list`` names
the tests that are allowed to fail, each with its reason.

Targets
-------

The targets are the requirements' and hold at a 64-cycle channel with the agent
always offering. Cycles in which the PHY holds ``m_phy_tx_ready`` low with a beat
waiting are not counted.

.. list-table::
   :header-rows: 1
   :widths: 16 10 44 30

   * - Measure
     - Target
     - How it is measured
     - Tests that fail on it
   * - Transmit latency
     - at most 2 cycles
     - The reference model counts from the cycle a first beat is accepted on
       ``s_tx`` to the cycle that flit's first beat leaves on ``m_phy_tx``,
       error-free
     - ``full_rate``
   * - Receive latency
     - at most 3 cycles
     - The reference model counts from the last beat of a good flit on
       ``s_phy_rx`` to its first beat on ``m_rx``
     - ``full_rate``
   * - Retry recovery
     - at most 168 cycles
     - The scoreboard counts from the last beat of a damaged protocol flit's bad
       copy on the receiver's ``s_phy_rx`` (marked by the channel) to the last
       beat of its good copy on that end's ``m_rx``
     - ``err_both_directions``, ``err_random`` (single errors)
   * - Fill, error-free
     - at least 99%
     - Protocol flits delivered at the far ``m_rx`` for the first time, against
       the PHY flit slots offered over the same interval, per direction
     - ``full_rate``, the soak
   * - Fill, one flit error in 1,000 each way
     - at least 93%
     - As above, at ``+ERROR_PPM=1000`` on both channels
     - ``err_random``, the soak

The offered slots are the cycles in which the sender's PHY holds
``m_phy_tx_ready`` high, divided by four, over a window that opens and closes at
a first beat on the sender's ``m_phy_tx``. Only the copy that the far end
delivers fills a slot. Replayed copies discarded as duplicates, damaged copies,
retry requests, retry acknowledges, init flits and idle flits leave their slots
unfilled. The channel marks every beat of a copy sent inside the window, so a
flit still in flight when the window closes counts when it is delivered.
``full_rate``, ``err_random`` and ``soak_fill`` measure the fill this way, and
the 93% figure comes from ``soak_fill`` (100,000 flits each way).

Every test prints its measured figures as ``METRIC`` lines, and the runner
collects them into one table. The latencies in that table are the worst seen in
each test, so a test that drops the link or retrains shows values above the
targets, which apply to error-free traffic only.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 24 34 22 20

   * - Feature
     - Tests
     - Assertions
     - Cover points
   * - Init exchange, bring-up and activation replay
     - ``bring_up``, ``case_phase1_after_activate``,
       ``case_link_drop_first_bringup_a`` to ``_c``,
       ``err_init_no_extra_retry_drop``, ``_retrain`` and ``_full``,
       ``cov_request_in_activation``
     - ``tlr_init_sva`` (``a_activate_*``, ``a_phase_rise``)
     - ``c_src_init``, ``c_down_to_init``, ``c_init_to_active``,
       ``c_rewind_at_activate``, ``c_request_at_activate``
   * - Sequence numbers, header stamping and the CRC of every flit sent
     - every test
     - ``a_write_header``, ``a_retry_req_seq``, ``a_control_payload``
     - ``c_src_new``, ``c_src_idle``
   * - Two-cycle transmit path and the choice at each flit boundary
     - ``full_rate``, ``err_request_meets_new``
     - ``a_priority``, ``a_new_latency``, ``a_request_same_cycle``,
       ``a_ack_same_cycle``
     - ``c_src_*``
   * - ``s_tx`` framing: unmarked beats dropped, packer held
     - ``sof_discipline``
     - ``a_packer_hold``, ``a_packer_burst``
     - ``c_tx_stray_beat``
   * - Receive framing, CRC check and two-flit hold
     - ``framing_cut``, ``err_random``
     - ``a_hold_no_overwrite``, ``a_hold_one_delivery``, ``a_m_rx_*``
     - ``c_rx_cut_flit``, ``c_rx_stray_beat``, ``c_rx_bad_crc``
   * - Sequence check, duplicates and lost flits
     - ``err_random``, ``err_spurious_request``, ``err_dropped_last``
     - ``a_expected_step``, ``a_one_class``
     - ``c_rx_duplicate``, ``c_rx_lost``, ``c_rx_idle_match``
   * - Window of 64 and acknowledges
     - ``window``, ``one_way``, ``err_ack_wrap``, ``err_retry_across_wrap``
     - ``a_outstanding``, ``a_window_full``, ``a_ack_error``
     - ``c_window_full``, ``c_ack_wrap_full``, ``c_ack_in_replay``,
       ``c_request_across_wrap``
   * - Go-back-N replay and the retry acknowledge
     - ``err_random``, ``err_request_in_replay``, ``case_ack_during_replay``
     - ``tlr_rrsm_sva``, ``a_read_complete``, ``a_ack_keeps_replay``
     - ``c_src_retry_ack``, ``c_src_replay``, ``c_rewind_in_replay``
   * - Retry timeout, reissue, retrain after four tries and fatal after two
       retrains
     - ``err_repeated_requests``, ``err_retrain_fatal``,
       ``cov_activate_tries_max``
     - ``a_tries_limit``, ``a_retrains_limit``, ``a_retrain_cause``
     - ``c_timeout_reissue``, ``c_retrain_after_four_tries``,
       ``c_activate_tries_max``, ``c_lrsm_fatal``
   * - Link drop and retrain keeping the buffered flits
     - ``err_drop_in_replay``, ``err_retrain_in_replay``,
       ``cov_retrain_link_drop``, ``err_init_no_extra_retry_drop``,
       ``_retrain`` and ``_full``
     - ``a_link_down``, ``a_retrain_exit``, ``a_drain_first``
     - ``c_*_to_down``, ``c_retrain_to_init``, ``c_tx_cut_flit``,
       ``c_tx_drain_new``
   * - Retrain answered in the cycle in which the request rises
     - ``err_retrain_first_cycle``, the soak
     - ``a_retrain_from``, ``a_retrain_held``, ``a_retrain_release``
     - ``c_retrain_first_cycle``
   * - SEC-DED on the replay buffer
     - ``err_ecc_single``, ``err_ecc_double``, the replay buffer bench
     - ``a_read_stopped``, ``a_poison_last``, ``a_poison_sent``
     - ``c_ecc_corrected_replay``, ``c_ecc_uncorrectable_replay``,
       ``c_poison_sent``
   * - Registers, APB protocol and ``pslverr``
     - ``csr_reset_values``, ``csr_read_write``, ``csr_strobe``, ``csr_slverr``
     - ``tlr_csr_sva``
     - ``c_apb_after_rst_n``
   * - Counters, saturation, logs and interrupt
     - ``csr_counters``, ``csr_logs``, ``csr_irq``, ``csr_same_cycle``,
       ``csr_first_escalation``, ``cov_counter_saturation``,
       ``cov_fatal_clear_ack_range``, ``cov_events_together``,
       ``cov_fatal_causes_together``
     - ``count_step``, ``first_capture``, ``fatal_capture``,
       ``irq_status_mask``, ``a_fatal_lowest``
     - ``c_*_count_saturated``, ``c_first_clear_meets_event``,
       ``c_fatal_clear_meets_event``, ``c_events_together``,
       ``c_fatal_causes_together``, ``c_irq``
   * - CRC and ECC injection
     - ``csr_counters``, ``csr_ecc_double``, ``cov_inject_crc_replay``,
       ``cov_inject_write_at_clear``, ``cov_ecc_write_at_clear``
     - ``a_crc_injected``, ``a_inject``, ``inject_clear``,
       ``inject_write_wins``, ``ecc_write_wins``
     - ``c_crc_injected_new``, ``c_crc_injected_replay``,
       ``c_ecc_inject_single``, ``c_ecc_inject_double``,
       ``c_inject_write_at_clear``, ``c_ecc_write_at_clear``
   * - Reset of one end, link reset, and an access in the first cycle after
       each
     - ``rst_one_end_a``, ``rst_one_end_b``, ``rst_link_reset``,
       ``rst_first_cycle``, ``rst_link_reset_after_fatal``,
       ``rst_one_end_holdoff``, ``rst_during_retrain``,
       ``case_link_reset_stale_init``
     - ``a_reset_quiet``, ``a_reset_to_down``, ``a_link_reset``,
       ``pready_reset``, ``a_holdoff_unheard``, ``a_holdoff_drops_init``
     - ``c_apb_after_rst_n``, ``c_apb_after_link_reset``, ``c_fatal_to_down``,
       ``c_holdoff_drops_phase1``
   * - Delivery within the response bound, through retries, retrains and init
       exchanges, in both directions
     - every test, the soak included
     - ``a_p7_response``
     - ``c_p7_through_retrain``

Error outcomes
--------------

Each row of the specification's table of errors and their outcomes (section
*Errors and their outcomes*) is checked as below. The reference model checks
every fatal error against the causes it has seen (see `Fatal causes`_), the
tests check the pointers of every fatal log they read against the reference
model and the scoreboard, and they compare the counters with the number of
events they caused.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - Event
     - Tests
     - Cover points
   * - Bad CRC, recovered
     - ``err_random``, ``err_corrupt_ack``, ``csr_counters``
     - ``c_rx_bad_crc``, ``c_retry_success``
   * - Framing error, recovered
     - ``framing_cut``
     - ``c_rx_cut_flit``, ``c_rx_stray_beat``
   * - Reserved type, recovered
     - ``cov_reserved_type``
     - ``c_rx_reserved_type``
   * - Lost flit, recovered
     - ``err_random_burst``, ``err_dropped_last``
     - ``c_rx_lost``
   * - Retry request received, rewind and replay
     - ``err_random``, ``csr_counters``
     - ``c_request_served``, ``c_src_replay``
   * - Single-bit upset in a replayed word
     - ``err_ecc_single``, ``csr_counters``
     - ``c_ecc_corrected_replay``
   * - Uncorrectable upset in a replayed word
     - ``err_ecc_double``, ``csr_ecc_double``, ``cov_counter_saturation``,
       ``err_ecc_double_whole_flit``
     - ``c_ecc_uncorrectable_replay``, ``c_poison_sent``, ``c_fatal_ecc``
   * - Four failed requests, or a non-fresh init timeout
     - ``err_retrain_fatal``, ``case_init_timeout``, ``err_init_timeout_tries``,
       ``err_init_timeout_write``, ``csr_first_escalation``
     - ``c_retrain_after_four_tries``, ``c_retrain_init_timeout``
   * - Fatal cause 1, retry failed after the second retrain
     - ``err_retrain_fatal``, ``csr_first_escalation``
     - ``c_fatal_retry_exhausted``
   * - Fatal cause 2, retry request outside the window
     - ``case_link_drop_bringup_after_link_reset``,
       ``cov_fatal_clear_meets_event``
     - ``c_req_window_error``, ``c_fatal_req_window``
   * - Fatal cause 3, acknowledge outside the outstanding range
     - ``cov_fatal_clear_ack_range``, the replay buffer bench (``ack_error``
       only)
     - ``c_fatal_ack_range``
   * - Fatal cause 4, peer's expected number outside the window
     - ``cov_init_window``, ``cov_fatal_causes_together``
     - ``c_init_window_error``, ``c_fatal_init_window``
   * - Fatal cause 5, fresh phase 0 init flit after traffic
     - ``rst_one_end_a``, ``rst_one_end_b``, ``rst_during_retrain``,
       ``cov_peer_reset_in_init``
     - ``c_fatal_peer_reset``, ``c_init_to_fatal``
   * - Fatal cause 6, uncorrectable ECC error
     - ``err_ecc_double``, ``csr_ecc_double``, ``cov_events_together``
     - ``c_fatal_ecc``

The first-error log is read for its class and number after a corrected CRC
error (``csr_logs``), a replay (``csr_logs``, ``csr_same_cycle``,
``csr_reset_values``), an ECC corrected word (``cov_events_together``), the
replay of an uncorrectable word (``csr_ecc_double``), and a retrain and a fatal
error (``csr_first_escalation``). ``csr_first_escalation`` follows B's retry
for one flit from A, every copy of which is damaged, through two retrains to
fatal cause 1. B also counts a replay at each activation, so the test waits
for ``CNT_REPLAY`` to count it and then clears B's log, leaving each retrain and
then the fatal error as the first event logged. It expects class 4 with B's
expected number (the damaged flit) at each retrain, and class 5 with B's
acknowledge pointer from the reference model at the fatal error. No test reads
the log holding class 3, an uncorrectable word. The replay that reads the word
is counted first, and ``cov_events_together``, which clears the log in the
cycle of an uncorrectable word, also has a corrected word in that beat, so the
log takes class 2.

Fatal causes
~~~~~~~~~~~~

The reference model takes an end as fatal when its ``m_phy_tx_valid`` stays
low for 32 cycles while ``phy_link_up`` is high and ``phy_retrain_req`` is low,
or when a test reads the fatal state from ``LINK_STATUS`` or a set ``VALID``
from ``FATAL_LOG``. The fatal error is placed after the last cycle in which the
end sent a beat. The model issues no APB access of its own, so it sees the log
only when a test reads it. It fails the test in any of these cases:

- it has seen no cause for the fatal error;
- ``FATAL_LOG.CAUSE`` names a cause that it had not seen when the log was
  written;
- the end sends again more than 8 cycles after it was taken as fatal;
- a cause that the end must act on has been seen, and the end still sends 24
  cycles later.

A link reset keeps the causes seen for a fatal error that the model has not yet
taken, because the fatal log outlives the link reset. A cause counts as seen as
in the table below. Causes 2, 3 and 5 come from one received flit, whose last
beat must lie at most 48 cycles before the fatal error. The model takes an end
as active from its first non-init flit sent to its next init flit, link drop or
retrain, and it knows the state of an active end only when the flit arrived
with the link up throughout and no good init flit arrived in the 64 cycles
before.

.. list-table::
   :header-rows: 1
   :widths: 8 50 42

   * - Cause
     - Seen when
     - The end must stop when
   * - 1
     - at least two retrains were requested since the last delivery on
       ``m_rx`` or the last reset or link reset
     - not predicted, because the moment depends on the retry and init timers
   * - 2
     - a good retry request names a number outside ``ack_ptr`` to ``wr_ptr``
       once its acknowledge is applied
     - the end is known to be active
   * - 3
     - a good non-init flit carries an acknowledge outside the outstanding
       range
     - the end is known to be active and the acknowledge is not one of the
       ``WINDOW`` numbers behind the last one applied
   * - 4
     - a good init flit that arrived since the end was last active names a
       number outside the window, judged at its arrival or at the fatal error
     - not predicted, because the model does not follow which init flit the
       end accepted
   * - 5
     - a good fresh init flit arrives outside the hold-off after the end has
       received a good non-init flit or sent a protocol flit since its reset
       or link reset
     - the end has been active and has sent a protocol flit since its reset or
       link reset, and the flit has ``phase`` 0 or the end is no longer active
   * - 6
     - a test has declared an uncorrectable word, or a zeroed word was sent
     - the flit with the zeroed word has been sent

The flit that carries a zeroed word must go out whole, with its CRC inverted,
before the end declares fatal. The model reports such a flit that is still
unfinished 8 cycles after the end was taken as fatal, and
``err_ecc_double_whole_flit`` (the stimulus of ``err_ecc_double``) makes this a
failure. The check found that the end declared fatal as the last beat entered
its output register, so the beat with the inverted CRC never left. The
transmit unit now reports the poisoned flit only when the PHY takes that beat,
and ``a_poison_sent`` of ``tlr_tx_sva`` checks that the report comes with the
last beat of a flit.

With this check in place, the entries of every test list but
``tests_soak.list`` were run through ``scripts/run_tests.sh``.
``err_ecc_double_whole_flit`` fails as listed, the other 105 pass, and
so do the 22 entries of ``tests_soak.list``, which ran before the check kept
causes across a link reset (a change that acts only after a link reset). The
whole of ``make test`` was not run.

The causes seen are a superset of those the specification allows. The model
counts flits that an end in init may ignore, does not clear its retrain count
when a retry ends on an idle flit, and allows cause 4 on any init flit since
the last activation other than a ``phase`` 1 flit at an end it takes as
active. A fatal error that the specification does not call for
can therefore pass when one of these wider conditions holds, and a missing
fatal error is caught only in the cases of the last column.

Simultaneous events
-------------------

The specification's table of simultaneous events (section *Simultaneous
events*) is checked as below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Tests
     - Assertions and cover points
   * - APB write to a counter in the cycle it counts an event
     - ``csr_same_cycle``
     - ``count_step``
   * - APB read of a counter in the cycle it counts an event
     - ``csr_same_cycle``
     - none
   * - W1C of an ``INT_STATUS`` bit in the cycle of an event of its severity
     - ``csr_same_cycle``
     - none
   * - W1C of ``FIRST_ERR.VALID`` in the cycle of a new event
     - ``csr_same_cycle``
     - ``c_first_clear_meets_event``
   * - W1C of ``FATAL_LOG.VALID`` in the cycle of a new fatal error
     - ``cov_fatal_clear_ack_range``, ``cov_fatal_clear_meets_event``
     - ``c_fatal_clear_meets_event``
   * - Several events in one cycle
     - ``cov_events_together`` (ECC corrected and uncorrectable)
     - ``count_step``, ``c_events_together``
   * - APB write of 1 to an injection bit in the cycle the block clears it
     - ``cov_inject_write_at_clear`` (``INJ_CRC``), ``cov_ecc_write_at_clear``
       (``INJ_ECC_SINGLE``)
     - ``inject_write_wins``, ``ecc_write_wins``, ``c_inject_write_at_clear``,
       ``c_ecc_write_at_clear``
   * - Several fatal causes in one cycle
     - ``cov_fatal_causes_together`` (causes 4 and 5)
     - ``a_fatal_lowest``, ``c_fatal_causes_together``
   * - A retry request and the init exchange's rewind in the same cycle
     - ``err_request_at_activation`` (the request completes the exchange),
       ``cov_request_in_activation`` (the request meets an activation on
       the end's own phase 1 flit)
     - ``a_rewind_seq``, ``a_ack_raise``, ``c_request_at_activate``
   * - A retry request arriving while a replay is running
     - ``err_request_in_replay``, ``err_repeated_requests``
     - ``c_rewind_in_replay`` (not reached by ``err_request_in_replay``)
   * - An acknowledge arriving during a replay
     - ``case_ack_during_replay``, ``err_spurious_request``
     - ``a_ack_keeps_replay``, ``c_ack_in_replay`` (not reached by
       ``case_ack_during_replay``)

``csr_same_cycle`` measures the offset of each register event from B's retry
request once and then places its accesses at that offset, so it turns the PHY
model's stalls off. With the default stall pattern the offset moved by a cycle
or two between events, and seed 209 failed. Without stalls, seeds 201 to 230
pass.

Design review cases
-------------------

Every case of the design review is run in ``make test``. The design review
table names the tests of each case, and the table below adds the assertions and
cover points that watch it.

.. list-table::
   :header-rows: 1
   :widths: 8 48 44

   * - Case
     - Tests
     - Assertions and cover points
   * - R1
     - ``bring_up``, ``case_phase1_after_activate``
     - ``a_active_ignores_phase1``, ``c_active_ignores_phase1``
   * - R2
     - ``err_idle_quiet``, ``case_idle_retry_quiet``
     - ``c_rx_idle_match``
   * - R3
     - ``err_idle_then_flit``, ``case_request_after_delivery``
     - ``a_retry_req_seq``, ``a_req_window``
   * - R4
     - ``err_spurious_request`` (seed 134, 38-cycle channel),
       ``case_ack_during_replay``, the replay buffer bench
     - ``a_ack_keeps_replay``, ``c_ack_in_replay``, ``c_timeout_reissue``
   * - R5
     - ``full_rate``
     - ``a_priority``, ``a_new_latency``
   * - R6
     - ``sof_discipline``
     - ``a_packer_burst``, ``c_tx_stray_beat``
   * - R7
     - ``framing_cut``
     - ``a_hold_no_overwrite``, ``c_rx_cut_flit``
   * - R8
     - ``rst_one_end_a``, ``rst_one_end_b``, ``case_reset_one_end``
     - ``a_timeout_not_fresh``, ``c_fatal_peer_reset``
   * - R9
     - ``err_both_directions`` (recovery measured)
     - ``a_request_same_cycle``, ``a_ack_same_cycle``, ``c_both_retry_open``
   * - S1
     - ``err_request_meets_new``, ``case_replay_read_before_write``
     - ``a_read_complete``, ``a_rewind_boundary``
   * - S2
     - ``err_drop_mid_flit``, ``case_link_drop_mid_flit``
     - ``a_drain_first``, ``c_tx_drain_new``
   * - S3
     - ``err_retrain_bad_replay``, ``case_replay_error_after_retrain``
     - ``a_activate_seen``, ``a_activate_timer``
   * - S4
     - ``case_link_drop_first_bringup_a`` to ``_c``, ``err_drop_in_bring_up``
     - ``a_init_fresh_refresh``, ``c_fresh_again``
   * - M1
     - ``case_rewind_target_acknowledged``
     - ``a_rewind_seq``
   * - M2
     - ``case_rewind_target_acknowledged``, ``cov_rewind_target_passed``
     - ``c_rewind_target_passed`` (reached by ``cov_rewind_target_passed``
       only)
   * - M3
     - ``rst_link_reset_after_fatal``
     - ``c_fatal_to_down``, ``c_holdoff_drops_phase1``
   * - M4
     - ``case_reset_skips_phase0``
     - ``c_fatal_peer_reset``

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Corner case
     - Tests
     - Cover points
   * - Both directions failing at once
     - ``err_both_directions`` (seeds 111 and 112), ``err_random``
     - ``c_both_retry_open``, ``c_both_replaying``
   * - A corrupted retry request
     - ``err_corrupt_request``
     - ``c_rx_corrupt_retry_req``
   * - A corrupted retry acknowledge
     - ``err_corrupt_ack``
     - ``c_rx_corrupt_retry_ack``, ``c_bad_before_ack``
   * - An error in a replayed flit
     - ``err_replayed_flit``, ``cov_inject_crc_replay``
     - ``c_replay_hit``, ``c_crc_injected_replay``
   * - Acknowledge wrap with a full window
     - ``window``, ``one_way``, ``err_ack_wrap`` (150-cycle channel)
     - ``c_ack_wrap_full`` (reached by ``window``, ``one_way`` and
       ``cov_request_full_window``)
   * - A retry request while the outstanding window spans the sequence wrap,
       in both directions
     - ``err_retry_across_wrap`` (seeds 191 to 193, the last at a 150-cycle
       channel)
     - ``c_request_across_wrap``
   * - A double-bit upset in a buffered flit during replay
     - ``err_ecc_double``, ``csr_ecc_double``
     - ``c_ecc_uncorrectable_replay``, ``c_poison_sent``
   * - A retry request with the window full and the agent stalled
     - ``cov_request_full_window`` (150-cycle channel),
       ``err_request_window_held`` (window held full for the whole test)
     - ``c_req_window_full_stalled``, ``a_p5_retry_bound``

``err_ack_wrap`` sends 900 flits from A at full rate over a 150-cycle channel,
so A's window is full when its acknowledges wrap past 255. The channel damages
the first copy of flit 255 from A, and from then on the next protocol flit
from B. The copy of flit 0 that follows the damaged 255 would be discarded
by B in any case, so the test waits for A's retry acknowledge and then damages
the replayed copy of flit 0, which B must ask for again at once. The test fails
unless:

- A's window reached 64 and was full when an acknowledge wrapped;
- exactly flits 255 and 0 from A and one flit from B were damaged, each once;
- flits 255 and 0 were each recovered once at B;
- a retry request reached A while its window spanned the wrap.

The scoreboard and the reference model check, as in every test, that each flit
is delivered once, in order and intact. The list runs the test at a 150-cycle
channel. Run by hand, it also passed at 200 and 300 cycles, and at 100 cycles
(seed 404) A's window reached only 52, so it failed its window check.

Init replay and held requests
-----------------------------

The ``err_init_no_extra_retry`` tests check that an init exchange over a clean
channel leaves nothing to retry. Both agents offer at full rate, so flits are
outstanding both ways when the link leaves active. ``_drop`` drops the link for
20 to 300 cycles, ``_retrain`` corrupts five copies of one flit from A so that
B retrains, and ``_full`` drops the link at a 150-cycle channel once both
windows are full with the packers waiting. Each test runs three rounds, or two
for ``_retrain``. When an end sends its first flit other than an init flit, the
test takes the peer's expected number and the end's next number from the
reference models. Over the rest of the round it then fails on any of these:

- a retry request from either end;
- a retry acknowledge that carries another number than the replay's first, or
  that follows a replayed flit;
- owed flits that are not replayed once each and in order ahead of the first
  new flit, or a protocol flit sent twice;
- ``CNT_REPLAY`` growing by other than one at either end;
- a retrain other than the forced one, a retry left open, or ``CNT_CRC`` other
  than one per forced retrain.

``err_request_window_held`` rewrites the acknowledges on their way to end A to
the last one A heard, so A's window stays full with its packer waiting for the
whole test, which a monitor checks in every cycle. In each of eight rounds it
waits 200 to 800 cycles and corrupts a flit to A. A's retry request must leave
within 8 cycles of the bad copy's last beat, not counting cycles in which A's
PHY holds a beat (3 cycles for the receive checks and the 5 cycles of property
P5), while the window is still full and the packer still waits. In rounds 2
and 5 the request is corrupted as well, and the second request must follow the
first after at least the retry timeout (400 cycles here) and at most 8 cycles
more. The single-error recoveries are held to 168 cycles, and the acknowledges
are released at the end so that every flit is delivered.

``err_request_at_activation`` makes a retry request the flit that completes
end A's init exchange. After a link drop with flits of A outstanding, the
channel passes B's first init flit to A and drops the rest, and the receive
filter turns B's first flit after its init flits (the retry acknowledge of
B's own init replay) into a request for the first flit that A owes. The test checks from the ports that A had sent a phase 1 init flit and
had heard nothing else from B, so A turns active in the cycle the request
arrives. A must send a retry acknowledge for that number ahead of a single
replay, and neither end may send a request.

These tests were written before closure fix C1 and failed on every run
without it. The end that replayed sent one or two idle flits carrying its next
number ahead of its replay, the peer asked for the replay again, and the
outstanding flits were sent twice. With the fix every run passes, and in
``err_request_at_activation`` the init replay's retry acknowledge, which carries
the requested number, is the one acknowledge A sends.
``err_request_window_held`` passes on seeds 181 to 183, with 24 requests 3 to
7 cycles after the bad copy and six second requests 401 to 404 cycles after a
lost one.

Retrain answered in the request's first cycle
---------------------------------------------

``err_retrain_first_cycle`` sets the PHY model's answer delay to 0, so every
retrain request is answered in the cycle in which it rises. After 70 flits each
way have settled, both agents send 3,000 flits at full rate, with a retry
timeout of 200 cycles. In four rounds, 400 cycles apart, the channel damages
five copies of one flit to B, then to A, B and A again, so that the receiver
asks four times and retrains. The test fails unless:

- each retrain is the receiver's, the only one of its round, and answered in
  its first cycle;
- both ends send init flits again and are active within 50,000 cycles of the
  request;
- all 3,070 flits are delivered each way, and each end counts exactly two
  retrains in ``CNT_RETRAIN``;
- neither end declares fatal, and both ends are active at the end.

The scoreboard and the reference model check, as in every test, that each flit
is delivered once, in order and intact.

.. list-table::
   :header-rows: 1

   * - Seed
     - Channel each way
     - PHY stall
     - Cycles to both ends active, from two cycles after the request
     - Result
   * - 157
     - 64 cycles
     - pattern
     - 230, 228, 235, 234
     - pass
   * - 158
     - 9 cycles
     - random
     - 64, 60, 61, 62
     - pass

Its first run failed at the first retrain on ``a_retrain_exit`` of
``tlr_init_sva``, which expected an end in retrain to stay there while no
answer came, even with the request low. That was the behaviour before the
retrain exit was repaired, and the specification now has the link leave retrain
when it sees the request low (section *Link states*). Once the answer has come
in the request's first cycle, the request is low in the next cycle, so the
assertion now applies only while the request stands. With the assertion's stop
turned off (``+verilator+error+limit+1000``), seed 157 had passed every other
check before the assertion was changed, and it failed the old assertion once in
each round.

The test was also run on a copy of the repository with a deliberate test bug,
never in the product: the retrain exit of ``tlr_init`` reverted to leave
retrain on ``phy_retrain_done`` only (``if (phy_retrain_done) begin``). The
end that retrained then stays in retrain with its request low and sends
nothing, and the reference model takes it as fatal without a cause 32 cycles
after the answer. No assertion fires, and the cycle watchdog is not reached.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Seed
     - Result
   * - Retrain exit on ``phy_retrain_done`` only
     - 157
     - fails in cycle 2325: ``ref_b`` takes end B as fatal from cycle 2294
       (``m_phy_tx`` idle with the link up) with no cause, after the answer
       in cycle 2293 of the first round
   * - Retrain exit on ``phy_retrain_done`` only
     - 158
     - fails in cycle 1723: the same check, end B fatal from cycle 1692 after
       the answer in cycle 1691

Init timeouts
-------------

The two tests below drive end A's ``s_phy_rx`` themselves, in place of the
channel from B, and send A single flits in chosen cycles. While they do, B's
retry timeout is set to 65,535 cycles. A flit of A's that is cut as A leaves
active opens a retry at B, and B's retrain would otherwise take A's link down.

``err_init_timeout_tries`` checks that the tries of a retry start from zero at
a retrain caused by an init timeout, also when the exchange completes in the
cycle after the timeout. A has a retry timeout of 100 cycles and an init
timeout of 200, and its PHY never stalls. Each round resets both ends and
brings them up. A then receives an idle flit three numbers ahead of its
expected number, which opens a retry, and a non-fresh ``phase`` 0 init flit,
which sends it back to init. A non-fresh ``phase`` 1 init flit follows, with
its last beat 196 to 208 cycles after that of the ``phase`` 0 flit, one offset
per round. Where A raises ``phy_retrain_req`` before it has sent a flit other
than init, the test completes the next exchange with init flits of its own and
sends nothing more. The test fails unless:

- A sends exactly three retry requests between the end of that retrain and its
  next ``phy_retrain_req``, each for its expected number;
- the second and third requests, and then the retrain request, each follow the
  request before them by 98 to 108 cycles, counted from first beats (a request
  counts as sent when it is chosen, up to two cycles before its first beat);
- A counts two retrains in ``CNT_RETRAIN`` and B none.

The bound checker of the local retry machine shows an activation in a cycle in
which ``phy_retrain_req`` is high. This happens only when the verdict on the
``phase`` 1 flit lands in the cycle after the timeout. The test prints the
offset of that round, and it fails if no round reached it, if the round five
cycles later did not time out before the ``phase`` 1 flit arrived, or if the
first round timed out. The gate-level build keeps no checker names, so the test
fails there.

``err_init_timeout_write`` checks that a write to ``INIT_TIMEOUT`` applies at
once during a non-fresh exchange. In each of two rounds a non-fresh ``phase`` 0
init flit sends A back to init with ``INIT_TIMEOUT`` at 4096, and nothing more
reaches A. The access phase of a write to ``INIT_TIMEOUT`` is placed 2,000
cycles after the flit's last beat. The test fails unless:

- after a write of 1000, which the exchange has already passed,
  ``phy_retrain_req`` rises within 10 cycles of the access phase;
- after a write of 3000, it rises 3,000 to 3,010 cycles after the flit's last
  beat (the 10 cycles cover the receive pipeline, the register write and the
  request register);
- the link comes back with one more retrain at A and none at B.

On seed 161 the exchange completes at offsets 196 to 200, and A turns active in
its escalation at offset 201. From offset 201 on, the retrain request rises 204
cycles after the ``phase`` 0 flit, and after the next retrain the three
requests leave 104 cycles apart and the retrain request follows the third
after 99 cycles. On seed 162 the retrain request rises 3 cycles after the write
of 1000 and 3,004 cycles after the flit in the round that writes 3000. Run by
hand, ``err_init_timeout_tries`` also passed on seeds 1 to 3 at a 9-cycle
channel, and ``err_init_timeout_write`` on seeds 1 to 3 at a 150-cycle channel
with random stalls.

Single-cycle corners
--------------------

The tests in ``dv/tests/tests_corners.list`` place two events in one cycle at
end A. Such a cycle cannot be placed from the ports alone, so each test either
measures it first or steps through the four phases of A's flit boundaries. The
bound checkers flag the cycle, or the test watches the signals that a checker is
bound to, and the test fails if the cycle was never reached. The expected
outcomes are those of the specification's table of simultaneous events, and for
a link reset or a link drop those of its sections on reset and retry.

``cov_request_in_activation`` drops the link with 30 flits of A outstanding and
passes B's init flits to A only from B's first ``phase`` 1 flit on, so A
activates on sending its own ``phase`` 1 flit. The receive filter turns B's next
init flit into a retry request for the oldest flit that A holds. B has already
delivered that flit, so the request's number lies behind the peer's expected
number of the exchange and the two rewinds can be told apart. Eight rounds
stall A's PHY by 0 to 3 cycles, so that the request reaches A at each phase of
its flit boundaries. Where the request is decoded in the activation cycle, A
must send one retry acknowledge carrying the request's number ahead of a single
replay from that number, and neither end may send a request. Every round must
end with both ends active and every flit delivered once.

``cov_inject_write_at_clear`` places ``INJ_CRC`` on a replayed flit, whose
choice lies a fixed number of cycles after B's retry request. It first finds
the cycle in which the block clears the bit by reading ``CTRL`` at one offset
per probe, and then writes 1 to ``INJ_CRC`` in that cycle. The bit must stay
set, so the next replay of the same flit is hit as well. A must send two flits
with an inverted CRC and three replays, ``CTRL`` must read 0 at the end, and B
must count one corrected retry and no retrain.

``cov_ecc_write_at_clear`` does the same for ``INJ_ECC_SINGLE``. A's packer
offers a new flit when A sends the retry acknowledge of a replay, so the flit
waits for the replay and its first word is written a fixed number of cycles
after the acknowledge. After the write in the clear cycle, ``CTRL`` must still
read the bit set, and a replay of the next new flit must count one corrected
word.

``cov_events_together`` replays a flit whose beat 0 holds an uncorrectable word
in lane 0 and a corrected word in lane 1. It finds the cycle that counts a
corrected word in the same way and clears ``FIRST_ERR`` in that cycle, because
the replay event ahead of it would otherwise hold the log. ``CNT_ECC_CORR``,
``CNT_ECC_UNCORR``, ``CNT_REPLAY`` and ``CNT_FATAL`` must each grow by one,
``FIRST_ERR`` must hold class 2 with the flit's number, and ``FATAL_LOG`` must
hold cause 6.

``cov_fatal_causes_together`` passes B's init flits to A from a forged
``phase`` 1 flit on, whose expected number lies outside A's window, and follows
it with a forged fresh ``phase`` 0 flit. A has traffic behind it, so the fresh
flit is a peer reset (cause 5) while the window check of the activation fails
(cause 4). Eight rounds step through the phases as above. Where both causes
meet in one cycle, ``FATAL_LOG`` must hold cause 4, and elsewhere it may hold
either. Each round ends with link resets of both ends.

``cov_delivery_at_link_reset`` link resets A two cycles after the last beat of
a good in-order protocol flit of B on A's ``s_phy_rx``, which is the cycle in
which A registers the flit's delivery verdict. The ``CTRL.LINK_RESET`` write is
timed from the flit's first beat on B's ``m_phy_tx`` and the channel delay.
Rounds place the link reset 2, 1 and 0 cycles after the last beat and stop at
the first in which A's expected number steps in its link reset cycle with no
delivery. No beat may leave A's ``m_rx``, A must read fresh with its expected
number at 0, and B must declare fatal with cause 5. After the link resets, 20
new flits each way must be delivered.

``cov_success_outside_active`` ends a retry of A outside the active state while
its timer runs (``RETRY_TIMEOUT`` 2,000). In both parts a single copy of B's
next flit is corrupted, and the retry waits for its replay. The first part
holds A's ``phy_link_up`` low for 10 cycles, starting 1 to 3 cycles after the
last beat of the replayed copy, so the success lands in down. In the second part the
receive filter puts a non-fresh ``phase`` 0 init flit in place of B's retry
acknowledge. A goes back to init, and the replayed flit right behind the forged
flit is the first flit other than init that A hears in ``phase`` 1, so the
success lands in init. The test watches A's retry machine for a success outside
active, with no activation in that cycle, that stops the running timer. It fails
unless the first part meets it in down and the second in init. In each round A
must deliver the flit exactly once and read active with its retry closed, and
in the second part no retry acknowledge of B may reach A.

``cov_rewind_at_link_reset`` sends eight new flits from A back to back and puts
a retry request for the first of them in place of one of B's idle flits. A's PHY
is stalled first so that the request arrives at a chosen phase of A's flit
boundaries. A first round measures the cycle of the rewind from the flit's first
beat on ``m_phy_tx`` and uses it only if the last beat of a new flit is written
in that cycle. The next round repeats the request and writes
``CTRL.LINK_RESET`` so that the link reset falls in that cycle, which blocks the
write. Rounds step through the phases and stop at the first in which the rewind
meets the link reset with a flit partly written. The measuring round must count
one replay and the link reset none, A must read fresh with its pointers at 0,
and B must declare fatal with cause 5. After the link resets, new flits must be
delivered each way, and a replay of a corrupted flit of A must count one replay.

.. list-table::
   :header-rows: 1
   :widths: 30 8 40 22

   * - Test
     - Seed
     - Corner cycle reached
     - Result
   * - ``cov_request_in_activation``
     - 521
     - 2 of 8 rounds (phase 2), requests for 80 and 200 with the peer's expected number at 94 and 214
     - pass
   * - ``cov_inject_write_at_clear``
     - 522
     - clear 72 cycles after the last beat of B's request, write in that cycle
     - pass
   * - ``cov_ecc_write_at_clear``
     - 525
     - clear 11 cycles after the first beat of A's retry acknowledge, write in that cycle
     - pass
   * - ``cov_events_together``
     - 523
     - corrected word counted 70 cycles after the last beat of B's request, classes 2 and 3 together
     - pass
   * - ``cov_fatal_causes_together``
     - 524
     - 2 of 8 rounds (phase 0), cause 4 logged, cause 5 logged in the other six
     - pass
   * - ``cov_delivery_at_link_reset``
     - 526
     - first round, link reset 2 cycles after the last beat of flit 10
     - pass
   * - ``cov_success_outside_active``
     - 527
     - in down with the link dropped 1 cycle after the last beat, in init in
       the first round with the forged init flit
     - pass
   * - ``cov_rewind_at_link_reset``
     - 528
     - second round (phase 2), request's last beat 5 cycles and link reset 10
       cycles after the first beat of flit 34
     - pass

In the rounds of ``cov_request_in_activation`` where the request reached A in
init before A had sent its ``phase`` 1 flit, A did not serve it. A sent the
retry acknowledge of its init replay, which starts at the peer's expected
number, and replayed from there. The specification does not say how an end in
init treats a retry request (see Gaps).

In the first round of ``cov_rewind_at_link_reset`` (phase 1) the rewind came 2
cycles after the last beat of the request. With the link reset in that cycle A
did not rewind at all, so the test moved on to phase 2, where the rewind came 5
cycles after the request's last beat, at the end of the new flit.

Link reset after a fatal error
------------------------------

``rst_link_reset_after_fatal`` (seed 305, 100-cycle channel each way) checks
the init hold-off, which lets software link reset an end in any cycle after its
fatal error. It first measures, on an active link, the cycles from the last
beat of a forged acknowledge outside A's range to A's fatal state. It then
brings A up first, so that B still sends fresh ``phase`` 1 init flits after A
has sent its first protocol flit, makes A fatal with the same forged
acknowledge, and writes ``CTRL.LINK_RESET`` so that the link reset falls in the
cycle after the fatal state begins. From then on the test acts as software and
link resets every end that reads fatal at once. It fails unless all of these
hold:

- the link reset falls in the cycle after A's fatal state begins, and A's
  ``FATAL_LOG`` holds cause 3 with ``ACK_PTR`` 0 and ``WR_PTR`` 1;
- at least one ``phase`` 1 init flit of B reaches A after its link reset;
- B, if it declares fatal, logs cause 5 with pointers that the models accept;
- both ends are active again within 20,000 cycles, and 60 new flits each way
  are then delivered exactly once and in order.

The reference model checks the hold-off in every test. From the link reset
cycle R up to cycle R + ``INIT_HOLDOFF``, every flit whose first beat leaves
``m_phy_tx`` must be a fresh ``phase`` 0 init flit. The model follows writes to
``INIT_HOLDOFF``. After ``rst_n`` it takes the last reset cycle as R and the
reset value 256 as the length, so the bring-up of every test is checked too.

In ``rst_link_reset_after_fatal`` end A becomes fatal 4 cycles after the last
beat of a forged acknowledge and is link reset in the next cycle. 48 ``phase``
1 init flits of B reach A after its link reset, B declares fatal with cause 5
and is link reset at once, and both ends are active 508 cycles after A's link
reset. On an RTL without the hold-off, A took a stale ``phase`` 1 init flit of B
and sent a ``phase`` 1 flit 12 cycles after its link reset, which the reference
model reported.

Reset of one end with only its peer link reset
----------------------------------------------

``rst_one_end_holdoff`` checks the hold-off that a reset by ``rst_n`` starts.
It resets both ends, offers traffic at both, and resets one end alone (chosen
by the seed) 0 to 12 cycles after that end's first flit other than init, while
its peer's fresh ``phase`` 1 init flits can still be in the channel. Later, with
both ends active and traffic flowing, it resets the other end alone. After each
reset the test acts as software. If the peer declares fatal, the test reads its
log and link resets it at once, and it never link resets the reset end. The
test fails unless all of these hold:

- a fatal peer logs cause 5 with pointers that the reference model and the
  scoreboard accept, and the reset end then reads fresh in init;
- the peer declares fatal after the second reset;
- no end declares fatal after the peer's link reset, and both ends are active
  again within 10,000 cycles;
- with channels of 32 cycles or more, at least one fresh ``phase`` 1 init flit
  of the peer reaches the reset end in its hold-off after the first reset;
- every accepted flit is delivered exactly once and in order or was lost to a
  reset (a flit of the reset end, or one in the fatal peer's logged range), and
  50 new flits each way are then delivered.

.. list-table::
   :header-rows: 1

   * - Seed
     - Channel each way
     - PHY stall
     - First reset end
     - Fresh ``phase`` 1 flits dropped in the first hold-off
     - Result
   * - 306
     - 64 cycles
     - pattern
     - A
     - 12
     - pass
   * - 307
     - 100 cycles
     - pattern
     - B
     - 21
     - pass
   * - 308
     - 9 cycles
     - random
     - A
     - 0
     - pass
   * - 309
     - 100 cycles
     - random
     - A
     - 20
     - pass

In every run the peer declared fatal after both resets, so each reset needed
one link reset, of the peer only. On a copy of the RTL from before the hold-off
after ``rst_n``, with the reference model's rule of that time, seeds 306, 307
and 309 fail. The reset end was already active when its peer declared fatal,
and it declared fatal itself after the peer's link reset. Seed 308, with its
9-cycle channels, passes there too.

``case_link_reset_stale_init`` (seed 410) resets A alone while B still sends
fresh ``phase`` 1 init flits of the first exchange and after B has delivered a
flit of A. The test brings A up first by raising A's ``phy_link_up`` 100 cycles
before B's, once the hold-offs that ``rst_n`` started are over. It expects B to
declare fatal with cause 5, A to wait fresh in init with no fatal error, and
the link to come back after a link reset of B alone. In the run, 27 ``phase`` 1
init flits of B reached A in its hold-off. Before the hold-off after ``rst_n``,
the same case expected A to take those flits and declare fatal itself.

Reset of an end in retrain
--------------------------

``rst_during_retrain`` (seed 310) resets an end by ``rst_n`` while its
``phy_retrain_req`` is high. The test sets the PHY model's answer delay to
5,000 cycles, so the request is still waiting for its answer when the reset
comes, and the model cancels the retrain at the reset. With both agents sending
and a retry timeout of 200 cycles, the channel damages five copies of one flit
to A until A retrains, and 10 to 30 cycles later the test resets A for four
cycles. Once the link is back it does the same to B. After each reset the test
acts as software and link resets the fatal peer. The test fails unless all of
these hold:

- the reset check finds ``s_tx_ready``, ``m_phy_tx_valid``, ``m_rx_valid``,
  ``phy_retrain_req``, ``s_apb_pready`` and ``irq`` low in each of the four
  reset cycles, the first included;
- an APB write to ``INT_MASK`` completes in the first cycle after the reset and
  takes effect, and ``CNT_RETRAIN`` then reads 0;
- the peer declares fatal with cause 5 and pointers that the models accept,
  and the reset end waits fresh in init;
- both ends are active again, every accepted flit is delivered exactly once and
  in order or was lost to the reset, and 50 new flits each way are then
  delivered;
- the reset end counts no fatal error and no retrain after its reset, and the
  peer counts one fatal error.

The reset check runs at every falling clock edge of every test. Once an end
has been reset, it checks each cycle with that end's ``rst_n`` low, the first
cycle of a reset included, and names the reset cycle and every output that is
high. The test has no output check of its own.

The RTL of Release 1.1 failed this test. All eleven seeds 310 to 320, run by
hand, failed in the first reset cycle of A (cycle 1992 in seed 310), because
the request's register holds its value until the first clock edge of the
reset. The reference model checks the reset rule only from the second reset
cycle, so it does not see this. Gating the request's whole net with ``rst_n``
passed all eleven seeds but missed the committed port budgets in the unit
layout.

``tlr_lrsm`` now gates only the top's ``phy_retrain_req`` with ``rst_n``, and
``tlr_init`` and ``tlr_csr`` take the register itself (row C6 of the design
review). Seed 310 passes on this RTL in 12,973 cycles, with both ends reset in
retrain (``bash scripts/run_tests.sh rst_during_retrain`` and ``make test``),
and the test is no longer a known issue. On a copy of the repository with the
gate taken out again, a deliberate test bug (see `Deliberate test bugs`_),
seed 310 fails in cycle 1992 with ``end A reset cycle 1: phy_retrain_req high
with rst_n low``, the message of the reset check.

Formal properties
-----------------

``make formal`` and ``make formal-deep`` prove the properties below with
SymbiYosys at ``SEQ_W = 4``, ``WINDOW = 4``, and their output gives the result
and the proof depth of each.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Property
     - Run by
   * - Every protocol flit accepted is delivered at the far end exactly once
       and in order
     - ``make formal``
   * - Nothing leaves on ``m_rx`` before its CRC and sequence checks pass
     - ``make formal``
   * - A buffer entry is freed only by an acknowledge that covers it
     - ``make formal``
   * - At most ``WINDOW`` flits are outstanding
     - ``make formal``
   * - A retry request leaves within a bound after a failure, also with the
       window full and ``s_tx`` stalled
     - ``make formal``
   * - A flit is delivered within a bound once the channel stops failing
     - ``make formal``, only after a failing period of at most 12 cycles
   * - After a failing period of any length, the oldest owed flit is delivered
       within a bound or an end is fatal
     - ``make formal``, invariants by induction (``mark_control``) and two
       response stages of 48 cycles from any state that meets them, whose
       chain is bounded only in the number of retry successes without a
       delivery, so not proven. ``make formal-deep``, bounded at 60 cycles
       from reset, which is short of the bound

Each property also has a concurrent SVA twin that runs in every test of
``make test``: ``a_p1_order``, ``a_p2_header``, ``a_p2_beat_order``,
``a_p2_crc``, ``a_p3_ack_covers``, ``a_p4_window``, ``a_p5_retry_bound``,
``a_p6_delivery`` and ``a_p7_response``, in the order of the table. The twins of
P6 and P7 check looser bounds than the proofs, because the testbench has channel
delays, longer timeouts and a slower PHY. ``a_p7_response`` checks the
specification's response bound (section *Latency*, *Response bound*) in each
direction, and its count does not restart when a link retrains or runs an init
exchange. At the end of every test it prints its longest wait against the bound
for each direction.

In a ``make test`` run of this state every test passed, and the longest waits
that ``a_p7_response`` saw are those below. Each is the wait with the largest
share of its bound in the list, and the bound differs from test to test with
the timeouts, the channel delays and the stalls.

.. list-table::
   :header-rows: 1

   * - Test list
     - A to B, cycles of bound
     - B to A, cycles of bound
   * - ``tests.list``
     - 208 of 24,474 (``window``, 22)
     - 208 of 24,474 (``window``, 22)
   * - ``tests_cases.list``
     - 422 of 21,413 (``case_replay_error_after_retrain``)
     - 426 of 23,957 (``case_init_timeout``)
   * - ``tests_corners.list``
     - 220 of 21,360 (``cov_inject_write_at_clear``)
     - 72 of 23,904 (``cov_request_in_activation``)
   * - ``tests_coverage.list``
     - 224 of 21,388 (``cov_retrain_link_drop``)
     - 328 of 24,290 (``cov_request_full_window``)
   * - ``tests_error.list``
     - 547 of 22,630 (``err_corrupt_request``, 121)
     - 547 of 22,629 (``err_request_window_held``, 181)
   * - ``tests_mutants.list``
     - 228 of 23,933 (``err_drop_in_replay_waiting``)
     - no flit owed
   * - ``tests_soak.list``
     - 595 of 23,928 (``soak``, 1016)
     - 663 of 23,988 (``soak_fill``, 2002)

The longest wait is under 3% of its bound. The bound is set by every
escalation that the retry rules allow, and four ``INIT_TIMEOUT`` periods at
the reset value of 4096 make up about 16,000 cycles of it, so a recovery that
is slower than it should be but ends within the bound is not flagged.

``a_p7_response`` was shown to fire on a hang. On a copy of the repository in which
``tlr_lrsm`` never reissues a retry request on timeout, a deliberate test bug,
``err_corrupt_request`` (seed 121) loses B's request and B waits for good.
The run used ``+verilator+error+limit+10000000`` so that the assertions that
fire first did not end it. ``a_p6_delivery`` fired in cycle 2,485 and the
test's own delivery check failed in cycle 21,431. The test then corrupted an
idle flit in cycle 21,859, which restarted the count, and ``a_p7_response``
fired in cycle 47,644 with a bound of 25,784 cycles, long before the cycle
watchdog at 2,000,000. On the same copy ``err_random`` (seed 101) passes,
so that test never waits on a timeout reissue.

Quiet channel
~~~~~~~~~~~~~

``a_quiet_no_retry`` is the twin of the quiet-channel property: once the
channel has been quiet and both ends active for a settle time, no retry opens
at either end. In each direction it watches the receiving end's
``retry_open`` and fails when a retry opens later than this many cycles after
the count start::

   D_AB + D_BA + S + 64

``D_AB`` and ``D_BA`` are the one-way channel delays, and ``S`` counts the
cycles since the count started in which either PHY held ``m_phy_tx_ready`` low,
once for each end. The count starts in the cycle after the later of the last
fault and the last cycle in which either end was out of the active state. The
faults are those of the response bound and any beat that a test forges at a
receiver. A retrain or init exchange therefore restarts the count when it
ends, whether it was in progress at the last fault or started later in the
quiet period. This is the form of the proofs' quiet-age check with its age
counted from the last cycle in which an end was not active (see *Formal
proofs*, section *Retry openings on a quiet channel*).

A first form of the twin started the count at the last fault, or when both ends
were active again if the link was out of the active state then, so a retrain
that started later did not restart it. ``quiet_soak`` seeds 7003 and 7008
failed that form (see `Quiet-channel stress`_). There a retrain inside the quiet
period sends the active peer back to init, the peer cuts the flit it is
sending, and the first end opens a retry on the cut flit long after the last
fault. Every step follows the specification, so the twin was given the form
above. Under it, the late openings of seeds 7003 and 7008 come 18 and 34 cycles
after the count start, against settle times of 96 and 128.

The terms cover the flits in flight when the channel turns quiet. A flit
damaged just before it is found one forward delay later, and a dropped flit is
found only at the next flit, which the sender's stalls can hold back. A retry
request on its way in the other direction can make the sender rewind one return
delay later, and the rewound flits need one more forward delay. The 64 cycles
cover the flit boundaries and the transmit and receive pipelines. Because the
bound was set from the specification and checked against measurements, its
margin is reported as the share of the settle time used, as for
``a_p7_response``. At the end of every test the twin prints its latest opening
against the settle time for each direction. ``c_quiet_late_retry`` covers an
opening past a quarter of the settle time. With ``+QUIET_PROBE`` the checker also
prints every opening and, for each stretch between two faults that had one,
its latest opening, the delays, the stall cycles, the openings, successes and
retrains, and the cycles out of the active state.

The figures below come from a run of every test list with ``+QUIET_PROBE``
(``TB_PLUSARGS=+QUIET_PROBE bash scripts/run_tests.sh`` into a build of this
state). The cases, coverage, corners and quiet lists and
``err_request_window_held`` ran on the final checker, and the other lists on
the checker before a forging filter counted as a fault, which they never use.
Every test passed apart from ``rst_during_retrain`` (a known issue) and
``quiet_soak`` seeds 7003 and 7008 (see `Quiet-channel stress`_). Each row gives the opening with the largest
share of its settle time in the list.

.. list-table::
   :header-rows: 1

   * - Test list
     - Openings, A to B and B to A
     - Largest share, cycles of settle time
   * - ``tests.list``
     - 16, 16
     - 68 of 198 (``framing_cut``, 52)
   * - ``tests_cases.list``
     - 4, 11
     - 88 of 202 (``case_link_drop_first_bringup_a``)
   * - ``tests_corners.list``
     - 34, 0
     - 68 of 192 (``cov_inject_write_at_clear``)
   * - ``tests_coverage.list``
     - 7, 5
     - 155 of 384 (``cov_request_full_window``)
   * - ``tests_error.list``
     - 205, 86
     - 144 of 210 (``err_retrain_first_cycle``, 157)
   * - ``tests_mutants.list``
     - 4, 0
     - 68 of 200 (``err_drop_in_replay_waiting``)
   * - ``tests_quiet.list``, passing seeds
     - 112, 119
     - 75 of 128 (``quiet_soak``, 7016)
   * - ``tests_soak.list``
     - 1,047, 864
     - 142 of 192 (``soak``, 1014)

The largest share is 74%. ``cov_rewind_target_passed`` failed the twin until
a forging filter counted as a fault: its forged ``phase`` 0 init flit sends end
A back to init, and B then opens a retry on the flit that A cut short.

These figures were measured with the first form of the twin. With the present
form, in the ``make test`` run of ``.ci/run`` on Release 1.3, every test passed
the twin, and the largest share was 56% (``soak`` seeds 1001 and 1003, 93 of
165 and 88 of 156 cycles). ``c_quiet_late_retry`` was hit 1,954 times, in 76
of the 144 top-level tests.

Random soak
-----------

Each ``soak`` seed draws its own channel delay per direction (2 to 100
cycles, or 64 both ways where the list says so), its error mix (bit flips,
bursts and dropped flits), forced retrains, link drops, single-bit stored-word
upsets, a PHY stall mode and packer gaps, and prints what it drew. The PHY
model draws the answer delay of every retrain (see `PHY model`_) and prints it
when the retrain starts. It sends
20,000 to 24,000 flits each way, every one checked by the reference model and
the scoreboard and every CRC by zlib. Double-bit upsets and fatal escalation
are left to the directed tests. The recovery target is checked on the seeds at
64 cycles each way. ``soak_fill`` sends 100,000 flits each way at one flit
error in 1,000 and a 64-cycle channel, and checks the fill target per
direction. In ``soak_fill`` the PHY model answers every retrain after 200
cycles, as in the other tests.

A forced retrain damages every copy of one flit to the receiver, up to ten,
until the receiver raises ``phy_retrain_req``, and the copies not yet damaged
are then cancelled. Five copies are enough on a clean channel. When the first
one arrives while an earlier retry still waits for its retry acknowledge, the
receiver only counts it, as the specification requires, and a sixth is needed.
Seed 1014 met this case in its first run with the drawn answer delays (a
random error on flit 201 just before the damaged flit 226), when the soak still
damaged exactly five copies, and failed because end B did not retrain.

.. list-table::
   :header-rows: 1

   * - Seed
     - Delays A to B, B to A
     - Retrains, drops, upsets
     - Retrain answer delays (cycles)
     - PHY stalls, packer
     - Flits each way
     - Worst recovery (samples)
   * - 1001
     - 85, 16
     - 2, 0, 2
     - 94, 0
     - none, always offering
     - 21,000
     - 134 (53)
   * - 1002
     - 64, 64
     - 1, 0, 1
     - 46
     - random, gaps up to 12
     - 21,000
     - 161 (54)
   * - 1003
     - 80, 3
     - 2, 0, 1
     - 0, 94
     - random, always offering
     - 23,000
     - 117 (68)
   * - 1004
     - 72, 53
     - 1, 2, 1
     - 1
     - burst, gaps up to 16
     - 24,000
     - 175 (59)
   * - 1005
     - 64, 64
     - 1, 2, 0
     - 0
     - pattern, gaps up to 16
     - 21,000
     - 160 (23)
   * - 1006
     - 53, 91
     - 0, 2, 1
     - none
     - pattern, gaps up to 12
     - 24,000
     - 176 (56)
   * - 1007
     - 27, 73
     - 1, 0, 1
     - 81
     - burst, gaps up to 9
     - 21,000
     - 138 (21)
   * - 1008
     - 64, 64
     - 2, 1, 4
     - 186, 1
     - none, gaps up to 14
     - 23,000
     - 158 (11)
   * - 1009
     - 61, 58
     - 1, 1, 1
     - 1
     - none, always offering
     - 24,000
     - 150 (29)
   * - 1010
     - 20, 92
     - 2, 0, 1
     - 0, 22
     - pattern, gaps up to 2
     - 22,000
     - 147 (44)
   * - 1011
     - 64, 64
     - 2, 2, 0
     - 1, 1
     - random, gaps up to 9
     - 22,000
     - 161 (18)
   * - 1012
     - 6, 24
     - 2, 2, 3
     - 85, 0
     - random, gaps up to 9
     - 23,000
     - 65 (24)
   * - 1013
     - 82, 93
     - 2, 2, 4
     - 3, 106
     - random, gaps up to 12
     - 20,000
     - 210 (47)
   * - 1014
     - 64, 64
     - 2, 2, 1
     - 18, 32
     - none, gaps up to 1
     - 24,000
     - 154 (49)
   * - 1015
     - 86, 44
     - 1, 0, 2
     - 1
     - random, always offering
     - 24,000
     - 166 (53)
   * - 1016
     - 72, 68
     - 2, 2, 3
     - 196, 1
     - pattern, always offering
     - 23,000
     - 169 (37)
   * - 1017
     - 64, 64
     - 0, 1, 0
     - none
     - pattern, always offering
     - 20,000
     - 160 (29)
   * - 1018
     - 54, 45
     - 1, 1, 4
     - 1
     - random, gaps up to 7
     - 22,000
     - 132 (57)
   * - 1019
     - 41, 37
     - 1, 1, 2
     - 159
     - none, gaps up to 4
     - 22,000
     - 106 (37)
   * - 1020
     - 64, 64
     - 1, 2, 4
     - 0
     - pattern, gaps up to 13
     - 24,000
     - 160 (38)

The recovery figures of seeds with a channel longer than 64 cycles are above
168 cycles, as two channel delays plus 40 cycles allow, and are not checked
against the target. The table is from the ``make test`` stage of the
``.ci/run`` run of Release 1.2. Six seeds answered a retrain in the request's
first cycle, and seven in its second. In the ``.ci/run`` run of this state,
the seeds at 64 cycles each way and ``soak_fill`` recovered from 581 single
errors in at most 163 cycles (``soak_fill`` seed 2002).

Quiet-channel stress
--------------------

``quiet_soak`` looks for retries that keep opening on a quiet channel. Each
round damages both channels for 8 to 400 cycles and then keeps them quiet for
1,500 to 6,000 cycles. In the burst each direction flips, bursts and drops
flits at rates drawn from 0 to 10% of flits each, and every 8 cycles one chance
in 16 asks for directed damage of a drawn kind: the next one to three flits of
a type corrupted or dropped, a start mark moved, a flit given a reserved type
under a good CRC, or up to three copies of one flit damaged. One round in six
also drops the link. Both packers offer 20 to 400 flits in a round (none in a
quarter of the rounds) with gaps of up to 8 cycles, and every flit is checked
by the reference model and the scoreboard as in the soak. The seed draws a PHY
stall mode, retrain answer delays as in the soak, each channel delay (2 to 16
or 64 to 200 cycles) and a ``RETRY_TIMEOUT`` of 1, 2, 4, 8, 16 or 512 cycles
for both ends, and the list can set them:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Sets
   * - ``+QUIET_RETRY_TIMEOUT``
     - ``RETRY_TIMEOUT`` of both ends
   * - ``+QUIET_ROUNDS``
     - Rounds, 40 unless set
   * - ``+QUIET_RECOVER``
     - Link reset every fatal end and go on, instead of failing
   * - ``+CHANNEL_DELAY``, ``+PHY_STALL``, ``+RETRAIN_CYCLES``
     - As in every test

Stored-bit upsets are left to the soak. A fatal error fails the test unless
``+QUIET_RECOVER`` is given, and the test then checks each fatal log against
the reference model and the scoreboard before the link reset, and skips the
final delivery count and health check.

The list ``tests_quiet.list`` holds nine seeds: ``RETRY_TIMEOUT`` 8 at
delays of 2, 3, 32 and drawn, 4 at 2 and 16 cycles, 32 at 2 and 32 cycles, and
1 at 4 cycles. Seeds 7001 to 7016 answer every retrain in the request's first
cycle (``+RETRAIN_CYCLES=0``). Seeds 7003 and 7008 failed the
first form of ``a_quiet_no_retry`` and seed 6002 failed ``a_corrected``, as
described below. Seeds 7003 (``RETRY_TIMEOUT`` 4 at 16 cycles) and 6002
(``RETRY_TIMEOUT`` 1) run with ``+QUIET_RECOVER``, because their timeouts are
below the round trip that the specification advises, so a single loss can end
in a fatal error there as the escalation rules require. Without it, 7003 fails
in cycle 10,857 and 6002 in cycle 519 on that fatal error, after the events
they were kept for. With it, 6002 failed in cycle 15,242 on the reference
model, which found no cause that it allows for a fatal error of end A in cycle
15,211. End A's fourth try timed out in cycle 15,166 and the end escalated to
its second retrain, and its awaited flit 209, which had arrived whole, was
delivered in cycle 15,168, the first cycle of the retrain. The retry machine
counted a success only in the active state, so the retry stayed open with two
retrains, and after the next init exchange four one-cycle timeouts declared
fatal. The specification ends a retry on the delivery of its flit, and the
model had cleared its count there. The RTL was repaired (design review row C7)
and the seed passes.

The probe behind the list ran ``quiet_soak`` with ``+QUIET_PROBE`` over 74
seeds, 10 to 20 rounds each: every ``RETRY_TIMEOUT`` above, 32 too, delays
from 2 to 200 cycles, every stall mode, drawn and first-cycle retrain answers,
24 of the seeds with ``+QUIET_RECOVER`` and
``+verilator+error+limit+100000`` so that a fatal error or a failed assertion
did not end them. Together with the whole suite it traced 3,488 stretches
with a retry opening. No stretch had openings that kept recurring. Every retry
in a stretch closed with a success except possibly the last, at most 7 retries
opened in one stretch (all within one forward delay of the fault, from flits
damaged in flight), and in the 975 stretches that lasted 1,500 cycles or more
no retry opened later than 189 cycles into the stretch.

.. list-table::
   :header-rows: 1

   * - ``RETRY_TIMEOUT``
     - Stretches with the link active throughout: latest opening, delay, stalls
     - Stretches with a retrain or init exchange: latest opening, delay, stalls
     - Runs with a fatal error
   * - 1
     - 187 (183, 0)
     - 396 (183, 0)
     - 11 of 12 (6002 stopped earlier at ``a_corrected``)
   * - 2
     - 126 (126, 16)
     - 256 (111, 30)
     - 12 of 12
   * - 4
     - 189 (185, 0)
     - 330 (111, 44)
     - 14 of 16 (not 7001, and 7003 stopped earlier at the twin)
   * - 8
     - 145 (141, 0)
     - 175 (175, 0)
     - 7 of 16, at delays of 81 cycles and more, and at 16 with first-cycle
       answers
   * - 16
     - 78 (74, 0)
     - 744 (165, 104)
     - 4 of 9, at delays of 74 cycles and more, and at 32 with first-cycle
       answers
   * - 32
     - 40 (32, 0)
     - 75 (32, 0)
     - 0 of 4
   * - 512
     - 108 (104, 0)
     - 56 (12, 7)
     - 0 of 5

The openings are counted from the last fault. With the link active for the
whole stretch, no retry opened later than 12 cycles after the forward delay
and the stall cycles, and the largest share of the settle time was 44%. A
stretch in which an end retrained behaves differently. When four requests and
their timeouts take less than the round trip of a request and its replayed
flit, one lost flit on a quiet channel retrains the receiving end twice and
ends in a fatal error (cause 1), as the specification's escalation rules
require. Most fatal errors in the table came in a burst, but in seed 6017
(``RETRY_TIMEOUT`` 4, 11 cycles each way), for example, one retry opened 14
cycles into a quiet stretch, retrained twice and ended fatal 181 cycles in. The specification allows any ``RETRY_TIMEOUT`` but 0.

A retrain that starts in the quiet period can also open a retry long after the
settle time. In seed 7008 (``RETRY_TIMEOUT`` 8, 32 cycles each way, first-cycle
answers) flit 122 from B is dropped in cycle 17,100, the last fault, and end A
opens a retry in cycle 17,121. Its requests go out 12 cycles apart against a
round trip of about 72, so A retrains in cycles 17,166 and 17,299. The PHY
answers both in the request's first cycle, so B's link stays up and B learns of
each retrain from A's ``phase`` 0 init flits. After the second, A completes its
exchange on B's ``phase`` 1 flits from the exchange before, which are still in
the channel, and A's retry succeeds in cycle 17,338. A's new ``phase`` 0 flits
then send the active B back to init, B cuts short the flit it is sending, and A
takes the cut flit as a framing error and opens a retry in cycle 17,381, 280
cycles into the stretch against a settle time of 128. Each step follows the
specification. Seed 7003 shows the same at ``RETRY_TIMEOUT`` 4 and 16 cycles
each way (163 cycles against 96), and in the probe the twin fired four more
times, at ``RETRY_TIMEOUT`` 2, 4 and 16, up to 744 cycles into a stretch
against 498. Counted from the cycle both ends were last active, no such
opening came later than 75 cycles. A settle time that holds on these traces
must cover retrains that start in the quiet period, as the response bound of
P7 does with its ``12 T + 4 (R + I)`` terms.

The probe also found a run in which ``a_corrected`` of the retry machine
checker fired. In ``quiet_soak`` seed 6002 (``RETRY_TIMEOUT`` 1, 4 cycles each
way, pattern stalls, 20 rounds), end B chooses the fourth request after its
second retrain at the flit boundary of cycle 505. Its timeout of one cycle
ends the last try in cycle 506, so the end declares fatal, and ``lrsm_fatal``
pulses in cycle 507 while the link is still active. Its expected flit 5 is
delivered on ``m_rx`` in that cycle as well. The retry has already failed by
then, as the specification's escalation rules say, so the end does not close
it. The checker expected a success because the link was active, and it now
expects none once the end has declared fatal. Since the repair of design
review row C7 it expects a success outside the active state as well, and
``a_quiet`` lets a retry close outside the active state only on a success.

Cover points
------------

Cover points are SVA ``cover property`` statements in the bound checkers, so
each counts once per instance that reaches it. ``make coverage`` takes the list
of cover points from the table below (``scripts/coverage_report.py``), adds the
hits of both ends and both benches, and fails on any point that was not hit or
left no record. It also fails when the table and the checkers differ, on a
point of the table that its checker does not declare and on a labelled cover
statement of a checker that the table leaves out, on a cover statement without
a label, and on any row of the table that it cannot parse. The report prints
the hits of its own run beside those of the table.

The Hits and Hit by columns are generated. ``scripts/cover_hits.py`` wrote them
from the coverage files of each test of the ``make test`` run of ``.ci/run``
on Release 1.5, both ends and both benches added. Hit by names the first three
tests in alphabetical order and counts the others. You can write them again
from another build folder with ``python3 scripts/cover_hits.py build
doc/verification.rst`` after ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 24 14 32 8 22

   * - Cover point
     - Checker
     - What it shows
     - Hits
     - Hit by
   * - ``c_src_init``
     - ``tlr_tx_sva``
     - An init flit chosen at a flit boundary in init
     - 74,073
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_src_retry_req``
     - ``tlr_tx_sva``
     - A retry request chosen
     - 3,728
     - ``case_idle_retry_quiet``, ``case_link_drop_first_bringup_a``, ``case_link_drop_first_bringup_c`` and 66 more
   * - ``c_src_retry_ack``
     - ``tlr_tx_sva``
     - A retry acknowledge chosen
     - 4,336
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_src_replay``
     - ``tlr_tx_sva``
     - A replayed flit chosen
     - 70,598
     - ``case_ack_during_replay``, ``case_init_timeout``, ``case_link_drop_first_bringup_a`` and 57 more
   * - ``c_src_new``
     - ``tlr_tx_sva``
     - A new flit from ``s_tx`` chosen
     - 1,467,161
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 90 more
   * - ``c_src_idle``
     - ``tlr_tx_sva``
     - An idle flit chosen
     - 670,092
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_req_window_full_stalled``
     - ``tlr_tx_sva``
     - A retry request chosen while the window is full and ``s_tx`` holds a beat that is not taken
     - 39
     - ``cov_request_full_window``, ``err_request_window_held``, ``err_retry_across_wrap`` and 1 more
   * - ``c_crc_injected_new``
     - ``tlr_tx_sva``
     - CRC injection applied to a new flit
     - 41
     - ``csr_counters``, ``csr_irq``, ``csr_logs`` and 1 more
   * - ``c_crc_injected_replay``
     - ``tlr_tx_sva``
     - CRC injection applied to a replayed flit
     - 14
     - ``cov_inject_crc_replay``, ``cov_inject_write_at_clear``
   * - ``c_poison_sent``
     - ``tlr_tx_sva``
     - A flit with an uncorrectable word sent
     - 9
     - ``cov_counter_saturation``, ``cov_events_together``, ``csr_ecc_double`` and 4 more
   * - ``c_tx_stray_beat``
     - ``tlr_tx_sva``
     - An unmarked ``s_tx`` beat dropped where a first beat is due
     - 111
     - ``case_reset_one_end``, ``rst_first_cycle``, ``rst_link_reset`` and 4 more
   * - ``c_tx_cut_flit``
     - ``tlr_tx_sva``
     - A flit on ``m_phy_tx`` cut short by a link state change
     - 517
     - ``case_init_timeout``, ``case_link_drop_bringup_after_link_reset``, ``case_link_drop_first_bringup_a`` and 45 more
   * - ``c_tx_drain_new``
     - ``tlr_tx_sva``
     - Beats of a new flit written to the buffer after the link left active
     - 610
     - ``case_init_timeout``, ``case_link_drop_mid_flit``, ``err_drop_in_bring_up`` and 10 more
   * - ``c_rx_cut_flit``
     - ``tlr_rx_sva``
     - A start mark inside a received flit (framing error)
     - 343
     - ``case_link_drop_first_bringup_a``, ``case_link_drop_first_bringup_c``, ``case_link_reset_stale_init`` and 38 more
   * - ``c_rx_stray_beat``
     - ``tlr_rx_sva``
     - An unmarked received beat where a first beat is due (framing error)
     - 13
     - ``framing_cut``, ``quiet_soak``, ``soak``
   * - ``c_rx_bad_crc``
     - ``tlr_rx_sva``
     - A received flit with a bad CRC
     - 3,041
     - ``case_idle_retry_quiet``, ``case_replay_error_after_retrain``, ``case_request_after_delivery`` and 47 more
   * - ``c_rx_reserved_type``
     - ``tlr_rx_sva``
     - A received flit with a reserved type and a good CRC
     - 25
     - ``cov_reserved_type``, ``quiet_soak``
   * - ``c_rx_corrupt_retry_req``
     - ``tlr_rx_sva``
     - A received retry request with a bad CRC
     - 47
     - ``case_idle_retry_quiet``, ``cov_inject_crc_replay``, ``err_corrupt_request`` and 5 more
   * - ``c_rx_corrupt_retry_ack``
     - ``tlr_rx_sva``
     - A received retry acknowledge with a bad CRC
     - 69
     - ``case_idle_retry_quiet``, ``cov_inject_crc_replay``, ``err_corrupt_ack`` and 3 more
   * - ``c_rx_duplicate``
     - ``tlr_rx_sva``
     - A good duplicate protocol flit discarded
     - 7,140
     - ``case_ack_during_replay``, ``case_link_drop_first_bringup_a``, ``case_replay_read_before_write`` and 11 more
   * - ``c_rx_lost``
     - ``tlr_rx_sva``
     - A lost flit detected
     - 69,512
     - ``case_replay_error_after_retrain``, ``cov_activate_tries_max``, ``cov_counter_saturation`` and 45 more
   * - ``c_rx_idle_match``
     - ``tlr_rx_sva``
     - A good idle flit carrying the expected number
     - 644,887
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_retry_success``
     - ``tlr_lrsm_sva``
     - A retry closed by delivery or a matching idle
     - 2,660
     - ``case_idle_retry_quiet``, ``case_init_timeout``, ``case_link_drop_first_bringup_a`` and 50 more
   * - ``c_bad_before_ack``
     - ``tlr_lrsm_sva``
     - A failure counted while the retry acknowledge is awaited
     - 69,697
     - ``case_replay_error_after_retrain``, ``case_reset_skips_phase0``, ``cov_activate_tries_max`` and 47 more
   * - ``c_replay_hit``
     - ``tlr_lrsm_sva``
     - A failure in the replay after the retry acknowledge (error in a replayed flit)
     - 298
     - ``case_replay_error_after_retrain``, ``cov_activate_tries_max``, ``cov_counter_saturation`` and 17 more
   * - ``c_timeout_reissue``
     - ``tlr_lrsm_sva``
     - A retry request reissued on timeout
     - 853
     - ``err_corrupt_request``, ``err_ecc_double``, ``err_ecc_double_whole_flit`` and 7 more
   * - ``c_retrain_after_four_tries``
     - ``tlr_lrsm_sva``
     - A retrain requested after four tries
     - 178
     - ``case_replay_error_after_retrain``, ``cov_retrain_link_drop``, ``csr_counters`` and 11 more
   * - ``c_retrain_init_timeout``
     - ``tlr_lrsm_sva``
     - A retrain requested after a non-fresh init timeout
     - 12
     - ``case_init_timeout``, ``err_init_timeout_tries``, ``err_init_timeout_write``
   * - ``c_activate_tries_max``
     - ``tlr_lrsm_sva``
     - An activation with a retry open and four tries used
     - 4
     - ``cov_activate_tries_max``, ``quiet_soak``
   * - ``c_lrsm_fatal``
     - ``tlr_lrsm_sva``
     - A retry that failed after two retrains
     - 20
     - ``csr_first_escalation``, ``err_retrain_fatal``, ``quiet_soak``
   * - ``c_request_served``
     - ``tlr_rrsm_sva``
     - A retry request received in active
     - 3,400
     - ``case_ack_during_replay``, ``case_idle_retry_quiet``, ``case_link_drop_first_bringup_a`` and 54 more
   * - ``c_rewind_at_activate``
     - ``tlr_rrsm_sva``
     - An activation replay from the peer's expected number
     - 995
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_rewind_target_passed``
     - ``tlr_rrsm_sva``
     - An activation replay from the acknowledge pointer, the peer's number having been acknowledged
     - 1
     - ``cov_rewind_target_passed``
   * - ``c_request_at_activate``
     - ``tlr_rrsm_sva``
     - A retry request inside the window decoded in the activation cycle
     - 2
     - ``cov_request_in_activation``
   * - ``c_req_window_error``
     - ``tlr_rrsm_sva``
     - A retry request outside the window
     - 8
     - ``case_link_drop_bringup_after_link_reset``, ``cov_fatal_clear_meets_event``
   * - ``c_init_window_error``
     - ``tlr_rrsm_sva``
     - A peer's expected number outside the window at activation
     - 7
     - ``cov_fatal_causes_together``, ``cov_init_window``
   * - ``c_window_full``
     - ``tlr_rbuf_sva``
     - The window full
     - 177,667
     - ``cov_request_full_window``, ``err_ack_wrap``, ``err_corrupt_request`` and 10 more
   * - ``c_ack_wrap_full``
     - ``tlr_rbuf_sva``
     - An acknowledge that wraps past the top of the sequence space with the window full
     - 766
     - ``err_ack_wrap``, ``err_init_no_extra_retry_full``, ``err_retrain_first_cycle`` and 3 more
   * - ``c_ack_in_replay``
     - ``tlr_rbuf_sva``
     - An acknowledge that frees entries during a replay
     - 7,454
     - ``case_init_timeout``, ``case_link_drop_first_bringup_a``, ``case_link_drop_mid_flit`` and 29 more
   * - ``c_rewind_in_replay``
     - ``tlr_rbuf_sva``
     - A rewind while a replay runs
     - 1,100
     - ``case_replay_error_after_retrain``, ``cov_activate_tries_max``, ``cov_retrain_link_drop`` and 11 more
   * - ``c_ecc_inject_single``
     - ``tlr_rbuf_sva``
     - A single-bit ECC injection written
     - 4,017
     - ``cov_ecc_write_at_clear``, ``csr_counters``, replay buffer bench
   * - ``c_ecc_inject_double``
     - ``tlr_rbuf_sva``
     - A double-bit ECC injection written
     - 620
     - ``cov_counter_saturation``, ``csr_ecc_double``, ``csr_irq`` and 2 more
   * - ``c_ecc_corrected_replay``
     - ``tlr_rbuf_sva``
     - A single-bit upset corrected during a replay
     - 375
     - ``cov_ecc_write_at_clear``, ``cov_events_together``, ``csr_counters`` and 3 more
   * - ``c_ecc_uncorrectable_replay``
     - ``tlr_rbuf_sva``
     - A double-bit upset read during a replay
     - 66
     - ``cov_counter_saturation``, ``cov_events_together``, ``csr_ecc_double`` and 5 more
   * - ``c_fifo_full``
     - ``tlr_fifo_sva``
     - The replay FIFO full
     - 44,950
     - ``case_replay_error_after_retrain``, ``cov_activate_tries_max``, ``cov_retrain_link_drop`` and 16 more
   * - ``c_down_to_init``
     - ``tlr_init_sva``
     - Link state down to init
     - 780
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_init_to_active``
     - ``tlr_init_sva``
     - Link state init to active
     - 1,007
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_init_to_down``
     - ``tlr_init_sva``
     - Link state init to down
     - 11
     - ``case_init_timeout``, ``case_link_drop_bringup_after_link_reset``, ``case_link_drop_first_bringup_a`` and 3 more
   * - ``c_init_to_retrain``
     - ``tlr_init_sva``
     - Link state init to retrain
     - 16
     - ``case_init_timeout``, ``err_init_timeout_tries``, ``err_init_timeout_write`` and 1 more
   * - ``c_init_to_fatal``
     - ``tlr_init_sva``
     - Link state init to fatal
     - 18
     - ``cov_fatal_causes_together``, ``cov_peer_reset_in_init``, ``quiet_soak`` and 1 more
   * - ``c_active_to_init``
     - ``tlr_init_sva``
     - Link state active to init
     - 99
     - ``case_link_drop_first_bringup_a``, ``case_link_drop_mid_flit``, ``case_reset_skips_phase0`` and 9 more
   * - ``c_active_to_down``
     - ``tlr_init_sva``
     - Link state active to down
     - 306
     - ``case_init_timeout``, ``case_link_drop_bringup_after_link_reset``, ``case_link_drop_first_bringup_b`` and 30 more
   * - ``c_active_to_retrain``
     - ``tlr_init_sva``
     - Link state active to retrain
     - 174
     - ``case_replay_error_after_retrain``, ``cov_retrain_link_drop``, ``csr_counters`` and 11 more
   * - ``c_active_to_fatal``
     - ``tlr_init_sva``
     - Link state active to fatal
     - 98
     - ``case_link_drop_bringup_after_link_reset``, ``case_link_drop_first_bringup_c``, ``case_link_reset_stale_init`` and 24 more
   * - ``c_retrain_to_init``
     - ``tlr_init_sva``
     - Link state retrain to init
     - 176
     - ``case_init_timeout``, ``case_replay_error_after_retrain``, ``csr_counters`` and 11 more
   * - ``c_retrain_to_down``
     - ``tlr_init_sva``
     - Link state retrain to down
     - 4
     - ``cov_retrain_link_drop``, ``quiet_soak``
   * - ``c_fatal_to_down``
     - ``tlr_init_sva``
     - Link state fatal to down (link reset)
     - 107
     - ``case_link_drop_bringup_after_link_reset``, ``case_link_drop_first_bringup_c``, ``case_link_reset_stale_init`` and 20 more
   * - ``c_fatal_retry_exhausted``
     - ``tlr_init_sva``
     - Fatal cause 1
     - 20
     - ``csr_first_escalation``, ``err_retrain_fatal``, ``quiet_soak``
   * - ``c_fatal_req_window``
     - ``tlr_init_sva``
     - Fatal cause 2
     - 8
     - ``case_link_drop_bringup_after_link_reset``, ``cov_fatal_clear_meets_event``
   * - ``c_fatal_ack_range``
     - ``tlr_init_sva``
     - Fatal cause 3
     - 7
     - ``cov_fatal_clear_ack_range``, ``rst_link_reset_after_fatal``
   * - ``c_fatal_init_window``
     - ``tlr_init_sva``
     - Fatal cause 4
     - 3
     - ``cov_fatal_causes_together``, ``cov_init_window``
   * - ``c_fatal_peer_reset``
     - ``tlr_init_sva``
     - Fatal cause 5
     - 69
     - ``case_link_drop_first_bringup_c``, ``case_link_reset_stale_init``, ``case_reset_one_end`` and 19 more
   * - ``c_fatal_ecc``
     - ``tlr_init_sva``
     - Fatal cause 6
     - 9
     - ``cov_counter_saturation``, ``cov_events_together``, ``csr_ecc_double`` and 4 more
   * - ``c_fatal_causes_together``
     - ``tlr_init_sva``
     - Two or more fatal causes in one cycle before the end is fatal
     - 2
     - ``cov_fatal_causes_together``
   * - ``c_init_timeout``
     - ``tlr_init_sva``
     - A non-fresh init timeout
     - 12
     - ``case_init_timeout``, ``err_init_timeout_tries``, ``err_init_timeout_write``
   * - ``c_active_ignores_phase1``
     - ``tlr_init_sva``
     - A phase 1 init flit ignored by an active end
     - 14,119
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_active_phase0_restart``
     - ``tlr_init_sva``
     - A phase 0 init flit sends an active end back to init
     - 99
     - ``case_link_drop_first_bringup_a``, ``case_link_drop_mid_flit``, ``case_reset_skips_phase0`` and 9 more
   * - ``c_fresh_again``
     - ``tlr_init_sva``
     - An end sets its fresh flag again after a fresh init flit
     - 3
     - ``case_link_drop_bringup_after_link_reset``, ``case_link_drop_first_bringup_a``, ``case_link_drop_first_bringup_b``
   * - ``c_holdoff_drops_phase1``
     - ``tlr_init_sva``
     - A fresh phase 1 init flit dropped in a hold-off (cycles counted)
     - 1,669
     - ``case_link_drop_first_bringup_c``, ``case_link_reset_stale_init``, ``case_reset_one_end`` and 19 more
   * - ``c_crc_count_saturated``
     - ``tlr_csr_sva``
     - ``CNT_CRC`` counts an event at 0xFFFFFFFF
     - 4
     - ``csr_counters``
   * - ``c_replay_count_saturated``
     - ``tlr_csr_sva``
     - ``CNT_REPLAY`` counts an event at 0xFFFFFFFF
     - 29
     - ``csr_counters``, ``csr_same_cycle``
   * - ``c_ecc_corr_count_saturated``
     - ``tlr_csr_sva``
     - ``CNT_ECC_CORR`` counts an event at 0xFFFFFFFF
     - 1
     - ``csr_counters``
   * - ``c_ecc_uncorr_count_saturated``
     - ``tlr_csr_sva``
     - ``CNT_ECC_UNCORR`` counts an event at 0xFFFFFFFF
     - 1
     - ``cov_counter_saturation``
   * - ``c_retrain_count_saturated``
     - ``tlr_csr_sva``
     - ``CNT_RETRAIN`` counts an event at 0xFFFFFFFF
     - 1
     - ``cov_retrain_link_drop``
   * - ``c_fatal_count_saturated``
     - ``tlr_csr_sva``
     - ``CNT_FATAL`` counts an event at 0xFFFFFFFF
     - 2
     - ``cov_counter_saturation``
   * - ``c_apb_after_rst_n``
     - ``tlr_csr_sva``
     - An APB transfer starts in the first cycle after ``rst_n``
     - 6
     - ``rst_during_retrain``, ``rst_first_cycle``
   * - ``c_apb_after_link_reset``
     - ``tlr_csr_sva``
     - An APB transfer starts in the first cycle after a link reset
     - 5
     - ``case_reset_one_end``, ``rst_first_cycle``, ``rst_link_reset``
   * - ``c_first_clear_meets_event``
     - ``tlr_csr_sva``
     - A ``FIRST_ERR`` clear in the cycle of a counted event
     - 2
     - ``cov_events_together``, ``csr_same_cycle``
   * - ``c_fatal_clear_meets_event``
     - ``tlr_csr_sva``
     - A ``FATAL_LOG`` clear in the cycle of a new fatal error while the log is held
     - 2
     - ``cov_fatal_clear_ack_range``, ``cov_fatal_clear_meets_event``
   * - ``c_inject_write_at_clear``
     - ``tlr_csr_sva``
     - An APB write of 1 to ``INJ_CRC`` in the cycle the block clears it
     - 1
     - ``cov_inject_write_at_clear``
   * - ``c_ecc_write_at_clear``
     - ``tlr_csr_sva``
     - An APB write of 1 to an ECC injection bit in the cycle the block clears it
     - 1
     - ``cov_ecc_write_at_clear``
   * - ``c_events_together``
     - ``tlr_csr_sva``
     - Events of two or more counters in one cycle
     - 11
     - ``cov_events_together``, ``quiet_soak``
   * - ``c_irq``
     - ``tlr_csr_sva``
     - ``irq`` high
     - 9,319,136
     - ``bring_up``, ``case_ack_during_replay``, ``case_idle_retry_quiet`` and 92 more
   * - ``c_both_retry_open``
     - ``tlr_pair_cover``
     - Both ends with a retry open
     - 30,694
     - ``err_ack_wrap``, ``err_both_directions``, ``err_corrupt_request`` and 11 more
   * - ``c_both_replaying``
     - ``tlr_pair_cover``
     - Both ends replaying
     - 29,058
     - ``case_init_timeout``, ``err_ack_wrap``, ``err_both_directions`` and 13 more
   * - ``c_both_bad_with_retry_open``
     - ``tlr_pair_cover``
     - A bad flit at either end while both retries are open
     - 143
     - ``err_retrain_first_cycle``, ``err_retry_across_wrap``, ``framing_cut`` and 3 more
   * - ``c_request_across_wrap``
     - ``tlr_pair_cover``
     - A retry request reaches an end whose window spans the sequence wrap
     - 241
     - ``cov_request_full_window``, ``err_ack_wrap``, ``err_both_directions`` and 10 more
   * - ``c_p7_through_retrain``
     - ``tlr_pair_props_sva``
     - The oldest owed flit delivered by a count that ran through a retrain
     - 153
     - ``case_init_timeout``, ``csr_counters``, ``csr_irq`` and 5 more
   * - ``c_quiet_late_retry``
     - ``tlr_pair_props_sva``
     - A retry opening in a quiet stretch past a quarter of its settle time
     - 1,957
     - ``case_idle_retry_quiet``, ``case_link_drop_first_bringup_a``, ``case_replay_error_after_retrain`` and 47 more
   * - ``c_retrain_first_cycle``
     - ``tlr_pair_cover``
     - A retrain request answered in the cycle in which it rises
     - 80
     - ``err_retrain_first_cycle``, ``quiet_soak``, ``soak``

The hits of ``c_quiet_late_retry`` are those of the ``.ci/run`` of this state,
and those of ``c_p7_through_retrain`` and ``c_retrain_first_cycle`` of the
``.ci/run`` of Release 1.2. The other rows are from the ``.ci/run`` of the
state before the soak drew its retrain answer delays, which changed the
stimulus of every soak seed, so some of their counts differ now. Every point
was hit in both runs. The tests named for ``c_p7_through_retrain`` come from a
``make test`` run before ``err_retrain_first_cycle`` joined the suite.

Code coverage
-------------

``make test`` builds the top-level testbench and the replay buffer bench with
Verilator's ``--coverage-line --coverage-user``, and every test writes its
coverage file to ``build/tb/coverage`` or ``build/unit_rbuf/coverage``.
``make coverage`` runs ``make test`` and then reports on that run, so the test
lists are simulated once. ``verilator_coverage`` merges the coverage files, and
``scripts/coverage_report.py`` adds up the points of each file in ``rtl/``. The
report is written to ``build/coverage_report.txt``, and
``build/coverage_annotated`` holds the sources annotated by
``verilator_coverage``. A known issue that stops at an assertion leaves no
coverage file, and the report names it.

Verilator 5.052 places its line coverage points on statement blocks and on the
arms of decisions. The report counts them as follows:

- A line is a source line inside the span of a line or branch point. It is
  covered when a point that spans it was hit. These are the same lines that
  ``verilator_coverage --write-info`` lists.
- A branch is one arm of a decision as Verilator reports it: the ``if`` and
  the ``else`` point of an ``if`` (an ``else`` that is not written still has a
  point), each ``else if`` point, each ``case`` item, and the two arms of a
  ``?:`` operator where Verilator keeps one. A ``case`` without a ``default``
  has no point for the values that no item matches.
- Both instances (end A and end B) share their points, and the replay buffer
  bench adds its own hits to the same lines. A line or branch counts as covered
  when any instance in any run reached it.

Expressions and toggles are not measured. ``tlr_top``, ``tlr_crc32_beat``,
``tlr_secded_enc``, ``tlr_secded_dec`` and ``tlr_sram_sp`` hold continuous
assignments and instances only, so they have no points. Their function is
checked by the CRC monitors, by the SEC-DED tests of the replay buffer bench
and by every flit that passes through them.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one point a line, each
with its reason. The report fails on an exclusion without a reason, on one that
matches no point, and on an excluded point that was hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded point
     - Reason
   * - ``tlr_init.v``, ``default`` arm of the link state ``case``
     - The state register only holds the five state codes, which assertion
       ``a_state_range`` checks in every test, so no input reaches the arm.

Results
~~~~~~~

The figures below were measured by ``make coverage`` in the run of
``.ci/run`` on this state: 150 top-level test runs, every one passed, and six
runs of the replay buffer bench, with the one exclusion above.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - ``tlr_tx``
     - 95 of 95
     - 100.0%
     - 61 of 61
     - 100.0%
   * - ``tlr_rx``
     - 107 of 107
     - 100.0%
     - 42 of 42
     - 100.0%
   * - ``tlr_rbuf``
     - 58 of 58
     - 100.0%
     - 33 of 33
     - 100.0%
   * - ``tlr_fifo``
     - 14 of 14
     - 100.0%
     - 15 of 15
     - 100.0%
   * - ``tlr_lrsm``
     - 65 of 65
     - 100.0%
     - 23 of 23
     - 100.0%
   * - ``tlr_rrsm``
     - 37 of 37
     - 100.0%
     - 16 of 16
     - 100.0%
   * - ``tlr_init``
     - 121 of 121
     - 100.0%
     - 52 of 52
     - 100.0%
   * - ``tlr_csr``
     - 149 of 149
     - 100.0%
     - 70 of 70
     - 100.0%
   * - Total
     - 646 of 646
     - 100.0%
     - 312 of 312
     - 100.0%

All 90 cover points of that run were hit, including the five of the
single-cycle corner tests (``c_request_at_activate``,
``c_inject_write_at_clear``, ``c_ecc_write_at_clear``, ``c_events_together``
and ``c_fatal_causes_together``) and ``c_request_across_wrap``.

Full coverage here means that every block and
every decision arm ran at least once. It does not mean that every condition
inside a decision was seen both ways, because expression coverage is not
measured.

Before the closure tests, one branch was not taken (an activation with a retry
open and four tries used) and the cover points showed the behaviours below
without a test. Each now has one.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Behaviour
     - Test
   * - Activation with a retry open and four tries used
     - ``cov_activate_tries_max``
   * - A flit with a reserved type and a good CRC, in each direction
     - ``cov_reserved_type``
   * - A link drop while an end retrains
     - ``cov_retrain_link_drop``
   * - A fresh init flit from a reset peer at an end waiting in init
     - ``cov_peer_reset_in_init``
   * - Fatal cause 4, the peer's expected number outside the window
     - ``cov_init_window``
   * - An activation replay from the acknowledge pointer, the peer's number
       having been acknowledged
     - ``cov_rewind_target_passed``
   * - CRC injection landing on a replayed flit
     - ``cov_inject_crc_replay``
   * - A retry request with the window full and the packer stalled
     - ``cov_request_full_window``
   * - An event counted at the top of ``CNT_ECC_UNCORR``, ``CNT_FATAL`` and
       ``CNT_RETRAIN``
     - ``cov_counter_saturation``, ``cov_retrain_link_drop``
   * - A ``FATAL_LOG.VALID`` clear in the cycle of a new fatal error
     - ``cov_fatal_clear_ack_range``, ``cov_fatal_clear_meets_event``

Two of these tests failed when they were written, and both faults are fixed
in the RTL (closure findings C1 and C2 in the design review table).

``cov_activate_tries_max`` failed because, after a link drop, the end that
replays sent an idle flit carrying its next sequence number ahead of the
activation replay (seed 502: end A sent idle 110 in cycle 2017, then replayed
from 78). The peer took that idle as a lost flit in the replay and, with four
tries used, requested a retrain. The init replay now goes out behind a retry
acknowledge, and assertion ``a_idle_no_replay`` checks in every test that no
idle is chosen while a rewind is pending or a replay runs.

``cov_fatal_clear_meets_event`` failed on its first forged flit, because end A
answered a retry request outside its window with a retry acknowledge. Only a
request that passes the window check is now acknowledged.
``cov_fatal_clear_ack_range`` runs the same register case with an acknowledge
outside the outstanding range as the fatal error, and it reaches the cover
point.

Test time in CI
~~~~~~~~~~~~~~~

CI runs ``make test coverage`` in one invocation, so the test lists are
simulated once, on the build that counts coverage. ``.ci/run`` first builds
that testbench alone with ``make testbench``, while ``make formal`` starts on a
quarter of the cores. It then runs ``make test coverage`` on the finished build
and ``make mutants`` beside the proofs. The mutants run at a lower priority, so
the tests, which have a wall-clock limit, keep their cores, and the mutants
take every core left over. Every line of a stage is printed with the stage's name in
brackets and kept in ``build/ci``, each stage reports its own result at the
end, and CI fails when any of them fails. The README gives the CI time
measured by ``.ci/run``.

Mutants
-------

``make mutants`` checks that the tests notice faults in the RTL. Every row of
``dv/mutants/mutants.tsv`` is a one-line fault, given as the text of a line in
``rtl/`` and the text that replaces it, with the test that must catch it. The
script copies the repository for each row, applies the fault to the copy only
and runs the row's test there, ``MUTANT_JOBS`` rows at a time. Rows are only
appended, and a row leaves the table only when its line is gone or the fault no
longer builds.

A row keeps the line number of its draw, which later edits make stale, so the
fault is placed by its old text. The old text must match exactly one line of
the file, unless the row gives an anchor in its last column. An anchor is text
found on exactly one line of the file, such as the branch or the comment above
the drawn line, and the fault then goes on the first match of the old text
below it. ``scripts/mutant_lines.py`` resolves every row before anything is
built, and the run fails at once when a row matches more than one line without
an anchor, when its anchor is on no line or on more than one, or when two rows
resolve to one line. You can run it alone to see each row's line. A row whose
old text is on no line ends as ``LINE_GONE``. ``scripts/draw_mutants.sh`` skips
the lines of the rows already drawn and gives a new row whose text is not unique
the nearest line above it whose text is on no other line as its anchor.

Each copy is built with the flags of ``make test`` and through its object cache
(``ccache`` in ``build/ccache``), with one object per generated file. The
precompiled header is taken from the cache too, unchanged, so the files
compiled against it hit the cache. A mutant therefore compiles again only the
one to three generated files that its changed line touches, and Verilator's own
run is most of its build. A change that adds or removes a variable of the model (M32)
changes the model's header, on which every generated file depends, so that row
compiles the whole model. The seeds of a row's test run two at a time, and no
seed is started after the first failure, which already kills the mutant.

The test column names either a test of the simulation lists or a SymbiYosys
task, written ``formal:FILE:TASK`` with a ``.sby`` file of ``dv/formal`` (for
example ``formal:tlr_fv_pair.sby:bmc``). The task runs on the mutated copy at
``SEQ_W = 4``, ``WINDOW = 4`` as in ``make formal``. A reach task cannot be
named, because its witness trace would count as a kill for every mutant.

Each row ends with one verdict.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Verdict
     - Meaning
     - Run passes
   * - ``KILLED``
     - The test failed on a check, an assertion or the cycle watchdog, or the
       formal task failed an assertion with a counterexample trace
     - yes
   * - ``PROVED``
     - The mutant survived its test, and its proof in
       ``dv/mutants/equivalent.tsv`` passed in this run
     - yes
   * - ``SURVIVED``
     - The test or the formal task passed
     - only for a row in ``dv/mutants/waivers.tsv``
   * - ``SURVIVED_TIMEOUT``
     - The simulation ran past ``MUTANT_TIME_LIMIT`` (3,600 s by default)
     - only for a waived row
   * - ``PROOF_FAILED``, ``PROOF_UNDECIDED``
     - The proof found a difference, or it timed out, crashed or could not find
       a tool or a file
     - no
   * - ``FORMAL_TIMEOUT``, ``FORMAL_ERROR``
     - The formal task timed out or ended in an error
     - no
   * - ``NOT_BUILT``, ``LINE_GONE``, ``NO_TEST``
     - The copy did not build, the old text is no longer in the file, or the
       test is in no list or names no task that can kill
     - no

A row listed as equivalent that its test kills also fails the run, because the
table and the proof then disagree. You can run some rows with ``MUTANT_IDS``
(for example ``MUTANT_IDS="M11 M32"``) or the rows of some units with
``MUTANT_UNITS``. ``MUTANT_TEST`` runs every selected row against one test in
place of its own.

Equivalent mutants
~~~~~~~~~~~~~~~~~~

A mutant that no test can kill may be equivalent to the original RTL.
``dv/mutants/equivalent.tsv`` gives each such row the command that proves it and
the reason it holds. ``make mutants`` runs the command from the unmutated
repository whenever the row survives its test, so an edit elsewhere in the unit
that breaks the equivalence fails the row even though the mutated line has not
changed. Both proof scripts exit 0 when the proof passes, 1 when they find a
difference and 2 when they cannot decide, and both read the SRAM macro
libraries from ``FLOW_HOME``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Script
     - Method
   * - ``scripts/mutant_reset_proof.sh``
     - A miter of the whole mutated unit against the original, with reset
       asserted in the first cycle and the SRAM macros cut out, checked by ABC
       ``scorr``, then by interpolation (``int``, five minutes at most) and
       ``pdr`` side by side, taking the first decision and only a proof from
       interpolation. A miter that ``scorr`` leaves without registers is
       decided by one SAT call.
   * - ``scripts/mutant_eqy.sh``
     - eqy with SAT induction, cutting both units at matching registers. It
       cannot see that a changed reset value is overwritten before use.

M11, M26 and M30 are proved by the reset miter. M11 was first proved with eqy,
but eqy splits ``tlr_rbuf`` into 15,114 partitions and had not checked the first
of them after ten minutes, so the cheaper proof is run instead.

The table gives the proofs of the ``make mutants`` step of one ``.ci/run``
on three cores, on the 8-core machine shared with layout runs, when
interpolation still ran alone for two minutes before ``pdr`` started. M30 is
closed by interpolation, M26 by ``pdr``, and M11 by the SAT call after
``scorr`` has removed every register. With the two engines side by side, M11
took 88 s and M26 672 s (519 s of it in ``pdr``) in one ``make mutants`` run of
the rows of ``tlr_rbuf``, ``tlr_init`` and ``tlr_csr`` with two jobs at low
priority, beside layout runs that kept the load average near 20 on the 8
cores. In a later run with three jobs at a load average near 14, M11 took 76 s,
M26 537 s and M30 56 s, closed by interpolation.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Test (survived)
     - Proof
     - Result
     - Proof time (s)
   * - M11
     - ``tlr_rbuf``
     - ``bring_up``
     - ``scripts/mutant_reset_proof.sh M11``
     - PASS
     - 121
   * - M26
     - ``tlr_rbuf``
     - ``err_random``
     - ``scripts/mutant_reset_proof.sh M26``
     - PASS
     - 645
   * - M30
     - ``tlr_tx``
     - ``bring_up``
     - ``scripts/mutant_reset_proof.sh M30``
     - PASS
     - 23

The wrap mutant
~~~~~~~~~~~~~~~

M32 replaces the window check of ``tlr_rrsm`` (``outside_window``) by a plain
comparison, ``(seq < low) || (seq > high)``, without the modulo arithmetic. It
gives the same answer as the original while ``ack_ptr`` is not above
``wr_ptr``, so it goes wrong only when the outstanding flits span the wrap of
the sequence numbers. That happens every 256 flits in the released build and
every 16 at ``SEQ_W = 4``. A retry request inside such a window is then neither
acknowledged nor replayed, and the end declares fatal cause 2 (retry request
outside the window). An activation whose peer number lies inside such a window
ends in fatal cause 4 in the same way.

The first four results below were measured by ``make mutants``. The first was
run with ``MUTANT_IDS=M32`` when the row still named ``err_ack_wrap`` and the
test damaged one flit at the wrap, and the second with ``MUTANT_IDS=M32`` and
``MUTANT_TEST=err_ack_wrap`` once it damaged both. The third was run with
``MUTANT_TEST`` naming the formal task and the fourth with
``MUTANT_IDS="M11 M26 M30 M32"``. The simulation times include the build of the
mutated testbench. The last row was run by hand on the testbench that
``make mutants`` built for M32, with the seeds and plusargs of the lists, before
``err_ack_wrap`` damaged both flits.

.. list-table::
   :header-rows: 1
   :widths: 40 42 18

   * - Test or task
     - Result on M32
     - Time (s)
   * - ``err_ack_wrap`` (seed 124), damaging flit 0 only
     - passes, so M32 survives
     - 723
   * - ``err_ack_wrap`` (seed 124), damaging flits 255 and 0
     - fails on ``a_rewind_start`` at end A, time 4079, so M32 is killed
     - 1,098
   * - ``pair_bmc`` of ``make formal`` (``formal:tlr_fv_pair.sby:bmc``),
       depth 36
     - passes, so M32 survives
     - 154
   * - ``err_both_directions`` (seeds 111 and 112), the row's earlier test
     - fails on ``a_rewind_start`` in cycles 3379 and 3349, so M32 is killed
     - 717
   * - The 84 entries of ``tests.list``, ``tests_error.list`` and
       ``tests_cases.list``
     - 18 fail and 66 pass (see below)
     - not timed

All 18 failures are assertions of ``tlr_rrsm_sva``, which checks the window
with its own integer arithmetic: ``a_rewind_start`` in ``err_random``,
``err_random_burst``, ``err_both_directions``, ``err_spurious_request``,
``err_request_window_held`` (seeds 182 and 183) and ``framing_cut``, and
``a_rewind_seq`` or ``a_init_ack`` in ``err_init_no_extra_retry_drop`` (seeds 171
and 173), ``err_init_no_extra_retry_retrain`` and
``err_init_no_extra_retry_full``. Each fired after the sequence numbers had
wrapped, the earliest in cycle 3349. The tests that wrap the numbers with a
full window but damage no flit (``window`` and ``one_way``) pass, as they must,
because only a retry request or an activation meets the changed check.

The earlier ``err_ack_wrap`` survived M32 although it aimed at flits at the
wrap. It asked the channel to damage flit 255 and, 800 cycles later, flit 0,
with ``corrupt_seq``, which replaces the pending request, so the second request
replaced the first before flit 255 was sent. Only flit 0 was damaged (one
recovery sample), and by the time its retry request was checked ``ack_ptr`` had
reached 0, so the window no longer spanned the wrap. The test now damages both
flits (see `Corner cases of the requirements`_), and B's request for flit 255
reaches A with its window from 255 to 62. With the assertions' stop turned off
(``+verilator+error+limit+1000``) the reference model fails it as well, on end
A fatal from cycle 2043 with no cause, reported in cycle 2074. The row first
named ``err_both_directions``, which kills M32 in its second round, when flit
230 of each end is damaged while the full window runs past 255. It now names
``err_retry_across_wrap``, which kills it earlier.

``err_retry_across_wrap`` adds both requests to the channel, so flit 255 is
damaged twice and flit 0 three times in each direction, and each end takes two
retry requests for 255 while its window runs from 255 past 0. It was run by
hand on a copy with the M32 row applied, built by ``scripts/run_tests.sh`` in
that copy, and then with the testbench binary of that copy and
``+verilator+error+limit+1000``, which lets the simulation go on after an
assertion fails. In the second run the reference model alone decides, through
its check of fatal causes.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Test on M32
     - First assertion
     - Reference model, assertions not stopping
   * - ``err_retry_across_wrap`` seed 191
     - ``a_rewind_start`` at end B, time 3293
     - fails: end A fatal from cycle 1650 with no cause, reported in cycle 1681
   * - ``err_retry_across_wrap`` seed 192
     - ``a_rewind_start`` at end A, time 3273
     - fails: end A fatal from cycle 1640 with no cause, reported in cycle 1671
   * - ``err_retry_across_wrap`` seed 193
     - ``a_rewind_start`` at end A, time 4265
     - fails: end A fatal from cycle 2136 with no cause, reported in cycle 2167
   * - ``err_both_directions`` seed 111
     - ``a_rewind_start`` at end B, time 3379
     - fails: end B fatal from cycle 1693 with no cause, reported in cycle 1724
   * - ``err_random`` seed 101
     - ``a_rewind_start`` at end B, time 18543
     - fails: end B fatal from cycle 9275 with no cause, reported in cycle 9306
   * - ``err_ack_wrap`` seed 124, damaging flit 0 only
     - none
     - passes

Times are simulation time units, two to a clock cycle. The mutant table was
not changed by this run, and ``make mutants`` was not run on it.

``make mutants`` with ``MUTANT_IDS=M32`` was then run on the row naming
``err_retry_across_wrap``. All three seeds failed ``a_rewind_start`` at the
times above (3293, 3273 and 4265), each after 2 s of simulation, so the row is
killed. The build took 1,176 s of the row's 1,182 s, with two build jobs at low
priority beside layout runs, because the mutant removes variables of the model
and so every generated file is compiled again. With the precompiled header
kept in the build, the same row took 500 s (build 498 s) in a later run at a
lower load, and stopped after the first two seeds had failed.

No task of ``make formal`` kills M32. ``pair_bmc`` cannot do so at any depth,
because the pair harness checks P1, P3 and P6 only while neither end is fatal,
and a request or activation that the mutant judges differently leads to a
false fatal error two cycles later, before it can change a delivery. Its
numbers also cannot wrap within 36 cycles, since the first flit is delivered at
step 33 and a wrap needs 16 flits of four beats. A deeper run of ``pair_bmc``
was therefore not made. A harness that kills M32 must reach the
wrap with a retry outstanding and fail on a fatal error in a trace that should
recover, as ``p6_no_fatal`` of the quiet harness does.

Deliberate test bugs
--------------------

A deliberate test bug is a fault placed by hand in a copy of the repository,
never in the product, to show that a check catches it. The copy is built by
``scripts/run_tests.sh`` in the copy, and the tests run there with the seeds
and plusargs of their lists. The retrain exit on ``phy_retrain_done`` only
(see `Retrain answered in the request's first cycle`_) and the missing
timeout reissue (see `Formal properties`_) are given in their sections.

.. list-table::
   :header-rows: 1
   :widths: 24 36 14 26

   * - Deliberate test bug
     - Change on the copy
     - Test and seed
     - Result
   * - Retrain request not gated in reset
     - ``tlr_lrsm`` drives ``phy_retrain_req`` straight from its register
       again (``assign phy_retrain_req = retrain_req_reg;``)
     - ``rst_during_retrain`` 310
     - fails in cycle 1992, the first reset cycle of A: ``end A reset cycle 1:
       phy_retrain_req high with rst_n low``
   * - Retry request stamped from a stale expected number
     - ``tlr_tx`` stamps every retry request, number and acknowledge, from a
       register that loads the expected number while the link is not active
       and when a retry request is chosen
     - ``err_random`` 102
     - fails in cycle 1808 at B's first request: ``ref_b: retry request for 0,
       expected receive number 49``
   * - The same
     - The same
     - ``soak`` 1002
     - fails in cycle 776 at B's first request: ``ref_b: retry request for 0,
       expected receive number 44``
   * - The same
     - The same
     - ``err_random`` 101
     - fails in cycle 4291 at B's first request, with ``ref_b: ack 255
       acknowledges past the last delivered flit 123`` ahead of ``ref_b: retry
       request for 0, expected receive number 124`` on the same flit
   * - The same
     - The same
     - ``err_random_burst`` 103, ``err_both_directions`` 111 and 112,
       ``err_corrupt_request`` 121, ``err_repeated_requests`` 125,
       ``err_request_in_replay`` 126, ``err_spurious_request`` 133,
       ``err_request_window_held`` 181 and 182, ``soak`` 1003 and 1005
     - each fails at the first retry request, 110 to 209 flits behind, on the
       same two checks of the same flit
   * - Retry request stamped two flit boundaries early
     - ``tlr_tx`` stamps every retry request, number and acknowledge, from the
       expected number of two flit boundaries earlier
     - ``err_both_directions`` 112, ``err_request_window_held`` 182, ``soak``
       1003
     - fail at the first request on the model's retry request check, two
       flits behind (cycle 1094 in seed 112: ``ref_a: retry request for 142,
       expected receive number 144``), and the check against the last
       acknowledge sent fails the same flit
   * - The same
     - The same
     - ``err_random`` 101 and 102, ``err_random_burst`` 103,
       ``err_both_directions`` 111, ``err_corrupt_request`` 121,
       ``err_repeated_requests`` 125, ``err_request_in_replay`` 126,
       ``err_spurious_request`` 133, ``err_request_window_held`` 181,
       ``soak`` 1002 and 1005
     - each fails at the first request, in cycles 1105 to 4291, on the check
       against the last acknowledge sent, because the request names the
       number that its end has already acknowledged (cycle 1628 in seed 125:
       ``ref_b: retry request for 150, last ack sent 150``)

The reference model checks the number of every retry request that an end sends
in two ways. It lets the number trail the end's expected number by the
deliveries since the previous flit started, plus one, because the
specification lets a PHY stall hold a request that was stamped at its flit
boundary (section *Retry*). It also fails a request whose number is not after
the last acknowledge carried by a flit that the same end sent before it. The
request's number and every acknowledge are stamped from the expected number,
which never falls, so a request can never name a number that its end has
already acknowledged. A number 1 to ``WINDOW`` + 1 ahead of that acknowledge
passes, because the peer cannot send more than ``WINDOW`` flits past the last
acknowledge it has heard. The history of acknowledges starts again at a reset
and at a link reset, where the expected number returns to 0 and ``ack_valid``
is cleared. It is kept through a retrain and an init exchange, because they
keep the expected number. The message names the end, the request's number and
the last acknowledge sent, for example ``ref_b: retry request for 150, last ack
sent 150``.

The first stale-number bug shows that the trail allowance still fails a request
that trails by more. At activation the register holds 0,
so the first request of every run carries 0 with ``ack`` 255, 44 to 209 flits
behind, and its header is consistent, so no assertion on the header fires. When
the request is more than ``WINDOW`` flits behind, the model's acknowledge check
reports the same flit first. A first form of the copy loaded the register only
when a request was chosen, so the first request carried the register's random
start value. The same 14 runs failed on the model there too, six of them on
the retry request check alone with the number 11 to 42 flits behind (``soak``
1005 at 198 with 209 expected). In the other eight the random number lay ahead
of the expected one or more than ``WINDOW`` behind it, and the acknowledge
check and the retry request check both failed on the first request.

The second stale-number bug stamps the request from the expected number of two
flit boundaries before its own. The model fails all 14 runs at the first
request. In 11 of them the request stays within the trail allowance, because a
delivery came after the previous flit started, and names the number that the
same end's last acknowledge had already covered, so only the check against the
last acknowledge sent fails it. In the other 3 the request trails by two with
no delivery since the previous flit started, and both checks fail the same
flit. The copy was built by ``scripts/run_tests.sh`` and run through it with a
list of these 14 entries, so the cycle watchdog, not wall-clock time, would
have ended a run that hung. Each run ended within 2 s of wall-clock time.

Before the check against the last acknowledge sent was added, the model caught
this bug in the same 3 runs only. In 10 of the others the peer declared fatal
cause 2 on a request one below its ``ack_ptr``, which the model allows because
it saw a request outside the window, and the runs failed only on the tests'
own checks or hung with both ends fatal. ``err_corrupt_request`` passed. Those
runs were made with the copy's testbench binary and stopped after 60 to 150 s
of wall-clock time. The first stale-number bug was not run again with the new
check.

Gaps
----

These rules of the specification have no test that reaches them and no cover
point. Where the table of simultaneous events names an assertion, that
assertion checks the rule in every test if the case occurs.

- An APB write of 1 to ``INJ_ECC_DOUBLE`` in the cycle the block clears it.
  ``ecc_write_wins`` checks it if it occurs.
- Events of other classes in one cycle than ECC corrected with ECC
  uncorrectable, and fatal causes in one cycle other than 4 with 5.
- An uncorrectable word in a lane other than 0 of beat 0. The whole beat,
  header included, then goes out as zeros, but the reference model and the CRC
  monitor accept a zeroed header only from a zeroed lane 0, so the tests place
  such words in lane 0.

The specification does not say how an end in init that has heard its peer
treats a retry request that arrives before the end has sent its ``phase`` 1
flit. ``cov_request_in_activation`` meets this case in its phase 1 rounds, and
the RTL leaves the request unserved and replays from the peer's expected
number.
