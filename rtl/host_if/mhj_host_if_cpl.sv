// =============================================================================
// mhj_host_if_cpl.sv : pending completion entries and completion ring writer
// =============================================================================

module mhj_host_if_cpl
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int CTXS = num_ctx(BUILD),
    localparam int AXI_DW = axi_data_w(BUILD),
    localparam int CQ_BASE_W = ADDR_W - 5,
    localparam int LOG2_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries reserved at the grant, given back by a failed fetch
    input logic i_grant_valid,
    input ctx_t i_grant_ctx,
    input logic i_fetch_void,
    input ctx_t i_fetch_void_ctx,

    // completions from the job end controller
    input  logic i_cpl_valid,
    output logic o_cpl_ready,
    input  cpl_t i_cpl,

    // ring state
    input logic      [     CTXS-1:0] i_fault,
    input logic      [     CTXS-1:0] i_ring_reset,
    input logic      [   LOG2_W-1:0] i_ring_log2 [CTXS],
    input logic      [CQ_BASE_W-1:0] i_cq_base   [CTXS],
    input ring_idx_t                 i_cq_tail   [CTXS],
    input ring_idx_t                 i_cq_head   [CTXS],

    // ring events
    output logic [CTXS-1:0] o_cq_advance,
    output logic [CTXS-1:0] o_cpl_error,
    output logic [CTXS-1:0] o_ring_fault,
    output logic [CTXS-1:0] o_cpl_wait,
    output logic [CTXS-1:0] o_entry_free,
    output logic [CTXS-1:0] o_entry_held,

    // memory port write client
    output logic                      o_wr_req_valid,
    input  logic                      i_wr_req_ready,
    output mem_req_t                  o_wr_req,
    output logic                      o_wr_data_valid,
    input  logic                      i_wr_data_ready,
    output logic     [    AXI_DW-1:0] o_wr_data,
    output logic     [  AXI_DW/8-1:0] o_wr_strb,
    input  logic                      i_wr_resp_valid,
    input  logic                      i_wr_resp_err,
    /* verilator lint_off UNUSEDSIGNAL */  // only the context field is set
    input  logic     [MEM_USER_W-1:0] i_wr_resp_user
    /* verilator lint_on UNUSEDSIGNAL */
);

  // one entry for the active and one for the shadow job of a context
  localparam int DEPTH = 2;
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int CIDX_W = $clog2(CTXS);
  localparam int CREDITS = 4;
  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int ENTRY_W = 256;
  localparam int ENTRY_BYTES = ENTRY_W / 8;
  localparam int ENTRY_ALIGN = 5;
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_ALIGN = $clog2(BEAT_BYTES);
  localparam int LANES_PER_BEAT = AXI_DW / ENTRY_W;

  typedef struct packed {
    logic [31:0] cookie;
    status_e     status;
    logic [63:0] rows;
    ring_idx_t   index;
  } entry_t;

  // ===========================================================================
  // Pending entries
  // ===========================================================================

  // Each context keeps its entries as a queue in grant order. The reserve
  // pointer moves at the grant, the fill pointer when the job's completion
  // arrives and the read pointer when its write response returns. A failed
  // fetch takes back the youngest reservation, which is never filled.
  typedef logic [PTR_W-1:0] ptr_t;

  ptr_t                resv_ptr_r  [CTXS];
  ptr_t                fill_ptr_r  [CTXS];
  ptr_t                rd_ptr_r    [CTXS];
  entry_t              head_entry  [CTXS];
  logic   [  CTXS-1:0] head_filled;
  logic   [  CTXS-1:0] unfilled;
  /* verilator lint_off UNUSEDSIGNAL */  // the index output of the arbiter is used
  logic   [  CTXS-1:0] pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [  CTXS-1:0] reserve;
  logic   [  CTXS-1:0] unreserve;
  logic   [  CTXS-1:0] push;
  logic   [  CTXS-1:0] pop;
  logic   [CIDX_W-1:0] cpl_idx;
  entry_t              cpl_entry;

  function automatic ptr_t ptr_wrap(ptr_t ptr);
    return {~ptr[PTR_W-1], ptr[PTR_W-2:0]};
  endfunction

  assign cpl_idx          = i_cpl.ctx[CIDX_W-1:0];
  assign cpl_entry.cookie = i_cpl.cookie;
  assign cpl_entry.status = i_cpl.status;
  assign cpl_entry.rows   = i_cpl.rows;
  assign cpl_entry.index  = i_cpl.index;
  assign o_cpl_ready      = unfilled[cpl_idx];

  // Each context keeps its own small array, so no array is large enough to
  // be taken for a RAM by synthesis.
  for (genvar c = 0; c < CTXS; c++) begin : g_queue
    entry_t entry_r[DEPTH];

    assign reserve[c]      = i_grant_valid && (int'(i_grant_ctx) == c);
    assign unreserve[c]    = i_fetch_void && (int'(i_fetch_void_ctx) == c);
    assign push[c]         = i_cpl_valid && o_cpl_ready && (int'(cpl_idx) == c);
    assign unfilled[c]     = (fill_ptr_r[c] != resv_ptr_r[c]);
    assign head_filled[c]  = (rd_ptr_r[c] != fill_ptr_r[c]);
    assign o_entry_held[c] = (rd_ptr_r[c] != resv_ptr_r[c]);
    assign o_entry_free[c] = (resv_ptr_r[c] != ptr_wrap(rd_ptr_r[c]));
    assign head_entry[c]   = entry_r[rd_ptr_r[c][PTR_W-2:0]];

    always_ff @(posedge i_clk) begin
      if (push[c]) entry_r[fill_ptr_r[c][PTR_W-2:0]] <= cpl_entry;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        resv_ptr_r[c] <= '0;
        fill_ptr_r[c] <= '0;
        rd_ptr_r[c]   <= '0;
      end else begin
        resv_ptr_r[c] <= resv_ptr_r[c] + ptr_t'(reserve[c]) - ptr_t'(unreserve[c]);
        if (push[c]) fill_ptr_r[c] <= fill_ptr_r[c] + 1'b1;
        if (pop[c]) rd_ptr_r[c] <= rd_ptr_r[c] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Ring space and selection
  // ===========================================================================

  logic      [    CTXS-1:0] space;
  logic      [    CTXS-1:0] want;
  logic      [    CTXS-1:0] inflight_r;
  logic      [    CTXS-1:0] inflight_set;
  logic      [    CTXS-1:0] inflight_clr;
  logic      [CREDIT_W-1:0] outstanding_r;
  logic      [CREDIT_W-1:0] credit_return;
  logic                     sel_valid_r;
  logic      [  CIDX_W-1:0] sel_idx_r;
  logic                     pick_valid;
  logic      [  CIDX_W-1:0] pick_idx;
  logic                     select;
  ring_idx_t                used          [CTXS];

  // One write per context is in flight, so the entry goes to CQ_TAIL itself
  // and responses of one context can never arrive out of ring order.
  always_comb begin
    for (int c = 0; c < CTXS; c++) begin
      used[c]       = i_cq_tail[c] - i_cq_head[c];
      space[c]      = ({1'b0, used[c]} < (17'd1 << i_ring_log2[c]));
      want[c]       = head_filled[c] && !inflight_r[c] && space[c] && !i_fault[c];
      o_cpl_wait[c] = head_filled[c] && !inflight_r[c] && !space[c];
    end
  end

  assign select = pick_valid && !sel_valid_r && (int'(outstanding_r) < CREDITS);

  mhj_rr_arb #(
      .N(CTXS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (want),
      .i_advance  (select),
      .o_grant    (pick_onehot),
      .o_grant_idx(pick_idx),
      .o_valid    (pick_valid)
  );

  // ===========================================================================
  // Entry build
  // ===========================================================================

  logic                      issue_busy;
  logic                      build;
  logic                      withdraw;
  logic                      req_pending_r;
  logic                      data_pending_r;
  mem_req_t                  req_r;
  logic      [   AXI_DW-1:0] data_r;
  logic      [ AXI_DW/8-1:0] strb_r;
  ring_idx_t                 build_tail;
  logic      [   LOG2_W-1:0] build_log2;
  ring_idx_t                 build_slot;
  logic      [CQ_BASE_W-1:0] build_line;
  logic                      build_phase;
  entry_t                    build_entry;
  logic      [  ENTRY_W-1:0] build_bits;
  logic      [ AXI_DW/8-1:0] build_strb;
  mem_req_t                  build_req;

  // A context that faults while its selection waits for the issue stage keeps
  // its entry, so no write is requested while FAULT is set.
  assign issue_busy = req_pending_r || data_pending_r;
  assign build = sel_valid_r && !issue_busy && !i_fault[sel_idx_r];
  assign withdraw = sel_valid_r && !issue_busy && i_fault[sel_idx_r];

  assign build_tail = i_cq_tail[sel_idx_r];
  assign build_log2 = i_ring_log2[sel_idx_r];
  assign build_slot = build_tail & ~(16'hFFFF << build_log2);
  assign build_line = i_cq_base[sel_idx_r] + CQ_BASE_W'(build_slot);
  assign build_phase = ~build_tail[build_log2];
  assign build_entry = head_entry[sel_idx_r];

  // entry layout
  assign build_bits = {
    112'd0,
    build_entry.index,
    build_entry.rows,
    8'(sel_idx_r),
    7'd0,
    build_phase,
    12'd0,
    build_entry.status,
    build_entry.cookie
  };

  if (LANES_PER_BEAT > 1) begin : g_lanes
    localparam int LANE_W = BEAT_ALIGN - ENTRY_ALIGN;
    logic [LANE_W-1:0] lane;
    assign lane = build_line[LANE_W-1:0];
    always_comb begin
      for (int part = 0; part < LANES_PER_BEAT; part++) begin
        build_strb[ENTRY_BYTES*part+:ENTRY_BYTES] = {ENTRY_BYTES{int'(lane) == part}};
      end
    end
  end else begin : g_full_beat
    assign build_strb = '1;
  end

  always_comb begin
    build_req         = '0;
    build_req.addr    = {build_line[CQ_BASE_W-1:BEAT_ALIGN-ENTRY_ALIGN], BEAT_ALIGN'(0)};
    build_req.len     = '0;
    build_req.ctx     = ctx_t'(sel_idx_r);
    build_req.host    = 1'b1;
    build_req.scratch = 1'b0;
    build_req.user    = MEM_USER_W'(sel_idx_r);
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r    <= 1'b0;
      req_pending_r  <= 1'b0;
      data_pending_r <= 1'b0;
    end else begin
      if (select) sel_valid_r <= 1'b1;
      else if (build || withdraw) sel_valid_r <= 1'b0;
      if (build) req_pending_r <= 1'b1;
      else if (i_wr_req_ready) req_pending_r <= 1'b0;
      if (req_pending_r && i_wr_req_ready) data_pending_r <= 1'b1;
      else if (i_wr_data_ready) data_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select) sel_idx_r <= pick_idx;
    if (build) begin
      req_r  <= build_req;
      data_r <= {LANES_PER_BEAT{build_bits}};
      strb_r <= build_strb;
    end
  end

  assign o_wr_req_valid  = req_pending_r;
  assign o_wr_req        = req_r;
  assign o_wr_data_valid = data_pending_r;
  assign o_wr_data       = data_r;
  assign o_wr_strb       = strb_r;

  // ===========================================================================
  // Write responses
  // ===========================================================================

  logic [CIDX_W-1:0] resp_idx;
  logic [  CTXS-1:0] built;
  logic [  CTXS-1:0] stale_r;
  logic              resp_stale;

  assign resp_idx = i_wr_resp_user[CIDX_W-1:0];

  // A write built before its ring was set up again went to the old ring. Its
  // response only frees the entry, so the new ring never counts it.
  always_comb begin
    for (int c = 0; c < CTXS; c++) begin
      built[c] = inflight_r[c] && !(sel_valid_r && int'(sel_idx_r) == c && !build);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      for (int c = 0; c < CTXS; c++) begin
        if (i_wr_resp_valid && int'(resp_idx) == c) stale_r[c] <= 1'b0;
        else if (i_ring_reset[c] && built[c]) stale_r[c] <= 1'b1;
      end
    end
  end

  assign resp_stale = stale_r[resp_idx] || i_ring_reset[resp_idx];

  // A failed entry is dropped with the fault and CQ_TAIL does not count it, so
  // a ring the host sets up again after the fault never sees the stale entry.
  always_comb begin
    inflight_set = '0;
    inflight_clr = '0;
    o_cq_advance = '0;
    o_cpl_error  = '0;
    o_ring_fault = '0;
    pop          = '0;
    if (select) inflight_set[pick_idx] = 1'b1;
    if (withdraw) inflight_clr[sel_idx_r] = 1'b1;
    if (i_wr_resp_valid) begin
      inflight_clr[resp_idx] = 1'b1;
      pop[resp_idx] = 1'b1;
      o_cq_advance[resp_idx] = !i_wr_resp_err && !resp_stale;
      o_cpl_error[resp_idx]  = !i_wr_resp_err && !resp_stale &&
          (head_entry[resp_idx].status != ST_OK);
      o_ring_fault[resp_idx] = i_wr_resp_err && !resp_stale;
    end
  end

  assign credit_return = CREDIT_W'(i_wr_resp_valid) + CREDIT_W'(withdraw);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r    <= '0;
      outstanding_r <= '0;
    end else begin
      inflight_r    <= (inflight_r & ~inflight_clr) | inflight_set;
      outstanding_r <= outstanding_r + CREDIT_W'(select) - credit_return;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ) && $stable(
      o_wr_strb
  ));

  a_resp_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_resp_valid |-> inflight_r[resp_idx] && outstanding_r != '0);

  a_stale_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stale_r & ~inflight_r) == '0);

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(outstanding_r) <= CREDITS);

  for (genvar c = 0; c < CTXS; c++) begin : g_entry_assert
    logic      last_valid_r;
    ring_idx_t last_index_r;
    ptr_t      unfilled_count;
    ptr_t      granted_r;
    ptr_t      filled_r;

    // entries waiting for their job's completion, read by the top level
    assign unfilled_count = resv_ptr_r[c] - fill_ptr_r[c];

    // no grant without a free entry
    a_grant_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve[c] |-> o_entry_free[c]);

    // a completion lands only in an entry reserved for it
    a_push_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid && int'(cpl_idx) == c |->
        unfilled[c]);

    a_unreserve_unfilled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) unreserve[c] |->
        unfilled[c] && !reserve[c]);

    // an entry is held from the grant until its write response returns
    a_entry_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve[c] |=> o_entry_held[c]);

    a_entry_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        o_entry_held[c]
    ) && $past(
        i_rst_n
    ) |-> $past(
        pop[c] || unreserve[c]
    ));

    // a filled entry leaves only with its write response
    a_pop_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[c] |-> head_filled[c] &&
        inflight_r[c]);

    a_inflight_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r[c] |-> head_filled[c]);

    // Entries held by grants and entries holding a completion, counted from
    // the events alone and not from the queue pointers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        granted_r <= '0;
        filled_r  <= '0;
      end else begin
        granted_r <= granted_r + ptr_t'(reserve[c]) - ptr_t'(unreserve[c]) - ptr_t'(pop[c]);
        filled_r  <= filled_r + ptr_t'(push[c]) - ptr_t'(pop[c]);
      end
    end

    a_granted_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(granted_r) <= DEPTH && filled_r <= granted_r);

    a_push_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[c] |-> filled_r < granted_r);

    // A completion write is requested only from a filled entry that a grant
    // reserved, and never while its context is faulted.
    a_write_from_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        build && int'(sel_idx_r) == c |-> filled_r != '0 && filled_r <= granted_r && !i_fault[c]);

    // A response counts in CQ_TAIL only if its write was built on the ring as
    // it stands. The generations are counted here apart from stale_r.
    logic [15:0] ring_gen_r;
    logic [15:0] write_gen_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) ring_gen_r <= '0;
      else if (i_ring_reset[c]) ring_gen_r <= ring_gen_r + 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (build && int'(sel_idx_r) == c) write_gen_r <= ring_gen_r;
    end

    a_count_current_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_cq_advance[c] || o_ring_fault[c]) && i_wr_resp_valid |->
        write_gen_r == ring_gen_r && !i_ring_reset[c]);

    a_withdraw_faulted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        withdraw && int'(sel_idx_r) == c |-> inflight_r[c] && head_filled[c] && !pop[c]);

    // completions of a context leave in ring order
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !o_entry_held[c]) begin
        last_valid_r <= 1'b0;
      end else if (build && int'(sel_idx_r) == c) begin
        last_valid_r <= 1'b1;
        last_index_r <= build_entry.index;
      end
    end

    a_ring_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        build && int'(sel_idx_r) == c && last_valid_r |->
        (build_entry.index - last_index_r) inside {[16'd1 : 16'h7FFF]});
  end

  a_cpl_ctx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |-> int'(i_cpl.ctx) < CTXS);

  a_cpl_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_valid && !o_cpl_ready |=> i_cpl_valid && $stable(
      i_cpl
  ));
`endif

endmodule
