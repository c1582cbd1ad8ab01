-- Egress readers and link messages of the MAC merge sublayer between two ports.

const
  NC: 3;           -- traffic classes
  EXPRESS_CLASS: 2;  -- TC_PREEMPT holds every class below it
  NF: 4;           -- frames, numbered in queued order within each class
  NE: 1;           -- express class frames
  DEPTH: 2;        -- frames in the longest class queue
  READER_EX: 0;
  READER_PRE: 1;
  MAXCHUNK: 3;     -- legal fragment points + 1 of the longest frame
  CH: 3;           -- mPackets in flight on the link
  RCH: 1;          -- responds in flight back to the transmitter
  LIMIT: 2;        -- verify limit

type
  frame_t: 0..NF-1;
  class_t: 0..NC-1;
  reader_t: 0..1;
  chunk_t: 0..MAXCHUNK;
  count_t: 0..3;   -- frame and fragment counts, modulo 4
  kind_t: enum { M_EXP, M_START, M_CONT, M_VERIFY, M_FAULT };
  msg_t: record
    kind: kind_t;
    fc: count_t;
    frag: count_t;
    final: boolean;  -- ends with the FCS, else with an mCRC
    bad: boolean;    -- CRC corrupted on the link
    id: frame_t;     -- ghost: frame the bytes belong to
    first: chunk_t;  -- ghost: first chunk carried
    last: chunk_t;   -- ghost: chunk after the last one carried
  end;
  fate_t: enum { F_NONE, F_DELIVERED, F_DROPPED, F_LOST };
  vstate_t: enum { V_DISABLED, V_INITIAL, V_SEND, V_WAIT, V_SUCCEEDED, V_FAILED };

var
  -- link
  chan: array [0..CH-1] of msg_t;
  chan_n: 0..CH;
  resp_n: 0..RCH;
  -- transmitter configuration and verify
  enable: boolean;
  verify_off: boolean;
  vstate: vstate_t;
  vcount: 0..LIMIT;
  active: boolean;       -- o_mm_active, latched at preemptable frame boundaries
  hold: boolean;
  -- class queues and readers
  queued: array [class_t] of 0..DEPTH;
  head: array [class_t] of 0..DEPTH;
  held: array [reader_t] of array [0..1] of frame_t;  -- committed, oldest first
  held_count: array [reader_t] of 0..2;
  offered: boolean;  -- oldest frame of the express reader offered to the MAC
  -- preemptable frame in progress
  pre_busy: boolean;
  pre_open: boolean;     -- a fragment is on the wire, else preempted
  pre_id: frame_t;
  pre_pos: chunk_t;
  pre_first: chunk_t;
  pre_fc: count_t;
  pre_frag: count_t;
  tx_fc: count_t;
  -- receiver reassembly
  r_busy: boolean;
  r_fc: count_t;
  r_frag: count_t;
  r_id: frame_t;         -- ghost
  r_next: chunk_t;       -- ghost
  respond_due: boolean;  -- receiver saw a verify, its transmitter owes a respond
  -- ghost accounting
  fate: array [frame_t] of fate_t;
  last_delivered: array [class_t] of -1..NF-1;
  waits_for: array [frame_t] of -1..NF-1;  -- held frame of the preemptable reader not to pass
  -- environment budgets
  loss_left: 0..1;
  fault_left: 0..1;
  toggle_left: 0..1;
  restart_left: 0..1;
  hold_left: 0..1;

-- FRAMES
-- Class 0 holds frame 0, class 1 frames 1 and 2, the express class frame 3.
function class_of(f: frame_t): class_t;
begin
  if f = 0 then return 0; elsif f <= 2 then return 1; endif;
  return EXPRESS_CLASS;
end;

function first_of(c: class_t): frame_t;
begin
  if c = 0 then return 0; elsif c = 1 then return 1; endif;
  return 3;
end;

