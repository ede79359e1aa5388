const
  NINSN: 4;
  NSTORE: 2;
  NENTRY: 2;
  NEVENT: 6;
  NBEAT: 3;
  NFAULT: 2;
  LOAD: 2;                                -- S0, S1, the load, the I/O load
  IO: 3;

type
  insn_t: 0..NINSN - 1;
  pc_t: 0..NINSN;
  store_t: 0..NSTORE - 1;
  lane_t: 0..1;
  lanes_t: 1..3;
  value_t: 0..3;                          -- 0 reset, 1 and 2 the stores, 3 a bad store
  read_t: 0..1;                           -- 0 the load, 1 the I/O load

  -- ST_OFFERED and ST_SENT together are the specification's sent state, before and after
  -- AW and W are accepted
  entry_state_t: enum { ST_PENDING, ST_CONFIRMED, ST_COMMITTED, ST_OFFERED, ST_SENT };
  entry_t: record
    insn: store_t;
    state: entry_state_t;
    bad: boolean;
  end;

  event_kind_t: enum { EV_DATA, EV_RETIRE, EV_BOTH };
  event_t: record
    kind: event_kind_t;
    insn: insn_t;
    equal: boolean;
    taint: boolean;                       -- a load that used a bad store
    epoch: boolean;
  end;

  read_state_t: enum { RD_IDLE, RD_WAIT, RD_OFFERED, RD_ACCEPTED, RD_REREAD, RD_RESP, RD_DONE };
  lookup_t: enum { LU_MISS, LU_FWD, LU_PARTIAL };
  read_rec_t: record
    state: read_state_t;
    lookup: lookup_t;
    data: array [lane_t] of value_t;
    taint: boolean;
    overlap: array [store_t] of boolean;
  end;

  beat_t: record
    who: read_t;
    drop: boolean;
  end;

  ctl_t: enum { C_RUN, C_RESTORE, C_FATAL };

var
  load_lanes: lanes_t;

  -- main core
  issue: pc_t;
  retire: pc_t;

  -- compare pipeline
  events: array [0..NEVENT - 1] of event_t;
  nevents: 0..NEVENT;
  faults: 0..NFAULT;

  -- recovery
  ctl: ctl_t;
  epoch: boolean;
  golden: pc_t;
  io_confirmed: boolean;
  io_open: boolean;
  offered_drop: boolean;                  -- a read offered on AR at the stop, dropped once taken
  retry: 0..NFAULT + 1;
  retry_limit: 0..1;

  -- store buffer, oldest first
  entries: array [0..NENTRY - 1] of entry_t;
  nentries: 0..NENTRY;

  -- reads and the AXI read channel
  reads: array [read_t] of read_rec_t;
  beats: array [0..NBEAT - 1] of beat_t;
  nbeats: 0..NBEAT;

  -- memory and what was performed
  mem: array [lane_t] of value_t;
  written: array [store_t] of 0..2;
  io_reads: 0..2;

-- PROGRAM
function store_lanes(k: store_t): lanes_t;
begin
  if k = 0 then return 3; else return 1; endif;
end;

function store_value(k: store_t): value_t;
begin
  return k + 1;
end;

function has_lane(lanes: lanes_t; l: lane_t): boolean;
begin
  if l = 0 then return lanes = 1 | lanes = 3; else return lanes >= 2; endif;
end;

function expected(l: lane_t): value_t;
begin
  if l = 0 then return 2; else return 1; endif;
end;

function is_store(i: insn_t): boolean;
begin
  return i < NSTORE;
end;

-- EVENTS
procedure push(kind: event_kind_t; i: insn_t; equal: boolean; taint: boolean);
begin
  assert nevents < NEVENT "compare pipeline overflow";
  events[nevents].kind := kind;
  events[nevents].insn := i;
  events[nevents].equal := equal;
  events[nevents].taint := taint;
  events[nevents].epoch := epoch;
  nevents := nevents + 1;
end;

procedure pop_event();
begin
  for i: 0..NEVENT - 2 do
    if i + 1 < nevents then events[i] := events[i + 1]; endif;
  endfor;
  nevents := nevents - 1;
  undefine events[nevents];
end;

-- STORE BUFFER
procedure remove_entry(index: 0..NENTRY - 1);
begin
  for i: 0..NENTRY - 2 do
    if i >= index & i + 1 < nentries then entries[i] := entries[i + 1]; endif;
  endfor;
  nentries := nentries - 1;
  undefine entries[nentries];
end;

function entry_of(k: store_t): 0..NENTRY;
begin
  for i: 0..NENTRY - 1 do
    if i < nentries then
      if entries[i].insn = k then return i; endif;
    endif;
  endfor;
  return NENTRY;
end;

