-- Policy staging, cuckoo moves, commit, drain and retire against lookups

-- PATH_GUARD false lets the move search pick a slot already on its path.
-- TABLE_CHECKS false leaves only the checks seen at the ports.
const
  PATH_GUARD: true;
  TABLE_CHECKS: true;
  NTUPLE: 2;
  NROW: 2;
  NSLOT: 2;
  NSTASH: 1;
  NPOL: 3;
  NKEY: 3;
  NENT: 7;
  MAXPOLENT: 3;
  MAXMOVE: 4;
  NLOOKUP: 1;
  NBANK: 2 * NTUPLE;
  NBANKLOC: NBANK * NROW * NSLOT;
  NLOC: NBANKLOC + NSTASH;
  NSCANROW: NBANK * NROW + 1;

type
  epoch_t: 0..1;
  prio_t: 0..1;
  pol_t: 0..NPOL - 1;
  result_t: 0..NPOL;
  key_t: 0..NKEY - 1;
  ent_t: 0..NENT - 1;
  tuple_t: 0..NTUPLE - 1;
  way_t: 0..1;
  bank_t: 0..NBANK - 1;
  row_t: 0..NROW - 1;
  loc_t: 0..NLOC - 1;
  pos_t: 0..MAXPOLENT;
  depth_t: 0..MAXMOVE;
  scan_t: 0..NSCANROW;
  lookup_t: 0..NLOOKUP - 1;
  count_t: 0..NLOC;

  cell_t: record
    ent: ent_t;
    valid: array [epoch_t] of boolean;
    prio: array [epoch_t] of prio_t;
  end;

  cmd_kind_t: enum { C_ADD, C_DEL, C_MOD, C_COMMIT, C_ABORT };
  code_t: enum { R_OK, R_NOSPACE, R_BATCHFAILED, R_NOTFOUND };

  cmd_t: record
    full: boolean;
    kind: cmd_kind_t;
    pol: pol_t;
    prio: prio_t;
  end;

  ins_state_t: enum {
    S_IDLE, S_PLACE, S_SEARCH, S_EXEC, S_ROLLBACK, S_DELETE, S_MODIFY,
    S_FLIP, S_DRAIN, S_RETIRE, S_ABORT
  };

  step_t: record
    loc: loc_t;
    cell: cell_t;
  end;

  list_t: record
    present: array [pol_t] of boolean;
    prio: array [pol_t] of prio_t;
  end;

  lookup_rec_t: record
    busy: boolean;
    key: key_t;
    epoch: epoch_t;
    expect: result_t;
  end;

var
  tbl: array [loc_t] of cell_t;

  -- pri: epoch register and drain tracking
  epoch: epoch_t;
  draining: boolean;

  -- inserter
  ins_state: ins_state_t;
  cur: cmd_t;
  pos: pos_t;
  tup: tuple_t;
  path: array [1..MAXMOVE] of step_t;
  plen: depth_t;
  freeloc: loc_t;
  ex: depth_t;
  scan: scan_t;
  failed: boolean;
  staged: boolean;

  -- messages
  cmd_msg: cmd_t;
  cpl_full: boolean;
  cpl_code: code_t;
  flip_req: boolean;
  flip_ack: boolean;
  drained_msg: boolean;

  -- host
  host_waiting: boolean;

  lookups: array [lookup_t] of lookup_rec_t;

  -- reference lists: committed (epoch E) and staged (what COMMIT makes)
  committed: list_t;
  staging: list_t;

-- static expansion, in range-to-prefix order
function ent_pol(e: ent_t): pol_t;
begin
  switch e
    case 0, 1: return 0;
    case 2, 3, 4: return 1;
    else return 2;
  endswitch;
end;

function ent_key(e: ent_t): key_t;
begin
  switch e
    case 0, 3, 5: return 0;
    case 2, 4: return 1;
    else return 2;
  endswitch;
end;

function compat(e: ent_t; t: tuple_t): boolean;
begin
  switch e
    case 0, 2, 5: return t = 0;
    case 1, 3: return true;
    else return false;
  endswitch;
end;

function pol_size(p: pol_t): pos_t;
begin
  switch p
    case 1: return 3;
    else return 2;
  endswitch;
end;

