const
  D: 2;
  NSTAGE: 4;                              -- D + 2 cycles from output to event
  NINSN: 4;
  NSTORE: 2;
  NENTRY: 8;
  NBEAT: 3;
  NRESTORE: 2;                            -- restore writes, 40 in the design
  NFAULT: 2;
  LOAD: 2;                                -- S0, S1, the load, the I/O load
  IO: 3;

type
  pc_t: 0..NINSN;
  insn_t: 0..NINSN - 1;
  tag_t: 0..NINSN;                        -- insn + 1, or 0 for none
  store_t: 0..NSTORE - 1;
  lane_t: 0..1;
  lanes_t: 1..3;
  value_t: 0..3;
  read_t: 0..1;
  ptr_t: 0..NENTRY - 1;
  used_t: 0..NENTRY;

  stage_t: record
    data: tag_t;                          -- data handshake of the cycle
    data_bad: boolean;                    -- data request presented with a bad payload
    ret: tag_t;                           -- retirement record of the cycle
    ret_bad: boolean;
    taint: boolean;
    epoch: boolean;
  end;

  -- a committed entry held in the AW and W registers (aw_valid) is already sent for the
  -- specification; E_SENT is entered when AW and W are accepted
  entry_state_t: enum { E_FREE, E_PENDING, E_CONFIRMED, E_COMMITTED, E_SENT };
  entry_t: record
    state: entry_state_t;
    insn: store_t;
    bad: boolean;
    fresh: boolean;                       -- sent in the cycle before
  end;

  ar_state_t: enum { A_NONE, A_WAIT, A_OFFER, A_DONE };
  rsp_state_t: enum { P_NONE, P_MEM, P_READY, P_REREAD, P_DONE };
  read_rec_t: record
    ar: ar_state_t;
    rsp: rsp_state_t;
    data: array [lane_t] of value_t;
    taint: boolean;
    overlap: array [ptr_t] of boolean;
  end;

  beat_t: record
    who: read_t;
    drop: boolean;
    young: boolean;                       -- accepted on AR in the cycle before
  end;

  rec_state_t: enum { S_RUN, S_RESTART, S_FATAL };

  state_t: record
    -- main core
    issue: pc_t;
    retire: pc_t;
    hold: boolean;                        -- a data request presented and not yet accepted
    hold_bad: boolean;
    got: array [read_t] of boolean;       -- response taken
    load_taint: boolean;

    -- compare pipeline
    pipe: array [0..NSTAGE - 1] of stage_t;

    -- recovery sequencer
    rec: rec_state_t;
    count: 0..NRESTORE + 1;
    epoch: boolean;
    retry: 0..NFAULT + 1;
    golden: pc_t;
    io_confirmed: boolean;
    io_open: boolean;

    -- store buffer
    entries: array [ptr_t] of entry_t;
    head: ptr_t;
    send: ptr_t;
    commit: ptr_t;
    confirm: ptr_t;
    tail: ptr_t;
    used: used_t;
    aw_valid: boolean;                    -- AW and W payload registers hold the entry at send

    -- read path
    reads: array [read_t] of read_rec_t;
    ar_dropped: 0..2;                     -- AR holds a read offered before the stop (1 load, 2 I/O)
    beats: array [0..NBEAT - 1] of beat_t;
    nbeats: 0..NBEAT;
    ar_held: boolean;                     -- ARVALID was high without ARREADY

    -- memory
    mem: array [lane_t] of value_t;
    written: array [store_t] of 0..1;
    io_reads: 0..2;
  end;

var
  s: state_t;
  load_lanes: lanes_t;
  retry_limit: 0..1;
  faults: 0..NFAULT;
  stops: 0..NFAULT + 1;                   -- rollbacks and fatal errors started

-- PROGRAM
function store_lanes(k: store_t): lanes_t;
begin
  if k = 0 then return 3; else return 1; endif;
end;

function has_lane(lanes: lanes_t; l: lane_t): boolean;
begin
  if l = 0 then return lanes = 1 | lanes = 3; else return lanes >= 2; endif;
end;

function expected(l: lane_t): value_t;
begin
  if l = 0 then return 2; else return 1; endif;
