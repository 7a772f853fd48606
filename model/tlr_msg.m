-- Turangi-LLR retry protocol

const
  SEQ_MOD: 4;
  WINDOW: 2;
  CHAN_CAP: 2;
  LOSS_BUDGET: 2;
  RESET_BUDGET: 1;
  DROP_BUDGET: 1;
  MAX_TRIES: 2;
  MAX_RETRAINS: 1;

  -- most losses that cannot exhaust the retries at these limits
  SAFE_LOSSES: 2;

type
  end_t: 0..1;
  seq_t: 0..SEQ_MOD-1;
  tag_t: 0..2*SEQ_MOD-1;
  idx_t: 0..WINDOW-1;
  fill_t: 0..CHAN_CAP;
  slot_t: 0..CHAN_CAP-1;

  kind_t: enum { PROTOCOL, IDLE, RETRY_REQ, RETRY_ACK, INIT_FLIT, BAD };
  link_t: enum { DOWN, INIT, ACTIVE, RETRAIN, FATAL };
  cause_t: enum { CAUSE_NONE, CAUSE_RETRY_EXHAUSTED, CAUSE_REQ_WINDOW,
                  CAUSE_ACK_RANGE, CAUSE_INIT_WINDOW, CAUSE_PEER_RESET };

  -- The tag is the sequence number extended by one generation bit. It
  -- stands for the data written for that flit and never goes on the wire.
  flit_t: record
    kind: kind_t;
    seq: seq_t;
    ack: seq_t;
    ack_valid: boolean;
    tag: tag_t;
    torn: boolean;
    fresh: boolean;
    phase: boolean;
  end;

  chan_t: record
    fill: fill_t;
    slot: array[slot_t] of flit_t;
  end;

  entry_t: record
    tag: tag_t;
    torn: boolean;
  end;

  node_t: record
    link: link_t;
    cause: cause_t;

    -- link state and init
    fresh: boolean;
    phase: boolean;
    phase1_sent: boolean;
    peer_ready: boolean;
    peer_seq: seq_t;
    heard_noninit: boolean;
    sent_new: boolean;
    answered: boolean;
    holdoff: boolean;

    -- transmit and replay buffer, pointers held as tags
    wr: tag_t;
    ackp: tag_t;
    rp: tag_t;
    buf: array[idx_t] of entry_t;
    partial: boolean;
    rewind_pending: boolean;
    rewind_seq: seq_t;
    ack_req: boolean;
    ack_seq: seq_t;

    -- receive
    rx_expected: seq_t;
    rx_ack_valid: boolean;

    -- local retry machine
    retry_open: boolean;
    req: boolean;
    timer: boolean;
    ack_seen: boolean;
    tries: 0..MAX_TRIES;
    retrains: 0..MAX_RETRAINS;
  end;

var
  node: array[end_t] of node_t;
  chan: array[end_t] of chan_t;
  delivered: array[end_t] of tag_t;

  -- During an end's hold-off: the flits at the head of its own channel that
  -- it sent before the link reset, and then the flits at the head of the
  -- peer's channel that the peer sent before it received the last of those
  old_flits: array[end_t] of fill_t;
  echo_flits: array[end_t] of fill_t;
  link_up: boolean;
  losses_left: 0..LOSS_BUDGET;
  resets_left: 0..1;
  drops_left: 0..1;
  upset: boolean;

-- Modular arithmetic

function peer(i: end_t): end_t;
begin
  return 1 - i;
end;

function seq_of(t: tag_t): seq_t;
begin
  return t % SEQ_MOD;
end;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function tag_diff(a: tag_t; b: tag_t): tag_t;
begin
  return (a + 2*SEQ_MOD - b) % (2*SEQ_MOD);
end;

function tag_add(a: tag_t; n: tag_t): tag_t;
begin
  return (a + n) % (2*SEQ_MOD);
end;

function outstanding(i: end_t): tag_t;
begin
  return tag_diff(node[i].wr, node[i].ackp);
end;

function replaying(i: end_t): boolean;
begin
  return node[i].rp != node[i].wr;
end;

function in_flight(c: end_t; k: kind_t): boolean;
begin
  for s: slot_t do
    if s < chan[c].fill & chan[c].slot[s].kind = k then
      return true;
    end;
  end;
  return false;
end;

