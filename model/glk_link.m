-- ============================================================================
-- glk_link.m : ack, deadline and resend rules of the command link
-- ============================================================================
--
-- The ack table has two entries indexed by sequence modulo two, so the third
-- frame reuses the first frame's entry. Time is abstract: a deadline may
-- expire before or after its ack arrives, which covers both outcomes of an
-- ack in the deadline cycle.

const
  NF           : 4;      -- frames (records from the checker)
  SLOTS        : 2;      -- ack table entries
  QDEPTH       : 2;      -- record queue
  CHAN         : 2;      -- messages in flight per direction
  DROP_MAX     : 3;      -- frames plus acks lost on the wire
  SAFE_MAX     : 2;      -- external safe entries plus software clears
  REDUCE_QUEUE : true;   -- lower queued records at safe entry
  REDUCE_TABLE : true;   -- lower ack table frames at safe entry
  FULL_SEQ     : true;   -- ack lookup compares the full sequence number
  SECOND_ACK   : true;   -- after a resend, one more ack is expected

type
  Fid     : 0..NF-1;
  FCount  : 0..NF;
  SlotId  : 0..SLOTS-1;
  QIdx    : 0..QDEPTH-1;
  QCount  : 0..QDEPTH;
  CIdx    : 0..CHAN-1;
  CCount  : 0..CHAN;

  -- ack table entry
  --   WAIT1   sent once, first deadline running
  --   PEND    first deadline expired, resend not yet started
  --   WAIT2   resent, second deadline running
  --   ACKRS   acked after the resend started, one more ack may follow
  --   DONE    acked
  --   GONE    second deadline expired, given up
  TState  : enum { T_EMPTY, T_WAIT1, T_PEND, T_WAIT2, T_ACKRS, T_DONE, T_GONE };

  Entry : record
    st  : TState;
    fid : Fid;
    hi  : boolean;       -- setpoint as sent is above the fallback
  end;

  Frame : record
    fid : Fid;
    rs  : boolean;       -- resend flag
    hi  : boolean;
  end;

var
  -- checker side
  produced  : FCount;
  safe      : boolean;
  safe_ops  : 0..SAFE_MAX;
  cause     : boolean;   -- a link cause (ack or overflow) was raised

  -- link
  queue     : array [QIdx] of Fid;
  queue_hi  : array [QIdx] of boolean;
  qcount    : QCount;
  table     : array [SlotId] of Entry;
  last_new  : FCount;    -- frames sent new so far, also the next expected

  -- wires
  down      : array [CIdx] of Frame;
  dcount    : CCount;
  up        : array [CIdx] of Fid;
  ucount    : CCount;
  drops     : 0..DROP_MAX;

  -- generator
  gen_next  : FCount;    -- lowest sequence not yet seen new
  gen_got   : array [Fid] of boolean;

  -- bookkeeping for the properties
  dropped   : array [Fid] of boolean;  -- lost to queue overflow
  evicted   : array [Fid] of boolean;  -- lost to table overflow
  gaveup    : array [Fid] of boolean;
  acked     : array [Fid] of boolean;
  resent    : array [Fid] of boolean;
  tainted   : array [Fid] of boolean;  -- held in the link at a safe entry

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function slot_of (f : Fid) : SlotId;
begin
  return f % SLOTS;
end;

function outstanding (s : SlotId) : boolean;
begin
  return table[s].st = T_WAIT1 | table[s].st = T_PEND | table[s].st = T_WAIT2;
end;

procedure enter_safe ();
begin
  if !safe then
    for i : QIdx do
      if i < qcount then
        tainted[queue[i]] := true;
        if REDUCE_QUEUE then
          queue_hi[i] := false;
        endif;
      endif;
    endfor;
    for s : SlotId do
      if table[s].st != T_EMPTY then
        tainted[table[s].fid] := true;
        if REDUCE_TABLE then
          table[s].hi := false;
        endif;
      endif;
    endfor;
  endif;
  safe := true;
end;

procedure send (f : Fid; rs : boolean; hi : boolean);
var
  carried : boolean;
begin
  carried := hi & !safe;
  if carried & tainted[f] then
    error "setpoint above the fallback after a safe entry";
  endif;
  assert dcount < CHAN "down channel overflow";
  down[dcount].fid := f;
  down[dcount].rs  := rs;
  down[dcount].hi  := carried;
  dcount := dcount + 1;
end;

procedure pop_down ();
begin
  for i : CIdx do
    if i + 1 < dcount then
      down[i] := down[i + 1];
    endif;
  endfor;
  dcount := dcount - 1;
  undefine down[dcount];
end;

procedure pop_up ();
begin
  for i : CIdx do
    if i + 1 < ucount then
      up[i] := up[i + 1];
    endif;
  endfor;
  ucount := ucount - 1;
  undefine up[ucount];
end;

function finished () : boolean;
begin
  if produced != NF | qcount != 0 | dcount != 0 | ucount != 0 then
    return false;
  endif;
  for s : SlotId do
    if outstanding(s) then
      return false;
    endif;
  endfor;
  return true;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------
startstate
begin
  produced := 0;
  safe     := false;
  safe_ops := 0;
  cause    := false;
  undefine queue;
  undefine queue_hi;
  qcount   := 0;
  for s : SlotId do
    table[s].st := T_EMPTY;
    undefine table[s].fid;
    undefine table[s].hi;
  endfor;
  last_new := 0;
  undefine down;
  dcount   := 0;
  undefine up;
  ucount   := 0;
  drops    := 0;
  gen_next := 0;
  for f : Fid do
    gen_got[f] := false;
    dropped[f] := false;
    evicted[f] := false;
    gaveup[f]  := false;
    acked[f]   := false;
    resent[f]  := false;
    tainted[f] := false;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Checker delivers a record, the queue takes it or overflows
