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
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  lookup_t               i_req,
    input  port_t                 i_port,
    input  slot_t                 i_slot      [WAYS],
    input  gen_t                  i_gen,
    output logic      [ WAYS-1:0] o_write_en,
    output bucket_t               o_write_addr,
    output slot_t                 o_write_data[WAYS],
    output bank_out_t             o_out,
    output port_t                 o_out_port,
    output logic      [SLOTS-1:0] o_slot_busy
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

  logic          s2_valid_r;
  lookup_t       s2_req_r;
  port_t         s2_port_r;
  gen_t          s2_gen_r;
  way_mask_t     s2_occupied_r;
  way_mask_t     s2_equal_r;
  way_mask_t     s2_match_r;
  mhj_pkg::row_t s2_row_r      [WAYS];
  bucket_hdr_t   s2_header_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    s2_req_r      <= i_req;
    s2_port_r     <= i_port;
    s2_gen_r      <= i_gen;
    s2_occupied_r <= occupied;
    s2_equal_r    <= equal;
    s2_header_r   <= '{chain_head: i_slot[0].chain_head, chain_filter: i_slot[0].chain_filter};
    for (int way = 0; way < WAYS; way++) begin
      s2_match_r[way] <= i_slot[way].match;
      s2_row_r[way]   <= i_slot[way].row;
    end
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

  // An insert always lands in the first free way, so way 0 is free only in an
  // empty bucket and its header then starts clear.
  always_comb begin
    o_write_en = '0;
    if (s2_valid_r && is_insert) o_write_en = insert_way;
    if (s2_valid_r && is_probe && s2_req_r.writer) o_write_en = s2_equal_r & ~s2_match_r;

    for (int way = 0; way < WAYS; way++) begin
      o_write_data[way]       = '0;
      o_write_data[way].key   = s2_req_r.key;
      o_write_data[way].gen   = s2_gen_r;
      o_write_data[way].match = !is_insert;
      o_write_data[way].row   = is_insert ? s2_req_r.row : s2_row_r[way];
      if (way == 0 && !is_insert) begin
        o_write_data[way].chain_head   = s2_header_r.chain_head;
        o_write_data[way].chain_filter = s2_header_r.chain_filter;
      end
    end
  end

  assign o_write_addr = s2_req_r.bucket;

  // The bank number rides along with the lookup but the bank is already chosen.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t unused_bank;
  assign unused_bank = s2_req_r.bank;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Result forming
  // ===========================================================================

  way_mask_t hits;
  logic      any_match;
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
    if (is_scan) hits = s2_occupied_r & ~s2_match_r;

    unmatched_unit = is_probe && ((emits_unmatched_probe(s2_req_r.join_type) && !any_match) ||
                                  (s2_req_r.join_type == mhj_pkg::JT_SEMI && any_match));

    for (int way = 0; way < WAYS; way++) begin
      hit_unit[way] = is_scan ? pair(s2_row_r[way], mhj_pkg::ROW_NONE) :
          pair(s2_row_r[way], s2_req_r.row);
    end

    // pack the hits from unit 0 up
    out_nxt             = '0;
    out_nxt.valid       = s2_valid_r;
    out_nxt.full        = s2_valid_r && is_insert && bucket_full;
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

  bank_out_t out_r;
  port_t     out_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.valid <= 1'b0;
      out_r.full  <= 1'b0;
    end else begin
      out_r.valid <= out_nxt.valid;
      out_r.full  <= out_nxt.full;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r.result <= out_nxt.result;
    out_port_r   <= s2_port_r;
  end

  assign o_out      = out_r;
  assign o_out_port = out_port_r;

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
  a_unmatched_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && unmatched_unit |-> hits == '0);

  a_insert_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && is_insert |-> $onehot0(
      o_write_en
  ));

  a_emit_not_here :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> s2_req_r.op != OP_EMIT);

  // Ways fill in order and are never freed singly, so occupancy is a prefix.
  a_ways_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> (s2_occupied_r & (s2_occupied_r + 1'b1)) == '0);
`endif

endmodule
