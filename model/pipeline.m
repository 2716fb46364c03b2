-- Update pipeline

const
  BAD: MAXC + 1;
  MAXSUM: NUPD * MAXW;
  SR1: 0;
  SR2: 1;
  SA: 2;
  SB: 3;
  SC: 4;
  SH1: 5;
  SH2: 6;

type
  row_t: 0..ROWS-1;
  idx_t: 0..IDXS-1;
  bank_t: 0..BANKS-1;
  word_t: 0..WORDS-1;
  way_t: 0..WAYS-1;
  count_t: 0..MAXC;
  val_t: 0..BAD;
  copy_t: 0..1;
  seq_t: 0..NUPD-1;
  num_t: 0..NUPD;
  weight_t: 1..MAXW;
  sum_t: 0..MAXSUM;
  wide_t: 0..64;
  slot_t: 0..1;
  stage_t: SR1..SH2;
  dist_t: 0..8;
  path_t: enum { HIT, ALLOC, BYPASS };
  tuple_t: array [row_t] of idx_t;

  entry_t: record
    valid: boolean;
    mark: boolean;
    seq: seq_t;
    copy: copy_t;
    idx: tuple_t;
    w: weight_t;
    hit: array [row_t] of boolean;
    way: array [row_t] of way_t;
  end;

  rec_t: record
    valid: boolean;
    mark: boolean;
    seq: seq_t;
    copy: copy_t;
    idx: tuple_t;
    w: weight_t;
    fold: boolean;
    target: seq_t;
    prefix: sum_t;
    total: sum_t;
    last: seq_t;
    path: array [row_t] of path_t;
    way: array [row_t] of way_t;
    victim: array [row_t] of boolean;
    vword: array [row_t] of word_t;
    vval: array [row_t] of val_t;
    rd: array [row_t] of val_t;
    mn: val_t;
    newv: array [row_t] of val_t;
    chg: array [row_t] of boolean;
    est: val_t;
  end;

  line_t: record
    valid: boolean;
    copy: copy_t;
    tag: word_t;
  end;

  data_t: record
    value: val_t;
    dirty: boolean;
  end;

  macro_t: array [row_t] of array [bank_t] of array [word_t] of count_t;

var
  mem: array [copy_t] of macro_t;
  tags: array [row_t] of array [bank_t] of array [way_t] of line_t;
  lru: array [row_t] of array [bank_t] of way_t;
  data: array [row_t] of array [bank_t] of array [way_t] of data_t;
  iq: array [0..IQ-1] of entry_t;
  head: array [slot_t] of entry_t;
  st: array [stage_t] of array [slot_t] of rec_t;
  active: copy_t;
  intake_copy: copy_t;
  flushing: boolean;
  flush_way: way_t;
  flush_copy: copy_t;
  draining: boolean;
  drain_copy: copy_t;
  swap_busy: boolean;
  accepted: num_t;
  markers: 0..NMARK;
  done: num_t;
  stalled: 0..3;
  ref: array [copy_t] of array [row_t] of array [idx_t] of count_t;
  exp_est: array [seq_t] of count_t;
  exp_val: array [seq_t] of array [row_t] of count_t;

-- Index fields
function bank_of(i: idx_t): bank_t;
begin
  return i % BANKS;
end;

function word_of(i: idx_t): word_t;
begin
  return i / BANKS;
end;

function sat(x: wide_t): count_t;
begin
  if x > MAXC then return MAXC; else return x; endif;
end;

function shares(a: tuple_t; b: tuple_t): boolean;
begin
  for r: row_t do
    if a[r] = b[r] then return true; endif;
  endfor;
  return false;
end;

function same_bank(a: tuple_t; b: tuple_t): boolean;
begin
  for r: row_t do
    if bank_of(a[r]) = bank_of(b[r]) then return true; endif;
  endfor;
  return false;
end;

function line_holds(r: row_t; b: bank_t; v: way_t; c: copy_t; w: word_t): boolean;
begin
  if !tags[r][b][v].valid then return false; endif;
  return tags[r][b][v].copy = c & tags[r][b][v].tag = w;