-- Canonical form

procedure tidy(i: end_t);
var
  low: tag_t;
  live: array[idx_t] of boolean;
begin
  alias n: node[i] do

    -- keep entries still to be acknowledged or replayed
    low := n.ackp;
    if tag_diff(n.wr, n.rp) > tag_diff(n.wr, low) then
      low := n.rp;
    end;
    if n.rewind_pending then
      if seq_diff(seq_of(n.wr), n.rewind_seq) > tag_diff(n.wr, low) then
        low := tag_diff(n.wr, seq_diff(seq_of(n.wr), n.rewind_seq));
      end;
    end;
    for k: idx_t do
      live[k] := false;
    end;
    while low != n.wr do
      live[low % WINDOW] := true;
      low := tag_add(low, 1);
    end;
    for k: idx_t do
      if !live[k] then
        undefine n.buf[k];
      end;
    end;

    -- clear idle fields
    if !n.rewind_pending then undefine n.rewind_seq; end;
    if !n.ack_req then undefine n.ack_seq; end;
    if n.link != INIT then
      n.phase := false;
      n.phase1_sent := false;
      n.peer_ready := false;
      undefine n.peer_seq;
    elsif !n.phase then
      undefine n.peer_seq;
    end;
    if !n.retry_open then
      n.req := false;
      n.timer := false;
      n.ack_seen := false;
      n.tries := 0;
      n.retrains := 0;
    end;
    if n.link != FATAL then
      n.cause := CAUSE_NONE;
    end;
    if !n.holdoff then
      old_flits[i] := 0;
      echo_flits[i] := 0;
    end;
  end;
end;

procedure tidy_chan(c: end_t);
begin
  for s: slot_t do
    if s >= chan[c].fill then
      undefine chan[c].slot[s];
    end;
  end;
end;

-- Channel

procedure push(c: end_t; f: flit_t);
begin
  assert chan[c].fill < CHAN_CAP "push into a full channel";
  chan[c].slot[chan[c].fill] := f;
  chan[c].fill := chan[c].fill + 1;
  node[c].answered := f.kind != RETRY_ACK;
end;

-- Count down the hold-off's flits as they leave the head of channel c
procedure age_holdoff(c: end_t; gone: fill_t);
begin
  if echo_flits[peer(c)] > gone then
    echo_flits[peer(c)] := echo_flits[peer(c)] - gone;
  else
    echo_flits[peer(c)] := 0;
  end;
  if old_flits[c] > 0 then
    if old_flits[c] > gone then
      old_flits[c] := old_flits[c] - gone;
    else
      old_flits[c] := 0;
      echo_flits[c] := chan[peer(c)].fill;
    end;
  end;
end;

procedure remove(c: end_t; s: slot_t);
begin
  assert s = 0 "flit taken from inside a channel";
  for k: slot_t do
    if k >= s & k + 1 < chan[c].fill then
      chan[c].slot[k] := chan[c].slot[k + 1];
    end;
  end;
  chan[c].fill := chan[c].fill - 1;
  tidy_chan(c);
  age_holdoff(c, 1);
end;

procedure flush(c: end_t);
begin
  chan[c].fill := 0;
  tidy_chan(c);
  age_holdoff(c, CHAN_CAP);
end;

-- Header stamp

procedure stamp(i: end_t; var f: flit_t; k: kind_t; s: seq_t);
begin
  undefine f;
  f.kind := k;
  f.seq := s;
  f.ack_valid := node[i].rx_ack_valid;
  if f.ack_valid then
    f.ack := seq_diff(node[i].rx_expected, 1);
  end;
end;

-- Link state changes

procedure declare_fatal(i: end_t; c: cause_t);
begin
  alias n: node[i] do
    assert !(n.fresh & c = CAUSE_RETRY_EXHAUSTED) "fresh end gives up";
    n.link := FATAL;
    n.cause := c;
    n.partial := false;
    n.retry_open := false;
    n.rewind_pending := false;
    n.ack_req := false;
    n.rp := n.wr;
  end;
end;

procedure enter_init(i: end_t);
begin
  alias n: node[i] do
    n.link := INIT;
    n.phase := false;
    n.phase1_sent := false;
    n.peer_ready := false;
  end;
end;

