Turangi-LLR interface specification
===================================

Turangi-LLR is the link-level retry controller at the device end of a coherent
accelerator link. It takes 256-byte protocol flits from the flit packer, stamps
each with a sequence number, an acknowledge and a CRC-32, keeps a copy in a
64-flit replay buffer under SEC-DED, and sends it to the PHY. On the receive side
it checks the CRC and the sequence number of every flit and delivers good
protocol flits to the unpacker exactly once and in order. A flit that is lost or
corrupted on the link is recovered by go-back-N replay. Repeated failures lead to
a PHY retrain and, after two failed retrains, to a fatal error that software
clears by a link reset.

Everything in this document is seen at the ports of ``tlr_top``. It is meant to
be enough to verify the block from.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``SEQ_W``
     - 8
     - Sequence number width. The header fields stay 8 bits wide, and the unused
       upper bits are sent as zero.
   * - ``WINDOW``
     - 64
     - Maximum number of unacknowledged protocol flits. Must be a power of two,
       at most 64 and at most ``2**SEQ_W / 4``.
   * - ``HOLDOFF_RESET``
     - 256
     - Reset value of ``INIT_HOLDOFF``, and so the length of the init hold-off
       that a reset by ``rst_n`` starts.

The released build uses the defaults. Only proof harnesses set another
``HOLDOFF_RESET``. A reduced build (``SEQ_W = 4``,
``WINDOW = 4``) exists for proofs. All sequence arithmetic is modulo
``2**SEQ_W``.

Clock and reset
---------------

The block runs on one clock, ``clk``, at 533 MHz (1.875 ns). Every input is
sampled and every output changes on the rising edge of ``clk``. The PHY, the
packer, the unpacker and the APB master are all synchronous to ``clk``, so there
is no clock crossing.

``rst_n`` is an active-low synchronous reset. It must be held low for at least
two cycles. While ``rst_n`` is low, ``s_tx_ready``, ``m_phy_tx_valid``,
``m_rx_valid``, ``phy_retrain_req``, ``s_apb_pready`` and ``irq`` are low, and
received beats and APB transfers are ignored. A reset by ``rst_n`` clears
everything, including the counters, the logs and the configuration registers.
It also starts the init hold-off described under `Init exchange`_, with the
reset value of ``INIT_HOLDOFF``.

A link reset is requested by software through ``CTRL.LINK_RESET``. It lasts one
cycle (the cycle after the APB write completes) and clears the link state: the
link goes to down, the sequence and buffer pointers return to zero, the fresh
flag is set, and every flit held in the transmit and receive pipelines and in the
replay buffer is dropped. It does not clear the counters, the interrupt status,
the logs or the configuration. During that cycle ``s_tx_ready`` and the two valid
outputs are low and received beats are dropped. ``phy_retrain_req`` falls too,
and a later ``phy_retrain_done`` is ignored. APB accesses go on normally. A
link reset also starts the init hold-off described under `Init exchange`_.

After either reset the block discards beats on ``s_tx`` until one with
``s_tx_sof`` set, so a flit cut by the reset is never sent from its tail.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_tx_data``
     - in
     - 512
     - Flit beat from the packer
   * - ``s_tx_sof``
     - in
     - 1
     - First beat of a flit
   * - ``s_tx_valid``
     - in
     - 1
     - Beat valid
   * - ``s_tx_ready``
     - out
     - 1
     - Beat accepted when valid and ready are both high. Driven from a register.
   * - ``m_phy_tx_data``
     - out
     - 512
     - Flit beat to the PHY
   * - ``m_phy_tx_sof``
     - out
     - 1
     - First beat of a flit
   * - ``m_phy_tx_valid``
     - out
     - 1
     - Beat valid
   * - ``m_phy_tx_ready``
     - in
     - 1
     - PHY takes the beat when valid and ready are both high
   * - ``s_phy_rx_data``
     - in
     - 512
     - Received beat
   * - ``s_phy_rx_sof``
     - in
     - 1
     - First beat of a received flit
   * - ``s_phy_rx_valid``
     - in
     - 1
     - Received beat valid. There is no ready.
   * - ``m_rx_data``
     - out
     - 512
     - Delivered beat to the unpacker
   * - ``m_rx_sof``
     - out
     - 1
     - First beat of a delivered flit
   * - ``m_rx_valid``
     - out
     - 1
     - Delivered beat valid. There is no ready.
   * - ``phy_link_up``
     - in
     - 1
     - PHY link is up (level)
   * - ``phy_retrain_done``
     - in
     - 1
     - One-cycle pulse when a retrain requested by this end has finished
   * - ``phy_retrain_req``
     - out
     - 1
     - Retrain request, held high until ``phy_retrain_done`` or a reset
   * - ``s_apb_psel``
     - in
     - 1
     - APB select
   * - ``s_apb_penable``
     - in
     - 1
     - APB enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB write
   * - ``s_apb_paddr``
     - in
     - 12
     - APB byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - APB protection type, accepted and ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - APB read data
   * - ``s_apb_pready``
     - out
     - 1
     - APB ready, high whenever ``rst_n`` is high (no wait states)
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB error response
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

