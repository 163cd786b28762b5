// =============================================================================
// mhj_host_if.sv : host interface unit
// =============================================================================

module mhj_host_if
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int CTXS = num_ctx(BUILD),
    localparam int SLOTS = num_slots(BUILD),
    localparam int AXI_DW = axi_data_w(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [           31:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [           31:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic [       CTXS-1:0] o_irq,

    // scheduler, per context
    output logic    [    CTXS-1:0] o_ctx_ready,
    output logic    [WEIGHT_W-1:0] o_ctx_weight [CTXS],
    output window_t                o_ctx_win    [CTXS],
    output logic    [ QUOTA_W-1:0] o_ctx_quota  [CTXS],
    output logic    [    CTXS-1:0] o_ctx_abort,
    input  logic                   i_grant_valid,
    input  ctx_t                   i_grant_ctx,
    input  logic    [   SLOTS-1:0] i_slot_active,
    input  logic    [   SLOTS-1:0] i_slot_shadow,

    // scratch region
    output page_t            o_scratch_base,
    output logic      [15:0] o_scratch_pages,
    output logic             o_pool_reset,
    input  page_cnt_t        i_pool_free,
    input  page_cnt_t        i_ctx_resv     [CTXS],
    input  page_cnt_t        i_ctx_drawn    [CTXS],

    // descriptor fetch
    input  logic              i_fetch_valid,
    output logic              o_fetch_ready,
    input  ctx_t              i_fetch_ctx,
    input  job_tag_t          i_fetch_tag,
    output logic              o_desc_valid,
    output ctx_t              o_desc_ctx,
    output job_tag_t          o_desc_tag,
    output logic      [511:0] o_desc_data,
    output ring_idx_t         o_desc_index,
    output logic              o_desc_err,

    // completions
    input  logic i_cpl_valid,
    output logic o_cpl_ready,
    input  cpl_t i_cpl,

    // memory port, read client RD_HOST
    output logic                      o_rd_req_valid,
    input  logic                      i_rd_req_ready,
    output mem_req_t                  o_rd_req,
    input  logic                      i_rd_valid,
    input  logic     [    AXI_DW-1:0] i_rd_data,
    input  logic                      i_rd_err,
    input  logic                      i_rd_last,
    input  logic     [MEM_USER_W-1:0] i_rd_user,

    // memory port, write client WR_HOST
    output logic                      o_wr_req_valid,
    input  logic                      i_wr_req_ready,
    output mem_req_t                  o_wr_req,
    output logic                      o_wr_data_valid,
    input  logic                      i_wr_data_ready,
    output logic     [    AXI_DW-1:0] o_wr_data,
    output logic     [  AXI_DW/8-1:0] o_wr_strb,
    input  logic                      i_wr_resp_valid,
    input  logic                      i_wr_resp_err,
    input  logic     [MEM_USER_W-1:0] i_wr_resp_user
);

  localparam int SQ_BASE_W = ADDR_W - 6;
  localparam int CQ_BASE_W = ADDR_W - 5;
  localparam int LOG2_W = 4;

  // ===========================================================================
  // AXI4-Lite front end
  // ===========================================================================

  logic                   reg_wr_valid;
  logic [AXIL_ADDR_W-1:0] reg_wr_addr;
  logic [           31:0] reg_wr_data;
  logic [            3:0] reg_wr_strb;
  logic                   reg_wr_err;
  /* verilator lint_off UNUSEDSIGNAL */  // reads have no side effects
  logic                   reg_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXIL_ADDR_W-1:0] reg_rd_addr;
  logic [           31:0] reg_rd_data;
  logic                   reg_rd_err;

  mhj_host_if_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_wr_valid    (reg_wr_valid),
      .o_wr_addr     (reg_wr_addr),
      .o_wr_data     (reg_wr_data),
      .o_wr_strb     (reg_wr_strb),
      .i_wr_err      (reg_wr_err),
      .o_rd_valid    (reg_rd_valid),
      .o_rd_addr     (reg_rd_addr),
      .i_rd_data     (reg_rd_data),
      .i_rd_err      (reg_rd_err)
  );

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic      [     CTXS-1:0] enable;
  logic      [     CTXS-1:0] fault;
  logic      [   LOG2_W-1:0] ring_log2     [CTXS];
  logic      [SQ_BASE_W-1:0] sq_base       [CTXS];
  logic      [CQ_BASE_W-1:0] cq_base       [CTXS];
  ring_idx_t                 sq_head       [CTXS];
  ring_idx_t                 sq_taken      [CTXS];
  ring_idx_t                 sq_tail       [CTXS];
  ring_idx_t                 cq_head       [CTXS];
  ring_idx_t                 cq_tail       [CTXS];
  logic      [ WEIGHT_W-1:0] weight        [CTXS];
  logic      [     CTXS-1:0] sq_advance;
  logic      [     CTXS-1:0] cq_advance;
  logic      [     CTXS-1:0] cpl_error;
  logic      [     CTXS-1:0] fetch_fault;
  logic      [     CTXS-1:0] cpl_fault;
  logic      [     CTXS-1:0] cpl_wait;
  logic      [     CTXS-1:0] entry_free;
  logic      [     CTXS-1:0] entry_held;
  logic      [     CTXS-1:0] fetch_pending;
  logic      [     CTXS-1:0] fetch_reading;
  logic      [     CTXS-1:0] ring_reset;

  mhj_host_if_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (reg_wr_valid),
      .i_wr_addr      (reg_wr_addr),
      .i_wr_data      (reg_wr_data),
      .i_wr_strb      (reg_wr_strb),
      .o_wr_err       (reg_wr_err),
      .i_rd_addr      (reg_rd_addr),
      .o_rd_data      (reg_rd_data),
      .o_rd_err       (reg_rd_err),
      .i_ctx_busy     (entry_held),
      .i_slot_active  (i_slot_active),
      .i_slot_shadow  (i_slot_shadow),
      .i_sq_advance   (sq_advance),
      .i_cq_advance   (cq_advance),
      .i_cpl_error    (cpl_error),
      .i_ring_fault   (fetch_fault | cpl_fault),
      .i_cpl_wait     (cpl_wait),
      .o_enable       (enable),
      .o_fault        (fault),
      .o_ring_reset   (ring_reset),
      .o_abort        (o_ctx_abort),
      .o_irq          (o_irq),
      .o_ring_log2    (ring_log2),
      .o_sq_base      (sq_base),
      .o_cq_base      (cq_base),
      .o_sq_head      (sq_head),
      .o_sq_tail      (sq_tail),
      .o_cq_head      (cq_head),
      .o_cq_tail      (cq_tail),
      .o_weight       (weight),
      .o_quota        (o_ctx_quota),
      .o_win          (o_ctx_win),
      .o_scratch_base (o_scratch_base),
      .o_scratch_pages(o_scratch_pages),
      .o_pool_reset   (o_pool_reset),
      .i_pool_free    (i_pool_free),
      .i_ctx_resv     (i_ctx_resv),
      .i_ctx_drawn    (i_ctx_drawn)
  );

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================

  mhj_host_if_fetch #(
      .BUILD(BUILD)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fetch_valid (i_fetch_valid),
      .o_fetch_ready (o_fetch_ready),
      .i_fetch_ctx   (i_fetch_ctx),
      .i_fetch_tag   (i_fetch_tag),
      .o_desc_valid  (o_desc_valid),
      .o_desc_ctx    (o_desc_ctx),
      .o_desc_tag    (o_desc_tag),
      .o_desc_data   (o_desc_data),
      .o_desc_index  (o_desc_index),
      .o_desc_err    (o_desc_err),
      .i_fault       (fault),
      .i_ring_reset  (ring_reset),
      .i_ring_log2   (ring_log2),
      .i_sq_base     (sq_base),
      .i_sq_head     (sq_head),
      .i_sq_tail     (sq_tail),
      .o_sq_advance  (sq_advance),
      .o_ring_fault  (fetch_fault),
      .o_pending     (fetch_pending),
      .o_reading     (fetch_reading),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_valid    (i_rd_valid),
      .i_rd_data     (i_rd_data),
      .i_rd_err      (i_rd_err),
      .i_rd_last     (i_rd_last),
      .i_rd_user     (i_rd_user)
  );

  // ===========================================================================
  // Completion writer
  // ===========================================================================

  mhj_host_if_cpl #(
      .BUILD(BUILD)
  ) u_cpl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_grant_valid   (i_grant_valid),
      .i_grant_ctx     (i_grant_ctx),
      .i_fetch_void    (o_desc_valid && o_desc_err),
      .i_fetch_void_ctx(o_desc_ctx),
      .i_cpl_valid     (i_cpl_valid),
      .o_cpl_ready     (o_cpl_ready),
      .i_cpl           (i_cpl),
      .i_fault         (fault),
      .i_ring_reset    (ring_reset),
      .i_ring_log2     (ring_log2),
      .i_cq_base       (cq_base),
      .i_cq_tail       (cq_tail),
      .i_cq_head       (cq_head),
      .o_cq_advance    (cq_advance),
      .o_cpl_error     (cpl_error),
      .o_ring_fault    (cpl_fault),
      .o_cpl_wait      (cpl_wait),
      .o_entry_free    (entry_free),
      .o_entry_held    (entry_held),
      .o_wr_req_valid  (o_wr_req_valid),
      .i_wr_req_ready  (i_wr_req_ready),
      .o_wr_req        (o_wr_req),
      .o_wr_data_valid (o_wr_data_valid),
      .i_wr_data_ready (i_wr_data_ready),
      .o_wr_data       (o_wr_data),
      .o_wr_strb       (o_wr_strb),
      .i_wr_resp_valid (i_wr_resp_valid),
      .i_wr_resp_err   (i_wr_resp_err),
      .i_wr_resp_user  (i_wr_resp_user)
  );

  // ===========================================================================
  // Scheduler view
  // ===========================================================================

  // A context is granted only while it has a free completion entry. STATUS.BUSY
  // follows the entries alone, and the scheduler keeps a context whose failed
  // job still leaves its shadow from a new grant. A descriptor whose read is
  // outstanding counts as taken for the grant.
  for (genvar c = 0; c < CTXS; c++) begin : g_ctx
    assign sq_taken[c] = sq_head[c] + ring_idx_t'(fetch_reading[c]);
    assign o_ctx_ready[c]  = enable[c] && !fault[c] && (sq_taken[c] != sq_tail[c]) &&
        entry_free[c] && !fetch_pending[c];
    assign o_ctx_weight[c] = (weight[c] == '0) ? WEIGHT_W'(1) : weight[c];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The outputs are unknown before the first edge of the synchronous reset, so
  // the check starts at the edge after it.
  /* verilator lint_off PROCASSINIT */  // simulation only, known before the first edge
  bit reset_edge_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always @(posedge i_clk) if (!i_rst_n) reset_edge_seen <= 1'b1;

  // registered, so low from the first edge in reset to the first cycle after it
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) reset_edge_seen && !$past(
      i_rst_n
  ) |-> !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid);

  // protection is not decoded, only held stable with its address
  a_awprot_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> $stable(
      i_axil_awprot
  ));

  a_arprot_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> $stable(
      i_axil_arprot
  ));

  a_ready_not_faulted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ctx_ready & fault) == '0);
`endif

endmodule