procedure clear_link(i: end_t);
begin
  alias n: node[i] do
    n.cause := CAUSE_NONE;
    n.fresh := true;
    n.heard_noninit := false;
    n.sent_new := false;
    n.answered := true;
    n.holdoff := false;
    n.wr := 0;
    n.ackp := 0;
    n.rp := 0;
    n.partial := false;
    n.rewind_pending := false;
    n.ack_req := false;
    n.rx_expected := 0;
    n.rx_ack_valid := false;
    n.retry_open := false;
    if link_up then
      enter_init(i);
    else
      n.link := DOWN;
    end;
  end;
  delivered[i] := 0;
end;

-- Count the flits in flight that the hold-off must outlast
procedure start_holdoff(i: end_t);
begin
  node[i].holdoff := true;
  old_flits[i] := chan[i].fill;
  echo_flits[i] := 0;
  if old_flits[i] = 0 then
    echo_flits[i] := chan[peer(i)].fill;
  end;
end;

procedure activate(i: end_t);
begin
  alias n: node[i] do
    n.link := ACTIVE;
    n.fresh := false;

    -- Rewind to the peer's expected number behind a retry acknowledge.
    -- An acknowledge taken after the init flit can have passed that number,
    -- and then the replay starts at the acknowledge pointer.
    n.rewind_pending := true;
    n.rewind_seq := n.peer_seq;
    if seq_diff(n.peer_seq, seq_of(n.ackp)) > outstanding(i) then
      n.rewind_seq := seq_of(n.ackp);
    end;
    n.ack_req := true;
    n.ack_seq := n.rewind_seq;

    -- An open retry restarts its timer with the acknowledge taken as seen,
    -- because the init replay has no retry acknowledge to wait for.
    if n.retry_open then
      n.req := false;
      n.timer := true;
      n.ack_seen := true;
      if n.tries < MAX_TRIES then
        n.tries := n.tries + 1;
      end;
    end;
  end;
end;

procedure try_activate(i: end_t);
begin
  if node[i].link = INIT & node[i].phase1_sent & node[i].peer_ready then
    activate(i);
  end;
end;

procedure retrain_or_fatal(i: end_t);
begin
  alias n: node[i] do
    if !n.retry_open then
      n.retry_open := true;
      n.tries := 0;
      n.retrains := 0;
    end;
    if n.retrains < MAX_RETRAINS then
      n.retrains := n.retrains + 1;
      n.tries := 0;
      n.req := false;
      n.timer := false;
      n.ack_seen := false;
      n.link := RETRAIN;
    else
      declare_fatal(i, CAUSE_RETRY_EXHAUSTED);
    end;
  end;
end;

-- Local retry machine events

procedure retry_fail(i: end_t);
begin
  alias n: node[i] do
    if n.link != ACTIVE then
      return;
    end;
    if !n.retry_open then
      n.retry_open := true;
      n.req := true;
      n.timer := false;
      n.ack_seen := false;
      n.tries := 0;
      n.retrains := 0;
    elsif n.ack_seen then
      n.req := true;
    end;
  end;
end;

procedure retry_success(i: end_t);
begin
  if node[i].link = ACTIVE then
    node[i].retry_open := false;
  end;
end;

-- Buffer acknowledge

procedure apply_ack(i: end_t; a: seq_t);
var
  step: seq_t;
begin
  alias n: node[i] do
    step := seq_diff((a + 1) % SEQ_MOD, seq_of(n.ackp));
    if step > outstanding(i) then
      declare_fatal(i, CAUSE_ACK_RANGE);
    else
      n.ackp := tag_add(n.ackp, step);
    end;
  end;
end;

-- Receive one good flit

procedure take_peer_seq(i: end_t; p: seq_t);
begin
  if seq_diff(p, seq_of(node[i].ackp)) > outstanding(i) then
    declare_fatal(i, CAUSE_INIT_WINDOW);
  else
    node[i].peer_seq := p;
  end;
end;

