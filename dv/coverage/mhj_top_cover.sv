// =============================================================================
// mhj_top_cover.sv : test plan cover points bound into the engine
// =============================================================================

// Bound into mhj_top, mhj_ht_window and mhj_key_norm_lane. Signals of the
// bound instance are reached through upward references by module name, so no
// RTL file carries any cover logic.

// =============================================================================
// Engine top level
// =============================================================================

module mhj_top_cover
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int    CTXS  = num_ctx(BUILD),
    localparam int    SLOTS = num_slots(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int       RACE_CYCLES = 8;
  localparam int       FANOUT_MAX  = $clog2(num_partitions(BUILD));
  localparam bit [1:0] SLVERR      = 2'b10;

  // ---------------------------------------------------------------------------
  // Job start a slot
  // ---------------------------------------------------------------------------
  logic   [SLOTS-1:0] active_r;
  epoch_t             epoch_r   [SLOTS];
  logic   [SLOTS-1:0] start;
  logic   [SLOTS-1:0] start_r;
  logic   [SLOTS-1:0] kill;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      start[s] = mhj_top.slot_state[s].active &&
          (!active_r[s] || epoch_r[s] != mhj_top.slot_state[s].epoch);
      kill[s] = mhj_top.slot_state[s].kill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      start_r  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        active_r[s] <= mhj_top.slot_state[s].active;
      end
      start_r <= start;
    end
    for (int s = 0; s < SLOTS; s++) begin
      epoch_r[s] <= mhj_top.slot_state[s].epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Doorbells near commits of the same context
  // ---------------------------------------------------------------------------
  logic [7:0]      since_doorbell_r[CTXS];
  logic [7:0]      since_commit_r  [CTXS];
  logic [CTXS-1:0] commit;
  logic [CTXS-1:0] race;

  always_comb begin
    commit = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (start[s]) commit[mhj_top.slot_job[s].ctx] = 1'b1;
    end
    for (int c = 0; c < CTXS; c++) begin
      race[c] = (commit[c] && int'(since_doorbell_r[c]) <= RACE_CYCLES) ||
          (mhj_top.u_host_if.u_regs.doorbell[c] && int'(since_commit_r[c]) <= RACE_CYCLES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CTXS; c++) begin
        since_doorbell_r[c] <= '1;
        since_commit_r[c]   <= '1;
      end
    end else begin
      for (int c = 0; c < CTXS; c++) begin
        if (mhj_top.u_host_if.u_regs.doorbell[c]) since_doorbell_r[c] <= '0;
        else if (since_doorbell_r[c] != '1) since_doorbell_r[c] <= since_doorbell_r[c] + 8'd1;
        if (commit[c]) since_commit_r[c] <= '0;
        else if (since_commit_r[c] != '1) since_commit_r[c] <= since_commit_r[c] + 8'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset with jobs in flight
  // ---------------------------------------------------------------------------
  logic rst_n_r;
  logic busy_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    busy_r  <= |mhj_top.ctx_busy;
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // plans and aborts, a slot
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    plan_t  plan;
    ctx_t   ctx;
    logic   abort;
    logic   ended;
    op_e    op_r;
    assign plan  = mhj_top.slot_job[s].plan;
    assign ctx   = mhj_top.slot_job[s].ctx;
    assign abort = mhj_top.ctx_abort[ctx] && mhj_top.slot_state[s].active;
    assign ended = mhj_top.end_valid[s] && mhj_top.end_ready[s];

    // operation of the job running in the slot, for its end
    always_ff @(posedge i_clk) begin
      if (start_r[s]) op_r <= plan.op;
    end

    c_join_inner: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && plan.join_type == JT_INNER);
    c_join_left: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && plan.join_type == JT_LEFT);
    c_join_right: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && plan.join_type == JT_RIGHT);
    c_join_full: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && plan.join_type == JT_FULL);
    c_join_semi: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && plan.join_type == JT_SEMI);
    c_join_anti: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && plan.join_type == JT_ANTI);
    c_join_partitioned: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && plan.fanout_log2 != '0);
    c_join_fanout_max: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && int'(plan.fanout_log2) == FANOUT_MAX);
    c_join_four_keys: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_JOIN && plan.num_keys == 3'd4);
    c_sort_ascending: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_SORT && !plan.col[0].descending);
    c_sort_descending: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.op == OP_SORT && plan.col[0].descending);
    c_key_uint8: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.col[0].ktype == KT_UINT && plan.col[0].width_log2 == 2'd0);
    c_key_sint: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.col[0].ktype == KT_SINT);
    c_key_float32: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.col[0].ktype == KT_FLOAT && plan.col[0].width_log2 == 2'd2);
    c_key_float64: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start_r[s] && plan.col[0].ktype == KT_FLOAT && plan.col[0].width_log2 == 2'd3);

    c_abort_active: cover property (@(posedge i_clk) disable iff (!i_rst_n) abort);
    c_abort_with_shadow: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        abort && mhj_top.slot_shadow[s]);
    c_abort_partition: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        abort && !mhj_top.part_idle[s]);

    c_status_ok: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_OK);
    c_status_plan_invalid: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_PLAN_INVALID);
    c_status_window: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_WINDOW);
    c_status_mem_error: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_MEM_ERROR);
    c_status_null_key: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_NULL_KEY);
    c_status_quota: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_QUOTA);
    c_status_out_overflow: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_OUT_OVERFLOW);
    c_status_aborted: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_ABORTED);
    c_status_scratch_size: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && mhj_top.end_cpl[s].status == ST_SCRATCH_SIZE);

    // A sort of zero records makes no run, so its point is its job end.
    c_sort_no_records: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ended && op_r == OP_SORT && mhj_top.end_cpl[s].status == ST_OK
        && mhj_top.end_cpl[s].rows == '0);
  end

  // host side
  c_commit_doorbell_race: cover property (@(posedge i_clk) disable iff (!i_rst_n) |race);
  c_completion_ring_full: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      |mhj_top.u_host_if.u_cpl.o_cpl_wait);
  c_reset_busy: cover property (@(posedge i_clk) rst_n_r && !i_rst_n && busy_r);

  // chains, partitions and output
  c_outer_scan: cover property (@(posedge i_clk) disable iff (!i_rst_n) |mhj_top.scan_start);
  c_chain_spill: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.wr_req_valid[WR_CHAIN] && mhj_top.wr_req_ready[WR_CHAIN]);
  c_chain_walk: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.rd_req_valid[RD_CHAIN] && mhj_top.rd_req_ready[RD_CHAIN]);
  c_match_bits_spill: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.wr_req_valid[WR_MATCH] && mhj_top.wr_req_ready[WR_MATCH]);
  c_partition_spill: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.wr_req_valid[WR_PART] && mhj_top.wr_req_ready[WR_PART]);
  c_partition_read: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.rd_req_valid[RD_PART] && mhj_top.rd_req_ready[RD_PART]);
  c_fanout_backpressure: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.ht_res_valid && !mhj_top.ht_res_ready);

  // sort sizes and passes
  c_sort_one_record: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.run_done_valid && mhj_top.run_done.records == 32'd1);
  c_sort_1025_records: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.run_done_valid && mhj_top.run_done.records == 32'd1025);
  c_merge_middle_pass: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.merge_cmd_valid && mhj_top.merge_cmd_ready && !mhj_top.merge_cmd.final_pass);

  // AXI4 errors
  c_read_slverr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.i_axi_rvalid && mhj_top.o_axi_rready && mhj_top.i_axi_rresp == SLVERR);
  c_write_slverr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.i_axi_bvalid && mhj_top.o_axi_bready && mhj_top.i_axi_bresp == SLVERR);
  c_write_slverr_killed: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mhj_top.i_axi_bvalid && mhj_top.o_axi_bready && mhj_top.i_axi_bresp == SLVERR && |kill);

