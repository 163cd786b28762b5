// =============================================================================
// tb_mhj_top_held_slots.svh : held writes of several slots against the others
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int SLOTS_SETTLE = 2000;
  localparam int SLOTS_RELEASE_LIMIT = 400000;
  localparam int HTS_HELD_BUILD = 300;
  localparam int HTS_HELD_PROBE = 6000;
  localparam int HTS_OTHER_BUILD = 60;
  localparam int HTS_OTHER_PROBE = 4000;
  localparam int HWP_WALK_ROWS = 1000;
  localparam int HWP_WALK_PROBES = 16;
  localparam int HLF_PART_BUILD = 8000;
  localparam int HLF_PART_PROBE = 8000;
  localparam int HLF_PART_FANOUT = 16;
  localparam int HLF_LOG_ROWS = 1000;
  localparam int HLF_OTHER_ROWS = 400;
  localparam int KHL_KILLED_ROWS = 3000;
  localparam int KHL_LOG_ROWS = 1000;
  localparam int KHL_OTHER_ROWS = 400;
  localparam int SLOTS_WALKS = 4;
  localparam int SLOTS_ABSENT = 60;

  // Every key of the partitioned join carries this prefix in its upper five
  // bytes, so that its partition records can be held by their contents.
  localparam bit [63:0] PART_MARK = 64'hC0DE_5EED_A500_0000;
  localparam bit [63:0] PART_MARK_MASK = 64'hFFFF_FFFF_FF00_0000;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Waits until count has not changed for SLOTS_SETTLE cycles, at most
  // HOLD_LIMIT cycles, and gives the last count. The count is that of the
  // outstanding writes in [lo, hi], or of those mark rule r holds when r is
  // not negative.
  task automatic slots_settle(u64_t lo, u64_t hi, int r, output int count);
    /* verilator no_inline_task */
    longint from;
    longint since;
    int     last;
    from  = cycle;
    since = cycle;
    last  = -1;
    while (cycle < since + SLOTS_SETTLE && cycle < from + HOLD_LIMIT) begin
      int now;
      now = r >= 0 ? u_mem.held_by(r) : u_mem.outstanding_in(lo, hi, 1'b1);
      if (now != last || now == 0) begin
        last  = now;
        since = cycle;
      end
      wait_cycles(10);
    end
    count = last;
  endtask

  function automatic u64_t slots_first_key(desc_t desc);
    /* verilator no_inline_task */
    column_ref_t entry;
    entry = image.read_column_ref(desc.build_table, 0);
    return image.rd(entry.data, 8);
  endfunction

  function automatic u64_t slots_out_hi(desc_t desc);
    /* verilator no_inline_task */
    return desc.out_addr + desc.out_size - 1;
  endfunction

  // Waits for every job after the release, with a limit that covers the
  // walks of a long chain
  task automatic slots_wait_all(string what, string failures[$]);
    /* verilator no_inline_task */
    longint from;
    from = cycle;
    while (!held_all_done() && cycle < from + SLOTS_RELEASE_LIMIT) wait_cycles(50);
    if (!held_all_done()) begin
      foreach (failures[i]) $display("%s: FAILED: %s", test_name, failures[i]);
      for (int c = 0; c < CTXS; c++)
        if (!held_ctx_done(c))
          $display("%s: ctx %0d still has %0d jobs without a completion", test_name, c,
                   exp_q[c].size() + sort_q[c].size());
      $fatal(1, "%s: %s: not every job completed within %0d cycles of the release (interface specification, section 15.1)",
             test_name, what, SLOTS_RELEASE_LIMIT);
    end
    $display("[%0d] %s: %s: every job completed %0d cycles after the release", cycle, test_name,
             what, cycle - from);
  endtask

  // Runs a job of context c alone and gives its time from doorbell to
  // completion and the bound beside held writes
  task automatic slots_alone(int c, desc_t desc, string what, output longint alone,
                             output longint bound);
    /* verilator no_inline_task */
    job_expect e;
    longint    rung;
    rung = cycle;
    chain_submit(c, desc, e);
    held_wait_ctx(c, rung, HOLD_LIMIT, alone);
    if (alone < 0) $fatal(1, "%s: ctx %0d's %s did not complete alone", test_name, c, what);
    bound = alone + alone * HCQ_MARGIN_PCT / 100 + HOLD_SLACK;
    $display("[%0d] %s: ctx %0d %s alone: %0d cycles, bound beside the held writes %0d", cycle,
             test_name, c, what, alone, bound);
  endtask

  // A partitioned inner join whose keys all carry PART_MARK. Half the probes
  // draw build keys and the others absent keys with the same prefix.
  function automatic desc_t slots_marked_part_job(int c, int build_rows, int probe_rows,
                                                  int fanout);
    /* verilator no_inline_task */
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    bit     used [u64_t];
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    plan.fanout = 16'(fanout);
    while (build.size() < build_rows) begin
      u64_t key;
      key = PART_MARK | u64_t'($urandom_range(24'hFF_FFFF));
      if (!used.exists(key)) begin
        used[key] = 1'b1;
        build.push_back('{key, 0, 0, 0});
      end
    end
    while (probe.size() < probe_rows) begin
      u64_t key;
      if (roll(50)) begin
        probe.push_back(build[$urandom_range(build.size() - 1)]);
      end else begin
        key = PART_MARK | u64_t'($urandom_range(24'hFF_FFFF));
        if (!used.exists(key)) probe.push_back('{key, 0, 0, 0});
      end
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // A join with chains: build rows of one key, SLOTS_WALKS probes of that key
  // and SLOTS_ABSENT of absent keys. The key must not carry PART_MARK.
  function automatic desc_t slots_log_job(int c, int build_rows);
    /* verilator no_inline_task */
    desc_t desc;
    do desc = chain_equal_job(c, JT_INNER, build_rows, SLOTS_WALKS, SLOTS_ABSENT);
    while ((slots_first_key(desc) & PART_MARK_MASK) == PART_MARK);
    return desc;
  endfunction

  // ===========================================================================
  // Test: two slots' held output writes beside two other slots
  // ===========================================================================

  task automatic test_held_two_slots();
    /* verilator no_inline_task */
    localparam int HELD = 2;
    localparam int OTHER = 2;
    job_expect e;
    desc_t     held       [HELD];
    desc_t     other      [OTHER];
    int        other_watch[OTHER];
    int        outstanding[HELD];
    longint    alone      [OTHER];
    longint    took       [OTHER];
    longint    rung;
    longint    longest;
    longint    bound;
    int        total;
    string     failures[$];
    if (SLOTS < HELD + OTHER)
      $fatal(1, "%s: needs %0d slots, the build has %0d", test_name, HELD + OTHER, SLOTS);
    chain_scratch(CHAIN_BUILD_PAGES);
    for (int c = 0; c < HELD + OTHER; c++) chain_open(c);
    for (int k = 0; k < HELD; k++)
      held[k] = stream_flat_job(k, JT_LEFT, HTS_HELD_BUILD, HTS_HELD_PROBE, 50, 1'b0);
    for (int k = 0; k < OTHER; k++)
      other[k] = stream_flat_job(HELD + k, JT_INNER, HTS_OTHER_BUILD, HTS_OTHER_PROBE, 50, 1'b0);

    // contexts 2 and 3 alone, together
    rung = cycle;
    for (int k = 0; k < OTHER; k++) chain_submit(HELD + k, other[k], e);
    longest = 0;
    for (int k = 0; k < OTHER; k++) begin
      held_wait_ctx(HELD + k, rung, HOLD_LIMIT, alone[k]);
      if (alone[k] < 0) $fatal(1, "%s: ctx %0d's join did not complete alone", test_name, HELD + k);
      if (alone[k] > longest) longest = alone[k];
    end
    bound = longest + longest * HCQ_MARGIN_PCT / 100 + HOLD_SLACK;
    $display("[%0d] %s: joins of ctx %0d and %0d of %0d and %0d rows alone: %0d and %0d cycles, bound beside the held writes %0d",
             cycle, test_name, HELD, HELD + 1, HTS_OTHER_BUILD, HTS_OTHER_PROBE, alone[0],
             alone[1], bound);

    // contexts 0 and 1 in turn, every output response held
    total = 0;
    for (int k = 0; k < HELD; k++) begin
      u_mem.hold_writes(held[k].out_addr, slots_out_hi(held[k]), HOLD_FOREVER);
      chain_submit(k, held[k], e);
      slots_settle(held[k].out_addr, slots_out_hi(held[k]), -1, outstanding[k]);
      if (outstanding[k] == 0)
        $fatal(1, "%s: ctx %0d wrote no output within %0d cycles", test_name, k, HOLD_LIMIT);
      total += outstanding[k];
      $display("[%0d] %s: ctx %0d left outer join of %0d and %0d rows holds %0d output writes",
               cycle, test_name, k, HTS_HELD_BUILD, HTS_HELD_PROBE, outstanding[k]);
    end
    $display("[%0d] %s: ctx 0 and 1 hold %0d output writes together", cycle, test_name, total);

    // contexts 2 and 3 again, while the responses are held
    rung = cycle;
    for (int k = 0; k < OTHER; k++) begin
      other[k] = stream_again(other[k]);
      other_watch[k] = u_mem.add_watch(other[k].out_addr, slots_out_hi(other[k]));
      chain_submit(HELD + k, other[k], e);
    end
    for (int k = 0; k < OTHER; k++) held_wait_ctx(HELD + k, rung, bound, took[k]);
    for (int k = 0; k < OTHER; k++) begin
      $display("[%0d] %s: ctx %0d join beside the held writes %s, %0d output bursts written",
               cycle, test_name, HELD + k,
               took[k] < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                             $sformatf("completed in %0d cycles", took[k]),
               u_mem.watch_writes(other_watch[k]));
      if (took[k] < 0)
        failures.push_back($sformatf(
            "ctx %0d join did not complete within %0d cycles (alone %0d) while ctx 0 and 1 held %0d output writes; it wrote %0d output bursts, and a job whose output writes wait holds back only its own bursts (interface specification, sections 14.2 and 19.1)",
            HELD + k, bound, alone[k], total, u_mem.watch_writes(other_watch[k])));
    end
    for (int k = 0; k < HELD; k++) begin
      int now;
      now = u_mem.outstanding_in(held[k].out_addr, slots_out_hi(held[k]), 1'b1);
      if (now == 0 || exp_q[k].size() == 0)
        failures.push_back($sformatf(
            "ctx %0d completed or lost its held writes (%0d outstanding) before the release", k,
            now));
    end

    // release contexts 0 and 1
    u_mem.release_holds();
    slots_wait_all("after the output responses of ctx 0 and 1", failures);
    chain_pool_check("after the release");
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: chain walk pairs of a slot with held output writes
  // ===========================================================================

  task automatic test_held_walk_pairs();
    /* verilator no_inline_task */
    localparam int W = 0;
    localparam int J = 1;
    desc_t     walk;
    desc_t     other;
    job_expect e;
    longint    alone;
    longint    bound;
    longint    rung;
    longint    took;
    int        other_watch;
    int        outstanding;
    string     failures[$];
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(W);
    chain_open(J);
    other = stream_flat_job(J, JT_INNER, HTS_OTHER_BUILD, HTS_OTHER_PROBE, 50, 1'b1);
    slots_alone(J, other, "on-chip join of distinct keys", alone, bound);

    // the walks, with every output response held
    walk = chain_equal_job(W, JT_INNER, HWP_WALK_ROWS, HWP_WALK_PROBES, 0);
    u_mem.hold_writes(walk.out_addr, slots_out_hi(walk), HOLD_FOREVER);
    chain_submit(W, walk, e);
    if (e.result.rows != u64_t'(HWP_WALK_ROWS * HWP_WALK_PROBES))
      $fatal(1, "%s: the model gives %0d pairs for the walks", test_name, e.result.rows);
    slots_settle(walk.out_addr, slots_out_hi(walk), -1, outstanding);
    if (outstanding == 0)
      $fatal(1, "%s: ctx %0d wrote no output within %0d cycles", test_name, W, HOLD_LIMIT);
    $display("[%0d] %s: ctx %0d inner join of %0d equal build keys and %0d walking probes holds %0d output writes",
             cycle, test_name, W, HWP_WALK_ROWS, HWP_WALK_PROBES, outstanding);

    // context 1 again, while the responses are held
    other = stream_again(other);
    other_watch = u_mem.add_watch(other.out_addr, slots_out_hi(other));
    rung = cycle;
    chain_submit(J, other, e);
    held_wait_ctx(J, rung, bound, took);
    $display("[%0d] %s: ctx %0d join beside the held walks %s, %0d output bursts written",
             cycle, test_name, J,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed in %0d cycles", took),
             u_mem.watch_writes(other_watch));
    if (took < 0)
      failures.push_back($sformatf(
          "ctx %0d join did not complete within %0d cycles (alone %0d) while ctx %0d's walks held %0d output writes; it wrote %0d output bursts, and a job whose output writes wait holds back only its own results and bursts (interface specification, sections 14.2 and 19.1)",
          J, bound, alone, W, outstanding, u_mem.watch_writes(other_watch)));
    if (u_mem.outstanding_in(walk.out_addr, slots_out_hi(walk), 1'b1) == 0 ||
        exp_q[W].size() == 0)
      failures.push_back($sformatf(
          "ctx %0d completed or lost its held writes before the release", W));

    // release context 0
    u_mem.release_holds();
    slots_wait_all("after the output responses of ctx 0", failures);
    chain_pool_check("after the release");
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: chain log floors beside held spill and log writes
  // ===========================================================================

  task automatic test_held_log_floors();
    /* verilator no_inline_task */
    localparam int P = 0;
    localparam int L = 1;
    localparam int C = 2;
    desc_t     part;
    desc_t     logged;
    desc_t     other;
    job_expect e;
    u64_t      scratch_lo;
    u64_t      scratch_hi;
    longint    alone;
    longint    bound;
    longint    rung;
    longint    took;
    int        part_rule;
    int        log_rule;
    int        part_held;
    int        log_held;
    int        scratch_watch;
    int        log_writes;
    string     failures[$];
    if (SLOTS < 3) $fatal(1, "%s: needs 3 slots, the build has %0d", test_name, SLOTS);
    chain_scratch(CHAIN_BUILD_PAGES);
    for (int c = 0; c <= C; c++) chain_open(c);
    scratch_lo = CHAIN_SCRATCH_BASE;
    scratch_hi = chain_scratch_end();
    scratch_watch = u_mem.add_watch(scratch_lo, scratch_hi);

    // context 2's join alone; its equal keys make a chain log
    other = slots_log_job(C, HLF_OTHER_ROWS);
    slots_alone(C, other, $sformatf("inner join of %0d equal build keys", HLF_OTHER_ROWS), alone,
                bound);
    if (u_mem.watch_writes(scratch_watch) == 0)
      $fatal(1, "%s: ctx %0d's join wrote no chain log alone", test_name, C);

    // context 0's partitioned join, whose partition records are held
    part = slots_marked_part_job(P, HLF_PART_BUILD, HLF_PART_PROBE, HLF_PART_FANOUT);
    part_rule = u_mem.hold_marked(scratch_lo, scratch_hi, PART_MARK, PART_MARK_MASK,
                                  HOLD_FOREVER);
    chain_submit(P, part, e);
    slots_settle(0, 0, part_rule, part_held);
    if (part_held == 0)
      $fatal(1, "%s: ctx %0d wrote no partition records within %0d cycles", test_name, P,
             HOLD_LIMIT);
    $display("[%0d] %s: ctx %0d partitioned join of %0d and %0d rows at fan-out %0d holds %0d partition writes",
             cycle, test_name, P, HLF_PART_BUILD, HLF_PART_PROBE, HLF_PART_FANOUT, part_held);

    // context 1's join, whose chain log writes are held
    logged = slots_log_job(L, HLF_LOG_ROWS);
    log_rule = u_mem.hold_marked(scratch_lo, scratch_hi, slots_first_key(logged), '1,
                                 HOLD_FOREVER);
    chain_submit(L, logged, e);
    slots_settle(0, 0, log_rule, log_held);
    if (log_held == 0)
      $fatal(1, "%s: ctx %0d wrote no chain log within %0d cycles", test_name, L, HOLD_LIMIT);
    part_held = u_mem.held_by(part_rule);
    $display("[%0d] %s: ctx %0d inner join of %0d equal build keys holds %0d chain log writes, ctx %0d %0d partition writes",
             cycle, test_name, L, HLF_LOG_ROWS, log_held, P, part_held);

    // context 2 again, while both are held
    other = stream_again(other);
    log_writes = u_mem.watch_writes(scratch_watch);
    rung = cycle;
    chain_submit(C, other, e);
    held_wait_ctx(C, rung, bound, took);
    $display("[%0d] %s: ctx %0d join beside the held writes %s, %0d scratch writes issued",
             cycle, test_name, C,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed in %0d cycles", took),
             u_mem.watch_writes(scratch_watch) - log_writes);
    if (took < 0)
      failures.push_back($sformatf(
          "ctx %0d join with a chain log did not complete within %0d cycles (alone %0d) while ctx %0d held %0d partition writes and ctx %0d %0d chain log writes; every slot keeps its floor of chain log writes (interface specification, sections 14.2 and 19.1)",
          C, bound, alone, P, part_held, L, log_held));
    if (u_mem.held_by(part_rule) == 0 || u_mem.held_by(log_rule) == 0 || exp_q[P].size() == 0 ||
        exp_q[L].size() == 0)
      failures.push_back($sformatf(
          "ctx %0d or %0d completed or lost its held writes before the release", P, L));

    // release contexts 0 and 1
    u_mem.release_holds();
    slots_wait_all("after the scratch write responses of ctx 0 and 1", failures);
    chain_pool_check("after the release");
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: chain log writes of a killed job held beside two other slots
  // ===========================================================================

  task automatic test_kill_held_log();
    /* verilator no_inline_task */
    localparam int K = 0;
    localparam int L = 1;
    localparam int C = 2;
    desc_t     killed;
    desc_t     logged;
    desc_t     other;
    job_expect e;
    u64_t      scratch_lo;
    u64_t      scratch_hi;
    longint    alone;
    longint    bound;
    longint    rung;
    longint    took;
    longint    abort_at;
    int        killed_rule;
    int        log_rule;
    int        killed_held;
    int        log_held;
    int        held_cpl;
    int        scratch_watch;
    int        log_writes;
    string     failures[$];
    if (SLOTS < 3) $fatal(1, "%s: needs 3 slots, the build has %0d", test_name, SLOTS);
    chain_scratch(CHAIN_BUILD_PAGES);
    for (int c = 0; c <= C; c++) chain_open(c);
    scratch_lo = CHAIN_SCRATCH_BASE;
    scratch_hi = chain_scratch_end();
    scratch_watch = u_mem.add_watch(scratch_lo, scratch_hi);

    // context 2's join alone; its equal keys make a chain log
    other = slots_log_job(C, KHL_OTHER_ROWS);
    slots_alone(C, other, $sformatf("inner join of %0d equal build keys", KHL_OTHER_ROWS), alone,
                bound);

    // context 0's join, whose chain log writes are held
    killed = slots_log_job(K, KHL_KILLED_ROWS);
    killed_rule = u_mem.hold_marked(scratch_lo, scratch_hi, slots_first_key(killed), '1,
                                    HOLD_FOREVER);
    chain_submit(K, killed, e);
    slots_settle(0, 0, killed_rule, killed_held);
    if (killed_held == 0)
      $fatal(1, "%s: ctx %0d wrote no chain log within %0d cycles", test_name, K, HOLD_LIMIT);
    if (exp_q[K].size() == 0)
      $fatal(1, "%s: ctx %0d completed with its chain log writes held", test_name, K);
    $display("[%0d] %s: ctx %0d inner join of %0d equal build keys holds %0d chain log writes",
             cycle, test_name, K, KHL_KILLED_ROWS, killed_held);

    // abort it while they are held
    exp_q[K][0].result.status = ST_ABORTED;
    exp_q[K][0].result.rows_exact = 1'b0;
    exp_q[K][0].result.pairs_exact = 1'b0;
    abort_at = cycle;
    reg_write(creg(K, CTX_CTRL), CTRL_ABORT);
    wait_cycles(KHW_SETTLE);
    killed_held = u_mem.held_by(killed_rule);
    held_cpl = cpl_writes[K];
    $display("[%0d] %s: ctx %0d aborted at cycle %0d, %0d of its chain log writes held", cycle,
             test_name, K, abort_at, killed_held);
    if (killed_held == 0)
      $fatal(1, "%s: no chain log write of ctx %0d was held after the abort", test_name, K);

    // context 1's join, whose chain log writes are held too
    logged = slots_log_job(L, KHL_LOG_ROWS);
    log_rule = u_mem.hold_marked(scratch_lo, scratch_hi, slots_first_key(logged), '1,
                                 HOLD_FOREVER);
    chain_submit(L, logged, e);
    slots_settle(0, 0, log_rule, log_held);
    if (log_held == 0)
      $fatal(1, "%s: ctx %0d wrote no chain log within %0d cycles", test_name, L, HOLD_LIMIT);
    $display("[%0d] %s: ctx %0d inner join of %0d equal build keys holds %0d chain log writes",
             cycle, test_name, L, KHL_LOG_ROWS, log_held);

    // context 2 again, while both are held
    other = stream_again(other);
    log_writes = u_mem.watch_writes(scratch_watch);
    rung = cycle;
    chain_submit(C, other, e);
    held_wait_ctx(C, rung, bound, took);
    $display("[%0d] %s: ctx %0d join beside the held writes %s, %0d scratch writes issued",
             cycle, test_name, C,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed in %0d cycles", took),
             u_mem.watch_writes(scratch_watch) - log_writes);
    if (took < 0)
      failures.push_back($sformatf(
          "ctx %0d join with a chain log did not complete within %0d cycles (alone %0d) while %0d chain log writes of ctx %0d's aborted job and %0d of ctx %0d were held; a slot holds a chain log write until its response is taken or discarded (interface specification, sections 14.2 and 15.2)",
          C, bound, alone, killed_held, K, log_held, L));
    if (u_mem.held_by(killed_rule) == 0 || u_mem.held_by(log_rule) == 0 || exp_q[L].size() == 0)
      failures.push_back($sformatf(
          "the held writes of ctx %0d or %0d were answered, or ctx %0d completed, before the release",
          K, L, L));
    if (cpl_writes[K] != held_cpl || exp_q[K].size() == 0)
      failures.push_back($sformatf(
          "ctx %0d's aborted job wrote its completion while its chain log writes were held; a completion is written only after all of the job's write responses are back (interface specification, section 15.1)",
          K));

    // release contexts 0 and 1, whose aborted responses are discarded
    u_mem.release_holds();
    slots_wait_all("after the chain log responses of ctx 0 and 1", failures);
    chain_pool_check("after the release");
    stream_finish(failures);
  endtask
