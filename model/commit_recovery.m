-- =============================================================================
-- commit_recovery.m : MRAM commit and recovery under power loss
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------
-- A FIX_ switch set to 0 restores the behaviour without that fix. A DEC_
-- switch set to 0 removes one of the binding decisions, to show what it
-- protects against.

const
  LINES          : 1;
  POOL           : 4;
  ARENAS         : 4;
  CHAIN          : 3;
  BOUNDS         : 4;
  WRITE_BUDGET   : 2;
  NMSG           : 3;
  POWER_BUDGET   : 1;
  FAULT_BUDGET   : 1;
  ROLL_BUDGET    : 1;
  LOST_BUDGET    : 0;

  FIX_DRAIN      : 1;
  FIX_DROP_FIRST : 1;
  FIX_DROP_BOTH  : 1;
  FIX_CUT_WAIT   : 1;
  FIX_SRC_CHECK  : 1;
  FIX_MARK_BASE  : 1;
  DEC_LINE_CRC   : 1;
  DEC_FOLD_ALL   : 1;
  DEC_LATE_FREE  : 1;
  FIX_RING_ROOM  : 1;

  GARBAGE        : WRITE_BUDGET + 1;
  -- The ring has room for one checkpoint's lines beyond the pool, so a new
  -- tail entry never overwrites a free entry of the fall-back superblock.
  RING           : POOL + LINES * FIX_RING_ROOM;
  POS_MAX        : POOL + 2 * BOUNDS + 2;
  SEQ_MAX        : 2 * BOUNDS + 8;

type
  line_t  : 0..LINES-1;
  pid_t   : 0..POOL;
  aid_t   : scalarset(ARENAS);
  bnd_t   : 0..BOUNDS;
  ver_t   : 0..GARBAGE;
  pos_t   : 0..POS_MAX;
  seq_t   : 0..SEQ_MAX;
  slot_t  : 0..1;
  len_t   : 0..CHAIN;
  mid_t   : scalarset(NMSG);
  ptrs_t  : array [line_t] of pid_t;
  vers_t  : array [line_t] of ver_t;
  flags_t : array [line_t] of boolean;

  entry_t : record
    arena : aid_t;
    gen   : bnd_t;
  end;

  sb_t : record
    ok        : boolean;
    seq       : seq_t;
    len       : len_t;
    chain     : array [0..CHAIN-1] of entry_t;
    base_area : slot_t;
    base_ok   : boolean;
    base_bnd  : bnd_t;
    mark      : boolean;
    head      : pos_t;
    tail      : pos_t;
  end;

  arena_t : record
    leaf_set : boolean;
    leaf_gen : bnd_t;
    root_set : boolean;
    root_gen : bnd_t;
    ptr      : ptrs_t;
    ok       : boolean;
  end;

  pool_t : record
    ver  : ver_t;
    addr : line_t;
    ok   : boolean;
  end;

  base_t : record
    ver : ver_t;
    ok  : boolean;
  end;

  kind_t : enum { K_DATA, K_LEAF, K_ROOT, K_RING, K_BASE, K_SB };

  msg_t : record
    st     : enum { M_FREE, M_REQ, M_RSP };
    kind   : kind_t;
    pool   : pid_t;
    arena  : aid_t;
    area   : slot_t;
    slot   : slot_t;
    line   : line_t;
    ver    : ver_t;
    gen    : bnd_t;
    ptr    : ptrs_t;
    pos    : pos_t;
  end;

  job_t : enum {
    J_IDLE,
    J_COPY, J_NODES, J_SB,
    J_CONS_NODES, J_CONS_SB,
    J_MARK_SB, J_APPLY, J_APPLY_SB,
    J_DROP, J_DROP_SB, J_DROP_SB2,
    J_CUT_SB
  };

  prev_t : enum { P_NONE, P_PENDING, P_BUSY, P_DONE };

