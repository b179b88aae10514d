-- =============================================================================
-- write_path.m : write-path decision pipeline, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------
-- Each FIX_ switch set to 0 removes that fix from the design, so its
-- counterexample can be reproduced (run.sh takes NAME=VALUE overrides).

const
  LINES         : 2;
  WRITES        : 2;
  HINTS         : 2;
  CLAIMS        : 2;
  READS         : 1;
  MISS_DEPTH    : 2;
  LOG_DEPTH     : 2;
  WALK_SLOTS    : 2;
  ADVANCES      : 1;
  WRITE_BUDGET  : 3;
  HINT_BUDGET   : 1;
  READ_BUDGET   : 1;

  FIX_OLD_READ  : 1;
  FIX_COPY_SWAP : 1;
  FIX_GRANT     : 1;
  FIX_STALE     : 1;

type
  line_t  : 0..LINES-1;
  scan_t  : 0..LINES;
  ver_t   : 0..WRITE_BUDGET;
  ival_t  : 0..ADVANCES;
  gen_t   : 0..1;
  seq_t   : 0..WRITES+HINTS+CLAIMS+READS;
  wid_t   : scalarset(WRITES);
  hid_t   : scalarset(HINTS);
  cid_t   : scalarset(CLAIMS);
  rid_t   : scalarset(READS);
  slot_t  : scalarset(WALK_SLOTS);

  kind_t  : enum { K_WRITE, K_HINT, K_MARK };

  -- decision stream token (filter to walker, walker to writer)
  token_t : record
    kind : kind_t;
    widx : wid_t;
    hidx : hid_t;
    line : line_t;
    ival : ival_t;
    fwd  : boolean;
  end;

  miss_q_t : record
    count : 0..MISS_DEPTH;
    item  : array [0..MISS_DEPTH-1] of token_t;
  end;

  log_q_t : record
    count : 0..LOG_DEPTH;
    item  : array [0..LOG_DEPTH-1] of token_t;
  end;

  -- interceptor tables
  write_t : record
    st   : enum { W_FREE, W_HELD, W_ISSUED };
    rel  : boolean;
    line : line_t;
    ival : ival_t;
    ver  : ver_t;
    seq  : seq_t;
  end;

  hint_t : record
    held : boolean;
    line : line_t;
    ival : ival_t;
    seq  : seq_t;
  end;

  claim_t : record
    st   : enum { C_FREE, C_CLAIMED, C_ALLOC, C_COPIED };
    line : line_t;
    seq  : seq_t;
    data : ver_t;
  end;

  read_t : record
    held   : boolean;
    line   : line_t;
    seq    : seq_t;
    expect : ver_t;
  end;

  leaf_t : record
    valid : boolean;
    stamp : ival_t;
    ptr   : boolean;
  end;

  walk_t : record
    busy : boolean;
    op   : token_t;
  end;

var
  -- environment and reference
  cur_ival     : ival_t;
  advances     : 0..ADVANCES;
  mark_pending : boolean;
  next_seq     : seq_t;
  writes_used  : 0..WRITE_BUDGET;
  hints_used   : 0..HINT_BUDGET;
  reads_used   : 0..READ_BUDGET;
  last_ver     : array [line_t] of ver_t;
  start_ver    : array [line_t] of array [ival_t] of ver_t;
  logged       : array [line_t] of array [ival_t] of boolean;
  dram         : array [line_t] of ver_t;
  mram_done    : array [line_t] of boolean;
  mram_ver     : array [line_t] of ver_t;

  -- interceptor
  wr           : array [wid_t] of write_t;
  hint         : array [hid_t] of hint_t;
  claim        : array [cid_t] of claim_t;
  rd           : array [rid_t] of read_t;

  -- filter, one set of one way
  flt_valid    : boolean;
  flt_line     : line_t;
  flt_tag      : ival_t;
  flt_ival     : ival_t;
  sweep        : boolean;
  miss_q       : miss_q_t;

  -- trie walker
  trie         : array [gen_t] of array [line_t] of leaf_t;
  walk         : array [slot_t] of walk_t;
  walk_gen     : gen_t;
  window       : boolean;
  log_q        : log_q_t;

  -- undo-log writer
  undo_read    : boolean;
  undo_buf     : ver_t;
  undo_seg     : ival_t;

  -- redo copier
  copier       : enum { CP_IDLE, CP_SCAN, CP_DONE };
  copier_line  : scan_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function gen_of(i : ival_t) : gen_t;
