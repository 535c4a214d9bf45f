const
  NumPairs: 2;
  MaxLen: 4;
  Budget: 2;
  Margin: 1;
  SkewDepth: 1;
  ResDepth: 1;
  MaxFaults: 2;
  MaxRefusals: 1;
  MaxRetries: 3;
  -- true keys the interrupt log by epoch number, which loses interrupts on replay
  IrqLogByEpoch: false;

type
  pair_t: 0..NumPairs-1;
  cnt_t: 0..MaxLen;
  wide_t: 0..MaxLen+Budget+Margin;
  ep_t: 0..MaxLen+2;
  val_t: 0..3;
  kind_t: enum { KStore, KDevRead, KEnd };
  core_t: enum { Main, Checker };
  cst_t: enum { Run, WaitIo, WaitLimit, Halted };
  line_t: enum { LineNone, LineOpen, LineCommitted, LineDraining };
  log_t: enum { LogNone, LogPending, LogDone };

  core_s: record
    st: cst_t;
    pc: cnt_t;
    ep: ep_t;
    fault: boolean;
    trapped: boolean;
    irq_at: cnt_t;
  end;

  item_s: record
    kind: kind_t;
    pc: cnt_t;
    ep: ep_t;
    bad: boolean;
  end;

  result_s: record
    ok: boolean;
    ep: ep_t;
  end;

  marker_s: record
    valid: boolean;
    cnt: cnt_t;
    ep: ep_t;
    bad: boolean;
    trapped: boolean;
  end;

  iorsp_s: record
    valid: boolean;
    val: val_t;
    gen: boolean;
  end;

  pair_s: record
    core: array [core_t] of core_s;
    marker: array [core_t] of marker_s;

    -- epoch unit
    cn: ep_t;
    cp: cnt_t;
    ck_trapped: boolean;
    endc: array [ep_t] of cnt_t;
    front: array [ep_t] of boolean;
    seen_main: array [ep_t] of boolean;
    seen_chk: array [ep_t] of boolean;
    sig_bad: array [ep_t] of boolean;
    tr_main: array [ep_t] of boolean;
    tr_chk: array [ep_t] of boolean;
    pend: array [ep_t] of 0..MaxLen;
    halted: boolean;
    gen: boolean;
    fail_cp: cnt_t;
    retries: 0..MaxRetries;
    fenced: boolean;

    -- compare
    skew: array [0..SkewDepth-1] of item_s;
    nskew: 0..SkewDepth;
    res: array [0..ResDepth-1] of result_s;
    nres: 0..ResDepth;

    -- store buffer
    line: array [cnt_t] of line_t;
    line_bad: array [cnt_t] of boolean;
    line_ep: array [cnt_t] of ep_t;

    -- i/o
    io_valid: boolean;
    io_pc: cnt_t;
    io_bad: boolean;
    io_checked: boolean;
    log_st: log_t;
    log_pc: cnt_t;
    log_val: val_t;
    log_gen: boolean;
    rsp: iorsp_s;
    repl_valid: boolean;
    repl_val: val_t;
    dev_val: val_t;
    dev_reads: 0..2;
    first_val: val_t;

    -- interrupts
    irq_arrived: boolean;
    irq_pend: boolean;
    ilog_valid: boolean;
    ilog_cnt: cnt_t;
    ilog_tag: ep_t;
    ilog_taken: ep_t;
    first_take: cnt_t;
  end;

var
  pr: array [pair_t] of pair_s;
  faults: 0..MaxFaults;
  refusals: 0..MaxRefusals;
  finished: boolean;

  -- drain and device channels
  mw_valid: boolean;
  mw_pair: pair_t;
  mw_pc: cnt_t;
  mb_valid: boolean;
  mb_pair: pair_t;
  mb_pc: cnt_t;
  dq_valid: boolean;
  dq_pair: pair_t;
  dq_bad: boolean;
  dr_valid: boolean;
  dr_pair: pair_t;
  dr_val: val_t;
  drained: array [pair_t] of array [cnt_t] of 0..2;

-- programs
function plen(p: pair_t): cnt_t;
begin
  if p = 0 then return 4; else return 1; endif;
end;