function pol_ent(p: pol_t; i: pos_t): ent_t;
begin
  switch p
    case 0: return i;
    case 1: return 2 + i;
    else return 5 + i;
  endswitch;
end;

-- keyed hash of the masked key
function key_row(t: tuple_t; w: way_t; k: key_t): row_t;
begin
  if t = 0 then
    if w = 1 & k = 2 then return 1; else return 0; endif;
  else
    switch k
      case 0: return w;
      case 1: return 1;
      else return 1 - w;
    endswitch;
  endif;
end;

-- location helpers
function is_stash(l: loc_t): boolean;
begin
  return l >= NBANKLOC;
end;

function bank_of(l: loc_t): bank_t;
begin
  return l / (NROW * NSLOT);
end;

function row_of(l: loc_t): row_t;
begin
  return (l / NSLOT) % NROW;
end;

function is_free(l: loc_t): boolean;
begin
  return isundefined(tbl[l].ent);
end;

function in_bucket(l: loc_t; b: bank_t; r: row_t): boolean;
begin
  return !is_stash(l) & bank_of(l) = b & row_of(l) = r;
end;

function bucket_has_free(b: bank_t; r: row_t): boolean;
begin
  return exists l: loc_t do in_bucket(l, b, r) & is_free(l) endexists;
end;

function first_free(b: bank_t; r: row_t): loc_t;
begin
  for l: loc_t do
    if in_bucket(l, b, r) & is_free(l) then return l; endif;
  endfor;
  error "no free slot in bucket";
end;

function legal(e: ent_t; l: loc_t): boolean;
var b: bank_t;
begin
  if is_stash(l) then return true; endif;
  b := bank_of(l);
  return compat(e, b / 2) & row_of(l) = key_row(b / 2, b % 2, ent_key(e));
end;

-- a lookup reads one bucket per bank and the whole stash
function lookup_reads(k: key_t; l: loc_t): boolean;
var b: bank_t;
begin
  if is_stash(l) then return true; endif;
  b := bank_of(l);
  return row_of(l) = key_row(b / 2, b % 2, k);
end;

function better(p: pol_t; pr: prio_t; best: result_t; best_prio: prio_t): boolean;
begin
  return best = NPOL | pr < best_prio | (pr = best_prio & p < best);
end;

function table_lookup(k: key_t; ep: epoch_t): result_t;
var best: result_t; best_prio: prio_t; p: pol_t;
begin
  best := NPOL;
  best_prio := 0;
  for l: loc_t do
    if !is_free(l) & lookup_reads(k, l) then
      if tbl[l].valid[ep] & ent_key(tbl[l].ent) = k then
        p := ent_pol(tbl[l].ent);
        if better(p, tbl[l].prio[ep], best, best_prio) then
          best := p;
          best_prio := tbl[l].prio[ep];
        endif;
      endif;
    endif;
  endfor;
  return best;
end;

function pol_matches(p: pol_t; k: key_t): boolean;
begin
  return exists i: pos_t do i < pol_size(p) & ent_key(pol_ent(p, i)) = k endexists;
end;

function list_lookup(list: list_t; k: key_t): result_t;
var best: result_t; best_prio: prio_t;
begin
  best := NPOL;
  best_prio := 0;
  for p: pol_t do
    if list.present[p] & pol_matches(p, k) then
      if better(p, list.prio[p], best, best_prio) then
        best := p;
        best_prio := list.prio[p];
      endif;
    endif;
  endfor;
  return best;
end;

function find_ent(e: ent_t; ep: epoch_t): loc_t;
begin
  for l: loc_t do
    if !is_free(l) & legal(e, l) then
      if tbl[l].ent = e & tbl[l].valid[ep] then return l; endif;
    endif;
  endfor;
  error "staged entry not found by its key";
end;

function has_ent(e: ent_t; ep: epoch_t): boolean;
begin
  return exists l: loc_t do
    !is_free(l) & legal(e, l) & tbl[l].ent = e & tbl[l].valid[ep]
  endexists;
end;

