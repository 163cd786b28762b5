// =============================================================================
// mhj_ht_pkg.sv : hash table slot, lookup and result types
// =============================================================================

package mhj_ht_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int WINDOW_ENTRIES = 12;
  localparam int QUEUE_DEPTH = 8;
  localparam int GEN_W = 8;
  localparam int SLOT_W = 256;
  localparam int BUCKETS = 256;
  localparam int MARK_SHIFT = 1;
  localparam int MARKS = BUCKETS >> MARK_SHIFT;
  localparam int PORT_W = 2;
  localparam int CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int DROP_W = $clog2(WINDOW_ENTRIES + 1);
  localparam int SPARE_W = SLOT_W - mhj_pkg::KEY_W - mhj_pkg::ROW_W - 1 - GEN_W;

  // chain filter, indexed by hash bits 19:12, spread over the spare bits of
  // ways 1 to 3
  localparam int HASH_FILTER_LSB = 12;
  localparam int FILTER_INDEX_W = 8;
  localparam int FILTER_W = 1 << FILTER_INDEX_W;
  localparam int FILTER_PARTS = mhj_pkg::BUCKET_SLOTS - 1;
  localparam int FILTER_PART_W = (FILTER_W + FILTER_PARTS - 1) / FILTER_PARTS;
  localparam int FILTER_PAD_W = FILTER_PART_W * FILTER_PARTS - FILTER_W;

  // Walk places: one walk store entry each, with a floor a slot and a cap on
  // all one slot holds. A floor of the large build covers two beats. There
  // are places for two slots at their caps and the floors of the others,
  // because a probe holds its place through its lookup and a slot needs
  // about its cap to keep one beat a cycle in flight.
  function automatic int walk_places(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 24 : 96;
  endfunction

  function automatic int walk_place_floor(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 4 : 8;
  endfunction

  function automatic int walk_place_cap(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 12 : 40;
  endfunction

  // Floor and cap rule shared by walk places and chain engine entries: a slot
  // may take more while it stays within its floor, or within its cap while
  // the shared part, what the floors leave, has room.
  function automatic logic share_fits(int held, int shared_used, int floor, int cap, int shared,
                                      int take);
    int over_before;
    int over_after;
    over_before = (held > floor) ? held - floor : 0;
    over_after  = (held + take > floor) ? held + take - floor : 0;
    return (held + take <= floor) ||
        (held + take <= cap && shared_used - over_before + over_after <= shared);
  endfunction

  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [DROP_W-1:0] drop_count_t;
  typedef logic [mhj_pkg::BANK_W-1:0] bank_t;
  typedef logic [mhj_pkg::BUCKET_W-1:0] bucket_t;
  typedef logic [MARKS-1:0] mark_t;
  typedef logic [mhj_pkg::BUCKET_W-MARK_SHIFT-1:0] mark_index_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [FILTER_INDEX_W-1:0] filter_index_t;
  typedef logic [FILTER_W-1:0] filter_t;

  // Generation 0 marks a swept slot, so live generations run 1 to GEN_MAX.
  localparam gen_t GEN_FIRST = gen_t'(1);
  localparam gen_t GEN_MAX = '1;

  // ===========================================================================
  // Slot layout in one 256-bit macro word
  // ===========================================================================

  typedef struct packed {
    logic [SPARE_W-1:0] spare;
    gen_t               gen;
    logic               match;
    mhj_pkg::row_t      row;
    mhj_pkg::key_t      key;
  } slot_t;

  // Way 0 spare bits: the chain head and the filter index of every way, so a
  // spill finds the filter bits of the rows it moves without a key hash.
  localparam int HEADER_W = 1 + mhj_pkg::NODE_PTR_W + mhj_pkg::BUCKET_SLOTS * FILTER_INDEX_W;

  typedef struct packed {
    filter_index_t [mhj_pkg::BUCKET_SLOTS-1:0] index;
    mhj_pkg::node_link_t                       head;
  } header_t;

  /* verilator lint_off UNUSEDSIGNAL */  // each view reads only some bits
  function automatic header_t header_of(slot_t slot);
    return header_t'(slot.spare[HEADER_W-1:0]);
  endfunction

  function automatic slot_t with_header(slot_t slot, header_t header);
    slot_t result;
    result                     = slot;
    result.spare               = '0;
    result.spare[HEADER_W-1:0] = header;
    return result;
  endfunction

  function automatic logic [FILTER_PART_W-1:0] filter_part(slot_t slot);
    return slot.spare[FILTER_PART_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic slot_t with_filter_part(slot_t slot, logic [FILTER_PART_W-1:0] part);
    slot_t result;
    result                          = slot;
    result.spare                    = '0;
    result.spare[FILTER_PART_W-1:0] = part;
    return result;
  endfunction

  // ways 1 to 3 hold filter bits from bit 0 up, with pad bits at the top
  /* verilator lint_off UNUSEDSIGNAL */  // pad bits at the top are dropped
  typedef logic [FILTER_PARTS*FILTER_PART_W-1:0] filter_flat_t;

  function automatic filter_t filter_join(logic [FILTER_PARTS-1:0][FILTER_PART_W-1:0] parts);
    filter_flat_t flat;
    flat = filter_flat_t'(parts);
    return flat[FILTER_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef logic [FILTER_PARTS-1:0][FILTER_PART_W-1:0] filter_parts_t;

  function automatic filter_parts_t filter_split(filter_t filter);
    filter_flat_t flat;
    flat = {{FILTER_PAD_W{1'b0}}, filter};
    return filter_parts_t'(flat);
  endfunction

  // ===========================================================================
  // Lookups held in the dispatch window
  // ===========================================================================

  typedef enum logic [1:0] {
    OP_INSERT = 2'd0,
    OP_PROBE  = 2'd1,
    OP_SCAN   = 2'd2,
    OP_EMIT   = 2'd3
  } op_e;

  // kind is the stream kind of the results the lookup produces.
  typedef struct packed {
    op_e                   op;
    logic                  writer;
    mhj_pkg::job_tag_t     tag;
    mhj_pkg::stream_kind_e kind;
    mhj_pkg::join_type_e   join_type;
    bank_t                 bank;
    bucket_t               bucket;
    filter_index_t         filter_index;
    mhj_pkg::row_t         row;
    mhj_pkg::key_t         key;
  } lookup_t;

  // ===========================================================================
  // Chain walks handed to the chain engine
  // ===========================================================================

  // matched is set when the probe already matched a row of its bucket.
  typedef struct packed {
    mhj_pkg::job_tag_t     tag;
    mhj_pkg::stream_kind_e kind;
    mhj_pkg::join_type_e   join_type;
    mhj_pkg::row_t         row;
    mhj_pkg::key_t         key;
    mhj_pkg::node_ptr_t    head;
    logic                  matched;
  } chain_walk_t;

  // A walk without its key, as the walk store keeps it beside the key
  typedef struct packed {
    mhj_pkg::job_tag_t     tag;
    mhj_pkg::stream_kind_e kind;
    mhj_pkg::join_type_e   join_type;
    mhj_pkg::row_t         row;
    mhj_pkg::node_ptr_t    head;
    logic                  matched;
  } walk_info_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the key is stored apart
  function automatic walk_info_t walk_info(chain_walk_t walk);
    walk_info_t info;
    info.tag       = walk.tag;
    info.kind      = walk.kind;
    info.join_type = walk.join_type;
    info.row       = walk.row;
    info.head      = walk.head;
    info.matched   = walk.matched;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic chain_walk_t walk_join(walk_info_t info, mhj_pkg::key_t key);
    chain_walk_t walk;
    walk.tag       = info.tag;
    walk.kind      = info.kind;
    walk.join_type = info.join_type;
    walk.row       = info.row;
    walk.key       = key;
    walk.head      = info.head;
    walk.matched   = info.matched;
    return walk;
  endfunction

  // A spilled bucket: its four rows, the old chain head and the node's place
  // in the log. Match bits ride along so the layout is the full node.
  typedef struct packed {
    mhj_pkg::job_tag_t                         tag;
    mhj_pkg::key_t [mhj_pkg::BUCKET_SLOTS-1:0] key;
    mhj_pkg::row_t [mhj_pkg::BUCKET_SLOTS-1:0] row;
    logic [mhj_pkg::BUCKET_SLOTS-1:0]          match;
    mhj_pkg::node_link_t                       next;
  } spill_t;

  // node counts and log indexes of a slot's chain log
  typedef logic [31:0] node_count_t;

  // chain log buffer rows a lane, split among the slots, and a buffered node
  localparam int LOG_BUF_ROWS = 256;

  typedef struct packed {
    mhj_pkg::node_ptr_t                        ptr;
    node_count_t                               index;
    mhj_pkg::key_t [mhj_pkg::BUCKET_SLOTS-1:0] key;
    mhj_pkg::row_t [mhj_pkg::BUCKET_SLOTS-1:0] row;
    logic [mhj_pkg::BUCKET_SLOTS-1:0]          match;
    mhj_pkg::node_link_t                       next;
  } log_entry_t;

  // ===========================================================================
  // Results leaving a bank or the emit path
  // ===========================================================================

  typedef struct packed {
    mhj_pkg::job_tag_t     tag;
    mhj_pkg::stream_kind_e kind;
    mhj_pkg::res_lane_t    lane;
  } result_t;

  typedef struct packed {
    logic    valid;
    result_t result;
  } bank_out_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [mhj_pkg::OUT_UNIT_W-1:0] pair(mhj_pkg::row_t build_row,
                                                          mhj_pkg::row_t probe_row);
    return {build_row, probe_row};
  endfunction

  function automatic logic writes_match(mhj_pkg::join_type_e join_type);
    return join_type inside {mhj_pkg::JT_RIGHT, mhj_pkg::JT_FULL};
  endfunction

  function automatic logic emits_unmatched_probe(mhj_pkg::join_type_e join_type);
    return join_type inside {mhj_pkg::JT_LEFT, mhj_pkg::JT_FULL, mhj_pkg::JT_ANTI};
  endfunction

endpackage