Flit format
-----------

A flit is 256 bytes sent as four beats of 512 bits. Flit byte ``i`` travels in
beat ``i / 64`` at bits ``8*(i % 64) +: 8``. Bytes 0 to 3 are the header, read as
a little-endian 32-bit word (bits 31:0 of beat 0). Bytes 4 to 251 carry the
agent's message slots, which the block never interprets. Bytes 252 to 255 hold
the CRC (bits 511:480 of beat 3).

.. list-table:: Header
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``type``
     - Flit type, see below
   * - 11:4
     - ``seq``
     - Sequence number, meaning depends on the type
   * - 19:12
     - ``ack``
     - Cumulative acknowledge
   * - 20
     - ``ack_valid``
     - ``ack`` is meaningful
   * - 21
     - ``fresh``
     - Init flits only: the sender has not been active since its reset or link
       reset
   * - 22
     - ``phase``
     - Init flits only: 0 before the sender has heard its peer, 1 after
   * - 31:23
     - reserved
     - Sent as zero, ignored on receive

.. list-table:: Flit types
   :header-rows: 1

   * - Code
     - Type
     - ``seq`` field
     - Enters the replay buffer
   * - 1
     - protocol
     - its own sequence number
     - yes
   * - 2
     - idle
     - the sender's next sequence number to assign
     - no
   * - 3
     - retry request
     - the sequence number the sender expects next
     - no
   * - 4
     - retry acknowledge
     - the sequence number the replay starts from
     - no
   * - 5
     - init
     - the sender's expected receive sequence number
     - no

Other type codes are reserved. A received flit with a reserved type is handled
like a flit with a bad CRC. The payload of a control flit (every type but
protocol) is sent as zero. ``fresh`` and ``phase`` are zero in flits other than
init.

The CRC is zlib's ``crc32`` of bytes 0 to 251, exactly as zlib computes it
(reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF). It is
stored least significant byte first, so ``beat3[511:480]`` equals the 32-bit
CRC value. Every flit sent, new or replayed, carries a freshly computed CRC over
its current header, because the acknowledge is stamped at the time of sending.

Every flit carries the sender's acknowledge: ``ack`` is the sequence number of
the last protocol flit that the sender delivered on its ``m_rx``, and
``ack_valid`` is set once the sender has delivered a flit since its last reset or
link reset. So ``ack`` plus one is always the sender's expected sequence number.

Transmit interface
------------------

The packer offers a flit as four beats. The first beat has ``s_tx_sof`` set and
the other three have it clear. Once the first beat is valid, ``s_tx_valid`` must
stay high until the fourth beat has been accepted, and data and ``s_tx_sof`` must
stay stable while a beat is valid and not accepted. The block overwrites bytes 0
to 3 (header) and 252 to 255 (CRC) of the flit, so the packer's values there are
ignored.

``s_tx_ready`` comes from a register. It is high only when the block can take the
beat. A beat without ``s_tx_sof`` offered where a first beat is due is accepted
and discarded. The block takes a new flit only while the link is active, fewer
than ``WINDOW`` flits are unacknowledged and no replay is running or pending.
Because ``s_tx_ready`` is registered, a first beat can still be accepted in the
cycle in which the link leaves the active state or a replay becomes pending.
That flit waits in the block, and it is sent after the replay, or as a replay
after the next init exchange.

Each accepted flit gets the next sequence number (starting at 0 after a reset or
link reset), is written to the replay buffer and is sent. A flit counts as
accepted when its first beat is accepted.

PHY transmit interface
----------------------

``m_phy_tx_valid`` is high in every cycle in which the link is in init or active,
apart from a few cycles after a state change, because an idle flit fills every
slot that has nothing else to send. The four beats of a flit are presented in
order with ``m_phy_tx_sof`` on the first. The PHY may hold ``m_phy_tx_ready`` low
in any cycle, and the block then holds the beat. While the link is down,
retraining or fatal, ``m_phy_tx_valid`` is low, and a flit being sent when the
link left the active or init state is cut short.

At each flit boundary the next flit is chosen in this order:

#. init flit, while the link is in its init exchange (nothing else is sent then);
#. retry request, while this end is asking the peer for a replay;
#. retry acknowledge, while this end owes the peer an answer to a retry request
   or has just become active;