end;

function next_ptr(p: ptr_t): ptr_t;
begin
  if p = NENTRY - 1 then return 0; else return p + 1; endif;
end;

-- position of p counted from the head
function age(o: state_t; p: ptr_t): used_t;
begin
  if p >= o.head then return p - o.head; else return p + NENTRY - o.head; endif;
end;

function live(o: state_t; p: ptr_t): boolean;
begin
  return age(o, p) < o.used;
end;

procedure clear_stage(var st: stage_t);
begin
  st.data := 0;
  st.data_bad := false;
  st.ret := 0;
  st.ret_bad := false;
  st.taint := false;
  st.epoch := false;
end;

procedure clear_read(var r: read_rec_t);
begin
  undefine r;
  r.ar := A_NONE;
  r.rsp := P_NONE;
end;

procedure free_entry(var e: entry_t);
begin
  undefine e;
  e.state := E_FREE;
end;

-- LOOKUP, in the first cycle of the load's offer
procedure lookup(o: state_t; var r: read_rec_t);
var youngest: used_t;
var found: boolean;
var full: boolean;
var k: store_t;
begin
  found := false;
  youngest := 0;
  for p: ptr_t do
    r.overlap[p] := false;
    if live(o, p) then
      for l: lane_t do
        if has_lane(load_lanes, l) & has_lane(store_lanes(o.entries[p].insn), l) then
          r.overlap[p] := true;
        endif;
      endfor;
      if r.overlap[p] & (!found | age(o, p) > youngest) then
        youngest := age(o, p);
        found := true;
      endif;
    endif;
  endfor;
  if !found then
    r.rsp := P_MEM;
  else
    for p: ptr_t do
      if live(o, p) & age(o, p) = youngest then
        k := o.entries[p].insn;
        full := true;
        for l: lane_t do
          if has_lane(load_lanes, l) & !has_lane(store_lanes(k), l) then full := false; endif;
        endfor;
        if full then
          r.rsp := P_READY;
          r.taint := o.entries[p].bad;
          for l: lane_t do
            if !has_lane(load_lanes, l) then
              r.data[l] := 0;
            elsif o.entries[p].bad then
              r.data[l] := 3;
            else
              r.data[l] := k + 1;
            endif;
          endfor;
          for q: ptr_t do r.overlap[q] := false; endfor;
        else
          r.rsp := P_REREAD;
        endif;
      endif;
    endfor;
  endif;
end;

function overlap_gone(o: state_t; r: read_rec_t): boolean;
begin
  for p: ptr_t do
    if r.overlap[p] & o.entries[p].state != E_FREE then return false; endif;
  endfor;
  return true;
end;

-- THE CYCLE
-- dq: the core presents its next data request; rt: it presents its next retirement;
-- fault: 1 a bad data request, 2 a bad retirement, 3 a rollback source of its own;
-- ar, w, r, b: ARREADY, AWREADY with WREADY, an R beat, a B response.
procedure cycle(dq: boolean; rt: boolean; fault: 0..3; ar: boolean; w: boolean; r: boolean;
                b: boolean);