function class_size(c: class_t): 0..DEPTH;
begin
  if c = 1 then return 2; endif;
  return 1;
end;

-- Chunks between legal points. A one-chunk frame is too short to preempt.
function frame_len(f: frame_t): chunk_t;
begin
  if f = 0 then return 2; elsif f = 1 then return 3; endif;
  return 1;
end;

function wrap(c: count_t): count_t;
begin
  if c = 3 then return 0; else return c + 1; endif;
end;

-- CHANNEL
procedure send(kind: kind_t; fc: count_t; frag: count_t; final: boolean; id: frame_t;
               first: chunk_t; last: chunk_t);
begin
  assert chan_n < CH "link overflow";
  chan[chan_n].kind := kind;
  chan[chan_n].fc := fc;
  chan[chan_n].frag := frag;
  chan[chan_n].final := final;
  chan[chan_n].bad := false;
  chan[chan_n].id := id;
  chan[chan_n].first := first;
  chan[chan_n].last := last;
  chan_n := chan_n + 1;
end;

procedure pop();
begin
  for i: 0..CH-2 do
    if i + 1 < chan_n then chan[i] := chan[i + 1]; endif;
  endfor;
  chan_n := chan_n - 1;
  undefine chan[chan_n];
end;

-- PREEMPTION STATE
-- Recomputed only while no preemptable frame is in progress.
procedure update_active();
begin
  if !pre_busy then
    active := enable & (verify_off | vstate = V_SUCCEEDED);
  endif;
end;

procedure clear_pre();
begin
  pre_busy := false;
  pre_open := false;
  undefine pre_id;
  undefine pre_pos;
  undefine pre_first;
  undefine pre_fc;
  undefine pre_frag;
end;

procedure clear_rx();
begin
  r_busy := false;
  undefine r_fc;
  undefine r_frag;
  undefine r_id;
  undefine r_next;
end;

-- READERS
function other(r: reader_t): reader_t;
begin
  return 1 - r;
end;

function owner(c: class_t): reader_t;
begin
  if active & c != EXPRESS_CLASS then return READER_PRE; endif;
  return READER_EX;
end;

function holds_class(r: reader_t; c: class_t): boolean;
begin
  for i: 0..1 do
    if i < held_count[r] then
      if class_of(held[r][i]) = c then return true; endif;
    endif;
  endfor;
  return false;
end;

function top_held_class(r: reader_t): -1..NC-1;
var top: -1..NC-1;
begin
  top := -1;
  for i: 0..1 do
    if i < held_count[r] then
      if class_of(held[r][i]) > top then top := class_of(held[r][i]); endif;
    endif;
  endfor;
  return top;
end;

function eligible(r: reader_t; c: class_t): boolean;
begin
  if head[c] >= queued[c] | owner(c) != r then return false; endif;

  -- reader change
  if holds_class(other(r), c) then return false; endif;
  if r = READER_EX & !active & c <= top_held_class(READER_PRE) then return false; endif;
  return true;
end;

function top_eligible(r: reader_t): -1..NC-1;
var top: -1..NC-1;
begin
  top := -1;
  for c: class_t do
    if eligible(r, c) then top := c; endif;
  endfor;
  return top;
end;

-- Still waiting in the preemptable reader, not yet started by the MAC.
function not_started(f: frame_t): boolean;
begin
  for i: 0..1 do
    if i < held_count[READER_PRE] then
      if held[READER_PRE][i] = f & !(pre_busy & pre_id = f) then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure take(r: reader_t);
begin
  assert held_count[r] > 0 "take from an empty reader";
  if held_count[r] = 2 then held[r][0] := held[r][1]; endif;
  held_count[r] := held_count[r] - 1;
  undefine held[r][held_count[r]];
  if r = READER_EX then offered := false; endif;
end;