function kind(p: pair_t; pc: cnt_t): kind_t;
begin
  if pc >= plen(p) then return KEnd; endif;
  if p = 0 & pc = 1 then return KDevRead; endif;
  return KStore;
end;

function start(p: pair_t; e: ep_t): cnt_t;
begin
  if e = pr[p].cn + 1 then return pr[p].cp; endif;
  return pr[p].endc[e - 1];
end;

function undrained(p: pair_t): boolean;
begin
  for i: cnt_t do
    if pr[p].line[i] = LineCommitted | pr[p].line[i] = LineDraining then
      return true;
    endif;
  endfor;
  return false;
end;

function min(a: wide_t; b: wide_t): wide_t;
begin
  if a < b then return a; else return b; endif;
end;

function max(a: wide_t; b: wide_t): wide_t;
begin
  if a > b then return a; else return b; endif;
end;

-- a close in front waits until the checker has taken an interrupt due at that count
function front_ok(p: pair_t): boolean;
begin
  return isundefined(pr[p].core[Checker].irq_at) |
         pr[p].core[Checker].irq_at != pr[p].core[Main].pc;
end;

procedure clear_epoch(p: pair_t; e: ep_t);
begin
  undefine pr[p].endc[e];
  pr[p].front[e] := false;
  pr[p].seen_main[e] := false;
  pr[p].seen_chk[e] := false;
  pr[p].sig_bad[e] := false;
  pr[p].tr_main[e] := false;
  pr[p].tr_chk[e] := false;
  pr[p].pend[e] := 0;
end;

procedure push_result(p: pair_t; ok: boolean; e: ep_t);
begin
  assert pr[p].nres < ResDepth "result queue overflow";
  pr[p].res[pr[p].nres].ok := ok;
  pr[p].res[pr[p].nres].ep := e;
  pr[p].nres := pr[p].nres + 1;
end;

-- rollback of pair p
procedure rollback(p: pair_t);
begin
  pr[p].halted := true;
  pr[p].gen := !pr[p].gen;

  -- same epoch failing again
  if !isundefined(pr[p].fail_cp) & pr[p].fail_cp = pr[p].cp then
    if pr[p].retries < MaxRetries then pr[p].retries := pr[p].retries + 1; endif;
  else
    pr[p].fail_cp := pr[p].cp;
    pr[p].retries := 1;
  endif;
  if pr[p].retries = MaxRetries then pr[p].fenced := true; endif;

  -- discard every uncommitted epoch
  for i: cnt_t do
    if pr[p].line[i] = LineOpen then
      pr[p].line[i] := LineNone;
      pr[p].line_bad[i] := false;
      undefine pr[p].line_ep[i];
    endif;
  endfor;
  for e: ep_t do
    if e > pr[p].cn + 1 then clear_epoch(p, e); endif;
  endfor;
  pr[p].seen_main[pr[p].cn + 1] := false;
  pr[p].seen_chk[pr[p].cn + 1] := false;
  pr[p].sig_bad[pr[p].cn + 1] := false;
  pr[p].tr_main[pr[p].cn + 1] := false;
  pr[p].tr_chk[pr[p].cn + 1] := false;
  pr[p].pend[pr[p].cn + 1] := 0;
  pr[p].nskew := 0;
  for i: 0..SkewDepth-1 do undefine pr[p].skew[i]; endfor;
  pr[p].nres := 0;
  for i: 0..ResDepth-1 do undefine pr[p].res[i]; endfor;

  -- a request not yet issued is dropped, an issued one completes
  pr[p].io_valid := false;
  undefine pr[p].io_pc;
  pr[p].io_bad := false;
  pr[p].io_checked := false;
  undefine pr[p].ilog_taken;
  pr[p].repl_valid := false;
  undefine pr[p].repl_val;

  for c: core_t do
    pr[p].core[c].st := Halted;
    pr[p].core[c].fault := false;
    undefine pr[p].core[c].irq_at;
    pr[p].marker[c].valid := false;
    undefine pr[p].marker[c].cnt;
    undefine pr[p].marker[c].ep;
    pr[p].marker[c].bad := false;
    pr[p].marker[c].trapped := false;
  endfor;
end;

procedure commit(p: pair_t; e: ep_t);
var
  endcnt: cnt_t;