#. replayed flit, while a replay is running;
#. new protocol flit, if its first beat is valid on ``s_tx`` at that point and a
   new flit may be taken;
#. idle flit.

No idle flit is sent while a replay is pending or running, because its
``seq`` would name a flit that the peer has yet to receive. A replayed flit is
sent exactly as stored, with its original type and sequence number, a current
acknowledge and a fresh CRC.

Receive interface
-----------------

The PHY delivers received beats on ``s_phy_rx`` with ``s_phy_rx_sof`` on the
first beat of each flit. The block frames flits by the start mark and a beat
count. A start mark on the second, third or fourth beat ends the partial flit as
a framing error, and the marked beat starts a new flit. A beat without a start
mark where a first beat is due is dropped as a framing error. Beats received
while the link is down, retraining or fatal are dropped.

A flit is good when its CRC matches and its type is one of the five defined. A
bad flit is discarded. A good protocol flit is delivered on ``m_rx`` when its
sequence number equals the expected one. With ``d = (seq - expected) mod
2**SEQ_W``:

.. list-table::
   :header-rows: 1

   * - ``d``
     - Protocol flit
   * - 0
     - delivered, expected advances by one
   * - ``2**SEQ_W - WINDOW`` to ``2**SEQ_W - 1``
     - duplicate, discarded silently
   * - any other
     - a flit was lost, discarded, and a retry starts

A good idle flit whose ``seq`` differs from the expected number also means that a
flit was lost. The acknowledge of every good non-init flit is applied to the
replay buffer, whatever its sequence number.

A delivered flit leaves on ``m_rx`` as four beats in four consecutive cycles,
with ``m_rx_sof`` on the first and the data exactly as received (header and CRC
bytes included). Nothing leaves on ``m_rx`` before its CRC and sequence checks
have passed. Control flits are never delivered.

Link states
-----------

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Behaviour
   * - 0
     - down
     - After reset, and whenever ``phy_link_up`` is low. Nothing is sent or
       received.
   * - 1
     - init
     - The init exchange. Only init flits are sent.
   * - 2
     - active
     - Normal operation.
   * - 3
     - retrain
     - ``phy_retrain_req`` is high. Nothing is sent or received.
   * - 4
     - fatal
     - Nothing is accepted, sent or delivered until a link reset.

The link enters init when ``phy_link_up`` is high in the down state, and after
``phy_retrain_done``. The PHY may pulse ``phy_retrain_done`` in any cycle in
which ``phy_retrain_req`` is high, including its first. An answer in the first
cycle comes before the link has entered retrain, so the link then stays in
retrain for one cycle, until it sees the request low. Buffered flits and all pointers are kept through down,
retrain and init. If ``phy_link_up`` falls while a new flit from ``s_tx`` is
partway accepted, the block still accepts its remaining beats and stores them,
so the flit is sent whole (as a replay) after the next init exchange.

Init exchange
~~~~~~~~~~~~~

In init, both ends send init flits whose ``seq`` is their expected receive
sequence number. The ``fresh`` flag is set from reset or link reset until the end
first becomes active. An end sends ``phase`` 0 until it has received a good init
flit from its peer, and ignores every non-init flit until then. It then sends
``phase`` 1. It becomes active once it has sent a phase 1 flit and has received
either a phase 1 init flit or any good non-init flit from the peer. On becoming
active it replays from the peer's expected number ``P`` (taken from the last
accepted init flit). ``P`` normally lies between the
oldest unacknowledged sequence number and the next number to assign, both
included. An acknowledge received after the init flit can have passed ``P``.
A ``P`` up to ``WINDOW`` behind the oldest unacknowledged number replays from
that number. Any other ``P`` outside the window is fatal (cause 4), checked in
the cycle after activation.

An end in init never serves a retry request as a retry. Once it has heard its
peer, a good retry request counts like any other good non-init flit towards
becoming active, also when it arrives before the end has sent its own ``phase``
1 flit. The init replay then starts from ``P`` as above, whatever number the
request carried.

The init replay starts like any other replay. No flit starts in the cycle in
which the end becomes active, because the replay's first number is chosen in
the next cycle. At the next flit boundary the end sends a retry acknowledge
carrying that number (after its own retry request, if it has one to send), and
the replay follows it. The acknowledge covers the time the buffer takes to
read the first replayed flit. An idle flit in its place would carry the next
number to assign, which the peer would take as a lost flit. The acknowledge
changes nothing at the peer. A peer without a retry open ignores it, and a peer
with a retry open has counted its acknowledge as seen on becoming active (see
Retry).

A fresh end ignores a non-fresh init flit. An active end ignores phase 1 init
flits, because more of them can still be in the channel after the exchange. A
phase 0 init flit at an active end means the peer has started a new exchange, and
sends the end back to init.

