// =============================================================================
// mhj_ht_beat_arb.sv : normalizer and partition reader beats into the table
// =============================================================================

module mhj_ht_beat_arb #(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              LANES = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // key normalizer
    input  logic                            i_norm_valid,
    output logic                            o_norm_ready,
    input  mhj_pkg::beat_hdr_t              i_norm_hdr,
    input  mhj_pkg::norm_lane_t             i_norm_lane [LANES],
    // partition reader
    input  logic                            i_read_valid,
    output logic                            o_read_ready,
    input  mhj_pkg::beat_hdr_t              i_read_hdr,
    input  mhj_pkg::norm_lane_t             i_read_lane [LANES],
    // hash table
    output logic                            o_beat_valid,
    input  logic                            i_beat_ready,
    output mhj_pkg::beat_hdr_t              o_beat_hdr,
    output mhj_pkg::norm_lane_t             o_beat_lane [LANES],
    // job end
    output logic                [SLOTS-1:0] o_slot_idle
);

  // ===========================================================================
  // Pick
  // ===========================================================================

  // Whole beats alternate while both sources have one. Each beat carries its
  // own tag, so streams of different jobs may interleave freely.
  logic load;
  logic pick_read;
  logic read_last_r;

  assign load         = i_rst_n && (!o_beat_valid || i_beat_ready);
  assign pick_read    = i_read_valid && (!i_norm_valid || !read_last_r);
  assign o_norm_ready = load && !pick_read;
  assign o_read_ready = load && pick_read;

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
      read_last_r  <= 1'b0;
    end else if (load) begin
      o_beat_valid <= i_norm_valid || i_read_valid;
      if (i_norm_valid || i_read_valid) read_last_r <= pick_read;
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

  a_norm_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_norm_valid && !o_norm_ready |=> i_norm_valid && $stable(
      i_norm_hdr
  ));

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && !o_read_ready |=> i_read_valid && $stable(
      i_read_hdr
  ));
`endif

endmodule