-- the oldest entry not yet committed
function oldest_uncommitted(): 0..NENTRY;
begin
  for i: 0..NENTRY - 1 do
    if i < nentries then
      if entries[i].state = ST_PENDING | entries[i].state = ST_CONFIRMED then return i; endif;
    endif;
  endfor;
  return NENTRY;
end;

function oldest_pending(): 0..NENTRY;
begin
  for i: 0..NENTRY - 1 do
    if i < nentries then
      if entries[i].state = ST_PENDING then return i; endif;
    endif;
  endfor;
  return NENTRY;
end;

-- READS
procedure clear_read(r: read_t);
begin
  undefine reads[r];
  reads[r].state := RD_IDLE;
end;

procedure push_beat(r: read_t; drop: boolean);
begin
  assert nbeats < NBEAT "too many reads outstanding";
  beats[nbeats].who := r;
  beats[nbeats].drop := drop;
  nbeats := nbeats + 1;
end;

procedure lookup(r: read_t);
var youngest: 0..NENTRY;
var full: boolean;
begin
  youngest := NENTRY;
  for s: store_t do reads[r].overlap[s] := false; endfor;
  for i: 0..NENTRY - 1 do
    if i < nentries then
      for l: lane_t do
        if has_lane(load_lanes, l) & has_lane(store_lanes(entries[i].insn), l) then
          youngest := i;
          reads[r].overlap[entries[i].insn] := true;
        endif;
      endfor;
    endif;
  endfor;
  if youngest = NENTRY then
    reads[r].lookup := LU_MISS;
  else
    full := true;
    for l: lane_t do
      if has_lane(load_lanes, l) & !has_lane(store_lanes(entries[youngest].insn), l) then
        full := false;
      endif;
    endfor;
    if full then
      reads[r].lookup := LU_FWD;
      reads[r].taint := entries[youngest].bad;
      for l: lane_t do
        if !has_lane(load_lanes, l) then
          reads[r].data[l] := 0;
        elsif entries[youngest].bad then
          reads[r].data[l] := 3;
        else
          reads[r].data[l] := store_value(entries[youngest].insn);
        endif;
      endfor;
    else
      reads[r].lookup := LU_PARTIAL;
    endif;
  endif;
end;

function overlap_gone(r: read_t): boolean;
begin
  for s: store_t do
    if reads[r].overlap[s] & entry_of(s) != NENTRY then return false; endif;
  endfor;
  return true;
end;

-- RECOVERY
procedure rollback();
begin
  if io_open | retry = retry_limit then
    ctl := C_FATAL;
  else
    epoch := !epoch;
    ctl := C_RESTORE;
    retry := retry + 1;

    -- pending and confirmed entries go, the rest drain
    for i: 0..NENTRY - 1 do
      if i < nentries then
        if entries[i].state = ST_PENDING | entries[i].state = ST_CONFIRMED then
          for j: 0..NENTRY - 1 do
            if j > i & j < nentries then
              assert entries[j].state = ST_PENDING | entries[j].state = ST_CONFIRMED
                "a committed entry younger than a discarded one";
            endif;
          endfor;
        endif;
      endif;
    endfor;
    while oldest_uncommitted() != NENTRY do
      remove_entry(oldest_uncommitted());
    endwhile;

    -- waiting requests and unoffered responses go, accepted reads are dropped
    for r: read_t do
      if reads[r].state = RD_OFFERED then
        offered_drop := true;
      else
        clear_read(r);
      endif;
    endfor;
    for b: 0..NBEAT - 1 do
      if b < nbeats then beats[b].drop := true; endif;
    endfor;

    -- the core restarts from the golden state
    issue := golden;
    retire := golden;
    io_confirmed := false;
  endif;
end;

procedure take_event();
var e: event_t;
var index: 0..NENTRY;
begin
  e := events[0];
  pop_event();
  if ctl = C_FATAL | e.epoch != epoch then
    return;
  endif;
  if !e.equal then
    rollback();
    return;
  endif;

  -- data event: confirms a store, releases the I/O load
  if e.kind = EV_DATA | e.kind = EV_BOTH then
    if is_store(e.insn) then
      index := oldest_pending();
      assert index != NENTRY "a store's data event without a pending entry";
      assert entries[index].insn = e.insn & entries[index].state = ST_PENDING
        "a store's data event for another entry";
      entries[index].state := ST_CONFIRMED;
    elsif e.insn = IO then
      io_confirmed := true;
    endif;
  endif;

  -- retirement event: commits a store, moves the golden state
  if e.kind = EV_RETIRE | e.kind = EV_BOTH then
    assert e.insn = golden "a retirement event out of program order";
    if is_store(e.insn) then
      index := oldest_uncommitted();
      if index = NENTRY then
        rollback();
        return;
      elsif entries[index].state != ST_CONFIRMED then
        rollback();
        return;
      endif;
      assert entries[index].insn = e.insn "a retirement event commits another store";
      entries[index].state := ST_COMMITTED;
    endif;
    assert !e.taint "the golden state took a load of an unmatched store";
    golden := golden + 1;
    io_open := false;
    retry := 0;
  endif;