A fresh init flit at a non-fresh end means that the peer may have lost its
state. The end declares fatal (peer reset) if, since its own reset or link
reset, it has received a good non-init flit from the peer or has sent a protocol
flit, because the peer may then have delivered flits that it no longer
remembers. Otherwise nothing can have been delivered, and the end goes back to
init, sets its own fresh flag again, keeps its buffer and takes the flit as a
fresh end would. A ``phase`` 1 flit that it has already sent in this exchange
still counts. The check applies in init to a fresh flit of either phase and
in the active state to a fresh phase 0 flit.

A non-fresh exchange that has not finished after ``INIT_TIMEOUT`` cycles counts
as a failed retrain (see below). A fresh end has no timeout and keeps sending
until its peer answers. After one end is reset alone, the other end declares
fatal, and the link comes back once each fatal end has been link reset, in
either order. On a link without errors only the peer is fatal (see below).

Hold-off after a reset
^^^^^^^^^^^^^^^^^^^^^^

After a link reset the end ignores received init flits for ``INIT_HOLDOFF``
cycles. The hold-off starts in the link reset cycle. An init flit whose last
beat arrives on ``s_phy_rx`` in that cycle or in the ``INIT_HOLDOFF - 1`` cycles
after it is dropped as if it had never arrived. It changes no state, counts
nothing and is not a bad flit. The register value is taken in the link reset
cycle, so a write to ``INIT_HOLDOFF`` during a hold-off applies from the next
link reset. A link reset during a hold-off starts a new one, and a value of 0
turns the hold-off off. You can link reset an end in any cycle after its fatal
error, with no wait.

A reset by ``rst_n`` starts the same hold-off with the reset value of
``INIT_HOLDOFF`` (256). The last cycle with ``rst_n`` low counts as the link
reset cycle, so an init flit whose last beat arrives in the first 255 cycles
after the reset is dropped. A write to ``INIT_HOLDOFF`` during this hold-off
applies from the next link reset.

The end sends its own init flits during the hold-off. Because it cannot accept
an init flit, they all carry ``fresh`` 1 and ``phase`` 0, it ignores non-init
flits as in any phase 0 exchange, and it cannot become active before the
hold-off has ended. After the hold-off the exchange follows the rules above.

You must set ``INIT_HOLDOFF`` to at least the sum of the two one-way channel
delays plus 16 cycles. A one-way delay runs from a beat on ``m_phy_tx`` at one
end to the same beat on ``s_phy_rx`` at the other, including the cycles in
which the PHY holds ``m_phy_tx_ready`` low. The reset value of 256 covers a
100-cycle channel in each direction with 40 cycles to spare. The hold-off after
``rst_n`` always has the reset value, so on a longer link you must write
``INIT_HOLDOFF`` and link reset an end once after resetting it alone by
``rst_n``.

The hold-off keeps an init flit that the peer sent before it had heard the
whole of this end's old exchange from completing the new one. Every flit that
arrives after the hold-off was sent after the peer had received the last flit
this end sent before its link reset. A round trip is needed, not one channel
delay. In this example a peer that is still fresh sends ``phase`` 1 init flits
while this end becomes active and sends its first protocol flit, and then this
end declares fatal and is link reset at once.

#. The peer becomes active on this end's last flits and delivers the protocol
   flit, about one channel delay after the link reset.
#. The peer's ``phase`` 1 flits sent up to that point are still in the channel
   for about one more channel delay.
#. Without the hold-off, this end takes one of them, becomes active without
   having been heard, and sends protocol flits from number 0. The peer discards
   them as duplicates and acknowledges them, so they are lost.

A stale non-fresh init flit needs no hold-off, because a fresh end ignores it.
A stale fresh ``phase`` 0 flit would move this end to phase 1, where a stale
non-init flit of the peer could then complete the exchange, so the hold-off
drops init flits of both phases.

The end keeps sending during the hold-off because its ``phase`` 0 flits are
what tell the peer about the link reset. A peer that has heard a non-init flit
from this end or has sent a protocol flit declares fatal (peer reset) on the
first of them, and any other peer goes back to fresh and answers. Nothing that
the end sends during the hold-off depends on a received flit.

.. list-table::
   :header-rows: 1

   * - Peer at the link reset
     - How the exchange completes
   * - Link reset in the same cycle
     - Both ends send ``phase`` 0 through their hold-offs. Each then takes the
       other's flits, which were sent after the link resets.
   * - Link reset earlier
     - The peer takes this end's ``phase`` 0 flits once its own hold-off is
       over and answers with ``phase`` 1. This end takes the peer's flits after
       its hold-off.
   * - Fatal, link reset later
     - This end stays fresh in init with no timeout. Once the peer has been
       link reset, the exchange completes as in the row above, with the roles
       swapped.
   * - Not fatal
     - The peer declares fatal (then as in the row above) or goes back to
       fresh and answers with ``phase`` 1 flits, which this end takes after its
       hold-off.