end;

-- Tag lookup of one row
procedure look_row(var e: entry_t; r: row_t);
begin
  e.hit[r] := false;
  undefine e.way[r];
  for v: way_t do
    if line_holds(r, bank_of(e.idx[r]), v, e.copy, word_of(e.idx[r])) then
      e.hit[r] := true;
      e.way[r] := v;
    endif;
  endfor;
end;

-- Correct a lookup for every set changed this cycle
procedure correct(var e: entry_t; touched: array [row_t] of array [bank_t] of boolean);
begin
  if e.valid & !e.mark then
    for r: row_t do
      if touched[r][bank_of(e.idx[r])] then
        look_row(e, r);
      endif;
    endfor;
  endif;
end;

-- Record alive in the pipeline with this sequence number
function stage_of(s: seq_t): dist_t;
begin
  for g: stage_t do
    for l: slot_t do
      if st[g][l].valid & !st[g][l].mark then
        if st[g][l].seq = s then return g + 1; endif;
      endif;
    endfor;
  endfor;
  return 8;
end;

-- Way targeted by an update between issue and commit
function busy(r: row_t; b: bank_t; v: way_t; extra: rec_t): boolean;
begin
  for g := SR1 to SC do
    for l: slot_t do
      if st[g][l].valid & !st[g][l].mark then
        if !st[g][l].fold then
          if st[g][l].path[r] != BYPASS & bank_of(st[g][l].idx[r]) = b & st[g][l].way[r] = v then
            return true;
          endif;
        endif;
      endif;
    endfor;
  endfor;
  if extra.valid & !extra.mark then
    if !extra.fold then
      if extra.path[r] != BYPASS & bank_of(extra.idx[r]) = b & extra.way[r] = v then
        return true;
      endif;
    endif;
  endif;
  return false;
end;

-- Issue decision for one candidate
procedure decide(e: entry_t; slot: slot_t; var first: rec_t; var out: rec_t;
                 var touched: array [row_t] of array [bank_t] of boolean);
var
  found: boolean;
  youngest: rec_t;
  ydist: dist_t;
  tdist: dist_t;
  tseq: seq_t;
  ok: boolean;
  v: way_t;
  b: bank_t;
  chosen: boolean;