var o: state_t;
var running: boolean;
var d_valid: boolean;
var d_insn: insn_t;
var d_bad: boolean;
var d_ready: boolean;
var d_take: boolean;
var r_valid: boolean;
var r_bad: boolean;
var ev: stage_t;
var ev_live: boolean;
var confirm_now: boolean;
var order_err: boolean;
var src: boolean;
var fatal: boolean;
var offer: array [read_t] of boolean;
var first: array [read_t] of boolean;
var io_offer_now: boolean;
var rsp_offered: array [read_t] of boolean;
var p: ptr_t;
var k: store_t;
var who: read_t;
begin
  -- every register is computed from the values of the cycle before
  o := s;
  running := o.rec = S_RUN;

  -- CORE OUTPUTS
  d_valid := false;
  d_bad := false;
  d_insn := 0;
  if running & (o.hold | (dq & o.issue < NINSN)) then
    d_insn := o.issue;
    if d_insn = IO & o.retire != IO & !o.hold then
      error "I/O load request choice without every older instruction retired";
    endif;
    d_valid := true;
    if o.hold then d_bad := o.hold_bad; else d_bad := fault = 1; endif;
  endif;
  d_ready := running & o.used < NENTRY;
  d_take := d_valid & d_ready;

  r_valid := running & rt & o.retire < NINSN;
  r_bad := fault = 2;
  if r_valid then
    if o.retire < NSTORE & !(o.issue > o.retire | (d_take & d_insn = o.retire)) then
      error "retirement choice of a store not yet accepted";
    endif;
    if o.retire = LOAD & !o.got[0] then error "retirement choice of a load without its response"; endif;
    if o.retire = IO & !o.got[1] then error "retirement choice of an I/O load without its response"; endif;
  endif;

  -- COMPARE PIPELINE
  for i: 0..NSTAGE - 2 do s.pipe[i + 1] := o.pipe[i]; endfor;
  clear_stage(s.pipe[0]);
  if d_take then s.pipe[0].data := d_insn + 1; endif;
  s.pipe[0].data_bad := d_valid & d_bad;
  if r_valid then
    s.pipe[0].ret := o.retire + 1;
    s.pipe[0].ret_bad := r_bad;
    s.pipe[0].taint := o.retire = LOAD & o.load_taint;
  endif;
  if d_valid | r_valid then s.pipe[0].epoch := o.epoch; endif;
  ev := o.pipe[NSTAGE - 1];
  ev_live := ev.epoch = o.epoch & o.rec != S_FATAL;

  -- AR OFFERS
  for i: read_t do
    offer[i] := false;
    first[i] := false;
  endfor;
  -- an offer is held until ARREADY in every state, a new one starts only while running
  if o.ar_dropped = 0 then
    if o.reads[0].ar = A_OFFER then
      offer[0] := true;
    elsif o.reads[1].ar = A_OFFER then
      offer[1] := true;
    elsif running & (o.reads[0].ar = A_WAIT
                     | (o.reads[0].rsp = P_REREAD & o.reads[0].ar = A_DONE
                        & overlap_gone(o, o.reads[0]))) then
      offer[0] := true;
      first[0] := true;
    elsif running & o.reads[1].ar = A_WAIT & o.io_confirmed & o.used = 0
          & o.reads[0].ar != A_WAIT & o.reads[0].rsp != P_REREAD then
      offer[1] := true;
      first[1] := true;
    endif;
  endif;
  io_offer_now := first[1];
  assert !o.ar_held | offer[0] | offer[1] | o.ar_dropped != 0 "ARVALID fell before ARREADY";
  s.ar_held := (offer[0] | offer[1] | o.ar_dropped != 0) & !ar;

  -- ROLLBACK SOURCES
  confirm_now := false;
  order_err := false;
  if ev_live & ev.data > 0 & ev.data <= NSTORE & !ev.data_bad then
    p := o.confirm;
    confirm_now := live(o, p) & o.entries[p].state = E_PENDING & o.entries[p].insn = ev.data - 1;
    assert confirm_now "a store's data event without its pending entry";
  endif;
  if ev_live & ev.ret > 0 & ev.ret <= NSTORE & !ev.ret_bad then
    p := o.commit;
    if !live(o, p) then
      order_err := true;
    elsif !(o.entries[p].state = E_CONFIRMED | (confirm_now & p = o.confirm)) then
      order_err := true;
    endif;
  endif;
  src := (ev_live & (ev.data_bad | ev.ret_bad)) | order_err
         | (fault = 3 & o.rec != S_FATAL);
  fatal := src & ((o.io_open | io_offer_now) | o.retry = retry_limit);

  -- EVENTS
  if !src then
    if confirm_now then
      s.entries[o.confirm].state := E_CONFIRMED;
      s.confirm := next_ptr(o.confirm);
    endif;
    if ev_live & ev.data = IO + 1 then s.io_confirmed := true; endif;
    if ev_live & ev.ret > 0 & !ev.ret_bad then
      assert ev.ret - 1 = o.golden "a retirement event out of program order";
      assert !ev.taint "the golden state took a load of an unmatched store";
      assert !io_offer_now "an I/O read closed in the cycle it opened";
      if ev.ret <= NSTORE then
        p := o.commit;
        assert o.entries[p].insn = ev.ret - 1 "a retirement event commits another store";
        s.entries[p].state := E_COMMITTED;
        s.commit := next_ptr(p);
      endif;
      s.golden := o.golden + 1;
      s.retry := 0;
      s.io_open := false;
    endif;
  endif;
  if io_offer_now then s.io_open := true; endif;

  -- AR
  for i: read_t do
    if first[i] then
      s.reads[i].ar := A_OFFER;
      if i = 0 then lookup(o, s.reads[0]); else s.reads[1].rsp := P_MEM; endif;
    endif;
  endfor;
  for n: 0..NBEAT - 1 do
    if n < o.nbeats then s.beats[n].young := false; endif;
  endfor;
  if ar & (offer[0] | offer[1] | o.ar_dropped != 0) then
    assert s.nbeats < NBEAT "too many reads outstanding";
    if o.ar_dropped != 0 then
      who := o.ar_dropped - 1;
      s.beats[s.nbeats].drop := true;
      s.ar_dropped := 0;
    else
      if offer[0] then who := 0; else who := 1; endif;
      s.beats[s.nbeats].drop := s.reads[who].rsp != P_MEM;
      s.reads[who].ar := A_DONE;
    endif;
    s.beats[s.nbeats].who := who;
    s.beats[s.nbeats].young := true;
    s.nbeats := s.nbeats + 1;
    if who = 1 then
      for j: store_t do assert o.written[j] = 1 "an I/O read ahead of an older store"; endfor;
      s.io_reads := s.io_reads + 1;
    endif;
  endif;

  -- R
  if r & o.nbeats > 0 then
    if !o.beats[0].drop then
      who := o.beats[0].who;
      assert o.reads[who].rsp = P_MEM "an R beat that no read expects";
      for l: lane_t do
        if who = 1 | has_lane(load_lanes, l) then
          s.reads[who].data[l] := o.mem[l];
        else
          s.reads[who].data[l] := 0;
        endif;
      endfor;
      s.reads[who].taint := false;
      s.reads[who].rsp := P_READY;
    endif;
    for n: 0..NBEAT - 2 do
      if n + 1 < s.nbeats then s.beats[n] := s.beats[n + 1]; endif;
    endfor;
    s.nbeats := s.nbeats - 1;
    undefine s.beats[s.nbeats];
  endif;

  -- RESPONSES, in order of the port
  for i: read_t do rsp_offered[i] := false; endfor;
  if running & o.reads[0].rsp = P_READY then
    rsp_offered[0] := true;
  elsif running & o.reads[1].rsp = P_READY
        & (o.reads[0].rsp = P_NONE | o.reads[0].rsp = P_DONE) then
    rsp_offered[1] := true;
  endif;
  if rsp_offered[0] & !o.reads[0].taint then
    for l: lane_t do
      if has_lane(load_lanes, l) then
        assert o.reads[0].data[l] = expected(l) "a load missed the core's latest store";
      endif;
    endfor;
  endif;
  for i: read_t do
    if rsp_offered[i] then
      s.reads[i].rsp := P_DONE;
      s.got[i] := true;
      if i = 0 then s.load_taint := o.reads[0].taint; endif;
    endif;
  endfor;

  -- AW AND W
  for q: ptr_t do
    if o.entries[q].state = E_SENT then s.entries[q].fresh := false; endif;
  endfor;
  if o.aw_valid & w then
    p := o.send;
    k := o.entries[p].insn;
    assert o.entries[p].state = E_COMMITTED "AW and W offered for an entry that is not committed";
    assert !o.entries[p].bad "a bad store reached memory";
    assert k < o.golden "a store of an instruction that is not golden reached memory";
    assert o.written[k] = 0 "a store reached memory twice";
    for j: store_t do
      if j < k then assert o.written[j] = 1 "a store reached memory ahead of an older one"; endif;
    endfor;
    s.written[k] := 1;
    for l: lane_t do
      if has_lane(store_lanes(k), l) then s.mem[l] := k + 1; endif;
    endfor;
    s.entries[p].state := E_SENT;
    s.entries[p].fresh := true;
    s.send := next_ptr(p);
    s.aw_valid := false;
  elsif !o.aw_valid & o.rec != S_FATAL & live(o, o.send)
        & o.entries[o.send].state = E_COMMITTED then
    s.aw_valid := true;
  endif;

  -- B
  if b & live(o, o.head) then
    if o.entries[o.head].state = E_SENT & !o.entries[o.head].fresh then
      free_entry(s.entries[o.head]);
      s.head := next_ptr(o.head);
      s.used := s.used - 1;
    endif;
  endif;

  -- STORE AND LOAD ACCEPTANCE
  if d_take & d_insn < NSTORE then
    p := o.tail;
    s.entries[p].state := E_PENDING;
    s.entries[p].insn := d_insn;
    s.entries[p].bad := d_bad;
    s.entries[p].fresh := false;
    s.tail := next_ptr(p);
    s.used := s.used + 1;
  elsif d_take then
    s.reads[d_insn - LOAD].ar := A_WAIT;
    s.reads[d_insn - LOAD].rsp := P_NONE;
  endif;

  -- CORE STATE
  if d_take then
    s.issue := o.issue + 1;
    s.hold := false;
    undefine s.hold_bad;
  elsif d_valid then
    s.hold := true;
    s.hold_bad := d_bad;
  endif;
  if r_valid then s.retire := o.retire + 1; endif;

  -- RECOVERY
  if src then
    assert stops < faults "a rollback without a fault";
    stops := stops + 1;
  endif;
  if fatal then
    s.rec := S_FATAL;
    s.count := 0;
  elsif src then
    -- stop: pending and confirmed entries go, the core restarts, the epoch changes
    s.rec := S_RESTART;
    s.count := 0;
    s.epoch := !o.epoch;
    s.retry := o.retry + 1;
    s.io_confirmed := false;
    p := o.commit;
    while p != s.tail do
      assert s.entries[p].state = E_PENDING | s.entries[p].state = E_CONFIRMED
        "a committed entry younger than a discarded one";
      free_entry(s.entries[p]);
      s.used := s.used - 1;
      p := next_ptr(p);
    endwhile;
    s.tail := o.commit;
    s.confirm := o.commit;
    -- an AR already offered stays until ARREADY and is then dropped
    for i: read_t do
      if offer[i] & !ar then s.ar_dropped := i + 1; endif;
      clear_read(s.reads[i]);
    endfor;
    for n: 0..NBEAT - 1 do
      if n < s.nbeats then s.beats[n].drop := true; endif;
    endfor;
    s.issue := o.golden;
    s.retire := o.golden;
    s.hold := false;
    undefine s.hold_bad;
    for i: read_t do s.got[i] := false; endfor;
    undefine s.load_taint;
  elsif o.rec = S_RESTART then
    if o.count < NRESTORE + 1 then
      s.count := o.count + 1;
    elsif o.nbeats = 0 & o.ar_dropped = 0 then
      -- resume in this cycle, run from the next
      s.rec := S_RUN;
      s.count := 0;
      s.issue := o.golden;
      s.retire := o.golden;
    endif;
  endif;
