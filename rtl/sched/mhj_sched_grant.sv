// =============================================================================
// mhj_sched_grant.sv : context eligibility and grant into plan slots
// =============================================================================

module mhj_sched_grant #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int CTXS = mhj_pkg::num_ctx(BUILD),
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int CTX_IDX_W = $clog2(CTXS)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // host interface
    input  logic             [     CTXS-1:0] i_ctx_ready,
    input  logic             [          3:0] i_ctx_weight   [ CTXS],
    input  mhj_pkg::window_t                 i_ctx_win      [ CTXS],
    input  logic             [     CTXS-1:0] i_ctx_abort,
    output logic             [     CTXS-1:0] o_ctx_busy,
    // slot occupancy
    input  logic             [    SLOTS-1:0] i_active,
    input  mhj_pkg::ctx_t                    i_active_ctx   [SLOTS],
    input  logic             [    SLOTS-1:0] i_shadow_valid,
    input  mhj_pkg::ctx_t                    i_shadow_ctx   [SLOTS],
    input  mhj_pkg::epoch_t                  i_shadow_epoch [SLOTS],
    // grant
    output logic                             o_grant,
    output logic             [CTX_IDX_W-1:0] o_grant_ctx,
    output logic             [    SLOTS-1:0] o_grant_slot,
    // window copy of the granted job
    output logic                             o_win_wr_valid,
    output mhj_pkg::slot_t                   o_win_wr_slot,
    output logic                             o_win_wr_parity,
    output mhj_pkg::ctx_t                    o_win_wr_ctx,
    output mhj_pkg::window_t                 o_win_wr_win
);

  import mhj_pkg::*;

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // ===========================================================================
  // Eligibility, registered
  // ===========================================================================

  // A context with a job in some slot may only take that slot's shadow, and
  // only behind its own active job. A context with no job takes the lowest
  // idle slot, else the lowest free shadow.
  logic  [SLOTS-1:0] slot_idle;
  logic              any_idle;
  logic              any_shadow_free;
  slot_t             open_slot;
  logic  [ CTXS-1:0] ctx_ok;
  slot_t             ctx_target      [CTXS];
  logic  [ CTXS-1:0] eligible_r;
  slot_t             target_r        [CTXS];

  assign slot_idle       = ~i_active & ~i_shadow_valid;
  assign any_idle        = |slot_idle;
  assign any_shadow_free = |(~i_shadow_valid);

  always_comb begin
    open_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!i_shadow_valid[slot]) open_slot = slot_t'(slot);
    end
    if (any_idle) begin
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (slot_idle[slot]) open_slot = slot_t'(slot);
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      logic [SLOTS-1:0] active_hit;
      logic [SLOTS-1:0] shadow_hit;
      for (int slot = 0; slot < SLOTS; slot++) begin
        active_hit[slot] = i_active[slot] && (i_active_ctx[slot] == ctx_t'(ctx));
        shadow_hit[slot] = i_shadow_valid[slot] && (i_shadow_ctx[slot] == ctx_t'(ctx));
      end
      o_ctx_busy[ctx] = |(active_hit | shadow_hit);
      ctx_target[ctx] = open_slot;
      ctx_ok[ctx]     = any_shadow_free;
      if (|shadow_hit) begin
        ctx_ok[ctx] = 1'b0;
      end else if (|active_hit) begin
        ctx_ok[ctx] = |(active_hit & ~i_shadow_valid);
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (active_hit[slot]) ctx_target[ctx] = slot_t'(slot);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
    end else begin
      eligible_r <= ctx_ok & i_ctx_ready & ~i_ctx_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    target_r <= ctx_target;
  end

  // ===========================================================================
  // Grant
  // ===========================================================================

  // Eligibility is one cycle old, so no grant follows a grant directly. The
  // live ready and abort are applied again to drop a context that just left.
  logic             cooldown_r;
  logic  [CTXS-1:0] wrr_eligible;
  slot_t            grant_target;

  assign wrr_eligible = eligible_r & i_ctx_ready & ~i_ctx_abort & {CTXS{!cooldown_r}};

  mhj_sched_wrr #(
      .BUILD(BUILD)
  ) u_wrr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_eligible(wrr_eligible),
      .i_weight  (i_ctx_weight),
      .i_take    (o_grant),
      .o_valid   (o_grant),
      .o_idx     (o_grant_ctx)
  );

  assign grant_target = target_r[o_grant_ctx];

  always_comb begin
    o_grant_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_grant_slot[slot] = o_grant && (grant_target == slot_t'(slot));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cooldown_r     <= 1'b0;
      o_win_wr_valid <= 1'b0;
    end else begin
      cooldown_r     <= o_grant;
      o_win_wr_valid <= o_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_grant) begin
      o_win_wr_slot   <= grant_target;
      o_win_wr_parity <= i_shadow_epoch[grant_target[SLOT_IDX_W-1:0]][0];
      o_win_wr_ctx    <= ctx_t'(o_grant_ctx);
      o_win_wr_win    <= i_ctx_win[o_grant_ctx];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Grant bound over pending work. It is computed from the host's ready, the
  // abort and the slot occupancy, not from eligible_r, so a fault anywhere on
  // the eligibility path shows. A context waits while it has work in every
  // cycle. A grant to another context counts if a slot was available to the
  // waiting context in the cycle before it, because the grant is decided on
  // eligibility one cycle old, and otherwise starts the count again. Each
  // other context is allowed the largest weight it holds during the wait,
  // and the holder its turn limit.
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [CTX_IDX_W-1:0] ctx_idx_t;

  logic    [     CTXS-1:0] work;
  logic    [     CTXS-1:0] open_r;
  logic    [     CTXS-1:0] waiting_r;
  logic    [         15:0] passed_r     [CTXS];
  weight_t                 allowed_r    [CTXS] [CTXS];
  weight_t                 weight_now   [CTXS];
  logic    [         15:0] allowance    [CTXS];
  logic                    holder_valid;
  logic    [CTX_IDX_W-1:0] holder;
  weight_t                 holder_limit;

  assign work         = i_ctx_ready & ~i_ctx_abort;
  assign holder_valid = u_wrr.holder_valid_r;
  assign holder       = u_wrr.holder_r;
  assign holder_limit = u_wrr.limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= '0;
    else open_r <= ctx_ok & work;
  end

  // weight 0 counts as 1
  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      weight_now[ctx] = (i_ctx_weight[ctx] == '0) ? weight_t'(1) : weight_t'(i_ctx_weight[ctx]);
    end
  end

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_bound
    logic passed;
    logic starting;

    assign passed   = o_grant && o_grant_ctx != ctx_idx_t'(ctx) && open_r[ctx];
    assign starting = passed && work[ctx] && !waiting_r[ctx];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !work[ctx]) begin
        waiting_r[ctx] <= 1'b0;
        passed_r[ctx]  <= '0;
      end else if (o_grant) begin
        if (passed) begin
          waiting_r[ctx] <= 1'b1;
          if (passed_r[ctx] != '1) passed_r[ctx] <= passed_r[ctx] + 1'b1;
        end else begin
          waiting_r[ctx] <= 1'b0;
          passed_r[ctx]  <= '0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int other = 0; other < CTXS; other++) begin
        if (starting) begin
          allowed_r[ctx][other] <= weight_now[other];
          if (holder_valid && int'(holder) == other && holder_limit > weight_now[other]) begin
            allowed_r[ctx][other] <= holder_limit;
          end
        end else if (weight_now[other] > allowed_r[ctx][other]) begin
          allowed_r[ctx][other] <= weight_now[other];
        end
      end
    end

    always_comb begin
      allowance[ctx] = '0;
      for (int other = 0; other < CTXS; other++) begin
        if (other != ctx) allowance[ctx] = allowance[ctx] + 16'(allowed_r[ctx][other]);
      end
    end

    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !waiting_r[ctx] || passed_r[ctx] <= allowance[ctx]);
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant_slot));

  a_grant_shadow_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant |-> !i_shadow_valid[grant_target[SLOT_IDX_W-1:0]]);
`endif

endmodule