begin
  return (i = 0) ? 0 : 1;
end;

function claim_live(c : cid_t) : boolean;
begin
  return claim[c].st = C_CLAIMED | claim[c].st = C_ALLOC;
end;

-- any older write on the line still without its B
function older_write(l : line_t; s : seq_t) : boolean;
begin
  return exists w : wid_t do
           wr[w].st != W_FREE & wr[w].line = l & wr[w].seq < s
         end;
end;

-- any older entry of any table on the line
function older_entry(l : line_t; s : seq_t) : boolean;
begin
  return older_write(l, s)
       | (exists h : hid_t do hint[h].held & hint[h].line = l & hint[h].seq < s end)
       | (exists c : cid_t do claim_live(c) & claim[c].line = l & claim[c].seq < s end)
       | (exists r : rid_t do rd[r].held & rd[r].line = l & rd[r].seq < s end);
end;

procedure miss_push(t : token_t);
begin
  miss_q.item[miss_q.count] := t;
  miss_q.count := miss_q.count + 1;
end;

procedure miss_pop();
begin
  for i := 0 to MISS_DEPTH - 2 do
    miss_q.item[i] := miss_q.item[i + 1];
  end;
  undefine miss_q.item[MISS_DEPTH - 1];
  miss_q.count := miss_q.count - 1;
end;

procedure log_push(t : token_t);
begin
  log_q.item[log_q.count] := t;
  log_q.count := log_q.count + 1;
end;

procedure log_pop();
begin
  for i := 0 to LOG_DEPTH - 2 do
    log_q.item[i] := log_q.item[i + 1];
  end;
  undefine log_q.item[LOG_DEPTH - 1];
  log_q.count := log_q.count - 1;
end;

procedure take_seq(var s : seq_t);
begin
  s := next_seq;
  next_seq := next_seq + 1;
end;

function tok_seq(t : token_t) : seq_t;
begin
  return t.kind = K_WRITE ? wr[t.widx].seq : hint[t.hidx].seq;
end;

function live_count(s : seq_t) : seq_t;
var n : seq_t;
begin
  n := 0;
  for w : wid_t do if wr[w].st != W_FREE & wr[w].seq < s then n := n + 1; end; end;
  for h : hid_t do if hint[h].held & hint[h].seq < s then n := n + 1; end; end;
  for c : cid_t do if claim_live(c) & claim[c].seq < s then n := n + 1; end; end;
  for r : rid_t do if rd[r].held & rd[r].seq < s then n := n + 1; end; end;
  return n;
end;

-- Ages are renumbered to 0..n-1 whenever an entry leaves, so that states
-- differing only in absolute age are merged.
procedure renumber();
var
  nw : array [wid_t] of seq_t;
  nh : array [hid_t] of seq_t;
  nc : array [cid_t] of seq_t;
  nr : array [rid_t] of seq_t;
  top : seq_t;
begin
  undefine nw; undefine nh; undefine nc; undefine nr;
  top := live_count(WRITES + HINTS + CLAIMS + READS);
  for w : wid_t do if wr[w].st != W_FREE then nw[w] := live_count(wr[w].seq); end; end;
  for h : hid_t do if hint[h].held then nh[h] := live_count(hint[h].seq); end; end;
  for c : cid_t do if claim_live(c) then nc[c] := live_count(claim[c].seq); end; end;
  for r : rid_t do if rd[r].held then nr[r] := live_count(rd[r].seq); end; end;
  for w : wid_t do if wr[w].st != W_FREE then wr[w].seq := nw[w]; end; end;
  for h : hid_t do if hint[h].held then hint[h].seq := nh[h]; end; end;
  for c : cid_t do if claim_live(c) then claim[c].seq := nc[c]; end; end;
  for r : rid_t do if rd[r].held then rd[r].seq := nr[r]; end; end;
  next_seq := top;
end;

-- release of a write or hint entry
procedure release(t : token_t);
begin
  if t.kind = K_WRITE then
    wr[t.widx].rel := true;
  else
    undefine hint[t.hidx];
    hint[t.hidx].held := false;
    renumber();
  end;
end;

