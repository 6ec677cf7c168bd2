-- Channel scheduler queue, dependency and age matrices, sequencer and read return, cycle by cycle.

const
  QUEUE_DEPTH: 3;    -- entries
  NUM_UNITS: 4;      -- device words in the address space
  MAX_LEN: 2;        -- words per entry
  BURST_MAX: 3;      -- words per burst, the CS# limit
  RET_DELAY: 2;      -- cycles from a read data period to its return
  AGE_LIMIT: 2;      -- oldest write waits this long, then writes go first
  WMARK: 2;          -- queued writes at which writes go first
  NUM_REQ: 4;        -- requests per run
  CHAIN_DEP: true;   -- false lets a chained piece ignore its dependency row
  ENQ_BYPASS: true;  -- false builds a new row against entries leaving in that cycle

type
  Slot: 0..QUEUE_DEPTH-1;
  Unit: 0..NUM_UNITS-1;
  UnitEnd: 0..NUM_UNITS;
  Len: 1..MAX_LEN;
  Left: 0..MAX_LEN;
  Offset: 0..MAX_LEN-1;
  Tag: 0..NUM_REQ;         -- request number, 0 is the initial memory content
  Budget: 0..NUM_REQ;
  BurstLen: 0..BURST_MAX;
  RetIdx: 0..RET_DELAY-1;
  Kind: 0..2;              -- input per cycle: none, read, write

  Entry: record
    valid: boolean;
    write: boolean;
    start: Unit;
    len: Len;
    next: Unit;
    left: Left;
    issued: boolean;       -- every piece handed to the sequencer
    tag: Tag;
    expect: array [Offset] of Tag;
  end;

  Piece: record
    valid: boolean;
    entry: Slot;
    words: BurstLen;
    tag: Tag;
    last: boolean;         -- last piece of its entry
  end;

  Seq: record
    running: boolean;
    write: boolean;
    addr: Unit;            -- next word to emit
    burst: BurstLen;       -- words in the burst so far
    cur: Piece;
    chained: Piece;
  end;

  Ret: record
    valid: boolean;
    entry: Slot;
    last: boolean;         -- last word of its entry
  end;

var
  q: array [Slot] of Entry;
  dep: array [Slot] of array [Slot] of boolean;    -- row waits for column
  older: array [Slot] of array [Slot] of boolean;  -- column is older than row
  sq: Seq;
  ret: array [RetIdx] of Ret;
  mem: array [Unit] of Tag;
  spec: array [Unit] of Tag;   -- memory as seen in enqueue order
  wage: 0..AGE_LIMIT;
  budget: Budget;
  last_read: Tag;

-- PROCEDURES

function overlap(a_start: Unit; a_len: Len; b_start: Unit; b_len: Len): boolean;
begin
  return a_start < b_start + b_len & b_start < a_start + a_len;
end;

function min_len(a: Left; b: BurstLen): BurstLen;
begin
  if a < b then return a; else return b; end;
end;

procedure clear_entry(s: Slot);
begin
  q[s].valid := false;
  undefine q[s].write;
  undefine q[s].start;
  undefine q[s].len;
  undefine q[s].next;
  undefine q[s].left;
  undefine q[s].issued;
  undefine q[s].tag;
  undefine q[s].expect;
end;

procedure clear_piece(var p: Piece);
begin
  p.valid := false;
  undefine p.entry;
  undefine p.words;
  undefine p.tag;
  undefine p.last;
end;

procedure clear_seq();
begin
  sq.running := false;
  undefine sq.write;
  undefine sq.addr;
  undefine sq.burst;
  clear_piece(sq.cur);
  clear_piece(sq.chained);
end;

procedure clear_ret(i: RetIdx);
begin
  ret[i].valid := false;
  undefine ret[i].entry;
  undefine ret[i].last;
end;

procedure reset_all();
begin
  for s: Slot do
    clear_entry(s);
    for t: Slot do
      dep[s][t] := false;
      older[s][t] := false;
    end;
  end;
  clear_seq();
  for i: RetIdx do clear_ret(i); end;
  for u: Unit do
    mem[u] := 0;
    spec[u] := 0;
  end;
  wage := 0;
  budget := NUM_REQ;
  last_read := 0;
end;

-- Oldest entry of one direction that still has pieces to issue.
function oldest_is(s: Slot; wr: boolean): boolean;
begin
  return q[s].valid & q[s].write = wr & !q[s].issued
    & !exists t: Slot do
        older[s][t] & q[t].valid & q[t].write = wr & !q[t].issued
      end;