begin
  endcnt := pr[p].endc[e];
  for i: cnt_t do
    if pr[p].line[i] = LineOpen & pr[p].line_ep[i] = e then
      assert !pr[p].line_bad[i] "a line with a faulty byte commits";
      pr[p].line[i] := LineCommitted;
    endif;
  endfor;
  pr[p].ck_trapped := pr[p].tr_main[e];

  -- logs
  if pr[p].log_st != LogNone & pr[p].log_pc < endcnt then
    assert pr[p].log_st = LogDone "log entry of a committed epoch still pending";
    pr[p].log_st := LogNone;
    undefine pr[p].log_pc;
    undefine pr[p].log_val;
    pr[p].log_gen := false;
  endif;
  if pr[p].ilog_valid then
    if (IrqLogByEpoch & pr[p].ilog_tag = e) | (!IrqLogByEpoch & !isundefined(pr[p].ilog_taken) & pr[p].ilog_taken = e) then
      assert pr[p].ck_trapped "interrupt log entry dropped before its delivery committed";
      pr[p].ilog_valid := false;
      undefine pr[p].ilog_cnt;
      undefine pr[p].ilog_tag;
      undefine pr[p].ilog_taken;
    endif;
  endif;

  pr[p].cn := e;
  pr[p].cp := endcnt;
  pr[p].retries := 0;
  undefine pr[p].fail_cp;
  clear_epoch(p, e);
  pr[p].endc[e] := endcnt;
  if e > 0 then clear_epoch(p, e - 1); endif;
end;