-- fill from the trie walker, evicting the only way
procedure filter_fill(l : line_t; tag : ival_t);
begin
  if FIX_STALE = 1 & tag < flt_ival then
    return;
  end;
  flt_valid := true;
  flt_line  := l;
  flt_tag   := tag;
end;

function quiet() : boolean;
begin
  return (forall w : wid_t do wr[w].st = W_FREE end)
       & (forall h : hid_t do !hint[h].held end)
       & (forall c : cid_t do claim[c].st = C_FREE end)
       & (forall r : rid_t do !rd[r].held end)
       & (forall s : slot_t do !walk[s].busy end)
       & miss_q.count = 0 & log_q.count = 0 & !undo_read & !mark_pending
       & copier != CP_SCAN;
end;

-- -----------------------------------------------------------------------------
-- L2 requests and interval advance
-- -----------------------------------------------------------------------------

ruleset w : wid_t; l : line_t do
  rule "accept write"
    wr[w].st = W_FREE & writes_used < WRITE_BUDGET & !mark_pending
    & miss_q.count < MISS_DEPTH
  ==>
  var t : token_t;
  begin
    writes_used := writes_used + 1;
    last_ver[l] := last_ver[l] + 1;
    wr[w].st    := W_HELD;
    wr[w].line  := l;
    wr[w].ival  := cur_ival;
    wr[w].ver   := last_ver[l];
    take_seq(wr[w].seq);

    -- filter lookup in the handshake cycle
    if flt_valid & flt_line = l & flt_tag = cur_ival then
      wr[w].rel := true;
    else
      wr[w].rel := false;
      t.kind := K_WRITE;
      t.widx := w;
      undefine t.hidx;
      t.line := l;
      t.ival := cur_ival;
      t.fwd  := false;
      miss_push(t);
    end;
  end;
end;

ruleset h : hid_t; l : line_t do
  rule "accept hint"
    !hint[h].held & hints_used < HINT_BUDGET & !mark_pending
    & miss_q.count < MISS_DEPTH
  ==>
  var t : token_t;
  begin
    hints_used := hints_used + 1;

    -- a hit drops the hint
    if !(flt_valid & flt_line = l & flt_tag = cur_ival) then
      hint[h].held := true;
      hint[h].line := l;
      hint[h].ival := cur_ival;
      take_seq(hint[h].seq);
      t.kind := K_HINT;
      undefine t.widx;
      t.hidx := h;
      t.line := l;
      t.ival := cur_ival;
      t.fwd  := false;
      miss_push(t);
    end;
  end;
end;

ruleset r : rid_t; l : line_t do
  rule "accept read"
    !rd[r].held & reads_used < READ_BUDGET
  ==>
  begin
    reads_used    := reads_used + 1;
    rd[r].held    := true;
    rd[r].line    := l;
    rd[r].expect  := last_ver[l];
    take_seq(rd[r].seq);
  end;
end;

rule "advance"
  advances < ADVANCES & !mark_pending
==>
begin
  advances := advances + 1;
  cur_ival := cur_ival + 1;
  for l : line_t do
    start_ver[l][cur_ival] := last_ver[l];
  end;
  mark_pending := true;
end;

-- The mark enters the stream after every write accepted up to the advance.
-- AW stays blocked until it is in.
rule "insert mark"
  mark_pending & miss_q.count < MISS_DEPTH
==>
var t : token_t;
begin
  undefine t;
  t.kind := K_MARK;
  t.ival := cur_ival;
  t.fwd  := false;
  miss_push(t);
  flt_ival     := cur_ival;
  sweep        := true;
  mark_pending := false;
end;

-- -----------------------------------------------------------------------------
-- Filter sweep
-- -----------------------------------------------------------------------------

rule "sweep"
  sweep
==>
begin
  if flt_valid & flt_tag < flt_ival then
    flt_valid := false;
    undefine flt_line;
    undefine flt_tag;
  end;
  sweep := false;
end;

-- -----------------------------------------------------------------------------
-- Trie walker
-- -----------------------------------------------------------------------------

ruleset s : slot_t do
  rule "walker take"
    miss_q.count > 0 & miss_q.item[0].kind != K_MARK & !walk[s].busy
  ==>
  begin
    walk[s].busy := true;
    walk[s].op   := miss_q.item[0];
    miss_pop();
  end;
end;

