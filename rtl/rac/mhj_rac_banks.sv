// =============================================================================
// mhj_rac_banks.sv : hash bank owner table and group allocation
// =============================================================================

module mhj_rac_banks #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int BANKS = mhj_pkg::num_banks(BUILD),
    localparam int MAX_BANKS = mhj_pkg::MAX_BANKS
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // requests, oldest first
    input  logic [    SLOTS-1:0] i_req,
    input  logic [          2:0] i_log2      [SLOTS],
    output logic [    SLOTS-1:0] o_grant,
    output logic [          3:0] o_base      [SLOTS],
    output logic [          2:0] o_group_log2[SLOTS],
    // generation bump of granted banks, and of owned banks between partitions
    input  logic [    SLOTS-1:0] i_bump,
    output logic                 o_bump_valid,
    output logic [MAX_BANKS-1:0] o_bump_mask,
    output logic [    SLOTS-1:0] o_swept,
    /* verilator lint_off UNUSEDSIGNAL */  // banks above the build's count never exist
    input  logic [MAX_BANKS-1:0] i_bank_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // release behind the fence
    input  logic [    SLOTS-1:0] i_free,
    input  logic [    SLOTS-1:0] i_owner_idle
);

  localparam int BANKS_LOG2 = $clog2(BANKS);
  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam logic [2:0] MAX_LOG2 = 3'(BANKS_LOG2);

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [BANKS-1:0] bank_mask_t;
  typedef logic [3:0] bank_idx_t;

  function automatic logic [SLOTS-1:0] lower_slots(int slot);
    logic [SLOTS-1:0] mask;
    for (int other = 0; other < SLOTS; other++) mask[other] = (other < slot);
    return mask;
  endfunction

  // ===========================================================================
  // Owner table
  // ===========================================================================

  logic [BANKS-1:0] owned_r   [SLOTS];
  logic [      3:0] base_r    [SLOTS];
  logic [      2:0] log2_r    [SLOTS];
  logic [SLOTS-1:0] owns;
  logic [BANKS-1:0] owned_any;
  logic [BANKS-1:0] avail;

  always_comb begin
    owned_any = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      owns[slot] = |owned_r[slot];
      owned_any  = owned_any | owned_r[slot];
    end
  end

  assign avail = ~owned_any & i_bank_ready[BANKS-1:0];

  // ===========================================================================
  // Request age
  // ===========================================================================

  // ahead_r[s][t]: slot t has waited longer than slot s. Arrivals in the same
  // cycle are ordered by slot index.
  logic [SLOTS-1:0] waiting_r;
  logic [SLOTS-1:0] ahead_r   [SLOTS];
  logic [SLOTS-1:0] live_req;
  logic [SLOTS-1:0] arrive;
  logic [SLOTS-1:0] oldest;

  assign live_req = i_req & ~owns & ~i_free;
  assign arrive   = live_req & ~waiting_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      oldest[slot] = waiting_r[slot] && live_req[slot] && ((ahead_r[slot] & live_req) == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      for (int slot = 0; slot < SLOTS; slot++) ahead_r[slot] <= '0;
    end else begin
      waiting_r <= live_req;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (arrive[slot]) begin
          ahead_r[slot] <= (waiting_r & live_req) | (arrive & lower_slots(slot));
        end else begin
          ahead_r[slot] <= ahead_r[slot] & live_req;
        end
      end
    end
  end

  // ===========================================================================
  // Group search for the oldest request
  // ===========================================================================

  logic [           2:0]            want_log2;
  logic [  BANKS_LOG2:0][BANKS-1:0] group_free;
  logic [     BANKS-1:0]            fit;
  logic                             found;
  logic [           3:0]            found_base;
  logic [     BANKS-1:0]            found_mask;
  logic                             grant_now;
  logic [SLOT_IDX_W-1:0]            grant_slot;

  always_comb begin
    want_log2  = '0;
    grant_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (oldest[slot]) begin
        want_log2  = (i_log2[slot] > MAX_LOG2) ? MAX_LOG2 : i_log2[slot];
        grant_slot = slot_idx_t'(slot);
      end
    end
  end

  always_comb begin
    for (int size_log2 = 0; size_log2 <= BANKS_LOG2; size_log2++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        group_free[size_log2][bank] = 1'b0;
        if (bank % (1 << size_log2) == 0) begin
          group_free[size_log2][bank] = 1'b1;
          for (int member = 0; member < (1 << size_log2); member++) begin
            if (!avail[bank+member]) group_free[size_log2][bank] = 1'b0;
          end
        end
      end
    end
  end

  assign fit = group_free[want_log2[$clog2(BANKS_LOG2+1)-1:0]];

  always_comb begin
    found      = 1'b0;
    found_base = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (fit[bank]) begin
        found      = 1'b1;
        found_base = bank_idx_t'(bank);
      end
    end
    // a full group wraps to zero before the subtract, giving all ones
    found_mask = ((bank_mask_t'(1) << (bank_mask_t'(1) << want_log2)) - 1'b1) << found_base;
  end

  assign grant_now = found && (|oldest);

  // a granted group is never owned, so the two masks never overlap
  bank_mask_t owned_bump;

  always_comb begin
    owned_bump = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_bump[slot]) owned_bump = owned_bump | owned_r[slot];
    end
  end

  // ===========================================================================
  // Swept groups
  // ===========================================================================

  // A bump clears the flag in its own cycle and the next, until the bank's
  // sweep shows in its ready, so a sequencer never starts on a group whose
  // sweep is still to begin.
  logic [SLOTS-1:0] swept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        swept_r[slot] <= owns[slot] && !i_free[slot] && !i_bump[slot] &&
            (owned_r[slot] & ~i_bank_ready[BANKS-1:0]) == '0 &&
            !(o_bump_valid && (o_bump_mask[BANKS-1:0] & owned_r[slot]) != '0);
      end
    end
  end

  assign o_swept = swept_r;

  // ===========================================================================
  // Grant and free
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grant      <= '0;
      o_bump_valid <= 1'b0;
      o_bump_mask  <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        owned_r[slot] <= '0;
        base_r[slot]  <= '0;
        log2_r[slot]  <= '0;
      end
    end else begin
      o_grant      <= '0;
      o_bump_valid <= grant_now || (i_bump & owns) != '0;
      o_bump_mask  <= '0;
      o_bump_mask[BANKS-1:0] <= (grant_now ? found_mask : '0) | owned_bump;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_free[slot]) begin
          owned_r[slot] <= '0;
          base_r[slot]  <= '0;
          log2_r[slot]  <= '0;
        end else if (grant_now && grant_slot == slot_idx_t'(slot)) begin
          o_grant[slot] <= 1'b1;
          owned_r[slot] <= found_mask;
          base_r[slot]  <= found_base;
          log2_r[slot]  <= want_log2;
        end
      end
    end
  end

  assign o_base       = base_r;
  assign o_group_log2 = log2_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_assert
    for (genvar other = slot + 1; other < SLOTS; other++) begin : g_pair
      a_exclusive :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (owned_r[slot] & owned_r[other]) == '0);
    end

    a_free_owner_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free[slot] && owns[slot] |-> i_owner_idle[slot]);

    a_bump_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bump[slot] |-> owns[slot]);

    a_group_shape :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owns[slot] |-> owned_r[slot] ==
        bank_mask_t'(((1 << (1 << log2_r[slot])) - 1) << base_r[slot]));
  end

  a_grant_free_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_now |-> (found_mask & ~avail) == '0);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_one_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(oldest));

  a_oldest_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (waiting_r & live_req) != '0 |-> oldest != '0);
`endif

endmodule
