-- Selective-repeat transport of one QP between two engines: sender pipeline
-- and generator, receiver placement and pipeline, lossy reordering channels.

const
  NPKT: 4;            -- PSNs 0..3
  NMSG: 2;            -- message 0 is PSNs 0..1, message 1 is PSNs 2..3
  WINDOW: 4;          -- packets in flight and receive window
  MAP: 2;             -- SACK bits above the cumulative PSN, short of the window
  DUP_THRESH: 2;
  COALESCE: 2;
  RETRY_LIMIT: 7;
  CHAN: 2;            -- frames in flight a direction
  LOSS_MAX: 2;        -- frames the channels may drop in a run
  DUP_MAX: 1;         -- frames the data channel may duplicate
  SPURIOUS_MAX: 1;    -- timer expiries while frames are still in flight
  SKIP_MAX: 1;        -- RX_COMPLETE events skipped for want of a credit
  GEN_MOD: 4;
  FAULT_MAX: 15;      -- saturation of the timeout count
  PAID_MAX: 4;        -- ACK overflows kept as credit, more count as this many

type
  psn_t: 0..NPKT;
  pidx_t: 0..NPKT-1;
  msn_t: 0..NMSG;
  cidx_t: 0..CHAN-1;
  gen_t: 0..GEN_MOD-1;
  sack_t: array[0..MAP-1] of boolean;
  data_t: record
    valid: boolean;
    psn: pidx_t;
  end;
  ack_t: record
    valid: boolean;
    cum: psn_t;
    sack: sack_t;
    top: psn_t;       -- highest PSN received plus one, cum when none above
    conf: msn_t;
  end;

var
  -- channels
  dch: array[cidx_t] of data_t;
  ach: array[cidx_t] of ack_t;
  losses: 0..LOSS_MAX;
  dups: 0..DUP_MAX;
  spurious: 0..SPURIOUS_MAX;
  skips: 0..SKIP_MAX;

  -- sender context
  snd_una: psn_t;
  snd_nxt: psn_t;
  msn_una: msn_t;
  board: array[pidx_t] of boolean;
  rec_valid: boolean;
  rec_psn: pidx_t;
  burst_valid: boolean;
  burst_psn: psn_t;
  retries: 0..RETRY_LIMIT+1;
  stalls: 0..2;
  timer_on: boolean;
  tx_quiet: boolean;  -- every PSN granted was sent when the timer period began
  gen: gen_t;
  failed: boolean;
  unpaid: -PAID_MAX..FAULT_MAX;  -- timeouts that counted a retry less ACKs lost to a full channel

  -- timer and its queued expiry
  armed: boolean;
  tq_valid: boolean;
  tq_gen: gen_t;

  -- packet generator
  tx_next: psn_t;
  pend: array[pidx_t] of boolean;
  probe: array[pidx_t] of boolean;

  -- receiver
  rcv_nxt: psn_t;
  bitmap: array[pidx_t] of boolean;
  wr_pend: array[pidx_t] of boolean;
  written: array[pidx_t] of 0..2;
  conf: msn_t;
  ack_count: 0..COALESCE;

function last_psn(m: msn_t): pidx_t;
begin
  return m * 2 + 1;
end;

function msg_of(p: pidx_t): msn_t;
begin
  return p / 2;
end;

function is_last(p: pidx_t): boolean;
begin
  return p % 2 = 1;
end;

function chan_free_data(): boolean;
begin
  for i: cidx_t do
    if !dch[i].valid then return true; endif;
  endfor;
  return false;
end;

function chan_free_ack(): boolean;
begin
  for i: cidx_t do
    if !ach[i].valid then return true; endif;
  endfor;
  return false;
end;

function channels_empty(): boolean;
begin
  for i: cidx_t do
    if dch[i].valid | ach[i].valid then return false; endif;
  endfor;
  return true;
end;

