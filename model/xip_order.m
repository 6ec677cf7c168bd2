-- XIP line buffer, system writes and the channel queue, as messages.

const
  NUM_LINES: 2;     -- line slots
  NUM_READERS: 2;   -- XIP reads in flight
  NUM_WRITES: 2;    -- system writes to the line, in any order
  QUEUE_DEPTH: 4;   -- two fills and both writes
  EARLY_INV: false; -- true invalidates at AW accept instead of at enqueue

type
  LineId: 0..NUM_LINES-1;
  ReaderId: 0..NUM_READERS-1;
  QueueIdx: 0..QUEUE_DEPTH-1;
  QueueCnt: 0..QUEUE_DEPTH;
  WriteId: 0..NUM_WRITES-1;
  Value: 0..NUM_WRITES;   -- 0 before any write, w+1 written by write w
  Rank: 0..NUM_WRITES;    -- place of a write in queue order, 0 for none

  LineState: enum { L_FREE, L_ALLOC, L_FILL, L_VALID };
  Line: record
    st: LineState;
    stale: boolean;
    data: Value;
    readers: 0..NUM_READERS;
  end;

  ReaderState: enum { R_IDLE, R_ACC, R_WAIT, R_OUT };
  Reader: record
    st: ReaderState;
    line: LineId;
    floor: Rank;          -- newest write whose B came before the AR
  end;

  WriteState: enum { W_IDLE, W_AW, W_READY, W_QUEUED, W_DONE };

  EntryKind: enum { E_FILL, E_WRITE };
  Entry: record
    kind: EntryKind;
    line: LineId;
    write: WriteId;
  end;

  FillReq: record
    valid: boolean;
    prefetch: boolean;
  end;

  FillData: record
    valid: boolean;
    data: Value;
  end;

var
  dev: Value;
  wr: array [WriteId] of WriteState;
  wr_executed: array [WriteId] of boolean;
  b_done: array [WriteId] of boolean;
  rank: array [WriteId] of Rank;
  next_rank: Rank;
  lines: array [LineId] of Line;
  readers: array [ReaderId] of Reader;
  queue: array [QueueIdx] of Entry;
  qcount: QueueCnt;
  xrq: array [LineId] of FillReq;
  fdata: array [LineId] of FillData;

-- PROCEDURES

procedure free_line(l: LineId);
begin
  lines[l].st := L_FREE;
  lines[l].stale := false;
  lines[l].readers := 0;
  undefine lines[l].data;
end;

procedure mark_stale();
begin
  for l: LineId do
    if lines[l].st != L_FREE then
      lines[l].stale := true;
      if lines[l].st = L_VALID & lines[l].readers = 0 then
        free_line(l);
      end;
    end;
  end;
end;

procedure send_fill_req(l: LineId; pf: boolean);
begin
  if xrq[l].valid then
    error "second fill request for one line";
  end;
  xrq[l].valid := true;
  xrq[l].prefetch := pf;
end;

procedure push(k: EntryKind; l: LineId; w: WriteId);
begin
  assert qcount < QUEUE_DEPTH "queue overflow";
  queue[qcount].kind := k;
  if k = E_FILL then
    queue[qcount].line := l;
    undefine queue[qcount].write;
  else
    undefine queue[qcount].line;
    queue[qcount].write := w;
  end;
  qcount := qcount + 1;
end;

function rank_of(v: Value): Rank;
begin
  if v = 0 then
    return 0;
  end;
  return rank[v - 1];
end;

function b_floor(): Rank;
var f: Rank;
begin
  f := 0;
  for w: WriteId do
    if b_done[w] & rank[w] > f then
      f := rank[w];
    end;
  end;
  return f;
end;

function live_line_exists(): boolean;
begin
  return exists l: LineId do lines[l].st != L_FREE & !lines[l].stale end;
end;

-- SYSTEM WRITES

ruleset w: WriteId do

  rule "AW accepted"
    wr[w] = W_IDLE
  ==>
  begin
    wr[w] := W_AW;
    if EARLY_INV then
      mark_stale();
    end;
  end;

  rule "write data complete in the write buffer"
    wr[w] = W_AW
  ==>
  begin
    wr[w] := W_READY;
  end;

  rule "decoder enqueues the write chunk and invalidates"
    wr[w] = W_READY & qcount < QUEUE_DEPTH
  ==>
  begin
    push(E_WRITE, 0, w);
    wr[w] := W_QUEUED;
    next_rank := next_rank + 1;
    rank[w] := next_rank;
    if !EARLY_INV then
      mark_stale();
    end;
  end;

  rule "B handshake"
    wr[w] = W_QUEUED & !b_done[w]
  ==>
  begin
    b_done[w] := true;
  end;

  rule "write retired"
    wr[w] = W_QUEUED & b_done[w] & wr_executed[w]
  ==>
  begin
    wr[w] := W_DONE;
  end;

end;

-- XIP READS