var
  -- MRAM
  sb          : array [slot_t] of sb_t;
  arena       : array [aid_t] of arena_t;
  pool        : array [1..POOL] of pool_t;
  base        : array [slot_t] of array [line_t] of base_t;
  ring        : array [0..RING-1] of pid_t;

  -- MRAM channel
  msg         : array [mid_t] of msg_t;

  -- DRAM and history
  dram        : vers_t;
  mem_at      : array [bnd_t] of vers_t;
  real_bnd    : array [bnd_t] of boolean;
  mid_ver     : vers_t;
  mid_gen     : bnd_t;

  -- engine
  gen         : bnd_t;
  cur_dirty   : flags_t;
  prev_dirty  : flags_t;
  prev_gen    : bnd_t;
  prev_state  : prev_t;
  prev_ptr    : ptrs_t;
  prev_arena  : aid_t;
  fmt_busy    : boolean;
  job         : job_t;
  pend        : 0..NMSG;
  head        : pos_t;
  tail        : pos_t;
  limit       : pos_t;
  eng_sb      : array [slot_t] of sb_t;
  newest      : slot_t;
  nsb         : sb_t;
  work_arena  : aid_t;
  work_ptr    : ptrs_t;
  abort_req   : boolean;
  drop_req    : boolean;
  roll_req    : boolean;
  restarting  : boolean;
  cut_bnd     : bnd_t;
  dead        : boolean;
  apply_bad   : boolean;

  -- budgets
  writes_used : 0..WRITE_BUDGET;
  power_used  : 0..POWER_BUDGET;
  fault_used  : 0..FAULT_BUDGET;
  roll_used   : 0..ROLL_BUDGET;
  lost_used   : 0..LOST_BUDGET;

-- -----------------------------------------------------------------------------
-- Reference checks on MRAM
-- -----------------------------------------------------------------------------

function entry_ok(e : entry_t) : boolean;
begin
  return arena[e.arena].ok & arena[e.arena].leaf_set & arena[e.arena].root_set
       & arena[e.arena].leaf_gen = e.gen & arena[e.arena].root_gen = e.gen;
end;

function refs_pool(p : pid_t) : boolean;
begin
  return exists s : slot_t do
           sb[s].ok & exists i : 0..CHAIN-1 do
             i < sb[s].len
             & arena[sb[s].chain[i].arena].leaf_set
             & arena[sb[s].chain[i].arena].leaf_gen = sb[s].chain[i].gen
             & exists l : line_t do arena[sb[s].chain[i].arena].ptr[l] = p end
           end
         end;
end;

function refs_arena(a : aid_t) : boolean;
begin
  return exists s : slot_t do
           sb[s].ok & exists i : 0..CHAIN-1 do
             i < sb[s].len & sb[s].chain[i].arena = a
           end
         end;
end;

function refs_area(x : slot_t) : boolean;
begin
  return exists s : slot_t do sb[s].ok & sb[s].base_ok & sb[s].base_area = x end;
end;

-- -----------------------------------------------------------------------------
-- Recovery: validate pass, then apply
-- -----------------------------------------------------------------------------

procedure try_sb(s : slot_t; var found : boolean; var bnd : bnd_t; var mem : vers_t;
                 var plen : len_t);
var
  need   : len_t;
  have   : flags_t;
  going  : boolean;
  p      : pid_t;
begin
  found := false;
  undefine mem;
  for l : line_t do have[l] := false; end;

  -- base image
  if sb[s].base_ok then
    going := true;
    for l : line_t do
      if !base[sb[s].base_area][l].ok then going := false; end;
    end;
    if !going then return; end;
    for l : line_t do
      mem[l]  := base[sb[s].base_area][l].ver;
      have[l] := true;
    end;
  end;

  -- shortest prefix allowed
  if sb[s].base_ok & (FIX_MARK_BASE = 1 | !sb[s].mark) then
    need := 0;
  else
    need := 1;
  end;

  -- longest valid prefix
  plen  := 0;
  going := true;
  for i : 0..CHAIN-1 do
    if going & i < sb[s].len then
      if !entry_ok(sb[s].chain[i]) then
        going := false;
      else
        for l : line_t do
          p := arena[sb[s].chain[i].arena].ptr[l];
          if p != 0 & DEC_LINE_CRC = 1 & !(pool[p].ok & pool[p].addr = l) then
            going := false;
          end;
        end;
        if going then
          for l : line_t do
            p := arena[sb[s].chain[i].arena].ptr[l];
            if p != 0 then
              mem[l]  := pool[p].ver;
              have[l] := true;
            end;
          end;
          plen := plen + 1;
        end;
      end;
    end;
  end;

  if plen < need then return; end;
  for l : line_t do
    if !have[l] then return; end;
  end;
  found := true;
  bnd   := (plen = 0) ? sb[s].base_bnd : sb[s].chain[plen - 1].gen;