end;

-- START
ruleset lanes: lanes_t; limit: 0..1 do
startstate "reset"
begin
  load_lanes := lanes;
  retry_limit := limit;
  faults := 0;
  stops := 0;
  undefine s;
  s.issue := 0;
  s.retire := 0;
  s.hold := false;
  for i: read_t do s.got[i] := false; endfor;
  for i: 0..NSTAGE - 1 do clear_stage(s.pipe[i]); endfor;
  s.rec := S_RUN;
  s.count := 0;
  s.epoch := false;
  s.retry := 0;
  s.golden := 0;
  s.io_confirmed := false;
  s.io_open := false;
  for p: ptr_t do free_entry(s.entries[p]); endfor;
  s.head := 0;
  s.send := 0;
  s.commit := 0;
  s.confirm := 0;
  s.tail := 0;
  s.used := 0;
  s.aw_valid := false;
  for i: read_t do clear_read(s.reads[i]); endfor;
  s.ar_dropped := 0;
  s.nbeats := 0;
  s.ar_held := false;
  for l: lane_t do s.mem[l] := 0; endfor;
  for k: store_t do s.written[k] := 0; endfor;
  s.io_reads := 0;
end;
endruleset;

-- CHOICES OF THE CORE AND THE MEMORY
function can_present(dq: boolean): boolean;
begin
  return !dq | (s.rec = S_RUN & !s.hold & s.issue < NINSN & (s.issue != IO | s.retire = IO));
