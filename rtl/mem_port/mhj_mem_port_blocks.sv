// =============================================================================
// mhj_mem_port_blocks.sv : reorder buffer block free list
// =============================================================================

module mhj_mem_port_blocks #(
    parameter  int BLOCKS   = 128,
    parameter  int MAX_TAKE = 8,
    localparam int BLOCK_W  = $clog2(BLOCKS),
    localparam int TAKE_W   = $clog2(MAX_TAKE + 1)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // blocks ready to hand out, oldest first
    output logic [  TAKE_W-1:0]              o_avail,
    output logic [MAX_TAKE-1:0][BLOCK_W-1:0] o_blocks,
    output logic                             o_refill,
    input  logic                             i_take_valid,
    input  logic [  TAKE_W-1:0]              i_take_count,
    // block return
    input  logic                             i_free_valid,
    input  logic [ BLOCK_W-1:0]              i_free_block
);

  localparam int PTR_W = $clog2(MAX_TAKE);
  localparam int HWM_W = BLOCK_W + 1;
  localparam int RET_COUNT_W = $clog2(BLOCKS + 1);

  if ((1 << PTR_W) != MAX_TAKE) begin : g_take_check
    $error("mhj_mem_port_blocks needs a power-of-two MAX_TAKE");
  end

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [TAKE_W-1:0] take_t;

  // ===========================================================================
  // Returned blocks and blocks never used
  // ===========================================================================

  // Blocks above the high-water mark have never been handed out, so reset
  // needs no sweep to fill the free list.
  logic                     ret_valid;
  logic                     ret_room;
  block_t                   ret_block;
  logic                     ret_pop;
  logic   [      HWM_W-1:0] hwm_r;
  logic                     fresh;
  logic                     refill;
  block_t                   refill_block;

  /* verilator lint_off UNUSEDSIGNAL */  // every block is returned at most once
  logic   [RET_COUNT_W-1:0] ret_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mhj_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(BLOCKS)
  ) u_returned (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_free_valid),
      .o_ready(ret_room),
      .i_data (i_free_block),
      .o_valid(ret_valid),
      .i_ready(ret_pop),
      .o_data (ret_block),
      .o_count(ret_count)
  );

  // ===========================================================================
  // Prefetch ring
  // ===========================================================================

  block_t ring_r   [MAX_TAKE];
  ptr_t   rd_ptr_r;
  ptr_t   wr_ptr_r;
  take_t  count_r;

  assign fresh        = int'(hwm_r) < BLOCKS;
  assign refill       = int'(count_r) < MAX_TAKE && (ret_valid || fresh);
  assign ret_pop      = refill && ret_valid;
  assign refill_block = ret_valid ? ret_block : hwm_r[BLOCK_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hwm_r    <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (refill && !ret_valid) hwm_r <= hwm_r + 1'b1;
      if (refill) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (i_take_valid) rd_ptr_r <= rd_ptr_r + ptr_t'(i_take_count);
      count_r <= count_r - (i_take_valid ? i_take_count : '0) + take_t'(refill);
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill) ring_r[wr_ptr_r] <= refill_block;
  end

  assign o_avail  = count_r;
  assign o_refill = refill;

  always_comb begin
    for (int index = 0; index < MAX_TAKE; index++) begin
      o_blocks[index] = ring_r[rd_ptr_r+ptr_t'(index)];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_take_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid |-> i_take_count <= count_r && i_take_count != '0);

  a_return_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> ret_room);

  a_return_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> int'(i_free_block) < int'(hwm_r));
`endif

endmodule
