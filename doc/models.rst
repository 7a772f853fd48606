Protocol and pipeline models
============================

The retry protocol and the replay pipeline of Turangi-LLR are checked with two
Murphi models, run by rumur. The message model (``model/tlr_msg.m``) holds two
link ends over a lossy channel, one flit per step. The pipeline model
(``model/tlr_pipe.m``) holds the transmit head, the output stage and the replay
buffer of one end, one clock cycle per step.

You run both with ``make model``, which calls ``bash model/run.sh``. The script
translates each model to C, compiles it with ``cc -O2 -mcx16``, runs it for at
most five minutes on one thread and prints the state count, the rules fired and
the run time. It exits non-zero when rumur, the compiler or a check fails, or
when a run times out. Build products go to ``build/model`` in the folder that holds the
repository, unless you set ``MODEL_BUILD_DIR``. You can name one model on the command line
(``bash model/run.sh tlr_pipe``) and change the limit with
``MODEL_TIME_LIMIT`` (seconds).

Results
-------

================  ==============================================  =========  ===========  =====
Run               Size                                            States     Rules fired  Time
================  ==============================================  =========  ===========  =====
tlr_msg           2-bit sequence, window 2, channel 2, 2 losses,  3,566,606  11,335,752   182 s
                  one reset or link drop, 2 tries, 1 retrain
tlr_msg_escalate  as tlr_msg, with 3 losses, no reset or drop,    1,581,442  5,365,883    91 s
                  1 try, 1 retrain
tlr_pipe          2-bit sequence, window 2, FIFO of 4 beats       190,879    3,538,612    65 s
================  ==============================================  =========  ===========  =====

All three runs pass with the rules listed under `Decisions for the
specification`_. The script derives ``tlr_msg_escalate`` from ``tlr_msg.m`` by
changing four constants, so that a retry escalates to a retrain and meets an
error after it within the time limit. Times are for one core of the project
machine with little else running. While the machine also ran three layouts the
message model took 320 seconds, so it needs ``MODEL_TIME_LIMIT`` above 300
seconds on a machine that busy.