-- each listed policy has each entry exactly once per epoch
function tables_match(): boolean;
var n: array [ent_t] of array [epoch_t] of count_t; e: ent_t;
begin
  for i: ent_t do
    for ep: epoch_t do n[i][ep] := 0; endfor;
  endfor;
  for l: loc_t do
    if !is_free(l) then
      e := tbl[l].ent;
      for ep: epoch_t do
        if tbl[l].valid[ep] then n[e][ep] := n[e][ep] + 1; endif;
      endfor;
    endif;
  endfor;
  for i: ent_t do
    if n[i][epoch] != (committed.present[ent_pol(i)] ? 1 : 0) then return false; endif;
    if n[i][1 - epoch] != (staging.present[ent_pol(i)] ? 1 : 0) then return false; endif;
  endfor;
  return true;
end;

-- path helpers
function on_path(l: loc_t): boolean;
begin
  return exists i: 1..MAXMOVE do i <= plen & path[i].loc = l endexists;
end;

function alt_bank(i: depth_t): bank_t;
begin
  return 2 * tup + 1 - bank_of(path[i].loc) % 2;
end;

function alt_row(i: depth_t): row_t;
begin
  return key_row(tup, 1 - bank_of(path[i].loc) % 2, ent_key(path[i].cell.ent));
end;

function searching_bucket(l: loc_t): boolean;
var e: ent_t;
begin
  e := pol_ent(cur.pol, pos);
  if plen = 0 then
    return in_bucket(l, 2 * tup, key_row(tup, 0, ent_key(e))) |
           in_bucket(l, 2 * tup + 1, key_row(tup, 1, ent_key(e)));
  else
    return in_bucket(l, alt_bank(plen), alt_row(plen));
  endif;
end;

function end_is_free(): boolean;
begin
  return plen > 0 & bucket_has_free(alt_bank(plen), alt_row(plen));
end;

function victim_ok(l: loc_t): boolean;
begin
  return plen < MAXMOVE & !end_is_free() & searching_bucket(l) & !is_free(l) &
         (!PATH_GUARD | !on_path(l));
end;

-- completions
procedure complete(code: code_t);
begin
  if cpl_full then error "completion posted before the last was taken"; endif;
  cpl_full := true;
  cpl_code := code;
end;

procedure go_idle();
begin
  ins_state := S_IDLE;
  undefine cur;
  undefine pos;
  undefine tup;
  undefine scan;
end;

procedure new_cell(l: loc_t);
begin
  tbl[l].ent := pol_ent(cur.pol, pos);
  tbl[l].valid[epoch] := false;
  undefine tbl[l].prio[epoch];
  tbl[l].valid[1 - epoch] := true;
  tbl[l].prio[1 - epoch] := cur.prio;
end;

procedure staged_ok();
begin
  staged := true;
  switch cur.kind
    case C_ADD:
      staging.present[cur.pol] := true;
      staging.prio[cur.pol] := cur.prio;
    case C_DEL:
      staging.present[cur.pol] := false;
      undefine staging.prio[cur.pol];
    case C_MOD:
      staging.prio[cur.pol] := cur.prio;
  endswitch;
  complete(R_OK);
  go_idle();
end;

procedure advance();
begin
  pos := pos + 1;
  if pos = pol_size(cur.pol) then
    staged_ok();
  else
    ins_state := S_PLACE;
  endif;
end;

procedure to_stash();
begin
  undefine tup;
  for l: loc_t do
    if is_stash(l) & is_free(l) then
      new_cell(l);
      advance();
      return;
    endif;
  endfor;
  ins_state := S_ROLLBACK;
end;

procedure next_tuple(from: tuple_t; first: boolean);
var e: ent_t;
begin
  e := pol_ent(cur.pol, pos);
  for t: tuple_t do
    if compat(e, t) & (first | t > from) then
      tup := t;
      plen := 0;
      ins_state := S_SEARCH;
      return;
    endif;
  endfor;
  to_stash();
end;

procedure retire_cell(l: loc_t; from: epoch_t);
begin
  if !is_free(l) then
    if tbl[l].valid[from] then
      tbl[l].valid[1 - from] := true;
      tbl[l].prio[1 - from] := tbl[l].prio[from];
    else
      undefine tbl[l];
    endif;
  endif;
end;