-- A mark passes only with the walker empty, so every decision of the old
-- interval is made before it.
rule "walker mark"
  miss_q.count > 0 & miss_q.item[0].kind = K_MARK
  & (forall s : slot_t do !walk[s].busy end) & log_q.count < LOG_DEPTH
==>
var g : gen_t;
begin
  g := gen_of(miss_q.item[0].ival);
  if g != walk_gen then
    walk_gen := g;
    window   := true;
  end;
  log_push(miss_q.item[0]);
  miss_pop();
end;

ruleset s : slot_t do
  rule "walker decide"
    walk[s].busy & log_q.count < LOG_DEPTH
    & !(exists o : slot_t do
          o != s & walk[o].busy & walk[o].op.line = walk[s].op.line
          & tok_seq(walk[o].op) < tok_seq(walk[s].op)
        end)
  ==>
  var op : token_t; l : line_t; g : gen_t; p : gen_t;
  begin
    op := walk[s].op;
    l  := op.line;
    g  := gen_of(op.ival);
    assert g = walk_gen "decision on the trie of another generation";

    if trie[g][l].valid & trie[g][l].stamp = op.ival then
      -- logged before, evicted from the filter
      release(op);
    else
      trie[g][l].valid := true;
      trie[g][l].stamp := op.ival;

      -- forward check on the previous trie
      p := 1 - g;
      if window & trie[p][l].valid & !trie[p][l].ptr then
        trie[p][l].ptr := true;
        op.fwd := true;
      end;
      log_push(op);
    end;
    filter_fill(l, op.ival);

    undefine walk[s].op;
    walk[s].busy := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- Undo-log writer
-- -----------------------------------------------------------------------------

rule "writer mark"
  log_q.count > 0 & log_q.item[0].kind = K_MARK
==>
begin
  undo_seg := log_q.item[0].ival;
  log_pop();
end;

-- Without FIX_OLD_READ the old-line read may pass an older write on the
-- line that is released but has no B yet.
rule "writer old line read"
  log_q.count > 0 & log_q.item[0].kind != K_MARK & !undo_read
  & (FIX_OLD_READ = 0 | !older_write(log_q.item[0].line, tok_seq(log_q.item[0])))
==>
begin
  undo_buf  := dram[log_q.item[0].line];
  undo_read := true;
end;

rule "writer record b"
  undo_read
==>
var op : token_t;
begin
  op := log_q.item[0];
  assert op.ival = undo_seg "record outside its own ring segment";
  assert !logged[op.line][op.ival] "second record for a line in one interval";
  assert undo_buf = start_ver[op.line][op.ival] "record holds a line other than at interval start";
  logged[op.line][op.ival] := true;

  if op.fwd then
    assert undo_buf = start_ver[op.line][1] "forward copies a line other than at the redo boundary";
    mram_done[op.line] := true;
    mram_ver[op.line]  := undo_buf;
  end;

  release(op);
  undo_read := false;
  undefine undo_buf;
  log_pop();
end;

-- -----------------------------------------------------------------------------
-- Interceptor release and DRAM
-- -----------------------------------------------------------------------------

ruleset w : wid_t do
  rule "issue write"
    wr[w].st = W_HELD & wr[w].rel & !older_entry(wr[w].line, wr[w].seq)
  ==>
  begin
    assert logged[wr[w].line][wr[w].ival] "DRAM write before its old line is logged";
    wr[w].st := W_ISSUED;
  end;

  rule "write b"
    wr[w].st = W_ISSUED
  ==>
  begin
    dram[wr[w].line] := wr[w].ver;
    undefine wr[w];
    wr[w].st := W_FREE;
    renumber();
  end;
end;

ruleset r : rid_t do
  rule "read data"
    rd[r].held & !older_write(rd[r].line, rd[r].seq)
  ==>
  begin
    assert dram[rd[r].line] = rd[r].expect "read returns other than the older write";
    undefine rd[r];
    rd[r].held := false;
    renumber();
  end;
end;

-- -----------------------------------------------------------------------------
-- Redo copier
-- -----------------------------------------------------------------------------

rule "copier start"
  copier = CP_IDLE & advances > 0 & (FIX_COPY_SWAP = 0 | walk_gen = 1)
==>
begin
  copier      := CP_SCAN;
  copier_line := 0;
end;

rule "copier skip"
  copier = CP_SCAN & copier_line < LINES
  & !(trie[0][copier_line].valid & !trie[0][copier_line].ptr)
