// =============================================================================
// tb_mhj_top_kill.svh : kill in mid-stream, then every kind at full rate
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real KFR_PROBE_TARGET = 3.0;
  localparam real KFR_SORT_TARGET = 3.5;
  localparam real KFR_TOLERANCE = 0.10;
`ifdef MHJ_SMALL
  localparam int  KFR_PROBE_BUILD = 3072;
  localparam int  KFR_PROBE_ROWS = 16384;
  localparam int  KFR_SORT_ROWS = 4096;
  localparam int  KFR_PART_BUILD = 2000;
  localparam int  KFR_PART_PROBE = 4000;
  localparam int  KFR_VICTIM_BUILD = 1000;
  localparam int  KFR_VICTIM_PROBE = 8000;
  localparam bit  KFR_TARGETS = 1'b0;
`else
  localparam int  KFR_PROBE_BUILD = 12288;
  localparam int  KFR_PROBE_ROWS = 65536;
  localparam int  KFR_SORT_ROWS = 65536;
  localparam int  KFR_PART_BUILD = 3000;
  localparam int  KFR_PART_PROBE = 8000;
  localparam int  KFR_VICTIM_BUILD = 2000;
  localparam int  KFR_VICTIM_PROBE = 24000;
  localparam bit  KFR_TARGETS = 1'b1;
