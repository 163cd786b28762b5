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
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // tuples from the column reader
    input  logic                        i_beat_valid,
    output logic                        o_beat_ready,
    input  beat_hdr_t                   i_beat_hdr,
    input  tuple_lane_t                 i_beat_lane [LANES],
    // plans and slot state
    input  slot_job_t                   i_slot_job  [SLOTS],
    input  slot_state_t                 i_slot_state[SLOTS],
    // destination queues, one valid a destination
    output logic        [NUM_DESTS-1:0] o_out_valid,
    output beat_hdr_t                   o_out_hdr,
    output norm_lane_t                  o_out_lane  [LANES],
    // status
    output err_evt_t                    o_err,
    output logic        [    SLOTS-1:0] o_slot_idle
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // stage numbers: plan lookup, transform, pack, crc, product, sum, fold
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
  // Stage control
  // ===========================================================================

  // Every destination queue has room for each beat the column reader sent,
  // so the stages move every cycle. A beat whose job has ended goes on as
  // well, because its queue returns its credit.
  logic                   in_take;
  logic      [STAGES-1:0] stage_valid_r;
  beat_hdr_t              stage_hdr_r   [STAGES];
  logic      [STAGES-1:0] stage_load;

  // The port refuses beats while reset is asserted.
  assign o_beat_ready = i_rst_n;
  assign in_take      = i_beat_valid && o_beat_ready;

  always_comb begin
    stage_load[ST_PLAN] = in_take;
    for (int stage = 1; stage < STAGES; stage++) stage_load[stage] = stage_valid_r[stage-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_valid_r <= '0;
    else stage_valid_r <= stage_load;
  end

  always_ff @(posedge i_clk) begin
    if (stage_load[ST_PLAN]) stage_hdr_r[ST_PLAN] <= i_beat_hdr;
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
      plan_r[0] <= i_slot_job[slot_index(i_beat_hdr.tag.slot)].plan;
      lane_r    <= i_beat_lane;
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

  always_comb begin
    o_out_valid = '0;
    o_out_valid[beat_dest(stage_hdr_r[ST_FOLD].kind)] = stage_valid_r[ST_FOLD];
  end

  assign o_out_hdr = stage_hdr_r[ST_FOLD];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_out_lane[lane].valid       = hash_lane_r[HASH_STAGES-1][lane].valid;
      o_out_lane[lane].never_match = hash_lane_r[HASH_STAGES-1][lane].never_match;
      o_out_lane[lane].row         = hash_lane_r[HASH_STAGES-1][lane].row;
      o_out_lane[lane].key         = hash_lane_r[HASH_STAGES-1][lane].key;
      o_out_lane[lane].hash        = lane_hash[lane];
    end
  end

  // One error event per beat, as it leaves the packing stage.
  err_evt_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r.valid <= stage_load[ST_CRC] && slot_set#(SLOTS)::tag_live(
          i_slot_state, '0, stage_hdr_r[ST_PACK].tag
      ) && (|pack_null_error);
      err_r.tag <= stage_hdr_r[ST_PACK].tag;
      err_r.status <= ST_NULL_KEY;
    end
  end

  assign o_err = err_r;

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = 1'b1;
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
  // the normalizer never waits, because its beats are covered by credits
  a_ready_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_ready);

  a_in_kind_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> kind_routed(
      i_beat_hdr.kind
  ));

  a_one_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_out_valid));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_hash_reference :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (|o_out_valid) && o_out_lane[lane].valid |-> o_out_lane[lane].hash == key_hash(
        o_out_lane[lane].key
    ));

  end
`endif

endmodule
