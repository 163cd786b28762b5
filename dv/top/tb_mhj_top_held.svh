// =============================================================================
// tb_mhj_top_held.svh : other contexts beside held completion and log writes
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int HCQ_HELD_JOBS = 4;
  localparam int HCQ_JOIN_BUILD = 200;
  localparam int HCQ_JOIN_PROBE = 600;
  localparam int HCQ_SORT_ROWS = 300;
  localparam int HCQ_OTHER_JOBS = 6;
  localparam int HCQ_MARGIN_PCT = 100;
  localparam int HOLD_SLACK = 2000;
  localparam int HOLD_LIMIT = 200000;
  localparam int RELEASE_LIMIT = 100000;
  localparam int HOLD_FOREVER = 100_000_000;
  localparam int KHW_SETTLE = 3000;
  localparam int KHW_OTHER_ROWS = 256;
`ifdef MHJ_SMALL
  localparam int KHW_HELD_ROWS = 1024;
`else
  localparam int KHW_HELD_ROWS = 3000;
`endif

  // ===========================================================================
  // Completion writes of one context at the memory port
  // ===========================================================================

  // The most completion writes of context 0 outstanding at once
  bit hcq_count_on = 1'b0;
  int hcq_peak = 0;

  always @(posedge clk) begin
    if (rst_n && hcq_count_on) begin
      int held;
      held = u_mem.outstanding_in(cq_base[0], cq_base[0] + u64_t'(CPL_BYTES << ring_log2[0]) - 1,
                                  1'b1);
      if (held > hcq_peak) hcq_peak = held;
    end
  end

  function automatic bit held_all_done();
    for (int c = 0; c < CTXS; c++) if (exp_q[c].size() != 0 || sort_q[c].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit held_ctx_done(int c);
    return exp_q[c].size() == 0 && sort_q[c].size() == 0;
  endfunction

  // Waits up to limit cycles for every job of context c, and gives the cycles taken or -1
  task automatic held_wait_ctx(int c, longint from, longint limit, output longint took);
    /* verilator no_inline_task */
    while (!held_ctx_done(c) && cycle < from + limit) wait_cycles(10);
    took = held_ctx_done(c) ? cycle - from : -1;
  endtask

  task automatic held_wait_all(string what, string failures[$]);
    /* verilator no_inline_task */
    longint from;
    from = cycle;
    while (!held_all_done() && cycle < from + RELEASE_LIMIT) wait_cycles(50);
    if (!held_all_done()) begin
      foreach (failures[i]) $display("%s: FAILED: %s", test_name, failures[i]);
      for (int c = 0; c < CTXS; c++)
        if (!held_ctx_done(c))
          $display("%s: ctx %0d still has %0d jobs without a completion", test_name, c,
                   exp_q[c].size() + sort_q[c].size());
      $fatal(1, "%s: %s: not every job completed within %0d cycles of the release (interface specification, section 15.1)",
             test_name, what, RELEASE_LIMIT);
    end
    $display("[%0d] %s: %s: every job completed %0d cycles after the release", cycle, test_name,
             what, cycle - from);
  endtask

  // A stream of on-chip joins and sorts on context c, in turn
  task automatic hcq_other_stream(int c);
    /* verilator no_inline_task */
    for (int n = 0; n < HCQ_OTHER_JOBS; n++) begin
      if (n % 2 == 0) mix_submit(c, KIND_JOIN, iso_join_job(c, HCQ_JOIN_BUILD, HCQ_JOIN_PROBE));
      else mix_submit(c, KIND_SORT, iso_sort_job(c, HCQ_SORT_ROWS));
    end
  endtask

  // ===========================================================================
  // Test: another context's jobs beside held completion writes
  // ===========================================================================

  task automatic test_held_cq_writes();
    /* verilator no_inline_task */
    localparam int H = 0;
    localparam int J = 1;
    u64_t      cq_lo;
    u64_t      cq_hi;
    bit [31:0] data;
    longint    rung;
    longint    alone;
    longint    bound;
    longint    took;
    int        held;
    int        held_cpl;
    string     failures[$];
    iso_scratch();
    ctx_open(H);
    mix_open(J);
    cq_lo = cq_base[H];
    cq_hi = cq_base[H] + u64_t'(CPL_BYTES << ring_log2[H]) - 1;

    // context 1's stream alone
    rung = cycle;
    hcq_other_stream(J);
    held_wait_ctx(J, rung, HOLD_LIMIT, alone);
    if (alone < 0) $fatal(1, "%s: ctx %0d's stream did not complete alone", test_name, J);
    bound = alone + alone * HCQ_MARGIN_PCT / 100 + HOLD_SLACK;
    $display("[%0d] %s: ctx %0d stream of %0d joins and sorts alone: %0d cycles, bound beside the held completions %0d",
             cycle, test_name, J, HCQ_OTHER_JOBS, alone, bound);

    // context 0's first job completes, then its completion responses are held
    submit(H, iso_join_job(H, HCQ_JOIN_BUILD, HCQ_JOIN_PROBE));
    while (exp_q[H].size() != 0) wait_cycles(10);
    u_mem.hold_writes(cq_lo, cq_hi, HOLD_FOREVER);
    hcq_peak = 0;
    hcq_count_on = 1'b1;
    for (int n = 0; n < HCQ_HELD_JOBS; n++) submit(H, iso_join_job(H, HCQ_JOIN_BUILD, HCQ_JOIN_PROBE));
    for (int n = 0; n < HOLD_LIMIT && u_mem.outstanding_in(cq_lo, cq_hi, 1'b1) == 0; n++)
      @(posedge clk);
    if (u_mem.outstanding_in(cq_lo, cq_hi, 1'b1) == 0)
      $fatal(1, "%s: ctx %0d wrote no further completion within %0d cycles", test_name, H,
             HOLD_LIMIT);
    held_cpl = cpl_writes[H];
    $display("[%0d] %s: ctx %0d completion write held at the port, %0d of its jobs waiting",
             cycle, test_name, H, exp_q[H].size());

    // context 1's stream again, while the completion is held
    rung = cycle;
    hcq_other_stream(J);
    held_wait_ctx(J, rung, bound, took);
    if (took < 0) begin
      failures.push_back($sformatf(
          "ctx %0d's %0d joins and sorts did not all complete within %0d cycles (alone %0d) while ctx %0d's completion write was held; completions of different contexts are written in any order and a held completion stalls only its own context (interface specification, sections 5.2 and 14.2)",
          J, HCQ_OTHER_JOBS, bound, alone, H));
      held_wait_ctx(J, rung, HOLD_LIMIT, took);
    end
    held = u_mem.outstanding_in(cq_lo, cq_hi, 1'b1);
    reg_read(creg(H, CTX_CQ_TAIL), data);
    $display("[%0d] %s: ctx %0d stream beside the held completion %s; ctx %0d has %0d completion writes held, CQ_TAIL %0d, at most %0d outstanding at once",
             cycle, test_name, J,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed in %0d cycles", took), H, held, data[15:0], hcq_peak);
    if (held == 0)
      failures.push_back($sformatf("no completion write of ctx %0d was held", H));
    if (data[15:0] != 16'd1 || exp_q[H].size() != HCQ_HELD_JOBS || cq_seen[H] != 16'd1)
      failures.push_back($sformatf(
          "ctx %0d counted completions while its completion write was held: CQ_TAIL %0d, %0d jobs waiting of %0d (interface specification, section 5.2)",
          H, data[15:0], exp_q[H].size(), HCQ_HELD_JOBS));
    if (hcq_peak > 1)
      failures.push_back($sformatf(
          "ctx %0d had %0d completion writes outstanding at once, more than one (interface specification, section 5.2)",
          H, hcq_peak));

    // release context 0
    u_mem.release_holds();
    held_wait_all("after the completion responses of ctx 0", failures);
    hcq_count_on = 1'b0;
    if (hcq_peak > 1)
      failures.push_back($sformatf(
          "ctx %0d had %0d completion writes outstanding at once after the release (interface specification, section 5.2)",
          H, hcq_peak));
    $display("%s: ctx %0d completion writes %0d while held, %0d in all", test_name, H,
             held_cpl, cpl_writes[H]);
    sort_check_pages("end of test");
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: another context's chain log beside a killed job's held log writes
  // ===========================================================================

  task automatic test_kill_held_writes();
    /* verilator no_inline_task */
    localparam int H = 0;
    localparam int J = 1;
    job_expect e;
    desc_t     other;
    u64_t      scratch_lo;
    u64_t      scratch_hi;
    longint    rung;
    longint    alone;
    longint    bound;
    longint    took;
    longint    abort_at;
    int        scratch_watch;
    int        pinned;
    int        held_cpl;
    int        log_writes;
    string     failures[$];
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(H);
    chain_open(J);
    scratch_lo = CHAIN_SCRATCH_BASE;
    scratch_hi = chain_scratch_end();

    // context 1's right outer join alone; its equal keys make a chain
    other = chain_equal_job(J, JT_RIGHT, KHW_OTHER_ROWS, 16, 16);
    scratch_watch = u_mem.add_watch(scratch_lo, scratch_hi);
    rung = cycle;
    chain_submit(J, other, e);
    held_wait_ctx(J, rung, HOLD_LIMIT, alone);
    if (alone < 0) $fatal(1, "%s: ctx %0d's join did not complete alone", test_name, J);
    if (u_mem.watch_writes(scratch_watch) == 0)
      $fatal(1, "%s: ctx %0d's join wrote no chain log alone", test_name, J);
    bound = alone + alone * HCQ_MARGIN_PCT / 100 + HOLD_SLACK;
    $display("[%0d] %s: ctx %0d right outer join of %0d equal build keys alone: %0d cycles, %0d chain log writes, bound beside the held writes %0d",
             cycle, test_name, J, KHW_OTHER_ROWS, alone, u_mem.watch_writes(scratch_watch),
             bound);

    // context 0's full outer join, whose scratch write responses are held
    u_mem.hold_writes(scratch_lo, scratch_hi, HOLD_FOREVER);
    chain_submit(H, chain_equal_job(H, JT_FULL, KHW_HELD_ROWS, 64, 32), e);
    for (int n = 0; n < HOLD_LIMIT && u_mem.outstanding_in(scratch_lo, scratch_hi, 1'b1) == 0; n++)
      @(posedge clk);
    if (u_mem.outstanding_in(scratch_lo, scratch_hi, 1'b1) == 0)
      $fatal(1, "%s: ctx %0d wrote no chain log within %0d cycles", test_name, H, HOLD_LIMIT);
    wait_cycles(KHW_SETTLE);
    if (exp_q[H].size() == 0)
      $fatal(1, "%s: ctx %0d completed with its scratch writes held", test_name, H);

    // abort it while they are held
    exp_q[H][0].result.status = ST_ABORTED;
    exp_q[H][0].result.rows_exact = 1'b0;
    exp_q[H][0].result.pairs_exact = 1'b0;
    abort_at = cycle;
    reg_write(creg(H, CTX_CTRL), CTRL_ABORT);
    wait_cycles(KHW_SETTLE);

    // keep holding what it has outstanding, and answer every later write
    pinned = u_mem.pin_writes(scratch_lo, scratch_hi);
    u_mem.release_holds();
    held_cpl = cpl_writes[H];
    $display("[%0d] %s: ctx %0d aborted at cycle %0d, %0d of its scratch writes held",
             cycle, test_name, H, abort_at, pinned);
    if (pinned == 0) $fatal(1, "%s: no scratch write of ctx %0d was held at the abort", test_name, H);

    // context 1's join again, while they are held
    other = chain_equal_job(J, JT_RIGHT, KHW_OTHER_ROWS, 16, 16);
    log_writes = u_mem.watch_writes(scratch_watch);
    rung = cycle;
    chain_submit(J, other, e);
    held_wait_ctx(J, rung, bound, took);
    if (took < 0) begin
      failures.push_back($sformatf(
          "ctx %0d's right outer join did not complete within %0d cycles (alone %0d) while %0d scratch writes of ctx %0d's aborted job were held; another context's abort never changes a context's output and every other slot keeps its floor of chain log writes (interface specification, sections 14.2 and 15.2)",
          J, bound, alone, pinned, H));
      held_wait_ctx(J, rung, HOLD_LIMIT, took);
    end
    $display("[%0d] %s: ctx %0d join beside the held writes %s, %0d scratch writes issued; ctx %0d has %0d writes still held",
             cycle, test_name, J,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed in %0d cycles", took),
             u_mem.watch_writes(scratch_watch) - log_writes, H, u_mem.pinned_writes());
    if (u_mem.pinned_writes() == 0)
      failures.push_back($sformatf("the held writes of ctx %0d were answered early", H));
    if (cpl_writes[H] != held_cpl || exp_q[H].size() == 0)
      failures.push_back($sformatf(
          "ctx %0d's aborted job wrote its completion while its scratch writes were held; a completion is written only after all of the job's write responses are back (interface specification, section 15.1)",
          H));

    // release context 0, whose responses are discarded
    u_mem.unpin_writes();
    held_wait_all("after the scratch write responses of ctx 0", failures);
    chain_pool_check("after the release");
    stream_finish(failures);
  endtask
