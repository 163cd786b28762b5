// =============================================================================
// mhj_result_mux.sv : join results and sort records into the writer
// =============================================================================

module mhj_result_mux
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int LANES = num_lanes(BUILD),
    localparam int SLOTS = num_slots(BUILD)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // hash table results
    input  logic                  i_ht_valid,
    output logic                  o_ht_ready,
    input  beat_hdr_t             i_ht_hdr,
    input  res_lane_t             i_ht_lane  [LANES],
    // final sort records
    input  logic                  i_rec_valid,
    output logic                  o_rec_ready,
    input  rec_hdr_t              i_rec_hdr,
    input  sort_rec_t             i_rec      [LANES],
    input  logic      [SLOTS-1:0] i_slot_room,
    // result writer
    output logic                  o_res_valid,
    input  logic                  i_res_ready,
    output beat_hdr_t             o_res_hdr,
    output res_lane_t             o_res_lane [LANES],
    output logic      [SLOTS-1:0] o_slot_idle
);

  localparam int UNITS_PER_REC = REC_W / OUT_UNIT_W;
  localparam int BUFFER_DEPTH = 2;
  localparam int HT_ROWS_MAX = LANES * OUT_UNITS;
  localparam int REC_ROWS_MAX = LANES;
  localparam int ROWS_W = $clog2(HT_ROWS_MAX + 1);
  localparam int SHARE_W = ROWS_W + 1;
  localparam int HT_ENTRY_W = $bits(beat_hdr_t) + ROWS_W + LANES * $bits(res_lane_t);
  localparam int REC_ENTRY_W = $bits(rec_hdr_t) + ROWS_W + LANES * $bits(sort_rec_t);
  localparam int COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(BUFFER_DEPTH);
  localparam int HELD_W = $clog2(2 * BUFFER_DEPTH + 1);
  localparam int SLOT_INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  typedef logic [ROWS_W-1:0] rows_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic signed [SHARE_W-1:0] share_t;

  localparam share_t SHARE_HIGH = share_t'(HT_ROWS_MAX);
  localparam share_t SHARE_LOW = -share_t'(REC_ROWS_MAX);

  // ===========================================================================
  // Source buffers
  // ===========================================================================

  // Each source enters a two-entry buffer whose ready is its registered count,
  // so neither ready depends on the other source or on the writer's ready.
  logic      [ HT_ENTRY_W-1:0] ht_in_entry;
  logic      [ HT_ENTRY_W-1:0] ht_head_entry;
  logic                        ht_buf_ready;
  logic                        ht_head_valid;
  logic                        ht_pop;
  logic      [    COUNT_W-1:0] ht_count;
  beat_hdr_t                   ht_head_hdr;
  res_lane_t                   ht_head_lane   [LANES];
  rows_t                       ht_in_rows;
  rows_t                       ht_head_rows;

  logic      [REC_ENTRY_W-1:0] rec_in_entry;
  logic      [REC_ENTRY_W-1:0] rec_head_entry;
  logic                        rec_buf_ready;
  logic                        rec_head_valid;
  logic                        rec_pop;
  logic      [    COUNT_W-1:0] rec_count;
  /* verilator lint_off UNUSEDSIGNAL */  // run ends mean nothing to the output
  rec_hdr_t                    rec_head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  sort_rec_t                   rec_head       [LANES];
  rows_t                       rec_in_rows;
  rows_t                       rec_head_rows;

  // Row counts of each beat
  always_comb begin
    ht_in_rows  = '0;
    rec_in_rows = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int unit = 0; unit < OUT_UNITS; unit++) begin
        ht_in_rows = ht_in_rows + rows_t'(i_ht_lane[lane].mask[unit]);
      end
      rec_in_rows = rec_in_rows + rows_t'(i_rec_hdr.mask[lane]);
    end
  end

  // Header, row count, then lanes from lane 0 at the bottom
  always_comb begin
    ht_in_entry[HT_ENTRY_W-1-:$bits(beat_hdr_t)] = i_ht_hdr;
    rec_in_entry[REC_ENTRY_W-1-:$bits(rec_hdr_t)] = i_rec_hdr;
    ht_in_entry[HT_ENTRY_W-1-$bits(beat_hdr_t)-:ROWS_W] = ht_in_rows;
    rec_in_entry[REC_ENTRY_W-1-$bits(rec_hdr_t)-:ROWS_W] = rec_in_rows;
    ht_head_hdr = ht_head_entry[HT_ENTRY_W-1-:$bits(beat_hdr_t)];
    rec_head_hdr = rec_head_entry[REC_ENTRY_W-1-:$bits(rec_hdr_t)];
    ht_head_rows = ht_head_entry[HT_ENTRY_W-1-$bits(beat_hdr_t)-:ROWS_W];
    rec_head_rows = rec_head_entry[REC_ENTRY_W-1-$bits(rec_hdr_t)-:ROWS_W];
    for (int lane = 0; lane < LANES; lane++) begin
      ht_in_entry[lane*$bits(res_lane_t)+:$bits(res_lane_t)] = i_ht_lane[lane];
      rec_in_entry[lane*$bits(sort_rec_t)+:$bits(sort_rec_t)] = i_rec[lane];
      ht_head_lane[lane] = ht_head_entry[lane*$bits(res_lane_t)+:$bits(res_lane_t)];
      rec_head[lane] = rec_head_entry[lane*$bits(sort_rec_t)+:$bits(sort_rec_t)];
    end
  end

  // A record beat waits at the merge tree while its slot has no room. The
  // hash table keeps such a slot's beats at its own input instead, so its
  // output is never held here.
  logic rec_room;
  logic rec_offer;

  always_comb begin
    rec_room = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_rec_hdr.tag.slot == slot_t'(slot)) rec_room = i_slot_room[slot];
    end
  end

  assign rec_offer = i_rec_valid && rec_room;

  mhj_fifo #(
      .WIDTH(HT_ENTRY_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_ht_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_ht_valid),
      .o_ready(ht_buf_ready),
      .i_data (ht_in_entry),
      .o_valid(ht_head_valid),
      .i_ready(ht_pop),
      .o_data (ht_head_entry),
      .o_count(ht_count)
  );

  mhj_fifo #(
      .WIDTH(REC_ENTRY_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_rec_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(rec_offer),
      .o_ready(rec_buf_ready),
      .i_data (rec_in_entry),
      .o_valid(rec_head_valid),
      .i_ready(rec_pop),
      .o_data (rec_head_entry),
      .o_count(rec_count)
  );

  assign o_ht_ready  = ht_buf_ready && i_rst_n;
  assign o_rec_ready = rec_buf_ready && rec_room && i_rst_n;

  // ===========================================================================
  // Record beat as result units
  // ===========================================================================

  // Record r takes units 2r and 2r+1, low half first, so the writer lays it
  // out little-endian.
  beat_hdr_t rec_as_hdr;
  res_lane_t rec_as_lane[LANES];

  always_comb begin
    rec_as_hdr.tag  = rec_head_hdr.tag;
    rec_as_hdr.kind = KIND_MERGE;
    rec_as_hdr.last = rec_head_hdr.last;
    for (int lane = 0; lane < LANES; lane++) rec_as_lane[lane] = '0;
    for (int rec = 0; rec < LANES; rec++) begin
      for (int half = 0; half < UNITS_PER_REC; half++) begin
        rec_as_lane[(rec*UNITS_PER_REC+half)/OUT_UNITS].unit[(rec*UNITS_PER_REC+half)%OUT_UNITS] =
            rec_head[rec][half*OUT_UNIT_W+:OUT_UNIT_W];
        rec_as_lane[(rec*UNITS_PER_REC+half)/OUT_UNITS].mask[(rec*UNITS_PER_REC+half)%OUT_UNITS] =
            rec_head_hdr.mask[rec];
      end
    end
  end

  // ===========================================================================
  // Pick by rows
  // ===========================================================================

  // The balance counts hash table rows less record rows. A stalled beat keeps
  // its source, so the writer sees a stable beat.
  share_t share_r;
  share_t share_nxt;
  logic   rec_turn_r;
  logic   stall_r;
  logic   stall_pick_r;
  logic   favour_rec;
  logic   pick_rec;
  logic   taken;

  assign favour_rec  = (share_r > 0) || (share_r == 0 && rec_turn_r);
  assign pick_rec    = stall_r ? stall_pick_r : rec_head_valid && (!ht_head_valid || favour_rec);
  assign o_res_valid = ht_head_valid || rec_head_valid;
  assign taken       = o_res_valid && i_res_ready;
  assign ht_pop      = i_res_ready && !pick_rec;
  assign rec_pop     = i_res_ready && pick_rec;

  // A beat taken from the source the balance does not favour went because the
  // other head was empty when it was picked, even if that head has filled
  // during a stall since. The balance is cleared then rather than charged, so
  // it stays within one beat of either source.
  always_comb begin
    share_nxt = share_r;
    if (taken) begin
      if (pick_rec != favour_rec) share_nxt = '0;
      else if (pick_rec) share_nxt = share_r - share_t'(rec_head_rows);
      else share_nxt = share_r + share_t'(ht_head_rows);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r      <= '0;
      rec_turn_r   <= 1'b0;
      stall_r      <= 1'b0;
      stall_pick_r <= 1'b0;
    end else begin
      share_r <= share_nxt;
      if (taken) rec_turn_r <= !pick_rec;
      stall_r      <= o_res_valid && !i_res_ready;
      stall_pick_r <= pick_rec;
    end
  end

  always_comb begin
    o_res_hdr = pick_rec ? rec_as_hdr : ht_head_hdr;
    for (int lane = 0; lane < LANES; lane++) begin
      o_res_lane[lane] = pick_rec ? rec_as_lane[lane] : ht_head_lane[lane];
    end
  end

  // ===========================================================================
  // Beats held a slot
  // ===========================================================================

  // The writer holds a slot's flush until this count is zero. A beat leaves
  // the count in the edge that enters it in the writer's own count.
  held_t [SLOTS-1:0] held_r;
  held_t [SLOTS-1:0] held_nxt;
  logic  [SLOTS-1:0] idle_r;
  logic              ht_push;
  logic              rec_push;
  logic              ht_leave;
  logic              rec_leave;

  assign ht_push   = i_ht_valid && ht_buf_ready;
  assign rec_push  = rec_offer && rec_buf_ready;
  assign ht_leave  = ht_pop && ht_head_valid;
  assign rec_leave = rec_pop && rec_head_valid;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      held_nxt[slot] = held_r[slot]
          + held_t'(ht_push && i_ht_hdr.tag.slot == slot_t'(slot))
          + held_t'(rec_push && i_rec_hdr.tag.slot == slot_t'(slot))
          - held_t'(ht_leave && ht_head_hdr.tag.slot == slot_t'(slot))
          - held_t'(rec_leave && rec_head_hdr.tag.slot == slot_t'(slot));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      idle_r <= '1;
    end else begin
      held_r <= held_nxt;
      for (int slot = 0; slot < SLOTS; slot++) idle_r[slot] <= (held_nxt[slot] == '0);
    end
  end

  assign o_slot_idle = idle_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (LANES * UNITS_PER_REC > LANES * OUT_UNITS) begin : g_fit_check
    $error("a record beat does not fit a result beat");
  end

  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ht_pop && rec_pop));

  a_pick_has_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid |-> (pick_rec ? rec_head_valid : ht_head_valid));

  a_stall_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      pick_rec
  ) && (pick_rec ? $stable(
      rec_head_entry
  ) : $stable(
      ht_head_entry
  )));

  a_ht_ready_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ht_ready == (ht_count != FULL_COUNT));

  a_rec_ready_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_ready == (rec_count != FULL_COUNT && rec_room));

  a_rec_taken_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_push |-> i_slot_room[i_rec_hdr.tag.slot[SLOT_INDEX_W-1:0]]);

  a_share_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      share_r >= SHARE_LOW && share_r <= SHARE_HIGH);

  a_ht_rows_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ht_head_valid |-> ht_head_rows <= rows_t'(HT_ROWS_MAX));

  a_rec_rows_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_head_valid |-> rec_head_rows <= rows_t'(REC_ROWS_MAX));

  a_favoured_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken && !stall_r && ht_head_valid && rec_head_valid |-> pick_rec == favour_rec);

  // every buffered beat is counted in exactly one slot
  int held_total;

  always_comb begin
    held_total = 0;
    for (int slot = 0; slot < SLOTS; slot++) held_total += int'(held_r[slot]);
  end

  a_held_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_total == int'(ht_count) + int'(rec_count));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    a_idle_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_slot_idle[slot] == (held_r[slot] == '0));

    a_ht_head_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ht_head_valid && ht_head_hdr.tag.slot == slot_t'(slot) |-> !o_slot_idle[slot]);

    a_rec_head_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rec_head_valid && rec_head_hdr.tag.slot == slot_t'(slot) |-> !o_slot_idle[slot]);
  end

  a_rec_mask_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_head_valid |-> ((rec_head_hdr.mask[LANES-1:0] + 1'b1) & rec_head_hdr.mask[LANES-1:0]) == '0);
`endif

endmodule