==>
begin
  copier_line := copier_line + 1;
end;

ruleset c : cid_t do
  rule "copier claim"
    copier = CP_SCAN & copier_line < LINES
    & trie[0][copier_line].valid & !trie[0][copier_line].ptr
    & claim[c].st = C_FREE
  ==>
  begin
    claim[c].st   := C_CLAIMED;
    claim[c].line := copier_line;
    take_seq(claim[c].seq);
    copier_line   := copier_line + 1;
  end;

  -- Without FIX_GRANT the trie claim is sent before the grant, so it can
  -- overtake the decision of an older write on the line.
  rule "copier trie claim"
    claim[c].st = C_CLAIMED
    & (FIX_GRANT = 0 | !older_write(claim[c].line, claim[c].seq))
  ==>
  begin
    if trie[0][claim[c].line].valid & !trie[0][claim[c].line].ptr then
      trie[0][claim[c].line].ptr := true;
      claim[c].st := C_ALLOC;
    else
      undefine claim[c];
      claim[c].st := C_FREE;
      renumber();
    end;
  end;

  rule "copier read"
    claim[c].st = C_ALLOC & !older_write(claim[c].line, claim[c].seq)
  ==>
  begin
    claim[c].data := dram[claim[c].line];
    claim[c].st   := C_COPIED;
    undefine claim[c].seq;
    renumber();
  end;

  rule "copier mram write"
    claim[c].st = C_COPIED
  ==>
  begin
    assert claim[c].data = start_ver[claim[c].line][1] "copier copies a line other than at the redo boundary";
    mram_done[claim[c].line] := true;
    mram_ver[claim[c].line]  := claim[c].data;
    undefine claim[c];
    claim[c].st := C_FREE;
  end;
end;

rule "copier done"
  copier = CP_SCAN & copier_line = LINES
  & (forall c : cid_t do claim[c].st = C_FREE end)
==>
begin
  copier := CP_DONE;
  window := false;
  undefine copier_line;
end;

-- -----------------------------------------------------------------------------
-- Idle
-- -----------------------------------------------------------------------------
-- Every other rule moves a request forward or spends budget, so the graph has
-- no other cycle. With deadlock detection on, a state with no enabled rule
-- that is not idle is reported, and every path ends idle.

rule "idle"
  quiet()
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  undefine wr;
  undefine hint;
  undefine claim;
  undefine rd;
  undefine miss_q;
  undefine log_q;
  undefine walk;
  undefine trie;
  undefine start_ver;
  undefine mram_ver;
  undefine flt_line;
  undefine flt_tag;
  undefine undo_buf;
  undefine copier_line;

  cur_ival     := 0;
  advances     := 0;
  mark_pending := false;
  next_seq     := 0;
  writes_used  := 0;
  hints_used   := 0;
  reads_used   := 0;
  for l : line_t do
    last_ver[l]     := 0;
    start_ver[l][0] := 0;
    dram[l]         := 0;
    mram_done[l]    := false;
    for i : ival_t do
      logged[l][i] := false;
    end;
    for g : gen_t do
      trie[g][l].valid := false;
      trie[g][l].ptr   := false;
    end;
  end;
  for w : wid_t do wr[w].st := W_FREE; end;
  for h : hid_t do hint[h].held := false; end;
  for c : cid_t do claim[c].st := C_FREE; end;
  for r : rid_t do rd[r].held := false; end;
  for s : slot_t do walk[s].busy := false; end;
  miss_q.count := 0;
  log_q.count  := 0;
  flt_valid    := false;
  flt_ival     := 0;
  sweep        := false;
  walk_gen     := 0;
  window       := false;
  undo_read    := false;
  undo_seg     := 0;
  copier       := CP_IDLE;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "swept filter holds only current tags"
  sweep | !flt_valid | flt_tag = flt_ival;

invariant "writes land in order"
  quiet() -> forall l : line_t do dram[l] = last_ver[l] end;

invariant "redo set complete after the copier"
  (quiet() & copier = CP_DONE)
  -> forall l : line_t do
       (trie[0][l].valid -> trie[0][l].ptr)
       & (trie[0][l].ptr -> mram_done[l])
     end;

invariant "copies hold the boundary version"
  forall l : line_t do
    mram_done[l] -> mram_ver[l] = start_ver[l][1]
  end;