begin
  undefine out;
  out.valid := false;
  assert e.copy = active "update issues with a copy other than the active one";

  -- Find the youngest older update in flight on a shared counter
  found := false;
  undefine youngest;
  ydist := 8;
  if slot = 1 & first.valid then
    if !first.mark & first.copy = e.copy & shares(first.idx, e.idx) then
      found := true;
      youngest := first;
      ydist := 0;
    endif;
  endif;
  for g := SR1 to SC do
    for l := 1 to 0 by -1 do
      if !found & st[g][l].valid then
        if !st[g][l].mark & st[g][l].copy = e.copy & shares(st[g][l].idx, e.idx) then
          found := true;
          youngest := st[g][l];
          ydist := g + 1;
        endif;
      endif;
    endfor;
  endfor;

  -- Fold into the target of a full match that has not entered A
  if found & youngest.idx = e.idx then
    if youngest.fold then
      tseq := youngest.target;
      tdist := stage_of(tseq);
    else
      tseq := youngest.seq;
      tdist := ydist;
    endif;
    if tdist <= 2 then
      out.valid := true;
      out.mark := false;
      out.seq := e.seq;
      out.copy := e.copy;
      out.idx := e.idx;
      out.w := e.w;
      out.fold := true;
      out.target := tseq;
      if tdist = 0 then
        first.total := first.total + e.w;
        first.last := e.seq;
        out.prefix := first.total;
      else
        for g := SR1 to SR2 do
          for l: slot_t do
            if st[g][l].valid & !st[g][l].mark then
              if !st[g][l].fold & st[g][l].seq = tseq then
                st[g][l].total := st[g][l].total + e.w;
                st[g][l].last := e.seq;
                out.prefix := st[g][l].total;
              endif;
            endif;
          endfor;
        endfor;
      endif;
      return;
    endif;
  endif;

  -- Partial dependence: every older writer of a shared counter issued two cycles ago
  ok := true;
  if slot = 1 & first.valid then
    if !first.mark & first.copy = e.copy & shares(first.idx, e.idx) then
      ok := false;
    endif;
  endif;
  for g := SR1 to SC do
    for l: slot_t do
      if st[g][l].valid then
        if !st[g][l].mark & st[g][l].copy = e.copy & shares(st[g][l].idx, e.idx) then
          if st[g][l].fold then
            tdist := stage_of(st[g][l].target);
          else
            tdist := g + 1;
          endif;
          if tdist < 2 then ok := false; endif;
        endif;
      endif;
    endfor;
  endfor;
  if !ok then return; endif;

  -- Bank conflict with slot 0
  if slot = 1 & first.valid then
    if !first.fold & same_bank(first.idx, e.idx) then return; endif;
  endif;

  -- Issue with cache decisions per row
  out.valid := true;
  out.mark := false;
  out.seq := e.seq;
  out.copy := e.copy;
  out.idx := e.idx;
  out.w := e.w;
  out.fold := false;
  out.total := e.w;
  out.last := e.seq;
  for r: row_t do
    b := bank_of(e.idx[r]);
    out.victim[r] := false;
    if e.hit[r] then
      assert line_holds(r, b, e.way[r], e.copy, word_of(e.idx[r])) "hit on a way that no longer holds the counter";
      out.path[r] := HIT;
      out.way[r] := e.way[r];
      if WAYS > 1 then lru[r][b] := (e.way[r] + 1) % WAYS; endif;
    else
      chosen := false;
      for w: way_t do
        if !chosen & !tags[r][b][w].valid then
          v := w;
          chosen := true;
        endif;
      endfor;
      if !chosen then v := lru[r][b]; endif;
      for w: way_t do
        assert !line_holds(r, b, w, e.copy, word_of(e.idx[r])) "miss on a counter that a way holds";
      endfor;
      if busy(r, b, v, first) then
        out.path[r] := BYPASS;
      elsif tags[r][b][v].valid & tags[r][b][v].copy != e.copy then
        out.path[r] := BYPASS;
      else
        out.path[r] := ALLOC;
        out.way[r] := v;
        if tags[r][b][v].valid then
          out.victim[r] := true;
          out.vword[r] := tags[r][b][v].tag;
        endif;
        tags[r][b][v].valid := true;
        tags[r][b][v].copy := e.copy;
        tags[r][b][v].tag := word_of(e.idx[r]);
        lru[r][b] := v;
        touched[r][b] := true;
      endif;
    endif;
  endfor;
end;

-- Macro write request, one per bank and edge
procedure macro_write(var wen: array [copy_t] of array [row_t] of array [bank_t] of boolean;
                      var wword: array [copy_t] of array [row_t] of array [bank_t] of word_t;
                      var wval: array [copy_t] of array [row_t] of array [bank_t] of count_t;
                      c: copy_t; r: row_t; b: bank_t; w: word_t; x: val_t);
begin
  assert !wen[c][r][b] "two macro writes to one bank on one edge";
  assert x != BAD "undefined value written to a macro";
  wen[c][r][b] := true;
  wword[c][r][b] := w;
  wval[c][r][b] := x;
end;

-- One clock cycle with its intake
procedure cycle(nin: 0..2; mk: boolean; t0: tuple_t; w0: weight_t; t1: tuple_t; w1: weight_t);
var
  wen: array [copy_t] of array [row_t] of array [bank_t] of boolean;
  wword: array [copy_t] of array [row_t] of array [bank_t] of word_t;
  wval: array [copy_t] of array [row_t] of array [bank_t] of count_t;
  ren: array [copy_t] of array [row_t] of array [bank_t] of boolean;
  cen: array [row_t] of array [bank_t] of array [way_t] of boolean;
  cval: array [row_t] of array [bank_t] of array [way_t] of val_t;
  cdirty: array [row_t] of array [bank_t] of array [way_t] of boolean;
  touched: array [row_t] of array [bank_t] of boolean;
  look: array [0..IQ-1] of entry_t;
  ni: array [slot_t] of rec_t;
  b: bank_t;
  w: word_t;
  x: val_t;
  m: val_t;
  tot: count_t;
  found: boolean;
  nfree: 0..2;
  n: 0..4;
  e: entry_t;
  c: copy_t;