end;

procedure recover(var found : boolean; var bnd : bnd_t; var mem : vers_t;
                  var chosen : slot_t; var plen : len_t);
var
  first : slot_t;
begin
  found := false;
  undefine bnd;
  undefine mem;
  undefine chosen;
  undefine plen;
  if sb[0].ok & (!sb[1].ok | sb[0].seq > sb[1].seq) then
    first := 0;
  else
    first := 1;
  end;
  if sb[first].ok then
    try_sb(first, found, bnd, mem, plen);
    chosen := first;
  end;
  if !found & sb[1 - first].ok then
    try_sb(1 - first, found, bnd, mem, plen);
    chosen := 1 - first;
  end;
  if !found then
    undefine bnd;
    undefine mem;
    undefine chosen;
    undefine plen;
  end;
end;

function recovery_ok() : boolean;
var
  found  : boolean;
  bnd    : bnd_t;
  mem    : vers_t;
  chosen : slot_t;
  plen   : len_t;
begin
  recover(found, bnd, mem, chosen, plen);
  if found then
    return real_bnd[bnd] & mem = mem_at[bnd];
  end;
  return true;
end;

-- A valid base image is always a recovery point on its own, so recovery may
-- report none only when no superblock offers one.
function recovery_available() : boolean;
var
  found  : boolean;
  bnd    : bnd_t;
  mem    : vers_t;
  chosen : slot_t;
  plen   : len_t;
begin
  recover(found, bnd, mem, chosen, plen);
  return found
       | !exists s : slot_t do
            sb[s].ok & sb[s].base_ok & real_bnd[sb[s].base_bnd]
            & forall l : line_t do base[sb[s].base_area][l].ok end
          end;
end;

-- -----------------------------------------------------------------------------
-- Engine helpers
-- -----------------------------------------------------------------------------

function free_msgs() : 0..NMSG;
var n : 0..NMSG;
begin
  n := 0;
  for m : mid_t do if msg[m].st = M_FREE then n := n + 1; end; end;
  return n;
end;

procedure send(kind : kind_t; var m0 : msg_t);
begin
  m0.st   := M_REQ;
  m0.kind := kind;
  pend    := pend + 1;
end;

function msg_slot() : mid_t;
begin
  for m : mid_t do
    if msg[m].st = M_FREE then return m; end;
  end;
  error "no free message slot";
end;

procedure send_data(p : pid_t; l : line_t; v : ver_t);
var m : mid_t;
begin
  m := msg_slot();
  send(K_DATA, msg[m]);
  msg[m].pool := p;
  msg[m].line := l;
  msg[m].ver  := v;
end;

procedure send_node(kind : kind_t; a : aid_t; g : bnd_t; ptr : ptrs_t);
var m : mid_t;
begin
  m := msg_slot();
  send(kind, msg[m]);
  msg[m].arena := a;
  msg[m].gen   := g;
  if kind = K_LEAF then msg[m].ptr := ptr; end;
end;

procedure send_ring(p : pid_t);
var m : mid_t;
begin
  m := msg_slot();
  send(K_RING, msg[m]);
  msg[m].pool := p;
  msg[m].pos  := tail;
  tail := tail + 1;
end;

procedure send_base(x : slot_t; l : line_t; v : ver_t);
var m : mid_t;
begin
  m := msg_slot();
  send(K_BASE, msg[m]);
  msg[m].area := x;
  msg[m].line := l;
  msg[m].ver  := v;
end;

procedure send_sb();
var m : mid_t;
begin
  m := msg_slot();
  send(K_SB, msg[m]);
  msg[m].slot := 1 - newest;
end;

-- next superblock image from the newest one
procedure stage_sb();
begin
  nsb      := eng_sb[newest];
  nsb.ok   := true;
  nsb.seq  := eng_sb[newest].seq + 1;
  nsb.mark := false;
end;

procedure chain_drop_first();
begin
  for i : 0..CHAIN-2 do
    nsb.chain[i] := nsb.chain[i + 1];
  end;
  undefine nsb.chain[CHAIN - 1];
  nsb.len := nsb.len - 1;
end;

