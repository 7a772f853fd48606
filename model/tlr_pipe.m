-- Turangi-LLR transmit head and replay buffer

const
  SEQ_MOD: 4;
  WINDOW: 2;
  BEATS: 4;
  FIFO_DEPTH: 4;

type
  tag_t: 0..2*SEQ_MOD-1;
  beat_t: 0..BEATS-1;
  word_t: 0..WINDOW*BEATS-1;
  fifo_idx_t: 0..FIFO_DEPTH-1;
  fifo_fill_t: 0..FIFO_DEPTH;
  offset_t: 0..WINDOW;

  source_t: enum { SRC_RETRY_REQ, SRC_RETRY_ACK, SRC_REPLAY, SRC_NEW, SRC_IDLE };
  event_t: enum { EV_NONE, EV_ACK, EV_REQUEST, EV_LRSM_REQ, EV_DROP, EV_UP };

  -- A beat carries the flit it belongs to and the data tag it was built
  -- from. For a protocol beat the two must match.
  beat_rec: record
    valid: boolean;
    source: source_t;
    beat: beat_t;
    flit: tag_t;
    data: tag_t;
  end;

  read_rec: record
    valid: boolean;
    flit: tag_t;
    beat: beat_t;
    data: tag_t;
  end;

var
  -- link and requests
  active: boolean;
  drops_left: 0..1;
  lrsm_req: boolean;
  ack_req: boolean;
  rewind_pending: boolean;
  rewind_seq: tag_t;

  -- pointers, held as tags
  wr: tag_t;
  ackp: tag_t;
  sent: tag_t;
  rd: tag_t;
  rd_beat: beat_t;

  -- storage and read pipeline
  sram: array[word_t] of tag_t;
  sram_out: read_rec;
  corrected: read_rec;
  fifo: array[fifo_idx_t] of read_rec;
  fifo_fill: fifo_fill_t;

  -- transmit stages
  head: beat_rec;
  output: beat_rec;

  -- checker state
  req_wait: 0..BEATS+1;

function tag_diff(a: tag_t; b: tag_t): tag_t;
begin
  return (a + 2*SEQ_MOD - b) % (2*SEQ_MOD);
end;

function tag_add(a: tag_t; n: tag_t): tag_t;
begin
  return (a + n) % (2*SEQ_MOD);
end;

function address(flit: tag_t; beat: beat_t): word_t;
begin
  return (flit % WINDOW) * BEATS + beat;
end;

function in_flight(): 0..2;
var
  n: 0..2;
begin
  n := 0;
  if sram_out.valid then n := n + 1; end;
  if corrected.valid then n := n + 1; end;
  return n;
end;

function replay_active(): boolean;
begin
  return rd != wr | fifo_fill > 0 | in_flight() > 0;
end;

-- Canonical form

procedure tidy();
var
  low: tag_t;
  live: array[word_t] of boolean;
begin

  -- keep words of flits still to be acknowledged or replayed
  low := ackp;
  if tag_diff(wr, rd) > tag_diff(wr, low) then
    low := rd;
  end;
  if rewind_pending then
    if tag_diff(wr, rewind_seq) > tag_diff(wr, low) then
      low := rewind_seq;
    end;
  end;
  for w: word_t do
    live[w] := false;
  end;
  while low != wr do
    for b: beat_t do
      live[address(low, b)] := true;
    end;
    low := tag_add(low, 1);
  end;
  for w: word_t do
    if !live[w] then
      undefine sram[w];
    end;
  end;

  -- clear idle fields
  for k: fifo_idx_t do
    if k >= fifo_fill then
      undefine fifo[k];
    end;
  end;
  if !sram_out.valid then undefine sram_out; sram_out.valid := false; end;
  if !corrected.valid then undefine corrected; corrected.valid := false; end;
  if !head.valid then undefine head; head.valid := false; end;
  if !output.valid then undefine output; output.valid := false; end;
  if !rewind_pending then undefine rewind_seq; end;
  if rd = wr then rd_beat := 0; end;
end;

procedure flush_replay();
begin
  fifo_fill := 0;
  sram_out.valid := false;
  corrected.valid := false;
end;

procedure pop_fifo(var r: read_rec);
begin
  r := fifo[0];
  for k: fifo_idx_t do
    if k + 1 < fifo_fill then
      fifo[k] := fifo[k + 1];
    end;
  end;
  fifo_fill := fifo_fill - 1;
end;

-- Check a beat leaving on the PHY

procedure transmit(b: beat_rec);
begin
  if b.source = SRC_NEW | b.source = SRC_REPLAY then
    assert b.data = b.flit "protocol beat sent with data of another flit";
    if b.beat = BEATS - 1 & b.source = SRC_NEW then
      sent := tag_add(b.flit, 1);
    end;
  end;
end;

-- Choose the next flit at a boundary

procedure choose(offered: boolean; var next: beat_rec; var wrote: boolean);
var
  r: read_rec;
begin
  undefine next;
  next.valid := true;
  next.beat := 0;
  wrote := false;

  if lrsm_req then
    next.source := SRC_RETRY_REQ;
    lrsm_req := false;
    req_wait := 0;
  elsif ack_req then
    next.source := SRC_RETRY_ACK;
    ack_req := false;
  elsif fifo_fill > 0 & !rewind_pending then
    pop_fifo(r);
    assert r.beat = 0 "replay FIFO head is not a first beat";
    next.source := SRC_REPLAY;
    next.flit := r.flit;
    next.data := r.data;
  elsif offered & tag_diff(wr, ackp) < WINDOW & !replay_active() & !rewind_pending then
    next.source := SRC_NEW;
    next.flit := wr;
    next.data := wr;
    sram[address(wr, 0)] := wr;
    wrote := true;
    wr := tag_add(wr, 1);
    rd := wr;
  else
    assert !rewind_pending & !replay_active() "idle chosen ahead of a replay";
    next.source := SRC_IDLE;
  end;

  -- apply a pending rewind at this boundary
  if rewind_pending then
    rd := rewind_seq;
    rd_beat := 0;
    flush_replay();
    rewind_pending := false;
  end;
