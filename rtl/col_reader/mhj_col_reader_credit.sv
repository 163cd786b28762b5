// =============================================================================
// mhj_col_reader_credit.sv : destination credits by slot at the pick
// =============================================================================

module mhj_col_reader_credit
  import mhj_pkg::*;
#(
    parameter  build_e BUILD  = BUILD_LARGE,
    parameter  int     FLOOR  = 0,
    parameter  int     CAP    = DEST_CREDITS,
    parameter  int     SHARED = DEST_CREDITS,
    localparam int     SLOTS  = num_slots(BUILD)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [SLOTS-1:0] i_take,
    input  logic [SLOTS-1:0] i_return,
    output logic [SLOTS-1:0] o_ok
);

  localparam int HELD_W = $clog2(CAP + 1);
  localparam int SHARED_W = $clog2(SHARED + 1);

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [SHARED_W-1:0] shared_t;

  // ===========================================================================
  // Counts
  // ===========================================================================

  // A slot holds a credit from its pick to the registered return of its
  // queue. Credits held above a slot's floor count against the shared part.
  held_t   [SLOTS-1:0] held_r;
  shared_t             shared_r;
  logic    [SLOTS-1:0] shared_up;
  logic    [SLOTS-1:0] shared_down;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      shared_up[slot] = i_take[slot] && !i_return[slot] && int'(held_r[slot]) >= FLOOR;
      shared_down[slot] = i_return[slot] && !i_take[slot] && int'(held_r[slot]) > FLOOR;
      o_ok[slot]        = int'(held_r[slot]) < FLOOR ||
          (int'(held_r[slot]) < CAP && int'(shared_r) < SHARED);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      shared_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        held_r[slot] <= held_r[slot] + held_t'(i_take[slot]) - held_t'(i_return[slot]);
      end
      shared_r <= shared_r + shared_t'($countones(shared_up)) - shared_t'($countones(shared_down));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int shared_sum;

  always_comb begin
    shared_sum = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (int'(held_r[slot]) > FLOOR) shared_sum += int'(held_r[slot]) - FLOOR;
    end
  end

  a_shared_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(shared_r) == shared_sum);

  a_shared_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(shared_r) <= SHARED);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_held_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(held_r[slot]) <= CAP);

    a_take_ok :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[slot] |-> o_ok[slot]);

    a_return_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_return[slot] |-> held_r[slot] != '0);
  end
`endif

endmodule
