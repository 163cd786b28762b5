// =============================================================================
// tb_mhj_top_pending.svh : jobs ending into a full completion ring
// =============================================================================

  // ===========================================================================
  // Tests: pending completion entries
  // ===========================================================================

  localparam int PENDING_FREE_LIMIT = 512;
  localparam int PENDING_REUSE_LIMIT = 40000;

  // Context 0 leaves its two-entry completion ring full, then gets a long
  // active job and a shadow behind it, and the active one is aborted. Both
  // jobs must give back their slot, pages and memory tags within the reclaim
  // bound while their completions wait, another context must take the slot,
  // and both completions must land in ring order once the host makes room.
  task automatic test_cpl_pending();
    /* verilator no_inline_task */
    localparam int A = 0;
`ifdef MHJ_SMALL
    localparam int LONG_BUILD = 1500;
    localparam int LONG_PROBE = 30000;
`else
    localparam int LONG_BUILD = 3000;
    localparam int LONG_PROBE = 60000;
`endif
    gen_t      g;
    desc_t     desc;
    job_expect e;
    bit [31:0] data;
    int        slot;
    longint    abort_at;
    longint    last_busy;
    longint    free_at;
    longint    reuse_at;

    ctx_open(A, 1, 1, 1'b0);
    for (int c = 1; c <= SLOTS; c++) ctx_open(c, 3);
    hold_head[A] = 1'b1;

    // fill the completion ring
    for (int n = 0; n < 2; n++) begin
      g = gen_default(random_join_plan(8'($urandom_range(5))), 100, 100);
      enqueue(A, jobs.make_join(A, g), 1'b1, 1'b0, e);
    end
    poll_until(creg(A, CTX_CQ_TAIL), 32'hFFFF, 2);
    while (exp_q[A].size() != 0) @(posedge clk);

    // a long active job and a shadow behind it
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0), LONG_BUILD, LONG_PROBE);
    g.unique_build = 1'b1;
    enqueue(A, jobs.make_join(A, g), 1'b0, 1'b0, e);
    g = gen_default(random_join_plan(JT_INNER), 300, 300);
    enqueue(A, jobs.make_join(A, g), 1'b0, 1'b0, e);
    reg_write(creg(A, CTX_SQ_TAIL), 32'(sw_tail[A]));
    slot = -1;
    while (slot < 0) begin
      @(posedge clk);
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dut.u_sched.active[s] && int'(u_dut.u_sched.active_ctx[s]) == A &&
            u_dut.u_sched.shadow_valid[s] && int'(u_dut.u_sched.shadow_ctx[s]) == A)
          slot = s;
      end
    end

    // One more context streams than there are other slots, so one of them
    // waits for the slot the aborted jobs release.
    for (int c = 1; c <= SLOTS; c++) begin
      automatic int ctx = c;
      fork
        stream(ctx, 12);
      join_none
    end
    wait_cycles(800);
    reg_read(creg(A, CTX_CQ_TAIL), data);
    if (data[15:0] != 16'd2) $fatal(1, "%s: a completion was written into the full ring", test_name);

    // abort the active job, the shadow ends without running
    reg_write(creg(A, CTX_CTRL), CTRL_ABORT);
    abort_at = cycle;
    for (int j = 0; j < 2; j++) begin
      exp_q[A][j].result.status = ST_ABORTED;
      exp_q[A][j].result.rows_exact = 1'b0;
      exp_q[A][j].result.pairs_exact = 1'b0;
    end
    exp_q[A][0].allow_ok = 1'b1;
    exp_q[A][1].result.rows = 0;
    exp_q[A][1].result.rows_exact = 1'b1;

    // Both jobs leave the scheduler once their slot is quiet. The slot's tags
    // are the jobs' own until the release, unless another context already
    // holds its shadow, so their last busy cycle is the jobs' last response.
    last_busy = abort_at;
    while (u_dut.ctx_busy[A]) begin
      if (u_dut.mem_busy[slot] != 2'b00 &&
          !(u_dut.u_sched.shadow_valid[slot] && int'(u_dut.u_sched.shadow_ctx[slot]) != A))
        last_busy = cycle;
      @(posedge clk);
      if (cycle - abort_at > 200000) $fatal(1, "%s: jobs not ended after the abort", test_name);
    end
    free_at = cycle;
    if (u_dut.ctx_resv[A] != 0 || u_dut.ctx_drawn[A] != 0)
      $fatal(1, "%s: pages still held at the release", test_name);
    $display("[%0d] %s: slot %0d, last response %0d cycles after the abort, released %0d cycles after it",
             cycle, test_name, slot, last_busy - abort_at, free_at - last_busy);
    if (free_at - last_busy > PENDING_FREE_LIMIT)
      $fatal(1, "%s: resources free %0d cycles after the last response, over %0d", test_name,
             free_at - last_busy, PENDING_FREE_LIMIT);

    // both completions wait in their entries, and the context stays busy
    reg_read(creg(A, CTX_CQ_TAIL), data);
    if (data[15:0] != 16'd2) $fatal(1, "%s: completion written into the full ring", test_name);
    u_host.read_expect(creg(A, CTX_STATUS), STATUS_BUSY | STATUS_CPL_WAIT,
                       STATUS_BUSY | STATUS_CPL_WAIT);

    // another context takes the slot while the completions still wait
    reuse_at = -1;
    while (reuse_at < 0) begin
      @(posedge clk);
      if ((u_dut.u_sched.active[slot] && int'(u_dut.u_sched.active_ctx[slot]) != A) ||
          (u_dut.u_sched.shadow_valid[slot] && int'(u_dut.u_sched.shadow_ctx[slot]) != A))
        reuse_at = cycle;
      if (cycle - free_at > PENDING_REUSE_LIMIT)
        $fatal(1, "%s: slot %0d not taken by another context", test_name, slot);
    end
    reg_read(creg(A, CTX_CQ_TAIL), data);
    if (data[15:0] != 16'd2)
      $fatal(1, "%s: completion written before the host made room", test_name);
    $display("[%0d] %s: slot %0d granted to another context %0d cycles after its release", cycle,
             test_name, slot, reuse_at - free_at);

    // the host makes room, and both completions land in ring order
    hold_head[A] = 1'b0;
    while (exp_q[A].size() != 0) @(posedge clk);
    poll_until(creg(A, CTX_STATUS), STATUS_BUSY | STATUS_CPL_WAIT, 0);
    reg_write(creg(A, CTX_CTRL), CTRL_ENABLE);
    finish_test();
  endtask