endmodule

// =============================================================================
// Hash table dispatch window
// =============================================================================

// Lane 0 only: its bank and bucket matches are against entries already in the
// window, so a hit means a lookup met an earlier one in flight.
module mhj_ht_window_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_alloc,
    input logic i_same_bank,
    input logic i_same_bucket,
    input logic i_wait
);

  c_bank_conflict: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc && i_same_bank);
  c_bucket_hazard: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc && i_same_bucket);
  c_bucket_hazard_wait: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc && i_wait);

endmodule

// =============================================================================
// Key normalizer lane
// =============================================================================

module mhj_key_norm_lane_cover
  import mhj_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_load,
    input tuple_lane_t i_lane,
    input op_e         i_op,
    input key_col_t    i_col
);

  logic        take;
  logic        is_float;
  logic        nan;
  logic        negative_zero;
  logic [63:0] value;

  assign take     = i_load && i_lane.valid && !i_lane.is_null[0];
  assign is_float = i_col.ktype == KT_FLOAT;
  assign value    = i_lane.col[0];

  always_comb begin
    if (i_col.width_log2 == 2'd3) begin
      nan           = value[62:52] == '1 && value[51:0] != '0;
      negative_zero = value == 64'h8000_0000_0000_0000;
    end else begin
      nan           = value[30:23] == '1 && value[22:0] != '0;
      negative_zero = value[31:0] == 32'h8000_0000;
    end
  end

  c_null_join: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load && i_lane.valid && i_lane.is_null[0] && i_op == OP_JOIN);
  c_null_sort: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load && i_lane.valid && i_lane.is_null[0] && i_op == OP_SORT);
  c_nan_join: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take && is_float && nan && i_op == OP_JOIN);
  c_nan_sort: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take && is_float && nan && i_op == OP_SORT);
  c_negative_zero_join: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take && is_float && negative_zero && i_op == OP_JOIN);
  c_negative_zero_sort: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take && is_float && negative_zero && i_op == OP_SORT);

endmodule

// =============================================================================
// Binds
// =============================================================================

bind mhj_top mhj_top_cover #(
    .BUILD(BUILD)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
);

bind mhj_ht_window mhj_ht_window_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc      (i_alloc_valid[0]),
    .i_same_bank  (|new_same_bank[0]),
    .i_same_bucket(|new_dep_all[0]),
    .i_wait       (new_wait[0] != 2'd0)
);

bind mhj_key_norm_lane mhj_key_norm_lane_cover u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_load (i_load_norm),
    .i_lane (i_lane),
    .i_op   (i_norm_op),
    .i_col  (i_norm_col[0])
);
