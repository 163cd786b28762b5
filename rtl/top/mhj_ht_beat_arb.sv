// =============================================================================
// mhj_ht_beat_arb.sv : normalizer and partition reader beats into the table
// =============================================================================

module mhj_ht_beat_arb #(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              LANES = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // key normalizer
    input  logic                             i_norm_valid,
    output logic                             o_norm_ready,
    input  mhj_pkg::beat_hdr_t               i_norm_hdr,
    input  mhj_pkg::norm_lane_t              i_norm_lane [LANES],
    // partition reader
    input  logic                             i_read_valid,
    output logic                             o_read_ready,
    input  mhj_pkg::beat_hdr_t               i_read_hdr,
    input  mhj_pkg::norm_lane_t              i_read_lane [LANES],
    // hash table
    output logic                             o_beat_valid,
    input  logic                             i_beat_ready,
    output mhj_pkg::beat_hdr_t               o_beat_hdr,
    output mhj_pkg::norm_lane_t              o_beat_lane [LANES],
    input  logic                 [SLOTS-1:0] i_slot_open,
    input  mhj_pkg::slot_state_t             i_slot_state[SLOTS],
    input  logic                 [SLOTS-1:0] i_slot_clear,
    // job end
    output logic                 [SLOTS-1:0] o_slot_idle
);

  // ===========================================================================
  // Pick
  // ===========================================================================

  // A source's beat may be chosen while the table has walk places for its
  // slot, or when its job has ended and the table will drop it. The flag
  // covers the beat in the output register as well, so the chosen beat is
  // taken once the window has room.
  function automatic logic beat_ok(logic [SLOTS-1:0] open, mhj_pkg::slot_state_t state[SLOTS],
                                   logic [SLOTS-1:0] clear, mhj_pkg::job_tag_t tag);
    logic result;
    result = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tag.slot == mhj_pkg::slot_t'(slot)) begin
        result = open[slot] || !mhj_pkg::beat_live(state[slot], tag.epoch) || clear[slot];
      end
    end
    return result;
  endfunction

  // Whole beats alternate while both sources have one. Each beat carries its
  // own tag, so streams of different jobs may interleave freely.
  logic load;
  logic norm_ok;
  logic read_ok;
  logic pick_read;
  logic read_last_r;

  assign norm_ok = i_norm_valid && beat_ok(i_slot_open, i_slot_state, i_slot_clear, i_norm_hdr.tag);
  assign read_ok = i_read_valid && beat_ok(i_slot_open, i_slot_state, i_slot_clear, i_read_hdr.tag);
  assign load = i_rst_n && (!o_beat_valid || i_beat_ready);
  assign pick_read = read_ok && (!norm_ok || !read_last_r);
  assign o_norm_ready = load && norm_ok && !pick_read;
  assign o_read_ready = load && pick_read;

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
      read_last_r  <= 1'b0;
    end else if (load) begin
      o_beat_valid <= norm_ok || read_ok;
      if (norm_ok || read_ok) read_last_r <= pick_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      o_beat_hdr  <= pick_read ? i_read_hdr : i_norm_hdr;
      o_beat_lane <= pick_read ? i_read_lane : i_norm_lane;
    end
  end

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  // The output beat belongs to neither neighbour until the table takes it.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !(o_beat_valid && o_beat_hdr.tag.slot == mhj_pkg::slot_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat_hdr
  ));

  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_norm_valid && o_norm_ready) && (i_read_valid && o_read_ready)));

  // The normalizer's queue offers a beat only of an open slot and a live job,
  // and withdraws a refused beat only once that no longer holds.
  function automatic logic beat_open(logic [SLOTS-1:0] open, mhj_pkg::slot_state_t state[SLOTS],
                                     mhj_pkg::job_tag_t tag);
    logic result;
    result = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tag.slot == mhj_pkg::slot_t'(slot)) begin
        result = open[slot] && mhj_pkg::beat_live(state[slot], tag.epoch);
      end
    end
    return result;
  endfunction

  a_norm_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_norm_valid |-> beat_open(i_slot_open, i_slot_state, i_norm_hdr.tag));

  a_norm_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_norm_valid && !o_norm_ready |=> $stable(
      i_norm_hdr
  ) && (i_norm_valid || !beat_open(
      i_slot_open, i_slot_state, i_norm_hdr.tag
  )));

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && !o_read_ready |=> i_read_valid && $stable(
      i_read_hdr
  ));
`endif

endmodule
