// =============================================================================
// mhj_ht_walks.sv : walk places a slot and the walk store
// =============================================================================

module mhj_ht_walks
  import mhj_ht_pkg::*;
  import mhj_pkg::slot_set;
#(
    parameter  mhj_pkg::build_e BUILD  = mhj_pkg::BUILD_LARGE,
    localparam int              LANES  = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS  = mhj_pkg::num_slots(BUILD),
    localparam int              PLACES = walk_places(BUILD)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // probes entering the window
    input  logic                             i_enter_valid,
    input  mhj_pkg::slot_t                   i_enter_slot,
    input  logic                 [LANES-1:0] i_enter_probe,
    // dead probes leaving the window
    input  drop_count_t                      i_drop         [SLOTS],
    // probe results by port, with their walks
    input  logic                 [LANES-1:0] i_probe_valid,
    input  mhj_pkg::job_tag_t                i_probe_tag    [LANES],
    input  logic                 [LANES-1:0] i_walk_valid,
    input  chain_walk_t                      i_walk         [LANES],
    input  mhj_pkg::slot_state_t             i_slot_state   [SLOTS],
    input  logic                 [SLOTS-1:0] i_slot_clear,
    // chain engine
    input  logic                 [SLOTS-1:0] i_engine_accept,
    output logic                             o_walk_valid,
    input  logic                             i_walk_ready,
    output chain_walk_t                      o_walk,
    // beat admission
    output logic                 [SLOTS-1:0] o_take_ok,
    output logic                 [SLOTS-1:0] o_slot_open,
    output logic                 [SLOTS-1:0] o_slot_busy
);

  localparam int FLOOR = walk_place_floor(BUILD);
  localparam int CAP = walk_place_cap(BUILD);
  localparam int IDX_W = $clog2(PLACES);
  localparam int COUNT_W = $clog2(PLACES + 1);
  localparam int LANE_W = $clog2(LANES + 1);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [IDX_W:0] ring_sum_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [PLACES-1:0] entry_mask_t;

  // ring position step places past a position, for any count of places
  function automatic idx_t ring_step(idx_t position, idx_t step);
    ring_sum_t sum;
    sum = ring_sum_t'(position) + ring_sum_t'(step);
    return (sum >= ring_sum_t'(PLACES)) ? idx_t'(sum - ring_sum_t'(PLACES)) : idx_t'(sum);
  endfunction

  function automatic logic slot_flag(logic [SLOTS-1:0] flags, mhj_pkg::slot_t slot);
    logic result;
    result = 1'b0;
    for (int index = 0; index < SLOTS; index++) begin
      if (slot == mhj_pkg::slot_t'(index)) result = flags[index];
    end
    return result;
  endfunction

  // ===========================================================================
  // Store state
  // ===========================================================================

  entry_mask_t               valid_r;
  walk_info_t                info_r        [PLACES];
  mhj_pkg::key_t             key_r         [PLACES];
  chain_walk_t               walk_r        [PLACES];
  entry_mask_t               live;
  logic          [LANES-1:0] push;
  idx_t                      push_idx      [ LANES];
  logic          [SLOTS-1:0] take_ok;
  logic                      offer_valid_r;
  idx_t                      offer_idx_r;
  chain_walk_t               offer_walk_r;
  logic                      take;
  logic                      drop_any;
  idx_t                      drop_idx;

  always_comb begin
    for (int entry = 0; entry < PLACES; entry++) begin
      walk_r[entry] = walk_join(info_r[entry], key_r[entry]);
    end
    for (int entry = 0; entry < PLACES; entry++) begin
      live[entry] = valid_r[entry] &&
          slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, walk_r[entry].tag);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      push[lane] = i_walk_valid[lane] &&
          slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, i_walk[lane].tag);
    end
  end

  // ===========================================================================
  // Places held a slot
  // ===========================================================================

  // A place is taken when a probe enters the window and given back when its
  // result carries no walk, or when its walk leaves the store.
  count_t              slot_returns[SLOTS];
  count_t              slot_held   [SLOTS];
  logic   [LANE_W-1:0] enter_count;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      count_t count;
      count = count_t'(i_drop[slot]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_probe_valid[lane] && !push[lane] &&
            i_probe_tag[lane].slot == mhj_pkg::slot_t'(slot)) begin
          count = count + 1'b1;
        end
      end
      if (take && offer_walk_r.tag.slot == mhj_pkg::slot_t'(slot)) count = count + 1'b1;
      if (drop_any && walk_r[drop_idx].tag.slot == mhj_pkg::slot_t'(slot)) count = count + 1'b1;
      slot_returns[slot] = count;
    end
  end

  assign enter_count = LANE_W'(unsigned'($countones(i_enter_probe)));

  // A beat is taken while its slot has places for LANES probes. The open flag
  // asks for twice that, because an upstream that registers its choice may
  // pick one more beat of the slot in the cycle the table takes the last.
  logic [SLOTS-1:0] fits[2];

  mhj_ht_share #(
      .TOTAL     (PLACES),
      .SLOTS     (SLOTS),
      .FLOOR     (FLOOR),
      .CAP       (CAP),
      .TAKE_W    (LANE_W),
      .NEEDS     (2),
      .FIRST_NEED(LANES)
  ) u_share (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take_valid(i_enter_valid),
      .i_take_slot (i_enter_slot),
      .i_take_count(enter_count),
      .i_return    (slot_returns),
      .o_held      (slot_held),
      .o_fits      (fits)
  );

  assign take_ok     = fits[0];
  assign o_slot_open = fits[1];

  assign o_take_ok = take_ok;

  // ===========================================================================
  // Free entries
  // ===========================================================================

  // The free entries form a ring of indexes. Pushes take them from the head
  // in lane order, and the entries that leave go back at the tail, at most
  // two a cycle. The places bound the walks, so a push always finds one.
  idx_t              free_r      [PLACES];
  idx_t              head_r;
  idx_t              tail_r;
  logic [LANE_W-1:0] push_count;
  logic [       1:0] leave_count;
  idx_t              leave_idx   [     2];
  idx_t              head_at     [ LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) head_at[lane] = ring_step(head_r, idx_t'(lane));
    push_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      idx_t position;
      position = head_r;
      for (int ahead = 0; ahead < LANES; ahead++) begin
        if (push_count == LANE_W'(unsigned'(ahead))) position = head_at[ahead];
      end
      push_idx[lane] = free_r[position];
      if (push[lane]) push_count = push_count + 1'b1;
    end

    leave_idx[0] = drop_idx;
    leave_idx[1] = drop_idx;
    leave_count  = '0;
    if (take) begin
      leave_idx[0] = offer_idx_r;
      leave_count  = 2'd1;
    end
    if (drop_any) begin
      leave_idx[leave_count[0]] = drop_idx;
      leave_count               = leave_count + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      for (int entry = 0; entry < PLACES; entry++) free_r[entry] <= idx_t'(entry);
    end else begin
      head_r <= ring_step(head_r, idx_t'(push_count));
      tail_r <= ring_step(tail_r, idx_t'(leave_count));
      if (leave_count != '0) free_r[tail_r] <= leave_idx[0];
      if (leave_count == 2'd2) free_r[ring_step(tail_r, idx_t'(1))] <= leave_idx[1];
    end
  end

  // ===========================================================================
  // Store entries
  // ===========================================================================

  entry_mask_t set_mask;
  entry_mask_t clear_mask;

  always_comb begin
    set_mask   = '0;
    clear_mask = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (push[lane]) set_mask[push_idx[lane]] = 1'b1;
    end
    if (take) clear_mask[offer_idx_r] = 1'b1;
    if (drop_any) clear_mask[drop_idx] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= (valid_r & ~clear_mask) | set_mask;
  end

  // The keys are kept apart from the rest of each walk, so that neither
  // array of flops passes the layout flow's 4,096-bit memory limit at the
  // small build's sizes.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (push[lane]) begin
        info_r[push_idx[lane]] <= walk_info(i_walk[lane]);
        key_r[push_idx[lane]]  <= i_walk[lane].key;
      end
    end
  end

  // Dead walks leave one a cycle, each with its place. The offered entry is
  // left to the engine, which drops it when it takes it.
  always_comb begin
    drop_any = 1'b0;
    drop_idx = '0;
    for (int entry = PLACES - 1; entry >= 0; entry--) begin
      if (valid_r[entry] && !live[entry] && !(offer_valid_r && offer_idx_r == idx_t'(entry))) begin
        drop_any = 1'b1;
        drop_idx = idx_t'(entry);
      end
    end
  end

  // ===========================================================================
  // Offer to the chain engine
  // ===========================================================================

  // Any waiting walk whose slot the engine accepts may go next. The offer is
  // registered and stands for one cycle, so an entry that left in the cycle
  // it was picked again shows as invalid and is not taken twice.
  entry_mask_t ready;
  entry_mask_t pick_grant;
  idx_t        pick_idx;
  logic        pick_any;

  always_comb begin
    for (int entry = 0; entry < PLACES; entry++) begin
      ready[entry] = live[entry] && slot_flag(i_engine_accept, walk_r[entry].tag.slot);
    end
  end

  mhj_rr_arb #(
      .N(PLACES)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ready),
      .i_advance  (pick_any),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_idx),
      .o_valid    (pick_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offer_valid_r <= 1'b0;
    else offer_valid_r <= pick_any;
  end

  always_ff @(posedge i_clk) begin
    offer_idx_r  <= pick_idx;
    offer_walk_r <= walk_r[pick_idx];
  end

  assign o_walk_valid = offer_valid_r && valid_r[offer_idx_r];
  assign o_walk       = offer_walk_r;
  assign take         = o_walk_valid && i_walk_ready;

  // ===========================================================================
  // Slot occupancy
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_busy[slot] = 1'b0;
      for (int entry = 0; entry < PLACES; entry++) begin
        if (valid_r[entry] && walk_r[entry].tag.slot == mhj_pkg::slot_t'(slot)) begin
          o_slot_busy[slot] = 1'b1;
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the index names the pick
  logic unused_grant;
  assign unused_grant = ^pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  count_t store_held[SLOTS];
  int     held_sum;

  always_comb begin
    held_sum = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      store_held[slot] = '0;
      for (int entry = 0; entry < PLACES; entry++) begin
        if (valid_r[entry] && walk_r[entry].tag.slot == mhj_pkg::slot_t'(slot)) begin
          store_held[slot] = store_held[slot] + 1'b1;
        end
      end
      held_sum = held_sum + int'(slot_held[slot]);
    end
  end

  // verilog_format: off
  a_places_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_sum <= PLACES);

  // free entries on the ring, counted apart from the pointers
  int free_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_count <= PLACES;
    else free_count <= free_count - int'(push_count) + int'(leave_count);
  end

  a_push_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(push_count) <= free_count);

  a_ring_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_step(head_r, (free_count == PLACES) ? '0 : idx_t'(free_count)) == tail_r);

  a_push_to_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (set_mask & valid_r) == '0);

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count + $countones(valid_r) == PLACES);

  a_enter_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enter_valid && i_enter_probe != '0 |-> slot_flag(take_ok, i_enter_slot));

  a_offer_stands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_valid |-> walk_r[offer_idx_r] == offer_walk_r);

  // one slot at its cap leaves another its whole cap beside the floors
  if (PLACES < 2 * CAP + (SLOTS - 2) * FLOOR) begin : g_size_check
    $error("walk places %0d leave another slot less than its cap", PLACES);
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_walks_hold_places :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) store_held[slot] <= slot_held[slot]);
  end
  // verilog_format: on
`endif

endmodule