procedure receive_init(i: end_t; f: flit_t);
begin
  alias n: node[i] do
    if n.link = INIT then

      -- A fresh flit of either phase is checked here as well as in ACTIVE,
      -- because after a link drop the end that was active waits in INIT
      -- while its fresh peer may already be in phase 1. The end cannot tell
      -- a reset peer from one that lost the link, so once it has sent a
      -- protocol flit the peer may have delivered, it must declare fatal.
      if f.fresh & !n.fresh then
        if n.heard_noninit | n.sent_new then
          declare_fatal(i, CAUSE_PEER_RESET);
          return;
        end;
        n.fresh := true;
      end;

      if n.fresh & !f.fresh then
        return;
      end;
      n.phase := true;
      take_peer_seq(i, f.seq);
      if n.link = FATAL then
        return;
      end;
      if f.phase then
        n.peer_ready := true;
      end;
      try_activate(i);

    elsif n.link = ACTIVE & !f.phase then
      if f.fresh then
        if n.heard_noninit | n.sent_new then
          declare_fatal(i, CAUSE_PEER_RESET);
          return;
        end;
        n.fresh := true;
      end;
      enter_init(i);
      n.phase := true;
      take_peer_seq(i, f.seq);
    end;
  end;
end;

procedure receive_other(i: end_t; f: flit_t; stale: boolean);
var
  d: seq_t;
  x: seq_t;
begin
  alias n: node[i] do
    n.heard_noninit := true;
    if n.link = INIT then
      n.peer_ready := true;
    end;

    if f.ack_valid then
      apply_ack(i, f.ack);
      if n.link = FATAL then
        return;
      end;
    end;

    switch f.kind
    case PROTOCOL:
      d := seq_diff(f.seq, n.rx_expected);
      if d = 0 then
        assert !f.torn "delivered a flit with stale beats";

        -- A flit the peer sent before its link reset belongs to the log of
        -- its fatal error, which names it as possibly delivered
        if !stale then
          assert f.tag = delivered[peer(i)] "delivered out of order or twice";
          assert tag_diff(node[peer(i)].wr, f.tag) >= 1 "delivered a flit never sent";
          delivered[peer(i)] := tag_add(delivered[peer(i)], 1);
        end;
        n.rx_expected := (n.rx_expected + 1) % SEQ_MOD;
        n.rx_ack_valid := true;
        retry_success(i);
      elsif d < SEQ_MOD - WINDOW then
        retry_fail(i);
      end;

    case IDLE:
      if f.seq = n.rx_expected then
        retry_success(i);
      else
        retry_fail(i);
      end;

    case RETRY_REQ:
      if n.link = ACTIVE then
        x := f.seq;
        if seq_diff(x, seq_of(n.ackp)) > outstanding(i) then
          declare_fatal(i, CAUSE_REQ_WINDOW);
          return;
        end;
        n.ack_req := true;
        n.ack_seq := x;
        n.rewind_pending := true;
        n.rewind_seq := x;
      end;

    case RETRY_ACK:
      if n.link = ACTIVE & n.retry_open & f.seq = n.rx_expected then
        n.ack_seen := true;
      end;

    else
      error "unexpected flit kind";
    end;

    try_activate(i);
  end;
end;

-- Transmit choice at a flit boundary

procedure boundary(i: end_t; offered: boolean);
var
  f: flit_t;
  e: entry_t;
begin
  alias n: node[i] do
    if n.link = INIT then
      stamp(i, f, INIT_FLIT, n.rx_expected);
      f.fresh := n.fresh;
      f.phase := n.phase;
      push(i, f);
      if n.phase then
        n.phase1_sent := true;
        try_activate(i);
      end;
      return;
    end;

    if n.req then
      stamp(i, f, RETRY_REQ, n.rx_expected);
      push(i, f);
      n.req := false;
      n.timer := true;
      n.ack_seen := false;
      if n.tries < MAX_TRIES then
        n.tries := n.tries + 1;
      end;

    elsif n.ack_req then
      stamp(i, f, RETRY_ACK, n.ack_seq);
      push(i, f);
      n.ack_req := false;

    elsif replaying(i) & !n.rewind_pending then
      e := n.buf[n.rp % WINDOW];
      stamp(i, f, PROTOCOL, seq_of(n.rp));
      f.tag := e.tag;
      f.torn := e.torn;
      push(i, f);
      n.rp := tag_add(n.rp, 1);

    elsif offered & !replaying(i) & !n.rewind_pending & outstanding(i) < WINDOW then

      -- take beat 0 of a new flit; beats 1 to 3 follow before it is sent
      n.buf[n.wr % WINDOW].tag := n.wr;
      n.buf[n.wr % WINDOW].torn := true;
      n.wr := tag_add(n.wr, 1);
      n.rp := n.wr;
      n.partial := true;
      n.sent_new := true;

    else
      -- An idle names the next number to assign, so it must not go out
      -- ahead of a replay
      if n.rewind_pending | replaying(i) then
        error "idle sent ahead of a replay";
      end;
      stamp(i, f, IDLE, seq_of(n.wr));
      push(i, f);
    end;

    -- An acknowledge that arrived after the window check can leave the
    -- rewind target below the acknowledge pointer. Those entries are still
    -- intact, because no new flit is written while a rewind is pending.
    if n.rewind_pending then
      n.rp := tag_diff(n.wr, seq_diff(seq_of(n.wr), n.rewind_seq));
      n.rewind_pending := false;
    end;
  end;