-- DELIVERY
procedure deliver(f: frame_t);
begin
  assert fate[f] != F_DELIVERED "duplicate delivered";
  assert fate[f] = F_NONE "dropped frame delivered";
  assert f > last_delivered[class_of(f)] "class delivered out of queued order";
  last_delivered[class_of(f)] := f;
  fate[f] := F_DELIVERED;
end;

procedure drop(f: frame_t);
begin
  if fate[f] = F_NONE then fate[f] := F_DROPPED; endif;
end;

procedure drop_reassembly();
begin
  if r_busy then drop(r_id); endif;
  clear_rx();
end;

procedure initialize(verify: boolean);
begin
  chan_n := 0;
  undefine chan;
  resp_n := 0;
  enable := true;
  verify_off := !verify;
  if verify then vstate := V_INITIAL; else vstate := V_DISABLED; endif;
  vcount := 0;
  active := false;
  hold := false;
  for c: class_t do
    head[c] := 0;
    if c = EXPRESS_CLASS then queued[c] := 0; else queued[c] := class_size(c); endif;
  endfor;
  for r: reader_t do
    undefine held[r];
    held_count[r] := 0;
  endfor;
  offered := false;
  clear_pre();
  tx_fc := 0;
  clear_rx();
  respond_due := false;
  for f: frame_t do
    fate[f] := F_NONE;
    waits_for[f] := -1;
  endfor;
  for c: class_t do last_delivered[c] := -1; endfor;
  loss_left := 1;
  fault_left := 1;
  toggle_left := 1;
  if verify then restart_left := 1; else restart_left := 0; endif;
  hold_left := 1;
  update_active();
end;

startstate "reset"
  initialize(true);
endstartstate;

startstate "verification disabled"
  initialize(false);
endstartstate;

-- ENVIRONMENT
rule "express frame queued"
  queued[EXPRESS_CLASS] < NE
==>
  queued[EXPRESS_CLASS] := queued[EXPRESS_CLASS] + 1;
endrule;

rule "hold raised"
  hold_left > 0 & !hold
==>
  hold := true;
  hold_left := hold_left - 1;
endrule;

rule "hold dropped"
  hold
==>
  hold := false;
endrule;

rule "software toggles preemption enable"
  toggle_left > 0
==>
  toggle_left := toggle_left - 1;
  enable := !enable;
  if !enable then
    vstate := V_DISABLED;
  elsif verify_off then
    vstate := V_DISABLED;
  else
    vstate := V_INITIAL;
    vcount := 0;
  endif;
  update_active();
endrule;

rule "software restarts verification"
  restart_left > 0 & enable & !verify_off
==>
  restart_left := restart_left - 1;
  vstate := V_INITIAL;
  vcount := 0;
  update_active();
endrule;

-- A lost mPacket is one whose start the receiver never saw.
ruleset i: 0..CH-1 do
  rule "link loses an mPacket"
    loss_left > 0 & i < chan_n & chan[i].kind != M_FAULT
  ==>
    loss_left := loss_left - 1;
    if chan[i].kind = M_EXP | (chan[i].kind = M_START & chan[i].final) then
      if fate[chan[i].id] = F_NONE then fate[chan[i].id] := F_LOST; endif;
    endif;
    for j: 0..CH-2 do
      if j >= i & j + 1 < chan_n then chan[j] := chan[j + 1]; endif;
    endfor;
    chan_n := chan_n - 1;
    undefine chan[chan_n];
  endrule;

  rule "link corrupts an mPacket"
    loss_left > 0 & i < chan_n & chan[i].kind != M_FAULT
  ==>
    loss_left := loss_left - 1;
    chan[i].bad := true;
  endrule;
endruleset;

rule "link loses a respond"
  loss_left > 0 & resp_n > 0
==>
  loss_left := loss_left - 1;
  resp_n := resp_n - 1;
endrule;

-- Both receivers see fault sequences. The transmitter drops its frame in progress at once;
-- the receiver drops its reassembly when the fault reaches it, behind what is on the wire.
rule "link fault mid-frame"
  fault_left > 0
