// =============================================================================
// mhj_rr_arb.sv : round-robin arbiter with combinational grant
// =============================================================================

module mhj_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_valid
);

  // ===========================================================================
  // Pick
  // ===========================================================================

  // Requests at or above the pointer win; otherwise the lowest request wraps.
  logic [    N-1:0] upper_mask;
  logic [    N-1:0] upper_req;
  logic [IDX_W-1:0] upper_idx;
  logic             upper_any;
  logic [IDX_W-1:0] lower_idx;
  logic [IDX_W-1:0] pointer_r;

  typedef logic [IDX_W-1:0] index_t;

  localparam index_t LAST_INDEX = index_t'(N - 1);

  always_comb begin
    for (int index = 0; index < N; index++) begin
      upper_mask[index] = (index_t'(index) >= pointer_r);
    end
  end

  assign upper_req = i_req & upper_mask;
  assign upper_any = |upper_req;

  always_comb begin
    upper_idx = '0;
    lower_idx = '0;
    for (int index = N - 1; index >= 0; index--) begin
      if (upper_req[index]) upper_idx = index_t'(index);
      if (i_req[index]) lower_idx = index_t'(index);
    end
  end

  assign o_valid     = |i_req;
  assign o_grant_idx = upper_any ? upper_idx : lower_idx;

  always_comb begin
    o_grant = '0;
    if (o_valid) o_grant[o_grant_idx] = 1'b1;
  end

  // ===========================================================================
  // Pointer
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (i_advance && o_valid) begin
      pointer_r <= (o_grant_idx == LAST_INDEX) ? '0 : o_grant_idx + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_in_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_grant != '0));

  a_advance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_valid);

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(pointer_r) < N);
  // verilog_format: on
`endif

endmodule
