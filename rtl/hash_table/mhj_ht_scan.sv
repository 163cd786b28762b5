// =============================================================================
// mhj_ht_scan.sv : match-bit scan of a slot's buckets
// =============================================================================

module mhj_ht_scan
  import mhj_ht_pkg::*;
  import mhj_pkg::slot_set;
#(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              LANES = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int              BANKS = mhj_pkg::num_banks(BUILD)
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
    input  mark_t                            i_marks          [BANKS],
    output logic                 [LANES-1:0] o_alloc_valid,
    output lookup_t                          o_alloc          [LANES],
    input  logic                             i_take,
    output logic                 [SLOTS-1:0] o_busy,
    output logic                             o_start_valid,
    output mhj_pkg::job_tag_t                o_start_tag,
    output logic                             o_finish_valid,
    output mhj_pkg::job_tag_t                o_finish_tag
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int FROM_W = $clog2(MARKS + 1);

  typedef logic [BANKS-1:0] bank_mask_t;
  typedef logic [MARK_SHIFT-1:0] offset_t;
  typedef logic [FROM_W-1:0] from_t;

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
  bank_mask_t                           banks_r;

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
  // Marked groups of the job's banks
  // ===========================================================================

  // The scan steps through the marked groups in order. Within a group it
  // reads one bucket index at a time, in every bank of the job whose group is
  // marked, LANES banks a take, so no take reads one bank twice.
  bank_mask_t  group_banks [MARKS];
  mark_t       marked;
  mark_t       search;
  from_t       from_r;
  mark_index_t found;
  logic        found_valid;

  always_comb begin
    for (int group = 0; group < MARKS; group++) begin
      for (int bank = 0; bank < BANKS; bank++) group_banks[group][bank] = i_marks[bank][group];
      group_banks[group] = group_banks[group] & banks_r;
      marked[group]      = |group_banks[group];
    end

    search      = marked & (mark_t'('1) << from_r);
    found_valid = search != '0;
    found       = '0;
    for (int group = MARKS - 1; group >= 0; group--) begin
      if (search[group]) found = mark_index_t'(group);
    end
  end

  // ===========================================================================
  // Entries offered this cycle
  // ===========================================================================

  logic                    loaded_r;
  mark_index_t             group_r;
  offset_t                 offset_r;
  bank_mask_t              row_r;
  bank_mask_t              rest_r;
  logic        [LANES-1:0] offer_r;
  bank_t                   offer_bank_r[LANES];
  logic                    scan_live;

  assign scan_live = slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, tag_r);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_alloc_valid[lane]     = active_r && scan_live && offer_r[lane];
      o_alloc[lane]           = '0;
      o_alloc[lane].op        = OP_SCAN;
      o_alloc[lane].tag       = tag_r;
      o_alloc[lane].kind      = mhj_pkg::KIND_SCAN;
      o_alloc[lane].join_type = join_type_r;
      o_alloc[lane].bank      = offer_bank_r[lane];
      o_alloc[lane].bucket    = {group_r, offset_r};
    end
  end

  // ===========================================================================
  // Next offer
  // ===========================================================================

  // The next offer is formed when the current one is taken, or while none
  // is offered, from the banks left at this bucket index, then the next
  // index of the group, then the next marked group.
  logic                   advance;
  logic                   step_rest;
  logic                   step_offset;
  logic                   step_group;
  logic                   scan_done;
  bank_mask_t             source;
  bank_mask_t             left;
  logic       [LANES-1:0] pick_valid;
  bank_t                  pick_bank   [LANES];

  assign advance     = active_r && scan_live && (i_take || offer_r == '0);
  assign step_rest   = rest_r != '0;
  assign step_offset = !step_rest && loaded_r && offset_r != '1;
  assign step_group  = !step_rest && !step_offset && found_valid;
  assign scan_done   = !step_rest && !step_offset && !found_valid;

  always_comb begin
    if (step_rest) source = rest_r;
    else if (step_offset) source = row_r;
    else if (step_group) source = group_banks[found];
    else source = '0;

    left = source;
    for (int lane = 0; lane < LANES; lane++) begin
      pick_valid[lane] = left != '0;
      pick_bank[lane]  = '0;
      for (int bank = BANKS - 1; bank >= 0; bank--) begin
        if (left[bank]) pick_bank[lane] = bank_t'(bank);
      end
      left = left & (left - 1'b1);
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic       start_scans;
  logic       finish_nxt;
  bank_mask_t start_banks;

  assign start_scans = writes_match(i_slot_job[arb_idx].plan.join_type) && i_slot_filled[arb_idx];

  always_comb begin
    start_banks = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      start_banks[bank] = (bank_t'(bank) >> i_bank_group_log2[arb_idx]) ==
          (bank_t'(i_bank_base[arb_idx]) >> i_bank_group_log2[arb_idx]);
    end
  end

  // Joins without a build-side outer part, and outer joins whose build put no
  // row in the table, have nothing to scan and finish at once.
  always_comb begin
    finish_nxt = 1'b0;
    if (advance && scan_done) finish_nxt = 1'b1;
    if (start && !start_scans) finish_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r      <= '0;
      active_r       <= 1'b0;
      banks_r        <= '0;
      loaded_r       <= 1'b0;
      group_r        <= '0;
      offset_r       <= '0;
      row_r          <= '0;
      offer_r        <= '0;
      rest_r         <= '0;
      from_r         <= '0;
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
        banks_r  <= start_banks;
        loaded_r <= 1'b0;
        offer_r  <= '0;
        rest_r   <= '0;
        from_r   <= '0;
      end else if (active_r && (!scan_live || (advance && scan_done))) begin
        active_r <= 1'b0;
        offer_r  <= '0;
      end else if (advance) begin
        offer_r <= pick_valid;
        rest_r  <= left;
        if (step_offset) offset_r <= offset_r + 1'b1;
        if (step_group) begin
          loaded_r <= 1'b1;
          group_r  <= found;
          offset_r <= '0;
          row_r    <= group_banks[found];
          from_r   <= from_t'(found) + 1'b1;
        end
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
    end
    if (advance) offer_bank_r <= pick_bank;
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

  // no take reads one bank twice
  for (genvar lane = 1; lane < LANES; lane++) begin : g_offer_check
    a_offer_banks_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer_r[lane] |-> offer_r[lane-1] && offer_bank_r[lane] > offer_bank_r[lane-1]);
  end

  a_offer_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid[0] |-> banks_r[int'(offer_bank_r[0])] && i_marks[int'(offer_bank_r[0])][group_r]);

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