procedure put_data(p: pidx_t);
var done: boolean;
begin
  done := false;
  for i: cidx_t do
    if !done & !dch[i].valid then
      dch[i].valid := true;
      dch[i].psn := p;
      done := true;
    endif;
  endfor;
  assert done "data channel overflow";
end;

procedure put_ack();
var done: boolean;
begin
  done := false;
  for i: cidx_t do
    if !done & !ach[i].valid then
      ach[i].valid := true;
      ach[i].cum := rcv_nxt;
      for j: 0..MAP-1 do
        ach[i].sack[j] := (rcv_nxt + 1 + j < NPKT) & bitmap[(rcv_nxt + 1 + j) % NPKT];
      endfor;
      ach[i].top := rcv_nxt;
      for p: pidx_t do
        if bitmap[p] then ach[i].top := p + 1; endif;
      endfor;
      ach[i].conf := conf;
      done := true;
    endif;
  endfor;
  -- a full ACK channel loses the frame, as a congested link would
  if !done & unpaid > -PAID_MAX then unpaid := unpaid - 1; endif;
  ack_count := 0;
end;

procedure clear_data(i: cidx_t);
begin
  dch[i].valid := false;
  undefine dch[i].psn;
end;

procedure clear_ack(i: cidx_t);
begin
  ach[i].valid := false;
  undefine ach[i].cum;
  undefine ach[i].sack;
  undefine ach[i].top;
  undefine ach[i].conf;
end;

procedure timer_start();
begin
  gen := (gen + 1) % GEN_MOD;
  timer_on := true;
  armed := true;
end;

procedure timer_cancel();
begin
  gen := (gen + 1) % GEN_MOD;
  timer_on := false;
  armed := false;
end;

-- SENDER: ACK
procedure sender_ack(cum: psn_t; sack: sack_t; top: psn_t; c: msn_t);
var progress: boolean; above: 0..NPKT; hi: psn_t; marked: boolean;
begin
  if failed then return; endif;
  if cum < snd_una | cum > snd_nxt then
    return;  -- old ACK, ignored and counted
  endif;
  assert cum <= tx_next "ACK beyond the PSNs sent";
  assert top >= cum & top <= tx_next "highest PSN received beyond the PSNs sent";
  assert c <= NMSG "confirmed count beyond the messages posted";

  progress := cum != snd_una | c > msn_una;
  snd_una := cum;
  for p: pidx_t do
    if p < snd_una then board[p] := false; endif;
  endfor;
  for j: 0..MAP-1 do
    if sack[j] & cum + 1 + j < NPKT then board[cum + 1 + j] := true; endif;
  endfor;
  if c > msn_una then
    msn_una := c;
  endif;
  if rec_valid & snd_una > rec_psn then rec_valid := false; undefine rec_psn; endif;
  if burst_valid & snd_una >= burst_psn then burst_valid := false; undefine burst_psn; endif;
  if progress then
    retries := 0;
    stalls := 0;
  endif;

  -- holes
  marked := false;
  for p: pidx_t do
    if p >= snd_una & p < snd_nxt & p < snd_una + MAP + 1 & !board[p] &
       (!rec_valid | p > rec_psn) then
      above := 0;
      for q: pidx_t do
        if q > p & board[q] then above := above + 1; endif;
      endfor;
      -- after a timeout, every hole below the receiver's highest PSN
      if above >= DUP_THRESH | (burst_valid & p < burst_psn & p + 1 < top) then
        pend[p] := true;
        marked := true;
        hi := p;
      endif;
    endif;
  endfor;
  if marked then
    rec_valid := true;
    rec_psn := hi;
  endif;

  -- timer
  if msn_una = NMSG then
    if timer_on then timer_cancel(); endif;
  elsif progress | !timer_on then
    tx_quiet := tx_next = snd_nxt;
    timer_start();
  endif;
  -- resends drawn by the ACK leave during the period
  if marked then tx_quiet := false; endif;
end;

