// =============================================================================
// mhj_ht_chain_pkg.sv : chain engine sizes and internal types
// =============================================================================

package mhj_ht_chain_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int GEN_W = 2;
  localparam int ONCHIP_NODES = 8192;
  localparam int ONCHIP_INDEX_W = $clog2(ONCHIP_NODES);
  localparam int BITS_WORD_NODES = 64;
  localparam int BITS_WORD_W = BITS_WORD_NODES * mhj_pkg::NODE_ROWS;
  localparam int BITS_WORDS = ONCHIP_NODES / BITS_WORD_NODES;
  localparam int NODE_IN_WORD_W = $clog2(BITS_WORD_NODES);
  localparam int PAGE_NODE_W = $clog2(mhj_pkg::NODES_PER_PAGE);

  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [mhj_pkg::NODE_ROWS-1:0] row_mask_t;
  typedef logic [ONCHIP_INDEX_W-1:0] onchip_index_t;

  // Entries in flight: the small build runs one probe a cycle and has half
  // the read IDs, so 32 walks cover its chain reads at 200 cycles.
  function automatic int chain_entries(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 32 : 64;
  endfunction

  // Entries of each slot that no other slot takes, and all one slot may
  // hold, walks and scan reads together. One slot alone keeps enough entries
  // for the chain engine's read cap.
  function automatic int entry_floor(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 4 : 2;
  endfunction

  function automatic int entry_cap(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 28 : 58;
  endfunction

  // Entries one log scan may hold at a time, whole burst groups. A node read
  // holds its entry about 234 cycles, so 40 entries scan about one node every
  // 6 cycles and leave the other slots a quarter of the engine.
  function automatic int scan_entries(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 16 : 40;
  endfunction

  // Entries a log scan may hold while no other slot walks. The small build's
  // 16 entries scan only one node every 16 cycles, which makes the scan the
  // tail of a full outer join.
  function automatic int scan_entries_alone(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 24 : 40;
  endfunction

  // Log scan bursts: 1, 2, 4 or 8 nodes on an aligned group of entries
  localparam int SCAN_BURST_NODES = 8;
  localparam int SCAN_BURST_W = $clog2(SCAN_BURST_NODES);
  localparam int SCAN_SIZES = SCAN_BURST_W + 1;
  typedef logic [SCAN_BURST_W:0] burst_nodes_t;

  // Nodes queued at the result serializer
  localparam int EMIT_NODES = 4;

  // Pairs of a slot past the node step once its output room falls: the node
  // stepped in that cycle, the serializer's queue, current node and output
  // pair, and the table's chain pair queue of two result units.
  localparam int ROOM_PAIRS = (EMIT_NODES + 2) * mhj_pkg::NODE_ROWS + 1 + 2 * mhj_pkg::OUT_UNITS;

  // ===========================================================================
  // Walk fields kept in the entry RAM
  // ===========================================================================

  typedef struct packed {
    mhj_pkg::stream_kind_e kind;
    mhj_pkg::join_type_e   join_type;
    mhj_pkg::row_t         row;
    mhj_pkg::key_t         key;
  } walk_fields_t;

  // ===========================================================================
  // Results of one node, serialized into single-pair results
  // ===========================================================================

  // mask selects (build row, probe) pairs, or (build row, NONE) for a scan;
  // none adds one (NONE, probe) pair after them.
  typedef struct packed {
    mhj_pkg::job_tag_t                      tag;
    mhj_pkg::stream_kind_e                  kind;
    logic                                   scan;
    mhj_pkg::row_t                          probe;
    mhj_pkg::row_t [mhj_pkg::NODE_ROWS-1:0] rows;
    row_mask_t                              mask;
    logic                                   none;
  } node_emit_t;

  // ===========================================================================
  // Match records
  // ===========================================================================

  typedef struct packed {
    mhj_pkg::job_tag_t tag;
    onchip_index_t     index;
    row_mask_t         mask;
  } bits_set_t;

  // addr is the node's byte address; mask selects its match bytes
  typedef struct packed {
    mhj_pkg::job_tag_t tag;
    mhj_pkg::ctx_t     ctx;
    mhj_pkg::addr_t    addr;
    row_mask_t         mask;
  } byte_write_t;

endpackage
