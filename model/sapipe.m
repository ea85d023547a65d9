-- SA update pipeline, cycle by cycle, with the check path, crypto engine and host

-- RESET_FENCE, SCRUB_EVENTS and FORWARD_ALL switch off one rule each to show its failure.
-- OB_SIDE and IB_SIDE pick the SAs of a run, and FULL_LOAD gives every allocation slot away.
const
  RESET_FENCE: true;
  SCRUB_EVENTS: true;
  FORWARD_ALL: true;
  OB_SIDE: false;
  IB_SIDE: true;
  DELETES: true;
  RESETS: true;
  FULL_LOAD: false;
  NSA: 2;
  OB: 0;
  IB: 1;
  NGEN: 4;
  OB_MAX: 4;
  OB_SOFT: 2;
  NLOW: 4;
  NHIGH: 2;
  NSEQ: 8;
  WIN: 2;
  IB_SOFT: 2;
  IB_HARD: 3;
  NBAG: 2;
  NSTAGE: 6;
  EVQ: 1;

type
  sa_t: 0..NSA - 1;
  gen_t: 0..NGEN - 1;
  seq_t: 0..NSEQ - 1;
  low_t: 0..NLOW - 1;
  obseq_t: 0..OB_MAX;
  pkts_t: 0..IB_HARD;
  bag_t: 0..NBAG - 1;
  bagsel_t: 0..NBAG;
  cycle_t: 0..15;
  stage_t: 0..NSTAGE - 1;
  bit_t: 0..WIN - 1;
  evq_t: 0..EVQ;

  row_t: record
    valid: boolean;
    gen: gen_t;
    stopped: boolean;
    obseq: obseq_t;
    top: seq_t;
    win: array [bit_t] of boolean;
    pkts: pkts_t;
    soft_rep: boolean;
    hard_rep: boolean;
  end;

  op_kind_t: enum { OP_ALLOC, OP_COMMIT, OP_ADD, OP_INVAL, OP_SCRUB };
  res_t: enum { RES_OK, RES_STALE, RES_STOPPED, RES_EXHAUSTED, RES_ICVFAIL, RES_TOOOLD, RES_DUP };

  op_t: record
    busy: boolean;
    kind: op_kind_t;
    sa: sa_t;
    gen: gen_t;
    bag: bag_t;
    snap: row_t;
    next: row_t;
    res: res_t;
    issued: obseq_t;
    soft_ev: boolean;
    hard_ev: boolean;
    fenced: boolean;
  end;

  bag_state_t: enum { B_FREE, B_HELD, B_SENT };

  packet_t: record
    state: bag_state_t;
    gen: gen_t;
    seq: seq_t;
    icv: boolean;
    orphan: boolean;
    prereset: boolean;
  end;

  check_t: record
    busy: boolean;
    orphan: boolean;
  end;

  cmd_kind_t: enum { K_ADD, K_DEL };
  cmd_state_t: enum { C_IDLE, C_OP, C_DRAIN };

var
  cycle: cycle_t;
  master: array [sa_t] of row_t;
  replica: row_t;
  pipe: array [stage_t] of op_t;
  scrub_ptr: sa_t;
  fence: boolean;
  evq: evq_t;

  -- sad key of the inbound SA and the check in flight
  sad_key: boolean;
  check: check_t;

  -- command unit
  cmd_state: cmd_state_t;
  cmd_kind: cmd_kind_t;
  cmd_sa: sa_t;
  op_ready: boolean;

  -- crypto engine: held commits and the order they were sent
  bag: array [bag_t] of packet_t;
  sent: array [bag_t] of bag_t;
  nsent: 0..NBAG;

  -- host and classifier
  host_busy: boolean;
  added: array [sa_t] of boolean;
  ob_handle: gen_t;
  reset_left: boolean;

  -- reference state
  ob_last: obseq_t;
  ib_top: seq_t;
  ib_seen: array [bit_t] of boolean;

function phase(): 0..3;
begin
  return cycle % 4;
end;

-- reference record of the sequence numbers committed at and below the highest one
function committed(s: seq_t): boolean;
begin
  return s <= ib_top & ib_top - s < WIN & ib_seen[ib_top - s];
end;

