// =============================================================================
// mhj_host_if_fetch.sv : submission ring descriptor fetch
// =============================================================================

module mhj_host_if_fetch
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int CTXS = num_ctx(BUILD),
    localparam int SLOTS = num_slots(BUILD),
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
  localparam int SIDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int DESC_ALIGN = 6;
  localparam int DESC_BEATS = DESC_W / AXI_DW;
  localparam int USER_SLOT_LSB = CTX_W;

  typedef enum logic [1:0] {
    ENTRY_IDLE,
    ENTRY_CHECK,
    ENTRY_ISSUE,
    ENTRY_WAIT
  } entry_state_e;

  typedef logic [SIDX_W-1:0] entry_idx_t;

  // ===========================================================================
  // Entries, one a plan slot
  // ===========================================================================

  // A slot loads one shadow job at a time, so it never has two fetches. Each
  // entry checks, issues and waits on its own, and a context's read never
  // waits for the read of another slot to return.
  entry_state_e              state_r          [SLOTS];
  entry_state_e              state_nxt        [SLOTS];
  ctx_t                      ctx_r            [SLOTS];
  job_tag_t                  tag_r            [SLOTS];
  ring_idx_t                 index_r          [SLOTS];
  mem_req_t                  req_r            [SLOTS];
  mem_req_t                  req_nxt          [SLOTS];
  logic         [ SLOTS-1:0] err_r;
  logic         [ SLOTS-1:0] stale_r;
  logic         [ SLOTS-1:0] stale;
  logic         [ SLOTS-1:0] check_fail;
  logic         [ SLOTS-1:0] issue_want;
  logic         [ SLOTS-1:0] beat_hit;
  logic         [ SLOTS-1:0] last_hit;

  entry_idx_t                take_idx;
  logic                      take;
  entry_idx_t                rsp_idx;
  logic                      rd_last_beat;

  // request register
  logic                      issue_valid_r;
  entry_idx_t                issue_idx_r;
  logic                      issue_accept;
  /* verilator lint_off UNUSEDSIGNAL */  // the entry is selected by the index
  logic         [ SLOTS-1:0] issue_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_idx_t                issue_pick_idx;
  logic                      issue_pick_valid;
  logic                      issue_load;

  // descriptor output
  logic                      desc_valid_r;
  ctx_t                      desc_ctx_r;
  job_tag_t                  desc_tag_r;
  ring_idx_t                 desc_index_r;
  logic                      desc_err_r;
  logic         [DESC_W-1:0] data_r;
  logic                      desc_fire;
  entry_idx_t                desc_idx;
  logic                      desc_err_nxt;
  logic                      void_fire;
  entry_idx_t                void_idx;

  assign take_idx     = entry_idx_t'(i_fetch_tag.slot);
  assign take         = i_fetch_valid && o_fetch_ready;
  assign rsp_idx      = entry_idx_t'(i_rd_user[USER_SLOT_LSB+:SLOT_W]);
  assign rd_last_beat = i_rd_valid && i_rd_last;
  assign issue_accept = issue_valid_r && i_rd_req_ready;

  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_entry
    logic      [CIDX_W-1:0] idx;
    logic                   ring_empty;
    ring_idx_t              position;

    assign idx        = ctx_r[entry][CIDX_W-1:0];
    assign ring_empty = (i_sq_head[idx] == i_sq_tail[idx]);
    assign position   = i_sq_head[idx] & ~(16'hFFFF << i_ring_log2[idx]);

    always_comb begin
      req_nxt[entry]         = '0;
      req_nxt[entry].addr    = {i_sq_base[idx] + SQ_BASE_W'(position), DESC_ALIGN'(0)};
      req_nxt[entry].len     = MEM_LEN_W'(DESC_BEATS - 1);
      req_nxt[entry].tag     = tag_r[entry];
      req_nxt[entry].ctx     = ctx_r[entry];
      req_nxt[entry].host    = 1'b1;
      req_nxt[entry].scratch = 1'b0;
      req_nxt[entry].user    = MEM_USER_W'({slot_t'(entry), ctx_r[entry]});
    end

    // A fetch whose ring is set up again after its check belongs to the old
    // ring. Its read is still issued, since a request is never withdrawn, but
    // it moves no SQ_HEAD, raises no fault and ends as an error descriptor.
    assign stale[entry] = stale_r[entry] || i_ring_reset[idx];

    assign check_fail[entry] = (state_r[entry] == ENTRY_CHECK) &&
        (i_fault[idx] || ring_empty || stale[entry]);
    assign issue_want[entry] = (state_r[entry] == ENTRY_ISSUE) &&
        !(issue_valid_r && issue_idx_r == entry_idx_t'(entry));
    assign beat_hit[entry] = i_rd_valid && (rsp_idx == entry_idx_t'(entry));
    assign last_hit[entry] = beat_hit[entry] && i_rd_last;

    // An empty or faulted ring gives an error descriptor without a read. The
    // check waits a cycle while a last beat takes the descriptor output.
    always_comb begin
      state_nxt[entry] = state_r[entry];
      case (state_r[entry])
        ENTRY_IDLE: begin
          if (take && take_idx == entry_idx_t'(entry)) state_nxt[entry] = ENTRY_CHECK;
        end
        ENTRY_CHECK: begin
          if (!check_fail[entry]) state_nxt[entry] = ENTRY_ISSUE;
          else if (!rd_last_beat) state_nxt[entry] = ENTRY_IDLE;
        end
        ENTRY_ISSUE: begin
          if (issue_accept && issue_idx_r == entry_idx_t'(entry)) state_nxt[entry] = ENTRY_WAIT;
        end
        ENTRY_WAIT: begin
          if (last_hit[entry]) state_nxt[entry] = ENTRY_IDLE;
        end
        default: state_nxt[entry] = ENTRY_IDLE;
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[entry] <= ENTRY_IDLE;
        stale_r[entry] <= 1'b0;
      end else begin
        state_r[entry] <= state_nxt[entry];
        if (state_r[entry] == ENTRY_IDLE) stale_r[entry] <= 1'b0;
        else if (i_ring_reset[idx]) stale_r[entry] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (state_r[entry] == ENTRY_IDLE && take && take_idx == entry_idx_t'(entry)) begin
        ctx_r[entry] <= i_fetch_ctx;
        tag_r[entry] <= i_fetch_tag;
      end
      if (state_r[entry] == ENTRY_CHECK) begin
        index_r[entry] <= i_sq_head[idx];
        req_r[entry]   <= req_nxt[entry];
        err_r[entry]   <= 1'b0;
      end
      if (state_r[entry] == ENTRY_WAIT && beat_hit[entry]) err_r[entry] <= err_r[entry] || i_rd_err;
    end
  end

  assign o_fetch_ready = (state_r[take_idx] == ENTRY_IDLE);

  // ===========================================================================
  // Read requests
  // ===========================================================================

  // The request is held in one register until the port takes it, and the
  // next waiting entry is loaded in the cycle it leaves.
  mhj_rr_arb #(
      .N(SLOTS)
  ) u_issue_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (issue_want),
      .i_advance  (issue_load),
      .o_grant    (issue_pick),
      .o_grant_idx(issue_pick_idx),
      .o_valid    (issue_pick_valid)
  );

  assign issue_load = issue_pick_valid && (!issue_valid_r || i_rd_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      issue_idx_r   <= '0;
    end else if (issue_load) begin
      issue_valid_r <= 1'b1;
      issue_idx_r   <= issue_pick_idx;
    end else if (i_rd_req_ready) begin
      issue_valid_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Descriptor data
  // ===========================================================================

  // The port returns the reads of this client in request order with the beats
  // of one read together, so one register assembles every entry's data.
  if (DESC_BEATS == 1) begin : g_one_beat
    always_ff @(posedge i_clk) begin
      if (i_rd_valid) data_r <= i_rd_data;
    end
  end else begin : g_beats
    // beats arrive in address order, so shift each one in from the top
    always_ff @(posedge i_clk) begin
      if (i_rd_valid) data_r <= {i_rd_data, data_r[DESC_W-1:AXI_DW]};
    end
  end

  // ===========================================================================
  // Descriptor output and ring events
  // ===========================================================================

  // SQ_HEAD moves on the last beat, never at the request, because the request
  // can wait in the memory port while the host reuses every slot SQ_HEAD has
  // passed.
  always_comb begin
    void_fire = 1'b0;
    void_idx  = '0;
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (check_fail[entry] && !void_fire) begin
        void_fire = 1'b1;
        void_idx  = entry_idx_t'(entry);
      end
    end
  end

  assign desc_fire    = rd_last_beat || void_fire;
  assign desc_idx     = rd_last_beat ? rsp_idx : void_idx;
  assign desc_err_nxt = rd_last_beat ? (err_r[rsp_idx] || i_rd_err || stale[rsp_idx]) : 1'b1;

  always_comb begin
    o_sq_advance = '0;
    o_ring_fault = '0;
    if (rd_last_beat) begin
      o_sq_advance[ctx_r[rsp_idx][CIDX_W-1:0]] = !stale[rsp_idx];
      o_ring_fault[ctx_r[rsp_idx][CIDX_W-1:0]] = (err_r[rsp_idx] || i_rd_err) && !stale[rsp_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= 1'b0;
      desc_err_r   <= 1'b0;
    end else begin
      desc_valid_r <= desc_fire;
      if (desc_fire) desc_err_r <= desc_err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_fire) begin
      desc_ctx_r   <= ctx_r[desc_idx];
      desc_tag_r   <= tag_r[desc_idx];
      desc_index_r <= index_r[desc_idx];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_rd_req_valid = issue_valid_r;
  assign o_rd_req       = req_r[issue_idx_r];
  assign o_desc_valid   = desc_valid_r;
  assign o_desc_ctx     = desc_ctx_r;
  assign o_desc_tag     = desc_tag_r;
  assign o_desc_data    = data_r;
  assign o_desc_index   = desc_index_r;
  assign o_desc_err     = desc_err_r;

  always_comb begin
    o_pending = '0;
    o_reading = '0;
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (state_r[entry] == ENTRY_CHECK || state_r[entry] == ENTRY_ISSUE)
        o_pending[ctx_r[entry][CIDX_W-1:0]] = 1'b1;
      if (state_r[entry] == ENTRY_WAIT && !stale[entry]) o_reading[ctx_r[entry][CIDX_W-1:0]] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic       mid_read_r;
  entry_idx_t mid_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_read_r <= 1'b0;
      mid_idx_r  <= '0;
    end else if (i_rd_valid) begin
      mid_read_r <= !i_rd_last;
      mid_idx_r  <= rsp_idx;
    end
  end

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_req_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> state_r[issue_idx_r] == ENTRY_ISSUE);

  a_rd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> int'(rsp_idx) < SLOTS && state_r[rsp_idx] == ENTRY_WAIT);

  a_rd_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> i_rd_user == MEM_USER_W'({slot_t'(rsp_idx), ctx_r[rsp_idx]}));

  // the shared data register needs the beats of one read back to back
  a_beats_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && mid_read_r |-> rsp_idx == mid_idx_r);

  a_ctx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_valid && o_fetch_ready |-> int'(i_fetch_ctx) < CTXS);

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_valid |-> int'(i_fetch_tag.slot) < SLOTS);

  logic [SLOTS-1:0] ctx_busy;

  always_comb begin
    for (int entry = 0; entry < SLOTS; entry++) begin
      ctx_busy[entry] = (state_r[entry] != ENTRY_IDLE) && (ctx_r[entry] == i_fetch_ctx);
    end
  end

  // The scheduler grants a context at most one loading job, so two entries
  // never serve one context, a stale read included, and SQ_HEAD moves once a
  // read.
  a_one_fetch_a_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> ctx_busy == '0);

  // A descriptor that starts a job is the one just before SQ_HEAD of the
  // ring as it stands, so no job runs from a ring that was set up again.
  a_desc_current_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid && !o_desc_err |-> i_sq_head[o_desc_ctx[CIDX_W-1:0]] == o_desc_index + 1'b1);

  a_stale_no_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_last_beat && stale[rsp_idx] |-> o_sq_advance == '0);

  a_advance_on_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sq_advance != '0 |-> rd_last_beat);

  a_advance_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_sq_advance));
`endif

endmodule