A reset by ``rst_n`` needs the hold-off for the same reason. An end reset
alone finds in its receive channel the flits that its peer sent before the
reset. If the peer was still fresh, they can include ``phase`` 1 init flits,
and without the hold-off the reset end would complete its exchange on them and
send protocol flits before the peer had seen the reset. An old acknowledge
behind them could then free a new flit that the peer never received. The peer
declares fatal on the reset end's ``phase`` 0 flits, and once the peer has been
link reset, its fresh flits make the reset end declare fatal too. With the
hold-off the reset end stays fresh in ``phase`` 0 until the peer has seen its
reset, so only the peer declares fatal (or, if it is not committed, goes back
to fresh and answers), and a link reset of the peer alone brings the link back.
Flits that the reset end had accepted before the reset are delivered at most
once and in order, and those not delivered are lost with its state, with no
log. Every flit that the peer had accepted is delivered exactly once and in
order, or lies in the range of the peer's fatal log.

You will notice the hold-off after a reset of both ends together. The channels
then hold no old flits, but each end still drops the other's init flits until
its hold-off is over, so the bring-up takes up to ``INIT_HOLDOFF`` cycles longer
(256 cycles, under half a microsecond).

Retry
-----

An end starts a retry when, in the active state, it receives a bad flit, a
framing error or a lost flit. A bad flit starts a retry only if ``phy_link_up``
stays high through the cycle after its last beat. It sends a retry request
carrying its expected sequence number ``E`` (and ``ack = E - 1``, stamped in the
same cycle). The peer applies the request's acknowledge, checks that ``E`` lies
between its oldest unacknowledged sequence number and its next number to assign
(both included, otherwise it declares fatal), finishes the flit it is sending,
sends a retry acknowledge carrying ``E`` and replays every flit from ``E`` up to
its last assigned number. No new flit is sent during a replay. A retry request
that arrives during a replay finishes the current flit and rewinds again. The
replay starts at ``E`` even if an acknowledge that arrives before the rewind has
freed ``E``, because no new flit overwrites a freed entry while a rewind is
pending or a replay runs. The far end discards the duplicates.

The retry ends when flit ``E`` is delivered, or when a good idle flit carries
``E`` (the peer has nothing from ``E`` on). A request not yet sent when the
retry ends is withdrawn. A request counts as sent once it is chosen at a flit
boundary, where ``E`` is stamped. The PHY can then hold the end of the flit
ahead of it, so its first beat can leave after ``E`` has been delivered and
carry a number below the expected one. Until the matching retry acknowledge
arrives, further bad flits are expected and only counted. After it, a bad or
unexpected flit means the replay was hit, and a new request is sent at once. If
no success comes within ``RETRY_TIMEOUT`` cycles of a request being sent, the
request is sent again. After four requests without success the end raises
``phy_retrain_req``. After a retrain the retry stays open and the init
exchange's replay serves as its next request. When the link becomes active the
retry's timer starts and its retry acknowledge counts as already seen, so a bad
or unexpected flit in that replay causes a new request at once. If the retry
fails again after the second retrain, the end declares fatal. The tries start
from zero again at each retrain, and the init replay counts as the first try of
the next four. A link drop does not restart the tries, and the init replay after
it counts as the next try. An init timeout with no retry open opens one for the
expected number, so its retrains and fatal cause 1 follow as for any retry, and
its success counts in ``CNT_CRC``. The tries and retrains are counted per retry
and cleared when a retry succeeds.

You should program ``RETRY_TIMEOUT`` to at least the round trip of a request
and its replayed flit, which is the two one-way channel delays plus about 40
cycles. The block accepts any value but 0, and a shorter timeout only costs
repeated requests as long as four timeouts, each followed by a flit, outlast
the round trip. Once they do not, a single lost flit on an otherwise quiet
channel can use up the tries before the replay arrives, at each retrain again,
until the end declares fatal. The reset value of 512 covers one-way delays of
more than 200 cycles.

