// =============================================================================
// mhj_merge_net.sv : balanced tree of wide merge cells
// =============================================================================

module mhj_merge_net #(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              LANES = mhj_pkg::num_lanes(BUILD),
    localparam int              WAYS  = mhj_pkg::merge_ways(BUILD)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                [WAYS-1:0] i_leaf_valid,
    output logic                [WAYS-1:0] o_leaf_ready,
    output logic                [WAYS-1:0] o_leaf_room,
    input  mhj_pkg::merge_rec_t            i_leaf_rec  [ WAYS][LANES],
    output logic                           o_out_valid,
    input  logic                           i_out_ready,
    output mhj_pkg::merge_rec_t            o_out_rec   [LANES],
    output logic                           o_clearing
);

  // ===========================================================================
  // Streams in heap order
  // ===========================================================================

  // Stream 1 is the root, stream n is fed by streams 2n and 2n+1, and leaf j
  // is stream WAYS + j.
  localparam int STREAMS = 2 * WAYS;
  localparam int DATA_W = $bits(mhj_pkg::merge_rec_t);
  localparam int LEVELS = $clog2(WAYS);
  localparam int HOLD_W = $clog2(LEVELS + 1);

  logic [STREAMS-1:1] stream_valid;
  logic [STREAMS-1:1] stream_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // cells pass beats on ready, only leaf room is read
  logic [STREAMS-1:2] stream_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ DATA_W-1:0] stream_data  [1:STREAMS-1][LANES];

  for (genvar leaf = 0; leaf < WAYS; leaf++) begin : g_leaf
    assign stream_valid[WAYS+leaf] = i_leaf_valid[leaf];
    assign o_leaf_ready[leaf]      = stream_ready[WAYS+leaf];
    assign o_leaf_room[leaf]       = stream_room[WAYS+leaf];
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign stream_data[WAYS+leaf][lane] = i_leaf_rec[leaf][lane];
    end
  end

  // ===========================================================================
  // Clear, a level a cycle
  // ===========================================================================

  // Each cell registers the clear of its parent, so no register drives more
  // than one cell and its two children. A cleared cell then holds its ports
  // closed until the leaf level has cleared, which is LEVELS - 1 - level
  // cycles later.
  logic [  WAYS-1:1] clear_r;
  logic [  WAYS-1:1] hold;
  logic [LEVELS-1:0] level_clear_r;

  for (genvar node = 1; node < WAYS; node++) begin : g_clear
    localparam int LEVEL = $clog2(node + 1) - 1;
    localparam logic [HOLD_W-1:0] HOLD_CYCLES = HOLD_W'(LEVELS - 1 - LEVEL);

    logic [HOLD_W-1:0] hold_left_r;

    logic parent_clear;

    if (node == 1) begin : g_top
      assign parent_clear = i_clear;
    end else begin : g_below
      assign parent_clear = clear_r[node/2];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) clear_r[node] <= 1'b0;
      else clear_r[node] <= parent_clear;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) hold_left_r <= '0;
      else if (clear_r[node]) hold_left_r <= HOLD_CYCLES;
      else if (hold_left_r != '0) hold_left_r <= hold_left_r - 1'b1;
    end

    assign hold[node] = (hold_left_r != '0);
  end

  // The same clear as one flag a level tells the tree when the leaves are done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) level_clear_r <= '0;
    else level_clear_r <= {level_clear_r[LEVELS-2:0], i_clear};
  end

  assign o_clearing = |level_clear_r;

  // ===========================================================================
  // Cells
  // ===========================================================================

  for (genvar node = 1; node < WAYS; node++) begin : g_cell
    mhj_merge_cell #(
        .LANES (LANES),
        .DATA_W(DATA_W)
    ) u_cell (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (clear_r[node]),
        .i_hold     (hold[node]),
        .i_a_valid  (stream_valid[2*node]),
        .o_a_ready  (stream_ready[2*node]),
        .o_a_room   (stream_room[2*node]),
        .i_a_data   (stream_data[2*node]),
        .i_b_valid  (stream_valid[2*node+1]),
        .o_b_ready  (stream_ready[2*node+1]),
        .o_b_room   (stream_room[2*node+1]),
        .i_b_data   (stream_data[2*node+1]),
        .o_out_valid(stream_valid[node]),
        .i_out_ready(stream_ready[node]),
        .o_out_data (stream_data[node])
    );
  end

  // ===========================================================================
  // Root
  // ===========================================================================

  assign stream_ready[1] = i_out_ready;
  assign o_out_valid     = stream_valid[1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_root
    assign o_out_rec[lane] = stream_data[1][lane];
  end

endmodule