end;

-- Load the following beat of the flit in the head

procedure follow(var next: beat_rec; var wrote: boolean);
var
  r: read_rec;
begin
  next := head;
  next.beat := head.beat + 1;
  wrote := false;
  if head.source = SRC_NEW then
    sram[address(head.flit, next.beat)] := head.flit;
    wrote := true;
  elsif head.source = SRC_REPLAY then
    assert fifo_fill > 0 "replay FIFO ran dry inside a flit";
    pop_fifo(r);
    assert r.flit = head.flit & r.beat = next.beat "replay beat out of order";
    next.data := r.data;
  end;
end;

startstate
begin
  active := true;
  drops_left := 1;
  lrsm_req := false;
  ack_req := false;
  rewind_pending := false;
  wr := 0;
  ackp := 0;
  sent := 0;
  rd := 0;
  rd_beat := 0;
  undefine sram;
  undefine fifo;
  fifo_fill := 0;
  sram_out.valid := false;
  corrected.valid := false;
  head.valid := false;
  output.valid := false;
  req_wait := 0;
  tidy();
end;

ruleset ready: boolean; offered: boolean; event: event_t; offset: offset_t do
  rule "clock"
    (event = EV_ACK -> (active & tag_diff(sent, ackp) > 0)) &
    (event = EV_REQUEST -> (active & offset <= tag_diff(wr, ackp))) &
    (event = EV_LRSM_REQ -> (active & !lrsm_req)) &
    (event = EV_DROP -> (active & drops_left > 0)) &
    (event = EV_UP -> (!active & !(head.valid & head.source = SRC_NEW & head.beat < BEATS - 1) &
                       offset <= tag_diff(wr, ackp))) &
    ((event = EV_REQUEST | event = EV_UP) | offset = 0) &
    (active | !ready)
  ==>
  var
    advance: boolean;
    boundary: boolean;
    next: beat_rec;
    wrote: boolean;
    r: read_rec;
  begin
    wrote := false;

    -- send the output beat
    advance := !output.valid | ready;
    if output.valid & ready then
      transmit(output);
    end;

    -- advance the head
    if active & advance then
      boundary := !head.valid | head.beat = BEATS - 1;
      if boundary then
        choose(offered, next, wrote);
      else
        follow(next, wrote);
      end;
      output := head;
      head := next;
      if lrsm_req then
        req_wait := req_wait + 1;
        assert req_wait <= BEATS "retry request waited past one flit";
      end;
    elsif !active & head.valid & head.source = SRC_NEW & head.beat < BEATS - 1 then

      -- The link has left ACTIVE partway through a new flit. Its remaining
      -- beats are still taken from the packer and written, but not sent.
      follow(next, wrote);
      head := next;
    elsif !active then
      head.valid := false;
    end;

    -- move the read pipeline
    if corrected.valid then
      assert fifo_fill < FIFO_DEPTH "replay FIFO overflow";
      fifo[fifo_fill] := corrected;
      fifo_fill := fifo_fill + 1;
    end;
    corrected := sram_out;
    sram_out.valid := false;

    -- issue a replay read in a cycle without a write
    if active & !wrote & rd != wr & fifo_fill + in_flight() < FIFO_DEPTH then
      assert tag_diff(wr, rd) > 1 | !(head.valid & head.source = SRC_NEW & head.beat < BEATS - 1)
        "read of a flit whose beats are not all written";
      undefine r;
      r.valid := true;
      r.flit := rd;
      r.beat := rd_beat;
      r.data := sram[address(rd, rd_beat)];
      sram_out := r;
      if rd_beat = BEATS - 1 then
        rd_beat := 0;
        rd := tag_add(rd, 1);
      else
        rd_beat := rd_beat + 1;
      end;
    end;

    -- apply the environment event
    switch event
    case EV_ACK:
      ackp := tag_add(ackp, 1);
    case EV_REQUEST:
      if !rewind_pending & !ack_req then
        rewind_pending := true;
        rewind_seq := tag_add(ackp, offset);
        ack_req := true;
      end;
    case EV_LRSM_REQ:
      lrsm_req := true;
      req_wait := 0;
    case EV_DROP:
      drops_left := 0;
      active := false;
      output.valid := false;
      lrsm_req := false;
      ack_req := false;
      rewind_pending := false;
      flush_replay();
      rd := wr;
      if !(head.valid & head.source = SRC_NEW & head.beat < BEATS - 1) then
        head.valid := false;
      end;
    case EV_UP:
      active := true;
      rewind_pending := true;
      rewind_seq := tag_add(ackp, offset);
      ack_req := true;
    else
    end;

    tidy();
  end;
end;

invariant "at most a window outstanding"
  tag_diff(wr, ackp) <= WINDOW;

invariant "acknowledge covers only sent flits"
  tag_diff(sent, ackp) <= tag_diff(wr, ackp);

liveness "transmitter drains"
  active & !lrsm_req & !ack_req & !rewind_pending & !replay_active();
