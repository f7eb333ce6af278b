-- Weight fetch reorder protocol: bursts, per-ID responses, in-order drain.

const
  NUM_IDS    : 2;
  NUM_SLOTS  : 4;
  NUM_FLIGHT : 2;  -- bursts open on the port, fewer than the slots as in the RTL
  MAX_LEN    : 2;
  NUM_TAGS   : 8;  -- two laps of slots, so a beat from an older lap is caught

type
  IdT    : 0 .. NUM_IDS - 1;
  SlotT  : 0 .. NUM_SLOTS - 1;
  LapT   : 0 .. NUM_SLOTS / NUM_IDS - 1;
  BeatT  : 0 .. MAX_LEN - 1;
  LenT   : 1 .. MAX_LEN;
  TagT   : 0 .. NUM_TAGS - 1;
  CountT : 0 .. NUM_SLOTS;
  RespT  : enum { OKAY, SLVERR };

  -- reorder buffer entry
  Entry : record
    valid : boolean;
    tag   : TagT;
    beat  : BeatT;
    resp  : RespT;
  end;

  Slot : record
    busy    : boolean;
    tag     : TagT;
    len     : LenT;
    entries : array [BeatT] of Entry;
  end;

  -- burst held by the memory side
  Request : record
    tag : TagT;
    len : LenT;
  end;

  MemQueue : record
    count : CountT;
    reqs  : array [SlotT] of Request;
    beat  : BeatT;
  end;

var
  -- fetch side
  slots       : array [SlotT] of Slot;
  issue_slot  : SlotT;
  issue_tag   : TagT;
  head_lap    : array [IdT] of LapT;
  rx_beat     : array [IdT] of BeatT;
  outstanding : array [IdT] of CountT;
  flight      : CountT;
  drain_slot  : SlotT;
  drain_beat  : BeatT;
  drain_tag   : TagT;
  flush_req   : boolean;

  -- memory side
  mem : array [IdT] of MemQueue;

  -- error beat, chosen once per run
  err_any  : boolean;
  err_tag  : TagT;
  err_beat : BeatT;

  -- recovery paths fire once per run, see the reset rule
  reset_used : boolean;
  flush_used : boolean;

function expected_resp(t : TagT; b : BeatT) : RespT;
begin
  if err_any & t = err_tag & b = err_beat then
    return SLVERR;
  end;
  return OKAY;
end;

function open_bursts() : CountT;
var total : CountT;
begin
  total := 0;
  for i : IdT do
    total := total + mem[i].count;
  end;
  return total;
end;

procedure clear_fetch();
begin
  for s : SlotT do
    slots[s].busy := false;
    undefine slots[s].tag;
    undefine slots[s].len;
    for b : BeatT do
      slots[s].entries[b].valid := false;
      undefine slots[s].entries[b].tag;
      undefine slots[s].entries[b].beat;
      undefine slots[s].entries[b].resp;
    end;
  end;
  issue_slot := 0;
  issue_tag := 0;
  for i : IdT do
    head_lap[i] := 0;
    rx_beat[i] := 0;
    outstanding[i] := 0;
  end;
  flight := 0;
  drain_slot := 0;
  drain_beat := 0;
  drain_tag := 0;
  flush_req := false;
end;

procedure clear_memory();
begin
  for i : IdT do
    mem[i].count := 0;
    mem[i].beat := 0;
    for s : SlotT do
      undefine mem[i].reqs[s];
    end;
  end;
end;

-- START
ruleset t : TagT; b : BeatT do
  startstate "one error beat"
    clear_fetch();
    clear_memory();
    err_any := true;
    err_tag := t;
    err_beat := b;
    reset_used := false;
    flush_used := false;
  end;
end;

startstate "no error"
  clear_fetch();
  clear_memory();
  err_any := false;
  undefine err_tag;
  undefine err_beat;
  reset_used := false;
  flush_used := false;
end;

-- AR ISSUE
-- Burst k goes to slot k mod NUM_SLOTS on ID k mod NUM_IDS, only into a free
-- slot and only while fewer than NUM_FLIGHT bursts wait for their last beat.
ruleset len : LenT do
  rule "issue"
    !flush_req & !slots[issue_slot].busy & flight < NUM_FLIGHT
  ==>
  var id : IdT;
  begin
    id := issue_slot % NUM_IDS;
    slots[issue_slot].busy := true;
    slots[issue_slot].tag := issue_tag;
    slots[issue_slot].len := len;
    assert mem[id].count < NUM_SLOTS "memory queue overflow";
    mem[id].reqs[mem[id].count].tag := issue_tag;
    mem[id].reqs[mem[id].count].len := len;
    mem[id].count := mem[id].count + 1;
    outstanding[id] := outstanding[id] + 1;
    flight := flight + 1;
    issue_slot := (issue_slot + 1) % NUM_SLOTS;
    issue_tag := (issue_tag + 1) % NUM_TAGS;
  end;