The two message model runs are of the model with the init hold-off. A copy
of it in which an end takes init flits during its hold-off fails the first run
on the invariant that the acknowledge pointer never passes the far end's
delivery. So does a copy in which a reset by ``rst_n`` starts no hold-off (and
empties the reset end's own channel), after 118,026 states. There end 0 is reset
while end 1's fresh ``phase`` 1 init flit and a retry acknowledge are still in
the channel. End 0 takes the init flit, becomes active, and applies the
acknowledge, sent for its old flit 0, to its new flit 0, which end 1 never
received.

A window of 2 with 2-bit sequence numbers is the smallest size at which the
duplicate range (``d`` of 2 or 3) and the lost range (``d`` of 1) are both
present and the numbers wrap. A 3-bit run of the message model did not finish
in five minutes.

Message model
-------------

Each end holds the behaviour of ``tlr_lrsm``, ``tlr_rrsm`` and ``tlr_init``,
the receive sequence check and the transmit choice at a flit boundary. The
replay buffer is held as the write, acknowledge and replay pointers and one
entry per window slot. Each direction has an ordered channel of two flits.

The model contains:

- protocol, idle, retry request, retry acknowledge and init flits, each with
  the acknowledge and its valid bit, and the fresh and phase flags on init
  flits;
- the window, cumulative acknowledges, the duplicate and lost ranges of the
  sequence check, and the withdrawal of a request when its retry ends;
- the retry timer and its reissue, retrain after the last try, and fatal after
  the last retrain;
- the init exchange after link-up and retrain, with the rewind to the peer's
  expected number on activation;
- a new flit taken in two steps (beat 0, then beats 1 to 3), so that the link
  can leave ACTIVE in between;
- a reset of one end by ``rst_n`` and a software link reset of a fatal end at
  any step, each followed by the init hold-off, in which the end drops received
  init flits. Both channels keep their flits through either reset, so the reset
  end can still receive flits that its peer sent before it;
- a link drop at one end or at both;
- up to two lost or corrupted flits (a corrupted flit is seen as a bad CRC).

Every flit carries a tag (its sequence number plus one generation bit) for the
data written for it. The model checks that:

- a delivered flit is the next one sent by its peer, was sent, and carries the
  data written for it, so every flit is delivered exactly once and in order;
- the acknowledge pointer never passes the far end's delivery, so an entry is
  freed only by an acknowledge that covers it, and a fatal end's
  ``[ack_ptr, wr_ptr)`` names every flit that was not delivered;
- at most a window is outstanding and a replay stays inside the buffer;
- no end declares fatal unless one end was reset or the link dropped (the loss
  budget cannot exhaust the retries), and a fresh end never gives up;
- from every reachable state a state is reachable in which both ends are
  active, every flit is acknowledged and no retry is open (progress once
  losses stop), and no state is stuck.

A flit that a state does not expect stops the check with an error.

The model leaves out:

- four tries and two retrains. It uses two tries and one retrain, which keeps
  the same escalation path;
- new flits at end 1. Only end 0 takes flits from its packer, and end 1 sends
  idle and control flits, so retries in both directions still meet;
- a reset and a link drop in the same run, and losses after either of them;
- timing. The retry timer expires only after its request has been answered or
  lost and every answer has arrived, including the flit that follows a retry
  acknowledge, and only while the peer is active or fatal. The init timer
  expires only while the peer is fatal. The init hold-off after a reset or a
  link reset ends at any step after the end's own flits sent before the reset
  have been received, and then the peer's flits sent before it received the
  last of them, which is what a hold-off of at least a round trip gives. After
  ``rst_n`` that holds for channels within the reset value of
  ``INIT_HOLDOFF``;
- CRC and ECC injection, ECC errors and poisoned replays, and the registers.

Pipeline model
--------------

The model holds one end's transmit head, output stage, single-port buffer with
write priority, the two-cycle read and correction path, the replay FIFO of four
beats and the flit-boundary choice between retry request, retry acknowledge,
replay, new flit and idle. Every cycle the PHY can stall (``m_phy_tx_ready``
low), the packer can offer a new flit at a boundary, and one event can arrive:
an acknowledge of the oldest sent flit, a retry request for any number in the
window, a request from ``tlr_lrsm``, a link drop, or the link coming back with
an init rewind. A word of the buffer holds the tag of the flit that wrote it.

The model checks that:

- every transmitted protocol beat carries the data written for its flit;
- a replayed flit is framed from its own four beats, in order, with no beat
  lost or duplicated;
- no read is issued for a flit whose four beats are not all written, and no
  word is read after being rewritten (a read of a freed word stops the check);
- the replay FIFO never overflows;
- a retry request from ``tlr_lrsm`` is chosen within one flit, whether the
  window is full and whether the packer offers a flit;
- the window holds, an acknowledge covers only sent flits, and from every state
  the replay can finish with no request pending.

The model leaves out the skid register (beats 1 to 3 of a new flit are always
available, as the bound checker on ``s_tx`` requires), the CRC, the SEC-DED
correction and poison, and the init flits themselves (the link goes straight
from down to active with a pending rewind).

What the models found
---------------------

Runs of the plan without its fixes, made on copies of the models, gave these
counterexamples. Each has a directed test description in ``dv/tests/cases``.

=================================  =========================================================  ===================================
Case                               Counterexample                                             Test
=================================  =========================================================  ===================================
R1, active end takes phase 1       An end becomes active on the peer's first phase 1 flit     ``phase1_after_activate.case``
                                   and declares fatal on the next fresh phase 1 flit.
R2, idle ends no retry             A corrupted idle on a quiet link starts a retry that no    ``idle_retry_quiet_link.case``
                                   flit ends, and the retries escalate to fatal.
R3, stale request                  The expected flit arrives before the request leaves. The   ``request_after_delivery.case``
                                   request still names it and the far end declares a
                                   request window error.
R4, acknowledge during replay      An acknowledge that drops prefetched beats of a freed      ``ack_during_replay.case``
                                   flit leaves beat 1 at the FIFO head, so the next replayed
                                   flit is framed from the wrong beats.
R8, fresh end times out            After a reset of one end, the reset end's init timer       ``reset_one_end.case``
                                   counts failed retrains while its peer is fatal and the
                                   fresh end declares fatal too.
S1, read before write              A request for flit E decoded while E's beat 0 is in the    ``replay_read_before_write.case``
                                   head and the PHY stalls starts replay reads at once and
                                   reads beat 1 of E before it is written.
S2, drop inside a flit             The link drops after beat 0 of E. Beats 1 to 3 are never   ``link_drop_mid_flit.case``
                                   written, and the replay after the init exchange reads
                                   them.
S4, drop in first bring-up         With the peer-reset check applied in ACTIVE only, an end   ``link_drop_first_bringup.case``
                                   that comes back from a drop in INIT accepts its fresh
                                   peer's flit and the exchange never completes.
S4, reset after a sent flit        The rule "fatal only after a good non-init flit" lets an   ``link_drop_first_bringup.case``
                                   end that sent flit 0 go fresh again when its peer was
                                   reset after delivering flit 0. Flit 0 is replayed and
                                   delivered twice.
Rewind behind acknowledge          An acknowledge that arrives between a retry request and    ``rewind_target_acknowledged.case``
                                   its rewind leaves the target below the acknowledge
                                   pointer. A rewind computed from the acknowledge pointer
                                   runs outside the buffer.
Init target behind acknowledge     An acknowledge taken in INIT phase 1 passes the peer's     ``rewind_target_acknowledged.case``
                                   expected number, and the window check at activation
                                   declares an init window error.
Reset end skips phase 0            A reset end whose first phase 0 flit is lost hears its     ``reset_skips_phase0.case``
                                   peer's phase 1 flit and never sends phase 0. The peer
                                   never sees the reset, and the reset end declares an
                                   acknowledge range error while still fresh.
Early link reset                   A fatal end link reset while its peer's old phase 1 init   ``link_reset_stale_init.case``
                                   flit is in flight completes the new exchange on it, so
                                   the peer never sees the reset and an old acknowledge
                                   frees a flit that was never delivered.
Idle ahead of the init replay      On activation the rewind waits for the next boundary, so   ``activation_idle.case``
                                   an idle carrying the next number to assign goes out
                                   ahead of the replay and the peer takes it as a lost
                                   flit. Both models report it as an error.
=================================  =========================================================  ===================================

Case 3, an error in the first replayed flit after an escalated retrain, is
reached only in the ``tlr_msg_escalate`` run. Without the timer restart at
activation, the retry stays open with no timer and no request after the first
replayed flit is lost, and no state with every flit delivered can be reached
again. The test is ``replay_error_after_retrain.case``.

The last two rows and the reset end that skips phase 0 were found in 3-bit
runs that combined a reset with a link drop. The final model no longer covers
that combination.

Decisions for the specification
-------------------------------

These rules were needed to make the models pass. Each belongs in the
interface specification.

1. A rewind is applied at a transmit flit boundary, never while a new flit is
   partway through the head, and replay reads start only after it.
2. When the link leaves ACTIVE partway through a new flit, its remaining beats
   are accepted and written, and not sent. The flit is replayed after the init
   exchange.
3. On activation with a retry open, the retry timer starts and the retry
   acknowledge counts as seen, and the init replay counts as one try.
4. A retry request's target is checked against the window when the request is
   decoded. If an acknowledge then frees the target before the rewind, the
   rewind still starts at the target, whose entries are intact because no new
   flit is written while a rewind is pending or a replay runs.
5. The peer's expected number in an init flit is checked against the window
   at activation. The replay then starts at that number, or at the acknowledge
   pointer if an acknowledge received since has passed it.
6. A non-fresh end that receives a fresh init flit declares fatal (peer reset)
   if it has received a good non-init flit from the peer or has sent a
   protocol flit since its own reset or link reset. Otherwise it sets its fresh
   flag again, keeps its buffer and takes the flit as a fresh end would. The
   check applies in INIT to a fresh flit of either phase, and in ACTIVE to a
   fresh phase 0 flit. An ACTIVE end ignores phase 1 init flits.
7. The init timeout runs only in a non-fresh INIT. A fresh end keeps sending
   until its peer answers.
8. After a link reset or a reset by ``rst_n`` the end drops received init
   flits until every flit that the peer sent before it had received the end's
   last flit from before the reset has arrived, and keeps sending its own
   phase 0 flits meanwhile.
   Without this, a stale phase 1 init flit breaks the exchange (see
   `What the models found`_). The message model checks that an end in its
   hold-off has taken no flit, and software may link reset a fatal end at any
   step.
9. A reset end that never gets a phase 0 flit through to its peer is caught
   only by an acknowledge range or init window fatal error at the reset end.
   No data is lost or duplicated, and the link recovers after two link resets.
10. The init replay is preceded by a retry acknowledge carrying its first
    number, exactly like a replay that answers a request, and no idle flit is
    sent while a rewind is pending or a replay runs. Both models check the
    second rule at every flit boundary.
