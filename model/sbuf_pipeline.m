const
  NumPairs: 2;
  NumWays: 4;
  NumTags: 2;
  NumBytes: 2;
  MaxWrites: 3;
  MaxReads: 1;
  MaxFaults: 1;
  MaxHist: 6;
  -- each false leaves one rule of the buffer out
  FwdWaitsFlush: true;
  FirstFlushMarks: true;
  DiscardCancelsFlush: true;
  CommitWaitsAllFlushes: true;
  HeldDropsOnAlloc: true;
  HeldDropsOnFree: true;
  -- pairs that look ahead
  AheadPairs: 1;

type
  pair_t: 0..NumPairs-1;
  way_t: 0..NumWays-1;
  tag_t: 0..NumTags-1;
  byte_t: 0..NumBytes-1;
  val_t: 0..3;
  ep_t: 0..3;
  slot_t: 0..1;
  hist_t: 0..MaxHist-1;
  wst_t: enum { WayFree, WayOpen, WayCommitted, WayDraining, WayFreeWait };

  bytes_s: record
    data: array [byte_t] of val_t;
    mask: array [byte_t] of boolean;
  end;

  way_s: record
    st: wst_t;
    owner: pair_t;
    ep: ep_t;
    tag: tag_t;
    same: array [way_t] of boolean;
    older: array [way_t] of boolean;
    pin: boolean;
    written: boolean;
  end;

  gather_s: record
    valid: boolean;
    way: way_t;
    tag: tag_t;
    ep: ep_t;
    fresh: boolean;
    line: bytes_s;
  end;

  flush_s: record
    valid: boolean;
    pair: pair_t;
    way: way_t;
    tag: tag_t;
    ep: ep_t;
    fresh: boolean;
    line: bytes_s;
  end;

  pw_s: record
    valid: boolean;
    tag: tag_t;
    byte: byte_t;
    val: val_t;
    ep: ep_t;
  end;

  -- lookahead result held for one line
  hold_s: record
    valid: boolean;
    tag: tag_t;
    ep: ep_t;
    hit: boolean;
    way: way_t;
    same: array [way_t] of boolean;
  end;

  pstate_s: record
    oe: ep_t;
    closing: boolean;
    pw: pw_s;
    refused: boolean;
    g: gather_s;
    h: hold_s;
    writes: 0..MaxWrites;
    shadow: array [slot_t] of array [tag_t] of array [byte_t] of val_t;
  end;

var
  way: array [way_t] of way_s;
  bank: array [way_t] of bytes_s;
  ps: array [pair_t] of pstate_s;

  -- flush read-modify-write, read then write stage
  f_rd: flush_s;
  f_wr: flush_s;
  rr: pair_t;

  -- drain: one line in flight
  dr_valid: boolean;
  dr_way: way_t;
  dr_tag: tag_t;
  dr_line: bytes_s;

  -- fwd: one read in flight
  fw_valid: boolean;
  fw_pair: pair_t;
  fw_tag: tag_t;
  fw_ov: bytes_s;
  fw_exp: array [byte_t] of val_t;
  fw_own: array [byte_t] of boolean;
  fw_hist: array [hist_t] of array [byte_t] of val_t;
  fw_nhist: 0..MaxHist;
  fw_stale: boolean;
  reads: 0..MaxReads;
  faults: 0..MaxFaults;
  finished: boolean;

  mem: array [tag_t] of array [byte_t] of val_t;
  golden: array [tag_t] of array [byte_t] of val_t;

-- pair 0 can fill three ways, pair 1 writes once
function max_writes(p: pair_t): 0..MaxWrites;
begin
  if p = 0 then return MaxWrites; else return 1; endif;
end;

function slot(e: ep_t): slot_t;
begin
  return e % 2;
end;

function open_line(p: pair_t; t: tag_t; e: ep_t): boolean;
begin
  return exists w: way_t do
    way[w].st = WayOpen & way[w].owner = p & way[w].tag = t & way[w].ep = e
  endexists;
