-- Dispatch path cycle by cycle: event-buffer lists and free list, scheduler
-- information table and queues, two event-read stages and a four-stage
-- pipeline whose last stage returns the QP.

const
  NQP: 3;
  NENT: 3;
  TOTAL: 6;           -- events entered in a run
  DEPTH: 6;           -- dequeue to return: two read stages, S1 to S4
  SEQ_MOD: 8;

type
  qp_t: 0..NQP-1;
  ent_t: 0..NENT-1;
  cnt_t: 0..NENT;
  seq_t: 0..SEQ_MOD-1;
  slot_t: record
    valid: boolean;
    qp: qp_t;
    seq: seq_t;
    last: boolean;
  end;
  queue_t: record
    count: 0..NQP;
    item: array[0..NQP-1] of qp_t;
  end;

var
  -- event buffer
  ent_seq: array[ent_t] of seq_t;
  ent_next: array[ent_t] of ent_t;
  head: array[qp_t] of ent_t;
  tail: array[qp_t] of ent_t;
  queued: array[qp_t] of cnt_t;
  free_head: ent_t;
  free_count: cnt_t;
  unused: cnt_t;        -- entries never handed out since reset

  -- scheduler
  active: array[qp_t] of boolean;
  has_new: array[qp_t] of boolean;
  newq: queue_t;
  retq: queue_t;
  turn_ret: boolean;

  -- dequeue and pipeline stages
  pipe: array[0..DEPTH-1] of slot_t;

  -- checking
  entered: 0..TOTAL;
  enq_seq: array[qp_t] of seq_t;
  exp_seq: array[qp_t] of seq_t;
  flip: boolean;

procedure push(var q: queue_t; x: qp_t);
begin
  assert q.count < NQP "queue overflow";
  q.item[q.count] := x;
  q.count := q.count + 1;
end;

procedure pop(var q: queue_t; var x: qp_t);
begin
  x := q.item[0];
  for i: 0..NQP-2 do
    if i + 1 < q.count then q.item[i] := q.item[i + 1]; endif;
  endfor;
  q.count := q.count - 1;
  undefine q.item[q.count];
end;

function in_queue(q: queue_t; x: qp_t): boolean;
begin
  for i: 0..NQP-1 do
    if i < q.count & q.item[i] = x then return true; endif;
  endfor;
  return false;
end;

function in_pipe(x: qp_t): boolean;
begin
  for i: 0..DEPTH-1 do
    if pipe[i].valid & pipe[i].qp = x then return true; endif;
  endfor;
  return false;
end;

function idle(): boolean;
begin
  for i: 0..DEPTH-1 do
    if pipe[i].valid then return false; endif;
  endfor;
  for q: qp_t do
    if queued[q] != 0 | active[q] then return false; endif;
  endfor;
  return true;
end;

