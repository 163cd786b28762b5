// =============================================================================
// mhj_pkg.sv : shared types, layouts and build parameters
// =============================================================================

package mhj_pkg;

  // ===========================================================================
  // Build selection
  // ===========================================================================

  typedef enum logic {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } build_e;

  function automatic int num_ctx(build_e build);
    return (build == BUILD_SMALL) ? 4 : 16;
  endfunction

  function automatic int num_slots(build_e build);
    return (build == BUILD_SMALL) ? 2 : 4;
  endfunction

  function automatic int num_lanes(build_e build);
    return (build == BUILD_SMALL) ? 1 : 4;
  endfunction

  function automatic int axi_data_w(build_e build);
    return (build == BUILD_SMALL) ? 256 : 512;
  endfunction

  function automatic int num_rd_ids(build_e build);
    return (build == BUILD_SMALL) ? 32 : 64;
  endfunction

  function automatic int num_wr_ids(build_e build);
    return (build == BUILD_SMALL) ? 16 : 32;
  endfunction

  function automatic int num_banks(build_e build);
    return (build == BUILD_SMALL) ? 4 : 16;
  endfunction

  function automatic int num_partitions(build_e build);
    return (build == BUILD_SMALL) ? 64 : 256;
  endfunction

  function automatic int merge_ways(build_e build);
    return (build == BUILD_SMALL) ? 16 : 64;
  endfunction

  function automatic int scratch_pages(build_e build);
    return (build == BUILD_SMALL) ? 4096 : 16384;
  endfunction

  // ===========================================================================
  // Fixed field widths, sized for the large build
  // ===========================================================================

  localparam int MAX_BANKS      = 16;
  localparam int CTX_W          = 4;
  localparam int SLOT_W         = 2;
  localparam int EPOCH_W        = 8;
  localparam int ROW_W          = 32;
  localparam int ADDR_W         = 64;
  localparam int PAGE_W         = 52;
  localparam int AXI_ID_W       = 6;
  localparam int AXIL_ADDR_W    = 16;
  localparam int BANK_W         = 4;
  localparam int BUCKET_W       = 8;
  localparam int BUCKET_SLOTS   = 4;
  localparam int HASH_W         = 32;
  localparam int KEY_COLS       = 4;
  localparam int JOIN_KEY_BYTES = 16;
  localparam int SORT_KEY_BYTES = 12;
  localparam int KEY_W          = 8 * JOIN_KEY_BYTES;
  localparam int COL_W          = 64;
  localparam int RING_IDX_W     = 16;
  localparam int WEIGHT_W       = 4;
  localparam int QUOTA_W        = 16;
  localparam int MEM_USER_W     = 16;
  localparam int MEM_LEN_W      = 8;
  localparam int OUT_UNITS      = 4;
  localparam int OUT_UNIT_W     = 64;
  localparam int ROWS_PER_BANK  = 512;
  localparam int PAGE_BYTES     = 4096;
  localparam int MAX_RD_BYTES   = 256;
  localparam int MAX_WR_BYTES   = 1024;

  // hash bit fields
  localparam int HASH_BUCKET_LSB = 0;
  localparam int HASH_BANK_LSB   = 8;

  localparam logic [31:0] HASH_MIX_MUL = 32'h9E37_79B1;
  localparam logic [31:0] CRC32C_POLY  = 32'h82F6_3B78;

  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [HASH_W-1:0] hash_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  // ===========================================================================
  // Status codes
  // ===========================================================================

  typedef enum logic [3:0] {
    ST_OK           = 4'd0,
    ST_PLAN_INVALID = 4'd1,
    ST_WINDOW       = 4'd2,
    ST_MEM_ERROR    = 4'd3,
    ST_NULL_KEY     = 4'd4,
    ST_QUOTA        = 4'd5,
    ST_OUT_OVERFLOW = 4'd6,
    ST_ABORTED      = 4'd7,
    ST_BUCKET_FULL  = 4'd8,
    ST_SCRATCH_SIZE = 4'd9,
    ST_UNSUPPORTED  = 4'd10
  } status_e;

  // ===========================================================================
  // Job tag, beat header and stream kinds
  // ===========================================================================

  typedef struct packed {
    slot_t  slot;
    epoch_t epoch;
  } job_tag_t;

  typedef enum logic [2:0] {
    KIND_BUILD      = 3'd0,
    KIND_PROBE      = 3'd1,
    KIND_SORT       = 3'd2,
    KIND_PART_BUILD = 3'd3,
    KIND_PART_PROBE = 3'd4,
    KIND_SCAN       = 3'd5,
    KIND_RUN        = 3'd6,
    KIND_MERGE      = 3'd7
  } stream_kind_e;

  typedef struct packed {
    job_tag_t     tag;
    stream_kind_e kind;
    logic         last;
  } beat_hdr_t;

  // ===========================================================================
  // Destinations of the key normalizer and their credits
  // ===========================================================================

  typedef enum logic [1:0] {
    DEST_TABLE = 2'd0,
    DEST_PART  = 2'd1,
    DEST_SORT  = 2'd2
  } beat_dest_e;

  localparam int NUM_DESTS = 3;

  // pick to pick: 14 cycles, so one beat a cycle needs 14 credits
  localparam int DEST_CREDITS = 14;

  // Table credits are kept by slot. The shared part is twice the cap less the
  // floor, so a slot held at its cap leaves another slot a whole loop.
  localparam int TABLE_FLOOR = 2;
  localparam int TABLE_SHARED = 2 * (DEST_CREDITS - TABLE_FLOOR);

  function automatic int dest_floor(beat_dest_e dest);
    return (dest == DEST_TABLE) ? TABLE_FLOOR : 0;
  endfunction

  function automatic int dest_shared(beat_dest_e dest);
    return (dest == DEST_TABLE) ? TABLE_SHARED : DEST_CREDITS;
  endfunction

  function automatic int dest_credits(build_e build, beat_dest_e dest);
    return num_slots(build) * dest_floor(dest) + dest_shared(dest);
  endfunction

  function automatic beat_dest_e beat_dest(stream_kind_e kind);
    if (kind == KIND_SORT) return DEST_SORT;
    if (kind == KIND_PART_BUILD || kind == KIND_PART_PROBE) return DEST_PART;
    return DEST_TABLE;
  endfunction

  // ===========================================================================
  // Isolation holds
  // ===========================================================================

  // One vector a slot and stage. A bit is raised while work of another slot
  // waits on the stage because of that cause of the slot's event.
  typedef struct packed {
    logic cmd;
    logic kill;
    logic sweep;
    logic pages;
    logic list;
    logic flush;
    logic load;
    logic cpl;
  } hold_t;

  localparam int HOLD_BITS = $bits(hold_t);

  // ===========================================================================
  // Plan
  // ===========================================================================

  typedef enum logic {
    OP_JOIN = 1'b0,
    OP_SORT = 1'b1
  } op_e;

  typedef enum logic [2:0] {
    JT_INNER = 3'd0,
    JT_LEFT  = 3'd1,
    JT_RIGHT = 3'd2,
    JT_FULL  = 3'd3,
    JT_SEMI  = 3'd4,
    JT_ANTI  = 3'd5
  } join_type_e;

  typedef enum logic [1:0] {
    KT_UINT  = 2'd0,
    KT_SINT  = 2'd1,
    KT_FLOAT = 2'd2
  } key_type_e;

  typedef struct packed {
    key_type_e  ktype;
    logic [1:0] width_log2;
    logic       nullable;
    logic       descending;
  } key_col_t;

  typedef struct packed {
    op_e                      op;
    join_type_e               join_type;
    logic [2:0]               num_keys;
    logic [3:0]               fanout_log2;
    key_col_t [KEY_COLS-1:0]  col;
  } plan_t;

  // raw plan descriptor fields, kept for validation at commit
  typedef struct packed {
    logic [7:0]                 op;
    logic [7:0]                 join_type;
    logic [7:0]                 num_keys;
    logic [15:0]                fanout;
    logic [KEY_COLS-1:0][7:0]   col_type;
    logic [KEY_COLS-1:0][7:0]   col_width;
    logic [KEY_COLS-1:0][7:0]   col_flags;
  } plan_raw_t;

  // ===========================================================================
  // Job descriptor, chunk table and completion
  // ===========================================================================

  typedef struct packed {
    addr_t       plan_addr;
    addr_t       build_table;
    addr_t       probe_table;
    addr_t       out_addr;
    addr_t       out_size;
    row_t        build_rows;
    row_t        probe_rows;
    row_t        build_base;
    row_t        probe_base;
    logic [31:0] cookie;
  } job_desc_t;

  typedef struct packed {
    addr_t data_addr;
    addr_t valid_addr;
  } chunk_col_t;

  typedef chunk_col_t [KEY_COLS-1:0] chunk_table_t;

  typedef struct packed {
    ctx_t         ctx;
    logic [31:0]  cookie;
    status_e      status;
    logic [63:0]  rows;
    ring_idx_t    index;
  } cpl_t;

  // per-slot view of the active job, broadcast by the scheduler
  typedef struct packed {
    logic   active;
    epoch_t epoch;
    logic   shadow;
    epoch_t shadow_epoch;
    logic   kill;
    epoch_t kill_epoch;
  } slot_state_t;

  typedef struct packed {
    ctx_t  ctx;
    plan_t plan;
    addr_t out_addr;
    addr_t out_size;
  } slot_job_t;

  // ===========================================================================
  // Windows and errors
  // ===========================================================================

  typedef struct packed {
    page_t base;
    page_t size;
  } window_t;

  typedef struct packed {
    logic     valid;
    job_tag_t tag;
    status_e  status;
  } err_evt_t;

  // ===========================================================================
  // Column reader command and tuple lanes
  // ===========================================================================

  typedef struct packed {
    job_tag_t                   tag;
    stream_kind_e               kind;
    row_t                       rows;
    row_t                       row_base;
    logic [2:0]                 num_cols;
    logic [KEY_COLS-1:0][1:0]   width_log2;
    chunk_table_t               cols;
  } col_cmd_t;

  typedef struct packed {
    logic                           valid;
    row_t                           row;
    logic [KEY_COLS-1:0]            is_null;
    logic [KEY_COLS-1:0][COL_W-1:0] col;
  } tuple_lane_t;

  // ===========================================================================
  // Normalized lanes and result lanes
  // ===========================================================================

  typedef struct packed {
    logic  valid;
    logic  never_match;
    row_t  row;
    key_t  key;
    hash_t hash;
  } norm_lane_t;

  typedef struct packed {
    logic [OUT_UNITS-1:0]                 mask;
    logic [OUT_UNITS-1:0][OUT_UNIT_W-1:0] unit;
  } res_lane_t;

  localparam row_t ROW_NONE = '1;

  // ===========================================================================
  // Memory port client requests
  // ===========================================================================

  typedef struct packed {
    addr_t                  addr;
    logic [MEM_LEN_W-1:0]   len;
    job_tag_t               tag;
    ctx_t                   ctx;
    logic                   host;
    logic                   scratch;
    logic [MEM_USER_W-1:0]  user;
    logic                   above_floor;
  } mem_req_t;

  // read clients; chain and merge reads are delivered in arrival order
  localparam int RD_HOST  = 0;
  localparam int RD_SCHED = 1;
  localparam int RD_COL   = 2;
  localparam int RD_CHAIN = 3;
  localparam int RD_MERGE = 4;
  localparam int RD_PART  = 5;
  localparam int NUM_RD_CLIENTS = 6;

  // write clients
  localparam int WR_HOST   = 0;
  localparam int WR_RESULT = 1;
  localparam int WR_CHAIN  = 2;
  localparam int WR_MATCH  = 3;
  localparam int WR_RUN    = 4;
  localparam int WR_PART   = 5;
  localparam int NUM_WR_CLIENTS = 6;

  // beat index of a read response within its request, up to 1 KiB
  localparam int RD_BEAT_W = 5;

  // ===========================================================================
  // Scratch pages
  // ===========================================================================

  localparam int PAGE_IDX_W     = 14;
  localparam int PAGE_CNT_W     = PAGE_IDX_W + 1;
  localparam int PAGE_LISTS     = 3;
  localparam int LIST_W         = 2;
  localparam int BOUND_W        = 32;
  localparam int NODE_BYTES     = 128;
  localparam int NODES_PER_PAGE = PAGE_BYTES / NODE_BYTES;
  localparam int NODE_PTR_W     = PAGE_IDX_W + $clog2(NODES_PER_PAGE);
  localparam int NODE_W         = 8 * NODE_BYTES;
  localparam int NODE_ROWS      = 4;

  // page lists of a job
  localparam int LIST_CHAIN    = 0;
  localparam int LIST_RUN_EVEN = 0;
  localparam int LIST_RUN_ODD  = 1;
  localparam int LIST_RUN_LIST = 2;
  localparam int LIST_PART_REC = 1;
  localparam int LIST_PART_IDX = 2;

  typedef logic [PAGE_IDX_W-1:0] page_idx_t;
  typedef logic [PAGE_CNT_W-1:0] page_cnt_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic [NODE_PTR_W-1:0] node_ptr_t;
  typedef logic [NODE_W-1:0] node_t;

  // scratch byte address of a page and of a chain node
  function automatic addr_t page_addr(page_t scratch_base, page_idx_t page);
    return {scratch_base + page_t'(page), 12'd0};
  endfunction

  function automatic addr_t node_addr(page_t scratch_base, node_ptr_t node);
    return page_addr(scratch_base, node[NODE_PTR_W-1-:PAGE_IDX_W]) +
        addr_t'({node[NODE_PTR_W-PAGE_IDX_W-1:0], 7'd0});
  endfunction

  // ===========================================================================
  // Chain node, 128 bytes in scratch (byte b at node[8*b +: 8])
  // ===========================================================================

  localparam int NODE_ENTRY_BYTES = 20;
  localparam int NODE_NEXT_OFF    = 80;
  localparam int NODE_INDEX_OFF   = 84;
  localparam int NODE_MATCH_OFF   = 96;
  localparam int NODE_NEXT_VALID  = 31;

  typedef struct packed {
    logic      valid;
    node_ptr_t ptr;
  } node_link_t;

  typedef struct packed {
    key_t [NODE_ROWS-1:0]  key;
    row_t [NODE_ROWS-1:0]  row;
    logic [NODE_ROWS-1:0]  match;
    node_link_t            next;
    logic [31:0]           index;
  } node_fields_t;

  // Entry i holds its key bytes in order (key byte 0 first) and its row id
  // little-endian. The match bytes are written one at a time by strobed writes.
  function automatic node_t node_pack(node_fields_t fields);
    node_t node;
    node = '0;
    for (int entry = 0; entry < NODE_ROWS; entry++) begin
      for (int key_byte = 0; key_byte < JOIN_KEY_BYTES; key_byte++) begin
        node[8*(NODE_ENTRY_BYTES*entry+key_byte)+:8] = fields.key[entry][KEY_W-1-8*key_byte-:8];
      end
      node[8*(NODE_ENTRY_BYTES*entry+JOIN_KEY_BYTES)+:ROW_W] = fields.row[entry];
      node[8*(NODE_MATCH_OFF+entry)+:8] = {7'd0, fields.match[entry]};
    end
    node[8*NODE_NEXT_OFF+:32] = {fields.next.valid, {(31 - NODE_PTR_W) {1'b0}}, fields.next.ptr};
    node[8*NODE_INDEX_OFF+:32] = fields.index;
    return node;
  endfunction

  function automatic node_fields_t node_unpack(node_t node);
    node_fields_t fields;
    for (int entry = 0; entry < NODE_ROWS; entry++) begin
      for (int key_byte = 0; key_byte < JOIN_KEY_BYTES; key_byte++) begin
        fields.key[entry][KEY_W-1-8*key_byte-:8] = node[8*(NODE_ENTRY_BYTES*entry+key_byte)+:8];
      end
      fields.row[entry]   = node[8*(NODE_ENTRY_BYTES*entry+JOIN_KEY_BYTES)+:ROW_W];
      fields.match[entry] = node[8*(NODE_MATCH_OFF+entry)];
    end
    fields.next.valid = node[8*NODE_NEXT_OFF+NODE_NEXT_VALID];
    fields.next.ptr   = node[8*NODE_NEXT_OFF+:NODE_PTR_W];
    fields.index      = node[8*NODE_INDEX_OFF+:32];
    return fields;
  endfunction

  // ===========================================================================
  // Sort records and run lists
  // ===========================================================================

  // A record compares as one unsigned number, sort key above row id, and is
  // stored as that number little-endian.
  localparam int SORT_KEY_W = 8 * SORT_KEY_BYTES;
  localparam int REC_W      = SORT_KEY_W + ROW_W;
  localparam int REC_BYTES  = REC_W / 8;
  localparam int RUN_RECS   = 16;

  typedef logic [REC_W-1:0] sort_rec_t;

  // The sentinel bit pads run ends inside the merge tree and sorts above
  // every record.
  typedef struct packed {
    logic      sentinel;
    sort_rec_t rec;
  } merge_rec_t;

  localparam merge_rec_t MERGE_SENTINEL = '1;

  /* verilator lint_off UNUSEDSIGNAL */  // the key's last four bytes are sort padding
  function automatic sort_rec_t sort_rec(key_t key, row_t row);
    return {key[KEY_W-1-:SORT_KEY_W], row};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // record beat header between run generator, merge tree and run writer
  // Records fill lanes from lane 0, so only the last beat of a run can have
  // a partial mask.
  localparam int MAX_LANES = 4;

  typedef struct packed {
    job_tag_t             tag;
    logic [MAX_LANES-1:0] mask;
    logic                 run_last;
    logic                 last;
  } rec_hdr_t;

  // run list entry, 16 bytes: start page, byte offset in that page, records
  localparam int RUN_ENTRY_BYTES = 16;

  typedef struct packed {
    logic [31:0] count;
    logic [31:0] offset;
    logic [31:0] page;
  } run_entry_t;

  function automatic logic [8*RUN_ENTRY_BYTES-1:0] run_entry_pack(run_entry_t entry);
    return {32'd0, entry.count, entry.offset, entry.page};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the last four bytes are reserved
  function automatic run_entry_t run_entry_unpack(logic [8*RUN_ENTRY_BYTES-1:0] raw);
    run_entry_t entry;
    entry.page   = raw[31:0];
    entry.offset = raw[63:32];
    entry.count  = raw[95:64];
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Partition records and page indexes in scratch
  // ===========================================================================

  // A record holds its key bytes in order (key byte 0 first), then the row id
  // and hash little-endian and a flag byte whose bit 0 marks never-match.
  localparam int PART_REC_BYTES  = 32;
  localparam int PART_BUF_BYTES  = 256;
  localparam int PART_REC_OFF    = 16;
  localparam int PART_HASH_OFF   = 20;
  localparam int PART_FLAG_OFF   = 24;
  localparam int PART_PAGE_RECS  = PAGE_BYTES / PART_REC_BYTES;
  // An index page holds 1,023 record page numbers and, in its last entry, the
  // next index page of the partition with bit 31 set.
  localparam int PART_IDX_BYTES  = 4;
  localparam int PART_IDX_PAGES  = PAGE_BYTES / PART_IDX_BYTES - 1;
  localparam int PART_IDX_VALID  = 31;

  typedef logic [8*PART_REC_BYTES-1:0] part_rec_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the valid bit is not stored
  function automatic part_rec_t part_rec_pack(norm_lane_t lane);
    part_rec_t rec;
    rec = '0;
    for (int key_byte = 0; key_byte < JOIN_KEY_BYTES; key_byte++) begin
      rec[8*key_byte+:8] = lane.key[KEY_W-1-8*key_byte-:8];
    end
    rec[8*PART_REC_OFF+:ROW_W]   = lane.row;
    rec[8*PART_HASH_OFF+:HASH_W] = lane.hash;
    rec[8*PART_FLAG_OFF]         = lane.never_match;
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // reserved flag bits and bytes
  function automatic norm_lane_t part_rec_unpack(part_rec_t rec);
    norm_lane_t lane;
    lane.valid = 1'b1;
    for (int key_byte = 0; key_byte < JOIN_KEY_BYTES; key_byte++) begin
      lane.key[KEY_W-1-8*key_byte-:8] = rec[8*key_byte+:8];
    end
    lane.row         = rec[8*PART_REC_OFF+:ROW_W];
    lane.hash        = rec[8*PART_HASH_OFF+:HASH_W];
    lane.never_match = rec[8*PART_FLAG_OFF];
    return lane;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // partition of a row: the top fan-out bits of its hash
  function automatic logic [7:0] part_of(hash_t hash, logic [3:0] fanout_log2);
    logic [5:0] shift;
    shift = 6'd32 - {2'b00, fanout_log2};
    return (fanout_log2 == '0) ? 8'd0 : 8'(hash >> shift);
  endfunction

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [31:0] REG_ID_VALUE = 32'h4D48_4A01;

  localparam logic [AXIL_ADDR_W-1:0] REG_ID            = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG        = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRATCH_LO    = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRATCH_HI    = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRATCH_PAGES = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_SUMMARY   = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_STATUS   = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_POOL_FREE     = 16'h001C;

  localparam logic [AXIL_ADDR_W-1:0] CTX_BASE   = 16'h1000;

  localparam logic [7:0] CREG_CTRL        = 8'h00;
  localparam logic [7:0] CREG_STATUS      = 8'h04;
  localparam logic [7:0] CREG_SQ_BASE_LO  = 8'h08;
  localparam logic [7:0] CREG_SQ_BASE_HI  = 8'h0C;
  localparam logic [7:0] CREG_CQ_BASE_LO  = 8'h10;
  localparam logic [7:0] CREG_CQ_BASE_HI  = 8'h14;
  localparam logic [7:0] CREG_RING_LOG2   = 8'h18;
  localparam logic [7:0] CREG_SQ_TAIL     = 8'h1C;
  localparam logic [7:0] CREG_SQ_HEAD     = 8'h20;
  localparam logic [7:0] CREG_CQ_TAIL     = 8'h24;
  localparam logic [7:0] CREG_CQ_HEAD     = 8'h28;
  localparam logic [7:0] CREG_WEIGHT      = 8'h2C;
  localparam logic [7:0] CREG_QUOTA       = 8'h30;
  localparam logic [7:0] CREG_IRQ_STATUS  = 8'h34;
  localparam logic [7:0] CREG_IRQ_ENABLE  = 8'h38;
  localparam logic [7:0] CREG_PAGES       = 8'h3C;
  localparam logic [7:0] CREG_WIN_BASE_LO = 8'h40;
  localparam logic [7:0] CREG_WIN_BASE_HI = 8'h44;
  localparam logic [7:0] CREG_WIN_SIZE_LO = 8'h48;
  localparam logic [7:0] CREG_WIN_SIZE_HI = 8'h4C;

  // CTRL, STATUS and IRQ bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_ABORT  = 1;
  localparam int STAT_BUSY     = 0;
  localparam int STAT_FAULT    = 1;
  localparam int STAT_CPL_WAIT = 2;
  localparam int IRQ_DONE  = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_FAULT = 2;

  // ===========================================================================
  // Layout decoders (little-endian byte i at raw[8*i +: 8])
  // ===========================================================================

  function automatic logic [63:0] raw_u64(logic [511:0] raw, int byte_offset);
    return raw[8*byte_offset+:64];
  endfunction

  function automatic logic [31:0] raw_u32(logic [511:0] raw, int byte_offset);
    return raw[8*byte_offset+:32];
  endfunction

  function automatic job_desc_t decode_desc(logic [511:0] raw);
    job_desc_t desc;
    desc.plan_addr   = raw_u64(raw, 'h00);
    desc.build_table = raw_u64(raw, 'h08);
    desc.probe_table = raw_u64(raw, 'h10);
    desc.out_addr    = raw_u64(raw, 'h18);
    desc.out_size    = raw_u64(raw, 'h20);
    desc.build_rows  = raw_u32(raw, 'h28);
    desc.probe_rows  = raw_u32(raw, 'h2C);
    desc.build_base  = raw_u32(raw, 'h30);
    desc.probe_base  = raw_u32(raw, 'h34);
    desc.cookie      = raw_u32(raw, 'h38);
    return desc;
  endfunction

  function automatic chunk_table_t decode_chunks(logic [511:0] raw);
    chunk_table_t chunks;
    for (int col = 0; col < KEY_COLS; col++) begin
      chunks[col].data_addr  = raw_u64(raw, 16 * col);
      chunks[col].valid_addr = raw_u64(raw, 16 * col + 8);
    end
    return chunks;
  endfunction

  function automatic plan_raw_t decode_plan_raw(logic [511:0] raw);
    plan_raw_t plan;
    plan.op        = raw[7:0];
    plan.join_type = raw[15:8];
    plan.num_keys  = raw[23:16];
    plan.fanout    = raw[47:32];
    for (int col = 0; col < KEY_COLS; col++) begin
      plan.col_type[col]  = raw[8*(8+4*col)+:8];
      plan.col_width[col] = raw[8*(9+4*col)+:8];
      plan.col_flags[col] = raw[8*(10+4*col)+:8];
    end
    return plan;
  endfunction

  function automatic logic [1:0] width_to_log2(logic [7:0] width);
    case (width)
      8'd2:    return 2'd1;
      8'd4:    return 2'd2;
      8'd8:    return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [3:0] fanout_to_log2(logic [15:0] fanout);
    logic [3:0] log2;
    log2 = '0;
    for (int bit_index = 1; bit_index < 9; bit_index++) begin
      if (fanout[bit_index]) log2 = 4'(unsigned'(bit_index));
    end
    return log2;
  endfunction

  // Any failed rule makes the plan invalid at commit.
  function automatic logic plan_valid(plan_raw_t raw, int partitions);
    logic       ok;
    logic [4:0] join_bytes;
    logic [4:0] sort_bytes;
    ok         = 1'b1;
    join_bytes = '0;
    sort_bytes = '0;
    if (raw.op > 8'd1) ok = 1'b0;
    if (raw.op == 8'd0 && raw.join_type > 8'd5) ok = 1'b0;
    if (raw.num_keys == 8'd0 || int'(raw.num_keys) > KEY_COLS) ok = 1'b0;
    if (raw.op == 8'd0 && raw.fanout > 16'd1) begin
      if ((raw.fanout & (raw.fanout - 16'd1)) != 16'd0) ok = 1'b0;
      if (int'(raw.fanout) > partitions) ok = 1'b0;
    end
    for (int col = 0; col < KEY_COLS; col++) begin
      if (col < int'(raw.num_keys)) begin
        if (raw.col_type[col] > 8'd2) ok = 1'b0;
        if (!(raw.col_width[col] inside {8'd1, 8'd2, 8'd4, 8'd8})) ok = 1'b0;
        if (raw.col_type[col] == 8'd2 && !(raw.col_width[col] inside {8'd4, 8'd8})) ok = 1'b0;
        if (raw.col_flags[col][7:2] != 6'd0) ok = 1'b0;
        join_bytes = join_bytes + 5'(raw.col_width[col][3:0]);
        sort_bytes = sort_bytes + 5'(raw.col_width[col][3:0]) + 5'(raw.col_flags[col][0]);
      end
    end
    if (raw.op == 8'd0 && int'(join_bytes) > JOIN_KEY_BYTES) ok = 1'b0;
    if (raw.op == 8'd1 && int'(sort_bytes) > SORT_KEY_BYTES) ok = 1'b0;
    return ok;
  endfunction

  function automatic plan_t plan_decode(plan_raw_t raw);
    plan_t plan;
    plan.op          = raw.op[0] ? OP_SORT : OP_JOIN;
    plan.join_type   = join_type_e'(raw.join_type[2:0]);
    plan.num_keys    = raw.num_keys[2:0];
    plan.fanout_log2 = fanout_to_log2(raw.fanout);
    for (int col = 0; col < KEY_COLS; col++) begin
      plan.col[col].ktype      = key_type_e'(raw.col_type[col][1:0]);
      plan.col[col].width_log2 = width_to_log2(raw.col_width[col]);
      plan.col[col].nullable   = raw.col_flags[col][0];
      plan.col[col].descending = raw.col_flags[col][1];
    end
    return plan;
  endfunction

  // ===========================================================================
  // Bank group sizing: smallest power of two with 512 rows a bank
  // ===========================================================================

  function automatic logic [2:0] bank_group_log2(row_t rows, int banks);
    logic [2:0] log2;
    log2 = 3'd0;
    for (int step = 1; step <= 4; step++) begin
      if ((1 << step) <= banks && rows > row_t'(ROWS_PER_BANK << (step - 1))) log2 = 3'(unsigned'(step));
    end
    return log2;
  endfunction

  // ===========================================================================
  // Hash: CRC-32C of the 16 key bytes, multiply mix, xor fold
  // ===========================================================================

  function automatic logic [31:0] crc32c_key(key_t key);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int byte_index = 0; byte_index < JOIN_KEY_BYTES; byte_index++) begin
      crc = crc ^ {24'd0, key[KEY_W-1-8*byte_index-:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC32C_POLY) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic hash_t hash_finish(logic [31:0] product);
    return product ^ (product >> 16);
  endfunction

  // reference form, for assertions and tests; RTL splits it over four stages
  function automatic hash_t key_hash(key_t key);
    logic [31:0] product;
    product = crc32c_key(key) * HASH_MIX_MUL;
    return hash_finish(product);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // shadow fields are the memory port's
  function automatic logic beat_live(slot_state_t state, epoch_t epoch);
    return state.active && state.epoch == epoch && !(state.kill && state.kill_epoch == epoch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A class carries the slot count, so the state array keeps its port shape in
  // every tool. A tag that names a slot the build lacks is never live.
  /* verilator lint_off DECLFILENAME */  // the class belongs to its package
  virtual class slot_set #(
      int SLOTS = 4
  );
    /* verilator lint_on DECLFILENAME */
    static function automatic logic tag_live(slot_state_t state[SLOTS], logic [SLOTS-1:0] clear,
                                             job_tag_t tag);
      logic alive;
      alive = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (tag.slot == slot_t'(slot)) alive = beat_live(state[slot], tag.epoch) && !clear[slot];
      end
      return alive;
    endfunction
  endclass

endpackage