-- cores
ruleset p: pair_t do

  rule "main store"
    !pr[p].halted & !pr[p].fenced &
    pr[p].core[Main].st = Run &
    pr[p].core[Main].pc < pr[p].endc[pr[p].core[Main].ep] &
    kind(p, pr[p].core[Main].pc) = KStore &
    (isundefined(pr[p].core[Main].irq_at) | pr[p].core[Main].irq_at != pr[p].core[Main].pc) &
    pr[p].nskew < SkewDepth
  ==>
  var pc: cnt_t; e: ep_t;
  begin
    pc := pr[p].core[Main].pc;
    e := pr[p].core[Main].ep;
    assert pr[p].line[pc] = LineNone "store line already held";
    pr[p].line[pc] := LineOpen;
    pr[p].line_ep[pc] := e;
    pr[p].line_bad[pc] := pr[p].core[Main].fault;
    pr[p].pend[e] := pr[p].pend[e] + 1;
    pr[p].skew[pr[p].nskew].kind := KStore;
    pr[p].skew[pr[p].nskew].pc := pc;
    pr[p].skew[pr[p].nskew].ep := e;
    pr[p].skew[pr[p].nskew].bad := pr[p].core[Main].fault;
    pr[p].nskew := pr[p].nskew + 1;
    pr[p].core[Main].fault := false;
    pr[p].core[Main].pc := pc + 1;
  end;

  -- a refused allocation closes the epoch in front of the write
  rule "main store refused"
    !pr[p].halted & !pr[p].fenced & refusals < MaxRefusals &
    pr[p].core[Main].st = Run &
    pr[p].core[Main].ep = pr[p].cn + 1 &
    pr[p].core[Main].pc < pr[p].endc[pr[p].core[Main].ep] &
    pr[p].core[Main].pc > start(p, pr[p].core[Main].ep) &
    kind(p, pr[p].core[Main].pc) = KStore &
    (isundefined(pr[p].core[Main].irq_at) | pr[p].core[Main].irq_at != pr[p].core[Main].pc) &
    front_ok(p)
  ==>
  begin
    refusals := refusals + 1;
    pr[p].endc[pr[p].core[Main].ep] := pr[p].core[Main].pc;
    pr[p].front[pr[p].core[Main].ep] := true;
  end;

  -- a device read closes the epoch in front of it
  rule "main device read close"
    !pr[p].halted & !pr[p].fenced &
    pr[p].core[Main].st = Run &
    pr[p].core[Main].ep = pr[p].cn + 1 &
    pr[p].core[Main].pc < pr[p].endc[pr[p].core[Main].ep] &
    pr[p].core[Main].pc > start(p, pr[p].core[Main].ep) &
    kind(p, pr[p].core[Main].pc) = KDevRead &
    (isundefined(pr[p].core[Main].irq_at) | pr[p].core[Main].irq_at != pr[p].core[Main].pc) &
    front_ok(p)
  ==>
  begin
    pr[p].endc[pr[p].core[Main].ep] := pr[p].core[Main].pc;
    pr[p].front[pr[p].core[Main].ep] := true;
  end;

  rule "main device read"
    !pr[p].halted & !pr[p].fenced &
    pr[p].core[Main].st = Run &
    pr[p].core[Main].pc < pr[p].endc[pr[p].core[Main].ep] &
    pr[p].core[Main].pc = start(p, pr[p].core[Main].ep) &
    kind(p, pr[p].core[Main].pc) = KDevRead &
    (isundefined(pr[p].core[Main].irq_at) | pr[p].core[Main].irq_at != pr[p].core[Main].pc) &
    pr[p].nskew < SkewDepth
  ==>
  var pc: cnt_t; e: ep_t;
  begin
    pc := pr[p].core[Main].pc;
    e := pr[p].core[Main].ep;
    pr[p].pend[e] := pr[p].pend[e] + 1;
    pr[p].skew[pr[p].nskew].kind := KDevRead;
    pr[p].skew[pr[p].nskew].pc := pc;
    pr[p].skew[pr[p].nskew].ep := e;
    pr[p].skew[pr[p].nskew].bad := pr[p].core[Main].fault;
    pr[p].nskew := pr[p].nskew + 1;
    pr[p].io_valid := true;
    pr[p].io_pc := pc;
    pr[p].io_bad := pr[p].core[Main].fault;
    pr[p].io_checked := false;
    pr[p].core[Main].fault := false;
    pr[p].core[Main].st := WaitIo;
  end;

  rule "checker store"
    !pr[p].halted & !pr[p].fenced &
    pr[p].core[Checker].st = Run &
    pr[p].core[Checker].pc < pr[p].endc[pr[p].core[Checker].ep] &
    kind(p, pr[p].core[Checker].pc) = KStore &
    (isundefined(pr[p].core[Checker].irq_at) | pr[p].core[Checker].irq_at != pr[p].core[Checker].pc) &
    pr[p].nskew > 0 & pr[p].nres < ResDepth
  ==>
  var ok: boolean;
  begin
    assert pr[p].skew[0].kind = KStore & pr[p].skew[0].pc = pr[p].core[Checker].pc "skew fifo out of step";
    ok := !pr[p].skew[0].bad & !pr[p].core[Checker].fault;
    push_result(p, ok, pr[p].skew[0].ep);
    for i: 0..SkewDepth-1 do if i < SkewDepth - 1 then pr[p].skew[i] := pr[p].skew[i + 1]; endif; endfor;
    undefine pr[p].skew[SkewDepth - 1];
    pr[p].nskew := pr[p].nskew - 1;
    pr[p].core[Checker].fault := false;
    pr[p].core[Checker].pc := pr[p].core[Checker].pc + 1;
  end;

  rule "checker device read"
    !pr[p].halted & !pr[p].fenced &
    pr[p].core[Checker].st = Run &
    pr[p].core[Checker].pc < pr[p].endc[pr[p].core[Checker].ep] &
    kind(p, pr[p].core[Checker].pc) = KDevRead &
    (isundefined(pr[p].core[Checker].irq_at) | pr[p].core[Checker].irq_at != pr[p].core[Checker].pc) &
    pr[p].nskew > 0 & pr[p].nres < ResDepth
  ==>
  var ok: boolean;
  begin
    assert pr[p].skew[0].kind = KDevRead & pr[p].skew[0].pc = pr[p].core[Checker].pc "skew fifo out of step";
    ok := !pr[p].skew[0].bad & !pr[p].core[Checker].fault;
    push_result(p, ok, pr[p].skew[0].ep);
    if ok & pr[p].io_valid & pr[p].io_pc = pr[p].core[Checker].pc then
      pr[p].io_checked := true;
    endif;
    for i: 0..SkewDepth-1 do if i < SkewDepth - 1 then pr[p].skew[i] := pr[p].skew[i + 1]; endif; endfor;
    undefine pr[p].skew[SkewDepth - 1];
    pr[p].nskew := pr[p].nskew - 1;
    pr[p].core[Checker].fault := false;
    pr[p].core[Checker].st := WaitIo;
  end;

  -- replicated response reaches the checker
  rule "checker device response"
    !pr[p].halted & pr[p].core[Checker].st = WaitIo & pr[p].repl_valid
  ==>
  begin
    if pr[p].repl_val != pr[p].first_val then
      error "checker got a different device value";
    endif;
    pr[p].repl_valid := false;
    undefine pr[p].repl_val;
    pr[p].core[Checker].pc := pr[p].core[Checker].pc + 1;
    pr[p].core[Checker].st := Run;
  end;

  ruleset c: core_t do

    rule "marker"
      !pr[p].halted & !pr[p].fenced &
      pr[p].core[c].st = Run &
      pr[p].core[c].pc = pr[p].endc[pr[p].core[c].ep] &
      !pr[p].marker[c].valid
    ==>
    begin
      pr[p].marker[c].valid := true;
      pr[p].marker[c].cnt := pr[p].core[c].pc;
      pr[p].marker[c].ep := pr[p].core[c].ep;
      pr[p].marker[c].bad := pr[p].core[c].fault;
      pr[p].marker[c].trapped := pr[p].core[c].trapped;
      pr[p].core[c].fault := false;
      pr[p].core[c].st := WaitLimit;
    end;

    -- next limit only while a checkpoint buffer is free
    rule "next limit"
      !pr[p].halted & !pr[p].fenced &
      pr[p].core[c].st = WaitLimit & !pr[p].marker[c].valid &
      pr[p].core[c].ep <= pr[p].cn + 1 &
      pr[p].endc[pr[p].core[c].ep] < plen(p)
    ==>
    var e: ep_t;
    begin
      e := pr[p].core[c].ep;
      if isundefined(pr[p].endc[e + 1]) then
        pr[p].endc[e + 1] := min(pr[p].endc[e] + Budget, plen(p));
      endif;
      pr[p].core[c].ep := e + 1;
      pr[p].core[c].st := Run;
    end;

    rule "take interrupt"
      !pr[p].halted & !isundefined(pr[p].core[c].irq_at) &
      pr[p].core[c].pc = pr[p].core[c].irq_at &
      (pr[p].core[c].st = WaitLimit |
       (pr[p].core[c].st = Run & pr[p].core[c].pc < pr[p].endc[pr[p].core[c].ep]))
    ==>
    begin
      if pr[p].core[c].trapped then error "interrupt taken twice"; endif;
      if !isundefined(pr[p].first_take) & pr[p].first_take != pr[p].core[c].pc then
        error "interrupt replayed at another count";
      endif;
      pr[p].first_take := pr[p].core[c].pc;
      if c = Main then
        assert pr[p].ilog_valid "interrupt taken without a log entry";
        pr[p].ilog_taken := pr[p].core[c].ep;
        if pr[p].core[c].st = WaitLimit then pr[p].ilog_taken := pr[p].core[c].ep + 1; endif;
      endif;
      pr[p].core[c].trapped := true;
      undefine pr[p].core[c].irq_at;
    end;

    -- single upset in one core, carried by its next write, request or marker
    rule "upset"
      faults < MaxFaults & !pr[p].halted & !pr[p].fenced &
      !pr[p].core[c].fault & pr[p].core[c].st = Run
    ==>
    begin
      faults := faults + 1;
      pr[p].core[c].fault := true;
    end;

    -- epoch unit takes a marker
    rule "epoch marker"
      pr[p].marker[c].valid
    ==>
    var e: ep_t; d: cnt_t;
    begin
      e := pr[p].marker[c].ep;
      if e != pr[p].cn + 1 & e != pr[p].cn + 2 then error "marker of an unexpected epoch"; endif;
      if pr[p].marker[c].cnt != pr[p].endc[e] then error "marker at an unexpected count"; endif;
      if c = Main then
        if pr[p].seen_main[e] then error "second main marker"; endif;
        pr[p].seen_main[e] := true;
        pr[p].tr_main[e] := pr[p].marker[c].trapped;
      else
        if pr[p].seen_chk[e] then error "second checker marker"; endif;
        pr[p].seen_chk[e] := true;
        pr[p].tr_chk[e] := pr[p].marker[c].trapped;
      endif;
      pr[p].sig_bad[e] := pr[p].sig_bad[e] | pr[p].marker[c].bad;
      pr[p].marker[c].valid := false;
      undefine pr[p].marker[c].cnt;
      undefine pr[p].marker[c].ep;
      pr[p].marker[c].bad := false;
      pr[p].marker[c].trapped := false;

      -- a pending interrupt is delivered as the first event of the next epoch
      if c = Main & pr[p].irq_pend then
        d := pr[p].endc[e];
        if pr[p].front[e] then d := d + 1; endif;
        pr[p].irq_pend := false;
        pr[p].ilog_valid := true;
        pr[p].ilog_cnt := d;
        pr[p].ilog_tag := e + 1;
        pr[p].core[Main].irq_at := d;
        pr[p].core[Checker].irq_at := d;
      endif;
    end;

  endruleset;

  -- compare results
  rule "epoch result"
    pr[p].nres > 0
  ==>
  var r: result_s;
  begin
    r := pr[p].res[0];
    for i: 0..ResDepth-1 do if i < ResDepth - 1 then pr[p].res[i] := pr[p].res[i + 1]; endif; endfor;
    undefine pr[p].res[ResDepth - 1];
    pr[p].nres := pr[p].nres - 1;
    if r.ep != pr[p].cn + 1 & r.ep != pr[p].cn + 2 then error "result of an unexpected epoch"; endif;
    if pr[p].pend[r.ep] = 0 then error "result without a record"; endif;
    if r.ok then
      pr[p].pend[r.ep] := pr[p].pend[r.ep] - 1;
    else
      rollback(p);
    endif;
  end;

  -- the trap state is part of the checkpoint, a fault-free epoch must agree
  rule "checkpoints differ"
    !pr[p].halted &
    pr[p].seen_main[pr[p].cn + 1] & pr[p].seen_chk[pr[p].cn + 1] & !pr[p].sig_bad[pr[p].cn + 1] &
    pr[p].tr_main[pr[p].cn + 1] != pr[p].tr_chk[pr[p].cn + 1]
  ==>
  begin
    error "checkpoints of a fault-free epoch differ";
  end;

  rule "signature mismatch"
    !pr[p].halted &
    pr[p].seen_main[pr[p].cn + 1] & pr[p].seen_chk[pr[p].cn + 1] & pr[p].sig_bad[pr[p].cn + 1]
  ==>
  begin
    rollback(p);
  end;

  rule "commit"
    !pr[p].halted &
    pr[p].seen_main[pr[p].cn + 1] & pr[p].seen_chk[pr[p].cn + 1] &
    !pr[p].sig_bad[pr[p].cn + 1] & pr[p].pend[pr[p].cn + 1] = 0
  ==>
  begin
    commit(p, pr[p].cn + 1);
  end;

  -- restart after every outstanding response was answered
  rule "restart"
    pr[p].halted & !pr[p].fenced & !pr[p].rsp.valid
  ==>
  begin
    pr[p].halted := false;
    for c: core_t do
      pr[p].core[c].st := Run;
      pr[p].core[c].pc := pr[p].cp;
      pr[p].core[c].ep := pr[p].cn + 1;
      pr[p].core[c].trapped := pr[p].ck_trapped;
      if pr[p].ilog_valid then
        pr[p].core[c].irq_at := pr[p].ilog_cnt;
      endif;
    endfor;
  end;

  -- i/o unit
  rule "io replay from log"
    !pr[p].halted & pr[p].io_valid & pr[p].io_checked & !pr[p].rsp.valid &
    pr[p].log_st = LogDone & pr[p].log_pc = pr[p].io_pc
  ==>
  begin
    pr[p].rsp.valid := true;
    pr[p].rsp.val := pr[p].log_val;
    pr[p].rsp.gen := pr[p].gen;
    pr[p].io_valid := false;
    undefine pr[p].io_pc;
    pr[p].io_checked := false;
  end;

  rule "io issue"
    !pr[p].halted & pr[p].io_valid & pr[p].io_checked & !dq_valid &
    pr[p].log_st = LogNone &
    pr[p].cp = pr[p].io_pc & !undrained(p)
  ==>
  begin
    if pr[p].io_bad then error "corrupted device read issued"; endif;
    dq_valid := true;
    dq_pair := p;
    dq_bad := pr[p].io_bad;
    pr[p].log_st := LogPending;
    pr[p].log_pc := pr[p].io_pc;
    pr[p].log_gen := pr[p].gen;
  end;

  rule "io response"
    dr_valid & dr_pair = p
  ==>
  begin
    if pr[p].log_st != LogPending then error "device response without a pending entry"; endif;
    pr[p].log_st := LogDone;
    pr[p].log_val := dr_val;
    dr_valid := false;
    undefine dr_pair;
    undefine dr_val;
    if pr[p].log_gen = pr[p].gen & pr[p].io_valid & pr[p].io_pc = pr[p].log_pc then
      pr[p].rsp.valid := true;
      pr[p].rsp.val := pr[p].log_val;
      pr[p].rsp.gen := pr[p].gen;
      pr[p].io_valid := false;
      undefine pr[p].io_pc;
      pr[p].io_checked := false;
    endif;
  end;

  -- capture delivers to the main core, a halted core sinks it
  rule "main device response"
    pr[p].rsp.valid
  ==>
  begin
    if pr[p].core[Main].st = WaitIo & pr[p].rsp.gen = pr[p].gen then
      if isundefined(pr[p].first_val) then
        pr[p].first_val := pr[p].rsp.val;
      elsif pr[p].first_val != pr[p].rsp.val then
        error "replay returned another device value";
      endif;
      pr[p].repl_valid := true;
      pr[p].repl_val := pr[p].rsp.val;
      pr[p].core[Main].pc := pr[p].core[Main].pc + 1;
      pr[p].core[Main].st := Run;
    elsif pr[p].core[Main].st != Halted then
      error "device response the core does not expect";
    endif;
    pr[p].rsp.valid := false;
    undefine pr[p].rsp.val;
    undefine pr[p].rsp.gen;
  end;

  -- interrupts, pair 0 only
  rule "interrupt arrives"
    p = 0 & !pr[p].irq_arrived & pr[p].core[Main].pc + Margin < plen(p)
  ==>
  begin
    pr[p].irq_arrived := true;
    pr[p].irq_pend := true;
  end;

  rule "interrupt close"
    pr[p].irq_pend & !pr[p].halted & !pr[p].fenced &
    pr[p].core[Main].st = Run & pr[p].core[Main].ep = pr[p].cn + 1 &
    max(pr[p].core[Main].pc, pr[p].core[Checker].pc) + Margin < pr[p].endc[pr[p].core[Main].ep]
  ==>
  begin
    pr[p].endc[pr[p].core[Main].ep] := max(pr[p].core[Main].pc, pr[p].core[Checker].pc) + Margin;
  end;

  -- drain picks the pair's oldest committed line
  rule "drain issue"
    !mw_valid & exists i: cnt_t do pr[p].line[i] = LineCommitted endexists
  ==>
  var pick: cnt_t;
  begin
    for i: cnt_t do
      if pr[p].line[i] = LineCommitted & isundefined(pick) then pick := i; endif;
    endfor;
    pr[p].line[pick] := LineDraining;
    mw_valid := true;
    mw_pair := p;
    mw_pc := pick;
  end;

  rule "drain free"
    mb_valid & mb_pair = p
  ==>
  begin
    if pr[p].line[mb_pc] != LineDraining then error "write response for a line not draining"; endif;
    pr[p].line[mb_pc] := LineNone;
    undefine pr[p].line_ep[mb_pc];
    pr[p].line_bad[mb_pc] := false;
    mb_valid := false;
    undefine mb_pair;
    undefine mb_pc;
  end;