end;

function can_retire(rt: boolean; dq: boolean): boolean;
begin
  if !rt then return true; endif;
  if s.rec != S_RUN | s.retire >= NINSN then return false; endif;
  if s.retire < NSTORE then
    return s.issue > s.retire
      | (s.used < NENTRY & s.issue = s.retire & (s.hold | dq));
  endif;
  return s.got[s.retire - LOAD];
end;

function ar_offered(): boolean;
begin
  return s.ar_dropped != 0 | s.reads[0].ar = A_OFFER | s.reads[0].ar = A_WAIT
    | s.reads[0].rsp = P_REREAD | s.reads[1].ar = A_OFFER | s.reads[1].ar = A_WAIT;
end;

ruleset dq: boolean; rt: boolean; fault: 0..3; ar: boolean; w: boolean; r: boolean;
        b: boolean do
rule "cycle"
  can_present(dq) & can_retire(rt, dq)
  & (fault = 0 | faults < NFAULT)
  & (fault != 1 | dq)
  & (fault != 2 | rt)
  & (fault != 3 | s.rec != S_FATAL)
  & (!ar | ar_offered())
  & (!w | s.aw_valid)
  & (!r | (s.nbeats > 0 & !s.beats[0].young))
  & (!b | (s.used > 0 & s.entries[s.head].state = E_SENT & !s.entries[s.head].fresh))
