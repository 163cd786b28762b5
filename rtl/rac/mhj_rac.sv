// =============================================================================
// mhj_rac.sv : job end fence, slot release and completion hand-over
// =============================================================================

module mhj_rac #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int MAX_BANKS = mhj_pkg::MAX_BANKS,
    localparam int ERR_SOURCES = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // bank allocation
    input  logic                 [    SLOTS-1:0] i_bank_req,
    input  logic                 [          2:0] i_bank_log2        [      SLOTS],
    output logic                 [    SLOTS-1:0] o_bank_grant,
    output logic                 [          3:0] o_bank_base        [      SLOTS],
    output logic                 [          2:0] o_bank_group_log2  [      SLOTS],
    output logic                                 o_gen_bump_valid,
    output logic                 [MAX_BANKS-1:0] o_gen_bump_mask,
    input  logic                 [MAX_BANKS-1:0] i_bank_ready,
    input  logic                 [    SLOTS-1:0] i_bank_bump,
    output logic                 [    SLOTS-1:0] o_bank_swept,
    // job end from the sequencers
    input  logic                 [    SLOTS-1:0] i_end_valid,
    input  mhj_pkg::cpl_t                        i_end_cpl          [      SLOTS],
    output logic                 [    SLOTS-1:0] o_end_ready,
    input  mhj_pkg::slot_state_t                 i_slot_state       [      SLOTS],
    // quiesce inputs
    input  logic                 [          1:0] i_mem_busy         [      SLOTS],
    input  logic                 [    SLOTS-1:0] i_col_idle,
    input  logic                 [    SLOTS-1:0] i_norm_idle,
    input  logic                 [    SLOTS-1:0] i_ht_idle,
    input  logic                 [    SLOTS-1:0] i_rw_idle,
    input  logic                 [    SLOTS-1:0] i_sort_idle,
    /* verilator lint_off UNUSEDSIGNAL */  // checked by assertion only
    input  mhj_pkg::err_evt_t                    i_err              [ERR_SOURCES],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 [    SLOTS-1:0] o_slot_quiet,
    output logic                 [    SLOTS-1:0] o_slot_clear,
    output logic                 [    SLOTS-1:0] o_slot_release,
    // scratch pages of the ending job
    output logic                 [    SLOTS-1:0] o_page_release,
    input  logic                 [    SLOTS-1:0] i_page_release_done,
    // completions to the host interface
    output logic                                 o_cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // checked by assertion only
    input  logic                                 i_cpl_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output mhj_pkg::cpl_t                        o_cpl
);

  import mhj_pkg::*;

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  typedef enum logic [2:0] {
    END_IDLE,
    END_QUIESCE,
    END_FENCE,
    END_CLEAR,
    END_PAGES,
    END_RELEASE,
    END_PUSH
  } end_state_e;

  // ===========================================================================
  // Bank owner table
  // ===========================================================================

  logic [SLOTS-1:0] bank_free;

  mhj_rac_banks #(
      .BUILD(BUILD)
  ) u_banks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (i_bank_req),
      .i_log2      (i_bank_log2),
      .o_grant     (o_bank_grant),
      .o_base      (o_bank_base),
      .o_group_log2(o_bank_group_log2),
      .o_bump_valid(o_gen_bump_valid),
      .o_bump_mask (o_gen_bump_mask),
      .i_bank_ready(i_bank_ready),
      .i_bump      (i_bank_bump),
      .o_swept     (o_bank_swept),
      .i_free      (bank_free),
      .i_owner_idle(i_ht_idle)
  );

  // ===========================================================================
  // Completion hand-over
  // ===========================================================================

  // The host interface reserved an entry for the job at its grant, so it
  // takes the completion in the cycle it is offered and nothing waits here.
  logic                        cpl_push;
  cpl_t                        cpl_push_data;

  // ===========================================================================
  // End sequence per slot
  // ===========================================================================

  end_state_e                  state_r       [SLOTS];
  cpl_t                        cpl_r         [SLOTS];
  logic       [     SLOTS-1:0] quiet;
  logic       [     SLOTS-1:0] fence_req;
  logic       [     SLOTS-1:0] fence_grant;
  logic       [SLOT_IDX_W-1:0] fence_idx;
  logic                        fence_valid;
  logic       [     SLOTS-1:0] pushing;
  logic       [     SLOTS-1:0] pages_back_r;
  logic       [     SLOTS-1:0] pages_ready;
  logic       [     SLOTS-1:0] release_pick;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_end
    // The epoch stays put from the end request to the release, because the
    // shadow commits only after the release.
    assign quiet[slot] = !i_mem_busy[slot][i_slot_state[slot].epoch[0]] && i_col_idle[slot] &&
        i_norm_idle[slot] && i_ht_idle[slot] && i_rw_idle[slot] && i_sort_idle[slot];

    // Registered for timing. Every error source is busy in the cycle before
    // it raises an error, so a quiet one cycle old still follows every error.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) o_slot_quiet[slot] <= 1'b0;
      else o_slot_quiet[slot] <= quiet[slot];
    end

    assign o_end_ready[slot] = (state_r[slot] == END_IDLE) && i_rst_n;
    assign fence_req[slot] = (state_r[slot] == END_FENCE);
    assign bank_free[slot] = (state_r[slot] == END_CLEAR);
    assign o_slot_clear[slot] = (state_r[slot] == END_CLEAR);
    assign o_page_release[slot] = (state_r[slot] == END_CLEAR);
    assign o_slot_release[slot] = (state_r[slot] == END_RELEASE);
    assign pushing[slot] = (state_r[slot] == END_PUSH);

    assign pages_ready[slot] = (state_r[slot] == END_PAGES) &&
        (pages_back_r[slot] || i_page_release_done[slot]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pages_back_r[slot] <= 1'b0;
      end else if (!(state_r[slot] inside {END_CLEAR, END_PAGES})) begin
        pages_back_r[slot] <= 1'b0;
      end else if (i_page_release_done[slot]) begin
        pages_back_r[slot] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[slot] <= END_IDLE;
      end else begin
        case (state_r[slot])
          END_IDLE: begin
            if (i_end_valid[slot] && o_end_ready[slot]) state_r[slot] <= END_QUIESCE;
          end

          // Quiet is exact, so one quiet cycle is enough. It is checked
          // again here because the end request follows a registered quiet.
          END_QUIESCE: begin
            if (quiet[slot]) state_r[slot] <= END_FENCE;
          end

          END_FENCE: begin
            if (fence_grant[slot]) state_r[slot] <= END_CLEAR;
          end

          END_CLEAR: state_r[slot] <= END_PAGES;

          // Every page list and the unused reservation are back in the pool
          // before the slot can commit its next job.
          END_PAGES: begin
            if (release_pick[slot]) state_r[slot] <= END_RELEASE;
          end

          END_RELEASE: state_r[slot] <= END_PUSH;
          END_PUSH:    state_r[slot] <= END_IDLE;
          default:     state_r[slot] <= END_IDLE;
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (state_r[slot] == END_IDLE && i_end_valid[slot]) cpl_r[slot] <= i_end_cpl[slot];
    end
  end

  // One slot a cycle passes the fence, so clears, releases and completions
  // keep one order.
  mhj_rr_arb #(
      .N(SLOTS)
  ) u_fence_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fence_req),
      .i_advance  (fence_valid),
      .o_grant    (fence_grant),
      .o_grant_idx(fence_idx),
      .o_valid    (fence_valid)
  );

  // Page returns take a few cycles and may finish together, so one slot a
  // cycle moves on to keep releases and pushes apart.
  always_comb begin
    release_pick = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (pages_ready[slot]) release_pick = {{(SLOTS - 1) {1'b0}}, 1'b1} << unsigned'(slot);
    end
  end

  assign cpl_push = |pushing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_cpl_valid <= 1'b0;
    else o_cpl_valid <= cpl_push;
  end

  always_ff @(posedge i_clk) begin
    if (cpl_push) o_cpl <= cpl_push_data;
  end

  always_comb begin
    cpl_push_data = cpl_r[0];
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pushing[slot]) cpl_push_data = cpl_r[slot];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_assert
    logic held_r;
    cpl_t held_cpl_r;

    always_ff @(posedge i_clk) begin
      held_r     <= i_end_valid[slot] && !o_end_ready[slot];
      held_cpl_r <= i_end_cpl[slot];
    end

    a_end_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_r |-> i_end_valid[slot] && i_end_cpl[slot] == held_cpl_r);

    a_release_after_pages :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_release[slot] |-> $past(
        release_pick[slot]
    ));

    a_push_after_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pushing[slot] |-> $past(
        o_slot_release[slot]
    ));

    a_clear_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_clear[slot] |-> quiet[slot]);

    // The sequencer ends a job only once it is quiet, so every error of the
    // job has been seen by then and its status is final.
    logic late_error;

    always_comb begin
      late_error = 1'b0;
      for (int source = 0; source < ERR_SOURCES; source++) begin
        if (i_err[source].valid && i_err[source].tag.slot == slot_t'(slot) &&
            i_err[source].tag.epoch == i_slot_state[slot].epoch) begin
          late_error = 1'b1;
        end
      end
    end

    a_no_late_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[slot] != END_IDLE |-> !late_error);
  end

  a_one_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_slot_clear));

  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_slot_release));

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pushing));

  // the host interface holds an entry for every job that ends
  a_cpl_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_valid |-> i_cpl_ready);

  a_fence_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_valid |-> int'(fence_idx) < SLOTS);
`endif

endmodule
