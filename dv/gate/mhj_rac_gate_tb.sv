// =============================================================================
// mhj_rac_gate_tb.sv : routed job end controller netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module mhj_rac_gate_tb;

  // Small-build port widths of the netlist
  localparam int SLOTS   = 2;
  localparam int BANKS   = 16;
  localparam int CPL_W   = 120;
  localparam int STATE_W = 27;
  localparam int ERR_W   = 60;
  localparam int IDLE    = 20;
  localparam int CYCLES  = 600;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic [        SLOTS-1:0] bank_req;
  logic [      3*SLOTS-1:0] bank_log2;
  logic [        SLOTS-1:0] bank_grant;
  logic [      4*SLOTS-1:0] bank_base;
  logic [      3*SLOTS-1:0] bank_group_log2;
  logic                     gen_bump_valid;
  logic [        BANKS-1:0] gen_bump_mask;
  logic [        BANKS-1:0] bank_ready;
  logic [        SLOTS-1:0] bank_bump;
  logic [        SLOTS-1:0] end_valid;
  logic [  CPL_W*SLOTS-1:0] end_cpl;
  logic [        SLOTS-1:0] end_ready;
  logic [STATE_W*SLOTS-1:0] slot_state;
  logic [      2*SLOTS-1:0] mem_busy;
  logic [        SLOTS-1:0] col_idle;
  logic [        SLOTS-1:0] norm_idle;
  logic [        SLOTS-1:0] ht_idle;
  logic [        SLOTS-1:0] rw_idle;
  logic [        SLOTS-1:0] sort_idle;
  logic [        ERR_W-1:0] err;
  logic [        SLOTS-1:0] slot_quiet;
  logic [        SLOTS-1:0] slot_clear;
  logic [        SLOTS-1:0] slot_release;
  logic [        SLOTS-1:0] page_release;
  logic [        SLOTS-1:0] page_release_done;
  logic                     cpl_valid;
  logic                     cpl_ready;
  logic [        CPL_W-1:0] cpl;
  int                       errors = 0;
  int                       ends = 0;
  int                       completions = 0;
  int                       seed = 23;

  always #1.25 clk = !clk;

  mhj_rac u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_bank_req         (bank_req),
      .i_bank_log2        (bank_log2),
      .o_bank_grant       (bank_grant),
      .o_bank_base        (bank_base),
      .o_bank_group_log2  (bank_group_log2),
      .o_gen_bump_valid   (gen_bump_valid),
      .o_gen_bump_mask    (gen_bump_mask),
      .i_bank_ready       (bank_ready),
      .i_bank_bump        (bank_bump),
      .i_end_valid        (end_valid),
      .i_end_cpl          (end_cpl),
      .o_end_ready        (end_ready),
      .i_slot_state       (slot_state),
      .i_mem_busy         (mem_busy),
      .i_col_idle         (col_idle),
      .i_norm_idle        (norm_idle),
      .i_ht_idle          (ht_idle),
      .i_rw_idle          (rw_idle),
      .i_sort_idle        (sort_idle),
      .i_err              (err),
      .o_slot_quiet       (slot_quiet),
      .o_slot_clear       (slot_clear),
      .o_slot_release     (slot_release),
      .o_page_release     (page_release),
      .i_page_release_done(page_release_done),
      .o_cpl_valid        (cpl_valid),
      .i_cpl_ready        (cpl_ready),
      .o_cpl              (cpl)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR at %0t: %s", $time, what);
  endtask

  // Control outputs, sampled before the clock edge
  task automatic check_outputs();
    if ((^{bank_grant, gen_bump_valid, end_ready, slot_quiet, slot_clear, slot_release,
           page_release, cpl_valid}) === 1'bx)
      fail($sformatf("control output unknown (grant %b bump %b end_ready %b quiet %b clear %b release %b pages %b cpl %b)",
                     bank_grant, gen_bump_valid, end_ready, slot_quiet, slot_clear,
                     slot_release, page_release, cpl_valid));
  endtask

  task automatic drive_idle();
    bank_req          = '0;
    bank_log2         = '0;
    bank_ready        = '1;
    bank_bump         = '0;
    end_valid         = '0;
    end_cpl           = '0;
    slot_state        = '0;
    mem_busy          = '0;
    col_idle          = '1;
    norm_idle         = '1;
    ht_idle           = '1;
    rw_idle           = '1;
    sort_idle         = '1;
    err               = '0;
    page_release_done = '0;
    cpl_ready         = 1'b1;
  endtask

  // Job ends on random slots while the pipelines are mostly idle. Page
  // release is answered in the next cycle.
  task automatic drive_random();
    end_valid = SLOTS'($urandom) & SLOTS'($urandom);
    for (int word = 0; word < CPL_W * SLOTS / 32 + 1; word++)
      end_cpl[word*32+:32] = $urandom;
    mem_busy          = ($urandom_range(0, 7) == 0) ? (2*SLOTS)'($urandom) : '0;
    col_idle          = ($urandom_range(0, 7) == 0) ? SLOTS'($urandom) : '1;
    ht_idle           = ($urandom_range(0, 7) == 0) ? SLOTS'($urandom) : '1;
    page_release_done = page_release;
  endtask

  initial begin
    void'($urandom(seed));

    // Reset from unknown state, inputs idle
    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(posedge clk);
    @(negedge clk);
    check_outputs();
    rst_n = 1'b1;

    for (int cycle = 0; cycle < IDLE + CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= IDLE) drive_random();
      #0.5;
      check_outputs();
      if (cycle < IDLE && end_ready !== '1) fail("idle slot does not take a job end");
      for (int slot = 0; slot < SLOTS; slot++) ends += (end_valid[slot] && end_ready[slot]);
      completions += (cpl_valid === 1'b1);
    end

    if (ends == 0 || completions == 0) fail("no job end went through");
    $display("job end controller gate level: %0d job ends taken, %0d completions, %0d errors",
             ends, completions, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