end;

-- START
ruleset lanes: lanes_t; limit: 0..1 do
startstate "reset"
begin
  load_lanes := lanes;
  retry_limit := limit;
  retry := 0;
  issue := 0;
  retire := 0;
  undefine events;
  nevents := 0;
  faults := 0;
  ctl := C_RUN;
  epoch := false;
  golden := 0;
  io_confirmed := false;
  io_open := false;
  offered_drop := false;
  undefine entries;
  nentries := 0;
  for r: read_t do clear_read(r); endfor;
  undefine beats;
  nbeats := 0;
  for l: lane_t do mem[l] := 0; endfor;
  for s: store_t do written[s] := 0; endfor;
  io_reads := 0;
end;
endruleset;

-- MAIN CORE
ruleset k: store_t; bad: boolean do
rule "store request"
  ctl = C_RUN & issue = k & nentries < NENTRY & nevents < NEVENT & (!bad | faults < NFAULT)
==>
begin
  entries[nentries].insn := k;
  entries[nentries].state := ST_PENDING;
  entries[nentries].bad := bad;
  nentries := nentries + 1;
  if bad then faults := faults + 1; endif;
  push(EV_DATA, k, !bad, false);
  issue := issue + 1;
end;

rule "store request in its retirement cycle"
  ctl = C_RUN & issue = k & retire = k & nentries < NENTRY & nevents < NEVENT
  & (!bad | faults < NFAULT)
==>
begin
  entries[nentries].insn := k;
  entries[nentries].state := ST_PENDING;
  entries[nentries].bad := bad;
  nentries := nentries + 1;
  if bad then faults := faults + 1; endif;
  push(EV_BOTH, k, !bad, false);
  issue := issue + 1;
  retire := retire + 1;
end;
endruleset;

rule "load request"
  ctl = C_RUN & issue = LOAD & nevents < NEVENT
==>
begin
  reads[0].state := RD_WAIT;
  push(EV_DATA, LOAD, true, false);
  issue := issue + 1;
end;

-- issued only once every older instruction has retired
rule "I/O load request"
  ctl = C_RUN & issue = IO & retire = IO & nevents < NEVENT
==>
begin
  reads[1].state := RD_WAIT;
  push(EV_DATA, IO, true, false);
  issue := issue + 1;
end;

ruleset i: insn_t; bad: boolean do
rule "retirement"
  ctl = C_RUN & retire = i & i < issue & nevents < NEVENT & (!bad | faults < NFAULT)
  & (i != LOAD | reads[0].state = RD_DONE)
  & (i != IO | reads[1].state = RD_DONE)
==>
begin
  if bad then faults := faults + 1; endif;
  if i = LOAD then
    push(EV_RETIRE, i, !bad, reads[0].taint);
  else
    push(EV_RETIRE, i, !bad, false);
  endif;
  retire := retire + 1;
end;
endruleset;

-- a forced mismatch, a path parity error or a difference of the shadow core alone
rule "rollback source"
  ctl != C_FATAL & faults < NFAULT
==>
begin
  faults := faults + 1;
  rollback();
end;

-- COMPARE
rule "event"
  nevents > 0
==>
begin
  take_event();
end;

-- RECOVERY
rule "resume"
  ctl = C_RESTORE & nbeats = 0 & !offered_drop
==>
begin
  ctl := C_RUN;
end;

-- READ PATH
rule "offer the load on AR"
  (ctl = C_RUN & reads[0].state = RD_WAIT)
  | (ctl = C_RUN & reads[0].state = RD_REREAD & overlap_gone(0))
==>
begin
  lookup(0);
  reads[0].state := RD_OFFERED;
end;

rule "offer the I/O load on AR"
  ctl = C_RUN & reads[1].state = RD_WAIT & io_confirmed & nentries = 0
  & (reads[0].state = RD_IDLE | reads[0].state = RD_ACCEPTED | reads[0].state = RD_RESP
     | reads[0].state = RD_DONE)
==>
begin
  reads[1].state := RD_OFFERED;
  io_open := true;
end;

ruleset r: read_t do
rule "AR accepted"
  reads[r].state = RD_OFFERED & nbeats < NBEAT
