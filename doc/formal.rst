Formal proofs
=============

SymbiYosys proves the retry properties of Turangi-LLR on the reduced build
(``SEQ_W = 4``, ``WINDOW = 4``). Eight harnesses in ``dv/formal`` drive the RTL.
The receive harness holds ``tlr_rx`` alone, the buffer harness holds
``tlr_rbuf`` alone, the FIFO harness holds ``tlr_fifo`` alone, the end harness
holds one ``tlr_top`` whose peer sends flits with any header, good or
corrupted, and the pair harness holds two
``tlr_top`` instances back to back through a channel that can drop or corrupt
any flit in either direction. The quiet harness holds the same pair, lets the
channel fail only for a short period after the link comes up and then keeps it
quiet. It replaces the CRC and ECC units and the SRAM macros with small models
(see below), so that the proof reaches the delivery bound. The deep harness
holds the same pair with the same models, lets the channel fail from reset for
as long as the solver chooses and lets both packers offer flits. The
marked-flit harness holds the same pair with the same models and proves P1
without a depth bound. The other harnesses use every RTL unit as it is.

The pair, quiet, deep and marked-flit harnesses build their ends from one
module, ``tlr_fv_two_end``. It holds the two ``tlr_top`` instances, the channel
of each direction, the APB programming, and the counts of packer beats,
accepted flits and deliveries. Each harness drives the packers' offers and
payloads, the faults, the PHY stalls and the retrain answers, gated as its
environment requires. The marked-flit harness also binds ``tlr_fv_mark_end``
to both ``tlr_top`` instances. That checker holds the invariants that name one
end only, such as the replay stream and packer beat counts and the zero
payload bits.

Every property is also written as concurrent SVA and runs in every
simulation of ``make test``. ``dv/checkers/tlr_props_sva.sv`` is bound to ``tlr_top`` and
``dv/checkers/tlr_pair_props_sva.sv`` is bound to the testbench, where both ends
are visible.

Running the proofs
------------------

You run the CI tasks with ``make formal``, which calls ``scripts/formal.sh``.
The script runs the tasks in parallel, as many at a time as ``nproc`` reports
(set ``FORMAL_JOBS`` to change this), prints a line as each task starts and
ends, and then prints the proof table. It exits non-zero when any task fails,
times out, ends undecided or cannot run. Each ``.sby`` file holds the depth and
the time limit of its tasks (900 s for the CI tasks, 1,200 s for the quiet
harness). Results go to
``build/formal``, one folder per task, with the counterexample trace of a
failing task in its ``engine_0`` folder.

Tasks that take longer than about ten minutes on one core are kept out of CI.
You run them with ``make formal-deep``, which calls the same script with
``FORMAL_SET=deep`` and writes to ``build/formal-deep``. The deep tasks have
time limits of 4,200 s (``deep_p7``), 3,600 s (``deep_bmc`` and
``deep_p7_burst``) and 1,800 s (the others), and the same rule applies, so a
task that reaches its limit fails. The script rejects an unknown
``FORMAL_SET``. The P7 tasks of the deep harness are in the deep set, because
``deep_p7`` needs far longer than a CI task may take and its reach task only
makes sense beside it. The exception is ``deep_p7_answer``, which takes under
a minute and runs in CI, because it guards the repair of the hang that it
found. The two-part proof of P7 runs in CI.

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
     - marked-flit, pair, and deep
     - induction (A to B and B to A), bounded at depth 36 (pair), bounded at
       depth 60 (deep)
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
     - quiet
     - bounded, depth 85, after at most 12 failing cycles
     - ``a_p6_delivery``
   * - P7. Once the channel is quiet, after a failing period of any length, the
       oldest flit owed to each end is delivered within 80 cycles (100 with the
       shorter timeouts of the P7 tasks), or an end is fatal.
     - deep, marked-flit and response
     - not proven (``deep_p7`` at depth 212 did not finish, see Deadlock
       freedom; of the two-part proof the invariants are proved by induction
       and the two response stages are bounded at 48 cycles from any state
       that meets them, but a chain of stages is bounded only if the retries
       stop succeeding without a delivery, which two attempts with a
       quiet-age check did not show, see P7 in two parts)
     - ``a_p7_response``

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

P6 measures the age of the oldest flit that end A has accepted and end B has
not yet delivered, counting only quiet cycles. A flit accepted before the
channel turned quiet is therefore owed from the first quiet cycle, and a later
flit from its acceptance. Each delivery on B's ``m_rx`` must carry the sequence
number of the next flit owed, so the count of deliveries stands for the oldest
flit. The task also asserts that neither end turns fatal.

In the quiet harness both ends come up through the init exchange with no
fault. From the first cycle in which both are active, the channel may drop or
corrupt any flit in either direction and the PHY may stall either end, for at
most 12 cycles. The solver also chooses whether the failing period ends
sooner. After it, the channel is quiet for good. Only end A's packer offers
flits. The harness is symmetric, so the same proof holds for B to A with A's
packer idle.

The ends become active at step 19, so the channel is quiet from step 31 at the
latest. At depth 85 every trace holds at least 53 quiet cycles, which covers
the bound of 48 for every flit accepted before step 36. The assertion
``p6_horizon`` checks that every trace has more than 48 quiet cycles at its last
step, so a later activation fails the task instead of weakening it. The depth
leaves 4 cycles (one flit) for the activation to move.

The reach task ``quiet_reach`` finds a flit that A accepts in the failing
period, that B finds missing in the quiet period and that B delivers from A's
replay at step 46.

The quiet tasks run ``abc scorr; dc2; bmc3 -c``. ABC first merges the
registers that are equivalent in every reachable state, which leaves 734 of the
4,685 register bits, and then unrolls with the CaDiCaL solver.

Other engines and one smaller harness were tried for ``quiet_bmc`` on this
state, and none was faster, so the task is unchanged. Each ran on one core
beside two other proofs and the layout runs, so the times below compare only
roughly.

.. list-table::
   :header-rows: 1

   * - Engine
     - Time to step 64 (s)
     - Outcome
   * - ``abc scorr; dc2; bmc3 -c``
     - 30
     - all 85 steps in 336 s
   * - ``scorr -F 4`` in place of ``scorr``
     - 22
     - all 85 steps in 368 s, 698 register bits left
   * - ``scorr -F 2`` in place of ``scorr``
     - 39
     - stopped at step 67
   * - ``bmc3`` with its own solver
     - 81
     - stopped at step 76 after 456 s
   * - ``bmc3 -g`` (Glucose)
     - 40
     - stopped at step 75
   * - ``bmc3 -s`` (Satoko)
     - 73
     - stopped at step 65
   * - ``orpos`` before ``bmc3 -c``, one output for all assertions
     - 89
     - stopped at step 66
   * - ``smtbmc yices``
     - over 69
     - stopped at step 45 after 69 s
   * - ``btor btormc``
     - over 80
     - stopped at step 39 after 80 s

The smaller harness kept eight acceptance stamps in place of sixteen, with an
assertion that no more than seven flits are owed, which left 671 register bits
and 3,840 gates in place of 734 and 4,223. Run beside the unchanged task, it
took 412 s (349 s of processor time) against 407 s (341 s).

The longest wait found is 44 cycles, so the bound of 48 has a margin of 4
cycles. These runs used an earlier form of the task, with a tag in each payload
and without the sequence check, which does not change what the ends do, and
the RTL before the init replay got its retry acknowledge, which starts the
first flit after activation one cycle later. The margin was not measured again
on the present RTL, on which the task passes at the bound of 48. With a
bound of 43 it fails at step 76. In that trace end B's
retry request is lost in the failing period, B waits ``RETRY_TIMEOUT`` before
it asks again, A replays four flits, and the third of them, accepted early in
the quiet period, reaches B's ``m_rx`` 44 cycles after it was accepted. A
run with a bound of 44 passed every step up to 78 and was then stopped, so no
wait longer than 44 cycles ends within that depth.