procedure note_commit(s: seq_t);
begin
  if s > ib_top then
    for i := WIN - 1 to 0 by -1 do
      if i >= s - ib_top then ib_seen[i] := ib_seen[i - (s - ib_top)]; else ib_seen[i] := false; endif;
    endfor;
    ib_top := s;
  endif;
  ib_seen[ib_top - s] := true;
end;

function owed(s: sa_t): boolean;
begin
  if !master[s].valid then return false; endif;
  if s = OB then
    return (master[s].obseq >= OB_SOFT & !master[s].soft_rep) |
           (master[s].stopped & !master[s].hard_rep);
  else
    return (master[s].pkts >= IB_SOFT & !master[s].soft_rep) |
           (master[s].pkts >= IB_HARD & !master[s].hard_rep);
  endif;
end;

function empty_row(g: gen_t): row_t;
var r: row_t;
begin
  undefine r;
  r.valid := false;
  r.gen := g;
  return r;
end;

function replica_of(r: row_t): row_t;
var c: row_t;
begin
  undefine c;
  c.valid := r.valid;
  c.gen := r.gen;
  if r.valid then
    c.stopped := r.stopped;
    c.top := r.top;
    c.win := r.win;
  endif;
  return c;
end;

-- High-order bits as in RFC 4303 Appendix A. NSEQ marks an inferred number below 0 or
-- past the sequence space, which is answered as too old.
function infer(top: seq_t; low: low_t): 0..NSEQ;
var tl: low_t; th: 0..NHIGH; h: -1..NHIGH;
begin
  tl := top % NLOW;
  th := top / NLOW;
  if tl >= WIN - 1 then
    if low >= tl - WIN + 1 then h := th; else h := th + 1; endif;
  else
    if low >= tl - WIN + 1 + NLOW then h := th - 1; else h := th; endif;
  endif;
  if h < 0 | h >= NHIGH then return NSEQ; endif;
  return h * NLOW + low;
end;

function window_res(r: row_t; s: seq_t): res_t;
begin
  if s > r.top then return RES_OK; endif;
  if r.top - s >= WIN then return RES_TOOOLD; endif;
  if r.win[r.top - s] then return RES_DUP; endif;
  return RES_OK;
end;

procedure window_set(var r: row_t; s: seq_t);
var shift: 0..NSEQ;
begin
  if s > r.top then
    shift := s - r.top;
    for i := WIN - 1 to 0 by -1 do
      if i >= shift then r.win[i] := r.win[i - shift]; else r.win[i] := false; endif;
    endfor;
    r.win[0] := true;
    r.top := s;
  else
    r.win[r.top - s] := true;
  endif;
end;

-- compute stage: new row, result and events still owed
procedure compute(var o: op_t; input: row_t);
var r: row_t; live: boolean;
begin
  r := input;
  o.res := RES_OK;
  o.soft_ev := false;
  o.hard_ev := false;
  live := false;
  if o.kind = OP_ALLOC | o.kind = OP_COMMIT then live := r.valid & r.gen = o.gen; endif;
  switch o.kind
    case OP_ALLOC:
      if !live then
        o.res := RES_STALE;
      elsif r.stopped then
        o.res := RES_STOPPED;
      elsif r.obseq = OB_MAX then
        r.stopped := true;
        o.res := RES_EXHAUSTED;
      else
        r.obseq := r.obseq + 1;
        o.issued := r.obseq;
      endif;
      if live then
        o.soft_ev := r.obseq >= OB_SOFT & !r.soft_rep;
        o.hard_ev := r.stopped & !r.hard_rep;
      endif;
    case OP_COMMIT:
      if o.fenced | !live then
        o.res := RES_STALE;
      elsif r.stopped then
        o.res := RES_STOPPED;
      elsif !bag[o.bag].icv then
        o.res := RES_ICVFAIL;
      else
        o.res := window_res(r, bag[o.bag].seq);
        if o.res = RES_OK then
          window_set(r, bag[o.bag].seq);
          r.pkts := r.pkts + 1;
          if r.pkts = IB_HARD then r.stopped := true; endif;
        endif;
      endif;
      if live & !o.fenced then
        o.soft_ev := r.pkts >= IB_SOFT & !r.soft_rep;
        o.hard_ev := r.pkts >= IB_HARD & !r.hard_rep;
      endif;
      undefine o.fenced;
    case OP_ADD:
      r.valid := true;
      r.stopped := false;
      r.soft_rep := false;
      r.hard_rep := false;
      if o.sa = OB then
        r.obseq := 0;
      else
        r.top := 0;
        for i: bit_t do r.win[i] := i = 0; endfor;
        r.pkts := 0;
      endif;
    case OP_INVAL:
      r := empty_row((r.gen + 1) % NGEN);
    case OP_SCRUB:
      if SCRUB_EVENTS & r.valid then
        if o.sa = OB then
          o.soft_ev := r.obseq >= OB_SOFT & !r.soft_rep;
          o.hard_ev := r.stopped & !r.hard_rep;
        else
          o.soft_ev := r.pkts >= IB_SOFT & !r.soft_rep;
          o.hard_ev := r.pkts >= IB_HARD & !r.hard_rep;
        endif;
      endif;
  endswitch;
  o.next := r;