end;

-- ways that stay free or committed for pairs holding no uncommitted line
function set_rule_ok(p: pair_t): boolean;
var
  spare: 0..NumWays;
  need: 0..NumPairs;
begin
  spare := 0;
  need := 0;
  for w: way_t do
    if way[w].st != WayOpen then spare := spare + 1; endif;
  endfor;
  for q: pair_t do
    if q != p & !(exists w: way_t do way[w].st = WayOpen & way[w].owner = q endexists) then
      need := need + 1;
    endif;
  endfor;
  return spare >= need + 1;
end;

function flush_busy(p: pair_t): boolean;
begin
  return (f_rd.valid & f_rd.pair = p) | (f_wr.valid & f_wr.pair = p);
end;

function flush_epoch(p: pair_t; e: ep_t): boolean;
begin
  return (f_rd.valid & f_rd.pair = p & f_rd.ep = e) | (f_wr.valid & f_wr.pair = p & f_wr.ep = e);
end;

function flush_tag(t: tag_t): boolean;
begin
  return (f_rd.valid & f_rd.tag = t) | (f_wr.valid & f_wr.tag = t);
end;

function older_count(w: way_t): 0..NumWays;
var
  n: 0..NumWays;
begin
  n := 0;
  for v: way_t do
    if way[w].older[v] then n := n + 1; endif;
  endfor;
  return n;
end;

procedure clear_way(w: way_t);
begin
  way[w].st := WayFree;
  undefine way[w].owner;
  undefine way[w].ep;
  undefine way[w].tag;
  for v: way_t do
    way[w].same[v] := false;
    way[w].older[v] := false;
    way[v].same[w] := false;
    way[v].older[w] := false;
  endfor;
  way[w].pin := false;
  way[w].written := false;
end;

procedure clear_hold(p: pair_t);
begin
  ps[p].h.valid := false;
  undefine ps[p].h.tag;
  undefine ps[p].h.ep;
  ps[p].h.hit := false;
  undefine ps[p].h.way;
  for v: way_t do ps[p].h.same[v] := false; endfor;
end;

-- anything that changes the set drops every held result
procedure drop_holds();
begin
  for q: pair_t do clear_hold(q); endfor;
end;

procedure free_way(w: way_t);
begin
  clear_way(w);
  if HeldDropsOnFree then drop_holds(); endif;
end;

procedure clear_slot(p: pair_t; s: slot_t);
begin
  for t: tag_t do for b: byte_t do undefine ps[p].shadow[s][t][b]; endfor; endfor;
end;

procedure clear_gather(p: pair_t);
begin
  ps[p].g.valid := false;
  undefine ps[p].g.way;
  undefine ps[p].g.tag;
  undefine ps[p].g.ep;
  ps[p].g.fresh := false;
  for b: byte_t do
    undefine ps[p].g.line.data[b];
    ps[p].g.line.mask[b] := false;
  endfor;
end;

procedure clear_flush(var f: flush_s);
begin
  f.valid := false;
  undefine f.pair;
  undefine f.way;
  undefine f.tag;
  undefine f.ep;
  f.fresh := false;
  for b: byte_t do
    undefine f.line.data[b];
    f.line.mask[b] := false;
  endfor;
end;

-- one clock: pipeline stages in hardware order, then one outside event
procedure clock();
var
  p: pair_t;
  hit: boolean;
  done: boolean;
  stall: boolean;
  pick: way_t;