Errors and their outcomes
-------------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
     - Counter
     - Severity
   * - Bad CRC, framing error, reserved type or lost flit, recovered
     - Retry, flit delivered once
     - ``CNT_CRC`` (once per successful retry)
     - low
   * - Retry request received (or replay at activation)
     - Rewind and replay
     - ``CNT_REPLAY`` (once per rewind)
     - low
   * - Single-bit upset in a replayed word
     - Corrected, flit sent intact
     - ``CNT_ECC_CORR`` (once per word)
     - low
   * - Uncorrectable upset in a replayed word
     - The word is never sent. The whole beat that holds it goes out as zeros
       (with the current acknowledge stamped into the header if it is the first
       beat), its flit's CRC is inverted, no further flit is replayed, and the
       end declares fatal when that flit has been sent.
     - ``CNT_ECC_UNCORR`` (once per word)
     - high
   * - Four failed requests of one retry, or a non-fresh init timeout
     - ``phy_retrain_req``
     - ``CNT_RETRAIN``
     - medium
   * - Retry failed after the second retrain
     - Fatal, cause 1
     - ``CNT_FATAL``
     - high
   * - Retry request outside the window
     - Fatal, cause 2
     - ``CNT_FATAL``
     - high
   * - Acknowledge outside the outstanding range
     - Fatal, cause 3
     - ``CNT_FATAL``
     - high
   * - Peer's expected number at activation outside the window
     - Fatal, cause 4
     - ``CNT_FATAL``
     - high
   * - Fresh phase 0 init flit after traffic from the peer
     - Fatal, cause 5
     - ``CNT_FATAL``
     - high
   * - Uncorrectable ECC error
     - Fatal, cause 6
     - ``CNT_FATAL``
     - high

An acknowledge ``A`` is in range when ``(A - (ack_ptr - 1)) mod 2**SEQ_W`` is at
most the number of unacknowledged flits. ``A = ack_ptr - 1`` changes nothing.

A fatal error stops the end. ``s_tx_ready`` stays low, nothing more leaves on
``m_rx`` or ``m_phy_tx`` and the link state reads fatal. The fatal log holds the
cause, the acknowledge pointer ``ack_ptr`` (the oldest unacknowledged sequence
number) and the write pointer ``wr_ptr`` (the next number to assign). Every flit
from ``ack_ptr`` up to ``wr_ptr - 1`` was accepted and may not have been
delivered by the peer. These are exactly the flits that software must treat as
lost. Software reads the log and then sets ``CTRL.LINK_RESET``.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. ``s_apb_pready`` is
high in every cycle while ``rst_n`` is high, so every transfer completes in its
access phase. Read data is the register value in the access phase. A write takes
effect at the end of the access phase, with ``s_apb_pstrb`` selecting the bytes
written. ``s_apb_pslverr`` is high in the access phase of a transfer to an
unmapped or unaligned address, or a write to a read-only register. Such a write
changes nothing, and such a read returns zero. A write to ``FIRST_ERR`` or
``FATAL_LOG`` never sets ``s_apb_pslverr``, and their bits other than bit 0 are
ignored on write.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x544C5201
     - Block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - Control and injection
   * - 0x008
     - ``RETRY_TIMEOUT``
     - RW
     - 512
     - Bits 15:0, retry timeout in cycles. Software must not write 0, and
       should write at least the round trip (see Retry).
   * - 0x00C
     - ``INIT_TIMEOUT``
     - RW
     - 4096
     - Bits 19:0, non-fresh init exchange timeout in cycles. Software must not
       write 0. A write applies at once. An exchange that has already run the
       new value times out in the first cycle in which the register holds it.
   * - 0x010
     - ``LINK_STATUS``
     - RO
     - 0x20
     - Link status
   * - 0x014
     - ``INT_STATUS``
     - W1C
     - 0
     - Interrupt status per severity
   * - 0x018
     - ``INT_ENABLE``
     - RW
     - 0x7
     - Event capture enable per severity
   * - 0x01C
     - ``INT_MASK``
     - RW
     - 0
     - Interrupt mask per severity
   * - 0x020
     - ``CNT_CRC``
     - RW
     - 0
     - Corrected CRC errors (successful retries)
   * - 0x024
     - ``CNT_REPLAY``
     - RW
     - 0
     - Replays started
   * - 0x028
     - ``CNT_ECC_CORR``
     - RW
     - 0
     - Corrected ECC words
   * - 0x02C
     - ``CNT_ECC_UNCORR``
     - RW
     - 0
     - Uncorrectable ECC words
   * - 0x030
     - ``CNT_RETRAIN``
     - RW
     - 0
     - Retrains requested
   * - 0x034
     - ``CNT_FATAL``
     - RW
     - 0
     - Fatal errors
   * - 0x040
     - ``FIRST_ERR``
     - RO, W1C bit 0
     - 0
     - First-error log
   * - 0x044
     - ``FATAL_LOG``
     - RO, W1C bit 0
     - 0
     - Fatal log
   * - 0x050
     - ``INIT_HOLDOFF``
     - RW
     - 256
     - Bits 15:0, init hold-off after a link reset, in cycles. 0 turns it off.
       The reset value is ``HOLDOFF_RESET``.