function arena_free(a : aid_t) : boolean;
begin
  return !(exists s : slot_t do
             eng_sb[s].ok & exists i : 0..CHAIN-1 do
               i < eng_sb[s].len & eng_sb[s].chain[i].arena = a
             end
           end);
end;

function dirty_count() : 0..LINES;
var n : 0..LINES;
begin
  n := 0;
  for l : line_t do if prev_dirty[l] then n := n + 1; end; end;
  return n;
end;

function job_kind_ok(k : kind_t) : boolean;
begin
  switch job
    case J_COPY:                   return k = K_DATA;
    case J_NODES:                  return k = K_LEAF | k = K_ROOT;
    case J_CONS_NODES:             return k = K_LEAF | k = K_ROOT | k = K_RING;
    case J_APPLY:                  return k = K_BASE | k = K_RING;
    case J_DROP:                   return k = K_RING;
    case J_SB, J_CONS_SB, J_MARK_SB, J_APPLY_SB, J_DROP_SB, J_DROP_SB2, J_CUT_SB:
                                   return k = K_SB;
  else
    return false;
  end;
end;

function engine_quiet() : boolean;
begin
  return job = J_IDLE & pend = 0 & !abort_req & !drop_req & !roll_req & !restarting
       & (prev_state = P_NONE | prev_state = P_DONE)
       & forall m : mid_t do msg[m].st = M_FREE end;
end;

-- -----------------------------------------------------------------------------
-- Environment: L2 writes, boundaries, events
-- -----------------------------------------------------------------------------

-- L2 writes, undo boundaries, slot formatting and a lost trie touch only
-- state that the committer does not read, so they are taken only while the
-- committer is idle.

function engine_idle() : boolean;
begin
  return job = J_IDLE & pend = 0;
end;

ruleset l : line_t do
  rule "l2 write"
    !dead & engine_idle() & !roll_req & !restarting & writes_used < WRITE_BUDGET
  ==>
  begin
    writes_used  := writes_used + 1;
    dram[l]      := writes_used;
    cur_dirty[l] := true;
  end;
end;

rule "undo boundary"
  !dead & engine_idle() & roll_used < ROLL_BUDGET & mid_gen != gen & !roll_req & !restarting
==>
begin
  mid_ver := dram;
  mid_gen := gen;
end;

-- The redo boundary waits for the previous trie to be committed, for a
-- formatted build slot and for a rollback to be released. A trie with no
-- line is committed too, so that its boundary is a recovery point.
rule "redo boundary"
  !dead & gen < BOUNDS - 1 & !fmt_busy & !roll_req & !restarting & !drop_req
  & (prev_state = P_NONE | prev_state = P_DONE)
==>
begin
  gen            := gen + 1;
  mem_at[gen]    := dram;
  real_bnd[gen]  := true;
  prev_dirty     := cur_dirty;
  prev_gen       := gen;
  undefine prev_ptr;
  undefine prev_arena;
  prev_state     := P_PENDING;
  for l : line_t do cur_dirty[l] := false; end;
  fmt_busy       := true;
end;

rule "slot formatted"
  fmt_busy & engine_idle()
==>
begin
  fmt_busy := false;
end;

rule "trie lost"
  !dead & engine_idle() & lost_used < LOST_BUDGET
==>
begin
  lost_used := lost_used + 1;
  for l : line_t do
    cur_dirty[l] := (DEC_FOLD_ALL = 1);
  end;
end;

-- An undo rollback to an undo boundary of the previous generation crosses the
-- redo boundary. Once DRAM is replayed that boundary is no longer a state of
-- the run, so no superblock may still offer it.

procedure replay();
begin
  dram          := mid_ver;
  real_bnd[gen] := false;
  for l : line_t do
    cur_dirty[l]  := cur_dirty[l] | prev_dirty[l];
    prev_dirty[l] := false;
  end;
  if prev_state = P_PENDING then
    prev_state := P_NONE;
  end;
  roll_req := false;
end;

rule "rollback request"
  !dead & roll_used < ROLL_BUDGET & gen > 0 & mid_gen = gen - 1 & !roll_req & !restarting