begin
  done := false;
  -- flush write stage, a read of the same bank waits a cycle
  stall := f_rd.valid & f_wr.valid & f_rd.way = f_wr.way;
  if f_wr.valid then
    for b: byte_t do
      if f_wr.line.mask[b] then
        bank[f_wr.way].data[b] := f_wr.line.data[b];
      else
        undefine bank[f_wr.way].data[b];
      endif;
      bank[f_wr.way].mask[b] := f_wr.line.mask[b];
    endfor;
    if FirstFlushMarks then way[f_wr.way].written := true; endif;
    clear_flush(f_wr);
  endif;

  -- flush read stage merges the gather over the bank line
  if f_rd.valid & !stall then
    f_wr := f_rd;
    if !f_rd.fresh then
      for b: byte_t do
        if !f_rd.line.mask[b] & bank[f_rd.way].mask[b] then
          f_wr.line.data[b] := bank[f_rd.way].data[b];
          f_wr.line.mask[b] := true;
        endif;
      endfor;
    endif;
    clear_flush(f_rd);
  endif;

  -- gather merge
  for q: pair_t do
    if ps[q].pw.valid & ps[q].g.valid & ps[q].g.tag = ps[q].pw.tag & ps[q].g.ep = ps[q].pw.ep then
      ps[q].g.line.data[ps[q].pw.byte] := ps[q].pw.val;
      ps[q].g.line.mask[ps[q].pw.byte] := true;
      ps[q].shadow[slot(ps[q].pw.ep)][ps[q].pw.tag][ps[q].pw.byte] := ps[q].pw.val;
      ps[q].pw.valid := false;
      undefine ps[q].pw.tag;
      undefine ps[q].pw.byte;
      undefine ps[q].pw.val;
      undefine ps[q].pw.ep;
    endif;
  endfor;

  -- lookup and allocate, one pair per cycle in round robin; a held result needs no lookup
  for q: pair_t do
    if !done & ps[q].pw.valid & ps[q].h.valid & ps[q].h.tag = ps[q].pw.tag &
       ps[q].h.ep = ps[q].pw.ep &
       !(ps[q].g.valid & ps[q].g.tag = ps[q].pw.tag & ps[q].g.ep = ps[q].pw.ep) &
       !f_rd.valid then
      done := true;
      pick := ps[q].h.way;
      if ps[q].h.hit then
        if !(way[pick].st = WayOpen & way[pick].owner = q & way[pick].tag = ps[q].pw.tag &
             way[pick].ep = ps[q].pw.ep) then
          error "held hit names no open line of the pair";
        endif;
      else
        if way[pick].st != WayFree then error "held way no longer free"; endif;
        if !set_rule_ok(q) then error "held allocation breaks the set rule"; endif;
        way[pick].st := WayOpen;
        way[pick].owner := q;
        way[pick].ep := ps[q].pw.ep;
        way[pick].tag := ps[q].pw.tag;
        way[pick].written := false;
        for v: way_t do
          if ps[q].h.same[v] then
            way[pick].same[v] := true;
            way[v].same[pick] := true;
          endif;
        endfor;
      endif;
      if ps[q].g.valid then
        f_rd.valid := true;
        f_rd.pair := q;
        f_rd.way := ps[q].g.way;
        f_rd.tag := ps[q].g.tag;
        f_rd.ep := ps[q].g.ep;
        f_rd.fresh := ps[q].g.fresh;
        f_rd.line := ps[q].g.line;
      endif;
      clear_gather(q);
      ps[q].g.valid := true;
      ps[q].g.way := pick;
      ps[q].g.tag := ps[q].pw.tag;
      ps[q].g.ep := ps[q].pw.ep;
      ps[q].g.fresh := !ps[q].h.hit;
      ps[q].refused := false;
      if !ps[q].h.hit & HeldDropsOnAlloc then drop_holds(); endif;
      clear_hold(q);
    endif;
  endfor;

  for i: pair_t do
    p := (rr + i) % NumPairs;
    if !done & ps[p].pw.valid &
       !(ps[p].g.valid & ps[p].g.tag = ps[p].pw.tag & ps[p].g.ep = ps[p].pw.ep) &
       !f_rd.valid then
      done := true;
      rr := (p + 1) % NumPairs;
      hit := false;
      undefine pick;
      for w: way_t do
        if !hit & way[w].st = WayOpen & way[w].owner = p & way[w].tag = ps[p].pw.tag &
           way[w].ep = ps[p].pw.ep then
          hit := true;
          pick := w;
        endif;
      endfor;
      if !hit & set_rule_ok(p) then
        for w: way_t do
          if isundefined(pick) & way[w].st = WayFree then pick := w; endif;
        endfor;
      endif;
      if isundefined(pick) then
        ps[p].refused := true;
        drop_holds();
      else
        ps[p].refused := false;
        if !hit then
          if HeldDropsOnAlloc then drop_holds(); endif;
          way[pick].st := WayOpen;
          way[pick].owner := p;
          way[pick].ep := ps[p].pw.ep;
          way[pick].tag := ps[p].pw.tag;
          way[pick].written := false;
          for v: way_t do
            if v != pick & way[v].st != WayFree & way[v].tag = ps[p].pw.tag then
              way[pick].same[v] := true;
              way[v].same[pick] := true;
            endif;
          endfor;
        endif;
        if ps[p].g.valid then
          f_rd.valid := true;
          f_rd.pair := p;
          f_rd.way := ps[p].g.way;
          f_rd.tag := ps[p].g.tag;
          f_rd.ep := ps[p].g.ep;
          f_rd.fresh := ps[p].g.fresh;
          f_rd.line := ps[p].g.line;
        endif;
        clear_gather(p);
        ps[p].g.valid := true;
        ps[p].g.way := pick;
        ps[p].g.tag := ps[p].pw.tag;
        ps[p].g.ep := ps[p].pw.ep;
        ps[p].g.fresh := !hit;
      endif;
    endif;
  endfor;