begin
  for cc: copy_t do for r: row_t do for bb: bank_t do
    wen[cc][r][bb] := false;
    ren[cc][r][bb] := false;
    undefine wword[cc][r][bb];
    undefine wval[cc][r][bb];
  endfor; endfor; endfor;
  for r: row_t do for bb: bank_t do
    touched[r][bb] := false;
    for v: way_t do
      cen[r][bb][v] := false;
      undefine cval[r][bb][v];
      undefine cdirty[r][bb][v];
    endfor;
  endfor; endfor;

  -- Look up tags in P with the tags of the cycle start
  for k := 0 to IQ-1 do
    look[k] := iq[k];
    if look[k].valid & !look[k].mark then
      for r: row_t do look_row(look[k], r); endfor;
    endif;
  endfor;

  -- Drain the shadow copy once the flush is done
  if draining then
    for r: row_t do for i: idx_t do
      assert mem[drain_copy][r][bank_of(i)][word_of(i)] = ref[drain_copy][r][i] "drained image differs from the sequential model";
    endfor; endfor;
    for r: row_t do for bb: bank_t do for v: way_t do
      if tags[r][bb][v].valid then
        assert tags[r][bb][v].copy != drain_copy "line of the shadow copy survived the flush";
      endif;
      for ww: word_t do mem[drain_copy][r][bb][ww] := 0; endfor;
    endfor; endfor; endfor;
    for r: row_t do for i: idx_t do ref[drain_copy][r][i] := 0; endfor; endfor;
    draining := false;
    undefine drain_copy;
    swap_busy := false;
  endif;

  -- Commit in C
  for l: slot_t do
    if st[SC][l].valid then
      alias y: st[SC][l] do
      if y.mark then
        assert !flushing & !draining "marker commits while a flush runs";
        flushing := true;
        flush_way := 0;
        flush_copy := y.copy;
      else
        assert y.seq = done "update completes out of acceptance order";
        assert y.est = exp_est[y.seq] "estimate differs from the sequential model";
        done := done + 1;
        if !y.fold then
          for r: row_t do
            assert y.newv[r] = exp_val[y.last][r] "committed counter differs from the sequential model";
            b := bank_of(y.idx[r]);
            switch y.path[r]
            case HIT:
              if y.chg[r] then
                cen[r][b][y.way[r]] := true;
                cval[r][b][y.way[r]] := y.newv[r];
                cdirty[r][b][y.way[r]] := true;
              endif;
            case ALLOC:
              cen[r][b][y.way[r]] := true;
              cval[r][b][y.way[r]] := y.newv[r];
              cdirty[r][b][y.way[r]] := y.chg[r];
              if y.victim[r] then
                macro_write(wen, wword, wval, y.copy, r, b, y.vword[r], y.vval[r]);
              endif;
            case BYPASS:
              if y.chg[r] then
                macro_write(wen, wword, wval, y.copy, r, b, word_of(y.idx[r]), y.newv[r]);
              endif;
            endswitch;
          endfor;
        endif;
        undefine exp_est[y.seq];
        undefine exp_val[y.seq];
      endif;
      endalias;
    endif;
  endfor;

  -- Flush one way of the old copy in every bank
  if flushing then
    for r: row_t do for bb: bank_t do
      if tags[r][bb][flush_way].valid then
        if tags[r][bb][flush_way].copy = flush_copy then
          if data[r][bb][flush_way].dirty then
            macro_write(wen, wword, wval, flush_copy, r, bb, tags[r][bb][flush_way].tag, data[r][bb][flush_way].value);
          endif;
          tags[r][bb][flush_way].valid := false;
          undefine tags[r][bb][flush_way].copy;
          undefine tags[r][bb][flush_way].tag;
          data[r][bb][flush_way].value := BAD;
          data[r][bb][flush_way].dirty := false;
          touched[r][bb] := true;
        endif;
      endif;
    endfor; endfor;
    if flush_way = WAYS - 1 then
      flushing := false;
      draining := true;
      drain_copy := flush_copy;
      undefine flush_way;
      undefine flush_copy;
    else
      flush_way := flush_way + 1;
    endif;
  endif;

  -- Read cache ways and victims in R2
  for l: slot_t do
    if st[SR2][l].valid then
      alias y: st[SR2][l] do
      if !y.mark & !y.fold then
        for r: row_t do
          b := bank_of(y.idx[r]);
          if y.path[r] = HIT then
            y.rd[r] := data[r][b][y.way[r]].value;
          endif;
          if y.path[r] = ALLOC & y.victim[r] then
            if data[r][b][y.way[r]].dirty then
              y.vval[r] := data[r][b][y.way[r]].value;
            else
              y.victim[r] := false;
              undefine y.vword[r];
            endif;
          endif;
        endfor;
      endif;
      endalias;
    endif;
  endfor;

  -- Read macros at the end of R1
  for l: slot_t do
    if st[SR1][l].valid then
      alias y: st[SR1][l] do
      if !y.mark & !y.fold then
        for r: row_t do
          if y.path[r] != HIT then
            b := bank_of(y.idx[r]);
            w := word_of(y.idx[r]);
            assert !ren[y.copy][r][b] "two macro reads of one bank on one edge";
            ren[y.copy][r][b] := true;
            if wen[y.copy][r][b] & wword[y.copy][r][b] = w then
              y.rd[r] := BAD;
            else
              y.rd[r] := mem[y.copy][r][b][w];
            endif;
          endif;
        endfor;
      endif;
      endalias;
    endif;
  endfor;

  -- Forward the youngest older write in A, then take the minimum
  for l: slot_t do
    if st[SA][l].valid then
      alias y: st[SA][l] do
      if !y.mark & !y.fold then
        m := BAD;
        for r: row_t do
          x := y.rd[r];
          found := false;
          for g := SB to SH2 do
            for k := 1 to 0 by -1 do
              if !found & st[g][k].valid then
                if !st[g][k].mark & !st[g][k].fold & st[g][k].copy = y.copy then
                  if g >= SC & st[g][k].idx[r] = y.idx[r] then
                    x := st[g][k].newv[r];
                    found := true;
                  elsif st[g][k].path[r] = ALLOC then
                    if st[g][k].victim[r] then
                      if bank_of(st[g][k].idx[r]) = bank_of(y.idx[r]) & st[g][k].vword[r] = word_of(y.idx[r]) then
                        x := st[g][k].vval[r];
                        found := true;
                      endif;
                    endif;
                  endif;
                endif;
              endif;
            endfor;
          endfor;
          assert x != BAD "undefined read data reached a counter";
          y.rd[r] := x;
          if x < m then m := x; endif;
        endfor;
        y.mn := m;
      endif;
      endalias;
    endif;
  endfor;

  -- Add, compare and saturate in B
  for l: slot_t do
    if st[SB][l].valid then
      alias y: st[SB][l] do
      if !y.mark then
        if y.fold then
          found := false;
          for g := SB to SH1 do
            for k: slot_t do
              if !found & st[g][k].valid then
                if !st[g][k].mark & !st[g][k].fold & st[g][k].seq = y.target then
                  y.est := sat(st[g][k].mn + y.prefix);
                  found := true;
                endif;
              endif;
            endfor;
          endfor;
          assert found "fold target left before its member took the minimum";
        else
          y.est := sat(y.mn + y.w);
          tot := sat(y.mn + y.total);
          for r: row_t do
            if y.rd[r] >= tot then y.newv[r] := y.rd[r]; else y.newv[r] := tot; endif;
            y.chg[r] := y.newv[r] != y.rd[r];
          endfor;
        endif;
      endif;
      endalias;
    endif;
  endfor;

  -- Issue from the head in I
  for l: slot_t do
    undefine ni[l];
    ni[l].valid := false;
  endfor;
  n := 0;
  if head[0].valid then
    if head[0].mark then
      ni[0].valid := true;
      ni[0].mark := true;
      ni[0].copy := active;
      active := 1 - active;
      n := 1;
    else
      decide(head[0], 0, ni[1], ni[0], touched);
      if ni[0].valid then
        n := 1;
        if head[1].valid then
          if !head[1].mark then
            decide(head[1], 1, ni[0], ni[1], touched);
            if ni[1].valid then n := 2; endif;
          endif;
        endif;
      endif;
    endif;
  endif;

  -- Count cycles in which the oldest update waits
  if head[0].valid & n = 0 then
    assert stalled < 2 "issue waits longer than a partial dependence allows";
    stalled := stalled + 1;
  else
    stalled := 0;
  endif;

  -- Land cache and macro writes
  for r: row_t do for bb: bank_t do for v: way_t do
    if cen[r][bb][v] then
      data[r][bb][v].value := cval[r][bb][v];
      data[r][bb][v].dirty := cdirty[r][bb][v];
    endif;
  endfor; endfor; endfor;
  for cc: copy_t do for r: row_t do for bb: bank_t do
    if wen[cc][r][bb] then
      mem[cc][r][bb][wword[cc][r][bb]] := wval[cc][r][bb];
    endif;
  endfor; endfor; endfor;

  -- Advance the stages
  st[SH2] := st[SH1];
  st[SH1] := st[SC];
  st[SC] := st[SB];
  st[SB] := st[SA];
  st[SA] := st[SR2];
  st[SR2] := st[SR1];
  st[SR1] := ni;
  for l: slot_t do
    if st[SH2][l].valid then
      undefine st[SH2][l].mn;
      undefine st[SH2][l].est;
      undefine st[SH2][l].total;
      undefine st[SH2][l].last;
      undefine st[SH2][l].prefix;
      undefine st[SH2][l].w;
      undefine st[SH2][l].chg;
      undefine st[SH2][l].rd;
    endif;
    if st[SH1][l].valid then
      undefine st[SH1][l].rd;
      undefine st[SH1][l].est;
      undefine st[SH1][l].chg;
      undefine st[SH1][l].prefix;
    endif;
  endfor;

  -- Retire issued entries and fill the head from P
  if n = 2 then
    undefine head;
    head[0].valid := false;
    head[1].valid := false;
  elsif n = 1 then
    head[0] := head[1];
    undefine head[1];
    head[1].valid := false;
  endif;
  for l: slot_t do correct(head[l], touched); endfor;
  for k := 0 to IQ-1 do
    if look[k].valid then
      correct(look[k], touched);
      if !head[0].valid then
        head[0] := look[k];
        undefine iq[k];
        iq[k].valid := false;
      elsif !head[1].valid then
        head[1] := look[k];
        undefine iq[k];
        iq[k].valid := false;
      endif;
    endif;
  endfor;
  if !iq[0].valid & iq[1].valid then
    iq[0] := iq[1];
    undefine iq[1];
    iq[1].valid := false;
  endif;

  -- Accept the marker or up to two updates
  if mk then
    for r: row_t do for i: idx_t do
      assert ref[1 - intake_copy][r][i] = 0 "shadow copy not clear when it becomes active";
    endfor; endfor;
    intake_copy := 1 - intake_copy;
    swap_busy := true;
    markers := markers + 1;
    undefine e;
    e.valid := true;
    e.mark := true;
    e.copy := intake_copy;
    if !iq[0].valid then iq[0] := e; else iq[1] := e; endif;
  endif;
  for k := 0 to 1 do
    if k < nin then
      undefine e;
      e.valid := true;
      e.mark := false;
      e.seq := accepted;
      e.copy := intake_copy;
      if k = 0 then e.idx := t0; e.w := w0; else e.idx := t1; e.w := w1; endif;
      c := intake_copy;
      m := MAXC;
      for r: row_t do
        if ref[c][r][e.idx[r]] < m then m := ref[c][r][e.idx[r]]; endif;
      endfor;
      tot := sat(m + e.w);
      exp_est[accepted] := tot;
      for r: row_t do
        if ref[c][r][e.idx[r]] < tot then ref[c][r][e.idx[r]] := tot; endif;
        exp_val[accepted][r] := ref[c][r][e.idx[r]];
      endfor;
      accepted := accepted + 1;
      if !iq[0].valid then iq[0] := e; else iq[1] := e; endif;
    endif;
  endfor;
