// =============================================================================
// redo_lib.svh : MRAM layout, checkpoint decoder and redo-path monitors
// =============================================================================

localparam int MCK_LINES = 4096;
localparam int MCK_CHAIN = 6;
localparam int MCK_SBLOG = 256;
localparam int MCK_POOL = 16384;
localparam int MCK_NODES = 8192;
localparam int MCK_RING = 4096;
localparam int MCK_FLIP_LOG = 16;
localparam logic [11:0] R_CONSOL_RATIO = 12'h03C;

// -----------------------------------------------------------------------------
// Layout as programmed
// -----------------------------------------------------------------------------
logic [29:0] mr_base_image;
logic [29:0] mr_arena_base;
int          mr_arena_pages;
logic [29:0] mr_ring_base;
int          mr_ring_pages;
logic [29:0] mr_pool_base;
int          mr_pool_lines;
logic [29:0] mr_tag_base;
int          mr_p;
int          mr_line_base   [4];
logic [29:0] mr_line_first  [4];

// -----------------------------------------------------------------------------
// Checker state
// -----------------------------------------------------------------------------
bit          mck_on;
bit          mck_check_older;
int          mck_last_gen;
int          mck_watch_seen;
int          mck_lost_line;
bit          mck_lost       [MCK_LINES];
int          mck_bad_pool;
// Chain entries corrupted on purpose, by generations {last, first}
logic [31:0] mck_bad_ent    [2];
// Entries whose root carries the inverted CRC of a merge are skipped
bit          mck_skip_marked;
int          sbw_start;
bit          mck_watch_hold;
int          mck_consol;
int          sbw_rs_first;
int          sbw_rs_slot;
longint      sbw_rs_seq;

// Check requests, served by one process
bit    ck_req;
int    ck_kind;
string ck_what;
bit    ck_need;
bit    ck_pend_full;
bit    ck_pend_guard;
string ck_pend_what;
int    mck_points;

// Decoded superblock slots
bit          sb_ok          [2];
string       sb_why         [2];
longint      sb_seq         [2];
logic [31:0] sb_head        [2];
logic [31:0] sb_tail        [2];
logic [31:0] sb_limit       [2];
bit          sb_bvalid      [2];
int          sb_barea       [2];
bit          sb_mark        [2];
int          sb_aidx        [2];
int          sb_len         [2];
int          sb_bgen        [2];
logic [127:0] sb_ent        [2][MCK_CHAIN];
bit          sb_chain_ok    [2];
int          sb_cur;

// Trie of every chain entry: pool pointer per protected line, 0 when absent
int          tr_ptr         [2][MCK_CHAIN][MCK_LINES];
int          tr_count       [2][MCK_CHAIN];

// Referenced pool lines, arenas and base areas of the valid slots
bit          ref_pool       [MCK_POOL];
bit          ref_arena      [8];
bit          ref_base       [2];
bit          free_mark      [MCK_POOL];
int          ck_owner       [MCK_POOL];
int          ck_src         [MCK_LINES];
bit          ck_seen_int    [MCK_NODES];
bit          ck_seen_leaf   [MCK_NODES];

// Superblock writes seen at the port
int          sbw_n;
longint      sbw_seq        [MCK_SBLOG];
int          sbw_slot       [MCK_SBLOG];
int          sbw_resp       [MCK_SBLOG];
longint      sbw_cycle      [MCK_SBLOG];
logic [127:0] sbw_beat      [MCK_SBLOG][16];
int          sbw_done;
int          sbw_ok;
longint      sbw_last_b_cycle;

// Ring lines as written at the port
logic [511:0] ring_seen     [MCK_RING];
bit          ring_seen_on   [MCK_RING];

// Pool writes of forwards and copies per protected line, and the advance that
// began each generation
int          pw_last_adv    [MCK_LINES];
int          pw_prev_adv    [MCK_LINES];
int          pw_last_ptr    [MCK_LINES];
int          bnd_adv        [64];
int          bnd_gen        [64];
int          one_gen_done;
int          one_checked;

// Pool accounting: places from head to tail and chain references per pool line
int          fr_free        [MCK_POOL];
int          fr_refs        [MCK_POOL];
bit          fr_lost        [MCK_POOL];
int          fr_leaks;
int          fr_doubles;
int          fr_excused;
int          fr_flips_seen;
int          fr_resyncs_seen;
int          fr_rd_errs_seen;
bit          fr_restored;

// Port traffic by source
int          mp_aw          [4];
int          mp_pool_aw     [4];
longint      mp_first_aw    [4];
longint      mp_last_b      [4];
int          mp_err_b;
int          mp_out_total;

task automatic mck_fail(input string msg);
  mck_errors++;
  if (mck_errors == 1) mck_first = msg;
  if (mck_errors <= 20) $display("[%0d] MRAM CHECK ERROR: %s", cycle, msg);
endtask

// Base line whose copy a failed apply source left without a valid tag
function automatic bit mck_line_lost(input int j);
  return j == mck_lost_line || mck_lost[j];
endfunction

// -----------------------------------------------------------------------------
// Protected lines in the order of the base image
// -----------------------------------------------------------------------------
task automatic mr_lines_update();
  mr_p = 0;
  for (int r = 0; r < 4; r++) begin
    mr_line_base[r]  = mr_p;
    mr_line_first[r] = u_ref.cfg_base[r][35:6];
    mr_p += u_ref.cfg_pages[r] * 64;
  end
endtask