.. list-table:: CTRL fields
   :header-rows: 1

   * - Bit
     - Field
     - Description
   * - 0
     - ``LINK_RESET``
     - Write 1 to reset the link for one cycle. Reads as 0.
   * - 1
     - ``INJ_CRC``
     - While set, the next protocol flit sent (new or replayed) has all 32 CRC
       bits inverted. Cleared by the block when that flit is chosen.
   * - 2
     - ``INJ_ECC_SINGLE``
     - While set, the next new protocol flit has bit 0 of lane 0 of its first
       stored word inverted (a correctable error, seen only if the flit is
       replayed). Cleared by the block when that word is written.
   * - 3
     - ``INJ_ECC_DOUBLE``
     - As ``INJ_ECC_SINGLE`` with bits 0 and 1 inverted (uncorrectable). If both
       ECC bits are set, the double error is injected and both bits clear.

A write with ``s_apb_pstrb[0]`` set loads all three injection bits, so writing 0
cancels a pending injection.

A word is 64 data bits and 8 Hsiao check bits. A stored beat is eight words, lane
``i`` holding beat bits ``64*i +: 64``.

.. list-table:: LINK_STATUS fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 2:0
     - ``STATE``
     - Link state code
   * - 3
     - ``RETRY_OPEN``
     - A local retry is open
   * - 4
     - ``RETRAIN_REQ``
     - ``phy_retrain_req``
   * - 5
     - ``FRESH``
     - Fresh flag
   * - 15:8
     - ``EXPECTED``
     - Next sequence number to deliver
   * - 23:16
     - ``WR_PTR``
     - Next sequence number to assign. A first beat that waits behind a replay
       is counted once its flit enters the transmit head.
   * - 31:24
     - ``ACK_PTR``
     - Oldest unacknowledged sequence number

``INT_STATUS``, ``INT_ENABLE`` and ``INT_MASK`` have one bit per severity: bit 0
low, bit 1 medium, bit 2 high. An event sets its severity's status bit when that
bit of ``INT_ENABLE`` is set. ``INT_ENABLE`` does not affect the counters or
the logs, which count and capture every event. ``irq`` is high while any status bit is set whose
mask bit is clear. The severities follow the router chapter of *Soft Errors in
Modern Electronic Systems* (chapter 10): corrected events are low (corrected CRC,
replay, ECC corrected), a retrain is medium, and fatal errors and uncorrectable
ECC errors are high.

The six counters are 32 bits and saturate at 0xFFFFFFFF. Software may write any
value to a counter, for example 0 to clear it.

.. list-table:: FIRST_ERR fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``VALID``
     - A first error is held. Write 1 to clear the whole log to zero.
   * - 3:1
     - ``CLASS``
     - 0 corrected CRC, 1 replay, 2 ECC corrected, 3 ECC uncorrectable,
       4 retrain, 5 fatal
   * - 15:8
     - ``SEQ``
     - Sequence number of the event

The first-error log captures the first counted event while ``VALID`` is clear and
then holds it until software clears it. Its sequence number is the retry's
expected number (corrected CRC, retrain), the replay's first number (replay), the
word's flit (ECC) or the acknowledge pointer (fatal).

.. list-table:: FATAL_LOG fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``VALID``
     - A fatal error is logged. Write 1 to clear the whole log to zero.
   * - 7:4
     - ``CAUSE``
     - Fatal cause code (see the table of errors)
   * - 15:8
     - ``ACK_PTR``
     - Oldest unacknowledged sequence number at the fatal error
   * - 23:16
     - ``WR_PTR``
     - Next sequence number to assign at the fatal error

The fatal log is written at a fatal error while ``VALID`` is clear, and held
until software clears it. Neither log is cleared by a link reset.

Simultaneous events
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - APB write to a counter in the cycle it counts an event
     - The counter takes the written value plus one (saturating).
   * - APB read of a counter in the cycle it counts an event
     - The read returns the value before the increment.
   * - W1C of an ``INT_STATUS`` bit in the cycle an event of that severity
       occurs
     - The bit stays set.
   * - W1C of ``FIRST_ERR.VALID`` or ``FATAL_LOG.VALID`` in the cycle a new
       event would be logged
     - The log is cleared and captures the new event.
   * - Several events in one cycle
     - Every counter counts its own. The first-error log takes the lowest
       class code.
   * - APB write of 1 to an injection bit in the cycle the block clears it
     - The bit stays set, and the next flit gets the injection.
   * - Several fatal causes in one cycle
     - The lowest cause code is logged.
   * - A retry request whose acknowledge is out of range
     - Fatal, cause 3, whatever its ``E``.
   * - A retry request and the init exchange's rewind in the same cycle
     - The retry request is served with its retry acknowledge.
   * - A retry request arriving while a replay is running
     - The current flit is finished, then the replay restarts at the new
       request's number.
   * - An acknowledge arriving during a replay
     - It frees buffer entries but never changes the replay. The peer discards
       the duplicates.