==>
begin
  roll_used := roll_used + 1;
  roll_req  := true;

  switch prev_state
    case P_BUSY:
      abort_req := true;
      if FIX_DRAIN = 0 then
        -- abort at once, outstanding responses left behind
        pend := 0;
        if job != J_SB then
          head       := eng_sb[newest].head;
          job        := J_IDLE;
          prev_state := P_NONE;
          abort_req  := false;
        end;
      end;
    case P_DONE:
      if eng_sb[newest].len > 0 & eng_sb[newest].chain[eng_sb[newest].len - 1].gen = gen then
        drop_req := true;
      end;
  else
  end;

  if FIX_DROP_FIRST = 0 then
    replay();
  end;
end;

-- The replay waits until the crossed trie is aborted or its drop has landed.
rule "rollback replay"
  roll_req & !drop_req & !abort_req
==>
begin
  replay();
end;

ruleset s : slot_t do
  rule "corrupt superblock"
    !dead & fault_used < FAULT_BUDGET & sb[s].ok
  ==>
  begin
    fault_used := fault_used + 1;
    sb[s].ok   := false;
  end;
end;

ruleset p : 1..POOL do
  rule "corrupt data line"
    !dead & fault_used < FAULT_BUDGET & pool[p].ok & refs_pool(p)
  ==>
  begin
    fault_used  := fault_used + 1;
    pool[p].ok  := false;
    pool[p].ver := GARBAGE;
  end;
end;

ruleset a : aid_t do
  rule "corrupt trie node"
    !dead & fault_used < FAULT_BUDGET & arena[a].ok & refs_arena(a)
  ==>
  begin
    fault_used  := fault_used + 1;
    arena[a].ok := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- MRAM: writes land in any order, then respond
-- -----------------------------------------------------------------------------

ruleset m : mid_t do
  rule "mram write lands"
    msg[m].st = M_REQ
  ==>
  var q : 0..RING-1;
  begin
    switch msg[m].kind
      case K_DATA:
        assert !refs_pool(msg[m].pool) "data line written while a superblock references it";
        pool[msg[m].pool].ver  := msg[m].ver;
        pool[msg[m].pool].addr := msg[m].line;
        pool[msg[m].pool].ok   := true;
      case K_LEAF:
        assert !refs_arena(msg[m].arena) "trie arena written while a superblock references it";
        arena[msg[m].arena].leaf_set := true;
        arena[msg[m].arena].leaf_gen := msg[m].gen;
        arena[msg[m].arena].ptr      := msg[m].ptr;
        arena[msg[m].arena].ok       := true;
      case K_ROOT:
        assert !refs_arena(msg[m].arena) "trie arena written while a superblock references it";
        arena[msg[m].arena].root_set := true;
        arena[msg[m].arena].root_gen := msg[m].gen;
      case K_RING:
        assert forall s : slot_t do
                 !(sb[s].ok & msg[m].pos >= sb[s].head + RING & msg[m].pos < sb[s].tail + RING)
               end "free ring entry overwritten while a superblock still lists it";
        q := msg[m].pos % RING;
        ring[q] := msg[m].pool;
      case K_BASE:
        assert !refs_area(msg[m].area) "base image area written while a superblock uses it";
        base[msg[m].area][msg[m].line].ver := msg[m].ver;
        base[msg[m].area][msg[m].line].ok  := true;
      case K_SB:
        sb[msg[m].slot] := nsb;
    end;
    msg[m].st := M_RSP;
  end;

  rule "engine takes response"
    msg[m].st = M_RSP
  ==>
  begin
    assert pend > 0 & job_kind_ok(msg[m].kind) "response the engine does not expect";
    pend := pend - 1;
    if msg[m].kind = K_SB then
      -- a line freed by this superblock is allocatable after the next one
      limit := (DEC_LATE_FREE = 1) ? eng_sb[newest].tail : nsb.tail;
      newest := 1 - newest;
      eng_sb[newest] := nsb;
    end;
    undefine msg[m];
    msg[m].st := M_FREE;
  end;
end;

-- -----------------------------------------------------------------------------
-- Committer: copy, leaves, root, superblock
-- -----------------------------------------------------------------------------

rule "commit start"
  !dead & job = J_IDLE & prev_state = P_PENDING & !abort_req & !drop_req & !roll_req
  & eng_sb[newest].len < CHAIN & head + dirty_count() <= limit
  & free_msgs() >= LINES