==>
begin
  if ctl != C_RUN then
    push_beat(r, true);
    clear_read(r);
    offered_drop := false;
  else
    if r = 0 & reads[0].lookup = LU_FWD then
      push_beat(r, true);
      reads[r].state := RD_RESP;
    elsif r = 0 & reads[0].lookup = LU_PARTIAL then
      push_beat(r, true);
      reads[r].state := RD_REREAD;
    else
      push_beat(r, false);
      reads[r].state := RD_ACCEPTED;
    endif;
  endif;
  if r = 1 then
    for k: store_t do
      assert written[k] = 1 "an I/O read ahead of an older store";
    endfor;
    io_reads := io_reads + 1;
  endif;
end;
endruleset;

rule "R beat"
  nbeats > 0
==>
begin
  if !beats[0].drop then
    assert reads[beats[0].who].state = RD_ACCEPTED "an R beat that no read expects";
    for l: lane_t do
      if has_lane(load_lanes, l) | beats[0].who = 1 then
        reads[beats[0].who].data[l] := mem[l];
      else
        reads[beats[0].who].data[l] := 0;
      endif;
    endfor;
    reads[beats[0].who].taint := false;
    reads[beats[0].who].state := RD_RESP;
  endif;
  for b: 0..NBEAT - 2 do
    if b + 1 < nbeats then beats[b] := beats[b + 1]; endif;
  endfor;
  nbeats := nbeats - 1;
  undefine beats[nbeats];
end;

-- responses in the order of the port's requests
ruleset r: read_t do
rule "response"
  ctl = C_RUN & reads[r].state = RD_RESP & (r = 0 | reads[0].state = RD_IDLE | reads[0].state = RD_DONE)
==>
begin
  if r = 0 & !reads[0].taint then
    for l: lane_t do
      if has_lane(load_lanes, l) then
        assert reads[0].data[l] = expected(l) "a load missed the core's latest store";
      endif;
    endfor;
  endif;
  reads[r].state := RD_DONE;
end;
endruleset;

-- WRITE PATH
-- one store at a time on AW and W
function can_offer(): boolean;
var found: boolean;
begin
  found := false;
  for i: 0..NENTRY - 1 do
    if i < nentries then
      if entries[i].state = ST_OFFERED then return false; endif;
      if entries[i].state = ST_COMMITTED then found := true; endif;
    endif;
  endfor;
  return found;
end;

rule "offer the oldest committed store on AW and W"
  (ctl = C_RUN | ctl = C_RESTORE) & can_offer()
==>
begin
  for i: 0..NENTRY - 1 do
    if i < nentries then
      if entries[i].state = ST_COMMITTED then
        entries[i].state := ST_OFFERED;
        return;
      endif;
    endif;
  endfor;
  error "nothing to offer";
end;

ruleset i: 0..NENTRY - 1 do
rule "AW and W accepted"
  i < nentries & entries[i].state = ST_OFFERED
==>
var k: store_t;
begin
  k := entries[i].insn;
  assert !entries[i].bad "a bad store reached memory";
  assert k < golden "a store of an instruction that is not golden reached memory";
  assert written[k] = 0 "a store reached memory twice";
  for s: store_t do
    if s < k then assert written[s] = 1 "a store reached memory ahead of an older one"; endif;
  endfor;
  written[k] := 1;
  for l: lane_t do
    if has_lane(store_lanes(k), l) then mem[l] := store_value(k); endif;
  endfor;
  entries[i].state := ST_SENT;
end;
endruleset;

rule "B response"
  nentries > 0 & entries[0].state = ST_SENT
==>
begin
  remove_entry(0);
end;

-- END
function finished(): boolean;
begin
  return ctl = C_RUN & golden = NINSN & nentries = 0 & nbeats = 0 & nevents = 0;
end;

function stopped(): boolean;
begin
  for i: 0..NENTRY - 1 do
    if i < nentries then
      if entries[i].state = ST_OFFERED | entries[i].state = ST_SENT then return false; endif;
    endif;
  endfor;
  return ctl = C_FATAL & nbeats = 0 & nevents = 0 & !offered_drop
    & reads[0].state != RD_OFFERED & reads[1].state != RD_OFFERED;
end;

rule "finished"
  finished() | stopped()
==>
begin
  if finished() then
    for s: store_t do assert written[s] = 1 "a golden store never reached memory"; endfor;
    for l: lane_t do assert mem[l] = expected(l) "memory does not hold the program's stores"; endfor;
    assert io_reads = 1 "the I/O read was not performed";
  endif;
end;

invariant "no I/O read repeated"
  io_reads <= 1;

invariant "fatal only with an I/O read open or at the retry limit"
  ctl = C_FATAL -> (io_reads = 1 | reads[1].state = RD_OFFERED | retry = retry_limit);

liveness "the program finishes or the fatal error stops it"
  finished() | stopped();
