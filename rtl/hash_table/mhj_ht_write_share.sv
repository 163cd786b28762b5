// =============================================================================
// mhj_ht_write_share.sv : write floor and share of each slot
// =============================================================================

module mhj_ht_write_share #(
    parameter  int SLOTS      = 4,
    parameter  int CLIENT_CAP = 8,
    parameter  int COUNT_W    = 6,
    localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [     SLOTS-1:0] i_slot_clear,
    // write taken by the port, and whether it was sent above its floor
    input  logic                  i_take,
    input  logic [SLOT_IDX_W-1:0] i_take_slot,
    input  logic                  i_take_above,
    // response, with the floor bit the write carried
    input  logic                  i_resp,
    input  logic [SLOT_IDX_W-1:0] i_resp_slot,
    input  logic                  i_resp_above,
    output logic [     SLOTS-1:0] o_floor_held,
    output logic [   COUNT_W-1:0] o_held       [SLOTS],
    output logic [     SLOTS-1:0] o_id_ok
);

  // Each slot's floor is one write, sent with above_floor clear, and the
  // port's floor of the client is the sum of them. A slot's cap is the client
  // cap less the other slots' floors.
  localparam int SLOT_FLOOR = 1;
  localparam int SLOT_CAP = CLIENT_CAP - (SLOTS - 1) * SLOT_FLOOR;
  localparam int SHARED = CLIENT_CAP - SLOTS * SLOT_FLOOR;

  if (SHARED < 0 || SLOT_CAP >= (1 << COUNT_W)) begin : g_bad_share
    $error("mhj_ht_write_share: client cap out of range");
  end

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;

  logic   [SLOTS-1:0] floor_held_r;
  count_t             above_r      [SLOTS];
  count_t             above_sum;

  // ===========================================================================
  // Counts
  // ===========================================================================

  // A write is held from its take until its response. The port discards the
  // responses of a killed job without showing them, so those writes stay
  // counted until the slot clear, which follows the last of them at the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_held_r <= '0;
      for (int slot = 0; slot < SLOTS; slot++) above_r[slot] <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic slot_take;
        logic slot_resp;
        slot_take = i_take && i_take_slot == slot_idx_t'(slot);
        slot_resp = i_resp && i_resp_slot == slot_idx_t'(slot);
        if (i_slot_clear[slot]) begin
          floor_held_r[slot] <= 1'b0;
          above_r[slot]      <= '0;
        end else begin
          if (slot_take && !i_take_above) floor_held_r[slot] <= 1'b1;
          else if (slot_resp && !i_resp_above) floor_held_r[slot] <= 1'b0;
          above_r[slot] <= above_r[slot] + count_t'(slot_take && i_take_above) -
              count_t'(slot_resp && i_resp_above && above_r[slot] != '0);
        end
      end
    end
  end

  // A slot without its floor write sends the next one as its floor. A slot
  // holding it sends above the floor, within its slot cap and the client's
  // writes above the floors.
  always_comb begin
    above_sum = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_held[slot] = above_r[slot] + count_t'(floor_held_r[slot]);
      above_sum    = above_sum + above_r[slot];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_id_ok[slot] = !floor_held_r[slot] ||
          (o_held[slot] < count_t'(SLOT_CAP) && above_sum < count_t'(SHARED));
    end
  end

  assign o_floor_held = floor_held_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int held_sum;
  int floor_sum;

  always_comb begin
    held_sum  = 0;
    floor_sum = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      held_sum += int'(o_held[slot]);
      floor_sum += int'(floor_held_r[slot]);
    end
  end

  // verilog_format: off
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resp |-> i_slot_clear[i_resp_slot] ||
      (i_resp_above ? above_r[i_resp_slot] != '0 : floor_held_r[i_resp_slot]));

  a_floor_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && !i_take_above |-> !floor_held_r[i_take_slot]);

  a_above_in_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && i_take_above |-> above_sum < count_t'(SHARED) &&
      o_held[i_take_slot] < count_t'(SLOT_CAP));

  a_client_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_sum <= CLIENT_CAP && held_sum - floor_sum <= SHARED);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_slot_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_held[slot] <= count_t'(SLOT_CAP));
  end
  // verilog_format: on
`endif

endmodule