end;

function iq_free(): 0..IQ;
var n: 0..IQ;
begin
  n := 0;
  for k := 0 to IQ-1 do
    if !iq[k].valid then n := n + 1; endif;
  endfor;
  return n;
end;

-- Pipeline empty and every accepted update complete
function quiet(): boolean;
begin
  for k := 0 to IQ-1 do
    if iq[k].valid then return false; endif;
  endfor;
  for l: slot_t do
    if head[l].valid then return false; endif;
    for g: stage_t do
      if st[g][l].valid then return false; endif;
    endfor;
  endfor;
  return !flushing & !draining & done = accepted;
end;

-- Active copy as seen through the cache
function image_ok(): boolean;
var x: count_t;
begin
  for r: row_t do
    for i: idx_t do
      x := mem[active][r][bank_of(i)][word_of(i)];
      for v: way_t do
        if line_holds(r, bank_of(i), v, active, word_of(i)) then
          x := data[r][bank_of(i)][v].value;
        endif;
      endfor;
      if x != ref[active][r][i] then return false; endif;
    endfor;
  endfor;
  return true;
end;

startstate
begin
  for c: copy_t do for r: row_t do for b: bank_t do for w: word_t do
    mem[c][r][b][w] := 0;
  endfor; endfor; endfor; endfor;
  for r: row_t do for b: bank_t do
    lru[r][b] := 0;
    for v: way_t do
      undefine tags[r][b][v];
      tags[r][b][v].valid := false;
      data[r][b][v].value := BAD;
      data[r][b][v].dirty := false;
    endfor;
  endfor; endfor;
  undefine iq;
  for k := 0 to IQ-1 do iq[k].valid := false; endfor;
  undefine head;
  head[0].valid := false;
  head[1].valid := false;
  undefine st;
  for g: stage_t do for l: slot_t do st[g][l].valid := false; endfor; endfor;
  active := 0;
  intake_copy := 0;
  flushing := false;
  undefine flush_way;
  undefine flush_copy;
  draining := false;
  undefine drain_copy;
  swap_busy := false;
  accepted := 0;
  markers := 0;
  done := 0;
  stalled := 0;
  for c: copy_t do for r: row_t do for i: idx_t do ref[c][r][i] := 0; endfor; endfor; endfor;
  undefine exp_est;
  undefine exp_val;