ruleset r: ReaderId do

  rule "XIP AR accepted"
    readers[r].st = R_IDLE
  ==>
  begin
    readers[r].st := R_ACC;
    readers[r].floor := b_floor();
  end;

  ruleset l: LineId do
    rule "lookup hits a live line"
      readers[r].st = R_ACC & lines[l].st != L_FREE & !lines[l].stale
    ==>
    begin
      readers[r].line := l;
      lines[l].readers := lines[l].readers + 1;
      if lines[l].st = L_VALID then
        readers[r].st := R_OUT;
      else
        readers[r].st := R_WAIT;
      end;
    end;

    -- A victim is a free slot or a live valid line nobody reads.
    rule "lookup misses and allocates"
      readers[r].st = R_ACC & !live_line_exists()
      & (lines[l].st = L_FREE
         | (lines[l].st = L_VALID & lines[l].readers = 0 & !lines[l].stale))
    ==>
    begin
      lines[l].st := L_ALLOC;
      lines[l].stale := false;
      lines[l].readers := 1;
      undefine lines[l].data;
      readers[r].line := l;
      readers[r].st := R_WAIT;
      send_fill_req(l, false);
    end;
  end;

  rule "waiting reader sees its line filled"
    readers[r].st = R_WAIT & lines[readers[r].line].st = L_VALID
  ==>
  begin
    readers[r].st := R_OUT;
  end;

  -- The last R beat may come after any amount of RREADY backpressure.
  rule "last R beat"
    readers[r].st = R_OUT
  ==>
  var l: LineId;
  begin
    l := readers[r].line;
    if lines[l].st != L_VALID then
      error "reader served from a line that holds no data";
    end;
    if rank_of(lines[l].data) < readers[r].floor then
      error "XIP read accepted after B returned older data";
    end;
    lines[l].readers := lines[l].readers - 1;
    if lines[l].stale & lines[l].readers = 0 then
      free_line(l);
    end;
    readers[r].st := R_IDLE;
    undefine readers[r].line;
    undefine readers[r].floor;
  end;

end;

-- PREFETCH

ruleset l: LineId do
  rule "prefetch allocates a line"
    !live_line_exists() & lines[l].st = L_FREE
  ==>
  begin
    lines[l].st := L_ALLOC;
    lines[l].stale := false;
    lines[l].readers := 0;
    send_fill_req(l, true);
  end;
end;

-- DECODER AND CHANNEL

ruleset l: LineId do
  rule "decoder enqueues a fill"
    xrq[l].valid & qcount < QUEUE_DEPTH
  ==>
  begin
    if lines[l].st != L_ALLOC then
      error "fill request for a line that did not ask";
    end;
    xrq[l].valid := false;
    undefine xrq[l].prefetch;
    lines[l].st := L_FILL;
    push(E_FILL, l, 0);
  end;

  rule "fill data reaches the line"
    fdata[l].valid
  ==>
  begin
    if lines[l].st != L_FILL then
      error "fill data for a line that is not filling";
    end;
    lines[l].st := L_VALID;
    lines[l].data := fdata[l].data;
    fdata[l].valid := false;
    undefine fdata[l].data;
    if lines[l].stale & lines[l].readers = 0 then
      free_line(l);
    end;
  end;
end;

rule "channel runs the queue head"
  qcount > 0
==>
var l: LineId;
begin
  if queue[0].kind = E_WRITE then
    if wr_executed[queue[0].write] then
      error "write reached the device twice";
    end;
    dev := queue[0].write + 1;
    wr_executed[queue[0].write] := true;
  else
    l := queue[0].line;
    if fdata[l].valid then
      error "second fill data for one line";
    end;
    fdata[l].valid := true;
    fdata[l].data := dev;
  end;
  for i: QueueIdx do
    if i < qcount - 1 then
      queue[i] := queue[i + 1];
    end;
  end;
  qcount := qcount - 1;
  undefine queue[qcount];
end;

-- START

startstate
begin
  dev := 0;
  for w: WriteId do
    wr[w] := W_IDLE;
    wr_executed[w] := false;
    b_done[w] := false;
    rank[w] := 0;
  end;
  next_rank := 0;
  for l: LineId do
    free_line(l);
    xrq[l].valid := false;
    undefine xrq[l].prefetch;
    fdata[l].valid := false;
    undefine fdata[l].data;
  end;
  for r: ReaderId do
    readers[r].st := R_IDLE;
    undefine readers[r].line;
    undefine readers[r].floor;
  end;
  undefine queue;
  qcount := 0;
end;

-- PROPERTIES

function fills_owed(l: LineId): 0..QUEUE_DEPTH+2;
var n: 0..QUEUE_DEPTH+2;
begin
  n := 0;
  if xrq[l].valid then n := n + 1; end;
  if fdata[l].valid then n := n + 1; end;
  for i: QueueIdx do
    if i < qcount then
      if queue[i].kind = E_FILL then
        if queue[i].line = l then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

function attached(l: LineId): 0..NUM_READERS;
var n: 0..NUM_READERS;
begin
  n := 0;
  for r: ReaderId do
    if readers[r].st = R_WAIT | readers[r].st = R_OUT then
      if readers[r].line = l then n := n + 1; end;
    end;
  end;
  return n;
end;

invariant "reader count matches the readers attached"
  forall l: LineId do lines[l].readers = attached(l) end;

invariant "a line owes exactly one fill while allocated or filling"
  forall l: LineId do
    fills_owed(l) = ((lines[l].st = L_ALLOC | lines[l].st = L_FILL) ? 1 : 0)
  end;

invariant "a free line has no readers"
  forall l: LineId do lines[l].st = L_FREE -> lines[l].readers = 0 end;

invariant "at most one live line per address"
  forall a: LineId do forall b: LineId do
    (a != b & lines[a].st != L_FREE & lines[b].st != L_FREE)
      -> (lines[a].stale | lines[b].stale)
  end end;

invariant "a live valid line holds what the device holds"
  forall l: LineId do
    (lines[l].st = L_VALID & !lines[l].stale) -> lines[l].data = dev
  end;

invariant "a stale line keeps only waiting readers or an owed fill"
  forall l: LineId do
    (lines[l].stale & lines[l].st = L_VALID) -> lines[l].readers > 0
  end;

liveness "every XIP read completes"
  forall r: ReaderId do readers[r].st = R_IDLE end;

liveness "the writes retire"
  forall w: WriteId do wr[w] = W_DONE end;