-- one bank row per step, then the stash
procedure scan_row(from: epoch_t);
begin
  for l: loc_t do
    if scan < NSCANROW - 1 then
      if !is_stash(l) & bank_of(l) * NROW + row_of(l) = scan then retire_cell(l, from); endif;
    else
      if is_stash(l) then retire_cell(l, from); endif;
    endif;
  endfor;
  scan := scan + 1;
end;

startstate
begin
  undefine tbl;
  epoch := 0;
  draining := false;
  ins_state := S_IDLE;
  undefine cur;
  undefine pos;
  undefine tup;
  undefine path;
  plen := 0;
  undefine freeloc;
  undefine ex;
  undefine scan;
  failed := false;
  staged := false;
  undefine cmd_msg;
  cmd_msg.full := false;
  cpl_full := false;
  undefine cpl_code;
  flip_req := false;
  flip_ack := false;
  drained_msg := false;
  host_waiting := false;
  for i: lookup_t do
    undefine lookups[i];
    lookups[i].busy := false;
  endfor;
  for p: pol_t do
    committed.present[p] := false;
    staging.present[p] := false;
  endfor;
  undefine committed.prio;
  undefine staging.prio;
end;

-- host commands, one outstanding at a time; an id is reused only after its delete has retired
ruleset p: pol_t; pr: prio_t do
  rule "host ADD"
    !host_waiting & !committed.present[p] & !staging.present[p] &
    !(exists l: loc_t do !is_free(l) & ent_pol(tbl[l].ent) = p endexists)
  ==>
  begin
    cmd_msg.full := true;
    cmd_msg.kind := C_ADD;
    cmd_msg.pol := p;
    cmd_msg.prio := pr;
    host_waiting := true;
  end;

  rule "host MODIFY priority"
    !host_waiting & staging.present[p] & staging.prio[p] != pr
  ==>
  begin
    cmd_msg.full := true;
    cmd_msg.kind := C_MOD;
    cmd_msg.pol := p;
    cmd_msg.prio := pr;
    host_waiting := true;
  end;
end;

ruleset p: pol_t do
  rule "host DELETE"
    !host_waiting & staging.present[p]
  ==>
  begin
    cmd_msg.full := true;
    cmd_msg.kind := C_DEL;
    cmd_msg.pol := p;
    undefine cmd_msg.prio;
    host_waiting := true;
  end;
end;

ruleset k: cmd_kind_t do
  rule "host COMMIT or ABORT"
    !host_waiting & (k = C_COMMIT | k = C_ABORT)
  ==>
  begin
    cmd_msg.full := true;
    cmd_msg.kind := k;
    undefine cmd_msg.pol;
    undefine cmd_msg.prio;
    host_waiting := true;
  end;
end;

rule "host takes completion"
  cpl_full
==>
begin
  if !host_waiting then error "completion without a command"; endif;
  if cpl_code = R_NOTFOUND then error "delete or modify did not find a listed policy"; endif;
  host_waiting := false;
  cpl_full := false;
  undefine cpl_code;
end;

-- inserter takes a command only when idle, never during drain or retire
rule "inserter starts command"
  cmd_msg.full & ins_state = S_IDLE
==>
begin
  cur := cmd_msg;
  undefine cmd_msg;
  cmd_msg.full := false;
  switch cur.kind
    case C_ADD:
      pos := 0;
      ins_state := S_PLACE;
    case C_DEL:
      pos := 0;
      ins_state := S_DELETE;
    case C_MOD:
      pos := 0;
      ins_state := S_MODIFY;
    case C_COMMIT:
      if failed then
        complete(R_BATCHFAILED);
        go_idle();
      elsif !staged then
        complete(R_OK);
        go_idle();
      else
        flip_req := true;
        ins_state := S_FLIP;
      endif;
    case C_ABORT:
      scan := 0;
      ins_state := S_ABORT;
  endswitch;
end;

-- placement into a free slot: most specific tuple first, way 0 before way 1
procedure place_free();
var e: ent_t;
begin
  e := pol_ent(cur.pol, pos);
  for t: tuple_t do
    for w: way_t do
      if compat(e, t) & bucket_has_free(2 * t + w, key_row(t, w, ent_key(e))) then
        new_cell(first_free(2 * t + w, key_row(t, w, ent_key(e))));
        advance();
        return;
      endif;
    endfor;
  endfor;
  next_tuple(0, true);
end;