-- One clock edge with an optional enqueue for QP eq and the credit input ok
procedure cycle(enq: boolean; eq: qp_t; ok: boolean);
var r: slot_t; x: qp_t; got: boolean; e: ent_t; pick_ret: boolean; d: slot_t; accept: boolean; before: cnt_t;
begin
  -- a source waits while no entry is free at the clock edge
  accept := enq & free_count + unused > 0;

  -- select from the queues as they stood at the clock edge: queues take
  -- turns, an empty queue gives its turn away
  got := false;
  d.valid := false;
  undefine d.qp; undefine d.seq; undefine d.last;
  if ok & (newq.count > 0 | retq.count > 0) then
    pick_ret := (turn_ret & retq.count > 0) | newq.count = 0;
    if pick_ret then pop(retq, x); else pop(newq, x); endif;
    turn_ret := !pick_ret;
    got := true;
  endif;

  -- return from S4, then the notice of this cycle's enqueue, into the queues
  -- for the next cycle
  r := pipe[DEPTH-1];
  if r.valid then
    if has_new[r.qp] | !r.last then
      push(retq, r.qp);
      has_new[r.qp] := false;
    else
      active[r.qp] := false;
    endif;
  endif;
  if accept then
    if !active[eq] then
      active[eq] := true;
      push(newq, eq);
    else
      has_new[eq] := true;
    endif;
  endif;

  if got then
    before := queued[x];
  endif;

  -- enqueue: never-used entries first, then the free list
  if accept then
    if unused > 0 then
      e := NENT - unused;
      unused := unused - 1;
    else
      e := free_head;
      free_count := free_count - 1;
      if free_count != 0 then free_head := ent_next[e]; else undefine free_head; endif;
    endif;
    ent_seq[e] := enq_seq[eq];
    enq_seq[eq] := (enq_seq[eq] + 1) % SEQ_MOD;
    undefine ent_next[e];
    if queued[eq] = 0 then
      head[eq] := e;
    else
      ent_next[tail[eq]] := e;
    endif;
    tail[eq] := e;
    queued[eq] := queued[eq] + 1;
    entered := entered + 1;
  endif;

  -- dequeue: the last flag does not see this cycle's enqueue
  if got then
    assert before > 0 "dequeue of an empty list";
    e := head[x];
    d.valid := true;
    d.qp := x;
    d.seq := ent_seq[e];
    d.last := before = 1;
    queued[x] := queued[x] - 1;
    if queued[x] != 0 then head[x] := ent_next[e]; else undefine head[x]; undefine tail[x]; endif;
    if free_count != 0 then ent_next[e] := free_head; else undefine ent_next[e]; endif;
    free_head := e;
    free_count := free_count + 1;
    undefine ent_seq[e];
  endif;

  -- advance the stages
  for i := DEPTH-1 to 1 by -1 do
    pipe[i] := pipe[i - 1];
  endfor;
  pipe[0] := d;

  -- order check at S1
  if pipe[2].valid then
    assert pipe[2].seq = exp_seq[pipe[2].qp] "event out of order, lost or duplicated";
    exp_seq[pipe[2].qp] := (exp_seq[pipe[2].qp] + 1) % SEQ_MOD;
  endif;
end;

startstate
begin
  for q: qp_t do
    undefine head[q]; undefine tail[q]; queued[q] := 0;
    active[q] := false; has_new[q] := false;
    enq_seq[q] := 0; exp_seq[q] := 0;
  endfor;
  for e: ent_t do undefine ent_seq[e]; undefine ent_next[e]; endfor;
  undefine free_head;
  free_count := 0;
  unused := NENT;
  newq.count := 0; undefine newq.item;
  retq.count := 0; undefine retq.item;
  turn_ret := false;
  for i: 0..DEPTH-1 do
    pipe[i].valid := false; undefine pipe[i].qp; undefine pipe[i].seq; undefine pipe[i].last;
  endfor;
  entered := 0;
  flip := false;
end;

ruleset q: qp_t; ok: boolean do
  rule "cycle with enqueue"
    entered < TOTAL
  ==>
  begin
    cycle(true, q, ok);
  end;
end;

ruleset ok: boolean do
  rule "cycle"
    !(idle() & entered = TOTAL)
  ==>
  begin
    cycle(false, 0, ok);
  end;
end;

-- Two states that alternate once all events have left, so a run that ends
-- cleanly is not taken for a stutter
rule "finished"
  idle() & entered = TOTAL
==>
begin
  flip := !flip;
end;

invariant "a QP is at most once in the pipeline"
  forall i: 0..DEPTH-1 do forall j: 0..DEPTH-1 do
    (i = j | !pipe[i].valid | !pipe[j].valid | pipe[i].qp != pipe[j].qp)
  end end;

invariant "a queued QP is not in the pipeline and is queued once"
  forall q: qp_t do
    !((in_queue(newq, q) | in_queue(retq, q)) & in_pipe(q)) &
    !(in_queue(newq, q) & in_queue(retq, q))
  end;

invariant "an active QP is queued or in the pipeline"
  forall q: qp_t do
    !active[q] | in_queue(newq, q) | in_queue(retq, q) | in_pipe(q)
  end;

invariant "a QP with events is active"
  forall q: qp_t do queued[q] = 0 | active[q] end;

invariant "entries are conserved"
  free_count + unused + queued[0] + queued[1] + queued[2] = NENT;
