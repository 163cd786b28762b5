// =============================================================================
// mhj_bank_owner_fv.sv : formal harness of hash bank ownership
// =============================================================================

module mhj_bank_owner_fv #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_SMALL,
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int BANKS = mhj_pkg::num_banks(BUILD),
    localparam int MAX_BANKS = mhj_pkg::MAX_BANKS,
    localparam int ERR_SOURCES = 4
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                 [    SLOTS-1:0] i_bank_req,
    input logic                 [          2:0] i_bank_log2        [      SLOTS],
    input logic                 [MAX_BANKS-1:0] i_bank_ready,
    input logic                 [    SLOTS-1:0] i_bank_bump,
    input logic                 [    SLOTS-1:0] i_end_valid,
    input mhj_pkg::cpl_t                        i_end_cpl          [      SLOTS],
    input mhj_pkg::slot_state_t                 i_slot_state       [      SLOTS],
    input logic                 [          1:0] i_mem_busy         [      SLOTS],
    input logic                 [    SLOTS-1:0] i_col_idle,
    input logic                 [    SLOTS-1:0] i_norm_idle,
    input logic                 [    SLOTS-1:0] i_ht_idle,
    input logic                 [    SLOTS-1:0] i_rw_idle,
    input logic                 [    SLOTS-1:0] i_sort_idle,
    input mhj_pkg::err_evt_t                    i_err              [ERR_SOURCES],
    input logic                 [    SLOTS-1:0] i_page_release_done,
    input logic                                 i_cpl_ready
);

  import mhj_pkg::*;

  // quiet cycles the specification asks for before the fence, one because
  // quiet is exact
  localparam int FENCE_HOLD = 1;
  localparam int RUN_W = $clog2(FENCE_HOLD + 1);
  localparam int BANKS_LOG2 = $clog2(BANKS);

  typedef logic [BANKS-1:0] bank_mask_t;
  typedef logic [RUN_W-1:0] run_t;

  // ===========================================================================
  // Controller under proof
  // ===========================================================================

  logic [    SLOTS-1:0] bank_grant;
  logic [          3:0] bank_base      [SLOTS];
  logic [          2:0] group_log2     [SLOTS];
  logic                 gen_bump_valid;
  logic [MAX_BANKS-1:0] gen_bump_mask;
  logic [    SLOTS-1:0] end_ready;
  logic [    SLOTS-1:0] slot_quiet;
  logic [    SLOTS-1:0] slot_clear;
  logic [    SLOTS-1:0] slot_release;
  logic [    SLOTS-1:0] page_release;
  logic                 cpl_valid;
  cpl_t                 cpl;

  mhj_rac #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_bank_req         (i_bank_req),
      .i_bank_log2        (i_bank_log2),
      .o_bank_grant       (bank_grant),
      .o_bank_base        (bank_base),
      .o_bank_group_log2  (group_log2),
      .o_gen_bump_valid   (gen_bump_valid),
      .o_gen_bump_mask    (gen_bump_mask),
      .i_bank_ready       (i_bank_ready),
      .i_bank_bump        (i_bank_bump),
      .i_end_valid        (i_end_valid),
      .i_end_cpl          (i_end_cpl),
      .o_end_ready        (end_ready),
      .i_slot_state       (i_slot_state),
      .i_mem_busy         (i_mem_busy),
      .i_col_idle         (i_col_idle),
      .i_norm_idle        (i_norm_idle),
      .i_ht_idle          (i_ht_idle),
      .i_rw_idle          (i_rw_idle),
      .i_sort_idle        (i_sort_idle),
      .i_err              (i_err),
      .o_slot_quiet       (slot_quiet),
      .o_slot_clear       (slot_clear),
      .o_slot_release     (slot_release),
      .o_page_release     (page_release),
      .i_page_release_done(i_page_release_done),
      .o_cpl_valid        (cpl_valid),
      .i_cpl_ready        (i_cpl_ready),
      .o_cpl              (cpl)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset comes first and every other input is free.
  logic first_r = 1'b1;
  logic reset_seen_r = 1'b0;
  logic checked_r = 1'b0;
  logic checking;
  logic stepping;

  // stepping: this cycle and the one before are both checked
  assign checking = reset_seen_r && i_rst_n;
  assign stepping = checking && checked_r;

  always_ff @(posedge i_clk) begin
    first_r   <= 1'b0;
    checked_r <= checking;
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // ===========================================================================
  // Owner table
  // ===========================================================================

  bank_mask_t owned          [SLOTS];
  bank_mask_t owned_prev_r   [SLOTS];
  bank_mask_t owned_any;
  bank_mask_t owned_any_prev;
  bank_mask_t ready_prev_r;

  always_comb begin
    owned_any      = '0;
    owned_any_prev = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      owned[slot]    = u_dut.u_banks.owned_r[slot];
      owned_any      = owned_any | owned[slot];
      owned_any_prev = owned_any_prev | owned_prev_r[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    ready_prev_r <= i_bank_ready[BANKS-1:0];
    for (int slot = 0; slot < SLOTS; slot++) owned_prev_r[slot] <= owned[slot];
  end

  // ===========================================================================
  // Fence tracking
  // ===========================================================================

  // A slot is ending from the cycle after its end request is taken until its
  // release. It is fenced once its hash table has been idle for FENCE_HOLD
  // consecutive cycles while ending.
  logic [SLOTS-1:0] ending_r;
  logic [SLOTS-1:0] fenced_r;
  run_t             idle_run_r[SLOTS];

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || slot_release[slot]) begin
        ending_r[slot]   <= 1'b0;
        fenced_r[slot]   <= 1'b0;
        idle_run_r[slot] <= '0;
      end else begin
        if (i_end_valid[slot] && end_ready[slot]) ending_r[slot] <= 1'b1;
        if (!ending_r[slot] || !i_ht_idle[slot]) begin
          idle_run_r[slot] <= '0;
        end else if (idle_run_r[slot] != run_t'(FENCE_HOLD)) begin
          idle_run_r[slot] <= idle_run_r[slot] + 1'b1;
        end
        if (ending_r[slot] && i_ht_idle[slot] && idle_run_r[slot] >= run_t'(FENCE_HOLD - 1))
          fenced_r[slot] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  function automatic bank_mask_t group_mask(logic [3:0] base, logic [2:0] size_log2);
    bank_mask_t mask;
    for (int bank = 0; bank < BANKS; bank++) begin
      mask[bank] = (bank >= int'(base)) && (bank < int'(base) + (1 << size_log2));
    end
    return mask;
  endfunction

  logic exclusive_ok;

  always_comb begin
    exclusive_ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = slot + 1; other < SLOTS; other++) begin
        if ((owned[slot] & owned[other]) != '0) exclusive_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) p_exclusive : assert (exclusive_ok);
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    logic granted;
    logic released;

    assign granted  = (owned[slot] & ~owned_prev_r[slot]) != '0;
    assign released = (owned_prev_r[slot] != '0) && (owned[slot] == '0);

    // an owned group is aligned, whole and reported at the ports
    bank_mask_t shape_mask;
    logic       shape_ok;

    assign shape_mask = group_mask(bank_base[slot], group_log2[slot]);
    assign shape_ok = (owned[slot] == shape_mask) && (int'(group_log2[slot]) <= BANKS_LOG2) &&
        ((int'(bank_base[slot]) & ((1 << group_log2[slot]) - 1)) == 0);

    always_ff @(posedge i_clk) begin
      if (checking && owned[slot] != '0) p_group_shape : assert (shape_ok);

      // a granted bank was free and swept in the cycle before
      if (stepping) begin
        p_grant_free :
        assert ((owned[slot] & ~owned_prev_r[slot] & (owned_any_prev | ~ready_prev_r)) == '0);
      end

      // a group is taken whole from nothing, or given back whole
      if (stepping && owned_prev_r[slot] != '0)
        p_owned_stable : assert (owned[slot] == owned_prev_r[slot] || owned[slot] == '0);

      // banks leave their owner only behind the fence of its job end
      if (stepping && released) p_release_fenced : assert (fenced_r[slot]);
    end

    always_ff @(posedge i_clk) begin
      if (stepping) begin
        c_granted : cover (granted);
        c_released : cover (released);
      end
    end
  end

  // reachability: a bank given back by slot 0 is granted to the last slot
  bank_mask_t given_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) given_back_r <= '0;
    else if (stepping && owned[0] == '0) given_back_r <= given_back_r | owned_prev_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (stepping) begin
      c_regrant : cover ((owned[SLOTS-1] & given_back_r) != '0);
      c_both : cover (owned[0] != '0 && owned[SLOTS-1] != '0);
    end
  end

endmodule
