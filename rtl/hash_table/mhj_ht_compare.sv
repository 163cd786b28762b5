// =============================================================================
// mhj_ht_compare.sv : four-slot compare, slot writes and result forming
// =============================================================================

module mhj_ht_compare
  import mhj_ht_pkg::*;
#(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int              WAYS  = mhj_pkg::BUCKET_SLOTS
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  lookup_t                        i_req,
    input  port_t                          i_port,
    input  slot_t                          i_slot        [WAYS],
    input  gen_t                           i_gen,
    output logic               [ WAYS-1:0] o_write_en,
    output bucket_t                        o_write_addr,
    output slot_t                          o_write_data  [WAYS],
    output logic                           o_insert_valid,
    output logic                           o_spill_valid,
    output spill_t                         o_spill,
    input  mhj_pkg::node_ptr_t             i_spill_node,
    output bank_out_t                      o_out,
    output port_t                          o_out_port,
    output logic                           o_walk_valid,
    output chain_walk_t                    o_walk,
    output logic               [SLOTS-1:0] o_slot_busy
);

  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [mhj_pkg::OUT_UNIT_W-1:0] unit_t;

  // ===========================================================================
  // Compare (read data cycle)
  // ===========================================================================

  way_mask_t occupied;
  way_mask_t equal;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      occupied[way] = (i_slot[way].gen == i_gen);
      equal[way]    = occupied[way] && (i_slot[way].key == i_req.key);
    end
  end

  // ===========================================================================
  // Decision stage registers
  // ===========================================================================

  logic      s2_valid_r;
  logic      s2_insert_r;
  logic      s2_spill_r;
  lookup_t   s2_req_r;
  port_t     s2_port_r;
  gen_t      s2_gen_r;
  way_mask_t s2_occupied_r;
  way_mask_t s2_equal_r;
  slot_t     s2_slot_r     [WAYS];

  // Inserts and spills get flops of their own, because the chain log counts
  // them across every bank in the decision cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r  <= 1'b0;
      s2_insert_r <= 1'b0;
      s2_spill_r  <= 1'b0;
    end else begin
      s2_valid_r  <= i_valid;
      s2_insert_r <= i_valid && i_req.op == OP_INSERT;
      s2_spill_r  <= i_valid && i_req.op == OP_INSERT && &occupied;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_req_r      <= i_req;
    s2_port_r     <= i_port;
    s2_gen_r      <= i_gen;
    s2_occupied_r <= occupied;
    s2_equal_r    <= equal;
    for (int way = 0; way < WAYS; way++) s2_slot_r[way] <= i_slot[way];
  end

  way_mask_t     s2_match;
  mhj_pkg::row_t s2_row   [WAYS];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      s2_match[way] = s2_slot_r[way].match;
      s2_row[way]   = s2_slot_r[way].row;
    end
  end

  // ===========================================================================
  // Chain header and filter
  // ===========================================================================

  // The header counts only while way 0 holds a row of the live generation. The
  // first insert into an empty bucket rewrites all four ways, which clears the
  // header and filter a bank clear left behind.
  header_t                                       header;
  logic    [FILTER_PARTS-1:0][FILTER_PART_W-1:0] filter_parts;
  filter_t                                       filter;
  logic                                          chain_live;
  logic                                          chain_hit;

  always_comb begin
    header = header_of(s2_slot_r[0]);
    for (int part = 0; part < FILTER_PARTS; part++) begin
      filter_parts[part] = filter_part(s2_slot_r[part+1]);
    end
    chain_live = s2_occupied_r[0] && header.head.valid;
    filter     = chain_live ? filter_join(filter_parts) : '0;
    chain_hit  = filter[s2_req_r.filter_index];
  end

  // ===========================================================================
  // Slot writes
  // ===========================================================================

  logic      is_insert;
  logic      is_probe;
  logic      is_scan;
  logic      bucket_full;
  way_mask_t insert_way;

  assign is_insert   = (s2_req_r.op == OP_INSERT);
  assign is_probe    = (s2_req_r.op == OP_PROBE);
  assign is_scan     = (s2_req_r.op == OP_SCAN);
  assign bucket_full = &s2_occupied_r;

  always_comb begin
    insert_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (!s2_occupied_r[way]) insert_way = way_mask_t'(1) << way;
    end
  end

  // A spill moves the four rows to a chain node, puts the new row in way 0
  // and empties ways 1 to 3, which keep the filter with the moved rows' bits.
  filter_t                                       spill_filter;
  logic    [FILTER_PARTS-1:0][FILTER_PART_W-1:0] spill_parts;
  header_t                                       new_header;
  logic                                          spill;

  assign spill = s2_spill_r;

  always_comb begin
    spill_filter = filter;
    for (int way = 0; way < WAYS; way++) spill_filter[header.index[way]] = 1'b1;
    spill_parts = filter_split(spill_filter);

    new_header  = header;
    if (!s2_occupied_r[0] || bucket_full) new_header = '0;
    if (bucket_full) new_header.head = '{valid: 1'b1, ptr: i_spill_node};
    for (int way = 0; way < WAYS; way++) begin
      if (insert_way[way] || (way == 0 && bucket_full))
        new_header.index[way] = s2_req_r.filter_index;
    end
  end

  always_comb begin
    slot_t new_row;
    new_row       = '0;
    new_row.key   = s2_req_r.key;
    new_row.row   = s2_req_r.row;
    new_row.gen   = s2_gen_r;
    new_row.match = 1'b0;

    o_write_en    = '0;
    for (int way = 0; way < WAYS; way++) begin
      o_write_data[way]       = s2_slot_r[way];
      o_write_data[way].match = 1'b1;
    end

    if (s2_valid_r && is_probe && s2_req_r.writer) o_write_en = s2_equal_r & ~s2_match;

    // way 0 always, for its filter index or header
    if (s2_valid_r && is_insert) begin
      o_write_en = insert_way | way_mask_t'(1);
      o_write_data[0] =
          with_header(insert_way[0] || bucket_full ? new_row : s2_slot_r[0], new_header);
      for (int way = 1; way < WAYS; way++) begin
        if (!s2_occupied_r[0] || bucket_full) begin
          o_write_en[way]   = 1'b1;
          o_write_data[way] = with_filter_part('0, bucket_full ? spill_parts[way-1] : '0);
        end else if (insert_way[way]) begin
          o_write_data[way] = with_filter_part(new_row, filter_part(s2_slot_r[way]));
        end
      end
    end
  end

  // node fields of a spill; the log writer adds its pointer and index
  always_comb begin
    o_spill       = '0;
    o_spill.tag   = s2_req_r.tag;
    o_spill.match = s2_match;
    o_spill.next  = chain_live ? header.head : '0;
    for (int way = 0; way < WAYS; way++) begin
      o_spill.key[way] = s2_slot_r[way].key;
      o_spill.row[way] = s2_slot_r[way].row;
    end
  end

  assign o_spill_valid  = spill;
  assign o_insert_valid = s2_insert_r;

  assign o_write_addr   = s2_req_r.bucket;

  /* verilator lint_off UNUSEDSIGNAL */  // the bank is already chosen
  bank_t unused_bank;
  assign unused_bank = s2_req_r.bank;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Result forming
  // ===========================================================================

  way_mask_t hits;
  logic      any_match;
  logic      walk;
  logic      unmatched_unit;
  unit_t     hit_unit       [WAYS];
  bank_out_t out_nxt;

  always_comb begin
    int position;

    any_match = |s2_equal_r;
    hits      = '0;
    if (is_probe && s2_req_r.join_type inside {mhj_pkg::JT_INNER, mhj_pkg::JT_LEFT,
                                               mhj_pkg::JT_RIGHT, mhj_pkg::JT_FULL}) begin
      hits = s2_equal_r;
    end
    if (is_scan) hits = s2_occupied_r & ~s2_match;

    // Semi and anti joins walk only when the bucket gave no match. A walking
    // probe leaves its unmatched result to the chain engine.
    walk = s2_valid_r && is_probe && chain_hit &&
        (s2_req_r.join_type inside {mhj_pkg::JT_INNER, mhj_pkg::JT_LEFT, mhj_pkg::JT_RIGHT,
                                    mhj_pkg::JT_FULL} || !any_match);

    unmatched_unit = is_probe && !walk &&
        ((emits_unmatched_probe(s2_req_r.join_type) && !any_match) ||
         (s2_req_r.join_type == mhj_pkg::JT_SEMI && any_match));

    for (int way = 0; way < WAYS; way++) begin
      hit_unit[way] = is_scan ? pair(s2_row[way], mhj_pkg::ROW_NONE) :
          pair(s2_row[way], s2_req_r.row);
    end

    // pack the hits from unit 0 up
    out_nxt             = '0;
    out_nxt.valid       = s2_valid_r;
    out_nxt.result.tag  = s2_req_r.tag;
    out_nxt.result.kind = s2_req_r.kind;
    position            = 0;
    for (int way = 0; way < WAYS; way++) begin
      if (hits[way]) begin
        out_nxt.result.lane.mask[position] = 1'b1;
        out_nxt.result.lane.unit[position] = hit_unit[way];
        position = position + 1;
      end
    end
    if (unmatched_unit) begin
      out_nxt.result.lane.mask[0] = 1'b1;
      out_nxt.result.lane.unit[0] = pair(mhj_pkg::ROW_NONE, s2_req_r.row);
    end
    if (!s2_valid_r) out_nxt.result.lane.mask = '0;
  end

  // ===========================================================================
  // Result register
  // ===========================================================================

  bank_out_t   out_r;
  port_t       out_port_r;
  logic        walk_valid_r;
  chain_walk_t walk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.valid  <= 1'b0;
      walk_valid_r <= 1'b0;
    end else begin
      out_r.valid  <= out_nxt.valid;
      walk_valid_r <= walk;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r.result <= out_nxt.result;
    out_port_r <= s2_port_r;
    walk_r <= '{
        tag: s2_req_r.tag,
        kind: s2_req_r.kind,
        join_type: s2_req_r.join_type,
        row: s2_req_r.row,
        key: s2_req_r.key,
        head: header.head.ptr,
        matched: any_match
    };
  end

  assign o_out        = out_r;
  assign o_out_port   = out_port_r;
  assign o_walk_valid = walk_valid_r;
  assign o_walk       = walk_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_busy[slot] = (s2_valid_r && s2_req_r.tag.slot == mhj_pkg::slot_t'(slot)) ||
          (out_r.valid && out_r.result.tag.slot == mhj_pkg::slot_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_spill_flop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_spill_r == (s2_valid_r && is_insert && bucket_full) &&
      s2_insert_r == (s2_valid_r && is_insert));

  a_unmatched_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && unmatched_unit |-> hits == '0);

  a_insert_writes_way0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && is_insert |-> o_write_en[0] && $onehot0(
      insert_way
  ));

  a_spill_full_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spill |-> (o_write_en == '1) && o_write_data[0].spare[HEADER_W-1:0] != '0);

  a_emit_not_here :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> s2_req_r.op != OP_EMIT);

  // Ways fill in order and are never freed singly, so occupancy is a prefix.
  a_ways_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> (s2_occupied_r & (s2_occupied_r + 1'b1)) == '0);
`endif

endmodule
