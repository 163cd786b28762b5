// =============================================================================
// mhj_grant_stage_fv.sv : formal harness of the grant bound over pending work
// =============================================================================

module mhj_grant_stage_fv #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_SMALL,
    localparam int CTXS = mhj_pkg::num_ctx(BUILD),
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int IDX_W = $clog2(CTXS),
    localparam int WEIGHT_W = mhj_pkg::WEIGHT_W
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [ CTXS-1:0]                     i_ctx_ready,
    input logic [ CTXS-1:0]                     i_ctx_abort,
    input logic [ CTXS-1:0][      WEIGHT_W-1:0] i_ctx_weight,
    input logic [SLOTS-1:0]                     i_active,
    input logic [SLOTS-1:0][mhj_pkg::CTX_W-1:0] i_active_ctx,
    input logic [SLOTS-1:0]                     i_shadow_valid,
    input logic [SLOTS-1:0][mhj_pkg::CTX_W-1:0] i_shadow_ctx
);

  localparam int BOUND_MAX = (CTXS - 1) * ((1 << WEIGHT_W) - 1);
  localparam int COUNT_W = $clog2(BOUND_MAX + 2);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [IDX_W-1:0] ctx_idx_t;

  // ===========================================================================
  // Grant stage under proof
  // ===========================================================================

  weight_t          weight      [ CTXS];
  mhj_pkg::ctx_t    active_ctx  [SLOTS];
  mhj_pkg::ctx_t    shadow_ctx  [SLOTS];
  mhj_pkg::epoch_t  shadow_epoch[SLOTS];
  mhj_pkg::window_t window      [ CTXS];
  logic             grant;
  ctx_idx_t         grant_ctx;

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_ctx_in
    assign weight[ctx] = i_ctx_weight[ctx];
    assign window[ctx] = '0;
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_in
    assign active_ctx[slot]   = i_active_ctx[slot];
    assign shadow_ctx[slot]   = i_shadow_ctx[slot];
    assign shadow_epoch[slot] = '0;
  end

  // busy, slot and window copy are not checked here
  mhj_sched_grant #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_ready    (i_ctx_ready),
      .i_ctx_weight   (weight),
      .i_ctx_win      (window),
      .i_ctx_abort    (i_ctx_abort),
      .o_ctx_busy     (),
      .i_active       (i_active),
      .i_active_ctx   (active_ctx),
      .i_shadow_valid (i_shadow_valid),
      .i_shadow_ctx   (shadow_ctx),
      .i_shadow_epoch (shadow_epoch),
      .o_grant        (grant),
      .o_grant_ctx    (grant_ctx),
      .o_grant_slot   (),
      .o_win_wr_valid (),
      .o_win_wr_slot  (),
      .o_win_wr_parity(),
      .o_win_wr_ctx   (),
      .o_win_wr_win   ()
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset comes first and the weights hold one value from the first cycle.
  // Readiness, aborts and slot occupancy are free in every cycle.
  logic                          first_r = 1'b1;
  logic                          reset_seen_r = 1'b0;
  logic [CTXS-1:0][WEIGHT_W-1:0] weight_r;
  logic                          checking;

  assign checking = reset_seen_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    first_r  <= 1'b0;
    weight_r <= i_ctx_weight;
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (!first_r) assume (i_ctx_weight == weight_r);
  end

  // ===========================================================================
  // Pending work and slot availability
  // ===========================================================================

  // A context with no granted job needs a slot without a shadow job, and a
  // context whose only job is active in slot s needs the shadow of s.
  logic [CTXS-1:0] work;
  logic [CTXS-1:0] slot_open;
  logic [CTXS-1:0] open_r;

  assign work = i_ctx_ready & ~i_ctx_abort;

  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      logic has_active;
      logic has_shadow;
      logic own_free;
      has_active = 1'b0;
      has_shadow = 1'b0;
      own_free   = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_shadow_valid[slot] && i_shadow_ctx[slot] == mhj_pkg::ctx_t'(ctx)) has_shadow = 1'b1;
        if (i_active[slot] && i_active_ctx[slot] == mhj_pkg::ctx_t'(ctx)) begin
          has_active = 1'b1;
          if (!i_shadow_valid[slot]) own_free = 1'b1;
        end
      end
      if (has_shadow) slot_open[ctx] = 1'b0;
      else if (has_active) slot_open[ctx] = own_free;
      else slot_open[ctx] = !(&i_shadow_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= '0;
    else open_r <= slot_open & work;
  end

  // ===========================================================================
  // Grants passed over
  // ===========================================================================

  // Grants to other contexts while a context has work in every cycle and
  // had a slot available in the cycle before each of them.
  count_t passed_r[CTXS];

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      if (!i_rst_n || !work[ctx]) begin
        passed_r[ctx] <= '0;
      end else if (grant) begin
        if (grant_ctx == ctx_idx_t'(ctx) || !open_r[ctx]) passed_r[ctx] <= '0;
        else if (passed_r[ctx] != '1) passed_r[ctx] <= passed_r[ctx] + 1'b1;
      end
    end
  end

  // weight 0 counts as 1
  function automatic count_t effective(weight_t value);
    return (value == '0) ? count_t'(1) : count_t'(value);
  endfunction

  function automatic count_t others_weight(int ctx);
    count_t sum = '0;
    for (int other = 0; other < CTXS; other++) begin
      if (other != ctx) sum = sum + effective(i_ctx_weight[other]);
    end
    return sum;
  endfunction

  // ===========================================================================
  // Turn state
  // ===========================================================================

  // The registered eligibility equals the availability above, and the round
  // robin's turn state bounds the passed-over count as in the round robin's
  // own harness, which closes the induction.
  logic     holder_valid;
  ctx_idx_t holder;
  weight_t  used;
  weight_t  limit;
  ctx_idx_t pointer;

  assign holder_valid = u_dut.u_wrr.holder_valid_r;
  assign holder       = u_dut.u_wrr.holder_r;
  assign used         = u_dut.u_wrr.used_r;
  assign limit        = u_dut.u_wrr.limit_r;
  assign pointer      = u_dut.u_wrr.u_arb.pointer_r;

  // weights of the contexts after ctx and before the holder, in pointer order
  function automatic count_t passed_turns(int ctx);
    count_t sum = '0;
    logic   open = 1'b1;
    for (int step = 1; step < CTXS; step++) begin
      // a typed cast keeps the index unsigned
      if (ctx_idx_t'(ctx + step) == holder) open = 1'b0;
      if (open) sum = sum + effective(i_ctx_weight[ctx_idx_t'(ctx+step)]);
    end
    return sum;
  endfunction

  always_ff @(posedge i_clk) begin
    if (checking) begin
      p_eligible_copy : assert (u_dut.eligible_r == open_r);
      p_cooldown : assert (!(u_dut.cooldown_r && grant));
      p_pointer : assert (holder_valid ? (pointer == holder + 1'b1) : (pointer == '0));
      if (holder_valid) p_used : assert (used != '0 && used <= limit);
      if (holder_valid) p_limit : assert (count_t'(limit) == effective(i_ctx_weight[holder]));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_ctx_check
    always_ff @(posedge i_clk) begin
      if (checking) p_grant_bound : assert (passed_r[ctx] <= others_weight(ctx));
      if (checking && grant) p_grant_open : assert (open_r[grant_ctx] && work[grant_ctx]);
      if (checking && passed_r[ctx] != '0) begin
        p_passed_holder : assert (holder_valid && holder != ctx_idx_t'(ctx));
        p_passed_turns : assert (passed_r[ctx] <= count_t'(used) + passed_turns(ctx));
      end
    end
  end

  // reachability: context 0 waits out the whole bound, with some weight above 1
  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_full_wait : cover (passed_r[0] == others_weight(0) && others_weight(0) > count_t'(CTXS));
    end
  end

endmodule