Deadlock freedom
~~~~~~~~~~~~~~~~

P7 states deadlock freedom as a response that holds however long the channel
failed. This section covers the bounded P7 tasks of the deep harness, and P7
in two parts below covers a proof split into invariants and a response from
any state that meets them. In the deep harness the channel can drop or
corrupt any flit in either direction, the PHY can stall either end and
``phy_retrain_done`` can come late,
from the first cycle after reset. Faults can therefore hit the first init
exchange. The channel turns quiet for good in a cycle that the solver chooses,
so the failing period can be long enough for four lost requests, a retrain and
a failed non-fresh init exchange. Both packers offer flits tagged as in the
pair harness, and the P1 checks of the pair harness run at both ends.

For each direction a counter holds the number of quiet cycles for which the
oldest flit owed has waited. It starts at the latest of the first quiet cycle,
the flit's acceptance and the delivery of the flit ahead of it, and it clears
when the flit is delivered. P7 asserts that the counter stays below the
response bound while neither end is fatal. P1 checks every delivery for its
number and tag, so the count of deliveries names the oldest flit owed.

The response bound is set by counting cycles. With the pair harness's
``RETRY_TIMEOUT`` of 16, a request sent on a quiet channel is answered before
it times out, and the longest recovery that a quiet channel can still have to
finish starts with the fourth request of a retry lost just before the channel
turns quiet. The end waits ``RETRY_TIMEOUT``, retrains, and exchanges three
init flits with its peer, which then sends a retry acknowledge and the
replayed flit. That takes about 61 cycles, plus up to four at each flit
boundary, and the bound was set to 80.

With the timeouts of the pair harness, the shortest failing period that
reaches a retrain and its init exchange, followed by the bound of 80 cycles,
needs a depth of about 200, far beyond what the solver reaches. The P7 tasks
therefore program the shortest settings with which the harness's channel still
recovers, which shortens the time the property needs without changing what it
says.

.. list-table::
   :header-rows: 1

   * - Setting
     - P7 tasks
     - Reason
   * - ``RETRY_TIMEOUT``
     - 8
     - The specification forbids only 0. With 7 or less, one lost flit on an
       otherwise quiet channel can end in a retrain, because the repeated
       requests of both ends keep rewinding each other (``deep_p7_single``
       fails at steps 74, 75 and 76 with 5, 6 and 7). With 8 it passes at
       depth 100.
   * - ``INIT_TIMEOUT``
     - 28
     - The specification forbids only 0. A non-fresh exchange on the quiet
       channel took 21 and 25 cycles in the traces found. With 24 the
       exchange after a retrain can time out and the end retrains again
       (``deep_p7_burst`` without P7 and with its faults from step 40 fails
       at step 121). With 28 the same check passes at depth 150.
   * - ``HOLDOFF_RESET``
     - 16
     - The specification asks for at least the two one-way channel delays plus
       16 cycles, and the harness's channel has no delay. PHY stalls lengthen
       the delay in the failing period, but the only reset is the first cycle,
       when the channels are empty.
   * - Response bound
     - 100
     - Three timeouts in the quiet period, see below

While the channel fails, the PHY of the P7 tasks answers a retrain request in
any cycle of the request, the first included. In the quiet period it answers in
the request's first cycle. The burst of ``deep_p7_burst``, ``deep_p7_reach``
and ``deep_p7_answer`` has no PHY fault, so there every request is answered in
its first cycle.

A ``RETRY_TIMEOUT`` of 8 is shorter than the round trip of a request and its
replayed flit (about 19 cycles), so a request sent in the quiet period can time
out as well, above all when both ends retry at once and their requests keep
rewinding each other. ``deep_p7_burst`` with the bound of 72 that the count
above gives for a timeout of 8 fails at step 127. In its trace the channel
turns quiet at step 54 after B's second request was lost, both ends then retry,
B's third and fourth requests time out on the quiet channel, B retrains at step
84, and A's oldest flit is still owed 72 quiet cycles after step 54. The bound
of the P7 tasks therefore allows three requests to time out in the quiet
period, each with its flit of 4 cycles, ahead of the 64 cycles of the count:
3 × (8 + 4) + 64 = 100.

With the hold-off of 16 cycles the ends become active at step 30. In a trace
of ``deep_p7_burst`` with its faults from step 40, end B sends its first retry
request 6 cycles later, asks again every 12 cycles and raises
``phy_retrain_req`` 52 cycles after the faults started. The non-fresh exchange
that follows takes about 25 cycles. A failing period that starts at activation
therefore reaches a retrain at step 82 and its exchange ends by about step 112.
A depth of 212 holds that, followed by the whole bound of 100 cycles.

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - What it shows
   * - ``deep_p7``
     - bounded, depth 212
     - P7 and P1 at both ends with the settings above, faults of every kind
       from reset
   * - ``deep_p7_reach``
     - reach, depth 140
     - An end retrains, and a flit that has been owed in the quiet period
       since before the retrain ended is delivered once both ends are active
       again, so the response window of ``deep_p7`` can hold a retrain. It
       uses the faults of ``deep_p7_burst`` from step 32, so every trace that
       it finds is also a trace of ``deep_p7``.
   * - ``deep_p7_single``
     - bounded, depth 100
     - One lost or corrupted flit, with no stall, costs no retrain and no
       fatal error
   * - ``deep_p7_burst``
     - bounded, depth 184
     - From step 32 every flit from A to B is corrupted and every flit from B
       to A dropped, until an end asks for a retrain or the solver turns the
       channel quiet. No end retrains twice or turns fatal, and P7 holds with
       the bound of 100. Every trace of this task is also a trace of
       ``deep_p7``.
   * - ``deep_p7_answer``
     - bounded, depth 100
     - The burst of ``deep_p7_burst``, from step 40. No end stays in the
       retrain state for a second cycle after its ``phy_retrain_req`` has
       fallen.

``deep_p7_single``, ``deep_p7_burst`` and ``deep_p7_answer`` send zero
payloads and leave out P1. Each checks only the assertions named here, and the
first two also check that no injection is requested.

``deep_p7_answer`` found a hang in the RTL before the repair described in the
specification (see Link state). End B raised ``phy_retrain_req`` at step 92
while its link was still active, and the PHY pulsed ``phy_retrain_done`` in
the same cycle. From step 93 B was in the retrain state with
``phy_retrain_req`` low, so no further answer could come, and it stayed there
(a longer run followed it to step 135). The end now leaves the retrain state
once the request has fallen, and the task passes. It runs ``abc bmc3`` without
the register merging of the other deep tasks, because after the repair ABC's
``scorr`` reduces the whole task to a constant and ``bmc3`` then stops with an
error on a network without registers. The quiet and deep harnesses other than
the P7 tasks still answer in the first cycle, but none of their tasks is deep
enough to reach a retrain in a quiet cycle.

``deep_bmc`` checks P1 at both ends and P7 on every trace of 60 cycles from
reset, with the timeouts of the pair harness and no hold-off. No wait can
reach 80 cycles within that depth, so the task is a bounded proof of P1 alone.
It extends the 36 cycles of ``pair_bmc`` to 60, with both packers and faults in
every cycle, under the CRC, ECC and SRAM models of the quiet harness.

With ``WINDOW = 4`` and no faults, B's first delivery comes at step 31 and
later ones about every 4.5 cycles. The earliest delivery after the 4-bit
sequence numbers wrap is therefore at step 111, and two full wraps (32 flits)
need about 175 cycles. ``deep_bmc`` covers no wrap. Two reach tasks show that
the deep harness reaches a wrap. They hold off faults until B has delivered a
set number of flits, so every trace that they find is also a trace of
``deep_bmc``.