-- ----------------------------------------------------------------------------
ruleset hi : boolean do
  rule "record"
    produced < NF & (!safe | !hi)
  ==>
  begin
    if qcount = QDEPTH then
      dropped[produced] := true;
      cause := true;
      enter_safe();
    else
      queue[qcount]    := produced;
      queue_hi[qcount] := hi;
      qcount := qcount + 1;
    endif;
    produced := produced + 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- New frame starts, ahead of any resend
-- ----------------------------------------------------------------------------
rule "send new"
  qcount > 0 & dcount < CHAN
==>
var
  f  : Fid;
  s  : SlotId;
  hi : boolean;
begin
  f  := queue[0];
  hi := queue_hi[0];
  s  := slot_of(f);
  for i : QIdx do
    if i + 1 < qcount then
      queue[i]    := queue[i + 1];
      queue_hi[i] := queue_hi[i + 1];
    endif;
  endfor;
  if f != last_new then
    -- only records lost to overflow may be skipped
    for g : Fid do
      if g >= last_new & g < f & !dropped[g] then
        error "new frames out of order";
      endif;
    endfor;
  endif;
  if outstanding(s) then
    evicted[table[s].fid] := true;
    cause := true;
    enter_safe();
  endif;
  send(f, false, hi);
  qcount := qcount - 1;
  undefine queue[qcount];
  undefine queue_hi[qcount];
  table[s].st  := T_WAIT1;
  table[s].fid := f;
  table[s].hi  := down[dcount - 1].hi;
  last_new := f + 1;
end;

-- ----------------------------------------------------------------------------
-- Deadlines and the resend
-- ----------------------------------------------------------------------------
ruleset s : SlotId do
  rule "first deadline"
    table[s].st = T_WAIT1
  ==>
  begin
    table[s].st := T_PEND;
  end;

  rule "resend"
    table[s].st = T_PEND & qcount = 0 & dcount < CHAN
  ==>
  begin
    resent[table[s].fid] := true;
    send(table[s].fid, true, table[s].hi);
    table[s].st := T_WAIT2;
  end;

  rule "second deadline"
    table[s].st = T_WAIT2
  ==>
  begin
    gaveup[table[s].fid] := true;
    table[s].st := T_GONE;
    cause := true;
    enter_safe();
  end;
end;

-- ----------------------------------------------------------------------------
-- Wires
-- ----------------------------------------------------------------------------
rule "drop frame"
  dcount > 0 & drops < DROP_MAX
==>
begin
  pop_down();
  drops := drops + 1;
end;

rule "drop ack"
  ucount > 0 & drops < DROP_MAX
==>
begin
  pop_up();
  drops := drops + 1;
end;

-- ----------------------------------------------------------------------------
-- Generator takes a frame and acks it
-- ----------------------------------------------------------------------------
rule "generator"
  dcount > 0 & ucount < CHAN
==>
var
  f : Fid;
begin
  f := down[0].fid;
  if !down[0].rs then
    if f < gen_next then
      error "frame without resend flag seen twice";
    endif;
    gen_next := f + 1;
  endif;
  gen_got[f] := true;
  pop_down();
  up[ucount] := f;
  ucount := ucount + 1;
end;

-- ----------------------------------------------------------------------------
-- Link takes an ack
-- ----------------------------------------------------------------------------
rule "ack"
  ucount > 0
==>
var
  f : Fid;
  s : SlotId;
  hit : boolean;
begin
  f := up[0];
  s := slot_of(f);
  pop_up();
  if FULL_SEQ then
    hit := table[s].st != T_EMPTY & table[s].fid = f;
  else
    hit := table[s].st != T_EMPTY;
  endif;

  if hit then
    switch table[s].st
    case T_WAIT1, T_PEND:
      if !gen_got[table[s].fid] then
        error "ack taken for a frame the generator never received";
      endif;
      acked[table[s].fid] := true;
      table[s].st := T_DONE;
    case T_WAIT2:
      if !gen_got[table[s].fid] then
        error "ack taken for a frame the generator never received";
      endif;
      acked[table[s].fid] := true;
      if SECOND_ACK then
        table[s].st := T_ACKRS;
      else
        table[s].st := T_DONE;
      endif;
    case T_ACKRS:
      table[s].st := T_DONE;
    case T_GONE:
      -- late ack, logged
      table[s].st := T_GONE;
    case T_DONE:
      error "ack for a frame that expects no further ack";
    endswitch;
  else
    -- unknown ack, logged. Only a straggler of a resent frame, or the ack
    -- of a frame evicted by table overflow, may arrive here.
    if !resent[f] & !evicted[f] then
      error "unknown ack from a generator that acks each copy once";
    endif;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Safe state from elsewhere and software clear
-- ----------------------------------------------------------------------------
rule "other cause"
  !safe & safe_ops < SAFE_MAX
==>
begin
  enter_safe();
  safe_ops := safe_ops + 1;
end;

rule "software clear"
  safe & safe_ops < SAFE_MAX
==>
begin
  safe := false;
  safe_ops := safe_ops + 1;
end;

rule "finished"
  finished()
==>
begin
  -- nothing left to do
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "no ack without delivery"
  forall f : Fid do acked[f] -> gen_got[f] end;

invariant "every frame delivered or reported"
  finished() ->
    forall f : Fid do
      gen_got[f] | ((dropped[f] | evicted[f] | gaveup[f]) & cause)
    end;

invariant "nothing acked and given up"
  forall f : Fid do !(acked[f] & gaveup[f]) end;