rule "place entry"
  ins_state = S_PLACE
==>
begin
  place_free();
end;

-- move path search, probing without writing
ruleset l: loc_t do
  rule "search picks victim"
    ins_state = S_SEARCH & victim_ok(l)
  ==>
  begin
    plen := plen + 1;
    path[plen].loc := l;
    path[plen].cell := tbl[l];
  end;
end;

rule "search finds free end"
  ins_state = S_SEARCH & end_is_free()
==>
begin
  freeloc := first_free(alt_bank(plen), alt_row(plen));
  ex := plen;
  ins_state := S_EXEC;
end;

rule "search gives up"
  ins_state = S_SEARCH & !end_is_free() &
  !(exists l: loc_t do victim_ok(l) endexists)
==>
begin
  undefine path;
  plen := 0;
  next_tuple(tup, false);
end;

-- the cell a move reads back against the one its search recorded
function same_cell(a: cell_t; b: cell_t): boolean;
begin
  if isundefined(a.ent) | isundefined(b.ent) then
    return isundefined(a.ent) & isundefined(b.ent);
  endif;
  if a.ent != b.ent then return false; endif;
  for ep: epoch_t do
    if a.valid[ep] != b.valid[ep] then return false; endif;
    if a.valid[ep] & a.prio[ep] != b.prio[ep] then return false; endif;
  endfor;
  return true;
end;

-- Path executed from its free end. Each move reads its slot again, as sme_ins does, and
-- writes what it finds there. The old copy is overwritten by the next move or, last, by
-- the new entry. The slot must still hold the entry the search recorded, which the path
-- rule ensures, because the target bucket was chosen for that entry.
rule "move"
  ins_state = S_EXEC
==>
var moved: cell_t;
begin
  if ex > 0 then
    moved := tbl[path[ex].loc];
    if !same_cell(moved, path[ex].cell) then
      error "a move read an entry other than the one its search recorded";
    endif;
    if ex = plen then
      tbl[freeloc] := moved;
    else
      tbl[path[ex + 1].loc] := moved;
    endif;
    ex := ex - 1;
  else
    new_cell(path[1].loc);
    undefine path;
    plen := 0;
    undefine freeloc;
    undefine ex;
    undefine tup;
    advance();
  endif;
end;

-- rollback frees the entries this command staged; moves of others stay
rule "rollback"
  ins_state = S_ROLLBACK
==>
begin
  if pos = 0 then
    failed := true;
    complete(R_NOSPACE);
    go_idle();
  else
    pos := pos - 1;
    undefine tbl[find_ent(pol_ent(cur.pol, pos), 1 - epoch)];
  endif;
end;

-- a listed policy whose entry is missing ends the command with a code
procedure not_found();
begin
  failed := true;
  complete(R_NOTFOUND);
  go_idle();
end;

rule "delete entry missing"
  ins_state = S_DELETE & !has_ent(pol_ent(cur.pol, pos), 1 - epoch)
==>
begin
  not_found();
end;

rule "modify entry missing"
  ins_state = S_MODIFY & !has_ent(pol_ent(cur.pol, pos), 1 - epoch)
==>
begin
  not_found();
end;

rule "delete entry"
  ins_state = S_DELETE & has_ent(pol_ent(cur.pol, pos), 1 - epoch)
==>
var l: loc_t;
begin
  l := find_ent(pol_ent(cur.pol, pos), 1 - epoch);
  tbl[l].valid[1 - epoch] := false;
  undefine tbl[l].prio[1 - epoch];
  pos := pos + 1;
  if pos = pol_size(cur.pol) then staged_ok(); endif;
end;

rule "modify entry priority"
  ins_state = S_MODIFY & has_ent(pol_ent(cur.pol, pos), 1 - epoch)
==>
var l: loc_t;
begin
  l := find_ent(pol_ent(cur.pol, pos), 1 - epoch);
  tbl[l].prio[1 - epoch] := cur.prio;
  pos := pos + 1;
  if pos = pol_size(cur.pol) then staged_ok(); endif;
end;

-- pri flips the epoch and tracks old-epoch lookups
rule "pri flips"
  flip_req
==>
begin
  flip_req := false;
  epoch := 1 - epoch;
  committed := staging;
  draining := true;
  flip_ack := true;