- ``deep_wrap`` allows no faults and finds B delivering A's 17th flit, the
  second flit numbered 0, at step 111. The task reports the witness at step
  112.
- ``deep_retry`` allows faults once B has delivered 16 flits. It finds A's
  17th flit corrupted at step 105, B's retry request for it decoded at A 12
  cycles later, A's replay and B's delivery of the flit at step 129. The task
  reports the witness at step 130.

The tasks ``early`` and ``pdr`` of ``tlr_fv_deep.sby`` are earlier attempts
at P7 (see Results). They are not part of any task set.

P7 in two parts
~~~~~~~~~~~~~~~

A single bounded run cannot hold a failing period of any length followed by
the whole response bound, so P7 is split in two. The first part proves
invariants that every state reached from reset meets, whatever the channel
did. The second part starts from any state that meets them, keeps the channel
quiet and checks the response in two short stages. Every state in which the
channel turns quiet for good is reached from reset, so it meets the
invariants. Both parts use the settings of the P7 tasks: ``RETRY_TIMEOUT`` 8,
``INIT_TIMEOUT`` 28 and a hold-off of 16 cycles.

The first part is the task ``mark_control`` (task ``control`` of
``tlr_fv_mark.sby``). It runs the marked-flit harness with both directions
followed (``MARK_AB`` and ``MARK_BA`` set), the settings above and
``CONTROL`` set, which binds ``tlr_fv_control`` to both ``tlr_top``
instances. The harness itself holds the invariants that need both ends or
its fatal flag. Faults of every kind are allowed from reset, the PHY answers a
retrain in any cycle of the request, its first included, and both packers
offer. The task closes by k-induction at depth 4 with bitwuzla.

.. list-table::
   :header-rows: 1

   * - Invariant
     - What it holds
   * - ``i_tries``, ``i_retrains``
     - At most 4 tries and 2 retrains are counted.
   * - ``i_retry_timer``
     - A running retry timer is at most ``RETRY_TIMEOUT`` and has a retry
       open.
   * - ``i_retry_closed``, ``i_retry_pending``
     - With no retry open, the try count is 0 and no acknowledge or request
       is pending. A pending request has a try left and no running timer.
   * - ``i_retry_live``
     - An active end whose retry is open and not halted has its retry timer
       running, a request pending, a retrain requested or its activation under
       way, so the retry cannot wait with nothing to end it.
   * - ``i_halt``
     - A halted retry machine has turned the link fatal or does so in the
       next cycle.
   * - ``i_init_timer``
     - The init timer is below ``INIT_TIMEOUT``.
   * - ``i_active_fresh``
     - An active end has left its fresh exchange.
   * - ``i_holdoff_count``, ``i_holdoff_flag``, ``i_holdoff_pair``
     - The hold-off count is at most 16, raises its flag, and is the same at
       both ends.
   * - ``i_holdoff_state``, ``i_holdoff_retry``
     - During the hold-off a link that is not fatal is down or in a fresh
       init exchange in phase 0 with its timer at 0, and its retry machine is
       idle.
   * - ``i_apb_holdoff``
     - While the APB set-up runs, the hold-off count and the set-up step
       add up to 16, so no timer runs while the timeout registers change.
   * - ``i_retrain_stale``
     - An end whose retrain request has fallen leaves the retrain state after
       one cycle.
   * - ``i_tx_clean``
     - No injected or poisoned flit is in the transmit head or output stage.
   * - ``i_replay_running``, ``i_write_open``
     - The replay reads are never stopped, because the SEC-DED model reports
       no error. The buffer waits for the rest of a flit exactly while a new
       flit with beats still to be written is in the transmit head.
   * - ``i_deliver_verdict``
     - A deliver verdict of the receiver always has its delivery on ``m_rx``
       starting.
   * - ``i_read_lag``, ``i_target_lag``, ``i_skid_lag``, ``i_read_idle``,
       ``i_replay_rest`` (``tlr_fv_mark``, one of each for each end)
     - The replay read pointer is at most 5 numbers behind the write pointer,
       and at most 4 while a first packer beat waits in the skid. A rewind
       target that waits for its boundary in the active state is at most 4
       behind. A read pointer level with the write pointer is at a flit
       boundary. The beats still owed to a replayed flit in the transmit head
       are in the read pipeline or still to be read. These hold while neither
       end is fatal.
   * - ``i_*`` of ``tlr_fv_mark_flow`` and ``tlr_fv_mark_end``
     - The flow invariants of P1 by induction for both directions at once,
       which cover the SRAM, FIFO and receive-hold contents, the windows and
       the acknowledges in flight. ``i_word_live`` requires the buffer word of
       every number in the window to hold that number.
   * - ``i_assigned``, ``i_assigned_wr``, ``i_ack_assigned``,
       ``i_read_assigned``, ``i_target_assigned``, ``i_word_filled``,
       ``i_fifo_live``, ``i_corr_live``, ``i_sram_word``
       (``tlr_fv_mark_flow``)
     - A count of the numbers assigned since reset, up to the first wrap,
       equals the write pointer, and the acknowledge pointer, the replay read
       pointer and a held rewind target are not past it. Every buffer word
       written since reset is non-zero, all four once four numbers are
       assigned, and so is every first beat in the read pipeline and the
       replay FIFO.
   * - ``i_rx_order``, ``i_head_src``
     - While a flit is under way at a receiver, its in-order and duplicate
       flags match its number and the expected number, which moves only when
       a flit ends. The transmit head holds one of the six sources.
   * - ``i_stamp_*``, ``i_order_*``, ``i_number_*`` (``tlr_fv_mark_stamp``,
       one for each direction)
     - Every header on its way from one end to the other, in the transmit
       head, the output stage, the receiver's input and header stages and its
       verdict, carries an acknowledge one below the sender's expected number
       when it was sent. These stamps lie between the receiver's acknowledge
       pointer and the sender's expected number now, and they never fall from
       one flit to the next. A retry request or an init flit carries its stamp
       as its number, and the head's flit type follows its source. A rewind
       target that waits in the active state is at most 4 numbers behind the
       asking end's expected number, and an init number held for the
       activation is not past it and at most 6 behind the holding end's write
       pointer.

The second part is ``tlr_fv_response.sby``. It runs the same harness with
``RESPONSE`` set as well, under these conditions:

- There is no reset. Every register of the ends, the channel and the harness
  starts free, because the script turns each register without an initial
  value into a free one (``formalff -ff2anyinit``) before any optimisation.
  Only the harness's own counters and flags start at 0.
- Every assertion that ``mark_control`` proves is assumed in every cycle. This
  is sound, because every state of a trace that starts in a reachable state is
  itself reachable. Nothing else is assumed of the state.
- The channel drops and corrupts nothing. A flit whose first beat was sent
  before the start keeps the fate that the channel gave it.
- The PHYs may stall for at most 4 cycles in all, and the stage counters do
  not count a cycle in which either PHY stalls. With longer stalls no bound
  can hold, because a stalled end with no retry open waits without a timeout.
- The PHY answers a retrain request in its first or its second cycle, as the
  solver chooses.
- Both packers offer freely, and both marks stay free.

Stages
^^^^^^

The response is checked in two stages for the flits that A owes B. The ends
and the harness are the same for both directions, so the same holds for the
flits that B owes A. Each stage counts the cycles from its start and asserts
(``s_stage``) that one of its exits comes within 48 cycles.

.. list-table::
   :header-rows: 1

   * - Exit
     - Condition
   * - Settled
     - An end is fatal, B delivers a flit on ``m_rx``, or no flit is owed to
       B.
   * - Rise
     - The count of either end's retry machine, ordered by its retrain count
       and then its try count, is higher than in the cycle before.
   * - Retrain
     - Either end enters the retrain state.
   * - Both active
     - Both ends are in the active state.
   * - Left active
     - An end has left the active state.
   * - Stall
     - Either PHY stalls in this cycle.

