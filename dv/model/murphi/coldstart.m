-- Cold start and integration of two SMs and one CM, fault-free, both integrity modes.

const
  NSM: 2;
  NROUND: 2;       -- distinct cold-start rounds alive at once
  NETMAX: 5;       -- messages in flight
  THRESHOLD: 1;    -- INT_THRESHOLD

type
  sm_t: 1..NSM;
  node_t: 0..NSM;  -- 0 is the CM
  round_t: 0..NROUND;  -- 0 means none
  count_t: 0..NSM;
  kind_t: enum { NONE, CS, RCS, CA, CCA, IN, CIN };
  slot_t: 0..NETMAX-1;
  msg_t: record
    kind: kind_t;
    dst: node_t;
    src: node_t;     -- the SM whose bit the PCF carries
    round: round_t;  -- cold-start round, or the sender's epoch for IN and CIN
    count: count_t;
  end;
  sm_state_t: enum { SM_OFF, SM_INTEGRATE, SM_COLD_START, SM_CA_WAIT, SM_SYNC };
  cm_state_t: enum { CM_INTEGRATE, CM_COLD_START, CM_SYNC };
  proc_t: record
    kind: kind_t;    -- CA or IN
    round: round_t;  -- 0 when free
    bits: array [sm_t] of boolean;
  end;

var
  high_integrity: boolean;
  sm_state: array [sm_t] of sm_state_t;
  sm_from: array [sm_t] of sm_state_t;
  sm_epoch: array [sm_t] of round_t;
  sm_wait: array [sm_t] of round_t;
  cm_state: cm_state_t;
  cm_epoch: round_t;
  proc: array [0..1] of proc_t;
  net: array [slot_t] of msg_t;  -- kept sorted, so it acts as a multiset

-- NETWORK
function kind_index(k: kind_t): 0..6;
begin
  switch k
  case NONE: return 0;
  case CS: return 1;
  case RCS: return 2;
  case CA: return 3;
  case CCA: return 4;
  case IN: return 5;
  else return 6;
  endswitch;
end;

function msg_key(m: msg_t): 0..100000;
begin
  if m.kind = NONE then return 100000; endif;
  return (((kind_index(m.kind) * (NSM + 1) + m.dst) * (NSM + 1) + m.src) * (NROUND + 1) + m.round) * (NSM + 1) + m.count;
end;

procedure net_sort();
var t: msg_t;
begin
  for a: slot_t do
    for b: slot_t do
      if b < NETMAX - 1 then
        if msg_key(net[b]) > msg_key(net[b + 1]) then
          t := net[b]; net[b] := net[b + 1]; net[b + 1] := t;
        endif;
      endif;
    endfor;
  endfor;
end;

function net_used(): 0..NETMAX;
var c: 0..NETMAX;
begin
  c := 0;
  for i: slot_t do
    if net[i].kind != NONE then c := c + 1; endif;
  endfor;
  return c;
end;

function net_room(n: 0..NETMAX): boolean;
begin
  return net_used() + n <= NETMAX;
end;

function net_count(k: kind_t; s: node_t): 0..NETMAX;
var c: 0..NETMAX;
begin
  c := 0;
  for i: slot_t do
    if net[i].kind = k & net[i].src = s then c := c + 1; endif;
  endfor;
  return c;
end;

procedure clear_slot(i: slot_t);
begin
  net[i].kind := NONE;
  undefine net[i].dst;
  undefine net[i].src;
  undefine net[i].round;
  undefine net[i].count;
end;

procedure send(k: kind_t; d: node_t; s: node_t; r: round_t; c: count_t);
var placed: boolean;
begin
  placed := false;
  for i: slot_t do
    if !placed & net[i].kind = NONE then
      net[i].kind := k; net[i].dst := d; net[i].src := s; net[i].round := r; net[i].count := c;
      placed := true;
    endif;
  endfor;
  assert placed "network full";
  net_sort();
end;

function round_in_use(r: round_t): boolean;
begin
  if cm_epoch = r then return true; endif;
  for s: sm_t do
    if sm_epoch[s] = r | sm_wait[s] = r then return true; endif;
  endfor;
  for p: 0..1 do
    if proc[p].round = r then return true; endif;
  endfor;
  for i: slot_t do
    if net[i].kind != NONE then
      if net[i].round = r then return true; endif;
    endif;
  endfor;
  return false;
