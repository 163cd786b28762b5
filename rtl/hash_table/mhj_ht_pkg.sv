// =============================================================================
// mhj_ht_pkg.sv : hash table slot, lookup and result types
// =============================================================================

package mhj_ht_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int WINDOW_ENTRIES = 8;
  localparam int QUEUE_DEPTH = 8;
  localparam int GEN_W = 8;
  localparam int FILTER_W = 16;
  localparam int CHAIN_W = 32;
  localparam int SLOT_W = 256;
  localparam int BUCKETS = 256;
  localparam int PORT_W = 2;
  localparam int CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SPARE_W        = SLOT_W - mhj_pkg::KEY_W - mhj_pkg::ROW_W - 1 - GEN_W -
                                  FILTER_W - CHAIN_W;

  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [mhj_pkg::BANK_W-1:0] bank_t;
  typedef logic [mhj_pkg::BUCKET_W-1:0] bucket_t;
  typedef logic [PORT_W-1:0] port_t;

  // Generation 0 marks a swept slot, so live generations run 1 to GEN_MAX.
  localparam gen_t GEN_FIRST = gen_t'(1);
  localparam gen_t GEN_MAX = '1;

  // ===========================================================================
  // Slot layout in one 256-bit macro word
  // ===========================================================================

  // Chain head and chain filter are only meaningful in slot 0 of a bucket.
  typedef struct packed {
    logic [SPARE_W-1:0]  spare;
    logic [CHAIN_W-1:0]  chain_head;
    logic [FILTER_W-1:0] chain_filter;
    gen_t                gen;
    logic                match;
    mhj_pkg::row_t       row;
    mhj_pkg::key_t       key;
  } slot_t;

  typedef struct packed {
    logic [CHAIN_W-1:0]  chain_head;
    logic [FILTER_W-1:0] chain_filter;
  } bucket_hdr_t;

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
    mhj_pkg::row_t         row;
    mhj_pkg::key_t         key;
  } lookup_t;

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
    logic    full;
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
