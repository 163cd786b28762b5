// =============================================================================
// tb_mhj_top_part.svh : partitioned join tests
// =============================================================================

  // ===========================================================================
  // Partition roles and stimulus settings
  // ===========================================================================

  localparam int PART_NORMAL     = 0;
  localparam int PART_EMPTY      = 1;
  localparam int PART_SINGLE     = 2;
  localparam int PART_HEAVY      = 3;
  localparam int PART_BUILD_ONLY = 4;
  localparam int PART_PROBE_ONLY = 5;

  typedef struct {
    plan_t plan;
    int    build_rows;    // rows spread over the normal partitions
    int    probe_rows;
    int    singles;       // partitions holding one build row
    int    heavy;         // partitions whose build rows share one key
    int    empty;         // partitions with no row on either side
    int    build_only;
    int    probe_only;
    int    heavy_rows;
    int    heavy_probes;  // most probes of one heavy key
    int    dup_pct;       // normal build rows that repeat an earlier key
    int    match_pct;
    int    null_pct;      // rows with a null in key column 0
    int    special_pct;
    bit    unaligned;
  } part_gen_t;

  typedef struct packed {
    int jobs;
    int empty;
    int build_only;
    int probe_only;
    int single;
    int heavy;
    int largest;
    int never_build;
    int never_probe;
  } part_stats_t;

  part_stats_t part_total = '0;

  // Spill meter: scratch writes up to the first scratch read of the job
  bit     part_meter_on = 1'b0;
  longint part_aw_first = -1;
  longint part_aw_last = -1;
  longint part_ar_first = -1;
  longint part_aw_bytes = 0;
  longint part_aw_count = 0;

  always @(posedge clk) begin
    if (rst_n && part_meter_on) begin
      if (axi_arvalid && axi_arready && axi_araddr >= CHAIN_SCRATCH_BASE &&
          axi_araddr <= chain_scratch_end() && part_ar_first < 0)
        part_ar_first = cycle;
      if (axi_awvalid && axi_awready && axi_awaddr >= CHAIN_SCRATCH_BASE &&
          axi_awaddr <= chain_scratch_end() && part_ar_first < 0) begin
        if (part_aw_first < 0) part_aw_first = cycle;
        part_aw_last = cycle;
        part_aw_bytes += longint'(axi_awlen + 1) * longint'(DW / 8);
        part_aw_count++;
      end
    end
  end

  // ===========================================================================
  // Set-up and helpers
  // ===========================================================================

  // The model runs partitioned joins from here on. The hash and partition of
  // the worked example in the interface specification (section 9) are
  // checked first, because every partition shape below is built from them.
  task automatic part_setup();
    /* verilator no_inline_task */
    key_t key;
    key = put_bytes('0, 0, 8, 64'd1);
    if (key_hash(key) != 32'h8129_0F2B || partition_of(key, 16) != 8)
      $fatal(1, "%s: model hash %08h partition %0d, expected 81290F2B and 8", test_name,
             key_hash(key), partition_of(key, 16));
    part_total = '0;
  endtask

  function automatic bit part_builds(int role);
    return role == PART_NORMAL || role == PART_BUILD_ONLY;
  endfunction

  function automatic bit part_probes(int role);
    return role == PART_NORMAL || role == PART_PROBE_ONLY;
  endfunction

  function automatic void part_valid(plan_t plan, int null_pct, ref bit valid[4]);
    for (int i = 0; i < 4; i++) valid[i] = 1'b1;
    if (plan.col_flags[0][0] && roll(null_pct)) valid[0] = 1'b0;
  endfunction

  function automatic key_t part_key(plan_t plan, tuple_t tuple, bit valid[4], output bit never);
    return join_key(plan, tuple, valid, never);
  endfunction

  // A valid tuple whose key falls in partition p, and not equal to avoid
  function automatic bit part_find(plan_t plan, int p, int special_pct, key_t avoid, bit use_avoid,
                                   ref tuple_t tuple);
    bit valid[4];
    valid = '{1'b1, 1'b1, 1'b1, 1'b1};
    for (int attempt = 0; attempt < 400 * int'(plan.fanout); attempt++) begin
      key_t key;
      bit   never;
      jobs.random_tuple(plan, special_pct, tuple);
      key = part_key(plan, tuple, valid, never);
      if (!never && partition_of(key, int'(plan.fanout)) == p && !(use_avoid && key == avoid))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Shapes of a fan-out-2 job, by index
  function automatic void part_shape2(int shape, ref part_gen_t g);
    g.singles = 0;
    g.heavy = 0;
    g.empty = 0;
    g.build_only = 0;
    g.probe_only = 0;
    case (shape % 6)
      1: g.singles = 1;
      2: g.heavy = 1;
      3: g.empty = 1;
      4: begin
        g.build_only = 1;
        g.probe_only = 1;
      end
      5: begin
        g.heavy = 1;
        g.singles = 1;
      end
      default: ;
    endcase
  endfunction

  // A join of at least four key bytes, so every partition can be reached
  function automatic part_gen_t part_gen_default(bit [7:0] join_type, int fanout, int build_rows,
                                                 int probe_rows, int shape = 0);
    part_gen_t g;
    g.plan = sized_plan(join_type, 1000);
    g.plan.fanout = 16'(fanout);
    g.plan.col_flags[0][0] = 1'b1;
    g.build_rows = build_rows;
    g.probe_rows = probe_rows;
    if (fanout == 2) begin
      part_shape2(shape, g);
    end else begin
      g.singles = $urandom_range(fanout / 8 < 4 ? fanout / 8 : 4, 1);
      g.heavy = $urandom_range(fanout / 8 < 3 ? fanout / 8 : 3, 1);
      g.empty = $urandom_range(fanout / 4, 1);
      g.build_only = $urandom_range(fanout / 8, 1);
      g.probe_only = $urandom_range(fanout / 8, 1);
    end
    g.heavy_rows = $urandom_range(240, 24);
    g.heavy_probes = 3;
    g.dup_pct = 15;
    g.match_pct = 50;
    g.null_pct = 6;
    g.special_pct = 10;
    g.unaligned = 1'b1;
    return g;
  endfunction

  // Rows per partition of the laid-out job, never-match rows apart
  function automatic part_stats_t part_count(plan_t plan, tuple_t build[$], bit build_valid[$][4],
                                             tuple_t probe[$], bit probe_valid[$][4],
                                             int role[]);
    part_stats_t st = '0;
    int          fanout;
    int          build_count[];
    int          probe_count[];
    fanout = int'(plan.fanout);
    build_count = new[fanout];
    probe_count = new[fanout];
    foreach (build_count[p]) begin
      build_count[p] = 0;
      probe_count[p] = 0;
    end
    foreach (build[r]) begin
      bit never;
      key_t key;
      key = part_key(plan, build[r], build_valid[r], never);
      if (never) st.never_build++;
      else build_count[partition_of(key, fanout)]++;
    end
    foreach (probe[r]) begin
      bit never;
      key_t key;
      key = part_key(plan, probe[r], probe_valid[r], never);
      if (never) st.never_probe++;
      else probe_count[partition_of(key, fanout)]++;
    end
    st.jobs = 1;
    for (int p = 0; p < fanout; p++) begin
      if (build_count[p] == 0 && probe_count[p] == 0) st.empty++;
      if (build_count[p] != 0 && probe_count[p] == 0) st.build_only++;
      if (build_count[p] == 0 && probe_count[p] != 0) st.probe_only++;
      if (build_count[p] == 1) st.single++;
      if (role[p] == PART_HEAVY) st.heavy++;
      if (build_count[p] > st.largest) st.largest = build_count[p];
    end
    return st;
  endfunction

  function automatic void part_note(part_stats_t st);
    part_total.jobs += st.jobs;
    part_total.empty += st.empty;
    part_total.build_only += st.build_only;
    part_total.probe_only += st.probe_only;
    part_total.single += st.single;
    part_total.heavy += st.heavy;
    if (st.largest > part_total.largest) part_total.largest = st.largest;
    part_total.never_build += st.never_build;
    part_total.never_probe += st.never_probe;
  endfunction

  // Plan, columns and a poisoned output buffer sized from the model
  function automatic desc_t part_lay(int c, plan_t plan, tuple_t build[$], bit build_valid[$][4],
                                     tuple_t probe[$], bit probe_valid[$][4], bit unaligned);
    gen_t      layout;
    u64_t      data_addr[4];
    u64_t      valid_addr[4];
    desc_t     desc;
    fence_t    open_fence;
    job_result result;
    layout = gen_default(plan, build.size(), probe.size());
    layout.unaligned = unaligned;
    layout.bitmap_pct = unaligned ? 30 : 0;
    desc = '0;
    desc.plan_addr = jobs.alloc(c, PLAN_BYTES, 64);
    image.write_plan(desc.plan_addr, plan);
    desc.build_table = jobs.lay_side(c, layout, build, build_valid, data_addr, valid_addr);
    desc.probe_table = jobs.lay_side(c, layout, probe, probe_valid, data_addr, valid_addr);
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
    if (result.status != ST_OK)
      $fatal(1, "%s: model gives %s for a laid-out partitioned join", test_name,
             status_name(result.status));
    desc.out_size = 8 * u64_t'(result.pairs.size()) + 8 * u64_t'($urandom_range(2));
    desc.out_addr = jobs.alloc(c, desc.out_size + 64, 64);
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
    return desc;
  endfunction

  // ===========================================================================
  // Job generator
  // ===========================================================================

  function automatic desc_t part_make(int c, part_gen_t g, output part_stats_t st);
    int     fanout;
    int     role[];
    int     order[$];
    int     perm[$];
    tuple_t build[$];
    tuple_t probe[$];
    bit     build_valid[$][4];
    bit     probe_valid[$][4];
    tuple_t shuffled[$];
    bit     shuffled_valid[$][4];
    tuple_t matchable[$];
    int     placed;
    bit     any_build = 1'b0;
    bit     any_probe = 1'b0;
    bit     all_valid[4];
    all_valid = '{1'b1, 1'b1, 1'b1, 1'b1};
    fanout = int'(g.plan.fanout);
    role = new[fanout];

    // roles
    for (int p = 0; p < fanout; p++) begin
      role[p] = PART_NORMAL;
      order.push_back(p);
    end
    order.shuffle();
    foreach (order[i]) begin
      int first_heavy;
      int first_empty;
      int first_build_only;
      int first_probe_only;
      first_heavy = g.singles;
      first_empty = first_heavy + g.heavy;
      first_build_only = first_empty + g.empty;
      first_probe_only = first_build_only + g.build_only;
      if (i < first_heavy) role[order[i]] = PART_SINGLE;
      else if (i < first_empty) role[order[i]] = PART_HEAVY;
      else if (i < first_build_only) role[order[i]] = PART_EMPTY;
      else if (i < first_probe_only) role[order[i]] = PART_BUILD_ONLY;
      else if (i < first_probe_only + g.probe_only) role[order[i]] = PART_PROBE_ONLY;
    end

    // one build row, probed or not
    for (int p = 0; p < fanout; p++) begin
      tuple_t tuple;
      if (role[p] != PART_SINGLE) continue;
      if (!part_find(g.plan, p, g.special_pct, '0, 1'b0, tuple)) begin
        role[p] = PART_EMPTY;
        continue;
      end
      build.push_back(tuple);
      build_valid.push_back(all_valid);
      if (roll(50)) begin
        jobs.vary_tuple(g.plan, tuple);
        probe.push_back(tuple);
        probe_valid.push_back(all_valid);
      end
    end

    // one key many times, a few probes of it and one absent key
    for (int p = 0; p < fanout; p++) begin
      tuple_t tuple;
      tuple_t absent;
      key_t   key;
      bit     never;
      int     probes;
      if (role[p] != PART_HEAVY) continue;
      if (!part_find(g.plan, p, 0, '0, 1'b0, tuple)) begin
        role[p] = PART_EMPTY;
        continue;
      end
      for (int r = 0; r < g.heavy_rows; r++) begin
        tuple_t copy;
        copy = tuple;
        jobs.vary_tuple(g.plan, copy);
        build.push_back(copy);
        build_valid.push_back(all_valid);
      end
      probes = $urandom_range(g.heavy_probes);
      for (int r = 0; r < probes; r++) begin
        probe.push_back(tuple);
        probe_valid.push_back(all_valid);
      end
      key = part_key(g.plan, tuple, all_valid, never);
      if (part_find(g.plan, p, 0, key, 1'b1, absent)) begin
        probe.push_back(absent);
        probe_valid.push_back(all_valid);
      end
    end

    // Rows of the normal partitions. A never-match row is placed by the hash of
    // its value bytes too, so that it keeps its share of the rows even when
    // few partitions take rows.
    foreach (role[p]) begin
      any_build |= part_builds(role[p]);
      any_probe |= part_probes(role[p]);
    end
    placed = 0;
    for (int attempt = 0; any_build && placed < g.build_rows && attempt < 100 * g.build_rows + 1000;
         attempt++) begin
      tuple_t tuple;
      bit     valid[4];
      key_t   key;
      bit     never;
      int     pick;
      pick = matchable.size() != 0 ? $urandom_range(matchable.size() - 1) : 0;
      if (matchable.size() != 0 && roll(g.dup_pct)) tuple = matchable[pick];
      else jobs.random_tuple(g.plan, g.special_pct, tuple);
      jobs.vary_tuple(g.plan, tuple);
      part_valid(g.plan, g.null_pct, valid);
      key = part_key(g.plan, tuple, valid, never);
      if (!part_builds(role[partition_of(key, fanout)])) continue;
      build.push_back(tuple);
      build_valid.push_back(valid);
      if (!never && role[partition_of(key, fanout)] == PART_NORMAL) matchable.push_back(tuple);
      placed++;
    end
    placed = 0;
    for (int attempt = 0; any_probe && placed < g.probe_rows && attempt < 100 * g.probe_rows + 1000;
         attempt++) begin
      tuple_t tuple;
      bit     valid[4];
      key_t   key;
      bit     never;
      int     pick;
      pick = matchable.size() != 0 ? $urandom_range(matchable.size() - 1) : 0;
      if (matchable.size() != 0 && roll(g.match_pct)) tuple = matchable[pick];
      else jobs.random_tuple(g.plan, g.special_pct, tuple);
      jobs.vary_tuple(g.plan, tuple);
      part_valid(g.plan, g.null_pct, valid);
      key = part_key(g.plan, tuple, valid, never);
      if (!part_probes(role[partition_of(key, fanout)])) continue;
      probe.push_back(tuple);
      probe_valid.push_back(valid);
      placed++;
    end

    // heavy rows spread through the build side
    foreach (build[r]) perm.push_back(r);
    perm.shuffle();
    foreach (perm[i]) begin
      shuffled.push_back(build[perm[i]]);
      shuffled_valid.push_back(build_valid[perm[i]]);
    end
    perm.delete();
    foreach (probe[r]) perm.push_back(r);
    perm.shuffle();
    build = shuffled;
    build_valid = shuffled_valid;
    shuffled.delete();
    shuffled_valid.delete();
    foreach (perm[i]) begin
      shuffled.push_back(probe[perm[i]]);
      shuffled_valid.push_back(probe_valid[perm[i]]);
    end

    st = part_count(g.plan, build, build_valid, shuffled, shuffled_valid, role);
    return part_lay(c, g.plan, build, build_valid, shuffled, shuffled_valid, g.unaligned);
  endfunction

  // Lays out and submits one job; the model must accept it
  task automatic part_job(int c, part_gen_t g, output job_expect e);
    /* verilator no_inline_task */
    desc_t       desc;
    part_stats_t st;
    desc = part_make(c, g, st);
    part_note(st);
    chain_submit(c, desc, e);
    $display("[%0d] %s: ctx %0d %s join, fan-out %0d, %0d/%0d rows: %0d empty, %0d build only, %0d probe only, %0d single, %0d heavy, largest %0d, never-match %0d/%0d, %0d pairs",
             cycle, test_name, c, part_type_name(g.plan.join_type), g.plan.fanout,
             desc.build_rows, desc.probe_rows, st.empty, st.build_only, st.probe_only,
             st.single, st.heavy, st.largest, st.never_build, st.never_probe,
             e.result.pairs.size());
    if (e.result.status != ST_OK)
      $fatal(1, "%s: model gives %s for the partitioned join", test_name,
             status_name(e.result.status));
  endtask

  function automatic string part_type_name(bit [7:0] join_type);
    case (join_type)
      JT_INNER: return "inner";
      JT_LEFT:  return "left outer";
      JT_RIGHT: return "right outer";
      JT_FULL:  return "full outer";
      JT_SEMI:  return "semi";
      default:  return "anti";
    endcase
  endfunction

  // Every shape named by a test was built at least once
  task automatic part_shapes_check(bit want_one_sided);
    /* verilator no_inline_task */
    $display("%s: %0d jobs: %0d empty, %0d build only, %0d probe only, %0d single-row and %0d heavy partitions, largest %0d build rows",
             test_name, part_total.jobs, part_total.empty, part_total.build_only,
             part_total.probe_only, part_total.single, part_total.heavy, part_total.largest);
    if (part_total.empty == 0 || part_total.single == 0 || part_total.heavy == 0 ||
        (want_one_sided && (part_total.build_only == 0 || part_total.probe_only == 0)))
      $fatal(1, "%s: partition shapes not set up as intended", test_name);
  endtask

  // Idle engine: pool and every context's PAGES as given
  task automatic part_pages_expect(int c, bit [31:0] pool, bit [31:0] pages, string when);
    /* verilator no_inline_task */
    bit [31:0] data;
    reg_read(REG_POOL_FREE, data);
    if (data[14:0] != pool[14:0])
      $fatal(1, "%s: %s: POOL_FREE %0d, expected %0d", test_name, when, data[14:0], pool[14:0]);
    reg_read(creg(c, CTX_PAGES), data);
    if (data != pages)
      $fatal(1, "%s: %s: ctx %0d PAGES %08h, expected %08h", test_name, when, c, data, pages);
  endtask

  // ===========================================================================
  // Tests: join types and partition shapes
  // ===========================================================================

  task automatic test_part_types(int fanout, int per_type, int max_rows);
    /* verilator no_inline_task */
    int n = 0;
    int ctxs;
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    ctxs = CTXS < 6 ? CTXS : 6;
    for (int c = 0; c < ctxs; c++) chain_open(c);
    for (int k = 0; k < per_type; k++) begin
      for (int jt = 0; jt <= 5; jt++) begin
        part_gen_t g;
        job_expect e;
        int        rows_b;
        int        rows_p;
        rows_b = roll(8) ? 0 : $urandom_range(max_rows);
        rows_p = roll(8) ? 0 : $urandom_range(max_rows);
        g = part_gen_default(8'(jt), fanout, rows_b, rows_p, jt + 3 * k);
        part_job(n % ctxs, g, e);
        n++;
      end
    end
    wait_all_done();
    part_shapes_check(1'b1);
    chain_pool_check("after the partitioned joins");
    finish_test();
  endtask

  // DR-4: chains in several partitions, scanned over pages with old bytes
  task automatic test_part_outer_dr4();
    /* verilator no_inline_task */
    localparam int PAGES = 320;
    job_expect e;
    part_setup();
    for (u64_t line = 0; line < PAGES * CHAIN_PAGE_BYTES / 64; line++) begin
      bit [511:0] data;
      if (line % 3 == 0) data = '1;
      else for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
      image.put_line((CHAIN_SCRATCH_BASE >> 6) + line, data, '1);
    end
    chain_scratch(PAGES);
    chain_open(0);
    chain_open(1);

    // full outer, chained partitions with and without probes of their key
    for (int k = 0; k < 2; k++) begin
      part_gen_t g;
      g = part_gen_default(JT_FULL, k == 0 ? 16 : 2, 1500, 1200, 0);
      g.heavy = k == 0 ? 5 : 2;
      g.singles = 0;
      g.heavy_rows = $urandom_range(300, 120);
      g.heavy_probes = 2;
      g.dup_pct = 30;
      part_job(k, g, e);
    end

    // right outer with never-match build rows and chained partitions
    for (int k = 0; k < 2; k++) begin
      part_gen_t g;
      g = part_gen_default(JT_RIGHT, k == 0 ? 4 : 16, 800, 600, 0);
      g.heavy = 3;
      g.singles = 0;
      g.empty = 0;
      g.heavy_rows = $urandom_range(200, 60);
      g.null_pct = 25;
      part_job(k, g, e);
    end

    // the same shapes again over the pages the jobs above left behind
    begin
      part_gen_t g;
      g = part_gen_default(JT_FULL, 4, 300, 300, 0);
      g.heavy = 4;
      g.singles = 0;
      g.empty = 0;
      g.heavy_rows = 40;
      g.null_pct = 15;
      part_job(0, g, e);
    end
    wait_all_done();
    if (part_total.heavy < 10 || part_total.never_build == 0)
      $fatal(1, "%s: chained partitions or never-match rows not set up as intended", test_name);
    chain_pool_check("after the outer scans");
    finish_test();
  endtask

  // R3-4: a chained partition with no probe rows, memory answering its log
  // burst last; the next partition's log starts where it started
  task automatic test_part_r34();
    /* verilator no_inline_task */
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    u_mem.set_latency_rw(20, 60, 20, 60);
    u_mem.set_first_write_delay(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1500);
    for (int k = 0; k < 4; k++) begin
      plan_t     plan;
      tuple_t    build[$];
      tuple_t    probe[$];
      bit        build_valid[$][4];
      bit        probe_valid[$][4];
      bit        all_valid[4];
      tuple_t    keys[2];
      tuple_t    found;
      int        quiet;
      int        role[];
      part_stats_t st;
      job_expect e;
      desc_t     desc;
      all_valid = '{1'b1, 1'b1, 1'b1, 1'b1};
      plan = join_plan(k < 2 ? JT_INNER : JT_FULL, CT_UNSIGNED, 8, 1'b0);
      plan.fanout = 2;
      quiet = k % 2;
      role = new[2];
      for (int p = 0; p < 2; p++) begin
        role[p] = PART_HEAVY;
        if (!part_find(plan, p, 0, '0, 1'b0, found))
          $fatal(1, "%s: no key found for partition %0d", test_name, p);
        keys[p] = found;
        for (int r = 0; r < 24 + 12 * p; r++) begin
          build.push_back(keys[p]);
          build_valid.push_back(all_valid);
        end
      end
      for (int r = 0; r < 6; r++) begin
        tuple_t absent;
        key_t   key;
        bit     never;
        probe.push_back(keys[1-quiet]);
        probe_valid.push_back(all_valid);
        key = part_key(plan, keys[1-quiet], all_valid, never);
        if (part_find(plan, 1 - quiet, 0, key, 1'b1, absent)) begin
          probe.push_back(absent);
          probe_valid.push_back(all_valid);
        end
      end
      st = part_count(plan, build, build_valid, probe, probe_valid, role);
      part_note(st);
      desc = part_lay(0, plan, build, build_valid, probe, probe_valid, 1'b0);
      chain_submit(0, desc, e);
      $display("[%0d] %s: %s join, partition %0d chained without probes, partition %0d chained and probed, %0d pairs",
               cycle, test_name, part_type_name(plan.join_type), quiet, 1 - quiet,
               e.result.pairs.size());
      if (e.result.status != ST_OK) $fatal(1, "%s: model rejects job %0d", test_name, k);
      wait_all_done();
    end
    u_mem.set_first_write_delay(0, 0, 0);
    chain_pool_check("after the restarted logs");
    finish_test();
  endtask

  // ===========================================================================
  // Tests: errors and abort during spill
  // ===========================================================================

  // Abort with spill writes outstanding, then SLVERR on one of them
  task automatic test_part_abort_spill();
    /* verilator no_inline_task */
    localparam int HOLD = 4000;
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    chain_open(1);
    for (int round = 0; round < 2; round++) begin
      part_gen_t   g;
      job_expect   e;
      desc_t       desc;
      bit [31:0]   pool_before;
      bit [31:0]   pages_before;
      int          scratch_watch;
      int          probe_watch;
      int          cpl_watch;
      u64_t        cpl_addr;
      u64_t        column;
      longint      errors;
      longint      abort_at;
      longint      free_at;
      longint      last_resp;
      int          written;
      int          seen;
      int          quiet;
      int          reserved;
      int          drawn;
      longint      bfm_offset;
      part_stats_t st;
      bfm_offset = cycle - u_mem.cycle;
      reg_read(REG_POOL_FREE, pool_before);
      reg_read(creg(0, CTX_PAGES), pages_before);
      scratch_watch = u_mem.add_watch(CHAIN_SCRATCH_BASE, chain_scratch_end());
      cpl_addr = cq_base[0] + u64_t'(CPL_BYTES) * u64_t'(sw_tail[0] & 16'(ring_size(0) - 1));
      cpl_watch = u_mem.add_watch(cpl_addr, cpl_addr + CPL_BYTES - 1);
      errors = u_mem.err_count;

      // round 0 stops the build side's spill, round 1 the probe side's
      g = part_gen_default(JT_INNER, 16, round == 0 ? 6000 : 400, round == 0 ? 2000 : 8000, 0);
      g.heavy = 0;
      g.null_pct = 0;
      desc = part_make(0, g, st);
      column = image.read_column_ref(desc.probe_table, 0).data;
      probe_watch = u_mem.add_watch(column, column + 8 * u64_t'(desc.probe_rows) - 1);
      if (round == 0) begin
        u_mem.add_wr_delay(CHAIN_SCRATCH_BASE, chain_scratch_end(), HOLD, -1);
        u_mem.add_error(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1'b0, 1'b1, 4, 1);
      end
      chain_submit(0, desc, e);
      if (round == 1) begin
        while (u_mem.watch_reads(probe_watch) == 0) wait_cycles(5);
        u_mem.add_wr_delay(CHAIN_SCRATCH_BASE, chain_scratch_end(), HOLD, -1);
        u_mem.add_error(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1'b0, 1'b1, 2, 1);
      end
      // The abort follows ten more spill writes, or the partitioner's last
      // write before its held responses stop it, so that it meets writes
      // outstanding on every build and write table.
      written = u_mem.watch_writes(scratch_watch);
      quiet   = 0;
      while (u_mem.watch_writes(scratch_watch) < written + 10 && quiet < 500) begin
        seen = u_mem.watch_writes(scratch_watch);
        @(posedge clk);
        quiet = (u_mem.watch_writes(scratch_watch) == seen && seen > written) ? quiet + 1 : 0;
      end
      if (exp_q[0].size() == 0) $fatal(1, "%s: round %0d: the job ended before the abort", test_name, round);
      if (u_mem.err_count != errors)
        $fatal(1, "%s: round %0d: the error response came before the abort", test_name, round);
      if (u_mem.watch_reads(scratch_watch) != 0)
        $fatal(1, "%s: round %0d: partitions read back before the abort", test_name, round);
      if (u_mem.wr_outstanding == 0)
        $fatal(1, "%s: round %0d: no write outstanding at the abort", test_name, round);
      $display("[%0d] %s: round %0d: abort with %0d spill writes issued, %0d writes outstanding",
               cycle, test_name, round, u_mem.watch_writes(scratch_watch), u_mem.wr_outstanding);

      // no pair can exist before the first partition is read back
      exp_q[0][0].result.status = ST_ABORTED;
      exp_q[0][0].result.rows = 0;
      exp_q[0][0].result.rows_exact = 1'b1;
      exp_q[0][0].result.pairs_exact = 1'b0;
      abort_at = cycle;
      reg_write(creg(0, CTX_CTRL), CTRL_ABORT);
      do chain_pages_of(0, reserved, drawn); while (reserved != 0 || drawn != 0);
      free_at = cycle;
      while (exp_q[0].size() != 0) wait_cycles(10);
      if (u_mem.err_count == errors)
        $fatal(1, "%s: round %0d: no error response after the abort", test_name, round);

      // completion behind every write response, pages back as before
      last_resp = u_mem.watch_resp_last(scratch_watch);
      $display("[%0d] %s: round %0d: last spill response at %0d, completion written at %0d, pages free %0d cycles after the abort and %0d after the last response",
               cycle, test_name, round, last_resp + bfm_offset,
               u_mem.watches[cpl_watch].first + bfm_offset, free_at - abort_at,
               free_at - last_resp - bfm_offset);
      if (u_mem.watches[cpl_watch].first <= last_resp)
        $fatal(1, "%s: round %0d: completion written before the last spill write response",
               test_name, round);
      part_pages_expect(0, pool_before, pages_before, "after the aborted job");
      if (free_at - last_resp - bfm_offset > 512 + 32)
        $fatal(1, "%s: round %0d: pages free %0d cycles after the last response, over 512",
               test_name, round, free_at - last_resp - bfm_offset);
      u_mem.clear_wr_delays();
      u_mem.clear_errors();
      reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
    end

    // the context runs a partitioned join again
    begin
      part_gen_t g;
      job_expect e;
      g = part_gen_default(JT_FULL, 16, 1500, 1500, 0);
      part_job(0, g, e);
      wait_all_done();
    end
    chain_pool_check("after the job behind the aborts");
    finish_test();
  endtask

  // SLVERR on a spill write and on a read-back read; scratch registers are
  // written during a spill and must not move
  task automatic test_part_slverr();
    /* verilator no_inline_task */
    bit [31:0] data;
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    for (int k = 0; k < 2; k++) begin
      part_gen_t g;
      job_expect e;
      longint    errors;
      errors = u_mem.err_count;
      g = part_gen_default(k == 0 ? JT_INNER : JT_LEFT, 16, 2500, 2500, 0);
      if (k == 0) u_mem.add_error(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1'b0, 1'b1, 5, 1);
      else u_mem.add_error(CHAIN_SCRATCH_BASE, chain_scratch_end(), 1'b1, 1'b0, 3, 1);
      part_job(0, g, e);
      e.result.status = ST_MEM_ERROR;
      e.result.rows_exact = 1'b0;
      e.result.pairs_exact = 1'b0;
      wait_all_done();
      if (u_mem.err_count == errors) $fatal(1, "%s: case %0d met no error response", test_name, k);
      u_mem.clear_errors();
      chain_pool_check(k == 0 ? "after the spill write error" : "after the read-back error");
      g = part_gen_default(JT_FULL, 16, 800, 800, 0);
      part_job(0, g, e);
      wait_all_done();
      chain_pool_check("after the clean job");
    end

    // The scratch registers ignore writes while a context is enabled, so the
    // host has no way to move the region under a spill.
    begin
      part_gen_t g;
      job_expect e;
      int        scratch_watch;
      scratch_watch = u_mem.add_watch(CHAIN_SCRATCH_BASE, chain_scratch_end());
      g = part_gen_default(JT_RIGHT, 16, 3000, 2000, 0);
      part_job(0, g, e);
      while (u_mem.watch_writes(scratch_watch) < 8) @(posedge clk);
      if (exp_q[0].size() == 0) $fatal(1, "%s: the job ended before the register writes", test_name);
      reg_write(REG_SCRATCH_BASE_LO, 32'h0001_0000);
      reg_write(REG_SCRATCH_PAGES, 1);
      u_host.read_expect(REG_SCRATCH_BASE_LO, CHAIN_SCRATCH_BASE[31:0]);
      u_host.read_expect(REG_SCRATCH_PAGES, 32'(chain_pages), 32'hFFFF);
      wait_all_done();
      reg_read(REG_POOL_FREE, data);
      if (int'(data[14:0]) != chain_pages)
        $fatal(1, "%s: POOL_FREE %0d after ignored scratch writes", test_name, data[14:0]);
    end
    chain_pool_check("after the ignored scratch writes");
    finish_test();
  endtask

  // ===========================================================================
  // Tests: page bounds, neighbours and spill rate
  // ===========================================================================

  // The bound of section 13.2 against QUOTA and SCRATCH_PAGES, one short and exact
  task automatic test_part_quota();
    /* verilator no_inline_task */
    desc_t     desc;
    plan_t     plan;
    part_gen_t g;
    job_expect e;
    int        bound;
    int        watches[$];
    part_stats_t st;
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    g = part_gen_default(JT_INNER, PARTS, 1000, 1500, 0);
    desc = part_make(0, g, st);
    plan = g.plan;
    bound = int'(join_page_bound(desc, plan));
    $display("%s: fan-out %0d, %0d/%0d rows, page bound %0d", test_name, plan.fanout,
             desc.build_rows, desc.probe_rows, bound);

    // one page short of the quota
    chain_set_quota(0, bound - 1);
    watch_columns(desc, watches);
    chain_submit(0, desc, e);
    if (e.result.status != ST_QUOTA) $fatal(1, "%s: model does not end the job at QUOTA", test_name);
    wait_all_done();
    if (watched_hits(watches) != 0) $fatal(1, "%s: a job over its quota read its columns", test_name);
    chain_pool_check("after the quota refusal");

    // quota met exactly, pages sampled while it runs
    chain_set_quota(0, bound);
    chain_submit(0, desc, e);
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
            $fatal(1, "%s: PAGES reserved %0d, expected the bound %0d", test_name, reserved, bound);
          if (drawn > bound) $fatal(1, "%s: %0d pages drawn over a bound of %0d", test_name, drawn, bound);
          if (drawn > drawn_max) drawn_max = drawn;
          reg_read(REG_POOL_FREE, data);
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

    // the scratch region one page short, then exact, at fan-out 16
    chain_set_quota(0, 16'hFFFF);
    g = part_gen_default(JT_FULL, 16, 1200, 900, 0);
    desc = part_make(0, g, st);
    bound = int'(join_page_bound(desc, g.plan));
    chain_scratch(bound - 1);
    watches.delete();
    watch_columns(desc, watches);
    chain_submit(0, desc, e);
    if (e.result.status != ST_SCRATCH_SIZE)
      $fatal(1, "%s: model does not end the job at SCRATCH_SIZE", test_name);
    wait_all_done();
    if (watched_hits(watches) != 0)
      $fatal(1, "%s: a job over the scratch size read its columns", test_name);
    chain_pool_check("after the scratch size refusal");
    chain_scratch(bound);
    chain_submit(0, desc, e);
    if (e.result.status != ST_OK) $fatal(1, "%s: model rejects the job", test_name);
    wait_all_done();
    chain_pool_check("after the exact scratch run");
    finish_test();
  endtask

  // Partitioned joins beside on-chip joins and sorts of other contexts
  task automatic test_part_mixed();
    /* verilator no_inline_task */
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    sort_pages_written = u64_t'(CHAIN_BUILD_PAGES);
    chain_open(0);
    chain_open(1);
    sort_open(2);
    chain_open(3);
    fork
      stream(1, 8);
      begin
        sort_random_job(2, sort_gen_default(random_sort_plan(), 2500));
        sort_random_job(2, sort_gen_default(random_sort_plan(), RUN_RECORDS * SORT_WAYS * 2 + 77));
      end
      begin
        job_expect e;
        part_job(0, part_gen_default(JT_FULL, 16, 2000, 2000, 0), e);
        part_job(0, part_gen_default(JT_INNER, PARTS, 2000, 1500, 0), e);
        part_job(0, part_gen_default(JT_ANTI, 2, 1000, 1000, 2), e);
      end
      begin
        job_expect e;
        wait_cycles(300);
        part_job(3, part_gen_default(JT_LEFT, 16, 1500, 2500, 0), e);
        part_job(3, part_gen_default(JT_RIGHT, 2, 1500, 1000, 5), e);
      end
    join
    sort_finish();
  endtask

  // Spill rate of one large job, printed only
  task automatic test_part_rate();
    /* verilator no_inline_task */
    int          rows = 16384;
    int          fanout = 16;
    part_gen_t   g;
    job_expect   e;
    desc_t       desc;
    int          build_watch;
    u64_t        column;
    longint      spill;
    longint      total;
    longint      bfm_offset;
    part_stats_t st;
    void'($value$plusargs("part_rows=%d", rows));
    void'($value$plusargs("part_fanout=%d", fanout));
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    chain_open(0);
    g = part_gen_default(JT_INNER, fanout, rows, rows, 0);
    g.plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    g.plan.fanout = 16'(fanout);
    g.singles = 0;
    g.heavy = 0;
    g.empty = 0;
    g.build_only = 0;
    g.probe_only = 0;
    g.dup_pct = 0;
    g.match_pct = 25;
    g.null_pct = 0;
    g.special_pct = 0;
    g.unaligned = 1'b0;
    desc = part_make(0, g, st);
    column = image.read_column_ref(desc.build_table, 0).data;
    build_watch = u_mem.add_watch(column, column + 8 * u64_t'(desc.build_rows) - 1);
    part_aw_first = -1;
    part_aw_last = -1;
    part_ar_first = -1;
    part_aw_bytes = 0;
    part_aw_count = 0;
    part_meter_on = 1'b1;
    u_mem.clear_stats();
    chain_submit(0, desc, e);
    if (e.result.status != ST_OK) $fatal(1, "%s: model rejects the job", test_name);
    wait_all_done();
    part_meter_on = 1'b0;
    if (part_aw_first < 0 || part_ar_first < 0)
      $fatal(1, "%s: no spill or no read-back seen", test_name);
    spill = part_aw_last - part_aw_first + 1;
    bfm_offset = cycle - u_mem.cycle;
    total = part_aw_last - (u_mem.watches[build_watch].first + bfm_offset) + 1;
    $display("partition spill: %0d records, %0d writes of %0d bytes in %0d cycles", 2 * rows,
             part_aw_count, part_aw_bytes, spill);
    $display("partition spill rate: %0.2f records/cycle (%0.1f bytes/cycle) over the spill, %0.2f records/cycle from the first column read",
             real'(2 * rows) / real'(spill), real'(part_aw_bytes) / real'(spill),
             real'(2 * rows) / real'(total));
    chain_pool_check("after the rate job");
    finish_test();
  endtask

  // ===========================================================================
  // Test processes
  // ===========================================================================

`define PART_TEST(NAME, CALL) \
  initial begin \
    wait (tests_go); \
    if (test_name == NAME) begin \
      tests_started++; \
      CALL; \
    end \
  end

  `PART_TEST("part_f2", test_part_types(2, 2, 3000))
  `PART_TEST("part_f16", test_part_types(16, 2, 3000))
  `PART_TEST("part_fmax", test_part_types(PARTS, 1, 2500))
  `PART_TEST("part_outer_dr4", test_part_outer_dr4())
  `PART_TEST("part_r34", test_part_r34())
  `PART_TEST("part_abort_spill", test_part_abort_spill())
  `PART_TEST("part_slverr", test_part_slverr())
  `PART_TEST("part_quota", test_part_quota())
  `PART_TEST("part_mixed", test_part_mixed())
  `PART_TEST("part_rate", test_part_rate())

`undef PART_TEST