==>
  fault_left := fault_left - 1;
  if pre_busy then
    drop(pre_id);
    take(READER_PRE);
  endif;
  clear_pre();
  tx_fc := 0;
  for i: 0..CH-1 do
    if i < chan_n then
      if chan[i].kind != M_VERIFY then drop(chan[i].id); endif;
    endif;
  endfor;
  chan_n := 0;
  undefine chan;
  resp_n := 0;
  respond_due := false;
  send(M_FAULT, 0, 0, false, 0, 0, 0);
  if enable & !verify_off then
    vstate := V_INITIAL;
    vcount := 0;
  endif;
  update_active();
endrule;

-- VERIFY PROCEDURE
rule "verification starts"
  vstate = V_INITIAL & enable & !verify_off
==>
  vstate := V_SEND;
  vcount := 0;
endrule;

rule "verify timer expires"
  vstate = V_WAIT
==>
  if vcount < LIMIT then
    vstate := V_SEND;
  else
    vstate := V_FAILED;
    update_active();
  endif;
endrule;

rule "respond reaches the transmitter"
  resp_n > 0
==>
  resp_n := resp_n - 1;
  -- a respond outside verification is ignored
  if vstate = V_WAIT then
    vstate := V_SUCCEEDED;
    update_active();
  endif;
endrule;

rule "partner sends respond"
  respond_due & resp_n < RCH
==>
  respond_due := false;
  resp_n := resp_n + 1;
endrule;

-- READER STEPS
-- A reader loads and commits in one step while it holds fewer than two frames. The express
-- reader offers its oldest frame at any later moment, so a frame of the preemptable reader
-- can be ready first.
ruleset r: reader_t do
  rule "reader commits"
    held_count[r] < 2 & top_eligible(r) >= 0
  ==>
  var c: class_t;
      f: frame_t;
  begin
    c := top_eligible(r);
    f := first_of(c) + head[c];
    if r = READER_EX & !active then
      for i: 0..1 do
        if i < held_count[READER_PRE] then
          if class_of(held[READER_PRE][i]) >= c then waits_for[f] := held[READER_PRE][i]; endif;
        endif;
      endfor;
    endif;

    held[r][held_count[r]] := f;
    held_count[r] := held_count[r] + 1;
    head[c] := head[c] + 1;
  endrule;
endruleset;

rule "express reader offers"
  held_count[READER_EX] > 0 & !offered
==>
  offered := true;
endrule;

-- TRANSMITTER
-- Priority at an mPacket boundary: verify, express, resumed fragment, new preemptable frame.
rule "send verify"
  vstate = V_SEND & chan_n < CH & !pre_open
==>
  send(M_VERIFY, 0, 0, true, 0, 0, 0);
  vcount := vcount + 1;
  vstate := V_WAIT;
endrule;

rule "send express frame"
  offered & chan_n < CH & !pre_open & vstate != V_SEND
==>
  alias f: held[READER_EX][0] do
  if waits_for[f] >= 0 then
    assert !not_started(waits_for[f]) "held frame overtaken after the preemption state fell";
    waits_for[f] := -1;
  endif;
  send(M_EXP, 0, 0, true, f, 0, frame_len(f));
  endalias;
  take(READER_EX);
endrule;

rule "resume preempted frame"
  pre_busy & !pre_open & !hold & !offered & vstate != V_SEND
==>
  pre_open := true;
  pre_first := pre_pos;
endrule;

rule "start preemptable frame"
  !pre_busy & held_count[READER_PRE] > 0 & !offered & vstate != V_SEND & chan_n < CH
  & (!active | !hold)
==>
  if active then
    pre_busy := true;
    pre_open := true;
    pre_id := held[READER_PRE][0];
    pre_pos := 0;
    pre_first := 0;
    pre_fc := tx_fc;
    pre_frag := 0;
    tx_fc := wrap(tx_fc);
  else
    -- sent by the express MAC, never preempted
    send(M_EXP, 0, 0, true, held[READER_PRE][0], 0, frame_len(held[READER_PRE][0]));
    take(READER_PRE);
  endif;