-- SENDER: TIMEOUT
procedure sender_timeout(g: gen_t);
var hi: psn_t; marked: boolean; any_board: boolean;
begin
  if failed then return; endif;
  if g != gen | !timer_on then
    return;  -- stale generation, discarded
  endif;
  assert msn_una != NMSG "timer running with everything confirmed";

  if snd_una != snd_nxt then
    -- data not yet sent, or sent during this period: restart only
    if tx_next != snd_nxt | !tx_quiet then
      tx_quiet := tx_next = snd_nxt;
      timer_start();
      return;
    endif;
    tx_quiet := true;
    retries := retries + 1;
    if unpaid < FAULT_MAX then unpaid := unpaid + 1; endif;
    if retries > RETRY_LIMIT then
      failed := true;
      timer_cancel();
      return;
    endif;
    stalls := stalls + 1;
    if stalls = 2 then
      marked := false;
      for p: pidx_t do
        if p >= snd_una & p < snd_nxt & p < snd_una + MAP + 1 & !board[p] then
          pend[p] := true;
          marked := true;
          hi := p;
        endif;
      endfor;
      if marked then rec_valid := true; rec_psn := hi; endif;
      stalls := 0;
    else
      any_board := false;
      for p: pidx_t do
        if p >= snd_una & board[p] then any_board := true; endif;
      endfor;
      if any_board then
        pend[snd_una] := true;
        rec_valid := true;
        rec_psn := snd_una;
      else
        -- nothing known above snd_una: the last PSN sent draws the receiver's highest
        probe[tx_next - 1] := true;
        rec_valid := false;
        undefine rec_psn;
      endif;
    endif;
    burst_valid := true;
    burst_psn := tx_next;
  else
    tx_quiet := true;
    retries := retries + 1;
    if unpaid < FAULT_MAX then unpaid := unpaid + 1; endif;
    if retries > RETRY_LIMIT then
      failed := true;
      timer_cancel();
      return;
    endif;
    probe[snd_nxt - 1] := true;
  endif;
  timer_start();
end;

-- RECEIVER: data packet
procedure receiver_data(p: pidx_t);
var accepted: boolean; old: psn_t; empty: boolean; ack_now: boolean;
begin
  accepted := false;
  old := rcv_nxt;
  if p < rcv_nxt | bitmap[p] then
    accepted := false;
  else
    assert p < rcv_nxt + WINDOW "data beyond the receive window";
    accepted := true;
    bitmap[p] := true;
    wr_pend[p] := true;
    written[p] := written[p] + 1;
    while rcv_nxt < NPKT & bitmap[rcv_nxt] do
      bitmap[rcv_nxt] := false;
      rcv_nxt := rcv_nxt + 1;
    endwhile;
  endif;
  empty := true;
  for q: pidx_t do
    if bitmap[q] then empty := false; endif;
  endfor;
  ack_now := !accepted | rcv_nxt - old != 1 | !empty | is_last(p);
  if ack_now then
    put_ack();
  else
    ack_count := ack_count + 1;
    if ack_count >= COALESCE then put_ack(); endif;
  endif;
end;

startstate
begin
  for i: cidx_t do clear_data(i); clear_ack(i); endfor;
  losses := 0; dups := 0; spurious := 0; skips := 0;
  snd_una := 0; snd_nxt := NPKT; msn_una := 0;
  for p: pidx_t do
    board[p] := false; pend[p] := false; probe[p] := false;
    bitmap[p] := false; wr_pend[p] := false; written[p] := 0;
  endfor;
  rec_valid := false; undefine rec_psn;
  burst_valid := false; undefine burst_psn;
  retries := 0; stalls := 0; failed := false; unpaid := 0;
  gen := 0; timer_on := true; tx_quiet := true; armed := true;
  tq_valid := false; undefine tq_gen;
  tx_next := 0;
  rcv_nxt := 0; conf := 0; ack_count := 0;
end;

