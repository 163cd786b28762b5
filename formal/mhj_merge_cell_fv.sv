// =============================================================================
// mhj_merge_cell_fv.sv : formal harness of the merge cell
// =============================================================================

module mhj_merge_cell_fv #(
    parameter int LANES  = 2,
    parameter int DATA_W = 3
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_clear,
    input logic                          i_hold,
    input logic                          i_a_valid,
    input logic [ LANES-1:0][DATA_W-1:0] i_a_data,
    input logic                          i_b_valid,
    input logic [ LANES-1:0][DATA_W-1:0] i_b_data,
    input logic                          i_out_ready,
    input logic [DATA_W-1:0]             i_value
);

  // ===========================================================================
  // Cell under proof
  // ===========================================================================

  localparam int COUNT_W = 6;
  localparam int ROT_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int SLOTS = 2 * LANES;

  // rotation counters wrap by themselves only for a power of two
  if (LANES < 2 || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("the harness needs LANES a power of two, at least 2");
  end

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ROT_W-1:0] rot_t;

  logic  a_ready;
  logic  b_ready;
  logic  a_room;
  logic  b_room;
  logic  out_valid;
  data_t a_data   [LANES];
  data_t b_data   [LANES];
  data_t out_data [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_unpack
    assign a_data[lane] = i_a_data[lane];
    assign b_data[lane] = i_b_data[lane];
  end

  mhj_merge_cell #(
      .LANES (LANES),
      .DATA_W(DATA_W)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_hold     (i_hold),
      .i_a_valid  (i_a_valid),
      .o_a_ready  (a_ready),
      .o_a_room   (a_room),
      .i_a_data   (a_data),
      .i_b_valid  (i_b_valid),
      .o_b_ready  (b_ready),
      .o_b_room   (b_room),
      .i_b_data   (b_data),
      .o_out_valid(out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (out_data)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset comes first, the tracked value never changes, each input offers
  // only beats that are sorted and continue its earlier beats, and the hold
  // only follows a clear, as the network drives it.
  logic  first_r = 1'b1;
  logic  reset_seen_r = 1'b0;
  logic  hold_allowed_r;
  data_t value_r;
  logic  a_seen_r;
  logic  b_seen_r;
  data_t a_last_r;
  data_t b_last_r;
  logic  a_fire;
  logic  b_fire;
  logic  out_fire;
  logic  checking;

  assign a_fire   = i_a_valid && a_ready;
  assign b_fire   = i_b_valid && b_ready;
  assign out_fire = out_valid && i_out_ready;
  assign checking = reset_seen_r && i_rst_n && !i_clear;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    value_r <= i_value;
    hold_allowed_r <= i_rst_n && (i_clear || i_hold);
    if (!i_rst_n) reset_seen_r <= 1'b1;
    if (!i_rst_n || i_clear) begin
      a_seen_r <= 1'b0;
      b_seen_r <= 1'b0;
    end else begin
      if (a_fire) begin
        a_seen_r <= 1'b1;
        a_last_r <= i_a_data[LANES-1];
      end
      if (b_fire) begin
        b_seen_r <= 1'b1;
        b_last_r <= i_b_data[LANES-1];
      end
    end
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (!first_r) assume (i_value == value_r);
    if (first_r || !hold_allowed_r) assume (!i_hold);
    for (int lane = 0; lane + 1 < LANES; lane++) begin
      if (i_a_valid) assume (i_a_data[lane] <= i_a_data[lane+1]);
      if (i_b_valid) assume (i_b_data[lane] <= i_b_data[lane+1]);
    end
    if (i_a_valid && a_seen_r) assume (i_a_data[0] >= a_last_r);
    if (i_b_valid && b_seen_r) assume (i_b_data[0] >= b_last_r);
  end

  // ===========================================================================
  // Cell state
  // ===========================================================================

  // queue entries, lane queue by lane queue
  data_t       a_head [LANES];
  data_t       a_tail [LANES];
  data_t       b_head [LANES];
  data_t       b_tail [LANES];
  logic  [1:0] a_count[LANES];
  logic  [1:0] b_count[LANES];
  logic        a_pop  [LANES];
  logic        b_pop  [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_queue_state
    assign a_head[lane]  = u_dut.g_queue[lane].u_a_queue.head_r;
    assign a_tail[lane]  = u_dut.g_queue[lane].u_a_queue.tail_r;
    assign a_count[lane] = u_dut.g_queue[lane].u_a_queue.count_r;
    assign b_head[lane]  = u_dut.g_queue[lane].u_b_queue.head_r;
    assign b_tail[lane]  = u_dut.g_queue[lane].u_b_queue.tail_r;
    assign b_count[lane] = u_dut.g_queue[lane].u_b_queue.count_r;
    assign a_pop[lane]   = u_dut.a_pop[lane];
    assign b_pop[lane]   = u_dut.b_pop[lane];
  end

  // skid and output beat, oldest first
  localparam int BEATS = 2;

  data_t beat      [BEATS] [LANES];
  logic  beat_valid[BEATS];

  always_comb begin
    beat_valid[0] = u_dut.skid_valid_r;
    beat_valid[1] = u_dut.out_valid_r;
    for (int lane = 0; lane < LANES; lane++) begin
      beat[0][lane] = u_dut.skid_r[lane];
      beat[1][lane] = u_dut.out_r[lane];
    end
  end

  // ===========================================================================
  // Tracked value
  // ===========================================================================

  function automatic count_t beat_matches(data_t data[LANES], data_t value);
    count_t count = '0;
    for (int lane = 0; lane < LANES; lane++) count = count + count_t'(data[lane] == value);
    return count;
  endfunction

  // copies of the tracked value inside the cell
  count_t held;

  always_comb begin
    held = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      held = held + count_t'(a_count[lane] != 2'd0 && a_head[lane] == i_value);
      held = held + count_t'(a_count[lane] == 2'd2 && a_tail[lane] == i_value);
      held = held + count_t'(b_count[lane] != 2'd0 && b_head[lane] == i_value);
      held = held + count_t'(b_count[lane] == 2'd2 && b_tail[lane] == i_value);
    end
    for (int index = 0; index < BEATS; index++) begin
      if (beat_valid[index]) held = held + beat_matches(beat[index], i_value);
    end
  end

  // records of the tracked value taken in less those given out, modulo 64
  count_t balance_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      balance_r <= '0;
    end else begin
      balance_r <= balance_r + (a_fire ? beat_matches(a_data, i_value) : '0) +
          (b_fire ? beat_matches(b_data, i_value) : '0) -
          (out_fire ? beat_matches(out_data, i_value) : '0);
    end
  end

  // ===========================================================================
  // Queue rotation
  // ===========================================================================

  // The next A record to leave sits in lane queue a_rot_r, the one after it
  // in the next lane queue, wrapping to the tails; B likewise. Both count
  // pops modulo LANES, so they always sum to zero.
  rot_t a_rot_r;
  rot_t b_rot_r;
  rot_t a_pops;
  rot_t b_pops;

  always_comb begin
    a_pops = '0;
    b_pops = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      a_pops = a_pops + rot_t'(a_pop[lane]);
      b_pops = b_pops + rot_t'(b_pop[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_rot_r <= '0;
      b_rot_r <= '0;
    end else begin
      a_rot_r <= a_rot_r + a_pops;
      b_rot_r <= b_rot_r + b_pops;
    end
  end

  // queue entries in stream order
  data_t a_slot      [SLOTS];
  data_t b_slot      [SLOTS];
  logic  a_slot_valid[SLOTS];
  logic  b_slot_valid[SLOTS];

  always_comb begin
    for (int pos = 0; pos < LANES; pos++) begin
      rot_t a_lane;
      rot_t b_lane;
      a_lane                  = rot_t'(pos) + a_rot_r;
      b_lane                  = rot_t'(pos) + b_rot_r;
      a_slot[pos]             = a_head[a_lane];
      a_slot_valid[pos]       = (a_count[a_lane] != 2'd0);
      a_slot[LANES+pos]       = a_tail[a_lane];
      a_slot_valid[LANES+pos] = (a_count[a_lane] == 2'd2);
      b_slot[pos]             = b_head[b_lane];
      b_slot_valid[pos]       = (b_count[b_lane] != 2'd0);
      b_slot[LANES+pos]       = b_tail[b_lane];
      b_slot_valid[LANES+pos] = (b_count[b_lane] == 2'd2);
    end
  end

  // entries form a sorted prefix of the stream order, none above the last taken
  logic queues_ok;

  // Inputs arrive in whole beats, so entries held plus pops end on a beat
  // boundary.
  rot_t a_held_mod;
  rot_t b_held_mod;

  always_comb begin
    queues_ok  = (rot_t'(a_rot_r + b_rot_r) == '0);
    a_held_mod = a_rot_r;
    b_held_mod = b_rot_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (a_count[lane] == 2'd3 || b_count[lane] == 2'd3) queues_ok = 1'b0;
      a_held_mod = a_held_mod + rot_t'(a_count[lane]);
      b_held_mod = b_held_mod + rot_t'(b_count[lane]);
    end
    if (LANES > 1 && (a_held_mod != '0 || b_held_mod != '0)) queues_ok = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot + 1 < SLOTS) begin
        if (a_slot_valid[slot+1] && !a_slot_valid[slot]) queues_ok = 1'b0;
        if (b_slot_valid[slot+1] && !b_slot_valid[slot]) queues_ok = 1'b0;
        if (a_slot_valid[slot+1] && a_slot[slot] > a_slot[slot+1]) queues_ok = 1'b0;
        if (b_slot_valid[slot+1] && b_slot[slot] > b_slot[slot+1]) queues_ok = 1'b0;
      end
      if (a_slot_valid[slot] && (!a_seen_r || a_slot[slot] > a_last_r)) queues_ok = 1'b0;
      if (b_slot_valid[slot] && (!b_seen_r || b_slot[slot] > b_last_r)) queues_ok = 1'b0;
    end
  end

  // ===========================================================================
  // Order and handshake
  // ===========================================================================

  logic  out_seen_r;
  data_t out_last_r;
  logic  out_held_r;
  data_t out_prev_r [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_seen_r <= 1'b0;
      out_held_r <= 1'b0;
    end else begin
      out_held_r <= out_valid && !i_out_ready;
      out_prev_r <= out_data;
      if (out_fire) begin
        out_seen_r <= 1'b1;
        out_last_r <= out_data[LANES-1];
      end
    end
  end

  // ===========================================================================
  // Merger contents
  // ===========================================================================

  function automatic logic is_sorted(data_t data[LANES]);
    logic sorted;
    sorted = 1'b1;
    for (int lane = 0; lane + 1 < LANES; lane++) begin
      if (data[lane] > data[lane+1]) sorted = 1'b0;
    end
    return sorted;
  endfunction

  // Every beat held is sorted, and bounded by the older beat below it and by
  // every queue entry and the last input records above it.
  logic merger_seen_ok;
  logic merger_sorted_ok;
  logic merger_out_ok;
  logic merger_input_ok;
  logic merger_beats_ok;

  // records given out never exceed what is still to come
  logic out_bound_ok;

  always_comb begin
    out_bound_ok = !out_seen_r || (a_seen_r && b_seen_r && out_last_r <= a_last_r
                                   && out_last_r <= b_last_r);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (out_seen_r && a_slot_valid[slot] && a_slot[slot] < out_last_r) out_bound_ok = 1'b0;
      if (out_seen_r && b_slot_valid[slot] && b_slot[slot] < out_last_r) out_bound_ok = 1'b0;
    end
  end

  always_comb begin
    merger_seen_ok   = 1'b1;
    merger_sorted_ok = 1'b1;
    merger_out_ok    = 1'b1;
    merger_input_ok  = 1'b1;
    merger_beats_ok  = 1'b1;
    for (int index = 0; index < BEATS; index++) begin
      if (beat_valid[index]) begin
        if (!a_seen_r || !b_seen_r) merger_seen_ok = 1'b0;
        if (!is_sorted(beat[index])) merger_sorted_ok = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_seen_r && beat[index][lane] < out_last_r) merger_out_ok = 1'b0;
          if (beat[index][lane] > a_last_r || beat[index][lane] > b_last_r) merger_input_ok = 1'b0;
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (a_slot_valid[slot] && beat[index][lane] > a_slot[slot]) merger_input_ok = 1'b0;
            if (b_slot_valid[slot] && beat[index][lane] > b_slot[slot]) merger_input_ok = 1'b0;
          end
          for (int later = index + 1; later < BEATS; later++) begin
            for (int other = 0; other < LANES; other++) begin
              if (beat_valid[later] && beat[index][lane] > beat[later][other])
                merger_beats_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (checking) begin
      p_balance : assert (balance_r == held);
      p_queues : assert (queues_ok);
      p_out_bound : assert (out_bound_ok);
      p_merger_seen : assert (merger_seen_ok);
      p_merger_sorted : assert (merger_sorted_ok);
      p_merger_out : assert (merger_out_ok);
      p_merger_input : assert (merger_input_ok);
      p_merger_beats : assert (merger_beats_ok);
      if (out_valid && out_seen_r) p_after_last : assert (out_data[0] >= out_last_r);
      if (out_held_r) p_held_valid : assert (out_valid);
      if (!i_hold) p_a_room : assert (!a_room || a_ready);
      if (!i_hold) p_b_room : assert (!b_room || b_ready);
    end
  end

  // reachability: two different records leave in one beat after a stall
  always_ff @(posedge i_clk) begin
    if (checking)
      c_merged : cover (out_fire && out_held_r && out_seen_r && out_data[0] != out_data[LANES-1]);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    always_ff @(posedge i_clk) begin
      if (checking && out_held_r) p_held_data : assert (out_data[lane] == out_prev_r[lane]);
      if (checking && out_valid && lane + 1 < LANES)
        p_lanes_ordered : assert (out_data[lane] <= out_data[(lane+1)%LANES]);
    end
  end

endmodule
