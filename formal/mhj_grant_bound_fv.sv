// =============================================================================
// mhj_grant_bound_fv.sv : formal harness of the scheduler grant bound
// =============================================================================

module mhj_grant_bound_fv #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_SMALL,
    parameter bit FIXED_WEIGHTS = 1'b1,
    localparam int CTXS = mhj_pkg::num_ctx(BUILD),
    localparam int IDX_W = $clog2(CTXS),
    localparam int WEIGHT_W = mhj_pkg::WEIGHT_W
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic [CTXS-1:0]               i_eligible,
    input logic [CTXS-1:0][WEIGHT_W-1:0] i_weight,
    input logic                          i_take
);

  localparam int MAX_WEIGHT = (1 << WEIGHT_W) - 1;
  localparam int WORST_BOUND = (CTXS - 1) * MAX_WEIGHT;
  localparam int COUNT_W = $clog2(WORST_BOUND + 2);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [IDX_W-1:0] ctx_idx_t;

  // ===========================================================================
  // Arbiter under proof
  // ===========================================================================

  weight_t             weight[CTXS];
  logic                valid;
  logic    [IDX_W-1:0] idx;

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_unpack
    assign weight[ctx] = i_weight[ctx];
  end

  mhj_sched_wrr #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_eligible(i_eligible),
      .i_weight  (weight),
      .i_take    (i_take),
      .o_valid   (valid),
      .o_idx     (idx)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset comes first and a grant is taken only when one is offered. With
  // FIXED_WEIGHTS the weights hold one value from the first cycle, otherwise
  // they may change in any cycle.
  logic                          first_r = 1'b1;
  logic                          reset_seen_r = 1'b0;
  logic [CTXS-1:0][WEIGHT_W-1:0] weight_r;
  logic                          checking;

  assign checking = reset_seen_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    first_r  <= 1'b0;
    weight_r <= i_weight;
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_take) assume (valid);
    if (FIXED_WEIGHTS && !first_r) assume (i_weight == weight_r);
  end

  // ===========================================================================
  // Grants passed over
  // ===========================================================================

  // Grants to other contexts while a context stays eligible at every grant.
  // The count starts again when the context is granted or is not eligible
  // at a grant.
  count_t passed_r[CTXS];

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      if (!i_rst_n) begin
        passed_r[ctx] <= '0;
      end else if (i_take) begin
        if (!i_eligible[ctx] || idx == ctx_idx_t'(ctx)) passed_r[ctx] <= '0;
        else if (passed_r[ctx] != '1) passed_r[ctx] <= passed_r[ctx] + 1'b1;
      end
    end
  end

  // weight 0 counts as 1
  function automatic count_t effective(weight_t value);
    return (value == '0) ? count_t'(1) : count_t'(value);
  endfunction

  // Fixed weights: the specification's bound, the sum of the other
  // contexts' weights. Changing weights: every other context at the largest
  // weight.
  function automatic count_t others_weight(int ctx);
    count_t sum = '0;
    for (int other = 0; other < CTXS; other++) begin
      if (other != ctx) sum = sum + effective(i_weight[other]);
    end
    return sum;
  endfunction

  count_t bound[CTXS];

  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      bound[ctx] = FIXED_WEIGHTS ? others_weight(ctx) : count_t'(WORST_BOUND);
    end
  end

  // ===========================================================================
  // Turn state
  // ===========================================================================

  // With fixed weights the passed-over count is bounded by the turn in
  // progress and the turns since the context was passed, which closes the
  // induction. The bound follows, because the turns still to come before
  // the context is reached fill the rest of the other contexts' weights.
  logic                holder_valid;
  logic    [IDX_W-1:0] holder;
  weight_t             used;
  weight_t             limit;
  logic    [IDX_W-1:0] pointer;

  assign holder_valid = u_dut.holder_valid_r;
  assign holder       = u_dut.holder_r;
  assign used         = u_dut.used_r;
  assign limit        = u_dut.limit_r;
  assign pointer      = u_dut.u_arb.pointer_r;

  // weights of the contexts after ctx and before the holder, in pointer order
  function automatic count_t passed_turns(int ctx);
    count_t sum = '0;
    logic   open = 1'b1;
    for (int step = 1; step < CTXS; step++) begin
      // a typed cast keeps the index unsigned
      if (ctx_idx_t'(ctx + step) == holder) open = 1'b0;
      if (open) sum = sum + effective(i_weight[ctx_idx_t'(ctx+step)]);
    end
    return sum;
  endfunction

  count_t passed_limit[CTXS];

  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      passed_limit[ctx] = count_t'(used) + passed_turns(ctx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      p_pointer : assert (holder_valid ? (pointer == holder + 1'b1) : (pointer == '0));
      if (holder_valid) p_used : assert (used != '0 && used <= limit);
      if (holder_valid && FIXED_WEIGHTS)
        p_limit : assert (count_t'(limit) == effective(i_weight[holder]));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_ctx_check
    always_ff @(posedge i_clk) begin
      if (checking) p_grant_bound : assert (passed_r[ctx] <= bound[ctx]);
      if (checking && passed_r[ctx] != '0) begin
        p_passed_holder : assert (holder_valid && holder != ctx_idx_t'(ctx));
        if (FIXED_WEIGHTS) p_passed_turns : assert (passed_r[ctx] <= passed_limit[ctx]);
      end
      if (checking && valid) p_pick_eligible : assert (i_eligible[idx]);
    end
  end

  // reachability: context 0 waits out the whole bound, with some weight above 1
  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_full_wait : cover (passed_r[0] == bound[0] && bound[0] > count_t'(CTXS));
    end
  end

endmodule