end;

-- flash commit of the pair's closing epoch
procedure commit(p: pair_t);
var
  e: ep_t;
begin
  e := (ps[p].oe + 3) % 4;
  drop_holds();
  for w: way_t do
    if way[w].st = WayOpen & way[w].owner = p & way[w].ep = e then
      way[w].st := WayCommitted;
      for v: way_t do
        way[w].older[v] := way[w].same[v] &
          (way[v].st = WayCommitted | way[v].st = WayDraining | way[v].st = WayFreeWait);
      endfor;
    endif;
  endfor;
  for t: tag_t do
    for b: byte_t do
      if !isundefined(ps[p].shadow[slot(e)][t][b]) then
        golden[t][b] := ps[p].shadow[slot(e)][t][b];
      endif;
    endfor;
  endfor;
  clear_slot(p, slot(e));
  ps[p].closing := false;
  if fw_valid then
    assert fw_nhist < MaxHist "history of committed images too short";
    for b: byte_t do fw_hist[fw_nhist][b] := golden[fw_tag][b]; endfor;
    fw_nhist := fw_nhist + 1;
  endif;
end;

procedure discard(p: pair_t);
begin
  drop_holds();
  for w: way_t do
    if way[w].st = WayOpen & way[w].owner = p then clear_way(w); endif;
  endfor;
  clear_gather(p);
  ps[p].pw.valid := false;
  undefine ps[p].pw.tag;
  undefine ps[p].pw.byte;
  undefine ps[p].pw.val;
  undefine ps[p].pw.ep;
  ps[p].refused := false;
  clear_slot(p, 0);
  clear_slot(p, 1);
  if ps[p].closing then
    ps[p].oe := (ps[p].oe + 3) % 4;
    ps[p].closing := false;
  endif;
  if DiscardCancelsFlush then
    if f_rd.valid & f_rd.pair = p then clear_flush(f_rd); endif;
    if f_wr.valid & f_wr.pair = p then clear_flush(f_wr); endif;
  endif;
  if fw_valid & fw_pair = p then fw_stale := true; endif;
end;

procedure release(w: way_t);
begin
  if way[w].pin then
    way[w].st := WayFreeWait;
  else
    free_way(w);
  endif;
end;

