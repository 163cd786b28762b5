// =============================================================================
// mhj_sched_wrr.sv : weighted round robin over the contexts
// =============================================================================

module mhj_sched_wrr #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int CTXS = mhj_pkg::num_ctx(BUILD),
    localparam int IDX_W = $clog2(CTXS),
    localparam int WEIGHT_W = mhj_pkg::WEIGHT_W
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [    CTXS-1:0] i_eligible,
    input  logic [WEIGHT_W-1:0] i_weight  [CTXS],
    input  logic                i_take,
    output logic                o_valid,
    output logic [   IDX_W-1:0] o_idx
);

  // A context waits for at most one full turn of every other context, and a
  // turn is at most the largest weight.
  localparam int MAX_WEIGHT = (1 << WEIGHT_W) - 1;
  localparam int GRANT_BOUND = (CTXS - 1) * MAX_WEIGHT;

  // ===========================================================================
  // Turn state
  // ===========================================================================

  logic                holder_valid_r;
  logic [   IDX_W-1:0] holder_r;
  logic [WEIGHT_W-1:0] used_r;
  logic [WEIGHT_W-1:0] limit_r;
  logic                keep_turn;

  logic [    CTXS-1:0] arb_grant;
  logic [   IDX_W-1:0] arb_idx;
  logic                arb_valid;
  logic                arb_advance;
  logic [WEIGHT_W-1:0] new_limit;

  assign keep_turn   = holder_valid_r && i_eligible[holder_r] && (used_r < limit_r);
  assign arb_advance = i_take && !keep_turn;

  mhj_rr_arb #(
      .N(CTXS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_eligible),
      .i_advance  (arb_advance),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx),
      .o_valid    (arb_valid)
  );

  assign o_valid   = arb_valid;
  assign o_idx     = keep_turn ? holder_r : arb_idx;

  // Weight 0 counts as 1. The weight is read once, at a turn's first grant.
  assign new_limit = (i_weight[arb_idx] == '0) ? WEIGHT_W'(1) : i_weight[arb_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holder_valid_r <= 1'b0;
      holder_r       <= '0;
      used_r         <= '0;
      limit_r        <= '0;
    end else if (i_take) begin
      if (keep_turn) begin
        used_r <= used_r + 1'b1;
      end else begin
        holder_valid_r <= 1'b1;
        holder_r       <= arb_idx;
        used_r         <= WEIGHT_W'(1);
        limit_r        <= new_limit;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [    CTXS-1:0] pick_onehot;
  logic [    CTXS-1:0] waiting_r;
  logic [        15:0] passed_over_r[CTXS];
  logic [WEIGHT_W-1:0] allowed_r    [CTXS] [CTXS];
  logic [WEIGHT_W-1:0] weight_now   [CTXS];
  logic [        15:0] allowance    [CTXS];

  always_comb begin
    pick_onehot = '0;
    pick_onehot[o_idx] = o_valid;
  end

  // weight 0 counts as 1
  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      weight_now[ctx] = (i_weight[ctx] == '0) ? WEIGHT_W'(1) : i_weight[ctx];
    end
  end

  // The bound over this arbiter's own eligible input, which the grant bound
  // proof of the round robin states. A context waits from a grant at which it
  // is eligible and not picked until it is picked or is not eligible at a
  // grant. Only grants move the count, because the scheduler blanks
  // eligibility in the cycle after every grant. Each other context is allowed
  // the largest weight it holds during the wait, and the holder its turn
  // limit, because a weight written during a turn takes effect at the next
  // turn. The scheduler's a_grant_bound checks the same bound over pending
  // work.
  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_bound
    logic starting;

    assign starting = i_take && i_eligible[ctx] && !pick_onehot[ctx] && !waiting_r[ctx];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waiting_r[ctx]     <= 1'b0;
        passed_over_r[ctx] <= '0;
      end else if (i_take) begin
        if (!i_eligible[ctx] || pick_onehot[ctx]) begin
          waiting_r[ctx]     <= 1'b0;
          passed_over_r[ctx] <= '0;
        end else begin
          waiting_r[ctx] <= 1'b1;
          if (int'(passed_over_r[ctx]) <= GRANT_BOUND) begin
            passed_over_r[ctx] <= passed_over_r[ctx] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int other = 0; other < CTXS; other++) begin
        if (starting) begin
          allowed_r[ctx][other] <= weight_now[other];
          if (holder_valid_r && int'(holder_r) == other && limit_r > weight_now[other]) begin
            allowed_r[ctx][other] <= limit_r;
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

    a_eligible_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !waiting_r[ctx] || (passed_over_r[ctx] <= allowance[ctx]));
  end

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);

  a_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_eligible[o_idx]);

  a_turn_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      holder_valid_r |-> (used_r <= limit_r) && (limit_r != '0));

  // A weight written during a turn applies from the context's next turn, so
  // the limit of the turn under way never changes.
  a_turn_weight_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      holder_valid_r && !(i_take && !keep_turn) |=> $stable(
      limit_r
  ));

  a_arb_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(arb_grant));
`endif

endmodule
