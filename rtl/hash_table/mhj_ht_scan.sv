// =============================================================================
// mhj_ht_scan.sv : match-bit scan of a slot's buckets
// =============================================================================

module mhj_ht_scan
  import mhj_ht_pkg::*;
  import mhj_pkg::slot_set;
#(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              LANES = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                 [SLOTS-1:0] i_scan_start,
    input  mhj_pkg::slot_job_t               i_slot_job       [SLOTS],
    input  mhj_pkg::slot_state_t             i_slot_state     [SLOTS],
    input  logic                 [SLOTS-1:0] i_slot_clear,
    input  logic                 [      3:0] i_bank_base      [SLOTS],
    input  logic                 [      2:0] i_bank_group_log2[SLOTS],
    input  logic                 [SLOTS-1:0] i_slot_quiet,
    input  logic                 [SLOTS-1:0] i_slot_filled,
    output logic                 [LANES-1:0] o_alloc_valid,
    output lookup_t                          o_alloc          [LANES],
    input  logic                             i_take,
    output logic                 [SLOTS-1:0] o_busy,
    output logic                             o_start_valid,
    output mhj_pkg::job_tag_t                o_start_tag,
    output logic                             o_finish_valid,
    output mhj_pkg::job_tag_t                o_finish_tag
);

  localparam int INDEX_W = mhj_pkg::BANK_W + mhj_pkg::BUCKET_W + 1;
  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  typedef logic [INDEX_W-1:0] index_t;

  // ===========================================================================
  // Start requests
  // ===========================================================================

  logic            [SLOTS-1:0] pending_r;
  mhj_pkg::epoch_t             pending_epoch_r[SLOTS];
  logic            [SLOTS-1:0] pending_live;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      pending_live[slot] = mhj_pkg::beat_live(i_slot_state[slot], pending_epoch_r[slot]) &&
          !i_slot_clear[slot];
    end
  end

  logic                                 active_r;
  mhj_pkg::job_tag_t                    tag_r;
  mhj_pkg::join_type_e                  join_type_r;
  bank_t                                base_r;
  logic                [           2:0] log2_r;
  index_t                               cursor_r;
  index_t                               total_r;

  logic                [     SLOTS-1:0] arb_req;
  logic                [     SLOTS-1:0] arb_grant;
  logic                [SLOT_IDX_W-1:0] arb_idx;
  logic                                 arb_valid;
  logic                                 start;

  assign arb_req = pending_r & pending_live & i_slot_quiet;
  assign start   = arb_valid && !active_r;

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_advance  (start),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx),
      .o_valid    (arb_valid)
  );

  // ===========================================================================
  // Entries offered this cycle
  // ===========================================================================

  index_t group_mask;
  logic   scan_live;

  assign group_mask = (index_t'(1) << log2_r) - 1'b1;
  assign scan_live  = slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, tag_r);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      index_t index;
      index                   = cursor_r + index_t'(lane);
      o_alloc_valid[lane]     = active_r && scan_live && (index < total_r);
      o_alloc[lane]           = '0;
      o_alloc[lane].op        = OP_SCAN;
      o_alloc[lane].tag       = tag_r;
      o_alloc[lane].kind      = mhj_pkg::KIND_SCAN;
      o_alloc[lane].join_type = join_type_r;
      o_alloc[lane].bank      = base_r + bank_t'(index & group_mask);
      o_alloc[lane].bucket    = bucket_t'(index >> log2_r);
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic last_take;
  logic start_scans;
  logic finish_nxt;

  assign last_take   = i_take && (cursor_r + index_t'(LANES) >= total_r);
  assign start_scans = writes_match(i_slot_job[arb_idx].plan.join_type) && i_slot_filled[arb_idx];

  // Joins without a build-side outer part, and outer joins whose build put no
  // row in the table, have nothing to scan and finish at once.
  always_comb begin
    finish_nxt = 1'b0;
    if (active_r && scan_live && last_take) finish_nxt = 1'b1;
    if (start && !start_scans) finish_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r      <= '0;
      active_r       <= 1'b0;
      cursor_r       <= '0;
      o_start_valid  <= 1'b0;
      o_finish_valid <= 1'b0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_slot_clear[slot] || (start && arb_grant[slot])) pending_r[slot] <= 1'b0;
        else if (i_scan_start[slot] && i_slot_state[slot].active) pending_r[slot] <= 1'b1;
        // A request whose job was killed before its scan started is dropped,
        // because the slot clear that would reset it waits for this slot to idle.
        else if (!pending_live[slot]) pending_r[slot] <= 1'b0;
      end

      if (start) begin
        active_r <= start_scans;
        cursor_r <= '0;
      end else if (active_r && (!scan_live || last_take)) begin
        active_r <= 1'b0;
      end else if (i_take) begin
        cursor_r <= cursor_r + index_t'(LANES);
      end

      o_start_valid  <= start;
      o_finish_valid <= finish_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_scan_start[slot]) pending_epoch_r[slot] <= i_slot_state[slot].epoch;
    end
    if (start) begin
      tag_r.slot  <= mhj_pkg::slot_t'(arb_idx);
      tag_r.epoch <= pending_epoch_r[arb_idx];
      join_type_r <= i_slot_job[arb_idx].plan.join_type;
      base_r      <= i_bank_base[arb_idx];
      log2_r      <= i_bank_group_log2[arb_idx];
      total_r     <= index_t'(BUCKETS) << i_bank_group_log2[arb_idx];
    end
    if (start) o_start_tag <= '{slot: mhj_pkg::slot_t'(arb_idx), epoch: pending_epoch_r[arb_idx]};
    if (finish_nxt)
      o_finish_tag <= start ?
      '{slot: mhj_pkg::slot_t'(arb_idx), epoch: pending_epoch_r[arb_idx]}
      : tag_r;
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_busy[slot] = pending_r[slot] || (active_r && tag_r.slot == mhj_pkg::slot_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_alloc_valid[0]);

  a_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> log2_r <= 3'd4);

  // the table keeps its rows until the scan ends
  a_scan_has_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && scan_live |-> i_slot_filled[SLOT_IDX_W'(tag_r.slot)]);

  // dead requests dropped
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pending_check
    a_dead_request_dropped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending_r[slot] && !pending_live[slot] && !i_scan_start[slot] |=> !pending_r[slot]);
  end
`endif

endmodule
