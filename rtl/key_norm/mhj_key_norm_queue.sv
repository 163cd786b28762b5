// =============================================================================
// mhj_key_norm_queue.sv : destination input queue with credit return
// =============================================================================

module mhj_key_norm_queue
  import mhj_pkg::*;
#(
    parameter  build_e BUILD = BUILD_LARGE,
    parameter  int     DEPTH = DEST_CREDITS,
    localparam int     LANES = num_lanes(BUILD),
    localparam int     SLOTS = num_slots(BUILD)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // beats from the key normalizer, covered by credits
    input  logic                    i_valid,
    input  beat_hdr_t               i_hdr,
    input  norm_lane_t              i_lane      [LANES],
    // destination
    output logic                    o_valid,
    input  logic                    i_ready,
    output beat_hdr_t               o_hdr,
    output norm_lane_t              o_lane      [LANES],
    // credits and slot state
    output logic        [SLOTS-1:0] o_credit,
    input  slot_state_t             i_slot_state[SLOTS],
    output logic        [SLOTS-1:0] o_slot_idle
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int BEAT_W = $bits(beat_hdr_t) + LANES * $bits(norm_lane_t);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // Slot numbers past SLOTS-1 never occur, so the small build drops the top bit.
  /* verilator lint_off UNUSEDSIGNAL */  // top slot bit unused on the small build
  function automatic logic [SLOT_IDX_W-1:0] slot_index(slot_t slot);
    return SLOT_IDX_W'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic       [ BEAT_W-1:0] in_data;
  logic       [ BEAT_W-1:0] head_data;
  logic                     head_valid;
  logic                     head_live;
  logic                     pop;
  logic                     push;
  logic                     room;
  logic       [COUNT_W-1:0] count;
  beat_hdr_t                head_hdr;
  norm_lane_t               head_lane  [LANES];

  assign push = i_valid && i_rst_n;

  always_comb begin
    in_data = '0;
    in_data[BEAT_W-1-:$bits(beat_hdr_t)] = i_hdr;
    for (int lane = 0; lane < LANES; lane++) begin
      in_data[lane*$bits(norm_lane_t)+:$bits(norm_lane_t)] = i_lane[lane];
    end
  end

  mhj_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(push),
      .o_ready(room),
      .i_data (in_data),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (head_data),
      .o_count(count)
  );

  always_comb begin
    head_hdr = head_data[BEAT_W-1-:$bits(beat_hdr_t)];
    for (int lane = 0; lane < LANES; lane++) begin
      head_lane[lane] = head_data[lane*$bits(norm_lane_t)+:$bits(norm_lane_t)];
    end
  end

  // ===========================================================================
  // Head
  // ===========================================================================

  // A head of an ended job leaves at once, whatever the destination's ready.
  // A head already offered stays offered until taken, because the handshake
  // must not be withdrawn, and the destination drops it.
  logic shown_r;

  assign head_live = beat_live(i_slot_state[slot_index(head_hdr.tag.slot)], head_hdr.tag.epoch);
  assign o_valid   = head_valid && (head_live || shown_r);
  assign o_hdr     = head_hdr;
  assign o_lane    = head_lane;
  assign pop       = o_valid ? i_ready : head_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shown_r <= 1'b0;
    else shown_r <= o_valid && !i_ready;
  end

  // ===========================================================================
  // Credit return
  // ===========================================================================

  logic [SLOTS-1:0] credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        credit_r[slot] <= pop && int'(slot_index(head_hdr.tag.slot)) == slot;
      end
    end
  end

  assign o_credit = credit_r;

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  logic [SLOTS-1:0][COUNT_W-1:0] slot_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_count_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_count_r[slot] <=
            slot_count_r[slot] + COUNT_W'(push && int'(slot_index(i_hdr.tag.slot)) == slot) -
            COUNT_W'(pop && int'(slot_index(head_hdr.tag.slot)) == slot);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) o_slot_idle[slot] = (slot_count_r[slot] == '0);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // credits keep the queue from filling past its depth
  a_credit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> room);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_hdr
  ));

  logic [COUNT_W+1:0] slot_total;

  always_comb begin
    slot_total = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_total = slot_total + (COUNT_W + 2)'(slot_count_r[slot]);
    end
  end

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_total == (COUNT_W + 2)'(count));
`endif

endmodule