.. list-table::
   :header-rows: 1

   * - Task
     - Start
     - Exits
     - Bound
     - Depth
   * - ``response_stage1``
     - any state that meets the invariants
     - settled, rise, retrain, stall, both active
     - 48
     - 50
   * - ``response_stage2``
     - both ends active, a flit owed to B
     - settled, rise, retrain, stall, left active
     - 48
     - 50

The depth holds the bound, the cycle in which a clocked assertion sees its
values and one cycle of margin. The stages first counted only the cycles
without a stall, at a depth that also held the 4 stall cycles, and then every
cycle with the stalls allowed inside the bound. Each step past the bound then
took ten minutes or more (step 51 of stage 1 took 10.5 minutes, and step 49
of the second form had not finished after 16), so a stall cycle now ends a
stage instead, and the chain counts it.

The stages chain as follows. A wait for a flit owed to B starts in a
reachable state on a quiet channel. Stage 2 runs from it if both ends are
active, and stage 1 otherwise. Unless the stage ends settled, the state in
which it ends is reachable and quiet, and the next stage runs from it. A
stage 1 that ends with both ends active is followed by a stage 2, which ends
in one of the other exits. These exits can happen only a limited number of
times between two successes of the retry machines, where a success is a
retry closed by an in-order flit:

- A retry machine's count falls only on a success, because an escalation
  clears the try count but raises the retrain count. It has 15 values, so
  each end has at most 14 rises between two of its successes.
- An end enters retrain only after its retry machine escalates, which is a
  rise, or with a request that stood at the start. Each end escalates at
  most three times between two successes, the third time to fatal.
- The quiet period holds at most 4 stall cycles.
- An active end leaves the active state by a retrain or by a restart on the
  peer's init flit of phase 0. The peer sends such flits only after it
  entered retrain, or from the start, and the end restarts at most once for
  each of those periods, because it can only become active again after the
  peer's phase 1.

Write n for s_A + s_B + 2, where s_A and s_B count the successes of A's and
B's retries during the wait (the success on the awaited delivery not counted).
Then the wait holds at most 14n rises, 2n + 2 retrain entries, 2n + 4
restarts and 4 stalls, one stage that ends with both ends active for each of
those and one last stage that ends settled: 36n + 22 stages of at most 48
cycles each. With no success, n is 2, and the bound is 94 stages or 4,512
cycles.

The stages do not bound s_A and s_B. A retry succeeds on any in-order flit,
so A's retry can close on B's flits and B's retry on an in-order idle flit
from A, without the flit owed to B moving. The stages show that the link never
goes 48 cycles without a settled end, a rise, a retrain, a stall or a change
of link state, but not that successes without a delivery to B stop. P7 is
therefore not proven, and its bound of 100 cycles is not reached by this
argument even where it applies.

Two reach tasks show that each stage starts in its hardest state and still
reaches an exit. ``response_stage1_reach`` starts with an end in retrain and
a flit owed to B, and ends with both ends active at step 10 with no
delivery, rise or retrain on the way. ``response_stage2_reach`` starts at
B's last try before fatal (retrain count 2, try count 4) with no delivery
under way, and finds B delivering the flit at step 9, at least
``RETRY_TIMEOUT`` cycles after the start.

Counterexamples
^^^^^^^^^^^^^^^

Every counterexample of the second part was classified. A start state that
no reset trace reaches was excluded with an invariant that the first part
proves. A trace that goes on to a delivery or an escalation past the bound is
not a hang, and it was answered by a longer bound or an exit that the chain
above counts. No trace showed a hang reached from reset, so the RTL was not
changed.

The single response check ``response_bmc`` (task ``bmc``, bound 100, depth
110) was run five times, each in 27 to 37 minutes, and failed at step 101
each time.

.. list-table::
   :header-rows: 1

   * - Run
     - Start state of the counterexample
     - Class and answer
   * - 1
     - End A's window held a number whose buffer word had never been
       written. Every replay of that number reached B as a flit of unknown
       type, and B asked again until it retrained.
     - Not reached. ``i_word_live``, ``i_tx_clean``
   * - 2
     - Both ends held a replayed flit half sent in the transmit head, with no
       beat left to read. A's replay reads were stopped as after an ECC
       error, and B's waited for a new flit that was not being written.
     - Not reached. ``i_replay_running``, ``i_write_open``
   * - 3
     - B's replay had read beats 0 and 1 of number 15, which B had not yet
       written, so its read pointer stood level with the write pointer at
       beat 2. B's transmit head waited for the third beat and sent nothing.
     - Not reached. ``i_read_idle``, with ``i_read_lag``, ``i_target_lag``
       and ``i_skid_lag``
   * - 4
     - B's replay FIFO held a first beat of zero, so B replayed a flit of
       type 0, which A rejected. A, in a non-fresh exchange, timed out, and
       the retrains and init timeouts that followed at both ends used up the
       bound.
     - Not reached. ``i_fifo_live`` and the other invariants of the numbers
       assigned since reset (table above)
   * - 5
     - A was in a fresh exchange with one retrain counted, and B in a
       non-fresh exchange. Exchanges and retrains at both ends used up the
       bound.
     - Not classified. The stages replaced the single check.

The stages were run with their exits and bounds as they stand only at the
end. Their counterexamples on the way, in order:

.. list-table::
   :header-rows: 1

   * - Stage, bound
     - Counterexample
     - Class and answer
   * - 2, 32
     - Both ends active with the fresh flag set, each transmit head holding a
       replayed flit at beat 2 with nothing left to read, so nothing moved.
     - Not reached. ``i_replay_rest``, ``i_active_fresh``
   * - 1, 40
     - A's transmit head waited in the same way while B, in its exchange,
       waited for A.
     - Not reached. ``i_replay_rest``
   * - 2, 32
     - B's retry closed at the start on a deliver verdict whose delivery had
       not started, and no delivery followed.
     - Not reached. ``i_deliver_verdict``
   * - 1 and 2, 56 and 72, exits on B's count only
     - B's retry closed at the start on an in-order idle flit, and A's
       escalations, retrains and init exchanges that time out when one end
       restarts late took longer than the bound.
     - Not a hang. Rises and retrains of either end became exits.
   * - 2, 56
     - B active with its retry open, no retry timer running, no request
       pending and no retrain requested, so B ignored every lost verdict and
       nothing ended the retry.
     - Not reached. ``i_retry_live``
   * - 2, 56
     - Both ends restarted on fresh init flits in flight at the start, and
       became active again with no exit on the way.
     - Not a hang. Leaving the active state became an exit of stage 2.
   * - 2, 48, rises counted against the start
     - Both retries closed at the start, so later tries were not counted,
       and B delivered at step 51.
     - Not a hang. Every rise of a count became an exit.
   * - 2, 40
     - A replayed a whole window of duplicates on a stale request, sent its
       own retry flits, and B delivered at step 41.
     - Not a hang. The bound was raised to 48.

Results of the two parts in the ``.ci/run`` run of the state before the
invariants ``i_rx_order``, ``i_head_src`` and those of ``tlr_fv_mark_stamp``
joined (see Results):

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Depth
     - Result
     - Wall time (s)
   * - ``mark_control``
     - induction
     - 4
     - PASS
     - 108
   * - ``response_stage1``
     - bounded
     - 50
     - PASS
     - 267
   * - ``response_stage2``
     - bounded
     - 50
     - PASS
     - 398
   * - ``response_stage1_reach``
     - reach
     - 40
     - REACHED (step 10)
     - 49
   * - ``response_stage2_reach``
     - reach
     - 40
     - REACHED (step 9)
     - 39
   * - ``response_reach``
     - reach
     - 80
     - REACHED (step 12)
     - 55

