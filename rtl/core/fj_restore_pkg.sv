// =============================================================================
// fj_restore_pkg.sv : restore engine types
// =============================================================================

package fj_restore_pkg;
  import fj_cpr_pkg::*;

  localparam int unsigned LINE_SLOTS = 16;
  localparam int unsigned LSLOT_W = $clog2(LINE_SLOTS);
  localparam int unsigned LEAF_BUFS = 8;
  localparam int unsigned LBUF_W = $clog2(LEAF_BUFS);
  localparam int unsigned DTAGS = 16;
  localparam int unsigned DTAG_W = $clog2(DTAGS);
  localparam int unsigned NODE_LEVELS = 3;

  // MRAM IIDs: bit 5 clear for line slots, set for the other streams
  localparam iid_t IID_SB = 6'b10_0000;
  localparam iid_t IID_INT = 6'b11_0000;
  localparam iid_t IID_LEAF = 6'b11_0001;
  localparam int unsigned IID_STREAM = 5;

  // Failure details of RESTORE_FAILED
  localparam logic [2:0] RFAIL_NONE = 3'd0;
  localparam logic [2:0] RFAIL_POINT = 3'd1;
  localparam logic [2:0] RFAIL_LINE = 3'd2;
  localparam logic [2:0] RFAIL_SB = 3'd3;
  localparam logic [2:0] RFAIL_DRAM = 3'd4;

  typedef logic [LSLOT_W-1:0] lslot_t;
  typedef logic [LBUF_W-1:0] lbuf_t;

  // Leaf lookup from the interior walk
  typedef struct packed {
    node_t leaf;
    page_t page;
  } leaf_req_t;

  // One line to read and check, and to write in the apply pass
  typedef struct packed {
    line_t line;
    mptr_t ptr;
    ma_t   data_addr;
    ma_t   tag_addr;
  } line_job_t;

  // Valid bit and pointer of both lines of a leaf sector
  typedef struct packed {
    mptr_t odd_ptr;
    logic  odd_valid;
    mptr_t even_ptr;
    logic  even_valid;
  } leaf_pair_t;

  // Arena node addresses of one chain entry
  typedef struct packed {
    ma_t int_base;
    ma_t leaf_base;
    ma_t int_hdr_base;
    ma_t leaf_hdr_base;
  } arena_map_t;

  // Entries of each consolidation level in a chain
  typedef struct packed {
    logic [2:0] hours;
    logic [2:0] minutes;
    logic [2:0] seconds;
  } level_count_t;

  function automatic level_count_t level_counts(chain_ent_t [CHAIN_MAX-1:0] chain, logic [2:0] len);
    level_count_t count;
    count = '0;
    for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
      if (3'(k) < len) begin
        case (chain[k].level)
          CKLVL_HOUR:   count.hours = count.hours + 1'b1;
          CKLVL_MINUTE: count.minutes = count.minutes + 1'b1;
          default:      count.seconds = count.seconds + 1'b1;
        endcase
      end
    end
    return count;
  endfunction

  // Arena addresses of an entry
  function automatic arena_map_t arena_map(ma_t arena_base, logic [17:0] arena_pages,
                                           logic [23:0] int_nodes, logic [23:0] slot_pages,
                                           arena_t arena);
    arena_map_t map;
    ma_t        base;
    base = arena_base;
    for (int unsigned k = 0; k < 3; k++) begin
      if (arena[k]) base = base + ma_t'({arena_pages, 12'd0} << k);
    end
    map.int_base      = base;
    map.leaf_base     = base + ma_t'({int_nodes, 10'd0});
    map.int_hdr_base  = base + ma_t'({slot_pages, 12'd0});
    map.leaf_hdr_base = base + ma_t'({slot_pages, 12'd0}) + ma_t'({int_nodes, 4'd0});
    return map;
  endfunction

endpackage
