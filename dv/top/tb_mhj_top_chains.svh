// =============================================================================
// tb_mhj_top_chains.svh : overflow chain and scratch page tests
// =============================================================================

  // ===========================================================================
  // Scratch region, quotas and page registers
  // ===========================================================================

  localparam bit [15:0] CHAIN_REG_POOL_FREE = 16'h01C;
  localparam bit [15:0] CHAIN_CTX_PAGES = 16'h3C;
  localparam u64_t CHAIN_SCRATCH_BASE = 64'h0000_0060_0000_0000;
  localparam u64_t CHAIN_PAGE_BYTES = 4096;
`ifdef MHJ_SMALL
  localparam int CHAIN_BUILD_PAGES = 4096;
`else
  localparam int CHAIN_BUILD_PAGES = 16384;
`endif

  int     chain_pages = -1;
  int     chain_quota[CTXS];
  bit     chain_iso_on = 1'b0;
  u64_t   chain_iso_lo = 0;
  u64_t   chain_iso_hi = 0;
  longint chain_iso_aw[$];

  initial foreach (chain_quota[c]) chain_quota[c] = -1;

  // Write cycles of one address range, for the isolation measure
  always @(posedge clk) begin
    if (rst_n && chain_iso_on && axi_awvalid && axi_awready && axi_awaddr >= chain_iso_lo &&
        axi_awaddr < chain_iso_hi)
      chain_iso_aw.push_back(cycle);
  end

  function automatic u64_t chain_scratch_end();
    return CHAIN_SCRATCH_BASE + u64_t'(chain_pages) * CHAIN_PAGE_BYTES - 1;
  endfunction

  // Every context is disabled for the write and enabled again after it
  task automatic chain_scratch(int pages);
    /* verilator no_inline_task */
    bit [31:0] data;
    bit        was_on[CTXS];
    int        usable;
    for (int c = 0; c < CTXS; c++) begin
      reg_read(creg(c, CTX_CTRL), data);
      was_on[c] = data[0];
      if (was_on[c]) reg_write(creg(c, CTX_CTRL), 32'h0);
    end
    poll_until(REG_SLOT_STATUS, '1, 0);
    reg_write(REG_SCRATCH_BASE_LO, CHAIN_SCRATCH_BASE[31:0]);
    reg_write(REG_SCRATCH_BASE_HI, CHAIN_SCRATCH_BASE[63:32]);
    reg_write(REG_SCRATCH_PAGES, 32'(pages));
    usable = pages < CHAIN_BUILD_PAGES ? pages : CHAIN_BUILD_PAGES;
    chain_pages = usable;
    for (int c = 0; c < CTXS; c++) begin
      fence[c].scratch_base  = CHAIN_SCRATCH_BASE;
      fence[c].scratch_bytes = u64_t'(usable) * CHAIN_PAGE_BYTES;
    end
    u_host.read_expect(REG_SCRATCH_PAGES, 32'(pages), 32'hFFFF);
    reg_read(CHAIN_REG_POOL_FREE, data);
    if (int'(data[14:0]) != usable)
      $fatal(1, "%s: POOL_FREE %0d after SCRATCH_PAGES=%0d, expected %0d", test_name, data[14:0],
             pages, usable);
    for (int c = 0; c < CTXS; c++) if (was_on[c]) reg_write(creg(c, CTX_CTRL), CTRL_ENABLE);
  endtask

  task automatic chain_set_quota(int c, int pages);
    /* verilator no_inline_task */
    reg_write(creg(c, CTX_QUOTA), 32'(pages));
    chain_quota[c] = pages;
  endtask

  task automatic chain_open(int c, int log2 = 4);
    /* verilator no_inline_task */
    ctx_open(c, log2, 1, 1'b1);
    chain_set_quota(c, 16'hFFFF);
  endtask

  // Idle engine: every page back in the pool and no context holding any
  task automatic chain_pool_check(string when);
    /* verilator no_inline_task */
    bit [31:0] data;
    reg_read(CHAIN_REG_POOL_FREE, data);
    if (int'(data[14:0]) != chain_pages)
      $fatal(1, "%s: %s: POOL_FREE %0d, expected %0d", test_name, when, data[14:0], chain_pages);
    for (int c = 0; c < CTXS; c++) begin
      reg_read(creg(c, CHAIN_CTX_PAGES), data);
      if (data[14:0] != 0 || data[30:16] != 0)
        $fatal(1, "%s: %s: ctx %0d PAGES reserved %0d drawn %0d, expected 0", test_name, when, c,
               data[14:0], data[30:16]);
    end
    $display("[%0d] %s: %s: POOL_FREE %0d, every PAGES register 0", cycle, test_name, when,
             chain_pages);
  endtask

  // The model applies the commit checks with the context's quota
  task automatic chain_submit(int c, desc_t desc, output job_expect e);
    /* verilator no_inline_task */
    enqueue(c, desc, 1'b0, 1'b1, e);
    e.result = job_model::run_job(image, desc, fence[c], BANKS, PARTS, chain_pages, chain_quota[c]);
    reg_write(creg(c, CTX_SQ_TAIL), 32'(sw_tail[c]));
  endtask

  task automatic chain_pages_of(int c, output int reserved, output int drawn);
    /* verilator no_inline_task */
    bit [31:0] data;
    reg_read(creg(c, CHAIN_CTX_PAGES), data);
    reserved = int'(data[14:0]);
    drawn = int'(data[30:16]);
  endtask

  // ===========================================================================
  // Job layout
  // ===========================================================================

  function automatic plan_t chain_plan(bit [7:0] join_type, int width0, int width1);
    plan_t plan;
    plan = join_plan(join_type, CT_UNSIGNED, width0, 1'b0);
    if (width1 != 0) begin
      plan.keys = 2;
      plan.col_type[1] = CT_UNSIGNED;
      plan.col_width[1] = 8'(width1);
    end
    return plan;
  endfunction

  function automatic void chain_random_tuple(plan_t plan, ref tuple_t tuple);
    for (int i = 0; i < 4; i++)
      tuple[i] = i < int'(plan.keys) ? rand64() & width_mask(int'(plan.col_width[i])) : 0;
  endfunction

  function automatic key_t chain_key(plan_t plan, tuple_t tuple);
    bit valid[4];
    bit never;
    valid = '{1'b1, 1'b1, 1'b1, 1'b1};
    return join_key(plan, tuple, valid, never);
  endfunction

  // Distinct random tuples, never-match free
  function automatic void chain_unique(plan_t plan, int count, ref tuple_t rows[$],
                                       ref bit used[key_t]);
    while (rows.size() < count) begin
      tuple_t tuple;
      key_t   key;
      chain_random_tuple(plan, tuple);
      key = chain_key(plan, tuple);
      if (!used.exists(key)) begin
        used[key] = 1'b1;
        rows.push_back(tuple);
      end
    end
  endfunction

  // Both sides with every row valid; the output buffer holds the model's result
  function automatic desc_t chain_lay(int c, plan_t plan, tuple_t build[$], tuple_t probe[$],
                                      bit unaligned = 1'b1);
    /* verilator no_inline_task */
    gen_t      g;
    bit        build_valid[$][4];
    bit        probe_valid[$][4];
    u64_t      data_addr[4];
    u64_t      valid_addr[4];
    desc_t     desc;
    fence_t    open_fence;
    job_result result;
    g = gen_default(plan, build.size(), probe.size());
    g.unaligned = unaligned;
    g.bitmap_pct = 0;
    foreach (build[r]) build_valid.push_back('{1'b1, 1'b1, 1'b1, 1'b1});
    foreach (probe[r]) probe_valid.push_back('{1'b1, 1'b1, 1'b1, 1'b1});
    desc = '0;
    desc.plan_addr = jobs.alloc(c, PLAN_BYTES, 64);
    image.write_plan(desc.plan_addr, plan);
    desc.build_table = jobs.lay_side(c, g, build, build_valid, data_addr, valid_addr);
    desc.probe_table = jobs.lay_side(c, g, probe, probe_valid, data_addr, valid_addr);
    desc.build_rows = 32'(build.size());
    desc.probe_rows = 32'(probe.size());
    desc.build_base = $urandom_range(32'h3FFF_FFFF);
    desc.probe_base = $urandom_range(32'h3FFF_FFFF);
    desc.cookie = $urandom;
    desc.out_addr = region_of(c);
    desc.out_size = 64'h1_0000_0000;
    open_fence = '{win_base: region_of(c), win_size: REGION_SIZE, scratch_base: 0,
                   scratch_bytes: 0};
    result = job_model::run_job(image, desc, open_fence, BANKS, PARTS);
    if (result.status != ST_OK) $fatal(1, "%s: model rejects a laid-out job", test_name);
    desc.out_size = 8 * u64_t'(result.pairs.size());
    desc.out_addr = jobs.alloc(c, desc.out_size + 64, 64);
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
    return desc;
  endfunction

  // Build rows all equal to one key, probes of that key and of absent keys
  function automatic desc_t chain_equal_job(int c, bit [7:0] join_type, int build_rows,
                                            int matching, int absent, bit float_key = 1'b0);
    /* verilator no_inline_task */
    plan_t  plan;
    tuple_t one;
    tuple_t build[$];
    tuple_t probe[$];
    key_t   key;
    plan = float_key ? join_plan(join_type, CT_FLOAT, 8, 1'b0) :
        join_plan(join_type, CT_UNSIGNED, 8, 1'b0);
    one = '{float_key ? 64'h0 : rand64(), 0, 0, 0};
    key = chain_key(plan, one);
    for (int r = 0; r < build_rows; r++) begin
      tuple_t tuple;
      tuple = one;
      if (float_key) tuple[0] = jobs.vary(CT_FLOAT, 8, tuple[0]);
      build.push_back(tuple);
    end
    for (int r = 0; r < matching; r++) begin
      tuple_t tuple;
      tuple = one;
      if (float_key) tuple[0] = jobs.vary(CT_FLOAT, 8, tuple[0]);
      probe.push_back(tuple);
    end
    while (probe.size() < matching + absent) begin
      tuple_t tuple;
      chain_random_tuple(plan, tuple);
      if (chain_key(plan, tuple) != key) probe.push_back(tuple);
    end
    probe.shuffle();
    return chain_lay(c, plan, build, probe);
  endfunction

  // ===========================================================================
  // Chain map of an on-chip build
  // ===========================================================================

  // Buckets and filters follow the architecture: the fifth insert into a full
  // bucket moves its four rows to a node, and the filter gains their hash bits
  // 19:12. A probe walks the whole chain when its filter bit is set.
  class chain_map;
    int         slots[int];
    int         nodes[int];
    bit [255:0] moved[int];
    bit [255:0] in_slots[int];
    int         total_nodes;
    int         group_log2;

    function new(int group_log2);
      this.group_log2 = group_log2;
      total_nodes = 0;
    endfunction

    function void insert(key_t key);
      int   bucket;
      u32_t hash;
      hash = key_hash(key);
      bucket = bucket_of(key, group_log2);
      if (!slots.exists(bucket)) begin
        slots[bucket] = 0;
        nodes[bucket] = 0;
        moved[bucket] = '0;
        in_slots[bucket] = '0;
      end
      if (slots[bucket] == BUCKET_SLOTS) begin
        nodes[bucket]++;
        total_nodes++;
        moved[bucket] |= in_slots[bucket];
        in_slots[bucket] = '0;
        slots[bucket] = 0;
      end
      slots[bucket]++;
      in_slots[bucket][hash[19:12]] = 1'b1;
    endfunction

    function int chained(key_t key);
      int bucket;
      bucket = bucket_of(key, group_log2);
      return nodes.exists(bucket) ? nodes[bucket] : 0;
    endfunction

    function int walk_reads(key_t key);
      int   bucket;
      u32_t hash;
      hash = key_hash(key);
      bucket = bucket_of(key, group_log2);
      if (!nodes.exists(bucket) || nodes[bucket] == 0) return 0;
      return moved[bucket][hash[19:12]] ? nodes[bucket] : 0;
    endfunction
  endclass

  function automatic chain_map chain_map_of(plan_t plan, tuple_t build[$]);
    chain_map map;
    map = new(bank_group_log2(u64_t'(build.size()), BANKS));
    foreach (build[r]) map.insert(chain_key(plan, build[r]));
    return map;
  endfunction

  // ===========================================================================
  // Tests: probe rate with chains
  // ===========================================================================

  task automatic chain_probe_rate(int width0, int width1, bit [7:0] join_type);
    /* verilator no_inline_task */
    int       build_rows = 12288;
    int       probe_rows = 65536;
    real      min_rate = 0.0;
    int       key_seed = 0;
    plan_t    plan;
    desc_t    desc;
    tuple_t   build[$];
    tuple_t   probe[$];
    bit       used[key_t];
    chain_map map;
    int       build_watch[$];
    int       probe_watch[$];
    int       out_watch;
    int       scratch_watch;
    longint   expect_reads = 0;
    longint   build_first;
    longint   probe_first;
    longint   probe_last;
    longint   last;
    real      rate;
    job_expect e;
    void'($value$plusargs("build_rows=%d", build_rows));
    void'($value$plusargs("probe_rows=%d", probe_rows));
    void'($value$plusargs("min_rate=%f", min_rate));
    void'($value$plusargs("key_seed=%d", key_seed));
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    u_mem.set_latency(200, 200);
    u_mem.set_ready(100);

    // uniform keys, 25% of the probes match
    if (key_seed != 0) void'($urandom(key_seed));
    plan = chain_plan(join_type, width0, width1);
    chain_unique(plan, build_rows, build, used);
    map = chain_map_of(plan, build);
    for (int r = 0; r < probe_rows; r++) begin
      tuple_t tuple;
      key_t   key;
      if (roll(25)) begin
        tuple = build[$urandom_range(build.size() - 1)];
      end else begin
        do begin
          chain_random_tuple(plan, tuple);
          key = chain_key(plan, tuple);
        end while (used.exists(key));
      end
      expect_reads += longint'(map.walk_reads(chain_key(plan, tuple)));
      probe.push_back(tuple);
    end
    desc = chain_lay(0, plan, build, probe, 1'b0);

    for (int i = 0; i < int'(plan.keys); i++) begin
      column_ref_t entry;
      int          width;
      width = int'(plan.col_width[i]);
      entry = image.read_column_ref(desc.build_table, i);
      build_watch.push_back(u_mem.add_watch(entry.data, entry.data + u64_t'(width * build_rows) - 1));
      entry = image.read_column_ref(desc.probe_table, i);
      probe_watch.push_back(u_mem.add_watch(entry.data, entry.data + u64_t'(width * probe_rows) - 1));
    end
    out_watch = u_mem.add_watch(desc.out_addr, desc.out_addr + desc.out_size - 1);
    scratch_watch = u_mem.add_watch(CHAIN_SCRATCH_BASE, chain_scratch_end());
    rd_util_on = 1'b1;
    chain_submit(0, desc, e);
    if (e.result.status != ST_OK) $fatal(1, "%s: model rejects the job", test_name);
    u_mem.clear_stats();
    wait_all_done();

    // probe phase from the first probe column read to the last output write
    build_first = u_mem.watches[build_watch[0]].first;
    probe_first = u_mem.watches[probe_watch[0]].first;
    probe_last = u_mem.watches[probe_watch[0]].last;
    foreach (build_watch[i]) begin
      if (u_mem.watches[build_watch[i]].first < build_first)
        build_first = u_mem.watches[build_watch[i]].first;
    end
    foreach (probe_watch[i]) begin
      if (u_mem.watches[probe_watch[i]].first < probe_first)
        probe_first = u_mem.watches[probe_watch[i]].first;
      if (u_mem.watches[probe_watch[i]].last > probe_last)
        probe_last = u_mem.watches[probe_watch[i]].last;
    end
    last = probe_last;
    if (u_mem.watches[out_watch].last > last) last = u_mem.watches[out_watch].last;
    rate = real'(probe_rows) / real'(last - probe_first + 1);
    $display("key bytes %0d, join type %0d, key seed %0d, %0d build rows, %0d probes",
             key_bytes(plan), join_type, key_seed, build_rows, probe_rows);
    $display("build phase: %0d cycles from first build read to first probe read",
             probe_first - build_first);
    $display("chain log: %0d nodes in the model, %0d scratch writes, last scratch access at +%0d cycles",
             map.total_nodes, u_mem.watch_writes(scratch_watch),
             u_mem.watches[scratch_watch].last - build_first);
    $display("chain reads: %0d seen, %0d node reads in the model (%0.2f%% of probes)",
             u_mem.watch_reads(scratch_watch), expect_reads,
             100.0 * real'(expect_reads) / real'(probe_rows));
    $display("probe phase: %0d cycles (%0d to the last probe read), %0d pairs",
             last - probe_first + 1, probe_last - probe_first + 1, e.result.pairs.size());
    $display("probe rate: %0.3f probes/cycle", rate);
    $display("read channel: %0.3f beats/cycle over the probe phase", read_util(probe_first, last));
    if (rate < min_rate)
      miss_target($sformatf("%s: probe rate %0.2f below %0.2f", test_name, rate, min_rate));
    chain_pool_check("after the job");
    finish_test();
  endtask

  // ===========================================================================
  // Tests: long chains and ordering
  // ===========================================================================

  // One equal key a job, every join type, output writes held back
  task automatic test_equal_keys();
    /* verilator no_inline_task */
    int rows[6] = '{3000, 3000, 4100, 3000, 3000, 3200};
    chain_scratch(CHAIN_BUILD_PAGES);
    for (int c = 0; c < CTXS && c < 6; c++) chain_open(c);
    u_mem.awready_pct = 60;
    u_mem.wready_pct = 30;
    u_mem.bvalid_pct = 50;
    for (int jt = 0; jt <= 5; jt++) begin
      job_expect e;
      chain_submit(jt % CTXS, chain_equal_job(jt % CTXS, 8'(jt), rows[jt], 6, 12, jt % 2 == 1), e);
      if (e.result.status != ST_OK) $fatal(1, "%s: model rejects job %0d", test_name, jt);
    end
    wait_all_done();
    chain_pool_check("after the equal-key jobs");
    finish_test();
  endtask

  // A bucket of each spill at the end of the build; its moved rows are probed first
  function automatic desc_t chain_late_spill_job(int c, bit [7:0] join_type);
    localparam int EARLY = 440;
    localparam int SPILLS = 8;
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    tuple_t last_rows[$];
    bit     used[key_t];
    int     fill[int];
    int     targets[$];
    int     group_log2;
    plan = join_plan(join_type, CT_UNSIGNED, 8, 1'b0);
    group_log2 = bank_group_log2(u64_t'(EARLY + SPILLS), BANKS);
    chain_unique(plan, EARLY, build, used);
    foreach (build[r]) begin
      int bucket;
      bucket = bucket_of(chain_key(plan, build[r]), group_log2);
      if (!fill.exists(bucket)) fill[bucket] = 0;
      fill[bucket]++;
    end
    foreach (fill[bucket]) if (fill[bucket] == 4 && targets.size() < SPILLS) targets.push_back(bucket);
    foreach (fill[bucket]) if (fill[bucket] == 8 && targets.size() < SPILLS) targets.push_back(bucket);
    if (targets.size() == 0) $fatal(1, "%s: no full bucket to spill", test_name);

    // rows of the target buckets are probed first, then the late rows
    foreach (targets[t]) begin
      tuple_t tuple;
      key_t   key;
      foreach (build[r]) begin
        if (bucket_of(chain_key(plan, build[r]), group_log2) == targets[t]) probe.push_back(build[r]);
      end
      do begin
        chain_random_tuple(plan, tuple);
        key = chain_key(plan, tuple);
      end while (used.exists(key) || bucket_of(key, group_log2) != targets[t]);
      used[key] = 1'b1;
      last_rows.push_back(tuple);
    end
    foreach (last_rows[r]) begin
      build.push_back(last_rows[r]);
      probe.push_back(last_rows[r]);
    end
    for (int r = 0; r < 40; r++) begin
      tuple_t tuple;
      if (r % 2 == 0) tuple = build[$urandom_range(build.size() - 1)];
      else chain_random_tuple(plan, tuple);
      probe.push_back(tuple);
    end
    return chain_lay(c, plan, build, probe);
  endfunction

  // DR-2: chain reads wait for the chain log's write responses
  task automatic test_chain_dr2();
    /* verilator no_inline_task */
    chain_scratch(CHAIN_BUILD_PAGES);
    for (int c = 0; c < CTXS && c < 6; c++) chain_open(c);
    u_mem.set_latency_rw(10, 30, 1500, 2500);
    for (int jt = 0; jt <= 5; jt++) begin
      job_expect e;
      chain_submit(jt % CTXS, chain_late_spill_job(jt % CTXS, 8'(jt)), e);
    end
    wait_all_done();
    chain_pool_check("after the late-spill jobs");

    // the same with only the scratch writes held back
    u_mem.set_latency_rw(10, 30, 20, 60);
    u_mem.add_wr_delay(CHAIN_SCRATCH_BASE, chain_scratch_end(), 2500, -1);
    for (int jt = 0; jt <= 5; jt++) begin
      job_expect e;
      chain_submit(jt % CTXS, chain_late_spill_job(jt % CTXS, 8'(jt)), e);
    end
    wait_all_done();
    u_mem.clear_wr_delays();
    chain_pool_check("after the held scratch writes");
    finish_test();
  endtask

  // DR-4: outer scans over pages that hold old bytes
  task automatic test_chain_dr4();
    /* verilator no_inline_task */
    localparam int PAGES = 64;
    plan_t     plan;
    tuple_t    build[$];
    tuple_t    probe[$];
    bit        used[key_t];
    job_expect e;

    // old bytes in every scratch line: all ones or random
    for (u64_t line = 0; line < PAGES * CHAIN_PAGE_BYTES / 64; line++) begin
      bit [511:0] data;
      if (line % 3 == 0) data = '1;
      else for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
      image.put_line((CHAIN_SCRATCH_BASE >> 6) + line, data, '1);
    end
    chain_scratch(PAGES);
    chain_open(0);
    chain_open(1);

    // full outer of uniform keys leaves a chain log behind
    plan = join_plan(JT_FULL, CT_UNSIGNED, 8, 1'b0);
    chain_unique(plan, 3000, build, used);
    for (int r = 0; r < 2000; r++) begin
      tuple_t tuple;
      if (roll(30)) tuple = build[$urandom_range(build.size() - 1)];
      else chain_random_tuple(plan, tuple);
      probe.push_back(tuple);
    end
    chain_submit(0, chain_lay(0, plan, build, probe), e);

    // right outer with many duplicate keys, on the other context at once
    begin
      tuple_t pool[$];
      plan = join_plan(JT_RIGHT, CT_SIGNED, 4, 1'b0);
      build.delete();
      probe.delete();
      used.delete();
      chain_unique(plan, 150, pool, used);
      for (int r = 0; r < 2000; r++) build.push_back(pool[$urandom_range(pool.size() - 1)]);
      for (int r = 0; r < 300; r++) begin
        tuple_t tuple;
        if (roll(40)) tuple = pool[$urandom_range(pool.size() - 1)];
        else chain_random_tuple(plan, tuple);
        probe.push_back(tuple);
      end
      chain_submit(1, chain_lay(1, plan, build, probe), e);
    end

    // shorter logs that stop inside the pages written before
    chain_submit(0, chain_equal_job(0, JT_RIGHT, 1200, 3, 20), e);
    plan = join_plan(JT_FULL, CT_UNSIGNED, 8, 1'b0);
    build.delete();
    probe.delete();
    used.delete();
    chain_unique(plan, 700, build, used);
    for (int r = 0; r < 300; r++) begin
      tuple_t tuple;
      if (roll(50)) tuple = build[$urandom_range(build.size() - 1)];
      else chain_random_tuple(plan, tuple);
      probe.push_back(tuple);
    end
    chain_submit(0, chain_lay(0, plan, build, probe), e);
    chain_submit(1, chain_equal_job(1, JT_FULL, 200, 2, 10), e);
    chain_submit(1, chain_equal_job(1, JT_RIGHT, 9, 0, 4), e);
    wait_all_done();
    chain_pool_check("after the outer scans");
    finish_test();
  endtask

  // R3-2: right and full outer joins whose chain log passes 8,192 nodes
  task automatic test_chain_match_bytes();
    /* verilator no_inline_task */
    int        build_rows = 48000;
    plan_t     plan;
    tuple_t    build[$];
    tuple_t    probe[$];
    bit        used[key_t];
    chain_map  map;
    job_expect e;
    void'($value$plusargs("build_rows=%d", build_rows));
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    chain_open(1);
    for (int k = 0; k < 2; k++) begin
      plan = join_plan(k == 0 ? JT_FULL : JT_RIGHT, CT_UNSIGNED, 8, 1'b0);
      build.delete();
      probe.delete();
      used.delete();
      chain_unique(plan, build_rows, build, used);
      map = chain_map_of(plan, build);
      $display("%s: job %0d: %0d chain nodes in the model", test_name, k, map.total_nodes);
      if (map.total_nodes <= 8192) $fatal(1, "%s: the chain log stays within 8,192 nodes", test_name);
      for (int r = 0; r < 12000; r++) begin
        tuple_t tuple;
        if (roll(50)) tuple = build[$urandom_range(build.size() - 1)];
        else chain_random_tuple(plan, tuple);
        probe.push_back(tuple);
      end
      chain_submit(k, chain_lay(k, plan, build, probe), e);
      if (e.result.status != ST_OK) $fatal(1, "%s: model rejects job %0d", test_name, k);
    end
    wait_all_done();
    chain_pool_check("after the long logs");
    finish_test();
  endtask

  // ===========================================================================
  // Tests: page bounds, quotas and waits
  // ===========================================================================

  // R3-1: an equal-key join of B rows needs B / 128 + 1 pages
  task automatic test_chain_quota();
    /* verilator no_inline_task */
    localparam int ROWS = 3000;
    int        bound;
    int        watches[$];
    desc_t     desc;
    job_expect e;
    bound = ROWS / 128 + 1;
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);

    // one page short of the quota
    chain_set_quota(0, bound - 1);
    desc = chain_equal_job(0, JT_INNER, ROWS, 4, 8);
    watch_columns(desc, watches);
    chain_submit(0, desc, e);
    if (e.result.status != ST_QUOTA) $fatal(1, "%s: model does not end the job at QUOTA", test_name);
    wait_all_done();
    if (watched_hits(watches) != 0) $fatal(1, "%s: a job over its quota read its columns", test_name);
    chain_pool_check("after the quota refusal");

    // quota exactly met, pages sampled while it runs
    chain_set_quota(0, bound);
    chain_submit(0, chain_equal_job(0, JT_INNER, ROWS, 4, 8), e);
    if (e.result.status != ST_OK) $fatal(1, "%s: model rejects the job", test_name);
    begin
      int drawn_max = 0;
      int samples = 0;
      while (exp_q[0].size() != 0) begin
        int        reserved;
        int        drawn;
        bit [31:0] data;
        chain_pages_of(0, reserved, drawn);
        if (reserved != 0) begin
          samples++;
          if (reserved != bound)
            $fatal(1, "%s: PAGES reserved %0d, expected the bound %0d", test_name, reserved,
                   bound);
          if (drawn > bound) $fatal(1, "%s: %0d pages drawn over a bound of %0d", test_name, drawn, bound);
          if (drawn > drawn_max) drawn_max = drawn;
          reg_read(CHAIN_REG_POOL_FREE, data);
          if (int'(data[14:0]) != chain_pages - bound && int'(data[14:0]) != chain_pages)
            $fatal(1, "%s: POOL_FREE %0d while %0d of %0d pages are reserved", test_name,
                   data[14:0], bound, chain_pages);
        end
        wait_cycles(40);
      end
      $display("[%0d] %s: %0d samples, %0d of %0d pages drawn at most", cycle, test_name, samples,
               drawn_max, bound);
      if (samples == 0 || drawn_max == 0)
        $fatal(1, "%s: the job was never seen holding and drawing pages", test_name);
    end
    chain_pool_check("after the quota run");

    // the scratch region one page short, then exact
    chain_set_quota(0, 16'hFFFF);
    chain_scratch(bound - 1);
    desc = chain_equal_job(0, JT_LEFT, ROWS, 4, 8);
    watches.delete();
    watch_columns(desc, watches);
    chain_submit(0, desc, e);
    if (e.result.status != ST_SCRATCH_SIZE) $fatal(1, "%s: model does not end the job at SCRATCH_SIZE", test_name);
    wait_all_done();
    if (watched_hits(watches) != 0) $fatal(1, "%s: a job over the scratch size read its columns", test_name);
    chain_pool_check("after the scratch size refusal");
    chain_scratch(bound);
    chain_submit(0, chain_equal_job(0, JT_FULL, ROWS, 4, 8), e);
    if (e.result.status != ST_OK) $fatal(1, "%s: model rejects the job", test_name);
    wait_all_done();
    chain_pool_check("after the exact scratch run");
    finish_test();
  endtask

  function automatic desc_t chain_uniform_job(int c, bit [7:0] join_type, int build_rows,
                                              int probe_rows, int match_pct);
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    bit     used[key_t];
    plan = join_plan(join_type, CT_UNSIGNED, 8, 1'b0);
    chain_unique(plan, build_rows, build, used);
    for (int r = 0; r < probe_rows; r++) begin
      tuple_t tuple;
      if (roll(match_pct)) tuple = build[$urandom_range(build.size() - 1)];
      else chain_random_tuple(plan, tuple);
      probe.push_back(tuple);
    end
    return chain_lay(c, plan, build, probe);
  endfunction

  // R2-3 and DR-7: bounds that exceed the pool together, served oldest first
  task automatic test_chain_pages();
    /* verilator no_inline_task */
    localparam int POOL = 40;
    job_expect e;
    bit        b_seen = 1'b0;
    longint    b_first = -1;
    longint    c_first = -1;
    int        reserved;
    int        drawn;
    chain_scratch(POOL);
    for (int c = 1; c <= 3; c++) chain_open(c);

    // A holds 24 of 40 pages; B needs 24 and waits; C needs 10 and comes later
    chain_submit(1, chain_uniform_job(1, JT_INNER, 3000, 60000, 25), e);
    do chain_pages_of(1, reserved, drawn); while (reserved == 0 && exp_q[1].size() != 0);
    if (reserved != 24) $fatal(1, "%s: first job reserved %0d pages, expected 24", test_name, reserved);
    chain_submit(2, chain_uniform_job(2, JT_LEFT, 3000, 8000, 40), e);
    poll_until(creg(2, CTX_STATUS), STATUS_BUSY, STATUS_BUSY, 5);

    // the second job's fetches and commit take far less than this
    wait_cycles(4000);
    chain_pages_of(1, reserved, drawn);
    if (reserved == 0) $fatal(1, "%s: the first job ended before the third was submitted", test_name);
    chain_submit(3, chain_uniform_job(3, JT_FULL, 1200, 2000, 50), e);

    // C must not reserve before B, which is older
    while (exp_q[1].size() != 0 || exp_q[2].size() != 0 || exp_q[3].size() != 0) begin
      int c_resv;
      int b_resv;
      chain_pages_of(3, c_resv, drawn);
      chain_pages_of(2, b_resv, drawn);
      if (b_resv != 0 && !b_seen) begin
        b_seen = 1'b1;
        b_first = cycle;
      end
      if (c_resv != 0 && c_first < 0) c_first = cycle;
      if (c_resv != 0 && !b_seen && exp_q[2].size() != 0)
        $fatal(1, "%s: the later job took %0d pages while an older job waited", test_name, c_resv);
      if (b_resv != 0 && b_resv != 24) $fatal(1, "%s: second job reserved %0d pages", test_name, b_resv);
      if (c_resv != 0 && c_resv != 10) $fatal(1, "%s: third job reserved %0d pages", test_name, c_resv);
      wait_cycles(10);
    end
    $display("[%0d] %s: second job reserved at %0d, third at %0d", cycle, test_name, b_first,
             c_first);
    if (!b_seen) $fatal(1, "%s: the second job was never seen holding pages", test_name);
    chain_pool_check("after the three jobs");
    finish_test();
  endtask

  // R2-3: a job needing most of the pool behind streams of small jobs
  bit chain_big_waiting = 1'b0;
  int chain_stream_count[2];

  task automatic chain_small_stream(int c, int limit);
    /* verilator no_inline_task */
    chain_stream_count[c] = 0;
    while (chain_big_waiting && chain_stream_count[c] < limit) begin
      gen_t      g;
      job_expect e;
      int        rows;
      rows = $urandom_range(250, 30);
      g = gen_default(sized_plan(8'($urandom_range(5)), rows), rows, $urandom_range(300, 20));
      chain_submit(c, jobs.make_join(c, g), e);
      chain_stream_count[c]++;
    end
  endtask

  task automatic test_chain_starve();
    /* verilator no_inline_task */
    localparam int POOL = 40;
    localparam int LIMIT = 60;
    job_expect e;
    chain_scratch(POOL);
    for (int c = 0; c <= 2; c++) chain_open(c, 3);
    chain_big_waiting = 1'b1;
    fork
      chain_small_stream(0, LIMIT);
      chain_small_stream(1, LIMIT);
      begin
        wait_cycles(4000);
        chain_submit(2, chain_uniform_job(2, JT_INNER, (POOL - 2) * 128, 4000, 25), e);
        if (e.result.status != ST_OK) $fatal(1, "%s: model rejects the large job", test_name);
        while (exp_q[2].size() != 0) wait_cycles(20);
        $display("[%0d] %s: large job done after %0d and %0d small jobs", cycle, test_name,
                 chain_stream_count[0], chain_stream_count[1]);
        if (chain_stream_count[0] >= LIMIT && chain_stream_count[1] >= LIMIT)
          $fatal(1, "%s: the large job ran only after both streams of %0d jobs ran out", test_name,
                 LIMIT);
        chain_big_waiting = 1'b0;
      end
    join
    wait_all_done();
    chain_pool_check("after the streams");
    finish_test();
  endtask

  // R2-4: absent keys of chained buckets seldom read a node
  task automatic test_chain_filter();
    /* verilator no_inline_task */
    int        build_rows = 12288;
    int        probes = 8192;
    plan_t     plan;
    tuple_t    build[$];
    tuple_t    probe[$];
    bit        used[key_t];
    chain_map  map;
    longint    expect_reads = 0;
    longint    chain_nodes = 0;
    int        scratch_watch;
    int        seen;
    job_expect e;
    void'($value$plusargs("build_rows=%d", build_rows));
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    plan = join_plan(JT_LEFT, CT_UNSIGNED, 8, 1'b0);
    chain_unique(plan, build_rows, build, used);
    map = chain_map_of(plan, build);
    while (probe.size() < probes) begin
      tuple_t tuple;
      key_t   key;
      chain_random_tuple(plan, tuple);
      key = chain_key(plan, tuple);
      if (!used.exists(key) && map.chained(key) != 0) begin
        probe.push_back(tuple);
        expect_reads += longint'(map.walk_reads(key));
        chain_nodes += longint'(map.chained(key));
      end
    end
    scratch_watch = u_mem.add_watch(CHAIN_SCRATCH_BASE, chain_scratch_end());
    chain_submit(0, chain_lay(0, plan, build, probe), e);
    wait_all_done();
    seen = u_mem.watch_reads(scratch_watch);
    $display("[%0d] %s: %0d absent probes of chained buckets: %0d scratch reads, %0d node reads through the filter in the model, %0d without a filter",
             cycle, test_name, probes, seen, expect_reads, chain_nodes);
    if (longint'(seen) > 2 * expect_reads + 16)
      $fatal(1, "%s: %0d scratch reads, more than twice the %0d the filter passes", test_name,
             seen, expect_reads);
    chain_pool_check("after the filter job");
    finish_test();
  endtask

  // ===========================================================================
  // Tests: errors and abort in chain traffic
  // ===========================================================================

  task automatic test_chain_slverr();
    /* verilator no_inline_task */
    job_expect e;
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    for (int k = 0; k < 2; k++) begin
      longint errors;
      errors = u_mem.err_count;
      if (k == 0) u_mem.add_error(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1'b0, 1'b1, 3, -1);
      else u_mem.add_error(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1'b1, 1'b0, 5, -1);
      chain_submit(0, chain_equal_job(0, k == 0 ? JT_INNER : JT_FULL, 3000, 8, 8), e);
      e.result.status = ST_MEM_ERROR;
      e.result.rows_exact = 1'b0;
      e.result.pairs_exact = 1'b0;
      wait_all_done();
      if (u_mem.err_count == errors) $fatal(1, "%s: case %0d met no error response", test_name, k);
      u_mem.clear_errors();
      chain_pool_check(k == 0 ? "after the chain log error" : "after the chain read error");
      chain_submit(0, chain_equal_job(0, JT_LEFT, 1000, 3, 5), e);
      wait_all_done();
      chain_pool_check("after the clean job");
    end
    finish_test();
  endtask

  // Longest gap between writes of the isolation range inside [from, to)
  function automatic longint chain_iso_gap(longint from, longint to);
    longint gap = 0;
    longint prev = from;
    foreach (chain_iso_aw[i]) begin
      if (chain_iso_aw[i] < from) continue;
      if (chain_iso_aw[i] >= to) break;
      if (chain_iso_aw[i] - prev > gap) gap = chain_iso_aw[i] - prev;
      prev = chain_iso_aw[i];
    end
    if (to - prev > gap) gap = to - prev;
    return gap;
  endfunction

  // Abort in mid-walk with another context streaming output
  task automatic test_chain_abort();
    /* verilator no_inline_task */
    localparam int WINDOW = 3000;
`ifdef MHJ_SMALL
    // Both joins fit two of the four banks, so the other join runs beside the
    // walk and does not wait for its banks.
    localparam int WALK_ROWS = 1024;
    localparam int OTHER_ROWS = 1024;