Alone on the machine, with ``sby -f``, the stages took 215 s and 309 s.
With the three additions, by hand beside up to three other proofs,
``mark_control`` passed in 125 s, ``response_stage1`` in 424 s and
``response_stage2`` in 496 s. After the gate of ``phy_retrain_req`` at the
top port joined, ``make formal FORMAL_JOBS=4`` passed all 26 tasks in 407 s
on an otherwise quiet machine, with ``mark_control`` in 81 s,
``response_stage1`` in 175 s and ``response_stage2`` in 243 s, and
``response_open_active32`` still fails at step 33 (105 s). In the ``.ci/run``
run of this state, whose retry machine also counts a success outside the
active state (design review row C7, found in simulation), ``mark_control``
passed in 76 s, ``response_stage1`` in 133 s, ``response_stage2`` in 194 s
and the three reach tasks in 37 s, 32 s and 26 s. The quiet-age tasks were
not run again on that RTL.

``mark_control``, the two stages and the three reach tasks run in CI.
``response_bmc``
is in no task set, and the ``merged`` and ``pdr`` tasks of
``tlr_fv_response.sby`` are engine trials of run 1: ``abc scorr; dc2; bmc3
-c`` found the same kind of start state, and ``abc pdr`` was stopped after
about 40 minutes in frame 12.

Both parts share the abstractions of the marked-flit harness: the constant
CRC, the pass-through SEC-DED units, the 16-word SRAM model, payloads that are
zero apart from the mark, a channel with no delay, one reset at the start, and
no APB access after the set-up, so no link reset and no injection. In the
first part the registers without a reset start at zero, as in the other
harnesses. They cover only the settings above, not the pair harness's
timeouts or the defaults. The second part leaves out stalls beyond its budget
of 4 cycles, a retrain answer later than the request's second cycle, and a
PHY that drops ``phy_link_up``.

Four deliberate test bugs were applied, each to a copy of the repository, to
check that the two-part proof can fail. They are test bugs, not switches in
the product.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - ``tlr_init`` leaves the retrain state only on ``phy_retrain_done``, as
       before the retrain-exit repair
     - ``mark_control`` fails: the induction step at depth 4 fails at
       ``u_ends.u_a.u_control.i_retrain_stale`` (52 s). ``deep_p7_answer``
       shows the hang that this allows.
   * - ``tlr_lrsm`` does not reload the retry timer when the init replay
       reopens a retry at activation
     - ``mark_control`` fails: the induction step at depth 4 fails at
       ``u_ends.u_a.u_control.i_retry_timer`` (58 s).
   * - ``tlr_lrsm`` counts its retry timer down only below four tries, so
       the last try of a retry never times out
     - ``mark_control`` passes, because every invariant still holds.
       ``response_stage2`` fails at step 49 (194 s): B sits at its last try
       with its timer stopped at 2, ignores the lost verdicts that A's flits
       cause, and nothing rises, retrains or settles.
   * - ``tlr_lrsm`` takes an in-order idle flit as a failure once a retry
       has succeeded, so a closed retry opens again on the next idle flit and
       closes on the one after
     - ``mark_control`` (171 s), ``response_stage1`` (383 s) and
       ``response_stage2`` (408 s) pass, because each opening is followed by
       a rise that ends the stage. ``response_open_active56`` fails at step
       57 (431 s): A, active with its retry closed for 56 cycles, opens a
       retry on an in-order idle flit from B. On the product the same task
       is undecided at that step (see Retry openings on a quiet channel), so
       this copy shows what the check catches, not yet a check that passes
       without the bug.

The first two failures come from the induction step of the first part, so
they show that the invariants no longer close, not a trace from reset. The
stages were not run on those two copies. The third copy is the case that only
the second part can catch. The fourth is a retry that keeps opening and
closing on a quiet channel, which only a bound on the openings can catch.

Retry openings on a quiet channel
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The chain above is finite only if the retries stop succeeding without the
awaited delivery. A success closes a retry, so every success after the first
at an end needs an opening before it. The quiet-age tasks of
``tlr_fv_response.sby`` check when a retry can still open on a quiet channel.
They run the response harness under the conditions of the stages, with
``QUIET_AGE`` set. A counter ages the quiet period from the start and stops at
``QUIET_AGE``. With ``AGE_ACTIVE`` set, it starts again from 0 in every cycle
in which an end is not active. Once the age is reached, ``q_open_a`` and
``q_open_b`` assert that neither end opens a retry on a receive verdict, that
is on ``rx_bad`` or ``rx_lost`` while the end is active with its retry closed.
An init timeout that opens a retry also raises its retrain count, so the chain
already counts it as a rise, and the check leaves it out.

Each task is bounded at a depth of ``QUIET_AGE`` + 2, but a pass covers every
later cycle as well. The start state is any state that meets the invariants.
For a cycle t of a quiet trace from reset, the state ``QUIET_AGE`` cycles
earlier is reached from reset, so it meets them, and the check from there
covers cycle t.

.. list-table::
   :header-rows: 1

   * - Task
     - Age counted from
     - ``QUIET_AGE``
     - Depth
     - Result
     - Wall time (s)
   * - ``response_open``
     - the start
     - 32
     - 34
     - FAIL at step 33
     - 183
   * - ``response_open_active``
     - the last cycle with an end not active
     - 24
     - 26
     - FAIL at step 25
     - 264
   * - ``response_open_active32``
     - the last cycle with an end not active
     - 32
     - 34
     - FAIL at step 33
     - 300
   * - ``response_open_active56``
     - the last cycle with an end not active
     - 56
     - 58
     - UNDECIDED, every step up to 56 passed, stopped in step 57
     - 2,308

The times are of the last run of each task, with ``sby -f`` by hand beside up
to three other proofs. The last runs of ``response_open_active`` and
``response_open_active32`` were made before ``i_head_src`` joined the
invariants. The trace of ``response_open_active32`` has an opening at age 32,
so it also fails ``response_open_active``. ``response_open_active56`` spent
its last 34 minutes in step 57 and was stopped, and a run with ABC's register
merging first (``abc scorr; dc2; bmc3 -c``) was stopped after 11 minutes in
the same step, so the task counts as failed. None of these tasks is in a task
set of ``scripts/formal.sh``.

The counterexamples, in the order in which they were found, and their class:

.. list-table::
   :header-rows: 1

   * - Task, check
     - Counterexample
     - Class and answer
   * - ``response_open``, every opening
     - A has been in a non-fresh exchange since step 4. B's own exchange
       times out at step 15, B retrains at step 17 and becomes active at step
       27, too late for A, whose exchange times out at step 32 and opens its
       retry.
     - Not a hang. The opening raises A's retrain count, which the chain
       counts, so openings by an init timeout were left out of the check.
   * - ``response_open``, openings on a verdict
     - B starts at its last try, in an exchange. It becomes active at step 17
       and its retry timer of 8 cycles runs out at step 25, before A (active
       at step 26) has replayed anything. B escalates and retrains at step 27,
       cutting a replayed flit short, and A opens its retry on the cut flit at
       step 32.
     - Not a hang. The opening follows a retrain, which the chain counts. The
       age was made to start again whenever an end is not active.
   * - ``response_open_active``, before the new invariants
     - Free receiver state: a header flagged in order whose number is not
       the expected one, and a retry request or init number ahead of the
       asking end's expected number, so an end rewound past its peer and
       its peer found the gap at step 25.
     - Not reached. ``i_rx_order`` and the stamp invariants
       (``tlr_fv_mark_stamp``)
   * - ``response_open_active``, with them
     - B's transmit head starts with a source code of 6, which no
       transmitter chooses, so the flit in it is neither new nor replayed. B
       replays from a number whose earlier flits were lost before the start,
       and A finds the gap at step 24.
     - Not reached. ``i_head_src``
   * - ``response_open_active32``
     - B's flit 0, sent before the start, was dropped. For 32 cycles B sends
       only its own retry requests, retry acknowledges and a replayed
       duplicate from its replay FIFO, and no idle or new flit, so A, which
       expects 0, finds the gap only when B sends flit 1 at step 26 and opens
       its retry at step 32. B's own retry succeeds at step 24.
     - Not a hang: the retry that opens asks for flit 0, which B still
       holds. Whether a reset trace reaches the start, with a replay under
       way beside a new flit in B's transmit head, was not settled. An
       invariant that forbids it fails, because a flit that is drained into
       the buffer as the link leaves the active state can sit beside a
       replay. The age was raised to 56.