==>
begin
  prev_state := P_BUSY;
  for l : line_t do
    if prev_dirty[l] then
      prev_ptr[l] := ring[head % RING];
      head := head + 1;
      send_data(prev_ptr[l], l, mem_at[prev_gen][l]);
    else
      prev_ptr[l] := 0;
    end;
  end;
  job := J_COPY;
end;

-- Leaves and root are issued in that order but may land in any order, and
-- the superblock waits for both responses.
ruleset a : aid_t do
  rule "commit nodes"
    job = J_COPY & pend = 0 & !abort_req & arena_free(a)
  ==>
  begin
    prev_arena := a;
    send_node(K_LEAF, a, prev_gen, prev_ptr);
    send_node(K_ROOT, a, prev_gen, prev_ptr);
    job := J_NODES;
  end;
end;

rule "commit superblock"
  job = J_NODES & pend = 0 & !abort_req
==>
begin
  stage_sb();
  nsb.chain[nsb.len].arena := prev_arena;
  nsb.chain[nsb.len].gen   := prev_gen;
  nsb.len  := nsb.len + 1;
  nsb.head := head;
  nsb.tail := tail;
  send_sb();
  job := J_SB;
end;

rule "commit done"
  job = J_SB & pend = 0
==>
begin
  job := J_IDLE;
  if abort_req then
    -- the superblock landed, so the trie is committed and must be dropped
    abort_req := false;
    drop_req  := true;
  end;
  prev_state := P_DONE;
  undefine prev_ptr;
  undefine prev_arena;
end;

-- Abort waits for every outstanding response, because a late write would
-- otherwise land on a line that is handed out again.
rule "commit abort"
  abort_req & pend = 0 & job != J_SB & job != J_IDLE
==>
begin
  head       := eng_sb[newest].head;
  job        := J_IDLE;
  prev_state := P_NONE;
  abort_req  := false;
  undefine prev_ptr;
  undefine prev_arena;
end;

-- -----------------------------------------------------------------------------
-- Drop of a committed trie after a rollback
-- -----------------------------------------------------------------------------

rule "drop start"
  !dead & drop_req & job = J_IDLE & pend = 0
==>
var e : entry_t;
begin
  e := eng_sb[newest].chain[eng_sb[newest].len - 1];
  for l : line_t do
    if arena[e.arena].ptr[l] != 0 then
      send_ring(arena[e.arena].ptr[l]);
    end;
  end;
  job := J_DROP;
end;

rule "drop superblock"
  job = J_DROP & pend = 0
==>
begin
  stage_sb();
  undefine nsb.chain[nsb.len - 1];
  nsb.len  := nsb.len - 1;
  nsb.tail := tail;
  send_sb();
  job := J_DROP_SB;
end;

-- The drop is written to both slots. Otherwise the fall-back superblock
-- still offers the dropped trie.
rule "drop second superblock"
  job = J_DROP_SB & pend = 0 & FIX_DROP_BOTH = 1
==>
begin
  stage_sb();
  send_sb();
  job := J_DROP_SB2;
end;

rule "drop done"
  (job = J_DROP_SB & FIX_DROP_BOTH = 0 | job = J_DROP_SB2) & pend = 0
==>
begin
  job      := J_IDLE;
  drop_req := false;
end;

-- -----------------------------------------------------------------------------
-- Consolidation of the two oldest tries
-- -----------------------------------------------------------------------------

ruleset a : aid_t do
  rule "consolidate nodes"
    !dead & job = J_IDLE & !drop_req & !abort_req & eng_sb[newest].len = CHAIN
    & arena_free(a) & free_msgs() >= LINES + 2
  ==>
  var older : entry_t; newer : entry_t; po : pid_t; pn : pid_t;
  begin
    older := eng_sb[newest].chain[0];
    newer := eng_sb[newest].chain[1];
    for l : line_t do
      po := arena[older.arena].ptr[l];
      pn := arena[newer.arena].ptr[l];
      if pn != 0 then
        work_ptr[l] := pn;
        if po != 0 then send_ring(po); end;
      else
        work_ptr[l] := po;
      end;
    end;
    work_arena := a;
    send_node(K_LEAF, a, newer.gen, work_ptr);
    send_node(K_ROOT, a, newer.gen, work_ptr);
    job := J_CONS_NODES;
  end;
end;

rule "consolidate superblock"
  job = J_CONS_NODES & pend = 0
