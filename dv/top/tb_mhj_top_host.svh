// =============================================================================
// tb_mhj_top_host.svh : pending completions and host port reset tests
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int PEND_FREE_LIMIT = 512;
  localparam int PEND_QUIET = 2000;
`ifdef MHJ_SMALL
  localparam int PEND_LONG_BUILD = 1000;
  localparam int PEND_LONG_PROBE = 12000;
`else
  localparam int PEND_LONG_BUILD = 2000;
  localparam int PEND_LONG_PROBE = 40000;
`endif

  // ===========================================================================
  // Jobs without scratch traffic
  // ===========================================================================

  // A join whose build keys never put a fifth row in a bucket, so it writes
  // no chain log and reads nothing from scratch
  function automatic desc_t flat_join_job(int c, int build_rows, int probe_rows,
                                          bit [7:0] join_type = JT_INNER);
    plan_t  plan;
    tuple_t build     [$];
    tuple_t probe     [$];
    int     fill      [int];
    bit     used      [u64_t];
    int     group_log2;
    plan = join_plan(join_type, CT_UNSIGNED, 8, 1'b0);
    group_log2 = bank_group_log2(u64_t'(build_rows), BANKS);
    while (build.size() < build_rows) begin
      tuple_t tuple;
      int     bucket;
      tuple  = '{rand64(), 0, 0, 0};
      bucket = bucket_of(chain_key(plan, tuple), group_log2);
      if (!fill.exists(bucket)) fill[bucket] = 0;
      if (!used.exists(tuple[0]) && fill[bucket] < BUCKET_SLOTS) begin
        fill[bucket]++;
        used[tuple[0]] = 1'b1;
        build.push_back(tuple);
      end
    end
    for (int r = 0; r < probe_rows; r++) begin
      tuple_t tuple;
      if (roll(50)) tuple = build[$urandom_range(build.size() - 1)];
      else
        do tuple = '{rand64(), 0, 0, 0}; while (used.exists(tuple[0]));
      probe.push_back(tuple);
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // Watches every range a job reads or writes outside scratch
  function automatic void job_watches(int c, desc_t desc, bit [15:0] index, bit sort_job,
                                      ref int handles[$]);
    plan_t plan;
    u64_t  slot;
    slot = sq_base[c] + u64_t'(DESC_BYTES) * u64_t'(index & 16'(ring_size(c) - 1));
    handles.push_back(u_mem.add_watch(slot, slot + DESC_BYTES - 1));
    handles.push_back(u_mem.add_watch(desc.plan_addr, desc.plan_addr + PLAN_BYTES - 1));
    plan = image.read_plan(desc.plan_addr);
    for (int side = 0; side < (sort_job ? 1 : 2); side++) begin
      u64_t table_addr;
      u64_t rows;
      table_addr = side == 0 ? desc.build_table : desc.probe_table;
      rows = u64_t'(side == 0 ? desc.build_rows : desc.probe_rows);
      handles.push_back(u_mem.add_watch(table_addr, table_addr + TABLE_BYTES - 1));
      for (int i = 0; i < int'(plan.keys) && i < 4 && rows != 0; i++) begin
        column_ref_t entry;
        entry = image.read_column_ref(table_addr, i);
        handles.push_back(u_mem.add_watch(entry.data,
                                          entry.data + rows * u64_t'(plan.col_width[i]) - 1));
        if (entry.valid != 0)
          handles.push_back(u_mem.add_watch(entry.valid, entry.valid + (rows + 7) / 8 - 1));
      end
    end
    if (desc.out_size != 0)
      handles.push_back(u_mem.add_watch(desc.out_addr, desc.out_addr + desc.out_size - 1));
  endfunction

  function automatic longint watches_resp_last(int handles[$]);
    longint last = -1;
    foreach (handles[i])
    if (u_mem.watch_resp_last(handles[i]) > last) last = u_mem.watch_resp_last(handles[i]);
    return last;
  endfunction

  // ===========================================================================
  // Test: completions pending on a full ring
  // ===========================================================================

  // Context A fills its ring of four completions and the host stops
  // consuming. A long join and a shadow job of A are aborted; every other
  // slot holds an active and a shadow job of a filler context, so the job of
  // context C can only run in the slot that A releases.
  task automatic test_cq_pending();
    /* verilator no_inline_task */
    localparam int A = 0;
    localparam int C = 1;
    localparam bit [31:0] SLOTS_FULL = 32'(((1 << SLOTS) - 1) | (((1 << SLOTS) - 1) << 8));
    job_expect e;
    desc_t     desc_a;
    desc_t     desc_b;
    desc_t     desc_c;
    int        held_watch[$];
    int        region_watch;
    int        c_slot_watch;
    int        cpl_watch[2];
    longint    abort_at;
    longint    pages_at;
    longint    last_resp;
    longint    base;
    longint    c_grant_at;
    int        region_hits;
    int        a_slot;
    longint    tags_busy_at;
    longint    release_at = -1;
    bit [31:0] data;

    // ring full of completions the host has not consumed
    ctx_open(A, 2, 1, 1'b0);
    ctx_open(C);
    hold_head[A] = 1'b1;
    for (int n = 0; n < 4; n++) submit(A, flat_join_job(A, 64, 64));
    while (cq_seen[A] != 4) wait_cycles(20);
    u_host.read_expect(creg(A, CTX_CQ_TAIL), 4, 32'hFFFF);
    cpl_watch[0] = u_mem.add_watch(cq_base[A], cq_base[A] + CPL_BYTES - 1);
    cpl_watch[1] = u_mem.add_watch(cq_base[A] + CPL_BYTES, cq_base[A] + 2 * CPL_BYTES - 1);

    // an active and a shadow job on A, both granted with the ring full
    desc_a = flat_join_job(A, PEND_LONG_BUILD, PEND_LONG_PROBE);
    desc_b = flat_join_job(A, 300, 2000);
    enqueue(A, desc_a, 1'b0, 1'b1, e);
    job_watches(A, desc_a, e.index, 1'b0, held_watch);
    enqueue(A, desc_b, 1'b1, 1'b1, e);
    job_watches(A, desc_b, e.index, 1'b0, held_watch);
    poll_until(REG_SLOT_STATUS, 32'h0101, 32'h0101, 5);
    u_host.read_expect(creg(A, CTX_STATUS), STATUS_BUSY, STATUS_BUSY);
    a_slot = -1;
    for (int s = 0; s < SLOTS; s++)
    if (u_dut.u_sched.active[s] && int'(u_dut.u_sched.active_ctx[s]) == A) a_slot = s;
    if (a_slot < 0) $fatal(1, "%s: no slot holds the active job of context %0d", test_name, A);

    // fillers take every other slot, active and shadow
    for (int s = 1; s < SLOTS; s++) begin
      ctx_open(s + 1);
      submit(s + 1, flat_join_job(s + 1, PEND_LONG_BUILD, PEND_LONG_PROBE));
      submit(s + 1, flat_join_job(s + 1, PEND_LONG_BUILD, PEND_LONG_PROBE));
    end
    poll_until(REG_SLOT_STATUS, SLOTS_FULL, SLOTS_FULL, 5);

    // C waits for a slot
    desc_c = flat_join_job(C, 200, 400);
    c_slot_watch = u_mem.add_watch(sq_base[C], sq_base[C] + DESC_BYTES - 1);
    submit(C, desc_c);
    wait_cycles(500);
    if (u_mem.watch_hits(c_slot_watch) != 0)
      $fatal(1, "%s: context %0d granted with every slot taken", test_name, C);

    // abort both jobs of A
    reg_read(creg(A, CTX_CQ_TAIL), data);
    if (data[15:0] != 4 || exp_q[A].size() != 2)
      $fatal(1, "%s: a job of context %0d ended before the abort", test_name, A);
    exp_q[A][0].result.status = ST_ABORTED;
    exp_q[A][0].result.rows_exact = 1'b0;
    exp_q[A][0].result.pairs_exact = 1'b0;
    exp_q[A][0].allow_ok = 1'b1;
    exp_q[A][1].result.status = ST_ABORTED;
    exp_q[A][1].result.rows = 0;
    exp_q[A][1].result.rows_exact = 1'b1;
    exp_q[A][1].result.pairs_exact = 1'b0;
    abort_at = u_mem.cycle;
    reg_write(creg(A, CTX_CTRL), CTRL_ABORT);

    // The slot's memory tags belong to A's jobs until the scheduler lets
    // them go, so the last cycle they are busy is when the memory port last
    // held a request, response or ID of those jobs.
    tags_busy_at = abort_at;
    fork
      begin
        while (u_dut.ctx_busy[A]) begin
          if (u_dut.mem_busy[a_slot] != 2'b00) tags_busy_at = u_mem.cycle;
          @(posedge clk);
        end
        release_at = u_mem.cycle;
      end
    join_none

    // pages of A back, then C granted in the released slot
    do begin
      reg_read(creg(A, CTX_PAGES), data);
      pages_at = u_mem.cycle;
      if (pages_at - abort_at > 40 * PEND_FREE_LIMIT)
        $fatal(1, "%s: PAGES of context %0d read %08h %0d cycles after the abort", test_name, A,
               data, pages_at - abort_at);
    end while (data[14:0] != 0 || data[30:16] != 0);
    while (u_mem.watch_hits(c_slot_watch) == 0) begin
      if (u_mem.cycle - abort_at > 40 * PEND_FREE_LIMIT)
        $fatal(1, "%s: context %0d not granted %0d cycles after the abort", test_name, C,
               u_mem.cycle - abort_at);
      @(posedge clk);
    end
    c_grant_at = u_mem.watches[c_slot_watch].first;
    while (exp_q[C].size() != 0) wait_cycles(20);
    for (int s = 1; s < SLOTS; s++) begin
      if (jobs_done[s + 1] != 0)
        $fatal(1, "%s: filler context %0d completed a job before context %0d's job", test_name,
               s + 1, C);
    end
    last_resp = watches_resp_last(held_watch);
    base = last_resp > abort_at ? last_resp : abort_at;
    region_watch = u_mem.add_watch(region_of(A), region_of(A) + REGION_SIZE - 1);
    if (u_mem.outstanding_in(region_of(A), region_of(A) + REGION_SIZE - 1, 1'b0) != 0 ||
        u_mem.outstanding_in(region_of(A), region_of(A) + REGION_SIZE - 1, 1'b1) != 0)
      $fatal(1, "%s: context %0d still has memory transactions outstanding", test_name, A);
    $display(
        "[%0d] %s: cycles from the abort: last response %0d, PAGES 0 by %0d, other context granted %0d; free %0d and %0d cycles after the last response",
        cycle, test_name, last_resp - abort_at, pages_at - abort_at, c_grant_at - abort_at,
        pages_at - base, c_grant_at - base);
    if (pages_at - base > PEND_FREE_LIMIT)
      $fatal(1, "%s: PAGES of context %0d read 0 %0d cycles after the last response, over %0d",
             test_name, A, pages_at - base, PEND_FREE_LIMIT);
    if (c_grant_at - base > PEND_FREE_LIMIT)
      $fatal(1, "%s: the released slot was granted %0d cycles after the last response, over %0d",
             test_name, c_grant_at - base, PEND_FREE_LIMIT);
    if (release_at < 0) $fatal(1, "%s: the jobs of context %0d never left slot %0d", test_name, A, a_slot);
    $display("[%0d] %s: slot %0d memory tags quiet %0d cycles and jobs released %0d cycles after the last response",
             cycle, test_name, a_slot, tags_busy_at + 1 - base, release_at - base);
    if (tags_busy_at + 1 - base > PEND_FREE_LIMIT || release_at - base > PEND_FREE_LIMIT)
      $fatal(1, "%s: memory tags or slot of context %0d held past %0d cycles after the last response",
             test_name, A, PEND_FREE_LIMIT);

    // both entries held: busy, waiting, no completion and no new grant
    u_host.read_expect(creg(A, CTX_STATUS), STATUS_BUSY | STATUS_CPL_WAIT,
                       STATUS_BUSY | STATUS_CPL_WAIT);
    reg_write(creg(A, CTX_CTRL), CTRL_ENABLE);
    submit(A, flat_join_job(A, 100, 100));
    wait_cycles(PEND_QUIET);
    u_host.read_expect(creg(A, CTX_CQ_TAIL), 4, 32'hFFFF);
    u_host.read_expect(creg(A, CTX_SQ_HEAD), 6, 32'hFFFF);
    u_host.read_expect(creg(A, CTX_STATUS), STATUS_BUSY | STATUS_CPL_WAIT,
                       STATUS_BUSY | STATUS_CPL_WAIT);
    region_hits = u_mem.watch_hits(region_watch);
    if (region_hits != 0)
      $fatal(1, "%s: %0d memory accesses of context %0d while its completions wait", test_name,
             region_hits, A);

    // room: the two completions in ring order, then the job behind them
    hold_head[A] = 1'b0;
    while (exp_q[A].size() != 0) wait_cycles(20);
    if (u_mem.watches[cpl_watch[0]].first < 0 || u_mem.watches[cpl_watch[1]].first < 0 ||
        u_mem.watches[cpl_watch[0]].first > u_mem.watches[cpl_watch[1]].first)
      $fatal(1, "%s: completions 4 and 5 written at %0d and %0d, not in ring order", test_name,
             u_mem.watches[cpl_watch[0]].first, u_mem.watches[cpl_watch[1]].first);
    $display("[%0d] %s: completions written %0d and %0d cycles after the abort", cycle, test_name,
             u_mem.watches[cpl_watch[0]].first - abort_at,
             u_mem.watches[cpl_watch[1]].first - abort_at);
    finish_test();
  endtask

  // ===========================================================================
  // Test: WEIGHT written during a turn
  // ===========================================================================

  // Contexts 2 and up fill every slot but one with a long active job and a
  // shadow job. Context 0 takes the last slot's shadow with job A, its turn's
  // first grant, and has job B queued behind it. Its WEIGHT is then rewritten
  // and context 1 rings its doorbell. Both become eligible in the cycle A
  // commits and frees the shadow, so the next grant shows whether the turn of
  // context 0 kept the length read at its first grant.
`ifdef MHJ_SMALL
  localparam int WEIGHT_FILL_BUILD = 1000;
  localparam int WEIGHT_FILL_PROBE = 12000;