The invariants ``i_rx_order``, ``i_head_src`` and those of
``tlr_fv_mark_stamp`` were added for these tasks and are proved by
``mark_control``, so the stages and the quiet-age tasks assume only what is
proved. The stages pass with them as before.

Even with the check passed, the chain's bound does not follow. The check
limits the openings in each period in which both ends stay active: after the
first ``QUIET_AGE`` cycles of such a period no retry opens on a verdict, so
each end succeeds at most once more before the period ends. A period ends
when an end retrains or restarts, a retrain follows an escalation, and a
success clears the retrain count. A new period can therefore follow every
escalation, and the escalations are bounded only between two successes, so
the count of successes and the count of periods are each bounded only in
terms of the other. A proof that the periods stop is still missing. One form is a
third stage that starts where both ends have just become active and shows
that within a bound an end is fatal, B delivers, nothing is owed, or both
retries are closed and no retrain is requested, with no rise of either
retrain count on the way. From
such a state, once the check's age has passed, no retry can open, rise or
escalate and no end can leave the active state, so only a delivery, a
settled end or a stall can end the following stages. That stage was not
written.

P7 is therefore listed as not proven after two attempts. The first attempt
checked every opening after 32 quiet cycles, and the second only openings on
a verdict, with the age counted from the start (32 cycles) and from the last
cycle in which an end was not active (24, 32 and 56 cycles). What stands at
the end of them is in the tables above: the invariants of ``mark_control``
with the three additions, the two stages, and the quiet-age check at 56
cycles, undecided in its last step.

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
- Every harness that holds ``tlr_top`` sets its parameter ``HOLDOFF_RESET``,
  the reset value of ``INIT_HOLDOFF`` and the length of the hold-off that a
  reset by ``rst_n`` starts. The end, pair, quiet and marked-flit harnesses and
  the deep tasks other than the P7 tasks set it to 0, which turns the hold-off
  off as software may, so these proofs are the same as before a reset started
  a hold-off. The P7 tasks set it to 16, the smallest value that the
  specification allows for the harness's channel, so the hold-off after reset
  runs in every one of their traces. The default of 256 would keep the link
  down beyond the depth of every bounded task.
- The pair is reset once at the start. The link stays up, ``phy_retrain_done``
  comes only while the end requests a retrain, the PHY can stall either end in
  any cycle, and the channel has no delay.
- The quiet harness has the pair harness's channel, reset, APB programming and
  zero start values. Its packers send flits with a zero payload, and only end
  A's packer offers. Faults, stalls and a delayed ``phy_retrain_done`` are
  allowed only in the failing period (at most 12 cycles from the first cycle
  in which both ends are active). Outside it ``phy_retrain_done`` answers a
  retrain request in the same cycle.
- The quiet harness replaces ``tlr_crc32_beat`` with a constant. Both ends use
  the same function, and every frame that a receiver completes is one whole
  flit as it was sent, because the channel drops whole flits and a flit cut
  short never completes a frame. Every CRC verdict is therefore the same as
  with the real CRC, and a corrupted flit still fails, because the channel
  inverts a bit of its CRC field. The real CRC logic is covered by P2.
- The quiet harness replaces the SEC-DED encoder with one that writes zero
  check bits and the decoder with a pass-through that raises no flag. Nothing
  upsets a stored word in the harness, and ``p6_no_injection`` asserts that no
  ECC injection is requested, so a correct decoder would return the stored
  data with both flags low.
- The quiet harness's SRAM model keeps only the first beat of each of the four
  flits of a window, and its low 40 bits. It asserts that the other three beats
  of every flit and every check bit are written as zero, and that no access
  falls outside the 16 words.
- The deep harness has the quiet harness's channel, reset, APB programming,
  models and zero start values. Faults, stalls and a delayed
  ``phy_retrain_done`` are allowed from reset until the cycle in which the
  solver turns the channel quiet. After it ``phy_retrain_done`` answers a
  retrain request in the same cycle. Both packers offer flits that carry their
  acceptance count in byte 4, as in the pair harness. The reach tasks allow
  faults only after B has delivered 16 flits (``deep_retry``) or never
  (``deep_wrap``).
- The P7 tasks program ``RETRY_TIMEOUT`` to 8 and ``INIT_TIMEOUT`` to 28 and
  set a hold-off of 16 cycles after reset. Their PHY answers a retrain request
  as in the other deep tasks, in any cycle of the request while the channel
  fails and in its first cycle in the quiet period.

Results
-------

The table below is the ``make formal`` stage of the run of ``.ci/run`` on
this state, on two jobs beside the tests and the mutants, which took 627 s in
all. The times are longer than on an idle machine and vary from run to run.
The FIFO tasks take about a second each, and their processor time rounds to
zero. Each ``.sby`` file holds the time limit of its tasks: 900 s, 1,200 s for
the quiet harness, 1,800 s for the two response stages, and 600 s for the
induction tasks of the marked-flit harness.

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Depth
     - Result
     - Wall time (s)
     - Processor time (s)
   * - ``response_stage2``
     - bounded
     - 50
     - PASS
     - 194
     - 193
   * - ``response_stage1``
     - bounded
     - 50
     - PASS
     - 133
     - 137
   * - ``mark_reach``
     - reach
     - 128
     - REACHED
     - 202
     - 180
   * - ``quiet_bmc``
     - bounded
     - 85
     - PASS
     - 203
     - 177
   * - ``quiet_reach``
     - reach
     - 85
     - REACHED
     - 13
     - 9
   * - ``rbuf_prove``
     - induction
     - unbounded
     - PASS
     - 1
     - 1
   * - ``end_window``
     - induction
     - unbounded
     - PASS
     - 35
     - 31
   * - ``end_retry``
     - bounded
     - 40
     - PASS
     - 33
     - 28
   * - ``end_reach``
     - reach
     - 40
     - REACHED
     - 20
     - 17
   * - ``rx_bmc``
     - bounded
     - 24
     - PASS
     - 21
     - 18
   * - ``rx_reach``
     - reach
     - 24
     - REACHED
     - 3
     - 2
   * - ``pair_bmc``
     - bounded
     - 36
     - PASS
     - 49
     - 47
   * - ``pair_reach``
     - reach
     - 36
     - REACHED
     - 40
     - 39
   * - ``pair_recovery``
     - reach
     - 40
     - REACHED
     - 57
     - 49
   * - ``mark_prove``
     - induction
     - unbounded
     - PASS
     - 24
     - 20
   * - ``mark_prove_ba``
     - induction
     - unbounded
     - PASS
     - 30
     - 27
   * - ``mark_control``
     - induction
     - unbounded
     - PASS
     - 76
     - 68
   * - ``response_reach``
     - reach
     - 80
     - REACHED
     - 37
     - 34
   * - ``response_stage1_reach``
     - reach
     - 40
     - REACHED
     - 32
     - 29
   * - ``response_stage2_reach``
     - reach
     - 40
     - REACHED
     - 26
     - 26
   * - ``deep_p7_answer``
     - bounded
     - 100
     - PASS
     - 6
     - 4
   * - ``fifo_depth3``
     - induction
     - unbounded
     - PASS
     - 0
     - 0
   * - ``fifo_depth4``
     - induction
     - unbounded
     - PASS
     - 1
     - 0
   * - ``fifo_depth5``
     - induction
     - unbounded
     - PASS
     - 0
     - 0
   * - ``fifo_depth1``
     - induction
     - unbounded
     - PASS
     - 1
     - 0
   * - ``fifo_reach``
     - reach
     - 12
     - REACHED
     - 1
     - 0

