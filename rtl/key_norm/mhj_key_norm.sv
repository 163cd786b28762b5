// =============================================================================
// mhj_key_norm.sv : key normalizer and hash pipeline
// =============================================================================

module mhj_key_norm
  import mhj_pkg::*;
#(
    parameter  build_e BUILD = BUILD_LARGE,
    localparam int     LANES = num_lanes(BUILD),
    localparam int     SLOTS = num_slots(BUILD)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // tuples from the column reader
    input  logic                    i_beat_valid,
    output logic                    o_beat_ready,
    input  beat_hdr_t               i_beat_hdr,
    input  tuple_lane_t             i_beat_lane [LANES],
    // plans and slot state
    input  slot_job_t               i_slot_job  [SLOTS],
    input  slot_state_t             i_slot_state[SLOTS],
    // hash table port
    output logic                    o_ht_valid,
    input  logic                    i_ht_ready,
    output beat_hdr_t               o_ht_hdr,
    output norm_lane_t              o_ht_lane   [LANES],
    // status
    output err_evt_t                o_err,
    output logic        [SLOTS-1:0] o_slot_idle
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int BEAT_W = $bits(beat_hdr_t) + LANES * $bits(tuple_lane_t);

  // stage numbers: transform input, transform, pack, crc, product, sum, fold
  localparam int STAGES = 7;
  localparam int ST_PLAN = 0;
  localparam int ST_NORM = 1;
  localparam int ST_PACK = 2;
  localparam int ST_CRC = 3;
  localparam int ST_PRODUCT = 4;
  localparam int ST_SUM = 5;
  localparam int ST_FOLD = 6;
  localparam int HASH_STAGES = 4;

  typedef struct packed {
    logic valid;
    logic never_match;
    row_t row;
    key_t key;
  } key_lane_t;

  // Slot numbers past SLOTS-1 never occur, so the small build drops the top bit.
  /* verilator lint_off UNUSEDSIGNAL */  // top slot bit unused on the small build
  function automatic logic [SLOT_IDX_W-1:0] slot_index(slot_t slot);
    return SLOT_IDX_W'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic kind_routed(stream_kind_e kind);
    return (kind == KIND_BUILD) || (kind == KIND_PROBE) || (kind == KIND_SORT) ||
        (kind == KIND_PART_BUILD) || (kind == KIND_PART_PROBE);
  endfunction

  // ===========================================================================
  // Input skid
  // ===========================================================================

  logic        [BEAT_W-1:0] in_data;
  logic        [BEAT_W-1:0] head_data;
  logic                     head_valid;
  logic                     head_pop;
  beat_hdr_t                head_hdr;
  tuple_lane_t              head_lane  [LANES];
  logic        [       1:0] skid_count;
  logic                     skid_ready;
  logic                     in_take;

  // The port refuses beats while reset is asserted.
  assign o_beat_ready = skid_ready && i_rst_n;
  assign in_take      = i_beat_valid && o_beat_ready;

  always_comb begin
    in_data = '0;
    in_data[BEAT_W-1-:$bits(beat_hdr_t)] = i_beat_hdr;
    for (int lane = 0; lane < LANES; lane++) begin
      in_data[lane*$bits(tuple_lane_t)+:$bits(tuple_lane_t)] = i_beat_lane[lane];
    end
  end

  mhj_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(2)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(in_take),
      .o_ready(skid_ready),
      .i_data (in_data),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head_data),
      .o_count(skid_count)
  );

  always_comb begin
    head_hdr = head_data[BEAT_W-1-:$bits(beat_hdr_t)];
    for (int lane = 0; lane < LANES; lane++) begin
      head_lane[lane] = head_data[lane*$bits(tuple_lane_t)+:$bits(tuple_lane_t)];
    end
  end

  // ===========================================================================
  // Stage control
  // ===========================================================================

  // A stage takes the beat ahead of it when it is empty or its own beat moves
  // on. Beats whose job has ended or whose kind has no port here are dropped
  // on the way, except in the output stage, which holds until accepted.
  logic      [STAGES-1:0] stage_valid_r;
  beat_hdr_t              stage_hdr_r   [STAGES];
  logic      [STAGES-1:0] stage_ready;
  logic      [STAGES-1:0] stage_load;
  logic      [STAGES-1:0] stage_take;

  always_comb begin
    stage_ready[STAGES-1] = !stage_valid_r[STAGES-1] || i_ht_ready;
    for (int stage = STAGES - 2; stage >= 0; stage--) begin
      stage_ready[stage] = !stage_valid_r[stage] || stage_ready[stage+1];
    end
  end

  assign head_pop = head_valid && stage_ready[ST_PLAN];

  always_comb begin
    stage_load[ST_PLAN] = head_pop;
    stage_take[ST_PLAN] = head_valid && kind_routed(head_hdr.kind) &&
        slot_set#(SLOTS)::tag_live(i_slot_state, '0, head_hdr.tag);
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_load[stage] = stage_ready[stage] && stage_valid_r[stage-1];
      stage_take[stage] = stage_valid_r[stage-1] &&
          slot_set#(SLOTS)::tag_live(i_slot_state, '0, stage_hdr_r[stage-1].tag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage_ready[stage]) stage_valid_r[stage] <= stage_take[stage];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_load[ST_PLAN]) stage_hdr_r[ST_PLAN] <= head_hdr;
    for (int stage = 1; stage < STAGES; stage++) begin
      if (stage_load[stage]) stage_hdr_r[stage] <= stage_hdr_r[stage-1];
    end
  end

  // ===========================================================================
  // Plan lookup
  // ===========================================================================

  plan_t       plan_r[    2];
  tuple_lane_t lane_r[LANES];

  always_ff @(posedge i_clk) begin
    if (stage_load[ST_PLAN]) begin
      plan_r[0] <= i_slot_job[slot_index(head_hdr.tag.slot)].plan;
      lane_r    <= head_lane;
    end
    if (stage_load[ST_NORM]) plan_r[1] <= plan_r[0];
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  key_lane_t [LANES-1:0] pack_lane;
  logic      [LANES-1:0] pack_null_error;
  key_lane_t             hash_lane_r     [HASH_STAGES][LANES];
  hash_t     [LANES-1:0] lane_hash;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    mhj_key_norm_lane u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_load_norm    (stage_load[ST_NORM]),
        .i_lane         (lane_r[lane]),
        .i_norm_op      (plan_r[0].op),
        .i_norm_col     (plan_r[0].col),
        .i_load_pack    (stage_load[ST_PACK]),
        .i_pack_op      (plan_r[1].op),
        .i_pack_num_keys(plan_r[1].num_keys),
        .i_pack_col     (plan_r[1].col),
        .o_valid        (pack_lane[lane].valid),
        .o_row          (pack_lane[lane].row),
        .o_key          (pack_lane[lane].key),
        .o_never_match  (pack_lane[lane].never_match),
        .o_null_error   (pack_null_error[lane])
    );

    mhj_key_hash u_hash (
        .i_clk         (i_clk),
        .i_key         (pack_lane[lane].key),
        .i_load_crc    (stage_load[ST_CRC]),
        .i_load_product(stage_load[ST_PRODUCT]),
        .i_load_sum    (stage_load[ST_SUM]),
        .i_load_fold   (stage_load[ST_FOLD]),
        .o_hash        (lane_hash[lane])
    );
  end

  // key, row and flags ride beside the hash stages
  always_ff @(posedge i_clk) begin
    if (stage_load[ST_CRC]) begin
      for (int lane = 0; lane < LANES; lane++) hash_lane_r[0][lane] <= pack_lane[lane];
    end
    for (int stage = 1; stage < HASH_STAGES; stage++) begin
      if (stage_load[ST_CRC+stage]) hash_lane_r[stage] <= hash_lane_r[stage-1];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_ht_valid = stage_valid_r[ST_FOLD];
  assign o_ht_hdr   = stage_hdr_r[ST_FOLD];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_ht_lane[lane].valid       = hash_lane_r[HASH_STAGES-1][lane].valid;
      o_ht_lane[lane].never_match = hash_lane_r[HASH_STAGES-1][lane].never_match;
      o_ht_lane[lane].row         = hash_lane_r[HASH_STAGES-1][lane].row;
      o_ht_lane[lane].key         = hash_lane_r[HASH_STAGES-1][lane].key;
      o_ht_lane[lane].hash        = lane_hash[lane];
    end
  end

  // One error event per beat, as it leaves the packing stage.
  err_evt_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r.valid  <= stage_load[ST_CRC] && stage_take[ST_CRC] && (|pack_null_error);
      err_r.tag    <= stage_hdr_r[ST_PACK].tag;
      err_r.status <= ST_NULL_KEY;
    end
  end

  assign o_err = err_r;

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  logic [SLOTS-1:0][1:0] skid_slot_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_slot_count_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        skid_slot_count_r[slot] <=
            skid_slot_count_r[slot] + 2'(in_take && int'(slot_index(i_beat_hdr.tag.slot)) == slot) -
            2'(head_pop && int'(slot_index(head_hdr.tag.slot)) == slot);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = (skid_slot_count_r[slot] == '0);
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage_valid_r[stage] && int'(slot_index(stage_hdr_r[stage].tag.slot)) == slot) begin
          o_slot_idle[slot] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ht_valid && !i_ht_ready |=> o_ht_valid && $stable(
      o_ht_hdr
  ));

  logic [2:0] skid_slot_total;

  always_comb begin
    skid_slot_total = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      skid_slot_total = skid_slot_total + 3'(skid_slot_count_r[slot]);
    end
  end

  a_skid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_slot_total == 3'(skid_count));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_hash_reference :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ht_valid && o_ht_lane[lane].valid |-> o_ht_lane[lane].hash == key_hash(
        o_ht_lane[lane].key
    ));

  end

  norm_lane_t [LANES-1:0] out_lane_packed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) out_lane_packed[lane] = o_ht_lane[lane];
  end

  a_lane_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ht_valid && !i_ht_ready |=> $stable(
      out_lane_packed
  ));

  a_kind_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ht_valid |-> kind_routed(
      o_ht_hdr.kind
  ));
`endif

endmodule