function automatic int prot_index(input logic [29:0] line);
  for (int r = 0; r < 4; r++) begin
    if (u_ref.cfg_pages[r] != 0 && line >= mr_line_first[r] &&
        line < mr_line_first[r] + 30'(u_ref.cfg_pages[r] * 64))
      return mr_line_base[r] + int'(line - mr_line_first[r]);
  end
  return -1;
endfunction

function automatic logic [29:0] prot_line(input int j);
  for (int r = 3; r >= 0; r--)
  if (u_ref.cfg_pages[r] != 0 && j >= mr_line_base[r])
    return mr_line_first[r] + 30'(j - mr_line_base[r]);
  return 30'd0;
endfunction

// -----------------------------------------------------------------------------
// Programming
// -----------------------------------------------------------------------------
function automatic int leaves_per_slot();
  return (u_ref.cfg_slot_pages * 4096 - u_ref.cfg_int_nodes * 1024) / 512;
endfunction

function automatic int arena_need();
  return u_ref.cfg_slot_pages + ceil_div(u_ref.cfg_int_nodes + leaves_per_slot(), 256);
endfunction

// Pool, ring places and arena pages of 0 take the defaults
task automatic prog_mram_sized(input int pool, input int ring_places, input int arena_pages);
  mr_lines_update();
  mr_pool_lines  = pool > 0 ? pool : 3 * mr_p + 1;
  mr_arena_pages = arena_pages > 0 ? arena_pages : arena_need();
  mr_ring_pages  = ceil_div(ring_places > 0 ? ring_places : mr_pool_lines + mr_p, 960);
  mr_base_image  = MR_BASE_IMAGE;
  mr_arena_base  = MR_ARENA_BASE;
  mr_ring_base   = MR_RING_BASE;
  mr_pool_base   = MR_POOL_BASE;
  mr_tag_base    = MR_TAG_BASE;
  reg_write(R_MRAM0 + 12'h00, 32'(mr_base_image));
  reg_write(R_MRAM0 + 12'h04, 32'(mr_arena_base));
  reg_write(R_MRAM0 + 12'h08, 32'(mr_arena_pages));
  reg_write(R_MRAM0 + 12'h0C, 32'(mr_ring_base));
  reg_write(R_MRAM0 + 12'h10, 32'(mr_ring_pages));
  reg_write(R_MRAM0 + 12'h14, 32'(mr_pool_base));
  reg_write(R_MRAM0 + 12'h18, 32'(mr_pool_lines));
  reg_write(R_MRAM0 + 12'h1C, 32'(mr_tag_base));
  if (mr_pool_lines > MCK_POOL || mr_ring_pages * 64 > MCK_RING || mr_p > MCK_LINES)
    mck_fail("MRAM layout larger than the checker tables");
  for (int k = 0; k < MCK_RING; k++) ring_seen_on[k] = 0;
endtask

// -----------------------------------------------------------------------------
// Field helpers
// -----------------------------------------------------------------------------
function automatic logic [127:0] mbeat(input logic [29:0] a);
  return u_mram.peek_beat(36'(a));
endfunction

function automatic int ent_arena(input logic [127:0] e);
  return int'(e[6:4]);
endfunction

function automatic int ent_last(input logic [127:0] e);
  return int'(e[47:32]);
endfunction

function automatic int ent_ints(input logic [127:0] e);
  return int'(e[71:48]);
endfunction

function automatic int ent_leaves(input logic [127:0] e);
  return int'(e[95:72]);
endfunction

function automatic int ring_lines();
  return mr_ring_pages * 64;
endfunction

function automatic int pos_index(input logic [31:0] p);
  return int'(p[30:4]) * 15 + int'(p[3:0]);
endfunction

function automatic logic [31:0] pos_next(input logic [31:0] p);
  logic [31:0] n;
  n = p;
  if (p[3:0] == 4'd14) begin
    n[3:0] = 0;
    if (int'(p[30:4]) + 1 >= ring_lines()) begin
      n[30:4] = 0;
      n[31]   = ~p[31];
    end else begin
      n[30:4] = p[30:4] + 27'd1;
    end
  end else begin
    n[3:0] = p[3:0] + 4'd1;
  end
  return n;
endfunction

function automatic int places_between(input logic [31:0] from, input logic [31:0] to);
  int d;
  d = pos_index(to) - pos_index(from);
  if (from[31] != to[31]) d += ring_lines() * 15;
  return d;
endfunction

function automatic bit pos_ok(input logic [31:0] p);
  return p[3:0] <= 4'd14 && int'(p[30:4]) < ring_lines();
endfunction

// A ring line passes when its CRC matches and every word is zero or a pool pointer
function automatic bit ring_line_ok(input logic [511:0] d);
  logic [31:0] c;
  logic [511:0] z;
  z = d;
  z[511:480] = 0;
  c = 32'hFFFF_FFFF;
  for (int b = 0; b < 4; b++) c = crc32c_beat16(c, z[128*b+:128]);
  if (~c != d[511:480]) return 0;
  for (int w = 0; w < 15; w++)
  if (d[32*w+24+:8] != 0 || int'(d[32*w+:24]) >= mr_pool_lines) return 0;
  return 1;
endfunction

function automatic logic [511:0] ring_line(input int k);
  logic [511:0] d;
  for (int b = 0; b < 4; b++) d[128*b+:128] = mbeat(mr_ring_base + 30'(k * 64 + b * 16));
  return d;
endfunction

// Tag CRC over the 64 line bytes and the tag with its CRC zero
function automatic string tag_check(input logic [511:0] line, input logic [127:0] tag,
                                   input logic [29:0] addr, input int ptr);
  /*verilator no_inline_task*/
  logic [31:0] c;
  logic [127:0] z;
  string why;
  why = "";
  z = tag;
  z[127:96] = 0;
  c = 32'hFFFF_FFFF;
  for (int b = 0; b < 4; b++) c = crc32c_beat16(c, line[128*b+:128]);
  c = crc32c_beat16(c, z);
  if (~c != tag[127:96]) why = "tag CRC";
  else if (tag[29:0] != addr) why = $sformatf("tag line %h, expected %h", tag[29:0], addr);
  else if (int'(tag[55:32]) != ptr) why = $sformatf("tag pointer %0d, expected %0d", tag[55:32], ptr);
  else if (tag[31:30] != 0 || tag[95:56] != 0) why = "tag reserved bits";
  return why;
endfunction

function automatic logic [511:0] pool_line(input int p);
  logic [511:0] d;
  for (int b = 0; b < 4; b++) d[128*b+:128] = mbeat(mr_pool_base + 30'(p * 64 + b * 16));
  return d;
endfunction

function automatic logic [29:0] base_addr(input int area, input int j);
  return mr_base_image + 30'((area * mr_p + j) * 64);
endfunction

function automatic logic [511:0] base_line(input int area, input int j);
  logic [511:0] d;
  for (int b = 0; b < 4; b++) d[128*b+:128] = mbeat(base_addr(area, j) + 30'(b * 16));
  return d;
endfunction

function automatic logic [511:0] snap_line(input int g, input int j);
  return u_ref.bsnap_line(g, u_ref.line_index({prot_line(j), 6'd0}));
endfunction

// -----------------------------------------------------------------------------
// Superblock decode (10.3.4)
// -----------------------------------------------------------------------------
task automatic sb_decode(input int s);
  logic [127:0] b[16];
  logic [31:0] c;
  logic [127:0] z;
  string extra;
  int levels[3];
  mck_decodes++;
  for (int i = 0; i < 16; i++) b[i] = mbeat(30'(s * 4096 + i * 16));
  c = 32'hFFFF_FFFF;
  for (int i = 0; i < 16; i++) begin
    z = b[i];
    if (i == 15) z[127:96] = 0;
    c = crc32c_beat16(c, z);
  end
  sb_ok[s]  = 0;
  sb_why[s] = "";
  sb_seq[s] = longint'(b[0][63:0]);
  sb_head[s] = b[1][31:0];
  sb_tail[s] = b[1][63:32];
  sb_limit[s] = b[1][95:64];
  sb_bvalid[s] = b[4][0];
  sb_barea[s] = int'(b[4][1]);
  sb_mark[s] = b[4][2];
  sb_aidx[s] = int'(b[4][5:3]);
  sb_len[s] = int'(b[4][8:6]);
  sb_bgen[s] = int'(b[4][31:16]);
  for (int e = 0; e < MCK_CHAIN; e++) sb_ent[s][e] = b[5+e];
  if (~c != b[15][127:96]) sb_why[s] = "CRC";
  else if (b[0][95:64] != 32'h464A_5342) sb_why[s] = "magic";
  else if (b[0][103:96] != 8'h01) sb_why[s] = "version";
  else if (sb_len[s] > 6 || !pos_ok(sb_head[s]) || !pos_ok(sb_tail[s]) || !pos_ok(sb_limit[s]))
    sb_why[s] = "field out of range";
  sb_ok[s] = sb_why[s] == "";
  if (!sb_ok[s]) return;

  // Fields a valid superblock must also hold in this release
  extra = "";
  if (b[0][127:104] != 0 || b[1][127:96] != 0 || b[2][127:96] != 0 || b[3][127:96] != 0 ||
      b[4][127:48] != 0 || b[4][15:9] != 0 || b[15][95:0] != 0)
    extra = "reserved bits not zero";
  for (int i = 11; i < 15; i++) if (b[i] != 0) extra = "reserved beats not zero";
  for (int r = 0; r < 4; r++) begin
    logic [47:0] rf;
    rf = r < 2 ? b[2][48*r+:48] : b[3][48*(r-2)+:48];
    if (int'(rf[23:0]) != u_ref.cfg_pages[r] ||
        (u_ref.cfg_pages[r] != 0 && rf[47:24] != u_ref.cfg_base[r][35:12]))
      extra = $sformatf("region %0d recorded as %h", r, rf);
  end
  // Consolidated chain (10.13): hours, minutes, then seconds, at most two of each,
  // generations rising, and a merged entry only above level 0
  for (int l = 0; l < 3; l++) levels[l] = 0;
  for (int e = 0; e < MCK_CHAIN; e++) begin
    logic [127:0] en;
    en = sb_ent[s][e];
    if (e >= sb_len[s]) begin
      if (en != 0) extra = $sformatf("entry %0d beyond the chain not zero", e);
    end else if (!en[0] || en[2:1] == 2'd3 || en[15:7] != 0 || en[127:96] != 0 ||
                 en[31:16] > en[47:32] || (en[2:1] == 2'd0 && en[31:16] != en[47:32]) ||
                 ent_ints(en) < 1 || ent_leaves(en) < 1 ||
                 ent_ints(en) > u_ref.cfg_int_nodes || ent_leaves(en) > leaves_per_slot()) begin
      extra = $sformatf("entry %0d malformed: %h", e, en);
    end else begin
      levels[int'(en[2:1])]++;
      if (e > 0 && (en[2:1] > sb_ent[s][e-1][2:1] || en[31:16] <= sb_ent[s][e-1][47:32]))
        extra = $sformatf("entry %0d (%h) out of order after %h", e, en, sb_ent[s][e-1]);
    end
  end
  // Without the consolidator the chain holds four seconds, and five from the
  // commit that makes it five until its apply ends (10.7)
  for (int l = 0; l < 3; l++)
  if (levels[l] > ((l == 0 && CONSOLIDATOR_EN == 0) ? 5 : 2))
    extra = $sformatf("%0d entries of level %0d", levels[l], l);
  if ((b[4][39:32] != 0 && levels[1] == 0) || (b[4][39:32] == 0 && levels[1] == 2) ||
      (b[4][47:40] != 0 && levels[2] == 0) || (b[4][47:40] == 0 && levels[2] == 2))
    extra = $sformatf("counts %0d, %0d with %0d minute and %0d hour entries", b[4][39:32], b[4][47:40],
                      levels[1], levels[2]);
  if (sb_len[s] > 0 && !sb_bvalid[s] && !sb_ent[s][0][3])
    extra = "base not valid and entry 0 not full";
  if (extra != "") mck_fail($sformatf("slot %0d seq %0d: %s", s, sb_seq[s], extra));
endtask

// -----------------------------------------------------------------------------
// Arena decode (10.3.3)
// -----------------------------------------------------------------------------
function automatic logic [29:0] arena_addr(input int a);
  return mr_arena_base + 30'(a * mr_arena_pages * 4096);
endfunction

function automatic logic [29:0] node_addr(input int a, input bit leaf, input int n);
  return arena_addr(a) + 30'(leaf ? u_ref.cfg_int_nodes * 1024 + n * 512 : n * 1024);
endfunction

function automatic logic [29:0] hdr_addr(input int a, input bit leaf, input int n);
  return arena_addr(a) + 30'(u_ref.cfg_slot_pages * 4096 + (leaf ? u_ref.cfg_int_nodes + n : n) * 16);
endfunction

// Header CRC, number and generation, then every sector CRC
task automatic node_check(input int a, input bit leaf, input int n, input int gen,
                          output bit ok, output logic [127:0] hdr, output string why);
  logic [31:0] c;
  logic [127:0] z, sec;
  logic [31:0] pos;
  int nsec;
  nsec = leaf ? 32 : 64;
  why = "";
  hdr = mbeat(hdr_addr(a, leaf, n));
  c = 32'hFFFF_FFFF;
  for (int k = 0; k < nsec; k++) begin
    sec = mbeat(node_addr(a, leaf, n) + 30'(k * 16));
    c = crc32c_beat16(c, sec);
    pos = {leaf ? 2'd0 : 2'd1, 24'(n), 6'(k)};
    if (why == "" && ~crc32c_beat16(32'hFFFF_FFFF, {pos, sec[95:0]}) != sec[127:96])
      why = $sformatf("sector %0d CRC", k);
  end
  z = hdr;
  z[127:96] = 0;
  c = crc32c_beat16(c, z);
  if (~c != hdr[127:96]) why = "header CRC";
  else if (int'(hdr[55:32]) != n) why = $sformatf("header node number %0d", hdr[55:32]);
  else if (int'(hdr[79:64]) != gen) why = $sformatf("header generation %0d", hdr[79:64]);
  else if (hdr[7:2] != 0 || hdr[63:56] != 0 || hdr[95:80] != 0) why = "header reserved bits";
  else if (leaf != (hdr[1:0] == 2'd0)) why = $sformatf("header level %0d", hdr[1:0]);
  ok = why == "";
endtask

// A merge marks a root by writing the inverse of its header CRC (10.13.1)
function automatic bit root_marked(input int a);
  logic [31:0] c;
  logic [127:0] hdr;
  c = 32'hFFFF_FFFF;
  for (int k = 0; k < 64; k++) c = crc32c_beat16(c, mbeat(node_addr(a, 0, 0) + 30'(k * 16)));
  hdr = mbeat(hdr_addr(a, 0, 0));
  c = crc32c_beat16(c, {32'd0, hdr[95:0]});
  return hdr[127:96] == c;
endfunction

// Walk one chain entry from its root and fill tr_ptr
task automatic chain_decode(input int s, input int e, output bit ok);
  logic [127:0] en, hdr, sec;
  int a, gen, ints, leaves, c1, c2, lf, ptr, j;
  bit nok;
  string why;
  logic [29:0] line;
  ok = 1;
  en = sb_ent[s][e];
  for (int i = 0; i < mr_p; i++) tr_ptr[s][e][i] = 0;
  tr_count[s][e] = 0;
  if (en[47:16] == mck_bad_ent[0] || en[47:16] == mck_bad_ent[1] ||
      (mck_skip_marked && root_marked(ent_arena(en)))) begin
    ok = 0;
    return;
  end
  a = ent_arena(en);
  gen = ent_last(en);
  ints = ent_ints(en);
  leaves = ent_leaves(en);
  tr_count[s][e] = 0;
  for (int i = 0; i < mr_p; i++) tr_ptr[s][e][i] = 0;
  for (int n = 0; n < MCK_NODES; n++) begin
    ck_seen_int[n]  = 0;
    ck_seen_leaf[n] = 0;
  end
  if (ints > MCK_NODES || leaves > MCK_NODES) begin
    mck_fail($sformatf("slot %0d entry %0d: node counts %0d, %0d", s, e, ints, leaves));
    ok = 0;
    return;
  end

  // Every node in range carries a good header
  for (int n = 0; n < ints; n++) begin
    node_check(a, 0, n, gen, nok, hdr, why);
    if (!nok) begin
      mck_fail($sformatf("slot %0d entry %0d arena %0d interior %0d: %s", s, e, a, n, why));
      ok = 0;
    end
  end
  for (int n = 1; n < leaves; n++) begin
    node_check(a, 1, n, gen, nok, hdr, why);
    if (!nok) begin
      mck_fail($sformatf("slot %0d entry %0d arena %0d leaf %0d: %s", s, e, a, n, why));
      ok = 0;
    end
  end
  if (!ok) return;

  // Root, level 1, level 2, leaf
  hdr = mbeat(hdr_addr(a, 0, 0));
  if (hdr[1:0] != 2'd3 || hdr[31:8] != 0) begin
    mck_fail($sformatf("slot %0d entry %0d: root header %h", s, e, hdr));
    ok = 0;
    return;
  end
  for (int k1 = 0; k1 < 256; k1++) begin
    c1 = int'(mbeat(node_addr(a, 0, 0) + 30'((k1 / 4) * 16)) >> (24 * (k1 % 4))) & 32'hFF_FFFF;
    if (c1 == 0) continue;
    if (c1 >= ints || ck_seen_int[c1]) begin
      mck_fail($sformatf("slot %0d entry %0d: root child %0d of %0d interior nodes", s, e, c1, ints));
      ok = 0;
      continue;
    end
    ck_seen_int[c1] = 1;
    hdr = mbeat(hdr_addr(a, 0, c1));
    if (hdr[1:0] != 2'd2 || hdr[31:8] != {8'(k1), 16'd0}) begin
      mck_fail($sformatf("slot %0d entry %0d: level-1 node %0d header %h", s, e, c1, hdr));
      ok = 0;
    end
    for (int k2 = 0; k2 < 256; k2++) begin
      c2 = int'(mbeat(node_addr(a, 0, c1) + 30'((k2 / 4) * 16)) >> (24 * (k2 % 4))) & 32'hFF_FFFF;
      if (c2 == 0) continue;
      if (c2 >= ints || ck_seen_int[c2]) begin
        mck_fail($sformatf("slot %0d entry %0d: level-1 child %0d of %0d", s, e, c2, ints));
        ok = 0;
        continue;
      end
      ck_seen_int[c2] = 1;
      hdr = mbeat(hdr_addr(a, 0, c2));
      if (hdr[1:0] != 2'd1 || hdr[31:8] != {8'(k1), 8'(k2), 8'd0}) begin
        mck_fail($sformatf("slot %0d entry %0d: level-2 node %0d header %h", s, e, c2, hdr));
        ok = 0;
      end
      for (int k3 = 0; k3 < 256; k3++) begin
        lf = int'(mbeat(node_addr(a, 0, c2) + 30'((k3 / 4) * 16)) >> (24 * (k3 % 4))) & 32'hFF_FFFF;
        if (lf == 0) continue;
        if (lf >= leaves || ck_seen_leaf[lf]) begin
          mck_fail($sformatf("slot %0d entry %0d: leaf child %0d of %0d", s, e, lf, leaves));
          ok = 0;
          continue;
        end
        ck_seen_leaf[lf] = 1;
        hdr = mbeat(hdr_addr(a, 1, lf));
        if (hdr[31:8] != {8'(k1), 8'(k2), 8'(k3)}) begin
          mck_fail($sformatf("slot %0d entry %0d: leaf %0d prefix %h", s, e, lf, hdr[31:8]));
          ok = 0;
        end
        for (int x = 0; x < 64; x++) begin
          sec = mbeat(node_addr(a, 1, lf) + 30'((x / 2) * 16));
          en  = x % 2 == 0 ? 128'(sec[47:0]) : 128'(sec[95:48]);
          if (!en[0]) continue;
          ptr  = int'(en[32:9]);
          line = {8'(k1), 8'(k2), 8'(k3), 6'(x)};
          j    = prot_index(line);
          if (en[47:33] != 0 || ptr < 1 || ptr >= mr_pool_lines || j < 0) begin
            mck_fail($sformatf("slot %0d entry %0d: line %h entry %h", s, e, line, en[47:0]));
            ok = 0;
            continue;
          end
          tr_ptr[s][e][j] = ptr;
          tr_count[s][e]++;
        end
      end
    end
  end
  if (sb_ent[s][e][3] && tr_count[s][e] != mr_p) begin
    mck_fail($sformatf("slot %0d entry %0d is full with %0d of %0d lines", s, e, tr_count[s][e], mr_p));
    ok = 0;
  end
endtask

// -----------------------------------------------------------------------------
// Whole-slot check: chain, pool lines and tags, base lines
// -----------------------------------------------------------------------------
task automatic slot_check(input int s, output bit ok);
  int p;
  bit cok;
  string why;
  logic [511:0] d;
  ok = 1;
  for (int i = 0; i < mr_pool_lines; i++) ck_owner[i] = -1;
  for (int e = 0; e < sb_len[s] && e < MCK_CHAIN; e++) begin
    chain_decode(s, e, cok);
    if (!cok) begin
      ok = 0;
      continue;
    end
    for (int j = 0; j < mr_p; j++) begin
      p = tr_ptr[s][e][j];
      if (p == 0) continue;
      if (ck_owner[p] >= 0) begin
        mck_fail($sformatf("slot %0d: pool line %0d in entries %0d and %0d", s, p, ck_owner[p], e));
        ok = 0;
      end
      ck_owner[p] = e;
      if (p == mck_bad_pool) continue;
      why = tag_check(pool_line(p), mbeat(mr_tag_base + 30'(p * 16)), prot_line(j), p);
      if (why != "") begin
        mck_fail($sformatf("slot %0d entry %0d pool line %0d (line %h): %s", s, e, p,
                           prot_line(j), why));
        ok = 0;
      end
    end
  end
  if (sb_bvalid[s]) begin
    for (int j = 0; j < mr_p; j++) begin
      if (mck_line_lost(j)) continue;
      d = base_line(sb_barea[s], j);
      why = tag_check(d, mbeat(mr_tag_base + 30'((mr_pool_lines + sb_barea[s] * mr_p + j) * 16)),
                      prot_line(j), 0);
      if (why != "") begin
        mck_fail($sformatf("slot %0d base area %0d line %0d: %s", s, sb_barea[s], j, why));
        ok = 0;
        break;
      end
    end
  end
  sb_chain_ok[s] = ok;
endtask

// Every recovery point of a slot against the memory at its boundary (10.11)
task automatic points_check(input int s, input bit newest_only, output int points);
  int g, bad, first_i;
  bit any_full;
  logic [511:0] want, got;
  points = 0;
  for (int j = 0; j < mr_p; j++) ck_src[j] = sb_bvalid[s] ? -1 : -2;

  // Every line of each entry holds the memory at the boundary that ends it
  for (int e = 0; e < sb_len[s]; e++) begin
    g = ent_last(sb_ent[s][e]) + 1;
    if (!u_ref.has_bsnap(g)) begin
      mck_fail($sformatf("slot %0d entry %0d: no snapshot of the boundary into generation %0d",
                         s, e, g));
      continue;
    end
    bad = 0;
    for (int j = 0; j < mr_p; j++) begin
      if (tr_ptr[s][e][j] == 0 || tr_ptr[s][e][j] == mck_bad_pool) continue;
      mck_lines++;
      if (pool_line(tr_ptr[s][e][j]) !== snap_line(g, j)) begin
        bad++;
        if (bad <= 2)
          mck_fail($sformatf("slot %0d entry %0d (gen %0d): line %h in pool line %0d differs from the boundary",
                             s, e, g - 1, prot_line(j), tr_ptr[s][e][j]));
      end
    end
  end

  // Prefixes oldest first, each built on the one before
  any_full = 0;
  first_i  = newest_only ? sb_len[s] : 0;
  for (int i = 0; i <= sb_len[s]; i++) begin
    if (i > 0) begin
      for (int j = 0; j < mr_p; j++) if (tr_ptr[s][i-1][j] != 0) ck_src[j] = i - 1;
      if (sb_ent[s][i-1][3]) any_full = 1;
    end
    if (i < first_i || !(sb_bvalid[s] || any_full)) continue;
    g = (i == 0 ? sb_bgen[s] : ent_last(sb_ent[s][i-1])) + 1;
    if (!u_ref.has_bsnap(g)) begin
      mck_fail($sformatf("slot %0d prefix %0d: no snapshot of the boundary into generation %0d",
                         s, i, g));
      continue;
    end
    points++;
    bad = 0;
    for (int j = 0; j < mr_p; j++) begin
      want = snap_line(g, j);
      if (ck_src[j] == -2) begin
        bad++;
        if (bad <= 2) mck_fail($sformatf("slot %0d prefix %0d: line %h has no copy", s, i, prot_line(j)));
        continue;
      end
      if (ck_src[j] == -1 && mck_line_lost(j)) continue;
      if (ck_src[j] >= 0 && tr_ptr[s][ck_src[j]][j] == mck_bad_pool) continue;
      got = ck_src[j] == -1 ? base_line(sb_barea[s], j) : pool_line(tr_ptr[s][ck_src[j]][j]);
      if (got !== want) begin
        bad++;
        if (bad <= 2)
          mck_fail($sformatf("slot %0d prefix %0d (boundary into %0d): line %h restores %h, memory held %h",
                             s, i, g, prot_line(j), got[63:0], want[63:0]));
      end
    end
    if (bad > 2) mck_fail($sformatf("slot %0d prefix %0d: %0d lines differ", s, i, bad));
  end
endtask

// Free places of a slot: pointers from its head to its limit, bad ring lines skipped
task automatic free_collect(input int s);
  logic [31:0] p;
  logic [511:0] d;
  int k, n, w, last_k;
  bit line_ok;
  for (int i = 0; i < mr_pool_lines; i++) free_mark[i] = 0;
  p = sb_head[s];
  n = 0;
  last_k = -1;
  line_ok = 0;
  while (p != sb_limit[s] && n <= ring_lines() * 15) begin
    k = int'(p[30:4]);
    if (k != last_k) begin
      d = ring_line(k);
      line_ok = ring_line_ok(d);
      last_k = k;
    end
    if (line_ok) begin
      w = int'(d[32*int'(p[3:0])+:24]);
      if (w != 0) begin
        if (free_mark[w]) mck_fail($sformatf("slot %0d: pool line %0d free twice", s, w));
        free_mark[w] = 1;
      end
    end
    p = pos_next(p);
    n++;
  end
  if (n > ring_lines() * 15) mck_fail($sformatf("slot %0d: limit never reached from the head", s));
endtask

// -----------------------------------------------------------------------------
// Every pool line free or referenced, never both and never twice
// -----------------------------------------------------------------------------
// Lines may drop out of the pool only where 10.6, 10.12 and 10.13.1 allow it:
// a bad ring line, a restore or a power loss, or a corrupted MRAM structure.
function automatic string free_ref_excuse();
  int n;
  logic [35:0] a;
  if (u_ref.resyncs != fr_resyncs_seen || fr_restored) return "power loss or restore since the start";
  if (u_mram.n_err_reads != fr_rd_errs_seen) return "MRAM read error since the start";
  n = u_mram.flips - fr_flips_seen;
  if (n > MCK_FLIP_LOG) return "MRAM corrupted since the start";
  for (int i = u_mram.flips - n; i < u_mram.flips; i++) begin
    a = u_mram.flip_addr[i%MCK_FLIP_LOG];
    if (!(a >= 36'(mr_ring_base) && a < 36'(mr_ring_base) + 36'(ring_lines() * 64)))
      return $sformatf("MRAM corrupted at %h", a);
  end
  return "";
endfunction

// The start makes every pool line free again
task automatic free_ref_restart();
  fr_flips_seen = u_mram.flips;
  fr_resyncs_seen = u_ref.resyncs;
  fr_rd_errs_seen = u_mram.n_err_reads;
  fr_restored = 0;
  for (int i = 0; i < MCK_POOL; i++) fr_lost[i] = 0;
endtask

// A restore writes the chosen prefix with the free list of an earlier
// superblock under a rollback quiesce (10.12); a drop superblock returns lines
function automatic bit sb_is_restore(input int n);
  if (!(quiesce_req === 1'b1 && quiesce_mode === 1'b1)) return 0;
  for (int i = n - 1; i >= 0 && i >= n - 8; i--)
  if (sbw_beat[i%MCK_SBLOG][1][63:0] == sbw_beat[n%MCK_SBLOG][1][63:0]) return 1;
  return 0;
endfunction

task automatic free_ref_check(input int s, input string what);
  logic [31:0] p;
  logic [511:0] d;
  int k, n, w, last_k, t, leaks, doubles, excused;
  bit line_ok;
  string excuse;
  fr_checks++;
  for (int i = 0; i < mr_pool_lines; i++) begin
    fr_free[i] = 0;
    fr_refs[i] = 0;
  end

  // A bad ring line loses what was written to it for good, also once the head has passed it
  for (int r = 0; r < ring_lines() && r < MCK_RING; r++)
  if (ring_seen_on[r] && !ring_line_ok(ring_line(r)))
    for (int x = 0; x < 15; x++) begin
      w = int'(ring_seen[r][32*x+:24]);
      if (w > 0 && w < mr_pool_lines) fr_lost[w] = 1;
    end

  // Free places from the head to the tail
  p = sb_head[s];
  n = 0;
  last_k = -1;
  line_ok = 0;
  while (p != sb_tail[s] && n <= ring_lines() * 15) begin
    k = int'(p[30:4]);
    if (k != last_k) begin
      d = ring_line(k);
      line_ok = ring_line_ok(d);
      last_k = k;
    end
    if (line_ok) begin
      w = int'(d[32*int'(p[3:0])+:24]);
      if (w != 0) fr_free[w]++;
    end
    p = pos_next(p);
    n++;
  end
  if (n > ring_lines() * 15) begin
    mck_fail($sformatf("%s: slot %0d tail never reached from the head", what, s));
    return;
  end

  // References of the current chain
  for (int e = 0; e < sb_len[s] && e < MCK_CHAIN; e++)
  for (int j = 0; j < mr_p; j++) if (tr_ptr[s][e][j] != 0) fr_refs[tr_ptr[s][e][j]]++;

  excuse = free_ref_excuse();
  leaks = 0;
  doubles = 0;
  excused = 0;
  for (int i = 1; i < mr_pool_lines; i++) begin
    t = fr_free[i] + fr_refs[i];
    if (t > 1) begin
      doubles++;
      if (doubles <= 2)
        mck_fail($sformatf("%s: pool line %0d is free %0d times and referenced %0d times in slot %0d",
                           what, i, fr_free[i], fr_refs[i], s));
    end else if (t == 0) begin
      if (fr_lost[i] || excuse != "") begin
        excused++;
      end else begin
        leaks++;
        if (leaks <= 2)
          mck_fail($sformatf("%s: pool line %0d is neither free nor referenced in slot %0d (leak)",
                             what, i, s));
      end
    end
  end
  if (leaks > 2) mck_fail($sformatf("%s: %0d pool lines leaked", what, leaks));
  if (doubles > 2) mck_fail($sformatf("%s: %0d pool lines in double use", what, doubles));
  fr_leaks += leaks;
  fr_doubles += doubles;
  if (excused > fr_excused) begin
    if (excuse == "") excuse = "bad ring lines";
    $display("[%0d] %s: %0d pool lines out of the pool (%s)", cycle, what, excused, excuse);
    fr_excused = excused;
  end
endtask

// -----------------------------------------------------------------------------
// One copy per line: pool writes against the newest entry
// -----------------------------------------------------------------------------
task automatic pool_write_seen(input logic [29:0] line, input int ptr, input int adv);
  int j;
  j = prot_index(line);
  if (j < 0) begin
    mck_fail($sformatf("pool line %0d tagged with unprotected line %h", ptr, line));
    return;
  end
  pw_prev_adv[j] = pw_last_adv[j];
  pw_last_adv[j] = adv;
  pw_last_ptr[j] = ptr;
endtask

// Every line of the entry has exactly one pool write since the boundary that
// began its checkpoint, into the pool line the entry names, and no other line has one
task automatic one_copy_check(input int s, input int e, input string what);
  int g, first, bad, p;
  g = ent_last(sb_ent[s][e]) + 1;
  if (bnd_gen[g%64] != g) begin
    mck_fail($sformatf("%s: boundary into generation %0d was not seen", what, g));
    return;
  end
  first = bnd_adv[g%64];
  bad = 0;
  for (int j = 0; j < mr_p; j++) begin
    p = tr_ptr[s][e][j];
    if (p == 0 ? pw_last_adv[j] >= first :
        pw_last_adv[j] < first || pw_prev_adv[j] >= first || pw_last_ptr[j] != p) begin
      bad++;
      if (bad <= 2)
        mck_fail($sformatf("%s: line %h of generation %0d in pool line %0d, last written to %0d%s",
                           what, prot_line(j), g - 1, p, pw_last_adv[j] >= first ? pw_last_ptr[j] : 0,
                           pw_prev_adv[j] >= first ? " after an earlier copy" : ""));
    end
  end
  if (bad > 2) mck_fail($sformatf("%s: %0d lines without exactly one copy", what, bad));
  one_checked++;
endtask

// -----------------------------------------------------------------------------
// Full check of MRAM contents
// -----------------------------------------------------------------------------
task automatic mram_check_now(input string what, input bit need_point, input bit at_sb);
  bit ok, sok[2];
  int points, other;
  if (REDO_EN == 0) return;
  for (int s = 0; s < 2; s++) sb_decode(s);
  sb_cur = -1;
  if (sb_ok[0] && (!sb_ok[1] || sb_seq[0] > sb_seq[1])) sb_cur = 0;
  else if (sb_ok[1]) sb_cur = 1;
  if (sb_cur < 0) begin
    mck_fail($sformatf("%s: no valid superblock (%s, %s)", what, sb_why[0], sb_why[1]));
    return;
  end
  other = 1 - sb_cur;
  for (int i = 0; i < mr_pool_lines; i++) ref_pool[i] = 0;
  for (int a = 0; a < 8; a++) ref_arena[a] = 0;
  ref_base[0] = 0;
  ref_base[1] = 0;
  for (int s = 0; s < 2; s++) begin
    sok[s] = 0;
    if (!sb_ok[s] || (s == other && !mck_check_older)) continue;
    slot_check(s, ok);
    sok[s] = ok;
    for (int e = 0; e < sb_len[s]; e++) begin
      ref_arena[ent_arena(sb_ent[s][e])] = 1;
      for (int j = 0; j < mr_p; j++) if (tr_ptr[s][e][j] != 0) ref_pool[tr_ptr[s][e][j]] = 1;
    end
    if (sb_bvalid[s]) ref_base[sb_barea[s]] = 1;
  end
  if (!sok[sb_cur]) mck_fail($sformatf("%s: current slot %0d seq %0d does not decode", what, sb_cur,
                                       sb_seq[sb_cur]));
  points_check(sb_cur, 0, points);
  mck_points = points;

  // At the superblock that adds an entry, no later pool write exists yet
  if (at_sb && sok[sb_cur] && sb_len[sb_cur] > 0 &&
      ent_last(sb_ent[sb_cur][sb_len[sb_cur]-1]) > one_gen_done) begin
    one_copy_check(sb_cur, sb_len[sb_cur] - 1, what);
    one_gen_done = ent_last(sb_ent[sb_cur][sb_len[sb_cur]-1]);
  end
  if (need_point && points == 0) mck_fail($sformatf("%s: no recovery point in slot %0d", what, sb_cur));
  if (sok[sb_cur]) free_ref_check(sb_cur, what);

  // No pool line is both allocatable and referenced
  free_collect(sb_cur);
  for (int i = 1; i < mr_pool_lines; i++)
  if (free_mark[i] && ref_pool[i])
    mck_fail($sformatf("%s: pool line %0d is free in slot %0d and referenced", what, i, sb_cur));
  if (sb_ok[other] && mck_check_older) begin
    free_collect(other);
    for (int e = 0; e < sb_len[other]; e++)
    for (int j = 0; j < mr_p; j++)
    if (tr_ptr[other][e][j] != 0 && free_mark[tr_ptr[other][e][j]])
      mck_fail($sformatf("%s: pool line %0d free and referenced in slot %0d", what,
                         tr_ptr[other][e][j], other));
  end
endtask

// Refresh the referenced sets from the valid slots without the data compare
task automatic guard_refresh_now();
  bit ok;
  if (REDO_EN == 0 || mr_p == 0) return;
  for (int i = 0; i < mr_pool_lines; i++) ref_pool[i] = 0;
  for (int a = 0; a < 8; a++) ref_arena[a] = 0;
  ref_base[0] = 0;
  ref_base[1] = 0;
  for (int s = 0; s < 2; s++) begin
    sb_decode(s);
    if (!sb_ok[s]) continue;
    for (int e = 0; e < sb_len[s] && e < MCK_CHAIN; e++) begin
      chain_decode(s, e, ok);
      ref_arena[ent_arena(sb_ent[s][e])] = 1;
      for (int j = 0; j < mr_p; j++) if (tr_ptr[s][e][j] != 0) ref_pool[tr_ptr[s][e][j]] = 1;
    end
    if (sb_bvalid[s]) ref_base[sb_barea[s]] = 1;
  end
endtask

// -----------------------------------------------------------------------------
// MRAM port monitor
// -----------------------------------------------------------------------------
localparam int MQ = 256;
logic [29:0] mq_addr  [MQ];
logic [7:0]  mq_id    [MQ];
logic [7:0]  mq_len   [MQ];
bit          mq_open  [MQ];
bit          mq_wdone [MQ];
int          mq_sbw   [MQ];
logic [511:0] mq_ring [MQ];
int          mq_adv   [MQ];
int mq_tail, mq_whead, mq_wbeat;

// W beats not yet matched to an AW
localparam int MQW = 64;
logic [127:0] mq_wq_data[MQW];
logic [15:0]  mq_wq_strb[MQW];
logic         mq_wq_last[MQW];
int mq_wq_head, mq_wn;
bit mck_port_rst;

initial begin
  mck_errors = 0;
  mck_first = "";
  mck_decodes = 0;
  mck_lines = 0;
  mck_guards = 0;
  mck_on = 0;
  mck_in_start = 0;
  mck_check_older = 1;
  mck_last_gen = -1;
  mck_watch_seen = 0;
  mck_lost_line = -1;
  for (int j = 0; j < MCK_LINES; j++) mck_lost[j] = 0;
  mck_bad_pool = -1;
  mck_bad_ent[0] = '1;
  mck_bad_ent[1] = '1;
  mck_skip_marked = 0;
  one_gen_done = -1;
  one_checked = 0;
  fr_checks = 0;
  fr_leaks = 0;
  fr_doubles = 0;
  fr_excused = 0;
  fr_flips_seen = 0;
  fr_resyncs_seen = 0;
  fr_rd_errs_seen = 0;
  fr_restored = 0;
  for (int i = 0; i < MCK_POOL; i++) fr_lost[i] = 0;
  for (int j = 0; j < MCK_LINES; j++) begin
    pw_last_adv[j] = -1;
    pw_prev_adv[j] = -1;
    pw_last_ptr[j] = 0;
  end
  for (int i = 0; i < 64; i++) begin
    bnd_adv[i] = -1;
    bnd_gen[i] = -1;
  end
  sbw_start = -1;
  mck_watch_hold = 0;
  mck_consol = 0;
  sbw_rs_first = -1;
  sbw_rs_slot = -1;
  sbw_rs_seq = -1;
  mr_p = 0;
  sbw_n = 0;
  sbw_done = 0;
  sbw_ok = 0;
  sbw_last_b_cycle = -1;
  mp_err_b = 0;
  for (int i = 0; i < 4; i++) begin
    mp_aw[i] = 0;
    mp_pool_aw[i] = 0;
    mp_first_aw[i] = -1;
    mp_last_b[i] = -1;
  end
  mq_tail = 0;
  mq_whead = 0;
  mq_wbeat = 0;
  mq_wn = 0;
  mq_wq_head = 0;
  for (int i = 0; i < MQ; i++) mq_open[i] = 0;
end

function automatic bit same_write_open(input logic [29:0] a);
  for (int i = 0; i < MQ; i++) if (mq_open[i] && mq_addr[i] == a) return 1;
  return 0;
endfunction

// Where a write lands against what the valid slots reference
task automatic guard_aw(input logic [29:0] a, input int src);
  int idx, area;
  if (mr_p == 0) return;
  mck_guards++;
  if (a >= mr_pool_base && a < mr_pool_base + 30'(mr_pool_lines * 64)) begin
    idx = int'(a - mr_pool_base) / 64;
    if (ref_pool[idx]) mck_fail($sformatf("source %0d writes referenced pool line %0d", src, idx));
    if (same_write_open(a)) mck_fail($sformatf("pool line %0d written again before its B", idx));
  end else if (a >= mr_tag_base && a < mr_tag_base + 30'((mr_pool_lines + 2 * mr_p) * 16)) begin
    idx = int'(a - mr_tag_base) / 16;
    if (idx < mr_pool_lines) begin
      if (ref_pool[idx]) mck_fail($sformatf("source %0d writes the tag of referenced pool line %0d", src, idx));
    end else begin
      area = (idx - mr_pool_lines) / mr_p;
      if (ref_base[area]) mck_fail($sformatf("source %0d writes a tag of base area %0d in use", src, area));
    end
  end else if (a >= mr_base_image && a < mr_base_image + 30'(2 * mr_p * 64)) begin
    area = int'(a - mr_base_image) / (mr_p * 64);
    if (ref_base[area]) mck_fail($sformatf("source %0d writes base area %0d in use", src, area));
  end else if (a >= mr_arena_base && a < mr_arena_base + 30'(8 * mr_arena_pages * 4096)) begin
    area = int'(a - mr_arena_base) / (mr_arena_pages * 4096);
    if (ref_arena[area]) mck_fail($sformatf("source %0d writes referenced arena %0d", src, area));
  end else if (a < 30'(MR_SB_END)) begin
    if (src != MSRC_COMMIT) mck_fail($sformatf("source %0d writes a superblock", src));
    for (int i = 0; i < MQ; i++)
    if (mq_open[i] && mq_addr[i] < 30'(MR_SB_END))
      mck_fail("superblock written before the previous one had its B");
  end else if (!(a >= mr_ring_base && a < mr_ring_base + 30'(ring_lines() * 64))) begin
    mck_fail($sformatf("source %0d writes %h outside every MRAM area", src, a));
  end
endtask

// A ring-line write may change no place that a valid slot lists as free
task automatic guard_ring(input logic [29:0] a, input logic [511:0] d);
  int k;
  logic [31:0] p;
  logic [511:0] old;
  int n;
  k = int'(a - mr_ring_base) / 64;
  old = ring_seen[k];

  // A start rewrites the whole ring, and the old slots lose their free lists (10.9)
  if (ring_seen_on[k] && !mck_in_start) begin
    for (int s = 0; s < 2; s++) begin
      if (!sb_ok[s]) continue;
      p = sb_head[s];
      n = 0;
      while (p != sb_limit[s] && n <= ring_lines() * 15) begin
        if (int'(p[30:4]) == k && d[32*int'(p[3:0])+:32] != old[32*int'(p[3:0])+:32])
          mck_fail($sformatf("ring line %0d place %0d rewritten while free in slot %0d", k, p[3:0], s));
        p = pos_next(p);
        n++;
      end
    end
  end
  ring_seen[k] = d;
  ring_seen_on[k] = 1;
endtask

// The superblocks of a start (10.4): empty chain, no base, the whole pool free
function automatic bit sb_is_start(input logic [127:0] b1, input logic [127:0] b4);
  logic [31:0] after_last;
  after_last = {1'b0, 27'((mr_pool_lines - 1) / 15), 4'((mr_pool_lines - 1) % 15)};
  return mr_p != 0 && b4[8:6] == 0 && !b4[0] && b1[31:0] == 0 && b1[63:32] == after_last &&
      b1[95:64] == after_last;
endfunction

// Superblock write rules of 10.4, 10.5 and 10.12. A write goes to the slot
// other than the previous write's with the next sequence number. After an
// error response it goes to the same slot, with the same contents unless three
// errors in a row ended the retries. The first write of a restore is placed by
// the chosen superblock instead, because the previous write can be older than
// a power loss or a corrupted slot.
task automatic sbw_rules(input int n);
  int cur, prev, errs;
  cur = n % MCK_SBLOG;
  if (n == sbw_rs_first) begin
    if (sbw_slot[cur] != sbw_rs_slot || sbw_seq[cur] != sbw_rs_seq)
      mck_fail($sformatf("first restore superblock: seq %0d slot %0d, expected %0d slot %0d", sbw_seq[cur],
                         sbw_slot[cur], sbw_rs_seq, sbw_rs_slot));
    return;
  end
  if (n == 0 || n == sbw_start || n == sbw_start + 1) return;
  prev = (n - 1) % MCK_SBLOG;
  if (sbw_resp[prev] > 0) begin
    if (sbw_slot[cur] != sbw_slot[prev] || sbw_seq[cur] != sbw_seq[prev] + 1)
      mck_fail($sformatf("superblock after an error: seq %0d slot %0d, expected %0d slot %0d",
                         sbw_seq[cur], sbw_slot[cur], sbw_seq[prev] + 1, sbw_slot[prev]));
    errs = 0;
    for (int i = n - 1; i >= 0 && i > n - MCK_SBLOG && errs < 3 && sbw_resp[i%MCK_SBLOG] > 0; i--) errs++;
    if (errs < 3)
      for (int b = 1; b < 15; b++)
      if (sbw_beat[cur][b] != sbw_beat[prev][b])
        mck_fail($sformatf("superblock retry differs from the failed write in beat %0d", b));
  end else if (sbw_slot[cur] == sbw_slot[prev] || sbw_seq[cur] != sbw_seq[prev] + 1) begin
    mck_fail($sformatf("superblock %0d written to slot %0d after %0d to slot %0d", sbw_seq[cur], sbw_slot[cur],
                       sbw_seq[prev], sbw_slot[prev]));
  end
endtask

// One W beat of the oldest burst whose data is not complete
task automatic w_beat(input logic [127:0] wdata, input logic [15:0] wstrb, input logic wlast);
  int k;
  logic [29:0] ba;
  k = mq_whead % MQ;
  ba = mq_addr[k] + 30'(mq_wbeat * 16);
  if (wstrb != 16'hFFFF) mck_fail($sformatf("MRAM W strobes %h at %h", wstrb, ba));
  if (mq_sbw[k] >= 0) sbw_beat[mq_sbw[k]%MCK_SBLOG][mq_wbeat%16] = wdata;
  if (mq_wbeat < 4) mq_ring[k][128*mq_wbeat+:128] = wdata;
  if (mr_p != 0 && int'(mq_id[k][7:6]) <= MSRC_COPY && ba >= mr_tag_base &&
      ba < mr_tag_base + 30'(mr_pool_lines * 16))
    pool_write_seen(wdata[29:0], int'(ba - mr_tag_base) / 16, mq_adv[k]);
  if (wlast != (mq_wbeat == int'(mq_len[k]))) mck_fail($sformatf("MRAM WLAST wrong at %h", ba));
  if (wlast) begin
    if (mq_sbw[k] >= 0) begin
      sbw_seq[mq_sbw[k]%MCK_SBLOG] = longint'(sbw_beat[mq_sbw[k]%MCK_SBLOG][0][63:0]);
      sbw_rules(mq_sbw[k]);
      if (sb_is_start(sbw_beat[mq_sbw[k]%MCK_SBLOG][1], sbw_beat[mq_sbw[k]%MCK_SBLOG][4]))
        free_ref_restart();
      else if (sb_is_restore(mq_sbw[k])) fr_restored = 1;
    end
    if (mr_p != 0 && mq_addr[k] >= mr_ring_base && mq_addr[k] < mr_ring_base + 30'(ring_lines() * 64)) begin
      if (mq_len[k] != 8'd3 || mq_addr[k][5:0] != 0) mck_fail($sformatf("ring write at %h len %0d", mq_addr[k], mq_len[k]));
      else guard_ring(mq_addr[k], mq_ring[k]);
    end
    mq_wdone[k] = 1;
    mq_whead++;
    mq_wbeat = 0;
  end else begin
    mq_wbeat++;
  end
endtask

always @(posedge clk) begin
  int k, src;
  if (!rst_n) begin
    mq_tail = 0;
    mq_wn = 0;
    mq_wq_head = 0;
    mq_whead = 0;
    mq_wbeat = 0;
    for (int i = 0; i < MQ; i++) mq_open[i] = 0;
  end else if (REDO_EN != 0) begin

    // Write address
    if (m_awvalid && m_awready_dut) begin
      k = mq_tail % MQ;
      src = int'(m_awid[7:6]);
      if (mq_open[k]) mck_fail("more than 256 MRAM writes open");
      guard_aw(m_awaddr, src);
      mq_addr[k] = m_awaddr;
      mq_id[k] = m_awid;
      mq_len[k] = m_awlen;
      mq_open[k] = 1;
      mq_wdone[k] = 0;
      mq_sbw[k] = -1;
      mq_adv[k] = u_ref.adv_count;
      mp_aw[src]++;
      if (mp_first_aw[src] < 0) mp_first_aw[src] = cycle;
      if (m_awaddr >= mr_pool_base && m_awaddr < mr_pool_base + 30'(mr_pool_lines * 64))
        mp_pool_aw[src]++;
      if (m_awsize != 3'd4 || m_awburst != 2'b01) mck_fail($sformatf("MRAM AW size %0d burst %0d", m_awsize, m_awburst));
      if (m_awaddr < 30'(MR_SB_END)) begin
        if (m_awaddr[11:0] != 0 || m_awlen != 8'd15) mck_fail($sformatf("superblock write at %h len %0d", m_awaddr, m_awlen));
        mq_sbw[k] = sbw_n;
        sbw_slot[sbw_n%MCK_SBLOG] = int'(m_awaddr[12]);
        sbw_cycle[sbw_n%MCK_SBLOG] = cycle;
        sbw_resp[sbw_n%MCK_SBLOG] = -1;
        sbw_n++;
      end
      mq_tail++;
    end

    // Write data, in AW order. AXI4 lets W beats run ahead of their AW, so
    // they wait here until the AW is seen.
    if (m_wvalid && m_wready) begin
      if (mq_wn == MQW) mck_fail($sformatf("MRAM W ran %0d beats ahead of its AW", MQW));
      else begin
        mq_wq_data[(mq_wq_head + mq_wn) % MQW] = m_wdata;
        mq_wq_strb[(mq_wq_head + mq_wn) % MQW] = m_wstrb;
        mq_wq_last[(mq_wq_head + mq_wn) % MQW] = m_wlast;
        mq_wn++;
      end
    end
    while (mq_wn > 0 && mq_whead != mq_tail) begin
      w_beat(mq_wq_data[mq_wq_head], mq_wq_strb[mq_wq_head], mq_wq_last[mq_wq_head]);
      mq_wq_head = (mq_wq_head + 1) % MQW;
      mq_wn--;
    end

    // Write response: the oldest open write of the ID
    if (m_bvalid && m_bready) begin
      k = -1;
      for (int i = mq_tail - MQ; i < mq_tail; i++)
      if (i >= 0 && k < 0 && mq_open[i%MQ] && mq_id[i%MQ] == m_bid) k = i % MQ;
      if (k < 0) begin
        mck_fail($sformatf("MRAM B for id %h with no write", m_bid));
      end else begin
        if (!mq_wdone[k]) mck_fail($sformatf("MRAM B before the last W of %h", mq_addr[k]));
        mq_open[k] = 0;
        src = int'(m_bid[7:6]);
        mp_last_b[src] = cycle;
        if (m_bresp != 2'b00) mp_err_b++;
        if (mq_sbw[k] >= 0) begin
          sbw_resp[mq_sbw[k]%MCK_SBLOG] = int'(m_bresp);
          sbw_done++;
          sbw_last_b_cycle = cycle;
          if (m_bresp == 2'b00) sbw_ok++;
          if (mr_p != 0) begin
            if (mck_on && m_bresp == 2'b00) begin
              ck_pend_what = $sformatf("after superblock %0d", sbw_seq[mq_sbw[k]%MCK_SBLOG]);
              ck_pend_full = 1;
            end else begin
              ck_pend_guard = 1;
            end
          end
        end
      end
    end
  end
end

// -----------------------------------------------------------------------------
// Open bursts, bursts after a stop and an AW trigger
// -----------------------------------------------------------------------------
longint      stop_cycle;
int          stop_bursts;
int          mp_wr_open;
int          mp_rd_open;
bit          m_aw_held;
bit          m_ar_held;
int          trig_src;
logic [29:0] trig_lo;
logic [29:0] trig_hi;
bit          trig_hit;

initial begin
  stop_cycle  = -1;
  stop_bursts = 0;
  mp_wr_open  = 0;
  mp_rd_open  = 0;
  m_aw_held   = 0;
  m_ar_held   = 0;
  trig_src    = -1;
  trig_hit    = 0;
end

// A burst may still start in the cycle after the access phase of the stop
always @(posedge clk) begin
  if (!rst_n) begin
    mp_wr_open = 0;
    mp_rd_open = 0;
    m_aw_held  = 0;
    m_ar_held  = 0;
  end else if (REDO_EN != 0) begin
    if (stop_cycle >= 0 && cycle > stop_cycle + 1) begin
      if (m_awvalid && !m_aw_held) begin
        stop_bursts++;
        mck_fail($sformatf("MRAM AW to %h from source %0d after the stop", m_awaddr, m_awid[7:6]));
      end
      if (m_arvalid && !m_ar_held) begin
        stop_bursts++;
        mck_fail($sformatf("MRAM AR to %h from source %0d after the stop", m_araddr, m_arid[7:6]));
      end
    end
    if (m_awvalid && m_awready_dut) begin
      mp_wr_open++;
      if (trig_src >= 0 && int'(m_awid[7:6]) == trig_src && m_awaddr >= trig_lo && m_awaddr < trig_hi)
        trig_hit = 1;
    end
    if (m_bvalid && m_bready) mp_wr_open--;
    if (m_arvalid && m_arready) mp_rd_open++;
    if (m_rvalid && m_rready && m_rlast) mp_rd_open--;
    m_aw_held = m_awvalid && !m_awready_dut;
    m_ar_held = m_arvalid && !m_arready;
  end
end

// -----------------------------------------------------------------------------
// Check server
// -----------------------------------------------------------------------------
// Every check runs from this one process, because Verilator would otherwise
// inline the whole decoder at each call site.

initial begin : check_server
  int kind;
  string what;
  bit need, from_req;
  ck_req = 0;
  ck_pend_full = 0;
  ck_pend_guard = 0;
  mck_points = 0;
  forever begin
    wait (ck_req || ck_pend_full || ck_pend_guard);
    from_req = ck_req;
    need = 0;
    what = "";
    if (ck_req) begin
      kind = ck_kind;
      what = ck_what;
      need = ck_need;
    end else if (ck_pend_full) begin
      kind = 0;
      what = ck_pend_what;
      ck_pend_full = 0;
    end else begin
      kind = 1;
      ck_pend_guard = 0;
    end
    if (kind == 0) mram_check_now(what, need, !from_req);
    else if (kind == 1) guard_refresh_now();
    else for (int s = 0; s < 2; s++) sb_decode(s);
    if (from_req) ck_req = 0;
  end
end

task automatic ck_call(input int kind, input string what, input bit need);
  wait (!ck_req);
  ck_kind = kind;
  ck_what = what;
  ck_need = need;
  ck_req  = 1;
  wait (!ck_req);
endtask

task automatic mram_check(input string what, input bit need_point);
  ck_call(0, what, need_point);
endtask

task automatic guard_refresh();
  ck_call(1, "", 0);
endtask

task automatic sb_decode_both();
  ck_call(2, "", 0);
endtask

// -----------------------------------------------------------------------------
// Redo boundaries: GEN read after every advance
// -----------------------------------------------------------------------------
initial begin : gen_watcher
  logic [31:0] g;
  int seen;
  wait (tests_go);
  forever begin
    // A restore's release is taken by the test, once the model holds the restored memory
    wait (mck_on && rst_n && !mck_watch_hold && u_ref.adv_count != mck_watch_seen);
    seen = u_ref.adv_count;
    mck_watch_seen = seen;
    u_apb.read(R_GEN, g);
    if (u_ref.adv_count != seen) begin
      mck_fail("a second advance came before GEN was read");
    end else begin
      u_ref.gen_told(int'(g[15:0]) != mck_last_gen);
      if (int'(g[15:0]) != mck_last_gen) begin
        u_ref.boundary_seen(int'(g[15:0]));
        bnd_adv[int'(g[15:0])%64] = seen;
        bnd_gen[int'(g[15:0])%64] = int'(g[15:0]);
        mck_last_gen = int'(g[15:0]);
      end
    end
  end
end

// The model takes its redo boundaries from these reads while they run
always @(mck_on) u_ref.bnd_told = mck_on;

// -----------------------------------------------------------------------------
// Test helpers
// -----------------------------------------------------------------------------
// Slot of the highest valid superblock before a start, -1 when neither is valid
int mck_start_slot = -1;

// Start checks of 10.4 against the highest valid sequence before the start.
// Superblock S + 1 goes to the slot that does not hold S. A restore or a
// superblock retry can leave S in either slot.
task automatic check_start_mram(input longint s_before, input int sbw_before);
  logic [31:0] after_last;
  logic [511:0] d;
  int ptr, first;
  first = mck_start_slot < 0 ? 1 : 1 - mck_start_slot;
  sb_decode_both();
  for (int s = 0; s < 2; s++) begin
    check(sb_ok[s], $sformatf("start: slot %0d not valid (%s)", s, sb_why[s]));
    check(sb_len[s] == 0 && !sb_bvalid[s], $sformatf("start: slot %0d chain %0d base %0b", s,
          sb_len[s], sb_bvalid[s]));
  end
  check(sb_seq[first] == s_before + 1 && sb_seq[1-first] == s_before + 2,
        $sformatf("start: sequences %0d and %0d after %0d", sb_seq[0], sb_seq[1], s_before));
  check(sbw_n - sbw_before == 2 && sbw_slot[sbw_before%MCK_SBLOG] == first,
        $sformatf("start: %0d superblock writes, first to slot %0d", sbw_n - sbw_before,
                  sbw_slot[sbw_before%MCK_SBLOG]));
  after_last = {1'b0, 27'((mr_pool_lines - 1) / 15), 4'((mr_pool_lines - 1) % 15)};
  for (int s = 0; s < 2; s++)
    check(sb_head[s] == 0 && sb_tail[s] == after_last && sb_limit[s] == after_last,
          $sformatf("start: slot %0d head %h tail %h limit %h, expected 0, %h, %h", s, sb_head[s],
                    sb_tail[s], sb_limit[s], after_last, after_last));
  for (int k = 0; k * 15 < mr_pool_lines - 1; k++) begin
    d = ring_line(k);
    check(ring_line_ok(d), $sformatf("start: ring line %0d fails its CRC", k));
    for (int w = 0; w < 15; w++) begin
      ptr = 1 + k * 15 + w;
      if (ptr >= mr_pool_lines) ptr = 0;
      if (d[32*w+:32] != 32'(ptr)) begin
        check(0, $sformatf("start: ring line %0d word %0d holds %h, expected %0d", k, w, d[32*w+:32], ptr));
        break;
      end
    end
  end
  reg_expect(R_SB_SEQ_LO, 32'(s_before + 2), 32'hFFFF_FFFF, "SB_SEQ after start");
  reg_expect(R_REDO_STATUS, 0, 32'h0000_002F, "REDO_STATUS after start");
endtask

function automatic longint sb_max_valid();
  longint m;
  m = 0;
  for (int s = 0; s < 2; s++) if (sb_ok[s] && sb_seq[s] > m) m = sb_seq[s];
  return m;
endfunction

function automatic int sb_max_slot();
  int k;
  k = -1;
  for (int s = 0; s < 2; s++) if (sb_ok[s] && (k < 0 || sb_seq[s] > sb_seq[k])) k = s;
  return k;
endfunction

// Start with the MRAM checks of a redo test
task automatic redo_start(input int pages, input int ratio, input int pool, input int ring_places);
  longint s_before;
  int w_before;
  logic [31:0] g;
  prog_layout(pages, 32);
  prog_ratio(ratio);
  if (mck_consol != 0) reg_write(R_CONSOL_RATIO, 32'(mck_consol));
  prog_mram_sized(pool, ring_places, 0);
  mck_on = 1;

  // A power loss resets GEN, so generation numbers start over
  one_gen_done = -1;
  for (int i = 0; i < 64; i++) bnd_gen[i] = -1;
  sb_decode_both();
  s_before = sb_max_valid();
  mck_start_slot = sb_max_slot();
  w_before = sbw_n;
  sbw_start = sbw_n;
  mck_check_older = 0;
  enable_engine();
  reg_read(R_GEN, g);
  mck_last_gen = int'(g[15:0]);
  mck_watch_seen = u_ref.adv_count;
  check_start_mram(s_before, w_before);
  mck_check_older = 1;
  guard_refresh();
endtask

task automatic cnt_read(input int n, output int v);
  logic [31:0] d;
  reg_read(R_CNT0 + 12'(4 * n), d);
  v = int'(d);
endtask

// The copier of T(g) starts floor(REDO_RATIO / 2) undo advances into g+1 (10.1).
// The count follows STATUS.STAMP, because a postponed boundary keeps the stamp
// running past REDO_RATIO.
task automatic copy_start();
  logic [31:0] st;
  int n;
  n = 0;
  reg_read(R_STATUS, st);
  while (int'(st[22:16]) < u_ref.cfg_ratio / 2 && n < 128) begin
    checkpoint();
    reg_read(R_STATUS, st);
    n++;
  end
endtask

// Wait until the commit counter reaches n, taking the advances that start the copy
task automatic wait_commits(input int n, input int limit, input string what);
  int v, t;
  t = 0;
  cnt_read(CNT_COMMITS, v);
  if (v < n) begin
    copy_start();
    cnt_read(CNT_COMMITS, v);
  end
  while (v < n && t < limit) begin
    wait_cycles(64);
    t += 64;
    cnt_read(CNT_COMMITS, v);
  end
  check(v >= n, $sformatf("%s: %0d commits after %0d cycles, expected %0d", what, v, t, n));
  wait_cycles(20);
endtask

// Checkpoints until GEN moves on, giving the new generation
task automatic next_boundary(input string what, output int g);
  logic [31:0] d0, d;
  int n;
  reg_read(R_GEN, d0);
  n = 0;
  d = d0;
  while (d[15:0] == d0[15:0] && n < 200) begin
    l2_idle();
    checkpoint();
    wait_cycles(8);
    reg_read(R_GEN, d);
    n++;
  end
  check(d[15:0] != d0[15:0], $sformatf("%s: GEN stayed at %0d", what, d0[15:0]));
  g = int'(d[15:0]);
  wait_cycles(16);
endtask

// Registers that mirror the newest superblock
task automatic expect_redo_regs(input string what);
  logic [31:0] st, lo, rg;
  mram_check({what, ": registers"}, 0);
  if (sb_cur < 0) return;
  reg_read(R_REDO_STATUS, st);
  reg_read(R_SB_SEQ_LO, lo);
  reg_read(R_REDO_GEN, rg);
  check(lo == 32'(sb_seq[sb_cur]), $sformatf("%s: SB_SEQ %0d, newest superblock %0d", what, lo,
        sb_seq[sb_cur]));
  check(int'(st[2:0]) == sb_len[sb_cur] && st[3] == sb_bvalid[sb_cur] && st[12] == 1'(sb_cur),
        $sformatf("%s: REDO_STATUS %h, superblock chain %0d base %0b slot %0d", what, st,
                  sb_len[sb_cur], sb_bvalid[sb_cur], sb_cur));
  if (sb_len[sb_cur] > 0)
    check(int'(rg[15:0]) == ent_last(sb_ent[sb_cur][sb_len[sb_cur]-1]), $sformatf(
          "%s: REDO_GEN %h, newest entry generation %0d", what, rg,
          ent_last(sb_ent[sb_cur][sb_len[sb_cur]-1])));
  if (sb_bvalid[sb_cur])
    check(int'(rg[31:16]) == sb_bgen[sb_cur], $sformatf("%s: REDO_GEN %h, base generation %0d",
          what, rg, sb_bgen[sb_cur]));
endtask

// A stop keeps REDO_STATUS[11:6] high until its MRAM responses are in (7.2)
task automatic wait_redo_quiet(input int limit, input string what);
  logic [31:0] st;
  int n;
  n = 0;
  reg_read(R_REDO_STATUS, st);
  while (st[11:6] != 0 && n < limit) begin
    wait_cycles(16);
    n += 16;
    reg_read(R_REDO_STATUS, st);
  end
  check(st[11:6] == 0, $sformatf("%s: REDO_STATUS %h after %0d cycles", what, st, n));
endtask

// Wait for the next MRAM AW of a source into [lo, hi)
task automatic wait_mram_aw(input int src, input logic [29:0] lo, input logic [29:0] hi,
                            input int limit, input string what);
  int n;
  trig_hit = 0;
  trig_lo  = lo;
  trig_hi  = hi;
  trig_src = src;
  n = 0;
  while (!trig_hit && n < limit) begin
    @(posedge clk);
    n++;
  end
  trig_src = -1;
  check(trig_hit, $sformatf("%s: no MRAM write from source %0d within %0d cycles", what, src, limit));
endtask

// Quiet end of a redo test: no open MRAM write, then every check once more
task automatic redo_end(input string what);
  int n;
  bit open;
  l2_idle();
  n = 0;
  // The flag is kept out of the loop body. After a break from a block with its
  // own variables, Icarus 13 runs the rest of the task again and again.
  while (n < 20000) begin
    open = 0;
    for (int i = 0; i < MQ; i++) if (mq_open[i]) open = 1;
    if (!open) break;
    wait_cycles(16);
    n += 16;
  end
  mram_check({what, ": end"}, 1);
  check(mck_decodes > 0 && mck_lines > 0 && one_checked > 0 && fr_checks > 0, $sformatf(
        "%s: MRAM checker ran %0d decodes, %0d line compares, %0d one-copy checks, %0d pool accounts",
        what, mck_decodes, mck_lines, one_checked, fr_checks));
  end_checks();
endtask

// Write every line of the protected set once with random data
task automatic write_all_lines(input int stride);
  for (int j = 0; j < mr_p; j += stride) write_rand_line(j % 16, {prot_line(j), 6'd0});
endtask

// Power loss: reset with DRAM contents lost
task automatic power_loss(input int cycles);
  do_reset(cycles);
  u_dram.scramble();
  u_ref.resync();
endtask