endrule;

-- One chunk goes on the wire. At a legal point with an express frame waiting or a hold,
-- the fragment must end instead, so this rule is disabled there.
rule "send chunk"
  pre_open & pre_pos < frame_len(pre_id)
  & !(pre_pos > pre_first & (offered | hold))
==>
  pre_pos := pre_pos + 1;
endrule;

rule "end final fragment"
  pre_open & pre_pos = frame_len(pre_id) & chan_n < CH
==>
  if pre_first = 0 then
    send(M_START, pre_fc, 0, true, pre_id, 0, pre_pos);
  else
    send(M_CONT, pre_fc, pre_frag, true, pre_id, pre_first, pre_pos);
  endif;
  take(READER_PRE);
  clear_pre();
  update_active();
endrule;

rule "end fragment at legal point"
  pre_open & pre_pos > pre_first & pre_pos < frame_len(pre_id)
  & (offered | hold) & chan_n < CH
==>
  if pre_first = 0 then
    send(M_START, pre_fc, 0, false, pre_id, 0, pre_pos);
  else
    send(M_CONT, pre_fc, pre_frag, false, pre_id, pre_first, pre_pos);
    pre_frag := wrap(pre_frag);
  endif;
  pre_open := false;
endrule;

-- RECEIVER
rule "receive mPacket"
  chan_n > 0
==>
  alias m: chan[0] do
  switch m.kind
  case M_FAULT:
    drop_reassembly();

  case M_VERIFY:
    if !m.bad then respond_due := true; endif;

  case M_EXP:
    if m.bad then
      drop(m.id);
    else
      deliver(m.id);
    endif;

  case M_START:
    if r_busy then drop_reassembly(); endif;
    if m.bad then
      drop(m.id);
    elsif m.final then
      deliver(m.id);
    else
      r_busy := true;
      r_fc := m.fc;
      r_frag := 0;
      r_id := m.id;
      r_next := m.last;
    endif;

  case M_CONT:
    if !r_busy then
      drop(m.id);
    elsif m.fc != r_fc | m.frag != r_frag then
      drop_reassembly();
      drop(m.id);
    elsif m.bad then
      drop_reassembly();
      drop(m.id);
    else
      assert m.id = r_id "frame merged from two";
      assert m.first = r_next "fragment missing or repeated";
      if m.final then
        deliver(r_id);
        clear_rx();
      else
        r_frag := wrap(r_frag);
        r_next := m.last;
      endif;
    endif;

  else
    error "unexpected mPacket";
  endswitch;
  endalias;
  pop();
endrule;

-- END OF RUN
-- Every frame is delivered, dropped and counted, lost whole on the link, or still in
-- reassembly waiting for the next start or a fault. Nothing else may be enabled here.
rule "quiescent"
  queued[EXPRESS_CLASS] = NE & head[0] = class_size(0) & head[1] = class_size(1)
  & head[EXPRESS_CLASS] = NE & held_count[READER_EX] = 0 & held_count[READER_PRE] = 0
  & !pre_busy & chan_n = 0 & resp_n = 0
  & !respond_due & !hold & vstate != V_SEND & vstate != V_WAIT & vstate != V_INITIAL
==>
  for f: frame_t do
    assert fate[f] != F_NONE | (r_busy & r_id = f) "frame lost without a counted drop";
  endfor;
endrule;

invariant "reassembly only of preemptable class frames"
  r_busy -> class_of(r_id) != EXPRESS_CLASS;

invariant "frame in progress is the oldest frame of the preemptable reader"
  pre_busy -> class_of(pre_id) != EXPRESS_CLASS & held_count[READER_PRE] > 0
  & held[READER_PRE][0] = pre_id;