`else
  localparam int WEIGHT_FILL_BUILD = 2000;
  localparam int WEIGHT_FILL_PROBE = 40000;
`endif

  int     weight_grants[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_sched.o_grant_valid) weight_grants.push_back(int'(u_dut.u_sched.o_grant_ctx));
  end

  task automatic weight_turn_case(int first_weight, int new_weight);
    /* verilator no_inline_task */
    gen_t       g;
    job_expect  e;
    int         granted;
    int         fillers;
    int         next_ctx;
    fillers = 2 * (SLOTS - 1);

    // long jobs in every slot but one, each with a shadow job
    weight_grants.delete();
    for (int c = 2; c <= SLOTS; c++) begin
      for (int n = 0; n < 2; n++) begin
        g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), WEIGHT_FILL_BUILD,
                        WEIGHT_FILL_PROBE);
        submit(c, jobs.make_join(c, g));
      end
    end
    while (weight_grants.size() < fillers) @(posedge clk);

    // job A starts the turn of context 0, job B waits behind it
    reg_write(creg(0, CTX_WEIGHT), 32'(first_weight));
    for (int n = 0; n < 2; n++) begin
      g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), 40, 40);
      enqueue(0, jobs.make_join(0, g), n == 1, 1'b1, e);
    end
    while (weight_grants.size() < fillers + 1) @(posedge clk);
    if (weight_grants[fillers] != 0)
      $fatal(1, "%s: grant %0d went to ctx %0d, not ctx 0", test_name, fillers,
             weight_grants[fillers]);

    // the write and the other context's doorbell land while A still loads
    reg_write(creg(0, CTX_WEIGHT), 32'(new_weight));
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), 40, 40);
    submit(1, jobs.make_join(1, g));
    wait_cycles(4);
    granted = weight_grants.size();
    if (granted != fillers + 1 || !u_dut.ctx_ready[1] || u_dut.slot_shadow != '1)
      $fatal(1, "%s: job A no longer loading when ctx 1 rang (%0d grants, ready %0d, shadows %b)",
             test_name, granted, u_dut.ctx_ready[1], u_dut.slot_shadow);

    // the next grant
    while (weight_grants.size() < fillers + 2) @(posedge clk);
    next_ctx = weight_grants[fillers+1];
    $display("[%0d] %s: WEIGHT of ctx 0 written from %0d to %0d after the turn's first grant, next grant to ctx %0d",
             cycle, test_name, first_weight, new_weight, next_ctx);
    if (next_ctx != (first_weight > 1 ? 0 : 1))
      $fatal(1, "%s: the turn of ctx 0 with weight %0d at its first grant %s after a write of %0d",
             test_name, first_weight, first_weight > 1 ? "was cut short" : "was lengthened",
             new_weight);
    wait_all_done();
  endtask

  task automatic test_weight_turn();
    /* verilator no_inline_task */
    for (int c = 0; c <= SLOTS; c++) ctx_open(c, 3, 1, 1'b0);
    weight_turn_case(2, 1);
    weight_turn_case(1, 2);
    finish_test();
  endtask

  // ===========================================================================
  // Test: host port across resets
  // ===========================================================================

  task automatic axil_reset_pulse(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    u_host.flush();
    rst_n <= 1'b1;
  endtask

  // An access presented in the first cycle after reset returns reset values
  // and takes effect.
  task automatic axil_first_access(string what);
    /* verilator no_inline_task */
    bit [31:0] id;
    fork
      u_host.read(REG_ID, id);
      u_host.write(creg(1, CTX_WEIGHT), 6);
    join
    if (id != ID_VALUE) $fatal(1, "%s: %s: ID %08h after reset", test_name, what, id);
    u_host.read_expect(creg(1, CTX_WEIGHT), 6, 32'hF);
    $display("[%0d] %s: %s: first access accepted in cycle %0d after reset", cycle, test_name,
             what, u_host.first_accept + 1);
    if (u_host.first_accept < 1)
      $fatal(1, "%s: %s: a transfer accepted in the first cycle after reset", test_name, what);
  endtask

  task automatic axil_clean_accesses(string what);
    /* verilator no_inline_task */
    bit [31:0] values[4];
    bit [15:0] offsets[4] = '{CTX_SQ_BASE_LO, CTX_QUOTA, CTX_IRQ_ENABLE, CTX_WIN_BASE_HI};
    bit [31:0] masks[4] = '{32'hFFFF_FFC0, 32'hFFFF, 32'h7, '1};
    u_host.read_expect(REG_CONFIG, CONFIG_VALUE);
    u_host.read_expect(REG_SLOT_STATUS, 0);
    for (int c = 0; c < CTXS; c++) begin
      u_host.read_expect(creg(c, CTX_CTRL), 0);
      u_host.read_expect(creg(c, CTX_STATUS), 0);
      u_host.read_expect(creg(c, CTX_QUOTA), 0);
      if (c != 1) u_host.read_expect(creg(c, CTX_WEIGHT), 1, 32'hF);
    end
    foreach (values[i]) values[i] = $urandom;
    foreach (offsets[i]) u_host.write(creg(2, offsets[i]), values[i]);
    foreach (offsets[i]) u_host.read_expect(creg(2, offsets[i]), values[i] & masks[i]);
    u_host.write(16'h0FFC, 0, 4'hF, RESP_SLVERR);
    u_host.read_expect(REG_ID, ID_VALUE);
    $display("[%0d] %s: %s: clean accesses done", cycle, test_name, what);
  endtask

  task automatic test_axil_reset();
    int          lengths[3] = '{1, 2, 8};
    int unsigned count;
    int unsigned responses;
    bit    [1:0] resp;
    bit   [31:0] data;
    u_host.reset_strict = 1'b1;
    u_host.skew_max = 2;

    // reset alone, lengths of one, two and eight cycles
    foreach (lengths[k]) begin
      axil_reset_pulse(lengths[k]);
      axil_first_access($sformatf("reset of %0d cycles", lengths[k]));
      axil_clean_accesses($sformatf("reset of %0d cycles", lengths[k]));
    end

    // write address accepted, data held back
    u_host.skew_max = 0;
    u_host.w_hold = 1'b1;
    count = u_host.aw_count;
    fork
      u_host.write_resp(creg(1, CTX_QUOTA), 32'h1234, 4'hF, resp);
    join_none
    for (int n = 0; n < 64 && u_host.aw_count == count; n++) @(posedge clk);
    if (u_host.aw_count == count)
      $display("[%0d] %s: AW not accepted alone in 64 cycles, reset with AW and W pending", cycle,
               test_name);
    responses = u_host.b_count;
    wait_cycles(5);
    if (u_host.b_count != responses) $fatal(1, "%s: write answered with its data held", test_name);
    axil_reset_pulse(3);
    u_host.w_hold = 1'b0;
    axil_first_access("reset after the write address");
    u_host.read_expect(creg(1, CTX_QUOTA), 0);
    axil_clean_accesses("reset after the write address");

    // read address accepted, response not taken
    u_host.rready_pct = 0;
    count = u_host.ar_count;
    fork
      u_host.read_resp(creg(2, CTX_QUOTA), data, resp);
    join_none
    for (int n = 0; n < 64 && u_host.ar_count == count; n++) @(posedge clk);
    if (u_host.ar_count == count) $fatal(1, "%s: read address not accepted", test_name);
    for (int n = 0; n < 64 && !axil_rvalid; n++) @(posedge clk);
    if (!axil_rvalid) $fatal(1, "%s: no read response offered", test_name);
    wait_cycles(3);
    axil_reset_pulse(1);
    u_host.rready_pct = 100;
    axil_first_access("reset with a read response pending");
    axil_clean_accesses("reset with a read response pending");

    // both at once, with a write response pending too
    u_host.bready_pct = 0;
    u_host.rready_pct = 0;
    fork
      u_host.write_resp(creg(3, CTX_QUOTA), 32'h55, 4'hF, resp);
      u_host.read_resp(REG_ID, data, resp);
    join_none
    for (int n = 0; n < 64 && !(axil_bvalid && axil_rvalid); n++) @(posedge clk);
    if (!(axil_bvalid && axil_rvalid))
      $fatal(1, "%s: write and read responses not both offered", test_name);
    axil_reset_pulse(2);
    u_host.bready_pct = 100;
    u_host.rready_pct = 100;
    axil_first_access("reset with both responses pending");
    axil_clean_accesses("reset with both responses pending");

    // the engine runs a job after the resets
    scratch_default();
    ctx_open(0);
    submit(0, flat_join_job(0, 200, 300));
    finish_test();
  endtask

  // ===========================================================================
  // Test processes
  // ===========================================================================

`define HOST_TEST(NAME, CALL) \
  initial begin \
    wait (tests_go); \
    if (test_name == NAME) begin \
      tests_started++; \
      CALL; \
    end \
  end

  `HOST_TEST("cq_pending", test_cq_pending())
  `HOST_TEST("axil_reset", test_axil_reset())
  `HOST_TEST("weight_turn", test_weight_turn())

`undef HOST_TEST