end;

function row_empty(s: Slot): boolean;
begin
  return !exists t: Slot do dep[s][t] end;
end;

function queued_writes(): 0..QUEUE_DEPTH;
var n: 0..QUEUE_DEPTH;
begin
  n := 0;
  for s: Slot do
    if q[s].valid then
      if q[s].write & !q[s].issued then n := n + 1; end;
    end;
  end;
  return n;
end;

function returns_pending(): boolean;
begin
  return exists i: RetIdx do ret[i].valid end;
end;

function queue_empty(): boolean;
begin
  return forall s: Slot do !q[s].valid end;
end;

-- Hand the next piece of entry s to the sequencer.
procedure take_piece(s: Slot; room: BurstLen; var p: Piece; var leaving: array [Slot] of boolean);
var n: BurstLen;
begin
  n := min_len(q[s].left, room);
  p.valid := true;
  p.entry := s;
  p.words := n;
  p.tag := q[s].tag;
  p.last := (n = q[s].left);
  q[s].left := q[s].left - n;
  if q[s].left = 0 then
    q[s].issued := true;
    undefine q[s].next;
    if q[s].write then
      leaving[s] := true;
    end;
  else
    q[s].next := q[s].next + n;
  end;
end;

-- ONE CLOCK CYCLE

procedure cycle(kind: Kind; start: Unit; len: Len);
var
  was_valid: array [Slot] of boolean;
  snap: array [Slot] of Entry;
  leaving: array [Slot] of boolean;
  running: boolean;
  chain_room: boolean;
  burst_end: UnitEnd;
  old_write: Slot;
  had_write: boolean;
  pick: Slot;
  found: boolean;
  rd_ok: boolean;
  wr_ok: boolean;
  pressure: boolean;
  rd_slot: Slot;
  wr_slot: Slot;
  has_rd: boolean;
  has_wr: boolean;
  u: Unit;
  e: Slot;
  k: Slot;
  tag: Tag;