ruleset p: pair_t do

  -- the byte alternates with each write of a pair, the tag is free
  ruleset t: tag_t do
    rule "write presented"
      !ps[p].pw.valid & ps[p].writes < max_writes(p) & !(fw_valid & fw_pair = p)
    ==>
    begin
      ps[p].writes := ps[p].writes + 1;
      ps[p].pw.valid := true;
      ps[p].pw.tag := t;
      ps[p].pw.byte := (ps[p].writes + p) % NumBytes;
      ps[p].pw.val := (ps[p].writes % 2) + 2 * p;
      ps[p].pw.ep := ps[p].oe;
      clock();
    end;
  endruleset;

  -- main-core marker: the open epoch closes and the gather is flushed if it holds it.
  -- a write is presented to the buffer only below the limit, so a marker finds none
  -- unless it was refused
  rule "marker"
    !ps[p].closing & (ps[p].g.valid | open_line(p, 0, ps[p].oe) | open_line(p, 1, ps[p].oe)) &
    (!ps[p].pw.valid | ps[p].refused) &
    !f_rd.valid
  ==>
  begin
    if ps[p].g.valid & ps[p].g.ep = ps[p].oe then
      f_rd.valid := true;
      f_rd.pair := p;
      f_rd.way := ps[p].g.way;
      f_rd.tag := ps[p].g.tag;
      f_rd.ep := ps[p].g.ep;
      f_rd.fresh := ps[p].g.fresh;
      f_rd.line := ps[p].g.line;
      clear_gather(p);
    endif;
    ps[p].closing := true;
    ps[p].oe := (ps[p].oe + 1) % 4;
    -- a presented write follows the core's epoch until it is accepted
    if ps[p].pw.valid then ps[p].pw.ep := ps[p].oe; endif;
    clock();
  end;

  -- commit waits while the gather or a flush still holds the closing epoch
  rule "commit"
    ps[p].closing &
    !(ps[p].g.valid & ps[p].g.ep = (ps[p].oe + 3) % 4) &
    (CommitWaitsAllFlushes | !(f_rd.valid & f_rd.pair = p & ps[p].g.valid = false & f_rd.ep = (ps[p].oe + 3) % 4)) &
    (!CommitWaitsAllFlushes | !flush_epoch(p, (ps[p].oe + 3) % 4))
  ==>
  begin
    commit(p);
    clock();
  end;

  rule "mismatch"
    faults < MaxFaults & (ps[p].closing | ps[p].g.valid | ps[p].pw.valid)
  ==>
  begin
    faults := faults + 1;
    discard(p);
    clock();
  end;

  -- drain picks a committed line whose older copies are freed
  ruleset w: way_t do
    rule "drain pick"
      !dr_valid & way[w].st = WayCommitted & way[w].owner = p &
      !(exists v: way_t do way[w].older[v] endexists)
    ==>
    begin
      way[w].st := WayDraining;
      dr_valid := true;
      dr_way := w;
      dr_tag := way[w].tag;
      dr_line := bank[w];
      clock();
    end;
  endruleset;

  -- lookahead for another line of the gather's epoch, in a cycle that no presented write needs
  ruleset t: tag_t do
    rule "lookahead"
      p < AheadPairs & ps[p].g.valid & !ps[p].h.valid & t != ps[p].g.tag &
      !(exists q: pair_t do
          ps[q].pw.valid & !(ps[q].g.valid & ps[q].g.tag = ps[q].pw.tag & ps[q].g.ep = ps[q].pw.ep)
        endexists)
    ==>
    var
      hit: boolean;
      pick: way_t;
    begin
      hit := false;
      undefine pick;
      for w: way_t do
        if !hit & way[w].st = WayOpen & way[w].owner = p & way[w].tag = t &
           way[w].ep = ps[p].g.ep then
          hit := true;
          pick := w;
        endif;
      endfor;
      if !hit & set_rule_ok(p) then
        for w: way_t do
          if isundefined(pick) & way[w].st = WayFree then pick := w; endif;
        endfor;
      endif;
      -- a refusal is not held
      if !isundefined(pick) then
        ps[p].h.valid := true;
        ps[p].h.tag := t;
        ps[p].h.ep := ps[p].g.ep;
        ps[p].h.hit := hit;
        ps[p].h.way := pick;
        for v: way_t do
          ps[p].h.same[v] := !hit & v != pick & way[v].st != WayFree & way[v].tag = t;
        endfor;
      endif;
      clock();
    end;
  endruleset;

  -- fwd lookup and overlay of the reader's view
  ruleset t: tag_t do
    rule "fwd lookup"
      !fw_valid & reads < MaxReads & !ps[p].pw.valid & (!FwdWaitsFlush | !flush_tag(t))
    ==>
    var
      ov: bytes_s;
    begin
      reads := reads + 1;
      for b: byte_t do ov.mask[b] := false; endfor;

      -- committed lines oldest first
      for n: 0..NumWays-1 do
        for w: way_t do
          if (way[w].st = WayCommitted | way[w].st = WayDraining | way[w].st = WayFreeWait) &
             way[w].tag = t & older_count(w) = n then
            for b: byte_t do
              if bank[w].mask[b] then ov.data[b] := bank[w].data[b]; ov.mask[b] := true; endif;
            endfor;
            way[w].pin := true;
          endif;
        endfor;
      endfor;

      -- own open lines, older epoch first
      for n: 0..1 do
        for w: way_t do
          if way[w].st = WayOpen & way[w].owner = p & way[w].tag = t &
             way[w].ep = (ps[p].oe + 3 + n) % 4 & (way[w].written | !FirstFlushMarks) then
            for b: byte_t do
              if bank[w].mask[b] then ov.data[b] := bank[w].data[b]; ov.mask[b] := true; endif;
            endfor;
            way[w].pin := true;
          endif;
        endfor;
      endfor;

      -- gather register last
      if ps[p].g.valid & ps[p].g.tag = t then
        for b: byte_t do
          if ps[p].g.line.mask[b] then ov.data[b] := ps[p].g.line.data[b]; ov.mask[b] := true; endif;
        endfor;
      endif;

      fw_valid := true;
      fw_pair := p;
      fw_tag := t;
      fw_ov := ov;
      fw_nhist := 1;
      for b: byte_t do
        fw_own[b] := true;
        if !isundefined(ps[p].shadow[slot(ps[p].oe)][t][b]) then
          fw_exp[b] := ps[p].shadow[slot(ps[p].oe)][t][b];
        elsif ps[p].closing & !isundefined(ps[p].shadow[slot((ps[p].oe + 3) % 4)][t][b]) then
          fw_exp[b] := ps[p].shadow[slot((ps[p].oe + 3) % 4)][t][b];
        else
          fw_own[b] := false;
        endif;
        fw_hist[0][b] := golden[t][b];
      endfor;
      clock();
    end;
  endruleset;