==>
begin
  stage_sb();
  nsb.chain[1].arena := work_arena;
  chain_drop_first();
  nsb.tail := tail;
  send_sb();
  job := J_CONS_SB;
end;

rule "consolidate done"
  job = J_CONS_SB & pend = 0
==>
begin
  job := J_IDLE;
  undefine work_arena;
  undefine work_ptr;
end;

-- -----------------------------------------------------------------------------
-- Base apply into the second base-image area
-- -----------------------------------------------------------------------------

rule "apply mark"
  !dead & job = J_IDLE & !drop_req & !abort_req & !apply_bad & eng_sb[newest].len >= 2
  & !(exists s : slot_t do
        eng_sb[s].ok & eng_sb[s].base_ok & eng_sb[s].base_area != eng_sb[newest].base_area
      end)
==>
begin
  stage_sb();
  nsb.mark := true;
  send_sb();
  job := J_MARK_SB;
end;

-- Every line is copied, unchanged ones from the old area. A source line that
-- fails its check stops the apply, and the old area stays in use.
rule "apply copy"
  job = J_MARK_SB & pend = 0 & free_msgs() >= LINES + 1
==>
var e : entry_t; x : slot_t; p : pid_t; bad : boolean;
begin
  e := eng_sb[newest].chain[0];
  x := 1 - eng_sb[newest].base_area;
  bad := false;
  for l : line_t do
    p := arena[e.arena].ptr[l];
    if p != 0 then
      bad := bad | !(pool[p].ok & pool[p].addr = l);
    elsif eng_sb[newest].base_ok then
      bad := bad | !base[eng_sb[newest].base_area][l].ok;
    else
      bad := true;
    end;
  end;
  if FIX_SRC_CHECK = 1 & (bad | !entry_ok(e)) then
    apply_bad := true;
    job := J_IDLE;
  else
    for l : line_t do
      p := arena[e.arena].ptr[l];
      if p != 0 then
        send_base(x, l, pool[p].ver);
      else
        send_base(x, l, base[eng_sb[newest].base_area][l].ver);
      end;
    end;
    for l : line_t do
      if arena[e.arena].ptr[l] != 0 then
        send_ring(arena[e.arena].ptr[l]);
      end;
    end;
    job := J_APPLY;
  end;
end;

rule "apply superblock"
  job = J_APPLY & pend = 0
==>
begin
  stage_sb();
  nsb.base_area := 1 - eng_sb[newest].base_area;
  nsb.base_ok   := true;
  nsb.base_bnd  := eng_sb[newest].chain[0].gen;
  chain_drop_first();
  nsb.tail := tail;
  send_sb();
  job := J_APPLY_SB;
end;

rule "apply done"
  job = J_APPLY_SB & pend = 0
==>
begin
  job := J_IDLE;
end;

-- -----------------------------------------------------------------------------
-- Power loss and restart
-- -----------------------------------------------------------------------------

procedure abandon_after(bnd : bnd_t);
begin
  for b : bnd_t do
    if b > bnd then real_bnd[b] := false; end;
  end;
end;

-- Writes in flight are lost. With tear set, each of them may have left its
-- target half written, which its CRC then rejects.

ruleset tear : boolean do
  rule "power loss"
    !dead & power_used < POWER_BUDGET
  ==>
  var found : boolean; bnd : bnd_t; mem : vers_t; chosen : slot_t; plen : len_t;
  begin
    power_used := power_used + 1;

    for m : mid_t do
      if tear & msg[m].st = M_REQ then
        switch msg[m].kind
          case K_DATA: pool[msg[m].pool].ok := false;
          case K_LEAF, K_ROOT: arena[msg[m].arena].ok := false;
          case K_BASE: base[msg[m].area][msg[m].line].ok := false;
          case K_SB: sb[msg[m].slot].ok := false;
        else
        end;
      end;
      undefine msg[m];
      msg[m].st := M_FREE;
    end;

    recover(found, bnd, mem, chosen, plen);
    if !found then
      dead := true;
    else
      assert real_bnd[bnd] & mem = mem_at[bnd] "recovery restored a state that was never a boundary";
      dram := mem;
      cut_bnd := bnd;
      if FIX_CUT_WAIT = 1 then
        restarting := true;
      else
        abandon_after(bnd);
      end;

      -- every line enters the current trie as folded
      for l : line_t do
        cur_dirty[l]  := true;
        prev_dirty[l] := false;
      end;
      prev_state := P_NONE;
      undefine prev_ptr;
      undefine prev_arena;
      undefine work_arena;
      undefine work_ptr;
      abort_req  := false;
      drop_req   := false;
      roll_req   := false;
            fmt_busy   := false;
      pend       := 0;
      mid_gen    := BOUNDS;
      undefine mid_ver;

      -- chain cut to the valid prefix, nothing allocatable until it lands
      newest         := chosen;
      eng_sb[chosen] := sb[chosen];
      undefine eng_sb[1 - chosen];
      eng_sb[1 - chosen].ok := false;
      head  := sb[chosen].head;
      tail  := sb[chosen].tail;
      limit := sb[chosen].head;
      stage_sb();
      for i : 0..CHAIN-1 do
        if i >= plen then undefine nsb.chain[i]; end;
      end;
      nsb.len := plen;
      send_sb();
      job := J_CUT_SB;
    end;
    if dead then
      undefine msg;
      for m : mid_t do msg[m].st := M_FREE; end;
    end;
  end;