end;

startstate
begin
  link_up := true;
  losses_left := LOSS_BUDGET;
  resets_left := RESET_BUDGET;
  drops_left := DROP_BUDGET;
  upset := false;
  for i: end_t do
    undefine node[i];
    chan[i].fill := 0;
    old_flits[i] := 0;
    echo_flits[i] := 0;
  end;
  for i: end_t do
    tidy_chan(i);
    clear_link(i);
    tidy(i);
  end;
end;

-- Only end 0 takes new flits from its packer. End 1 still sends idle and
-- control flits, so retries in both directions can meet.

ruleset i: end_t do

  rule "send at flit boundary"
    (node[i].link = INIT | node[i].link = ACTIVE) & !node[i].partial &
    chan[i].fill < CHAN_CAP
  ==>
  begin
    boundary(i, false);
    tidy(i);
  end;

  rule "send new flit at flit boundary"
    i = 0 & node[i].link = ACTIVE & !node[i].partial & chan[i].fill < CHAN_CAP &
    !node[i].req & !node[i].ack_req & !node[i].rewind_pending &
    !replaying(i) & outstanding(i) < WINDOW
  ==>
  begin
    boundary(i, true);
    tidy(i);
  end;

  -- Beats 1 to 3 of a new flit are written even when the link has left
  -- ACTIVE, so that the flit can be replayed after the init exchange.
  rule "finish new flit"
    node[i].partial &
    (node[i].link != ACTIVE | chan[i].fill < CHAN_CAP)
  ==>
  var
    f: flit_t;
    t: tag_t;
  begin
    alias n: node[i] do
      t := tag_add(n.wr, 2*SEQ_MOD - 1);
      n.buf[t % WINDOW].torn := false;
      n.partial := false;
      if n.link = ACTIVE then
        stamp(i, f, PROTOCOL, seq_of(t));
        f.tag := t;
        f.torn := false;
        push(i, f);
      end;
    end;
    tidy(i);
  end;

  rule "receive flit"
    chan[peer(i)].fill > 0
  ==>
  var
    f: flit_t;
    stale: boolean;
  begin
    f := chan[peer(i)].slot[0];
    stale := node[peer(i)].holdoff & old_flits[peer(i)] > 0;
    remove(peer(i), 0);
    alias n: node[i] do
      if n.link = INIT | n.link = ACTIVE then
        if f.kind = BAD then
          retry_fail(i);
        elsif f.kind = INIT_FLIT then
          if !n.holdoff then
            receive_init(i, f);
          end;
        elsif n.link = ACTIVE | n.phase then
          receive_other(i, f, stale);
        end;
      end;
    end;
    tidy(i);
    tidy(peer(i));
  end;

  -- The timer is longer than a round trip, so it expires only after the
  -- request has been answered or lost and every answer has arrived,
  -- including the flit that follows a retry acknowledge.
  rule "retry timer expires"
    node[i].link = ACTIVE & node[i].retry_open & node[i].timer & !node[i].req &
    !in_flight(i, RETRY_REQ) &
    (node[peer(i)].link = ACTIVE | node[peer(i)].link = FATAL) &
    !node[peer(i)].ack_req & !node[peer(i)].rewind_pending &
    !replaying(peer(i)) & !node[peer(i)].partial &
    chan[peer(i)].fill = 0 & node[peer(i)].answered
  ==>
  begin
    alias n: node[i] do
      n.timer := false;
      if n.tries < MAX_TRIES then
        n.req := true;
      else
        retrain_or_fatal(i);
      end;
    end;
    tidy(i);
  end;

  -- A non-fresh exchange times out only when the peer cannot answer it.
  rule "init timer expires"
    node[i].link = INIT & !node[i].fresh &
    node[peer(i)].link = FATAL
  ==>
  begin
    retrain_or_fatal(i);
    tidy(i);
  end;

  rule "retrain done"
    node[i].link = RETRAIN & link_up
  ==>
  begin
    enter_init(i);
    tidy(i);
  end;

  rule "link up"
    node[i].link = DOWN & link_up
  ==>
  begin
    enter_init(i);
    tidy(i);
  end;

  rule "link drops at one end"
    drops_left > 0 & node[i].link != FATAL & node[i].link != DOWN
  ==>
  begin
    drops_left := 0;
    resets_left := 0;
    upset := true;
    node[i].link := DOWN;
    flush(i);
    flush(peer(i));
    tidy(i);
  end;

  -- Software may link reset a fatal end at any time. The end's flits sent
  -- before the reset can still be in its channel, and the peer's flits sent
  -- before it received them can follow them into this end.
  rule "software link reset of fatal end"
    node[i].link = FATAL
  ==>
  begin
    clear_link(i);
    start_holdoff(i);
    tidy(i);
  end;

  -- INIT_HOLDOFF covers a round trip, so the hold-off ends only once every
  -- flit counted above has arrived, and at any time after that.
  rule "hold-off ends"
    node[i].holdoff & old_flits[i] = 0 & echo_flits[i] = 0
  ==>
  begin
    node[i].holdoff := false;
    tidy(i);
  end;

  -- A reset by rst_n starts the hold-off like a link reset. Both channels
  -- keep their flits, so the peer's init flits sent before the reset can
  -- still reach the reset end.
  rule "reset one end"
    resets_left > 0
  ==>
  begin
    resets_left := 0;
    drops_left := 0;
    upset := true;
    undefine node[i];
    clear_link(i);
    start_holdoff(i);
    tidy(i);
  end;

  -- Every flit reaches the head of its channel before it is received, so
  -- losses are applied there only. No loss follows a reset or a link drop,
  -- to keep the run inside five minutes.
  rule "corrupt flit in channel"
    losses_left > 0 & !upset & chan[i].fill > 0 & chan[i].slot[0].kind != BAD
  ==>
  begin
    losses_left := losses_left - 1;
    undefine chan[i].slot[0];
    chan[i].slot[0].kind := BAD;
  end;

  rule "drop flit in channel"
    losses_left > 0 & !upset & chan[i].fill > 0
  ==>
  begin
    losses_left := losses_left - 1;
    remove(i, 0);
  end;