endruleset;

rule "clock"
  true
==>
begin
  clock();
end;

-- drain write response frees the line
rule "drain response"
  dr_valid
==>
begin
  for b: byte_t do
    if dr_line.mask[b] then mem[dr_tag][b] := dr_line.data[b]; endif;
  endfor;
  if way[dr_way].st != WayDraining then error "write response for a line not draining"; endif;
  release(dr_way);
  dr_valid := false;
  undefine dr_way;
  undefine dr_tag;
  for b: byte_t do undefine dr_line.data[b]; dr_line.mask[b] := false; endfor;
  clock();
end;

-- memory read returns, overlay merged over memory, lines unpinned
rule "fwd return"
  fw_valid
==>
var
  got: val_t;
  ok: boolean;
  match: boolean;
begin
  -- own bytes exactly, the rest from one committed image since the lookup
  ok := false;
  for j: hist_t do
    if j < fw_nhist then
      match := true;
      for b: byte_t do
        if fw_ov.mask[b] then got := fw_ov.data[b]; else got := mem[fw_tag][b]; endif;
        if fw_own[b] then
          if got != fw_exp[b] then match := false; endif;
        else
          if got != fw_hist[j][b] then match := false; endif;
        endif;
      endfor;
      if match then ok := true; endif;
    endif;
  endfor;
  if !fw_stale & !ok then error "fwd read returned a wrong byte"; endif;
  for w: way_t do
    if way[w].pin then
      way[w].pin := false;
      if way[w].st = WayFreeWait then free_way(w); endif;
    endif;
  endfor;
  fw_valid := false;
  fw_stale := false;
  undefine fw_pair;
  undefine fw_tag;
  for b: byte_t do
    undefine fw_ov.data[b];
    fw_ov.mask[b] := false;
    undefine fw_exp[b];
    fw_own[b] := false;
    for j: hist_t do undefine fw_hist[j][b]; endfor;
  endfor;
  fw_nhist := 0;
  clock();