`endif
  localparam int    KFR_KINDS = 3;
  localparam string KFR_NAME[KFR_KINDS] = '{"on-chip join", "partitioned join", "sort"};
  localparam string KFR_UNIT[KFR_KINDS] = '{"probes", "rows", "records"};

  // ===========================================================================
  // Contexts that run joins and sorts
  // ===========================================================================

  // The kind of each job in ring order tells the collector which model
  // checks the completion.
  bit mix_sort[CTXS][$];

  task automatic mix_collector(int c);
    /* verilator no_inline_task */
    bit [31:0] data;
    bit [15:0] tail;
    collectors_running++;
    while (!collectors_stop) begin
      while (!irq[c] && !collectors_stop) @(posedge clk);
      if (collectors_stop) break;
      reg_read(creg(c, CTX_IRQ_STATUS), data);
      if (data != 0) reg_write(creg(c, CTX_IRQ_STATUS), data);
      if (data & IRQ_FAULT) $fatal(1, "%s: unexpected ring fault on ctx %0d", test_name, c);
      reg_read(creg(c, CTX_CQ_TAIL), data);
      tail = data[15:0];
      while (cq_seen[c] != tail) begin
        if (mix_sort[c].size() == 0)
          $fatal(1, "%s: ctx %0d completion %0d with no job submitted", test_name, c, cq_seen[c]);
        if (mix_sort[c].pop_front()) sort_check_completion(c, cq_seen[c]);
        else check_completion(c, cq_seen[c]);
        cq_seen[c]++;
      end
      if (head_written[c] != cq_seen[c]) begin
        reg_write(creg(c, CTX_CQ_HEAD), 32'(cq_seen[c]));
        head_written[c] = cq_seen[c];
      end
    end
    collector_on[c] = 1'b0;
    collectors_running--;
  endtask

  task automatic mix_open(int c);
    /* verilator no_inline_task */
    bit start;
    start = !collector_on[c];
    collector_on[c] = 1'b1;
    ctx_open(c, 4, 1, 1'b1);
    sort_q[c].delete();
    mix_sort[c].delete();
    sort_set_quota(c, 16'hFFFF);
    if (start) begin
      fork
        mix_collector(c);
      join_none
    end
  endtask

  task automatic mix_submit(int c, int kind, desc_t desc);
    /* verilator no_inline_task */
    mix_sort[c].push_back(kind == KIND_SORT);
    if (kind == KIND_SORT) sort_submit(c, desc);
    else submit(c, desc);
  endtask

  // ===========================================================================
  // Jobs at the conditions of the rate targets
  // ===========================================================================

  // Uniform build keys and probes of which 25% match
  function automatic desc_t kfr_probe_job(int c);
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    bit     used [key_t];
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    chain_unique(plan, KFR_PROBE_BUILD, build, used);
    for (int r = 0; r < KFR_PROBE_ROWS; r++) begin
      tuple_t tuple;
      int     pick;
      pick = $urandom_range(build.size() - 1);
      if (roll(25)) tuple = build[pick];
      else do chain_random_tuple(plan, tuple); while (used.exists(chain_key(plan, tuple)));
      probe.push_back(tuple);
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  function automatic desc_t kfr_sort_job(int c);
    sort_gen_t g;
    tuple_t    keys [$];
    bit        valid[$] [4];
    g = sort_gen_default(sort_plan(CT_UNSIGNED, 8, 1'b0, 1'b0), KFR_SORT_ROWS);
    g.unaligned = 1'b0;
    g.bitmap_pct = 0;
    for (int r = 0; r < KFR_SORT_ROWS; r++) begin
      keys.push_back('{rand64(), 0, 0, 0});
      valid.push_back('{1, 1, 1, 1});
    end
    return lay_sort(jobs, c, g, keys, valid, u64_t'(REC_BYTES * KFR_SORT_ROWS));
  endfunction

  function automatic desc_t kfr_make(int c, int kind);
    if (kind == KIND_JOIN) return kfr_probe_job(c);
    if (kind == KIND_PART) return iso_part_job(c, KFR_PART_BUILD, KFR_PART_PROBE, 16);
    return kfr_sort_job(c);
  endfunction

  // Runs one job alone and returns its rate: probes over the probe phase of
  // the join, both sides over the column reads of the partitioned join, and
  // records over the final merge pass of the sort from its output writes
  task automatic kfr_run(int c, int kind, desc_t desc, output real rate);
    /* verilator no_inline_task */
    int     column[2];
    int     out_watch;
    longint first;
    longint last;
    column[0] = column_watch(desc, 1'b0);
    column[1] = kind == KIND_SORT ? column[0] : column_watch(desc, 1'b1);
    out_watch = u_mem.add_watch(desc.out_addr, desc.out_addr + desc.out_size - 1);
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
    if (kind == KIND_SORT) meter_start(desc.out_addr, desc.out_addr + desc.out_size);
    mix_submit(c, kind, desc);
    sort_wait_all();
    meter_on = 1'b0;
    case (kind)
      KIND_JOIN: begin
        first = u_mem.watches[column[1]].first;
        last = u_mem.watches[column[1]].last;
        if (u_mem.watches[out_watch].last > last) last = u_mem.watches[out_watch].last;
        rate = real'(desc.probe_rows) / real'(last - first + 1);
      end
      KIND_PART: begin
        first = u_mem.watches[column[0]].first;
        last = u_mem.watches[column[1]].last;
        rate = real'(desc.build_rows + desc.probe_rows) / real'(last - first + 1);
      end
      default: begin
        first = meter_first;
        last = meter_last;
        rate = real'(desc.build_rows) / real'(last - first + 1);
      end
    endcase
    if (first < 0 || last < first)
      $fatal(1, "%s: no measure of the %s on ctx %0d", test_name, KFR_NAME[kind], c);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  // An on-chip join of context K is killed halfway through its probe column
  // stream. A job of each kind then runs alone on K and on another context
  // O, at the conditions of the rate targets, and each must reach the target
  // of its kind where the interface specification gives one and 90% of the
  // rate the same job reached alone before the kill.
  task automatic test_kill_full_rate();
    /* verilator no_inline_task */
    localparam int K = 0;
    localparam int O = 1;
    desc_t  job_of[2][KFR_KINDS];
    real    alone[KFR_KINDS];
    desc_t  victim;
    int     probe_stream;
    int     failures = 0;
    iso_scratch();
    mix_open(K);
    mix_open(O);
    for (int k = 0; k < KFR_KINDS; k++) begin
      job_of[0][k] = kfr_make(K, k);
      job_of[1][k] = kfr_make(O, k);
    end

    // each kind alone on the other context
    for (int k = 0; k < KFR_KINDS; k++) begin
      kfr_run(O, k, job_of[1][k], alone[k]);
      $display("[%0d] %s: %s alone: %0.3f %s a cycle", cycle, test_name, KFR_NAME[k], alone[k],
               KFR_UNIT[k]);
    end
    if (KFR_TARGETS && alone[KIND_JOIN] < KFR_PROBE_TARGET)
      $display("%s: the on-chip join misses the probe target of %0.1f alone too", test_name,
               KFR_PROBE_TARGET);
    if (KFR_TARGETS && alone[KIND_SORT] < KFR_SORT_TARGET)
      $display("%s: the sort misses the sort target of %0.1f alone too", test_name,
               KFR_SORT_TARGET);

    // the kill, halfway through the probe column stream
    victim = flat_join_job(K, KFR_VICTIM_BUILD, KFR_VICTIM_PROBE);
    probe_stream = iso_add_column("victim probe reads", victim, 1'b1, 1'b0);
    mix_submit(K, KIND_JOIN, victim);
    while (iso_seen(probe_stream) < iso_total(probe_stream) / 2) begin
      if (exp_q[K].size() == 0) $fatal(1, "%s: the join ended before its kill", test_name);
      @(posedge clk);
    end
    exp_q[K][0].result.status = ST_ABORTED;
    exp_q[K][0].result.rows_exact = 1'b0;
    exp_q[K][0].result.pairs_exact = 1'b0;
    exp_q[K][0].allow_ok = 1'b1;
    reg_write(creg(K, CTX_CTRL), CTRL_ABORT);
    $display("[%0d] %s: kill of the on-chip join after %0d of %0d probe column beats", cycle,
             test_name, iso_seen(probe_stream), iso_total(probe_stream));
    while (exp_q[K].size() != 0) wait_cycles(20);
    if (iso_seen(probe_stream) >= iso_total(probe_stream))
      $fatal(1, "%s: every probe column beat was read before the kill", test_name);
    reg_write(creg(K, CTX_CTRL), CTRL_ENABLE);

    // every kind on the same context, then on the other one
    for (int side = 0; side < 2; side++) begin
      int    c;
      string where;
      c = side == 0 ? K : O;
      where = "other";
      if (side == 0) where = "killed";
      for (int k = 0; k < KFR_KINDS; k++) begin
        real rate;
        real target;
        kfr_run(c, k, job_of[side][k], rate);
        target = alone[k] * (1.0 - KFR_TOLERANCE);
        $display("[%0d] %s: %s on the %s context after the kill: %0.3f %s a cycle, %0.1f%% of its rate alone",
                 cycle, test_name, KFR_NAME[k], where, rate, KFR_UNIT[k],
                 100.0 * rate / alone[k]);
        if (rate < target) begin
          $display("%s: %s below %0.3f, 90%% of its rate alone", test_name, KFR_NAME[k], target);
          failures++;
        end
        if (KFR_TARGETS && k == KIND_JOIN && rate < KFR_PROBE_TARGET) begin
          $display("%s: probe rate below the target of %0.1f", test_name, KFR_PROBE_TARGET);
          failures++;
        end
        if (KFR_TARGETS && k == KIND_SORT && rate < KFR_SORT_TARGET) begin
          $display("%s: sort rate below the target of %0.1f", test_name, KFR_SORT_TARGET);
          failures++;
        end
      end
    end
    if (failures != 0)
      miss_target($sformatf("%s: %0d jobs after the kill missed their rate", test_name, failures));
    sort_finish();
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "kill_full_rate") begin
      tests_started++;
      test_kill_full_rate();
    end
  end