end;

rule "link drops at both ends"
  drops_left > 0 & link_up
==>
begin
  drops_left := 0;
  resets_left := 0;
  upset := true;
  link_up := false;
  for i: end_t do
    if node[i].link != FATAL then
      node[i].link := DOWN;
    end;
    flush(i);
    tidy(i);
  end;
end;

rule "link comes back"
  !link_up
==>
begin
  link_up := true;
end;

-- Delivery and buffer invariants

invariant "acknowledge never ahead of delivery"
  forall i: end_t do
    tag_diff(delivered[i], node[i].ackp) <= outstanding(i)
  end;

invariant "at most a window outstanding"
  forall i: end_t do
    outstanding(i) <= WINDOW
  end;

invariant "replay stays within the buffer"
  forall i: end_t do
    tag_diff(node[i].wr, node[i].rp) <= WINDOW
  end;

invariant "an end in its hold-off has taken no flit"
  forall i: end_t do
    node[i].holdoff ->
      (node[i].fresh & !node[i].phase & node[i].link != ACTIVE & node[i].link != FATAL)
  end;

invariant "fatal only after a reset or a link drop"
  forall i: end_t do
    node[i].link = FATAL -> (upset | LOSS_BUDGET > SAFE_LOSSES)
  end;

liveness "link settles with everything delivered"
  link_up &
  forall i: end_t do
    node[i].link = ACTIVE & chan[i].fill = 0 & !node[i].retry_open &
    !node[i].rewind_pending & !node[i].ack_req & !node[i].partial &
    node[i].wr = node[i].ackp & !replaying(i)
  end;