end;

-- An event is recorded in the row only once it is queued. The write stage posts at most one
-- event, the soft one first, and a second owed event waits for a later op or the scrubber.
procedure post_events(var o: op_t);
begin
  if o.soft_ev then
    if evq < EVQ then evq := evq + 1; o.next.soft_rep := true; endif;
  elsif o.hard_ev then
    if evq < EVQ then evq := evq + 1; o.next.hard_rep := true; endif;
  endif;
  undefine o.soft_ev;
  undefine o.hard_ev;
end;

-- an orphaned commit can only be refused as stale whatever its number, so the model fixes it at 1
procedure orphan_packets();
begin
  for b: bag_t do
    if bag[b].state != B_FREE then
      bag[b].orphan := true;
      bag[b].seq := 1;
    endif;
  endfor;
  if check.busy then check.orphan := true; endif;
end;

procedure command_done();
begin
  cmd_state := C_IDLE;
  undefine cmd_kind;
  undefine cmd_sa;
  host_busy := false;
end;

-- write stage: master, check replica, answers
procedure write_back(o: op_t);
var b: bag_t;
begin
  master[o.sa] := o.next;
  if o.sa = IB then replica := replica_of(o.next); endif;

  switch o.kind
    case OP_ALLOC:
      if o.res = RES_OK then
        assert o.issued > ob_last "outbound sequence number issued twice";
        ob_last := o.issued;
      endif;

    case OP_COMMIT:
      if nsent = 0 then error "commit answer with no commit outstanding"; endif;
      if sent[0] != o.bag then error "commit answered out of order"; endif;
      if o.res = RES_OK then
        assert !bag[o.bag].orphan "commit accepted for a packet not checked on this SA";
        assert !committed(bag[o.bag].seq) "inbound sequence number committed twice";
        assert bag[o.bag].seq + WIN > ib_top "commit accepted below the window";
        note_commit(bag[o.bag].seq);
      endif;
      b := o.bag;
      undefine bag[b];
      bag[b].state := B_FREE;
      if nsent = 2 then sent[0] := sent[1]; endif;
      undefine sent[nsent - 1];
      nsent := nsent - 1;

    case OP_ADD:
      if o.sa = OB then
        ob_last := 0;
        ob_handle := o.next.gen;
      else
        ib_top := 0;
        for i: bit_t do ib_seen[i] := i = 0; endfor;
        sad_key := true;
      endif;
      added[o.sa] := true;
      command_done();

    case OP_INVAL:
      if o.sa = IB then orphan_packets(); endif;
      added[o.sa] := false;
      command_done();

    case OP_SCRUB:
  endswitch;
end;

procedure clear_op(var o: op_t);
begin
  undefine o;
  o.busy := false;
end;

procedure block_reset();
begin
  cycle := 0;
  for s: sa_t do master[s] := empty_row(0); endfor;
  replica := replica_of(master[IB]);
  for i: stage_t do clear_op(pipe[i]); endfor;
  scrub_ptr := 0;
  fence := RESET_FENCE;
  evq := 0;
  sad_key := false;
  undefine check;
  check.busy := false;
  cmd_state := C_IDLE;
  undefine cmd_kind;
  undefine cmd_sa;
  op_ready := false;
end;

startstate
begin
  block_reset();
  for b: bag_t do
    undefine bag[b];
    bag[b].state := B_FREE;
  endfor;
  undefine sent;
  nsent := 0;
  host_busy := false;
  for s: sa_t do added[s] := false; endfor;
  undefine ob_handle;
  reset_left := RESETS;
  ob_last := 0;
  ib_top := 0;
  for i: bit_t do ib_seen[i] := false; endfor;