`else
    localparam int WALK_ROWS = 3000;
    localparam int OTHER_ROWS = 2000;
`endif
    job_expect e;
    desc_t     desc;
    gen_t      g;
    int        scratch_watch;
    int        heap_watch;
    int        other_watch;
    longint    abort_at;
    longint    free_at;
    longint    last_resp;
    int        reserved;
    int        drawn;
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    chain_open(1);
    u_mem.set_latency(200, 400);
    scratch_watch = u_mem.add_watch(CHAIN_SCRATCH_BASE, chain_scratch_end());
    heap_watch = u_mem.add_watch(region_of(0) + HEAP_OFFSET, region_of(0) + REGION_SIZE - 1);

    // every matching probe walks a chain of WALK_ROWS / 4 nodes
    chain_submit(0, chain_equal_job(0, JT_INNER, WALK_ROWS, 64, 32), e);
    while (u_mem.watch_reads(scratch_watch) < 200) wait_cycles(20);

    // the other context's join has no chain, so no scratch traffic
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0), OTHER_ROWS, 100000);
    g.unique_build = 1'b1;
    g.match_pct = 100;
    g.null_pct = 0;
    desc = jobs.make_join(1, g);
    other_watch = u_mem.add_watch(desc.out_addr, desc.out_addr + desc.out_size - 1);
    chain_iso_lo = desc.out_addr;
    chain_iso_hi = desc.out_addr + desc.out_size;
    chain_iso_aw.delete();
    chain_iso_on = 1'b1;
    chain_submit(1, desc, e);
    while (u_mem.watch_hits(other_watch) == 0) wait_cycles(10);
    wait_cycles(WINDOW);

    // abort while reads of the chain are in flight
    for (int n = 0; n < WINDOW && exp_q[0].size() != 0; n++) begin
      if (u_mem.outstanding_in(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1'b0) != 0) break;
      @(posedge clk);
    end
    if (exp_q[0].size() == 0) $fatal(1, "%s: the walking job ended before the abort", test_name);
    if (u_mem.outstanding_in(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1'b0) == 0)
      $fatal(1, "%s: no chain read in flight at the abort", test_name);
    $display("[%0d] %s: abort with %0d chain reads issued, %0d reads outstanding", cycle,
             test_name, u_mem.watch_reads(scratch_watch), u_mem.rd_outstanding);
    exp_q[0][0].result.status = ST_ABORTED;
    exp_q[0][0].result.rows_exact = 1'b0;
    exp_q[0][0].result.pairs_exact = 1'b0;
    exp_q[0][0].allow_ok = 1'b1;
    abort_at = cycle;
    reg_write(creg(0, CTX_CTRL), CTRL_ABORT);
    do chain_pages_of(0, reserved, drawn); while (reserved != 0 || drawn != 0);
    free_at = cycle;
    while (exp_q[0].size() != 0) wait_cycles(10);
    last_resp = u_mem.watch_resp_last(scratch_watch);
    if (u_mem.watch_resp_last(heap_watch) > last_resp) last_resp = u_mem.watch_resp_last(heap_watch);
    $display("[%0d] %s: reclaim: pages free %0d cycles after the abort, %0d cycles after the job's last response",
             cycle, test_name, free_at - abort_at, free_at - last_resp);
    if (free_at - last_resp > 512 + 32)
      $fatal(1, "%s: pages free %0d cycles after the last response, over 512", test_name,
             free_at - last_resp);

    wait_all_done();
    chain_iso_on = 1'b0;
    $display("%s: isolation: longest gap in the other context's writes %0d cycles before the abort, %0d after",
             test_name, chain_iso_gap(abort_at - WINDOW, abort_at),
             chain_iso_gap(abort_at, abort_at + WINDOW));
    chain_pool_check("after the abort");

    // the context runs again
    reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
    chain_submit(0, chain_equal_job(0, JT_FULL, 1500, 4, 4), e);
    wait_all_done();
    chain_pool_check("after the job behind the abort");
    finish_test();
  endtask