end;

function bit_count(p: 0..1): count_t;
var c: count_t;
begin
  c := 0;
  for s: sm_t do
    if proc[p].bits[s] then c := c + 1; endif;
  endfor;
  return c;
end;

procedure clear_proc(p: 0..1);
begin
  proc[p].round := 0;
  proc[p].kind := CA;
  for s: sm_t do proc[p].bits[s] := false; endfor;
end;

-- A CS always opens a round that nothing else refers to.
procedure send_cs(s: sm_t);
var found: boolean;
begin
  found := false;
  for r: 1..NROUND do
    if !found & !round_in_use(r) then
      send(CS, 0, s, r, 0);
      found := true;
    endif;
  endfor;
end;

function free_round_exists(): boolean;
begin
  for r: 1..NROUND do
    if !round_in_use(r) then return true; endif;
  endfor;
  return false;
end;

procedure compress(k: kind_t; s: sm_t; r: round_t);
var placed: boolean;
begin
  placed := false;
  for p: 0..1 do
    if !placed & proc[p].round = r & proc[p].kind = k then
      proc[p].bits[s] := true;
      placed := true;
    endif;
  endfor;
  for p: 0..1 do
    if !placed & proc[p].round = 0 then
      proc[p].round := r;
      proc[p].kind := k;
      proc[p].bits[s] := true;
      placed := true;
    endif;
  endfor;
  -- both processes busy: the point is dropped (NO_PROCESS)
end;

-- START
ruleset hi: boolean do
  startstate "power-up"
    high_integrity := hi;
    for s: sm_t do
      sm_state[s] := SM_OFF;
      sm_from[s] := SM_OFF;
      sm_epoch[s] := 0;
      sm_wait[s] := 0;
    endfor;
    cm_state := CM_INTEGRATE;
    cm_epoch := 0;
    for p: 0..1 do clear_proc(p); endfor;
    for i: slot_t do clear_slot(i); endfor;
  endstartstate;
endruleset;

-- SM RULES
ruleset s: sm_t do

  rule "SM powers up"
    sm_state[s] = SM_OFF
  ==>
    sm_state[s] := SM_INTEGRATE;
  endrule;

  rule "SM listen timeout"
    sm_state[s] = SM_INTEGRATE & net_room(NSM + 1) & free_round_exists()
  ==>
    sm_state[s] := SM_COLD_START;
    send_cs(s);
  endrule;

  rule "SM cold-start period"
    sm_state[s] = SM_COLD_START & net_room(NSM + 1) & free_round_exists()
    & net_count(CS, s) = 0
  ==>
    send_cs(s);
  endrule;

  rule "SM CA timeout"
    sm_state[s] = SM_CA_WAIT
  ==>
    sm_state[s] := sm_from[s];
    sm_wait[s] := 0;
  endrule;

  rule "SM dispatches IN"
    sm_state[s] = SM_SYNC & net_room(NSM + 1)
    & net_count(IN, s) = 0
  ==>
    send(IN, 0, s, sm_epoch[s], 0);
  endrule;

  -- Sync loss after LOSS_CYCLES without enough members, abstracted: it can
  -- happen only while no compressed IN can reach the SM.
  rule "SM sync loss"
    sm_state[s] = SM_SYNC & cm_state != CM_SYNC & net_count(CIN, 0) = 0
  ==>
    sm_state[s] := SM_INTEGRATE;
    sm_epoch[s] := 0;
  endrule;

endruleset;

-- CM RULES
-- Sync loss takes LOSS_CYCLES cycles, longer than CA_TIMEOUT, so it comes
-- only after every SM waiting on the CM's round has aligned or timed out.
rule "CM sync loss"
  cm_state = CM_SYNC
  & (forall s: sm_t do sm_state[s] != SM_SYNC | sm_epoch[s] != cm_epoch end)
  & (forall s: sm_t do !(sm_state[s] = SM_CA_WAIT & sm_wait[s] = cm_epoch) end)
  & (forall i: slot_t do net[i].kind != IN & net[i].kind != CCA end)
  & (forall p: 0..1 do proc[p].round = 0 end)
==>
  cm_state := CM_INTEGRATE;
  cm_epoch := 0;
endrule;

