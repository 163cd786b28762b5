// =============================================================================
// mhj_merge_cell.sv : two-stream wide merge cell
// =============================================================================

module mhj_merge_cell #(
    parameter  int LANES  = 4,
    parameter  int DATA_W = $bits(mhj_pkg::merge_rec_t),
    localparam int STAGES = $clog2(LANES)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_hold,
    input  logic              i_a_valid,
    output logic              o_a_ready,
    output logic              o_a_room,
    input  logic [DATA_W-1:0] i_a_data   [LANES],
    input  logic              i_b_valid,
    output logic              o_b_ready,
    output logic              o_b_room,
    input  logic [DATA_W-1:0] i_b_data   [LANES],
    output logic              o_out_valid,
    input  logic              i_out_ready,
    output logic [DATA_W-1:0] o_out_data [LANES]
);

  // ===========================================================================
  // Lane queues
  // ===========================================================================

  logic [ LANES-1:0] a_valid;
  logic [ LANES-1:0] a_full;
  logic [ LANES-1:0] a_pop;
  logic [DATA_W-1:0] a_head  [LANES];
  logic [ LANES-1:0] b_valid;
  logic [ LANES-1:0] b_full;
  logic [ LANES-1:0] b_pop;
  logic [DATA_W-1:0] b_head  [LANES];
  logic              a_push;
  logic              b_push;
  logic              blocked;

  // Every port is closed in the clear cycle and while the tree below is
  // still clearing, so no beat of the old group enters a cleared cell.
  assign blocked = i_clear || i_hold;

  // A lane queue takes a record while a pop of the same cycle frees its
  // tail, so ready depends on this cell's compares but never on i_out_ready.
  // Room is the same test on the queue state alone, for a source that must
  // decide from flops.
  assign o_a_ready = i_rst_n && !blocked && &(~a_full | a_pop);
  assign o_b_ready = i_rst_n && !blocked && &(~b_full | b_pop);
  assign o_a_room  = &(~a_full);
  assign o_b_room  = &(~b_full);
  assign a_push    = i_a_valid && o_a_ready;
  assign b_push    = i_b_valid && o_b_ready;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_queue
    mhj_merge_cell_queue #(
        .DATA_W(DATA_W)
    ) u_a_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (a_push),
        .i_data (i_a_data[lane]),
        .i_pop  (a_pop[lane]),
        .o_valid(a_valid[lane]),
        .o_full (a_full[lane]),
        .o_head (a_head[lane])
    );

    mhj_merge_cell_queue #(
        .DATA_W(DATA_W)
    ) u_b_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_push (b_push),
        .i_data (i_b_data[lane]),
        .i_pop  (b_pop[lane]),
        .o_valid(b_valid[lane]),
        .o_full (b_full[lane]),
        .o_head (b_head[lane])
    );
  end

  // ===========================================================================
  // Lane compare and bitonic merger
  // ===========================================================================

  // Beats are packed vectors on purpose, so synthesis never infers a RAM.
  typedef logic [LANES-1:0][DATA_W-1:0] beat_t;

  // Lane i takes the smaller of A queue i and B queue LANES-1-i. Both heads
  // rotate by the same count in opposite directions, so the lanes always
  // hold the LANES smallest records left, as a rotated bitonic sequence,
  // which the half-cleaners sort in the same cycle.
  logic              skid_valid_r;
  logic              out_valid_r;
  beat_t             out_r;
  logic              advance;
  logic              step;
  logic  [LANES-1:0] take_a;
  beat_t             pick;
  beat_t             merged;

  assign advance = !skid_valid_r;
  assign step    = advance && &a_valid && &b_valid;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_compare
    assign take_a[lane] = (a_head[lane] <= b_head[LANES-1-lane]);
    assign pick[lane] = take_a[lane] ? a_head[lane] : b_head[LANES-1-lane];
    assign a_pop[lane] = step && take_a[lane];
    assign b_pop[LANES-1-lane] = step && !take_a[lane];
  end

  // stage s compares lanes LANES >> s apart
  always_comb begin
    merged = pick;
    for (int stage = 1; stage <= STAGES; stage++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if ((lane & (LANES >> stage)) == 0) begin
          if (merged[lane] > merged[lane+(LANES>>stage)]) begin
            {merged[lane], merged[lane+(LANES>>stage)]} = {
              merged[lane+(LANES>>stage)], merged[lane]
            };
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) out_valid_r <= 1'b0;
    else if (advance) out_valid_r <= step;
  end

  always_ff @(posedge i_clk) begin
    if (step) out_r <= merged;
  end

  // ===========================================================================
  // Output skid
  // ===========================================================================

  // The merger stalls on the registered skid flag, so i_out_ready reaches
  // only the skid and never the lane compares of this cell.
  beat_t skid_r;
  beat_t out_beat;
  logic  out_taken;

  assign o_out_valid = i_rst_n && !blocked && (skid_valid_r || out_valid_r);
  assign out_beat    = skid_valid_r ? skid_r : out_r;
  assign out_taken   = i_out_ready && !blocked;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    assign o_out_data[lane] = out_beat[lane];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) skid_valid_r <= 1'b0;
    else if (skid_valid_r) skid_valid_r <= !out_taken;
    else skid_valid_r <= out_valid_r && !out_taken;
  end

  always_ff @(posedge i_clk) begin
    if (!skid_valid_r) skid_r <= out_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int COUNT_W = 40;
  localparam logic [DATA_W-1:0] SENTINEL = '1;

  typedef logic [COUNT_W-1:0] count_t;

  logic                out_fire;
  logic                seen_out_r;
  logic   [DATA_W-1:0] last_out_r;
  count_t              in_total_r;
  count_t              out_total_r;
  count_t              in_real_r;
  count_t              out_real_r;
  count_t              held_total;
  count_t              held_real;

  beat_t               in_a_beat;
  beat_t               in_b_beat;

  assign out_fire = o_out_valid && i_out_ready;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_in_beat
    assign in_a_beat[lane] = i_a_data[lane];
    assign in_b_beat[lane] = i_b_data[lane];
  end

  function automatic count_t count_real(beat_t data);
    count_t count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (data[lane] != SENTINEL) count = count + 1'b1;
    end
    return count;
  endfunction

  // records held inside the cell, from its own state
  logic [1:0] queue_real[2][LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_held
    assign queue_real[0][lane] = 2'(a_valid[lane] && (g_queue[lane].u_a_queue.head_r != SENTINEL))
        + 2'(a_full[lane] && (g_queue[lane].u_a_queue.tail_r != SENTINEL));
    assign queue_real[1][lane] = 2'(b_valid[lane] && (g_queue[lane].u_b_queue.head_r != SENTINEL))
        + 2'(b_full[lane] && (g_queue[lane].u_b_queue.tail_r != SENTINEL));
  end

  always_comb begin
    held_total = '0;
    held_real  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      held_total = held_total + count_t'(a_valid[lane]) + count_t'(a_full[lane])
                   + count_t'(b_valid[lane]) + count_t'(b_full[lane]);
      held_real = held_real + count_t'(queue_real[0][lane]) + count_t'(queue_real[1][lane]);
    end
    if (out_valid_r) begin
      held_total = held_total + count_t'(LANES);
      held_real  = held_real + count_real(out_r);
    end
    if (skid_valid_r) begin
      held_total = held_total + count_t'(LANES);
      held_real  = held_real + count_real(skid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      in_total_r  <= '0;
      out_total_r <= '0;
      in_real_r   <= '0;
      out_real_r  <= '0;
      seen_out_r  <= 1'b0;
    end else begin
      in_total_r <= in_total_r + (a_push ? count_t'(LANES) : '0) + (b_push ? count_t'(LANES) : '0);
      in_real_r <= in_real_r + (a_push ? count_real(
          in_a_beat
      ) : '0) + (b_push ? count_real(
          in_b_beat
      ) : '0);
      if (out_fire) begin
        out_total_r <= out_total_r + count_t'(LANES);
        out_real_r  <= out_real_r + count_real(out_beat);
        seen_out_r  <= 1'b1;
        last_out_r  <= o_out_data[LANES-1];
      end
    end
  end

  // verilog_format: off
  a_count_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      in_total_r - out_total_r == held_total);

  a_count_real :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      in_real_r - out_real_r == held_real);

  a_out_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_out_valid && seen_out_r |-> o_out_data[0] >= last_out_r);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_out_valid && !i_out_ready |=> i_clear || (o_out_valid && $stable(out_beat)));

  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_total <= count_t'(6 * LANES));

  a_hold_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold |-> $past(i_clear || i_hold));

  a_step_needs_heads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (|a_pop || |b_pop) |-> &a_valid && &b_valid);
  // verilog_format: on

  for (genvar lane = 0; lane + 1 < LANES; lane++) begin : g_assert_lane
    // verilog_format: off
    a_out_lanes_ordered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        o_out_valid |-> o_out_data[lane] <= o_out_data[lane+1]);

    a_in_a_ordered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        i_a_valid |-> i_a_data[lane] <= i_a_data[lane+1]);

    a_in_b_ordered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        i_b_valid |-> i_b_data[lane] <= i_b_data[lane+1]);
    // verilog_format: on
  end
`endif

endmodule