end;

startstate
begin
  for w: way_t do
    clear_way(w);
    for b: byte_t do
      bank[w].data[b] := 0;
      bank[w].mask[b] := false;
    endfor;
  endfor;
  for p: pair_t do
    ps[p].oe := 0;
    ps[p].closing := false;
    ps[p].pw.valid := false;
    ps[p].refused := false;
    clear_gather(p);
    clear_hold(p);
    ps[p].writes := 0;
  endfor;
  clear_flush(f_rd);
  clear_flush(f_wr);
  rr := 0;
  dr_valid := false;
  fw_valid := false;
  fw_stale := false;
  for b: byte_t do fw_ov.mask[b] := false; dr_line.mask[b] := false; endfor;
  fw_stale := false;
  finished := false;
  fw_nhist := 0;
  for b: byte_t do fw_own[b] := false; endfor;
  reads := 0;
  faults := 0;
  for t: tag_t do for b: byte_t do
    mem[t][b] := 0;
    golden[t][b] := 0;
  endfor; endfor;
end;

-- properties
invariant "an open line belongs to an uncommitted epoch of its owner"
  forall w: way_t do
    way[w].st != WayOpen |
    way[w].ep = ps[way[w].owner].oe |
    (ps[way[w].owner].closing & way[w].ep = (ps[way[w].owner].oe + 3) % 4)
  endforall;

invariant "same-tag masks are symmetric and name live ways"
  forall w: way_t do forall v: way_t do
    (way[w].same[v] = way[v].same[w]) &
    (!way[w].same[v] | (way[w].st != WayFree & way[v].st != WayFree & way[w].tag = way[v].tag))
  endforall endforall;

invariant "same-tag masks name every live copy"
  forall w: way_t do forall v: way_t do
    w = v | way[w].st = WayFree | way[v].st = WayFree | way[w].tag != way[v].tag | way[w].same[v]
  endforall endforall;

invariant "a gather register names an open line of its pair"
  forall p: pair_t do
    !ps[p].g.valid |
    (way[ps[p].g.way].st = WayOpen & way[ps[p].g.way].owner = p & way[ps[p].g.way].tag = ps[p].g.tag)
  endforall;

invariant "memory matches the committed image once the buffer is empty"
  (exists w: way_t do way[w].st != WayFree endexists) | dr_valid |
  (forall t: tag_t do forall b: byte_t do mem[t][b] = golden[t][b] endforall endforall);

function quiet(): boolean;
begin
  return forall p: pair_t do !ps[p].pw.valid & !ps[p].closing & !ps[p].g.valid & ps[p].writes = max_writes(p) endforall &
    reads = MaxReads &
    !f_rd.valid & !f_wr.valid & !dr_valid & !fw_valid &
    forall w: way_t do way[w].st = WayFree endforall;
end;

-- a quiet end state toggles this bit so that stutter detection finds only real deadlocks
rule "quiet"
  quiet()
==>
begin
  finished := !finished;
end;