endruleset;

-- memory and device
rule "memory write"
  mw_valid & !mb_valid
==>
begin
  if pr[mw_pair].line_bad[mw_pc] then error "a byte of a failed epoch drained"; endif;
  if drained[mw_pair][mw_pc] = 2 then error "drain count overflow"; endif;
  drained[mw_pair][mw_pc] := drained[mw_pair][mw_pc] + 1;
  mb_valid := true;
  mb_pair := mw_pair;
  mb_pc := mw_pc;
  mw_valid := false;
  undefine mw_pair;
  undefine mw_pc;
end;

rule "device read"
  dq_valid & !dr_valid
==>
var p: pair_t;
begin
  p := dq_pair;
  if pr[p].dev_reads = 2 then error "device read count overflow"; endif;
  pr[p].dev_reads := pr[p].dev_reads + 1;
  pr[p].dev_val := (pr[p].dev_val + 1) % 4;
  dr_valid := true;
  dr_pair := p;
  dr_val := pr[p].dev_val;
  dq_valid := false;
  undefine dq_pair;
  dq_bad := false;
end;

startstate
begin
  faults := 0;
  refusals := 0;
  finished := false;
  mw_valid := false;
  mb_valid := false;
  dq_valid := false;
  dq_bad := false;
  dr_valid := false;
  for p: pair_t do
    for i: cnt_t do drained[p][i] := 0; endfor;
    for e: ep_t do
      undefine pr[p].endc[e];
      pr[p].front[e] := false;
      pr[p].seen_main[e] := false;
      pr[p].seen_chk[e] := false;
      pr[p].sig_bad[e] := false;
      pr[p].tr_main[e] := false;
      pr[p].tr_chk[e] := false;
      pr[p].pend[e] := 0;
    endfor;
    pr[p].cn := 0;
    pr[p].cp := 0;
    pr[p].endc[0] := 0;
    pr[p].endc[1] := min(Budget, plen(p));
    pr[p].ck_trapped := false;
    pr[p].halted := false;
    pr[p].gen := false;
    pr[p].retries := 0;
    pr[p].fenced := false;
    pr[p].nskew := 0;
    pr[p].nres := 0;
    for i: cnt_t do
      pr[p].line[i] := LineNone;
      pr[p].line_bad[i] := false;
    endfor;
    pr[p].io_valid := false;
    pr[p].io_bad := false;
    pr[p].io_checked := false;
    pr[p].log_st := LogNone;
    pr[p].log_gen := false;
    pr[p].rsp.valid := false;
    pr[p].repl_valid := false;
    pr[p].dev_val := 0;
    pr[p].dev_reads := 0;
    pr[p].irq_arrived := false;
    pr[p].irq_pend := false;
    pr[p].ilog_valid := false;
    for c: core_t do
      pr[p].core[c].st := Run;
      pr[p].core[c].pc := 0;
      pr[p].core[c].ep := 1;
      pr[p].core[c].fault := false;
      pr[p].core[c].trapped := false;
      pr[p].marker[c].valid := false;
      pr[p].marker[c].bad := false;
      pr[p].marker[c].trapped := false;
    endfor;
  endfor;