==>
begin
  if fault != 0 then faults := faults + 1; endif;
  cycle(dq, rt, fault, ar, w, r, b);
end;
endruleset;

-- END
function finished(): boolean;
begin
  return s.rec = S_RUN & s.golden = NINSN & s.used = 0 & s.nbeats = 0 & !s.aw_valid;
end;

function stopped(): boolean;
begin
  return s.rec = S_FATAL & s.nbeats = 0 & !s.aw_valid & s.ar_dropped = 0
    & s.reads[0].ar != A_OFFER & s.reads[1].ar != A_OFFER
    & (s.used = 0 | s.entries[s.head].state != E_SENT);
end;

rule "finished"
  finished()
==>
begin
  for k: store_t do assert s.written[k] = 1 "a golden store never reached memory"; endfor;
  for l: lane_t do assert s.mem[l] = expected(l) "memory does not hold the program's stores"; endfor;
  assert s.io_reads = 1 "the I/O read was not performed";
end;

-- TABLES
-- sent, committed, confirmed and pending entries lie in that order from the head
function in_order(o: state_t): boolean;
begin
  if !(age(o, o.send) <= age(o, o.commit) & age(o, o.commit) <= age(o, o.confirm)
       & age(o, o.confirm) <= o.used & age(o, o.tail) = o.used) then
    return false;
  endif;
  for p: ptr_t do
    if !live(o, p) then
      if o.entries[p].state != E_FREE then return false; endif;
    elsif age(o, p) < age(o, o.send) then
      if o.entries[p].state != E_SENT then return false; endif;
    elsif age(o, p) < age(o, o.commit) then
      if o.entries[p].state != E_COMMITTED then return false; endif;
    elsif age(o, p) < age(o, o.confirm) then
      if o.entries[p].state != E_CONFIRMED then return false; endif;
    elsif o.entries[p].state != E_PENDING then
      return false;
    endif;
  endfor;
  return true;
end;

-- the program never fills the buffer, so a pointer equal to the tail is never ambiguous
invariant "buffer never full"
  s.used < NENTRY;

invariant "entry states agree with the pointers"
  in_order(s);

invariant "no I/O read repeated"
  s.io_reads <= 1;

liveness "the program finishes or the fatal error stops it"
  finished() | stopped();