end;

rule "inserter sees flip"
  flip_ack
==>
begin
  if ins_state != S_FLIP then error "flip acknowledge not expected"; endif;
  flip_ack := false;
  staged := false;
  complete(R_OK);
  ins_state := S_DRAIN;
end;

-- flip and drain notices share one channel to the inserter, in order
rule "pri reports drained"
  draining & !flip_ack & !(exists i: lookup_t do lookups[i].busy & lookups[i].epoch != epoch endexists)
==>
begin
  draining := false;
  drained_msg := true;
end;

rule "inserter sees drained"
  drained_msg
==>
begin
  if ins_state != S_DRAIN then error "drain notice not expected"; endif;
  drained_msg := false;
  scan := 0;
  ins_state := S_RETIRE;
end;

rule "retire row"
  ins_state = S_RETIRE
==>
begin
  scan_row(epoch);
  if scan = NSCANROW then go_idle(); endif;
end;

rule "abort row"
  ins_state = S_ABORT
==>
begin
  scan_row(epoch);
  if scan = NSCANROW then
    failed := false;
    staged := false;
    staging := committed;
    complete(R_OK);
    go_idle();
  endif;
end;

-- lookups take the epoch at acceptance and read every bank and the stash at once
ruleset i: lookup_t; k: key_t do
  rule "lookup accepted"
    !lookups[i].busy
  ==>
  begin
    lookups[i].busy := true;
    lookups[i].key := k;
    lookups[i].epoch := epoch;
    lookups[i].expect := list_lookup(committed, k);
  end;
end;

ruleset i: lookup_t do
  rule "lookup reads tables"
    lookups[i].busy
  ==>
  begin
    assert table_lookup(lookups[i].key, lookups[i].epoch) = lookups[i].expect
      "lookup differs from the list committed when it was accepted";
    undefine lookups[i];
    lookups[i].busy := false;
  end;
end;

-- between commands the tables hold exactly the two lists
invariant "tables match the lists"
  TABLE_CHECKS & ins_state = S_IDLE -> tables_match();

invariant "entries sit where their key reaches them"
  TABLE_CHECKS ->
  forall l: loc_t do is_free(l) | legal(tbl[l].ent, l) endforall;

invariant "priorities match the lists"
  TABLE_CHECKS & ins_state = S_IDLE ->
  forall l: loc_t do
    is_free(l) |
    ((!tbl[l].valid[epoch] | !committed.present[ent_pol(tbl[l].ent)] |
      tbl[l].prio[epoch] = committed.prio[ent_pol(tbl[l].ent)]) &
     (!tbl[l].valid[1 - epoch] | !staging.present[ent_pol(tbl[l].ent)] |
      tbl[l].prio[1 - epoch] = staging.prio[ent_pol(tbl[l].ent)]))
  endforall;

invariant "nothing left over after retire or abort"
  TABLE_CHECKS & ins_state = S_IDLE & !staged ->
  forall l: loc_t do
    is_free(l) |
    (tbl[l].valid[epoch] & tbl[l].valid[1 - epoch] & tbl[l].prio[epoch] = tbl[l].prio[1 - epoch])
  endforall;

liveness "every command completes" !host_waiting;
liveness "inserter returns to idle" ins_state = S_IDLE;

cover "lookup in flight across a flip"
  exists i: lookup_t do lookups[i].busy & lookups[i].epoch != epoch endexists;
cover "lookup during a move" ins_state = S_EXEC & lookups[0].busy;
cover "move path at the bound" ins_state = S_EXEC & plen = MAXMOVE;
cover "rollback after a placed entry" ins_state = S_ROLLBACK & pos > 0;
cover "commit refused" cpl_full & cpl_code = R_BATCHFAILED;
cover "empty commit"
  ins_state = S_IDLE & cmd_msg.full & cmd_msg.kind = C_COMMIT & !staged & !failed;
cover "retire under lookups" ins_state = S_RETIRE & lookups[0].busy;
cover "entry in the second tuple"
  exists l: loc_t do !is_stash(l) & bank_of(l) >= 2 & !is_free(l) endexists;
cover "stash full"
  forall l: loc_t do !is_stash(l) | !is_free(l) endforall;