end;

-- One clock: read, compute with forwarding, write, then issue by the 16-slot schedule.
-- Allocations arrive in wheel phases 1 to 3. Of the phase-0 slots, 0 and 8 go to commits, 4 to
-- the SA command and 12 to the scrubber, and commits take every slot left free. Under full load
-- the allocation slots carry allocations for SAs outside the model.

ruleset alloc: boolean; cb: bagsel_t; icv: boolean do
  rule "clock"
    (!alloc | (phase() != 0 & !isundefined(ob_handle))) &
    (cb = NBAG -> icv) &
    (cb < NBAG -> bag[cb].state = B_HELD &
      ((phase() != 0 & !alloc & !FULL_LOAD) | cycle = 0 | cycle = 8 | (cycle = 4 & !op_ready)))
  ==>
  var o: op_t; input: row_t;
  begin
    -- RAM read, before this cycle's write lands
    if !FORWARD_ALL & pipe[1].busy then
      pipe[1].snap := master[pipe[1].sa];
    endif;

    if pipe[5].busy then post_events(pipe[5]); endif;

    -- forward from every older op whose write lands after this read
    if pipe[4].busy then
      if FORWARD_ALL then
        input := master[pipe[4].sa];
      else
        input := pipe[4].snap;
        undefine pipe[4].snap;
      endif;
      if pipe[5].busy then
        if pipe[5].sa = pipe[4].sa then input := pipe[5].next; endif;
      endif;
      compute(pipe[4], input);
    endif;

    if pipe[5].busy then write_back(pipe[5]); endif;

    for i := NSTAGE - 1 to 1 by -1 do pipe[i] := pipe[i - 1]; endfor;

    undefine o;
    o.busy := false;
    if alloc then
      o.busy := true;
      o.kind := OP_ALLOC;
      o.sa := OB;
      o.gen := ob_handle;
    elsif cycle = 4 & op_ready then
      o.busy := true;
      o.kind := cmd_kind = K_ADD ? OP_ADD : OP_INVAL;
      o.sa := cmd_sa;
      op_ready := false;
    elsif cycle = 12 then
      o.busy := true;
      o.kind := OP_SCRUB;
      o.sa := scrub_ptr;
      scrub_ptr := (scrub_ptr + 1) % NSA;
    elsif cb < NBAG then
      o.busy := true;
      o.kind := OP_COMMIT;
      o.sa := IB;
      o.gen := bag[cb].gen;
      o.bag := cb;
      o.fenced := fence;
      bag[cb].state := B_SENT;
      bag[cb].icv := icv;
      sent[nsent] := cb;
      nsent := nsent + 1;
    endif;
    pipe[0] := o;

    cycle := (cycle + 1) % 16;
  end;
end;

-- check path: SAD match, then the replica read and the window check
rule "check accepts packet"
  sad_key & !check.busy &
  exists b: bag_t do bag[b].state = B_FREE endexists
==>
begin
  check.busy := true;
  check.orphan := false;
end;

-- the packet's low sequence bits matter only from the replica read on
ruleset low: low_t do
rule "check reads replica"
  check.busy
==>
var s: 0..NSEQ; b: bag_t; found: boolean;
begin
  if replica.valid & !replica.stopped then
    s := infer(replica.top, low);
    if s < NSEQ then
      if window_res(replica, s) = RES_OK then
        assert !committed(s) "check passed a sequence number already committed";
        assert s + WIN > ib_top "check passed a sequence number below the window";
        found := false;
        for i: bag_t do
          if !found & bag[i].state = B_FREE then b := i; found := true; endif;
        endfor;
        bag[b].state := B_HELD;
        bag[b].gen := replica.gen;
        bag[b].seq := s;
        bag[b].orphan := check.orphan;
        bag[b].prereset := false;
      endif;
    endif;
  endif;
  undefine check;
  check.busy := false;
end;
end;