begin
  -- start-of-cycle view
  snap := q;
  for s: Slot do
    was_valid[s] := q[s].valid;
    leaving[s] := false;
  end;
  running := sq.running;
  chain_room := false;
  if running then
    burst_end := sq.addr + sq.cur.words;
    chain_room := !sq.chained.valid & sq.burst < BURST_MAX;
  end;
  has_rd := false;
  has_wr := false;
  for s: Slot do
    if oldest_is(s, false) then has_rd := true; rd_slot := s; end;
    if oldest_is(s, true) then has_wr := true; wr_slot := s; end;
  end;
  had_write := has_wr;
  if has_wr then old_write := wr_slot; end;

  -- read return and completion
  if ret[RET_DELAY-1].valid then
    e := ret[RET_DELAY-1].entry;
    if ret[RET_DELAY-1].last then
      if q[e].tag <= last_read then
        error "reads complete out of queue order";
      end;
      last_read := q[e].tag;
      leaving[e] := true;
    end;
  end;
  for i: RetIdx do
    if i < RET_DELAY - 1 then
      ret[RET_DELAY-1-i] := ret[RET_DELAY-2-i];
    end;
  end;
  clear_ret(0);

  -- issue: a new burst, or a chained piece offered before the last data period
  if !running then
    rd_ok := has_rd & !returns_pending();
    if has_rd then rd_ok := rd_ok & row_empty(rd_slot); end;
    wr_ok := has_wr;
    if has_wr then wr_ok := row_empty(wr_slot); end;
    pressure := wage >= AGE_LIMIT | queued_writes() >= WMARK;
    found := false;
    if rd_ok & !(pressure & wr_ok) then
      pick := rd_slot;
      found := true;
    elsif wr_ok then
      pick := wr_slot;
      found := true;
    end;
    if found then
      sq.running := true;
      sq.write := q[pick].write;
      sq.addr := q[pick].next;
      take_piece(pick, BURST_MAX, sq.cur, leaving);
      sq.burst := sq.cur.words;
    end;
  elsif chain_room then
    found := false;
    if sq.write & has_wr then
      pick := wr_slot;
      found := true;
    elsif !sq.write & has_rd then
      pick := rd_slot;
      found := true;
    end;
    if found then
      found := q[pick].next = burst_end;
      if CHAIN_DEP then
        found := found & row_empty(pick);
      end;
    end;
    if found then
      take_piece(pick, BURST_MAX - sq.burst, sq.chained, leaving);
      sq.burst := sq.burst + sq.chained.words;
    end;
  end;

  -- sequencer emits one data period of a burst already running
  if running then
    u := sq.addr;
    e := sq.cur.entry;
    if sq.write then
      if mem[u] >= sq.cur.tag then
        error "a write lands behind a younger write";
      end;
      mem[u] := sq.cur.tag;
    else
      if mem[u] != q[e].expect[u - q[e].start] then
        error "a read returns other data than the youngest older write";
      end;
      ret[0].valid := true;
      ret[0].entry := e;
      ret[0].last := sq.cur.last & sq.cur.words = 1;
    end;
    sq.cur.words := sq.cur.words - 1;
    if sq.cur.words = 0 then
      if sq.chained.valid then
        sq.cur := sq.chained;
        clear_piece(sq.chained);
        sq.addr := u + 1;
      else
        clear_seq();
      end;
    else
      sq.addr := u + 1;
    end;
  end;

  -- entries leave and their columns clear
  for s: Slot do
    if leaving[s] then
      clear_entry(s);
      for t: Slot do
        dep[t][s] := false;
        dep[s][t] := false;
      end;
    end;
  end;

  -- enqueue into a slot that was free at the start of the cycle
  if kind != 0 then
    found := false;
    for s: Slot do
      if !found & !was_valid[s] then
        k := s;
        found := true;
      end;
    end;
    assert found "enqueue into a full queue";
    tag := NUM_REQ - budget + 1;
    budget := budget - 1;
    q[k].valid := true;
    q[k].write := (kind = 2);
    q[k].start := start;
    q[k].len := len;
    q[k].next := start;
    q[k].left := len;
    q[k].issued := false;
    q[k].tag := tag;
    for s: Slot do
      older[s][k] := false;
      if s = k then
        older[k][s] := false;
        dep[k][s] := false;
      elsif ENQ_BYPASS then
        older[k][s] := q[s].valid;
        dep[k][s] := q[s].valid & q[s].write != q[k].write
                     & overlap(start, len, q[s].start, q[s].len);
      else
        older[k][s] := was_valid[s];
        dep[k][s] := false;
        if was_valid[s] then
          dep[k][s] := snap[s].write != q[k].write
                       & overlap(start, len, snap[s].start, snap[s].len);
        end;
      end;
    end;
    for o: Offset do
      if o < len then
        if kind = 1 then
          q[k].expect[o] := spec[start + o];
        else
          spec[start + o] := tag;
        end;
      end;
    end;
    if kind = 2 then
      undefine q[k].expect;
    else
      for o: Offset do
        if o >= len then undefine q[k].expect[o]; end;
      end;
    end;
  end;

  -- age of the oldest write
  has_wr := false;
  for s: Slot do
    if oldest_is(s, true) then has_wr := true; wr_slot := s; end;
  end;
  if has_wr & had_write then
    if wr_slot = old_write & wage < AGE_LIMIT then
      wage := wage + 1;
    elsif wr_slot != old_write then
      wage := 0;
    end;
  else
    wage := 0;
  end;
end;

-- RULES

ruleset kind: Kind; start: Unit; len: Len do
  rule "clock"
    (kind = 0 & start = 0 & len = 1)
    | (kind != 0 & budget > 0 & start + len <= NUM_UNITS
       & exists s: Slot do !q[s].valid end)
  ==>
  begin
    cycle(kind, start, len);
  end;
end;

rule "start a new run"
  budget = 0 & queue_empty() & !sq.running & !returns_pending()
==>
begin
  reset_all();
end;

startstate
begin
  reset_all();
end;

-- PROPERTIES

invariant "age matrix agrees with request order"
  forall s: Slot do forall t: Slot do
    (q[s].valid & q[t].valid) -> (older[s][t] = (q[t].tag < q[s].tag))
  end end;

invariant "dependency rows name only older overlapping entries of the other direction"
  forall s: Slot do forall t: Slot do
    dep[s][t] -> (q[s].valid & q[t].valid & q[t].tag < q[s].tag
                  & q[s].write != q[t].write
                  & overlap(q[s].start, q[s].len, q[t].start, q[t].len))
  end end;

invariant "every overlapping older entry of the other direction is in the row"
  forall s: Slot do forall t: Slot do
    (q[s].valid & q[t].valid & q[t].tag < q[s].tag & q[s].write != q[t].write
     & overlap(q[s].start, q[s].len, q[t].start, q[t].len)) -> dep[s][t]
  end end;

invariant "a burst stays within the CS# limit"
  sq.running -> sq.burst <= BURST_MAX;

liveness "the queue drains"
  queue_empty() & !sq.running;
