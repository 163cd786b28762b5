// =============================================================================
// mhj_host_if_fetch.sv : submission ring descriptor fetch
// =============================================================================

module mhj_host_if_fetch
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int CTXS = num_ctx(BUILD),
    localparam int AXI_DW = axi_data_w(BUILD),
    localparam int SQ_BASE_W = ADDR_W - 6,
    localparam int LOG2_W = 4,
    localparam int DESC_W = 512
) (
    input logic i_clk,
    input logic i_rst_n,

    // scheduler request and descriptor
    input  logic                   i_fetch_valid,
    output logic                   o_fetch_ready,
    input  ctx_t                   i_fetch_ctx,
    input  job_tag_t               i_fetch_tag,
    output logic                   o_desc_valid,
    output ctx_t                   o_desc_ctx,
    output job_tag_t               o_desc_tag,
    output logic      [DESC_W-1:0] o_desc_data,
    output ring_idx_t              o_desc_index,
    output logic                   o_desc_err,

    // ring state
    input logic      [     CTXS-1:0] i_fault,
    input logic      [     CTXS-1:0] i_ring_reset,
    input logic      [   LOG2_W-1:0] i_ring_log2 [CTXS],
    input logic      [SQ_BASE_W-1:0] i_sq_base   [CTXS],
    input ring_idx_t                 i_sq_head   [CTXS],
    input ring_idx_t                 i_sq_tail   [CTXS],

    // ring events
    output logic [CTXS-1:0] o_sq_advance,
    output logic [CTXS-1:0] o_ring_fault,
    output logic [CTXS-1:0] o_pending,
    output logic [CTXS-1:0] o_reading,

    // memory port read client
    output logic                      o_rd_req_valid,
    input  logic                      i_rd_req_ready,
    output mem_req_t                  o_rd_req,
    input  logic                      i_rd_valid,
    input  logic     [    AXI_DW-1:0] i_rd_data,
    input  logic                      i_rd_err,
    input  logic                      i_rd_last,
    input  logic     [MEM_USER_W-1:0] i_rd_user
);

  localparam int CIDX_W = $clog2(CTXS);
  localparam int DESC_ALIGN = 6;
  localparam int DESC_BEATS = DESC_W / AXI_DW;

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_CHECK,
    FETCH_ISSUE,
    FETCH_WAIT
  } fetch_state_e;

  // ===========================================================================
  // Request state
  // ===========================================================================

  fetch_state_e              state_r;
  fetch_state_e              state_nxt;
  ctx_t                      ctx_r;
  job_tag_t                  tag_r;
  ring_idx_t                 index_r;
  mem_req_t                  req_r;
  logic                      err_r;
  logic                      desc_valid_r;
  logic                      desc_err_r;
  logic                      desc_valid_nxt;
  logic                      desc_err_nxt;
  logic         [DESC_W-1:0] data_r;
  logic                      stale_r;
  logic                      stale;
  logic         [CIDX_W-1:0] idx;
  logic                      ring_empty;
  ring_idx_t                 slot;
  mem_req_t                  req_nxt;

  assign idx = ctx_r[CIDX_W-1:0];
  assign ring_empty = (i_sq_head[idx] == i_sq_tail[idx]);
  assign slot = i_sq_head[idx] & ~(16'hFFFF << i_ring_log2[idx]);

  always_comb begin
    req_nxt         = '0;
    req_nxt.addr    = {i_sq_base[idx] + SQ_BASE_W'(slot), DESC_ALIGN'(0)};
    req_nxt.len     = MEM_LEN_W'(DESC_BEATS - 1);
    req_nxt.tag     = tag_r;
    req_nxt.ctx     = ctx_r;
    req_nxt.host    = 1'b1;
    req_nxt.scratch = 1'b0;
    req_nxt.user    = MEM_USER_W'(ctx_r);
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // A fetch whose ring is set up again after its check belongs to the old
  // ring. Its read is still issued, since a request is never withdrawn, but it
  // moves no SQ_HEAD, raises no fault and ends as an error descriptor.
  assign stale = stale_r || i_ring_reset[idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= 1'b0;
    end else if (state_r == FETCH_IDLE) begin
      stale_r <= 1'b0;
    end else if (i_ring_reset[idx]) begin
      stale_r <= 1'b1;
    end
  end

  // A request for an empty or faulted ring returns an error descriptor without
  // a read and without a new fault, so a late grant never stops the context.
  // SQ_HEAD moves on the last beat, never at the request, because the request
  // can wait in the memory port while the host reuses every slot SQ_HEAD has
  // passed.
  always_comb begin
    state_nxt      = state_r;
    desc_valid_nxt = 1'b0;
    desc_err_nxt   = 1'b0;
    o_sq_advance   = '0;
    o_ring_fault   = '0;
    case (state_r)
      FETCH_IDLE:  if (i_fetch_valid) state_nxt = FETCH_CHECK;
      FETCH_CHECK: begin
        if (i_fault[idx] || ring_empty || stale) begin
          desc_valid_nxt = 1'b1;
          desc_err_nxt   = 1'b1;
          state_nxt      = FETCH_IDLE;
        end else begin
          state_nxt = FETCH_ISSUE;
        end
      end
      FETCH_ISSUE: if (i_rd_req_ready) state_nxt = FETCH_WAIT;
      FETCH_WAIT: begin
        if (i_rd_valid && i_rd_last) begin
          o_sq_advance[idx] = !stale;
          desc_valid_nxt    = 1'b1;
          desc_err_nxt      = err_r || i_rd_err || stale;
          o_ring_fault[idx] = (err_r || i_rd_err) && !stale;
          state_nxt         = FETCH_IDLE;
        end
      end
      default:     state_nxt = FETCH_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= FETCH_IDLE;
      desc_valid_r <= 1'b0;
      desc_err_r   <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      desc_valid_r <= desc_valid_nxt;
      if (desc_valid_nxt) desc_err_r <= desc_err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FETCH_IDLE && i_fetch_valid) begin
      ctx_r <= i_fetch_ctx;
      tag_r <= i_fetch_tag;
    end
    if (state_r == FETCH_CHECK) begin
      index_r <= i_sq_head[idx];
      req_r   <= req_nxt;
      err_r   <= 1'b0;
    end
    if (state_r == FETCH_WAIT && i_rd_valid) err_r <= err_r || i_rd_err;
  end

  // ===========================================================================
  // Descriptor data
  // ===========================================================================

  if (DESC_BEATS == 1) begin : g_one_beat
    always_ff @(posedge i_clk) begin
      if (state_r == FETCH_WAIT && i_rd_valid) data_r <= i_rd_data;
    end
  end else begin : g_beats
    // beats arrive in address order, so shift each one in from the top
    always_ff @(posedge i_clk) begin
      if (state_r == FETCH_WAIT && i_rd_valid) data_r <= {i_rd_data, data_r[DESC_W-1:AXI_DW]};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_fetch_ready  = (state_r == FETCH_IDLE);
  assign o_rd_req_valid = (state_r == FETCH_ISSUE);
  assign o_rd_req       = req_r;
  assign o_desc_valid   = desc_valid_r;
  assign o_desc_ctx     = ctx_r;
  assign o_desc_tag     = tag_r;
  assign o_desc_data    = data_r;
  assign o_desc_index   = index_r;
  assign o_desc_err     = desc_err_r;

  always_comb begin
    o_pending = '0;
    o_reading = '0;
    if (state_r == FETCH_CHECK || state_r == FETCH_ISSUE) o_pending[idx] = 1'b1;
    if (state_r == FETCH_WAIT) o_reading[idx] = !stale;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_rd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> state_r == FETCH_WAIT);

  a_rd_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> i_rd_user == MEM_USER_W'(ctx_r));

  a_ctx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_valid && o_fetch_ready |-> int'(i_fetch_ctx) < CTXS);

  // A descriptor that starts a job is the one just before SQ_HEAD of the
  // ring as it stands, so no job runs from a ring that was set up again.
  a_desc_current_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid && !o_desc_err |-> i_sq_head[idx] == o_desc_index + 1'b1);

  a_stale_no_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale |-> o_sq_advance == '0);

  a_advance_on_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sq_advance != '0 |-> state_r == FETCH_WAIT && i_rd_valid && i_rd_last);

  a_advance_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_sq_advance));
`endif

endmodule