The table below is one run of ``make formal-deep FORMAL_JOBS=2`` on Release
1.1, whose deep harness is this state's and whose RTL differs from this
state's only in ``tlr_lrsm`` (the gate of ``phy_retrain_req`` and a retry
success outside the active state), with the PHY of the P7 tasks answering a retrain request in any cycle of
the request. It took 4,197 s in all. Other proofs, simulations and a layout run
shared the machine at a load average of 12 to 16 on its 8 cores, so the times
are longer than on an idle machine. ``deep_p7`` reached its limit of 4,200 s
and counts as failed. Its processor time is ABC's own count at its last
finished step, because the run was stopped. The script's summary table was
not printed, because the script file was changed while it ran, so the rows
below come from the result file that each task writes. ``deep_p7_answer`` is
in the CI set (see the table above).

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Depth
     - Result
     - Wall time (s)
     - Processor time (s)
   * - ``deep_p7``
     - bounded
     - 212
     - TIMEOUT, every step up to 75 passed
     - 4,202
     - about 4,040
   * - ``deep_bmc``
     - bounded
     - 60
     - PASS
     - 705
     - 634
   * - ``deep_p7_burst``
     - bounded
     - 184
     - PASS
     - 2,030
     - 1,684
   * - ``deep_p7_reach``
     - reach
     - 140
     - REACHED (step 123)
     - 150
     - 140
   * - ``deep_retry``
     - reach
     - 134
     - REACHED (step 130)
     - 276
     - 226
   * - ``deep_p7_single``
     - bounded
     - 100
     - PASS
     - 92
     - 70
   * - ``deep_wrap``
     - reach
     - 116
     - REACHED (step 112)
     - 89
     - 75

Steps 73, 74 and 75 of ``deep_p7`` took about 8, 12 and 11 minutes, so the
depth of 212 is far out of reach. On the RTL before the end learned to leave
the retrain state once the request has fallen (the retrain-exit repair), with
an answer no earlier than the request's second cycle, the same task had passed
every step up to 72 in 2,002 s.

In the trace of ``deep_p7_reach`` the channel is quiet from step 74. End B
raises ``phy_retrain_req`` at step 84 and the PHY answers in the same cycle.
B is in the retrain state for one cycle, starts its init exchange at step 86
and is active again at step 107, and A at step 114. A delivers at step 122 the
flit from B that it has owed since step 74, 48 quiet cycles later. The task
reports the witness at step 123.

The attempts at P7 are listed below. The first three were run on earlier
states with the pair harness's timeouts and no hold-off. Attempts 4 and 5 were
run with the settings of the P7 tasks on the RTL before the retrain-exit
repair, with a PHY that answered a retrain request no earlier than its second
cycle. All were run with ``sby -f`` or ``yosys-abc`` by hand, one job each,
beside other runs. The run of ``deep_p7`` on this state is in the table above.

.. list-table::
   :header-rows: 1

   * - Attempt
     - Properties
     - Engine
     - Result
   * - 1
     - P1 and P7 at both ends, tagged payloads (the assertions of
       ``deep_bmc``)
     - ``abc scorr; dc2; pdr``
     - Stopped after 26 minutes. The 13 assertions of the SRAM models and of
       the injection check were proved. The four P1 and P7 assertions were
       undecided, last timing out in frames 14 and 22 (P1) and 52 and 49
       (P7).
   * - 2
     - P7 at both ends, zero payloads, P1 left out (task ``pdr``)
     - ``abc scorr; dc2; pdr``
     - Stopped after 34 minutes. The 13 model and injection assertions were
       proved. Both P7 assertions were undecided, stuck at frames 36 and 37
       for the last 26 minutes.
   * - 3
     - P1 and P7, channel quiet by cycle 24 (task ``early``, depth 104)
     - ``abc scorr; dc2; bmc3 -c``
     - Stopped after 2,241 s with every step up to 95 passed, each further
       step taking more than three minutes. Waits that start by cycle 15 were
       followed for their whole 80 cycles.
   * - 4
     - ``deep_p7``
     - ``abc scorr; dc2; bmc3 -c``
     - Two runs. With a bound of 72, every step up to 71 passed in 1,552 s
       of processor time, and the run was stopped when ``deep_p7_burst``
       showed that bound too small. With the bound of 100, every step up to
       72 passed, and the run was stopped after 2,002 s, each further step
       taking more than four minutes. A retrain needs 82 steps.
   * - 5
     - The assertions of ``deep_p7``, each output on its own
     - ``yosys-abc``: ``scorr; dc2; int -k``, interpolation
     - Stopped after about 15 minutes. ABC merged the model to 1,127 register
       bits, and the first of the 19 outputs was still in its seventh
       interpolation step, on one SAT query for the last 14 minutes.

P1 by induction
~~~~~~~~~~~~~~~

The marked-flit harness proves P1 without a depth bound. It holds the pair
harness's ends, channel, reset and APB set-up with the quiet harness's CRC, ECC
and SRAM models, both packers offering and every fault allowed from reset.

The free input ``mark_now_a`` marks one of A's flits by bit 32 when its first
beat is accepted. Unless an end is fatal, B's ``m_rx`` must deliver the mark
once, right after the flits then owed to B, and no flit that is not owed. The
mark can fall on any flit, so every flit arrives once and in order.
``mark_now_b`` does the same for B's flits and A's ``m_rx``.