end;

-- The SoC is released only when the cut has landed. Until then the
-- superblock left in the other slot may still offer a later boundary.
rule "cut done"
  job = J_CUT_SB & pend = 0
==>
begin
  job := J_IDLE;
  if restarting then
    abandon_after(cut_bnd);
    restarting := false;
  end;
  undefine cut_bnd;
end;

-- -----------------------------------------------------------------------------
-- Idle
-- -----------------------------------------------------------------------------
-- Budgets bound every other rule, so a state with no enabled rule that is not
-- idle is a deadlock.

rule "idle"
  dead | engine_quiet()
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Start state: blank MRAM
-- -----------------------------------------------------------------------------

startstate
begin
  undefine sb;
  undefine arena;
  undefine pool;
  undefine base;
  undefine msg;
  undefine mem_at;
  undefine mid_ver;
  undefine prev_dirty;
  undefine prev_ptr;
  undefine prev_arena;
  undefine eng_sb;
  undefine nsb;
  undefine work_arena;
  undefine work_ptr;
  undefine prev_gen;
  undefine cut_bnd;

  for s : slot_t do sb[s].ok := false; end;
  for a : aid_t do
    arena[a].ok       := false;
    arena[a].leaf_set := false;
    arena[a].root_set := false;
  end;
  for p : 1..POOL do pool[p].ok := false; end;
  for x : slot_t do
    for l : line_t do base[x][l].ok := false; end;
  end;
  for q : 0..RING-1 do ring[q] := (q < POOL) ? q + 1 : 0; end;
  for m : mid_t do msg[m].st := M_FREE; end;

  for l : line_t do
    dram[l]       := 0;
    mem_at[0][l]  := 0;
    cur_dirty[l]  := true;
    prev_dirty[l] := false;
  end;
  for b : bnd_t do real_bnd[b] := (b = 0); end;
  mid_gen     := BOUNDS;
  gen         := 0;
  prev_state  := P_NONE;
  fmt_busy    := false;
  job         := J_IDLE;
  pend        := 0;
  head        := 0;
  tail        := POOL;
  limit       := POOL;
  abort_req   := false;
  drop_req    := false;
  roll_req    := false;
  restarting  := false;
  dead        := false;
  apply_bad   := false;

  -- engine view of blank MRAM: an empty superblock image
  newest := 1;
  for s : slot_t do
    eng_sb[s].ok        := false;
  end;
  eng_sb[1].ok        := true;
  eng_sb[1].seq       := 0;
  eng_sb[1].len       := 0;
  eng_sb[1].base_area := 0;
  eng_sb[1].base_ok   := false;
  eng_sb[1].mark      := false;
  eng_sb[1].head      := 0;
  eng_sb[1].tail      := POOL;

  writes_used := 0;
  power_used  := 0;
  fault_used  := 0;
  roll_used   := 0;
  lost_used   := 0;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "recovery lands on a real boundary"
  dead | recovery_ok();

invariant "recovery finds a point when a base image is valid"
  dead | recovery_available();

invariant "no allocatable line is referenced"
  dead | forall q : pos_t do
    (q >= head & q < limit) -> !refs_pool(ring[q % RING])
  end;
