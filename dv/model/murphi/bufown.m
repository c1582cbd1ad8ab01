-- Cell ownership in the buffer manager, cycle by cycle: allocation, commit with a
-- reference count, multicast release by two egress ports, mid-frame drop.

const
  NCELL: 3;
  NWALK: 2;        -- chains waiting for the walker
  NIN: 2;          -- ingress ports
  NOUT: 2;         -- egress ports
  MAXLEN: 2;       -- cells per frame

type
  cell_t: 0..NCELL-1;
  in_t: 0..NIN-1;
  out_t: 0..NOUT-1;
  len_t: 0..MAXLEN;
  fifo_idx_t: 0..NCELL;
  refcnt_t: 0..NOUT;
  in_state_t: enum { IN_IDLE, IN_RECEIVING };
  out_state_t: enum { OUT_IDLE, OUT_READING };

var
  -- free-cell FIFO
  fifo: array [0..NCELL-1] of cell_t;
  fifo_count: fifo_idx_t;
  -- tables
  link: array [cell_t] of cell_t;
  refcnt: array [cell_t] of refcnt_t;
  meta_len: array [cell_t] of len_t;
  -- ingress frames in progress
  in_state: array [in_t] of in_state_t;
  in_head: array [in_t] of cell_t;
  in_tail: array [in_t] of cell_t;
  in_len: array [in_t] of len_t;
  -- egress queues of one frame each, holding a head cell
  out_state: array [out_t] of out_state_t;
  out_head: array [out_t] of cell_t;
  -- chains waiting for the walker, oldest first
  wq_head: array [0..NWALK-1] of cell_t;
  wq_len: array [0..NWALK-1] of len_t;
  wq_count: 0..NWALK;
  -- release walker
  walk_busy: boolean;
  walk_cell: cell_t;
  walk_left: len_t;
  -- ghost ownership for the checks
  held: array [cell_t] of boolean;

-- FREE FIFO
procedure fifo_push(c: cell_t);
begin
  assert fifo_count < NCELL "free FIFO overflow";
  fifo[fifo_count] := c;
  fifo_count := fifo_count + 1;
end;

function fifo_pop(): cell_t;
var c: cell_t;
begin
  c := fifo[0];
  for i: 0..NCELL-2 do
    if i + 1 < fifo_count then fifo[i] := fifo[i + 1]; endif;
  endfor;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
  return c;
end;

-- WALK QUEUE
procedure walk_enqueue(h: cell_t; n: len_t);
begin
  assert wq_count < NWALK "walk queue overflow";
  wq_head[wq_count] := h;
  wq_len[wq_count] := n;
  wq_count := wq_count + 1;
end;

-- START
startstate "reset"
  for c: cell_t do
    fifo[c] := c;
    undefine link[c];
    refcnt[c] := 0;
    meta_len[c] := 0;
    held[c] := false;
  endfor;
  fifo_count := NCELL;
  for p: in_t do
    in_state[p] := IN_IDLE;
    undefine in_head[p]; undefine in_tail[p];
    in_len[p] := 0;
  endfor;
  for q: out_t do
    out_state[q] := OUT_IDLE;
    undefine out_head[q];
  endfor;
  walk_busy := false;
  undefine walk_cell;
  walk_left := 0;
  for w: 0..NWALK-1 do undefine wq_head[w]; wq_len[w] := 0; endfor;
  wq_count := 0;
endstartstate;