-- host commands through the command unit, one at a time
ruleset s: sa_t do
  -- while the fence is up an add is refused with a code, which leaves the state as it was
  rule "host SA add"
    !host_busy & !added[s] & !fence & (s = OB ? OB_SIDE : IB_SIDE)
  ==>
  begin
    host_busy := true;
    cmd_state := C_OP;
    cmd_kind := K_ADD;
    cmd_sa := s;
    op_ready := true;
  end;

  -- software deletes only SAs with no event owed, and never lets the generation of a held
  -- commit come round again
  rule "host SA delete"
    DELETES & !host_busy & added[s] & !owed(s) &
    (s = OB | !exists b: bag_t do
       bag[b].state != B_FREE & bag[b].gen = (master[IB].gen + 1) % NGEN endexists)
  ==>
  begin
    host_busy := true;
    cmd_kind := K_DEL;
    cmd_sa := s;
    if s = IB then
      sad_key := false;
      cmd_state := C_DRAIN;
    else
      cmd_state := C_OP;
      op_ready := true;
    endif;
  end;
end;

rule "delete waits for the check path to drain"
  cmd_state = C_DRAIN & !check.busy
==>
begin
  cmd_state := C_OP;
  op_ready := true;
end;

rule "host confirms crypto engine drained"
  !host_busy & fence &
  !exists b: bag_t do bag[b].state != B_FREE & bag[b].prereset endexists
==>
begin
  fence := false;
end;

rule "host pops event"
  evq > 0
==>
begin
  evq := evq - 1;
end;

-- reset of the block alone; the crypto engine keeps what it holds
rule "block reset"
  reset_left
==>
begin
  reset_left := false;
  block_reset();
  for b: bag_t do
    if bag[b].state != B_FREE then
      bag[b].state := B_HELD;
      bag[b].orphan := true;
      bag[b].prereset := true;
      bag[b].seq := 1;
      undefine bag[b].icv;
    endif;
  endfor;
  undefine sent;
  nsent := 0;
  host_busy := false;
  for s: sa_t do added[s] := false; endfor;
  undefine ob_handle;
end;

liveness "limit events are raised" !owed(OB) & !owed(IB);
liveness "commits are answered" forall b: bag_t do bag[b].state = B_FREE endforall;
liveness "commands complete" !host_busy;

-- each run checks only the covers of the sides and traffic it models
cover "back to back allocations"
  !OB_SIDE | (pipe[0].busy & pipe[1].busy & pipe[0].kind = OP_ALLOC & pipe[1].kind = OP_ALLOC);
cover "allocation refused at sequence exhaustion"
  !OB_SIDE | (pipe[5].busy & pipe[5].kind = OP_ALLOC & pipe[5].res = RES_EXHAUSTED);
cover "outbound event dropped on a full queue"
  !OB_SIDE | (master[OB].valid & master[OB].stopped & !master[OB].hard_rep & evq = EVQ);
cover "back to back commits"
  !IB_SIDE | FULL_LOAD |
  (pipe[0].busy & pipe[1].busy & pipe[0].kind = OP_COMMIT & pipe[1].kind = OP_COMMIT);
cover "commits out of order"
  !IB_SIDE | (nsent = 2 & bag[sent[0]].seq > bag[sent[1]].seq);
cover "low bits wrap inside the window"
  !IB_SIDE | IB_HARD < 3 | (master[IB].valid & master[IB].top >= NLOW & master[IB].win[WIN - 1]);
cover "commit answered as an ICV failure"
  !IB_SIDE | (pipe[5].busy & pipe[5].kind = OP_COMMIT & pipe[5].res = RES_ICVFAIL);
cover "duplicate commit refused"
  !IB_SIDE | (pipe[5].busy & pipe[5].kind = OP_COMMIT & pipe[5].res = RES_DUP);
cover "hard expiry with commits outstanding"
  !IB_SIDE | (master[IB].valid & master[IB].stopped &
              exists b: bag_t do bag[b].state != B_FREE endexists);
cover "inbound event dropped on a full queue"
  !IB_SIDE | (master[IB].valid & master[IB].stopped & !master[IB].hard_rep & nsent = 0 &
              !exists b: bag_t do bag[b].state != B_FREE endexists);
cover "check in flight while a delete waits"
  !IB_SIDE | !DELETES | (cmd_state = C_DRAIN & check.busy);
cover "commit refused as stale"
  !IB_SIDE | !DELETES |
  (pipe[5].busy & pipe[5].kind = OP_COMMIT & pipe[5].res = RES_STALE & !fence);
cover "old commit held across reset"
  !IB_SIDE | !RESETS | (!reset_left & exists b: bag_t do bag[b].state != B_FREE & bag[b].prereset endexists);