end;

rule "idle"
  !quiet()
==>
var t: tuple_t;
begin
  undefine t;
  cycle(0, false, t, 1, t, 1);
end;

rule "marker"
  !swap_busy & markers < NMARK & iq_free() >= 1
==>
var t: tuple_t;
begin
  undefine t;
  cycle(0, true, t, 1, t, 1);
end;

ruleset a: 0..NTUPLE-1; w: weight_t do
  rule "upd lane 0"
    accepted < NUPD & iq_free() >= 1
  ==>
  var t: tuple_t; u: tuple_t;
  begin
    for r: row_t do t[r] := tuple_of(a, r); endfor;
    undefine u;
    cycle(1, false, t, w, u, 1);
  end;
endruleset;

ruleset a: 0..NTUPLE-1; w: weight_t; b: 0..NTUPLE-1; v: weight_t do
  rule "upd lane 0 and lane 1"
    accepted + 2 <= NUPD & iq_free() >= 2
  ==>
  var t: tuple_t; u: tuple_t;
  begin
    for r: row_t do
      t[r] := tuple_of(a, r);
      u[r] := tuple_of(b, r);
    endfor;
    cycle(2, false, t, w, u, v);
  end;
endruleset;

invariant "counters equal the sequential model when the pipeline is empty"
  quiet() -> image_ok();