The checks of one direction are held in ``tlr_fv_mark_flow``. Its parameter
``DIR`` picks the sending and the receiving end (0 follows A's flits to B, 1
follows B's flits to A), and the harness parameters ``MARK_AB`` and
``MARK_BA`` choose which directions are followed. A packer whose direction is
not followed sends zero payloads.

Each task closes by k-induction at depth 4 with the assertions named ``i_*``,
which count the owed flits and follow the mark. Each copy of one of the sending
end's protocol flits has a number from 6 below the receiving end's expected
number to 1 below the sender's write pointer, at most 5 behind earlier copies,
and bit 32 only if it is the mark. The receiving end's acknowledges in flight
stay in order and behind its expected number.

.. list-table::
   :header-rows: 1

   * - Task
     - Direction
     - Depth
     - Result
     - Wall time (s)
   * - ``mark_prove``
     - A to B
     - 4 (induction)
     - PASS
     - 105
   * - ``mark_prove_ba``
     - B to A
     - 4 (induction)
     - PASS
     - 52
   * - ``mark_reach``
     - A to B
     - 128
     - REACHED (step 124)
     - 316

The times are single runs with ``sby -f`` on this state, beside up to two
other proofs of their own and other SymbiYosys runs on the machine, at a load
average of about 15 on its 8 cores. Both induction tasks run in CI.

Under assumptions of its own (A always offers, B idle, only drops, and the
mark placed after 16 flits have been numbered), ``mark_reach`` finds the mark
dropped, reported lost, replayed and delivered at step 124, after the numbers
have wrapped.

The proof needs the bitwuzla solver, because yices did not finish its queries
within five minutes. Depth 3 fails on the APB-programmed timeout register, so
depth 4 is the smallest at which the invariants close. Two runs of
``abc pdr`` without the ``i_*`` assertions were stopped undecided at 600 s.

Three faults in ``tlr_rx`` were applied to a copy of the RTL, as deliberate
test bugs, to check that the proof can fail. An expected number that sticks at
15 instead of wrapping fails the induction at ``i_owed`` (45 s), and a BMC run
with the mark forced onto number 15 then fails ``p1_mark_once`` at step 128. An
in-order check that also accepts one number ahead fails at ``i_frame_order``,
in ``mark_prove`` and in ``mark_prove_ba`` (the induction step fails at
``g_ba.u_flow.i_frame_order`` after 31 s). A duplicate check that compares
numbers without the modulo still passes, because after a wrap it only turns
duplicates into retry requests, which P1 allows.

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
   * - ``a_p7_response``
     - ``tlr_lrsm`` never reissues a request on timeout, run with Verilator's
       error limit raised so that ``a_p6_delivery`` did not stop the test
     - ``err_corrupt_request``, 121
     - 47,644

The P5 run was made with a bound of 12 cycles, before the bound was tightened
to 5, and fired at 13. ``err_request_window_held`` keeps end A's window full
with its packer waiting for its whole run, so ``a_p5_retry_bound`` also watches
requests and timeout reissues made in that state in simulation.

FIFO order
----------

``tlr_fifo`` holds the corrected words that the replay buffer passes on. Its
indices wrap at ``DEPTH``, which need not be a power of two. The FIFO harness
(``dv/formal/tlr_fv_fifo.sv``) holds the FIFO alone with 8-bit words. Reset,
flush, push, pop and the pushed data are free inputs, and reset is asserted in
the first cycle.

The harness keeps its own fill level. It accepts a push only below ``DEPTH``
and a pop only above zero, because a full FIFO refuses a push even when it is
popped in the same cycle. The free input ``mark`` picks one accepted word, and
the harness stores that word and counts the words ahead of it. Reset and flush
drop the mark. The mark can fall on any accepted word, so the assertions below
show that every word leaves once and in the order in which it entered.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``p_order``
     - When the marked word is popped with no word ahead of it, ``pop_data``
       holds it.
   * - ``p_kept``
     - Fewer words are ahead of the marked word than the FIFO holds.
   * - ``p_count``, ``p_empty``, ``p_full``
     - ``count`` equals the harness's level, and ``empty`` and ``full`` agree
       with it.
   * - ``i_level``, ``i_index``, ``i_span``, ``i_slot``, ``i_word``
     - Invariants for the induction. The level is at most ``DEPTH``, both
       indices are below ``DEPTH``, the write index is the read index plus the
       level modulo ``DEPTH``, the marked word's slot is the read index plus
       the words ahead of it modulo ``DEPTH``, and that slot holds the marked
       word.

The tasks ``fifo_depth1``, ``fifo_depth3``, ``fifo_depth4`` and ``fifo_depth5``
prove these assertions by k-induction at depth 2 with ``smtbmc yices``, each in
a few seconds. Depth 1 fails, because an assertion in a clocked block checks
the values of the cycle before. The ``.sby`` file maps the storage to exactly
``DEPTH`` words with ``memory_map``, because the solver's array would otherwise
hold a word for every index value and hide a write past the last entry. The
reach task ``fifo_reach`` (``DEPTH`` 3, depth 12) finds a marked word written
to the last slot, the FIFO filled behind it, and the word popped in order at
step 7.

As a deliberate test bug, the FIFO's earlier index increment, which wraps only
at a power of two, was applied to a copy of the repository. At ``DEPTH`` 3,
``fifo_depth3`` fails with the result UNKNOWN, because the induction step
breaks ``i_index`` and ``i_span``. The base case of depth 2 is too short to
reach index 3, so a BMC run of the same assertions to depth 12 was added on the
copy, and it fails ``i_index`` and ``i_span`` at step 5. A BMC run with only
the ``p_*`` assertions fails ``p_order`` at step 6, where the marked word was
written to index 3, outside the storage, and the pop returned a word that had
already left. Without ``memory_map`` that run passes, because the solver's
array keeps a fourth word. At ``DEPTH`` 4 the earlier increment passes, as
expected.

``dv/checkers/tlr_fifo_sva.sv`` checks the index range, the count and the flags
in every simulation. The order of the words is not checked there on its own,
only through P1 and ``a_p1_order`` at the far end.

What is not proven
------------------

P6 is proven only in part. ``quiet_bmc`` shows that after a failing period of
at most 12 cycles that starts once both ends are active, every flit is
delivered within 48 quiet cycles, for every flit that A accepts before step 36,
with B's packer idle. The end-to-end property stays unproven in these cases:

- A failing period longer than 12 cycles. A retrain normally follows four
  failed requests of one retry, which take longer than that, so the delivery
  time after a retrain, a non-fresh init exchange or an ``INIT_TIMEOUT`` is not
  bounded by this proof.
- Faults during the first init exchange, before both ends are active. The pair
  harness covers them for P1, but not for P6.
- Both packers offering at once. The same task with B's packer offering (with
  the constant CRC, but the real ECC units and the pair harness's SRAM model)
  had reached only step 72 of 85 after 445 s, and would not finish within the
  time limit. End B's control flits, idle flits and retries still run in the
  task, and only its own protocol flits and their replays are left out.
- Flits accepted at step 36 or later, whose 48 cycles do not fit in the depth.
- Delivery without a bound on the depth. ``abc pdr`` on an earlier form of
  the same model was stopped after about four minutes without a result.

In simulation the twin ``a_p6_delivery`` checks a looser bound that allows for
the channel delay, in every test and with every kind of fault.

The CRC, ECC and SRAM models, B's idle packer and the engine bring the task
within the time limit. With the real units and the default ``abc bmc3``
solver, the first form of the task needed about 30 s for each step beyond
step 45.

P1 is proven without a depth bound by ``mark_prove`` and ``mark_prove_ba`` in
the marked-flit harness, for flits in each direction, with faults anywhere in
the run (see P1 by induction). That proof rests on the constant CRC, the pass-through SEC-DED and
the 16-word SRAM model, on a channel with no delay, and on a link that is never
reset and gets no injection. With the real CRC and ECC units, P1 holds for
every trace of 36 cycles from reset (``pair_bmc``), which covers the init
exchange and the first flits in each direction but wraps no sequence number,
and ``deep_bmc`` carries it to 60 cycles with both packers offering. The
witness traces of ``mark_reach``, ``deep_wrap`` and ``deep_retry`` show
deliveries after a wrap and a retry across one.

P7 is not proven. Of the two-part proof (see P7 in two parts), the invariants
are proved for a failing period of any length by ``mark_control``, and from
any state that meets them the two response stages show that within 48 cycles
an end is fatal, B delivers, nothing is owed, a retry machine's count rises, an
end enters retrain, a PHY stalls or the link state changes. Chained, the stages bound a wait
only in terms of the number of times the retries close without the awaited
delivery, and that number is not bounded by any proof. The quiet-age check
limits the retry openings within each period in which both ends stay active,
but not the number of such periods (see Retry openings on a quiet channel). The bound of 100 cycles
is not reached by the chain even where it applies. ``deep_p7`` needs a depth of 212 for a failing period that
reaches a retrain and its init exchange followed by the whole bound, and it
reached its limit of 4,200 s with every step up to 75 passed, before any
failing period can reach a retrain (step 82). Interpolation did not finish
either (attempt 5), and the earlier runs of ``abc pdr`` ended undecided. What
supports the bound of 100 cycles with the settings of the P7 tasks is the
cycle count, ``deep_p7_burst``, which passes at depth 184 for one pattern of
faults (a burst from step 32 up to the first retrain), and the reach trace of
``deep_p7_reach``, whose flit waited 48 quiet cycles across a retrain. The
bound of 80 with the pair harness's timeouts has been checked only for waits
that start by cycle 15 (attempt 3). Other timeout settings and a channel with
delay are not covered.

The P7 tasks answer a retrain request in any cycle of the request, the first
included, and were run on the RTL with the retrain-exit repair.
``deep_p7_single``, ``deep_p7_burst`` and ``deep_p7_answer`` pass and
``deep_p7_reach`` finds its witness, as before the repair.

Induction with ``abc pdr`` did not converge for the pair in a run of about 20
minutes, nor for P2 and P5 in runs of about 10 minutes, which is why those
properties are bounded.