Latency
-------

The targets below hold at a 64-cycle one-way channel with the agent always
offering. Cycles in which the PHY holds ``m_phy_tx_ready`` low with a beat
waiting are not counted.

.. list-table::
   :header-rows: 1

   * - Measure
     - From
     - To
     - Target
   * - Transmit latency (error-free)
     - first beat accepted on ``s_tx``
     - first beat of that flit on ``m_phy_tx``
     - at most 2 cycles
   * - Receive latency
     - last beat of a flit on ``s_phy_rx``
     - first beat of that flit on ``m_rx``
     - at most 3 cycles
   * - Retry recovery
     - last beat of a corrupted flit's bad copy on the receiver's ``s_phy_rx``
     - last beat of its good copy on that end's ``m_rx``
     - at most 168 cycles
   * - Fill, error-free
     - PHY flit slots offered
     - slots whose flit is delivered
     - at least 99%
   * - Fill, one flit error in a thousand each way
     - PHY flit slots offered
     - slots whose flit is delivered
     - at least 93%

Fill is measured for each direction on its own, over a window that opens and
closes at a first beat on the sender's ``m_phy_tx``. The offered slots are the
cycles inside the window in which the sender's PHY holds ``m_phy_tx_ready`` high,
divided by four. A slot counts as filled only when the copy it carries is the
copy of a protocol flit that the far end delivers on ``m_rx``. Replayed copies
that are discarded as duplicates, damaged copies, retry requests and
acknowledges, init flits and idle flits leave their slots unfilled. Each copy is
judged by the window it was sent in, wherever it is at the window's edges, so a
flit in flight when the window closes still counts if it is delivered later.

Response bound
~~~~~~~~~~~~~~

Once no fault is injected, the oldest flit that an end has accepted and its
peer has not yet delivered must be delivered within this many cycles, or an end
must be fatal::

   H + 12 T + 4 (R + I) + 2 (D_AB + D_BA) + 4 WINDOW + S + 64

``T`` and ``I`` are the larger of the two ends' ``RETRY_TIMEOUT`` and
``INIT_TIMEOUT``, ``R`` is the longest time the PHY takes to answer
``phy_retrain_req``, and ``D_AB`` and ``D_BA`` are the one-way channel delays
without stall cycles. ``S`` counts the cycles since the count started in which
either PHY held ``m_phy_tx_ready`` low, once for each end, and ``H`` is the
part of a hold-off that still has to run when the count starts.

The count starts at the latest of the last fault, the flit's acceptance and
the delivery of the flit ahead of it. A link that leaves the active state on
its own, for a retrain, an init exchange or an ``INIT_TIMEOUT``, does not
restart it. These events are faults:

- a flit or beat that the link corrupts, drops, cuts short or forges, in either
  direction, and a change of a channel delay,
- ``phy_link_up`` low at an end while its peer's ``phy_retrain_req`` is low, so
  a link drop, but not the PHY's retrain of the peer,
- a stored-bit upset in the replay buffer, and a CRC or ECC injection through
  ``CTRL``,
- a reset by ``rst_n`` or a link reset of either end, and a fatal error.

The bound follows from the retry rules. The receiving end's retry sends at most
four requests, waiting ``RETRY_TIMEOUT`` after each, before each of its two
retrains and after the second, which gives ``12 T``. Each retrain waits for the
PHY's answer and for an init exchange that either ends or times out within
``INIT_TIMEOUT``, and the sending end's own retry can take the link through two
more retrains, which gives ``4 (R + I)``. After the last exchange a request and
its replay cross the channel once each way, behind at most a full window of
replayed duplicates at four cycles a flit, and 64 cycles cover the flit
boundaries and the transmit and receive pipelines. The bound covers every
escalation that the retry rules allow, so it is far above the time a single
recovery takes.

This bound is checked in simulation only, in every test of the testbench. No
proof reaches it or any other bound on the whole wait. On the reduced build,
with a ``RETRY_TIMEOUT`` of 8 and an ``INIT_TIMEOUT`` of 28, the proofs show
that from any state the link can reach, a quiet channel brings a delivery,
a fatal end or a counted retry event (a rise of a retry count, a retrain, a
stall or a change of link state) within 48 cycles, but not that these events
stop (see *Formal proofs*, section *P7 in two parts*).
