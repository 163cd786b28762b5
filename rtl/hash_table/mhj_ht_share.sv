// =============================================================================
// mhj_ht_share.sv : slot counts and flags under a floor and cap
// =============================================================================

module mhj_ht_share #(
    parameter  int TOTAL      = 64,
    parameter  int SLOTS      = 4,
    parameter  int FLOOR      = 8,
    parameter  int CAP        = 40,
    parameter  int TAKE_W     = 3,
    // flag n tells room for a take of FIRST_NEED << n
    parameter  int NEEDS      = 2,
    parameter  int FIRST_NEED = 4,
    localparam int COUNT_W    = $clog2(TOTAL + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // at most one slot takes a cycle
    input  logic                         i_take_valid,
    input  mhj_pkg::slot_t               i_take_slot,
    input  logic           [ TAKE_W-1:0] i_take_count,
    input  logic           [COUNT_W-1:0] i_return     [SLOTS],
    // counts and flags
    output logic           [COUNT_W-1:0] o_held       [SLOTS],
    output logic           [  SLOTS-1:0] o_fits       [NEEDS]
);

  localparam int SHARED = TOTAL - SLOTS * FLOOR;
  localparam int MARGIN_W = COUNT_W + 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;

  // The take sizes are formed here from the first one and never passed in as
  // an array parameter. Verilator 5.052 gives an array parameter the size of
  // its default in every instance once any instance overrides it with an
  // assignment pattern, and the values then repeat.
  function automatic logic [NEEDS-1:0][COUNT_W-1:0] need_sizes();
    for (int need = 0; need < NEEDS; need++) begin
      need_sizes[need] = COUNT_W'(unsigned'(FIRST_NEED << need));
    end
  endfunction

  localparam logic [NEEDS-1:0][COUNT_W-1:0] NEED = need_sizes();

  if (FIRST_NEED < 1 || (FIRST_NEED << (NEEDS - 1)) > TOTAL) begin : g_bad_need
    $error("mhj_ht_share: take sizes out of range");
  end

  localparam margin_t ZERO_M = margin_t'(0);
  localparam margin_t FLOOR_M = margin_t'(FLOOR);
  localparam margin_t CAP_M = margin_t'(CAP);
  localparam margin_t LIMIT_M = margin_t'(FLOOR + SHARED);

  // ===========================================================================
  // Count registers
  // ===========================================================================

  count_t held_r    [SLOTS];
  count_t shared_r  [SLOTS];
  count_t held_nxt  [SLOTS];
  count_t shared_nxt[SLOTS];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      held_nxt[slot] = held_r[slot] - i_return[slot];
      if (i_take_valid && i_take_slot == mhj_pkg::slot_t'(slot)) begin
        held_nxt[slot] = held_nxt[slot] + count_t'(i_take_count);
      end
      shared_nxt[slot] = (held_nxt[slot] > count_t'(FLOOR)) ? held_nxt[slot] - count_t'(FLOOR) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        held_r[slot]   <= '0;
        shared_r[slot] <= '0;
      end
    end else begin
      held_r   <= held_nxt;
      shared_r <= shared_nxt;
    end
  end

  assign o_held = held_r;

  // ===========================================================================
  // Margins from the registers
  // ===========================================================================

  // A slot may hold up to its limit, the larger of its floor and what the
  // other slots leave of the shared part, but never past its cap. room is
  // the limit less what it holds, and spare what it may still add while
  // another slot's take fills the shared part. The shared count is summed
  // here from the slot registers and not kept in a register of its own,
  // because its next value would add a sum over the slots to the returns,
  // which come late in the cycle.
  count_t              shared_used;
  margin_t             room         [SLOTS];
  margin_t             spare        [SLOTS];
  margin_t             below        [SLOTS];
  logic    [SLOTS-1:0] floor_fits   [NEEDS];
  logic    [SLOTS-1:0] cap_fits     [NEEDS];

  always_comb begin
    shared_used = '0;
    for (int slot = 0; slot < SLOTS; slot++) shared_used = shared_used + shared_r[slot];
    for (int slot = 0; slot < SLOTS; slot++) begin
      margin_t held;
      margin_t limit;
      held = margin_t'(held_r[slot]);
      limit = LIMIT_M - margin_t'(shared_used) + margin_t'(shared_r[slot]);
      spare[slot] = limit - held;
      if (limit > CAP_M) limit = CAP_M;
      if (limit < FLOOR_M) limit = FLOOR_M;
      room[slot] = limit - held;
      below[slot] = (held < FLOOR_M) ? FLOOR_M - held : ZERO_M;
      for (int need = 0; need < NEEDS; need++) begin
        floor_fits[need][slot] = held + margin_t'(NEED[need]) <= FLOOR_M;
        cap_fits[need][slot]   = held + margin_t'(NEED[need]) <= CAP_M;
      end
    end
  end

  // ===========================================================================
  // Flags
  // ===========================================================================

  // The cycle's take arrives late, so it only selects among margins formed
  // from the registers. Its own slot spends room, and the other slots see
  // the part of it that goes past the taking slot's floor. The cycle's
  // returns show in the flags from the next cycle.
  margin_t             take_amount;
  margin_t             take_over;
  logic    [SLOTS-1:0] fits_nxt     [NEEDS];
  logic    [SLOTS-1:0] fits_r       [NEEDS];

  always_comb begin
    margin_t take_below;
    take_amount = i_take_valid ? margin_t'(i_take_count) : ZERO_M;
    take_below  = ZERO_M;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_take_slot == mhj_pkg::slot_t'(slot)) take_below = below[slot];
    end
    take_over = (take_amount > take_below) ? take_amount - take_below : ZERO_M;

    for (int need = 0; need < NEEDS; need++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_take_valid && i_take_slot == mhj_pkg::slot_t'(slot)) begin
          fits_nxt[need][slot] = take_amount + margin_t'(NEED[need]) <= room[slot];
        end else begin
          fits_nxt[need][slot] = floor_fits[need][slot] ||
              (cap_fits[need][slot] && take_over + margin_t'(NEED[need]) <= spare[slot]);
        end
      end
    end
  end

  // Every slot is empty after reset, so every flag starts set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int need = 0; need < NEEDS; need++) fits_r[need] <= '1;
    end else begin
      fits_r <= fits_nxt;
    end
  end

  assign o_fits = fits_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Reference flags from the shared rule over the counts with the take added
  int               shared_sum;
  int               taken        [SLOTS];
  int               taken_over;
  logic [SLOTS-1:0] ref_fits_r   [NEEDS];

  always_comb begin
    shared_sum = 0;
    taken_over = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      shared_sum  = shared_sum + ((int'(held_r[slot]) > FLOOR) ? int'(held_r[slot]) - FLOOR : 0);
      taken[slot] = int'(held_r[slot]);
      if (i_take_valid && i_take_slot == mhj_pkg::slot_t'(slot)) begin
        taken[slot] = taken[slot] + int'(i_take_count);
      end
      taken_over = taken_over + ((taken[slot] > FLOOR) ? taken[slot] - FLOOR : 0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int need = 0; need < NEEDS; need++) begin
      if (!i_rst_n) begin
        ref_fits_r[need] <= '1;
      end else begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          ref_fits_r[need][slot] <= mhj_ht_pkg::share_fits(
              taken[slot], taken_over, FLOOR, CAP, SHARED, int'(NEED[need])
          );
        end
      end
    end
  end

  // verilog_format: off
  a_shared_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_sum == int'(shared_used));

  a_shared_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(shared_used) <= SHARED);

  for (genvar need = 0; need < NEEDS; need++) begin : g_need_check
    a_flags_match_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fits_r[need] == ref_fits_r[need]);
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_slot_shared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(shared_r[slot]) == ((int'(held_r[slot]) > FLOOR) ? int'(held_r[slot]) - FLOOR : 0));

    a_slot_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(held_r[slot]) <= CAP);

    a_return_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(i_return[slot]) <= taken[slot]);
  end
  // verilog_format: on
`endif

endmodule
