// =============================================================================
// mhj_fifo.sv : synchronous show-ahead FIFO in flops
// =============================================================================

module mhj_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  // ===========================================================================
  // Storage and pointers
  // ===========================================================================

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam count_t FULL_COUNT = count_t'(DEPTH);
  localparam ptr_t LAST_PTR = ptr_t'(DEPTH - 1);

  // Entries are a packed vector on purpose, so synthesis never infers a RAM.
  logic [  DEPTH-1:0][WIDTH-1:0] entries_r;
  logic [  PTR_W-1:0]            wr_ptr_r;
  logic [  PTR_W-1:0]            rd_ptr_r;
  logic [COUNT_W-1:0]            count_r;
  logic                          push;
  logic                          pop;

  assign o_ready = (count_r != FULL_COUNT);
  assign o_valid = (count_r != '0);
  assign o_data  = entries_r[rd_ptr_r];
  assign o_count = count_r;
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      if (push && !pop) count_r <= count_r + 1'b1;
      else if (pop && !push) count_r <= count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) entries_r[wr_ptr_r] <= i_data;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL_COUNT);

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && !i_flush |=> o_valid && $stable(o_data));
  // verilog_format: on
`endif

endmodule
