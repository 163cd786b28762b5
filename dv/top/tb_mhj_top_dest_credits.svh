// =============================================================================
// tb_mhj_top_dest_credits.svh : key normalizer destination credit tests
// =============================================================================

  // ===========================================================================
  // Column beat meter
  // ===========================================================================

  // Column beats a context, those that moved while the watched destination
  // had no credit, and the longest run of back-to-back beats of a context.
  bit     credit_meter_on = 1'b0;
  int     credit_dest = 0;
  longint credit_beats    [CTXS];
  longint credit_beats_dry[CTXS];
  longint credit_last     [CTXS];
  int     credit_run      [CTXS];
  int     credit_longest  [CTXS];
  longint credit_dry_cycles = 0;

  function automatic int credit_total(int dest);
    return SLOTS * mhj_pkg::dest_floor(mhj_pkg::beat_dest_e'(dest)) +
        mhj_pkg::dest_shared(mhj_pkg::beat_dest_e'(dest));
  endfunction

  // credits of a destination that no slot holds at the column reader's pick
  function automatic int credit_count(int dest);
    int held = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      case (dest)
        0: held += int'(u_dut.u_col_reader.u_assembler.g_credit[0].u_credit.held_r[slot]);
        1: held += int'(u_dut.u_col_reader.u_assembler.g_credit[1].u_credit.held_r[slot]);
        default: held += int'(u_dut.u_col_reader.u_assembler.g_credit[2].u_credit.held_r[slot]);
      endcase
    end
    return credit_total(dest) - held;
  endfunction

  task automatic credit_meter_clear();
    /* verilator no_inline_task */
    for (int c = 0; c < CTXS; c++) begin
      credit_beats[c] = 0;
      credit_beats_dry[c] = 0;
      credit_last[c] = -2;
      credit_run[c] = 0;
      credit_longest[c] = 0;
    end
    credit_dry_cycles = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n && credit_meter_on) begin
      bit dry;
      dry = credit_count(credit_dest) == 0;
      if (dry) credit_dry_cycles++;
      if (u_dut.tuple_valid && u_dut.tuple_ready) begin
        int c;
        c = int'(u_dut.slot_job[u_dut.tuple_hdr.tag.slot].ctx);
        credit_beats[c]++;
        if (dry) credit_beats_dry[c]++;
        credit_run[c] = (credit_last[c] == cycle - 1) ? credit_run[c] + 1 : 1;
        if (credit_run[c] > credit_longest[c]) credit_longest[c] = credit_run[c];
        credit_last[c] = cycle;
      end
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  // An inner join whose build keys never fill a bucket, so it writes no chain
  // log and needs no scratch write.
  function automatic desc_t credit_flat_join(int c, int build_rows, int probe_rows,
                                             int match_pct);
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    bit     used [u64_t];
    int     fill [int];
    int     group_log2;
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    group_log2 = bank_group_log2(u64_t'(build_rows), BANKS);
    while (build.size() < build_rows) begin
      u64_t key;
      int   bucket;
      key = rand64();
      bucket = bucket_of(put_bytes('0, 0, 8, key), group_log2);
      if (!fill.exists(bucket)) fill[bucket] = 0;
      if (!used.exists(key) && fill[bucket] < BUCKET_SLOTS) begin
        fill[bucket]++;
        used[key] = 1'b1;
        build.push_back('{key, 0, 0, 0});
      end
    end
    for (int r = 0; r < probe_rows; r++) begin
      u64_t key;
      if (roll(match_pct)) key = build[$urandom_range(build.size() - 1)][0];
      else do key = rand64(); while (used.exists(key));
      probe.push_back('{key, 0, 0, 0});
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

`ifdef MHJ_SMALL
  localparam int CREDIT_LANES = 1;
`else
  localparam int CREDIT_LANES = 4;
`endif

  function automatic longint credit_join_beats(int build_rows, int probe_rows);
    return longint'((build_rows + CREDIT_LANES - 1) / CREDIT_LANES +
                    (probe_rows + CREDIT_LANES - 1) / CREDIT_LANES);
  endfunction

  function automatic part_gen_t credit_part_gen(int fanout, int build_rows, int probe_rows);
    part_gen_t g;
    g = part_gen_default(JT_INNER, fanout, build_rows, probe_rows, 0);
    g.heavy = 0;
    g.null_pct = 0;
    return g;
  endfunction

  // Waits until the destination has had no credit for a while, so its queue
  // is full and the normalizer holds nothing for it.
  task automatic credit_wait_dry(int dest, string what);
    /* verilator no_inline_task */
    int dry = 0;
    int waited = 0;
    while (dry < 200) begin
      @(posedge clk);
      dry = (credit_count(dest) == 0) ? dry + 1 : 0;
      waited++;
      if (waited > 200000) $fatal(1, "%s: %s never ran its destination out of credits", test_name, what);
    end
    $display("[%0d] %s: %s holds every credit of destination %0d", cycle, test_name, what, dest);
  endtask

  task automatic credit_check_whole(string when);
    /* verilator no_inline_task */
    for (int dest = 0; dest < mhj_pkg::NUM_DESTS; dest++) begin
      if (credit_count(dest) != credit_total(dest))
        $fatal(1, "%s: %s: destination %0d has %0d credits, %0d expected", test_name, when, dest,
               credit_count(dest), credit_total(dest));
    end
    $display("[%0d] %s: %s: every destination holds all its credits", cycle, test_name, when);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // A held partitioner or run generator stops no other context's join. The
  // memory model holds every scratch write response, so the held job's own
  // stream runs its destination out of credits, and an on-chip join of
  // context 1 must then stream all its column beats while that lasts.
  task automatic test_credit_hold(bit sort_side);
    /* verilator no_inline_task */
    localparam int HOLD = 30000;
    localparam int JOIN_PROBE = 8000;
`ifdef MHJ_SMALL
    // The small build's four banks must hold both bank groups, one bank for
    // the partitioned join and two for the join, or the join waits for banks
    // until the held job ends.
    localparam int PART_BUILD = 8000;
    localparam int JOIN_BUILD = 1000;
`else
    localparam int PART_BUILD = 20000;
    localparam int JOIN_BUILD = 2000;
`endif
    job_expect e;
    longint    join_beats;
    longint    start;
    int        dest;
    string     what;
    dest = sort_side ? mhj_pkg::DEST_SORT : mhj_pkg::DEST_PART;
    what = sort_side ? "the sort" : "the partitioned join";
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    sort_pages_written = u64_t'(CHAIN_BUILD_PAGES);
    if (sort_side) sort_open(0);
    else chain_open(0);
    chain_open(1);
    credit_meter_clear();
    credit_dest = dest;
    credit_meter_on = 1'b1;
    u_mem.add_wr_delay(CHAIN_SCRATCH_BASE, chain_scratch_end(), HOLD, -1);

    if (sort_side) sort_random_job(0, sort_gen_default(sort_plan(CT_UNSIGNED, 8, 1'b0, 1'b0), 24000));
    else part_job(0, credit_part_gen(16, PART_BUILD, 4000), e);
    credit_wait_dry(dest, what);

    // The join streams beside the held destination. It matches no row,
    // because the held spill may hold every write ID and its output would
    // then wait for the hold as well.
    start = cycle;
    credit_meter_clear();
    join_beats = credit_join_beats(JOIN_BUILD, JOIN_PROBE);
    chain_submit(1, credit_flat_join(1, JOIN_BUILD, JOIN_PROBE, 0), e);
    while (credit_beats[1] < join_beats) begin
      @(posedge clk);
      if (cycle - start > HOLD - 2000)
        $fatal(1, "%s: the join moved %0d of %0d column beats in %0d cycles beside %s", test_name,
               credit_beats[1], join_beats, cycle - start, what);
    end
    $display("[%0d] %s: join moved %0d column beats in %0d cycles, %0d of them while destination %0d had no credit, longest run %0d",
             cycle, test_name, credit_beats[1], cycle - start, credit_beats_dry[1], dest,
             credit_longest[1]);
    if (credit_beats_dry[1] != join_beats)
      $fatal(1, "%s: only %0d of the join's %0d column beats moved while %s held its credits",
             test_name, credit_beats_dry[1], join_beats, what);
    if (credit_beats[0] != 0)
      $fatal(1, "%s: %s moved %0d column beats with no credit", test_name, what, credit_beats[0]);
    credit_meter_on = 1'b0;
    u_mem.clear_wr_delays();
    sort_wait_all();
    chain_pool_check("after both jobs");
    credit_check_whole("after both jobs");
    if (sort_side) sort_finish();
    else finish_test();
  endtask

  // A kill in mid-stream while the partition queue is full, then one job of
  // each kind. Every credit must be back once the killed job has ended, and
  // each later job's column beats must run back to back past the credit
  // count, which only a whole loop of credits allows.
  task automatic test_credit_kill();
    /* verilator no_inline_task */
    localparam int HOLD = 6000;
    localparam int ROWS = 8000;
    job_expect e;
    string     names    [3] = '{"on-chip join", "partitioned join", "sort"};
    int        longest  [3];
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    sort_pages_written = u64_t'(CHAIN_BUILD_PAGES);
    chain_open(0);
    chain_open(1);
    chain_open(2);
    sort_open(3);
    credit_meter_clear();
    credit_dest = mhj_pkg::DEST_PART;
    credit_meter_on = 1'b1;

    // kill the partitioned join while its queue is full
    u_mem.add_wr_delay(CHAIN_SCRATCH_BASE, chain_scratch_end(), HOLD, -1);
    part_job(0, credit_part_gen(16, 20000, 4000), e);
    credit_wait_dry(mhj_pkg::DEST_PART, "the partitioned join");
    if (exp_q[0].size() == 0) $fatal(1, "%s: the job ended before the abort", test_name);
    exp_q[0][0].result.status = ST_ABORTED;
    exp_q[0][0].result.rows = 0;
    exp_q[0][0].result.rows_exact = 1'b1;
    exp_q[0][0].result.pairs_exact = 1'b0;
    $display("[%0d] %s: abort with %0d column beats of the job moved", cycle, test_name,
             credit_beats[0]);
    reg_write(creg(0, CTX_CTRL), CTRL_ABORT);
    while (exp_q[0].size() != 0) wait_cycles(10);
    u_mem.clear_wr_delays();
    reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
    poll_until(REG_SLOT_STATUS, '1, 0);
    wait_cycles(20);
    credit_check_whole("after the kill");

    // one job of each kind, one at a time
    for (int kind = 0; kind < 3; kind++) begin
      int c = kind + 1;
      credit_meter_clear();
      case (kind)
        0: chain_submit(c, credit_flat_join(c, ROWS / 4, ROWS, 25), e);
        1: part_job(c, credit_part_gen(PARTS, ROWS, ROWS / 4), e);
        default: sort_random_job(c, sort_gen_default(sort_plan(CT_UNSIGNED, 8, 1'b0, 1'b0), ROWS));
      endcase
      sort_wait_all();
      longest[kind] = credit_longest[c];
      $display("[%0d] %s: %s after the kill: %0d column beats, longest run %0d", cycle, test_name,
               names[kind], credit_beats[c], longest[kind]);
      credit_check_whole($sformatf("after the %s", names[kind]));
    end
    foreach (longest[kind]) begin
      if (longest[kind] <= mhj_pkg::DEST_CREDITS)
        $fatal(1, "%s: the %s's column beats ran back to back for at most %0d cycles, %0d credits",
               test_name, names[kind], longest[kind], mhj_pkg::DEST_CREDITS);
    end
    credit_meter_on = 1'b0;
    chain_pool_check("at the end");
    sort_finish();
  endtask

  // ===========================================================================
  // Test processes
  // ===========================================================================

  initial begin
    wait (tests_go);
    if (test_name inside {"credit_part_hold", "credit_sort_hold"}) begin
      tests_started++;
      test_credit_hold(test_name == "credit_sort_hold");
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "credit_kill") begin
      tests_started++;
      test_credit_kill();
    end
  end