-- GENERATOR
ruleset p: pidx_t do
  rule "send resend"
    (pend[p] | probe[p]) & chan_free_data()
  ==>
  begin
    if probe[p] | (p >= snd_una & p < tx_next) then
      put_data(p);
    endif;
    pend[p] := false;
    probe[p] := false;
  end;
end;

function resend_waiting(): boolean;
begin
  for p: pidx_t do
    if pend[p] | probe[p] then return true; endif;
  endfor;
  return false;
end;

-- resends go ahead of new data
rule "send new data"
  tx_next < snd_nxt & chan_free_data() & !failed & !resend_waiting()
==>
begin
  put_data(tx_next);
  tx_next := tx_next + 1;
end;

-- CHANNELS
ruleset i: cidx_t do
  rule "deliver data" dch[i].valid ==>
  var p: pidx_t;
  begin
    p := dch[i].psn;
    clear_data(i);
    receiver_data(p);
  end;

  rule "deliver ack" ach[i].valid ==>
  var cum: psn_t; sack: sack_t; top: psn_t; c: msn_t;
  begin
    cum := ach[i].cum; sack := ach[i].sack; top := ach[i].top; c := ach[i].conf;
    clear_ack(i);
    sender_ack(cum, sack, top, c);
  end;

  rule "drop data" dch[i].valid & losses < LOSS_MAX ==>
  begin clear_data(i); losses := losses + 1; end;

  rule "drop ack" ach[i].valid & losses < LOSS_MAX ==>
  begin clear_ack(i); losses := losses + 1; end;

  rule "duplicate data" dch[i].valid & dups < DUP_MAX & chan_free_data() ==>
  begin dups := dups + 1; put_data(dch[i].psn); end;
end;

-- RECEIVER: write responses and completion point
ruleset p: pidx_t do
  rule "write response" wr_pend[p] ==> begin wr_pend[p] := false; end;
end;

rule "completion point"
  conf < NMSG & rcv_nxt > last_psn(conf) &
  !wr_pend[last_psn(conf)] & !wr_pend[last_psn(conf) - 1]
==>
begin
  conf := conf + 1;
  put_ack();
end;

rule "completion point, RX_COMPLETE skipped"
  conf < NMSG & rcv_nxt > last_psn(conf) &
  !wr_pend[last_psn(conf)] & !wr_pend[last_psn(conf) - 1] & skips < SKIP_MAX
==>
begin
  conf := conf + 1;
  skips := skips + 1;
end;

-- TIMER
-- An expiry is an error-free run's last resort: it comes only once nothing
-- else can move, except for SPURIOUS_MAX early ones.
function completion_ready(): boolean;
begin
  return conf < NMSG & rcv_nxt > last_psn(conf) &
         !wr_pend[last_psn(conf)] & !wr_pend[last_psn(conf) - 1];
end;

function quiet(): boolean;
begin
  for p: pidx_t do
    if wr_pend[p] then return false; endif;
  endfor;
  return channels_empty() & !resend_waiting() & !completion_ready() & tx_next = snd_nxt;
end;

rule "timer expiry"
  armed & !tq_valid & (quiet() | spurious < SPURIOUS_MAX)
==>
begin
  if !quiet() then spurious := spurious + 1; endif;
  armed := false;
  tq_valid := true;
  tq_gen := gen;
end;

rule "timeout event"
  tq_valid
==>
var g: gen_t;
begin
  g := tq_gen;
  tq_valid := false;
  undefine tq_gen;
  sender_timeout(g);
end;

rule "finished"
  msn_una = NMSG & conf = NMSG & channels_empty()
==>
begin
end;

-- PROPERTIES
invariant "sender completes only confirmed messages" msn_una <= conf;
invariant "no packet placed twice" forall p: pidx_t do written[p] <= 1 end;
invariant "bounded faults never fail the QP" !failed;
invariant "confirmed messages were placed"
  forall p: pidx_t do msg_of(p) >= conf | (written[p] = 1 & !wr_pend[p]) end;
invariant "every timeout is paid for by a fault"
  unpaid <= losses + skips + spurious;