-- ONE CYCLE
-- Each cycle the allocator serves at most one port, at most one commit or drop
-- starts a chain action, each egress port may release, and the walker returns
-- at most one cell. The walker owns the FIFO push; allocation owns the pop.
ruleset a: 0..NIN do            -- port allocating this cycle, NIN for none
ruleset e: 0..NIN do            -- port ending its frame this cycle, NIN for none
ruleset drop: boolean do        -- that frame is dropped rather than committed
ruleset mask: 0..3 do           -- destination mask of a committed frame
ruleset r: 0..NOUT do           -- egress port releasing this cycle, NOUT for none
  rule "cycle"
    -- a frame cannot end before it holds a cell unless it is dropped
    (e = NIN | (in_state[e] = IN_RECEIVING & (drop | mask != 0)))
    & (r = NOUT | out_state[r] = OUT_READING)
    & (a = NIN | a != e)
    -- a commit or release that may start a walk stalls while the walk queue is full
    & (wq_count = 0 | (e = NIN & r = NOUT))
  ==>
  var c: cell_t; last: boolean; dec_head: cell_t; dec: boolean;
  begin
    dec := false;

    -- release walker: one cell back to the FIFO per cycle, next chain from the queue
    if !walk_busy & wq_count > 0 then
      walk_busy := true;
      walk_cell := wq_head[0];
      walk_left := wq_len[0];
      for w: 0..NWALK-2 do
        if w + 1 < wq_count then
          wq_head[w] := wq_head[w + 1];
          wq_len[w] := wq_len[w + 1];
        endif;
      endfor;
      wq_count := wq_count - 1;
      undefine wq_head[wq_count];
      wq_len[wq_count] := 0;
    endif;
    if walk_busy then
      assert held[walk_cell] "walker frees a cell that is not held";
      held[walk_cell] := false;
      fifo_push(walk_cell);
      walk_left := walk_left - 1;
      if walk_left = 0 then
        walk_busy := false;
        undefine walk_cell;
      else
        walk_cell := link[walk_cell];
      endif;
    endif;

    -- allocation: refused when the FIFO is empty or the frame is full
    if a != NIN then
      if fifo_count > 0 & in_len[a] < MAXLEN then
        c := fifo_pop();
        assert !held[c] "allocated cell is already held";
        held[c] := true;
        if in_state[a] = IN_IDLE then
          in_state[a] := IN_RECEIVING;
          in_head[a] := c;
        else
          link[in_tail[a]] := c;
        endif;
        in_tail[a] := c;
        in_len[a] := in_len[a] + 1;
      endif;
    endif;

    -- end of frame: commit with a reference count, or drop the chain
    if e != NIN then
      if drop | in_len[e] = 0 then
        if in_len[e] > 0 then
          walk_enqueue(in_head[e], in_len[e]);
        endif;
      else
        refcnt[in_head[e]] := 0;
        meta_len[in_head[e]] := in_len[e];
        for q: out_t do
          if (mask / (q = 0 ? 1 : 2)) % 2 = 1 then
            -- a port with a frame already queued refuses; model it as a drop of that copy
            if out_state[q] = OUT_IDLE then
              out_state[q] := OUT_READING;
              out_head[q] := in_head[e];
              refcnt[in_head[e]] := refcnt[in_head[e]] + 1;
            endif;
          endif;
        endfor;
        if refcnt[in_head[e]] = 0 then
          -- no copy queued: the chain goes back at once
          walk_enqueue(in_head[e], in_len[e]);
          meta_len[in_head[e]] := 0;
        endif;
      endif;
      in_state[e] := IN_IDLE;
      undefine in_head[e]; undefine in_tail[e];
      in_len[e] := 0;
    endif;

    -- egress release: decrement; the last reader starts the walk
    if r != NOUT then
      dec_head := out_head[r];
      assert refcnt[dec_head] > 0 "release below zero";
      refcnt[dec_head] := refcnt[dec_head] - 1;
      out_state[r] := OUT_IDLE;
      undefine out_head[r];
      if refcnt[dec_head] = 0 then
        -- a drop in the same cycle also queues a chain; both wait their turn
        walk_enqueue(dec_head, meta_len[dec_head]);
        meta_len[dec_head] := 0;
      endif;
    endif;
  endrule;
endruleset; endruleset; endruleset; endruleset; endruleset;

-- PROPERTIES
function held_count(): 0..NCELL;
var n: 0..NCELL;
begin
  n := 0;
  for c: cell_t do
    if held[c] then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "free plus held equals all cells"
  fifo_count + held_count() = NCELL;

invariant "no cell both free and held"
  forall i: 0..NCELL-1 do
    i < fifo_count -> !held[fifo[i]]
  end;

invariant "no cell twice in the free FIFO"
  forall i: 0..NCELL-1 do forall j: 0..NCELL-1 do
    (i < fifo_count & j < fifo_count & i != j) -> fifo[i] != fifo[j]
  end end;

liveness "every cell can return"
  fifo_count = NCELL;