ruleset p: 0..1 do
  rule "CM closes a process"
    proc[p].round != 0 & net_room(NSM)
  ==>
    if bit_count(p) >= THRESHOLD then
      if proc[p].kind = CA then
        -- Only a CM in COLD_START dispatches a compressed CA; one that has
        -- aligned already discards the others, which name other rounds.
        if cm_state = CM_COLD_START then
          cm_state := CM_SYNC;
          cm_epoch := proc[p].round;
          for d: sm_t do send(CCA, d, 0, proc[p].round, bit_count(p)); endfor;
        endif;
      else
        if cm_state != CM_SYNC then
          cm_state := CM_SYNC;
          cm_epoch := proc[p].round;
        endif;
        for d: sm_t do send(CIN, d, 0, proc[p].round, bit_count(p)); endfor;
      endif;
    endif;
    clear_proc(p);
  endrule;
endruleset;

-- DELIVERY
ruleset i: slot_t do
  rule "deliver"
    net[i].kind != NONE & (net[i].kind != CS | net_room(NSM - 1))
  ==>
    var m: msg_t;
  begin
    m := net[i];
    clear_slot(i);
    net_sort();
    if m.dst = 0 then
      -- the CM
      switch m.kind
      case CS:
        switch cm_state
        case CM_INTEGRATE, CM_COLD_START:
          for d: sm_t do send(RCS, d, m.src, m.round, 1); endfor;
          cm_state := CM_COLD_START;
        case CM_SYNC:
          -- a synchronized CM ignores CS
        endswitch;
      case CA:
        switch cm_state
        case CM_COLD_START:
          compress(CA, m.src, m.round);
        case CM_INTEGRATE, CM_SYNC:
          -- CAs are compressed only in COLD_START
        endswitch;
      case IN:
        switch cm_state
        case CM_INTEGRATE, CM_COLD_START:
          compress(IN, m.src, m.round);
        case CM_SYNC:
          assert m.round = cm_epoch "fault-free CM sees an IN of another epoch";
          compress(IN, m.src, m.round);
        endswitch;
      else
        error "CM received a message it never expects";
      endswitch;
    else
      -- an SM
      switch m.kind
      case RCS:
        switch sm_state[m.dst]
        case SM_OFF:
          -- lost while powered off
        case SM_INTEGRATE, SM_COLD_START:
          if !(high_integrity & m.src = m.dst) then
            sm_from[m.dst] := sm_state[m.dst];
            sm_state[m.dst] := SM_CA_WAIT;
            sm_wait[m.dst] := m.round;
            send(CA, 0, m.dst, m.round, 0);
          endif;
        case SM_CA_WAIT, SM_SYNC:
          -- already answered, or synchronized
        endswitch;
      case CCA:
        switch sm_state[m.dst]
        case SM_CA_WAIT:
          if m.round = sm_wait[m.dst] & m.count >= THRESHOLD then
            sm_state[m.dst] := SM_SYNC;
            sm_epoch[m.dst] := m.round;
            sm_wait[m.dst] := 0;
          endif;
        case SM_OFF, SM_INTEGRATE, SM_COLD_START, SM_SYNC:
          -- only CA_WAIT aligns
        endswitch;
      case CIN:
        switch sm_state[m.dst]
        case SM_INTEGRATE, SM_COLD_START:
          if m.count >= THRESHOLD then
            sm_state[m.dst] := SM_SYNC;
            sm_epoch[m.dst] := m.round;
          endif;
        case SM_SYNC:
          assert m.round = sm_epoch[m.dst] "fault-free SM sees a compressed IN of another epoch";
        case SM_OFF, SM_CA_WAIT:
          -- lost, or waiting for the compressed CA
        endswitch;
      else
        error "SM received a message it never expects";
      endswitch;
    endif;
  endrule;
endruleset;

-- PROPERTIES
invariant "synchronized nodes agree on cycle 0"
  forall s: sm_t do
    (sm_state[s] = SM_SYNC & cm_state = CM_SYNC) -> sm_epoch[s] = cm_epoch
  end
  & forall a: sm_t do forall b: sm_t do
    (sm_state[a] = SM_SYNC & sm_state[b] = SM_SYNC) -> sm_epoch[a] = sm_epoch[b]
  end end;

liveness "every node can still reach SYNC"
  cm_state = CM_SYNC & forall s: sm_t do sm_state[s] = SM_SYNC end;