end;

-- properties
invariant "each device read issues once"
  forall p: pair_t do pr[p].dev_reads <= 1 endforall;

invariant "every line drains at most once"
  forall p: pair_t do forall i: cnt_t do drained[p][i] <= 1 endforall endforall;

invariant "the checker never passes the main core"
  forall p: pair_t do
    pr[p].halted | pr[p].core[Checker].pc <= pr[p].core[Main].pc
  endforall;

function pair_done(p: pair_t): boolean;
begin
  return pr[p].fenced |
    (pr[p].cp = plen(p) & !pr[p].halted & !undrained(p) & pr[p].nres = 0 &
     !pr[p].rsp.valid & pr[p].log_st != LogPending);
end;

-- the end state toggles this bit so that stutter detection finds only real deadlocks
rule "quiescent"
  forall p: pair_t do pair_done(p) endforall &
  !mw_valid & !mb_valid & !dq_valid & !dr_valid
==>
begin
  finished := !finished;
  for p: pair_t do
    if !pr[p].fenced then
      for i: cnt_t do
        if kind(p, i) = KStore & drained[p][i] != 1 then
          error "a committed store did not drain exactly once";
        endif;
      endfor;
      if pr[p].irq_arrived & !pr[p].ck_trapped then
        if !(pr[p].ilog_valid & pr[p].ilog_cnt = plen(p)) then
          error "an interrupt was lost";
        endif;
      endif;
    endif;
  endfor;
end;