end;

-- R BEAT
-- The memory answers the head burst of any ID, so IDs interleave beat by beat.
-- RREADY is always high, so the fetch side takes the beat in the same step.
ruleset id : IdT do
  rule "r beat"
    mem[id].count > 0
  ==>
  var tag  : TagT;
  var beat : BeatT;
  var last : boolean;
  var slot : SlotT;
  var resp : RespT;
  begin
    tag := mem[id].reqs[0].tag;
    beat := mem[id].beat;
    last := (beat = mem[id].reqs[0].len - 1);
    resp := expected_resp(tag, beat);

    if last then
      for s : SlotT do
        if s < NUM_SLOTS - 1 then
          mem[id].reqs[s] := mem[id].reqs[s + 1];
        end;
      end;
      undefine mem[id].reqs[NUM_SLOTS - 1];
      mem[id].count := mem[id].count - 1;
      mem[id].beat := 0;
    else
      mem[id].beat := beat + 1;
    end;

    -- fetch side: map (ID, beat count) to (slot, beat)
    assert outstanding[id] > 0 "R beat on an ID with nothing outstanding";
    slot := head_lap[id] * NUM_IDS + id;
    assert slots[slot].busy "R beat into a free slot";
    assert rx_beat[id] = beat "beat index mismatch";
    assert slots[slot].tag = tag "R beat into a slot owned by another burst";
    assert !slots[slot].entries[rx_beat[id]].valid "beat written twice";
    assert last = (rx_beat[id] = slots[slot].len - 1) "RLAST mismatch";
    slots[slot].entries[rx_beat[id]].valid := true;
    slots[slot].entries[rx_beat[id]].tag := tag;
    slots[slot].entries[rx_beat[id]].beat := beat;
    slots[slot].entries[rx_beat[id]].resp := resp;
    if last then
      rx_beat[id] := 0;
      head_lap[id] := (head_lap[id] + 1) % (NUM_SLOTS / NUM_IDS);
      outstanding[id] := outstanding[id] - 1;
      flight := flight - 1;
    else
      rx_beat[id] := rx_beat[id] + 1;
    end;
  end;
end;

-- DRAIN
-- The consumer may stall, so the drain rule is never forced to fire.
rule "drain"
  slots[drain_slot].busy & slots[drain_slot].entries[drain_beat].valid
==>
var e : Entry;
begin
  e := slots[drain_slot].entries[drain_beat];
  assert e.tag = drain_tag "beat from the wrong burst at the drain";
  assert e.beat = drain_beat "beat out of order at the drain";
  assert e.resp = expected_resp(e.tag, e.beat) "RRESP not kept with its beat";
  if drain_beat = slots[drain_slot].len - 1 then
    slots[drain_slot].busy := false;
    undefine slots[drain_slot].tag;
    undefine slots[drain_slot].len;
    for b : BeatT do
      slots[drain_slot].entries[b].valid := false;
      undefine slots[drain_slot].entries[b].tag;
      undefine slots[drain_slot].entries[b].beat;
      undefine slots[drain_slot].entries[b].resp;
    end;
    drain_slot := (drain_slot + 1) % NUM_SLOTS;
    drain_tag := (drain_tag + 1) % NUM_TAGS;
    drain_beat := 0;
  else
    drain_beat := drain_beat + 1;
  end;
end;

-- FLUSH
rule "flush request"
  !flush_req & !flush_used
==>
begin
  flush_req := true;
end;

-- Idle is taken from the fetch side only, so a beat still in memory after
-- the flush shows up as an R beat on an ID with nothing outstanding.
rule "flush"
  flush_req & forall i : IdT do outstanding[i] = 0 endforall
==>
begin
  clear_fetch();
  flush_used := true;
end;

-- RESET
-- Reset and flush fire at most once per run. Every state reachable from a
-- start state is reachable again once both have fired, and with neither
-- enabled any more the checker can see a deadlock.
rule "reset"
  !reset_used
==>
begin
  clear_fetch();
  clear_memory();
  reset_used := true;
end;

-- INVARIANTS
invariant "slot owned by at most one burst"
  forall a : SlotT do forall b : SlotT do
    (a != b & slots[a].busy & slots[b].busy) -> slots[a].tag != slots[b].tag
  endforall endforall;

invariant "every burst in memory owns a busy slot"
  forall i : IdT do forall q : SlotT do
    q < mem[i].count ->
      exists s : SlotT do
        slots[s].busy & slots[s].tag = mem[i].reqs[q].tag & s % NUM_IDS = i
      endexists
  endforall endforall;

invariant "outstanding count matches memory"
  forall i : IdT do outstanding[i] = mem[i].count endforall;

invariant "flight count matches the bursts open on the port"
  flight <= NUM_FLIGHT & flight = open_bursts();

invariant "drain head is the oldest busy slot"
  slots[drain_slot].busy | (drain_slot = issue_slot & drain_tag = issue_tag);
