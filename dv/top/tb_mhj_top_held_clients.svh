// =============================================================================
// tb_mhj_top_held_clients.svh : held write clients and chain engine shares
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int HCL_OTHER_BUILD = 60;
  localparam int HCL_OTHER_PROBE = 4000;
  localparam int HCL_WALK_ROWS = 1000;
  localparam int HCL_WALK_PROBES = 16;
  localparam int HCL_STREAM_JOBS = 3;
  localparam int HCL_PART_FANOUT = 16;
  localparam int HCL_MATCH_PROBES = 3000;
  localparam int HCL_SETTLE_LIMIT = 200000;
`ifdef MHJ_SMALL
  localparam int HCL_SORT_ROWS = 1024;
  localparam int HCL_PART_BUILD = 2000;
  localparam int HCL_PART_PROBE = 2000;
  localparam int HCL_MATCH_BUILD = 40000;
`else
  localparam int HCL_SORT_ROWS = 4096;
  localparam int HCL_PART_BUILD = 4000;
  localparam int HCL_PART_PROBE = 4000;
  localparam int HCL_MATCH_BUILD = 48000;
`endif

  // The first 8,192 nodes of a slot's chain log keep their match bits on
  // chip. Probes are drawn from nodes past this margin so that a small
  // difference in node order against the model still leaves them off chip.
  localparam int HCL_CHIP_NODES = 8192;
  localparam int HCL_NODE_MARGIN = 256;

  // Key prefixes of the two partitioned joins of held_part_spill
  localparam bit [63:0] HCL_SECOND_MARK = 64'hC0DE_5EED_B600_0000;

  localparam int SLC_JOBS = 4;
  localparam int SLC_CTXS = 2;
  localparam int SLC_FANOUT = 4;
  localparam int SLC_DONE_LIMIT = 2000000;

  // ===========================================================================
  // Scratch pages written while recording is on
  // ===========================================================================

  bit hcl_pages_on = 1'b0;
  bit hcl_pages[u64_t];

  always @(posedge clk) begin
    if (rst_n && hcl_pages_on && axi_awvalid && axi_awready && axi_awaddr >= iso_scratch_lo &&
        axi_awaddr <= iso_scratch_hi)
      hcl_pages[axi_awaddr >> 12] = 1'b1;
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Runs a job of context c alone and gives its time and the bound beside
  // held writes
  task automatic hcl_alone(int c, int kind, desc_t desc, string what, output longint alone,
                           output longint bound);
    /* verilator no_inline_task */
    longint rung;
    rung = cycle;
    mix_submit(c, kind, desc);
    held_wait_ctx(c, rung, HOLD_LIMIT, alone);
    if (alone < 0) $fatal(1, "%s: ctx %0d's %s did not complete alone", test_name, c, what);
    bound = alone + alone * HCQ_MARGIN_PCT / 100 + HOLD_SLACK;
    $display("[%0d] %s: ctx %0d %s alone: %0d cycles, bound beside the held writes %0d", cycle,
             test_name, c, what, alone, bound);
  endtask

  // A partitioned inner join whose keys all carry mark in their upper five
  // bytes, half the probes drawn from the build keys
  function automatic desc_t hcl_marked_part_job(int c, bit [63:0] mark, int build_rows,
                                                int probe_rows, int fanout);
    /* verilator no_inline_task */
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    bit     used [u64_t];
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    plan.fanout = 16'(fanout);
    while (build.size() < build_rows) begin
      u64_t key;
      key = mark | u64_t'($urandom_range(24'hFF_FFFF));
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
        key = mark | u64_t'($urandom_range(24'hFF_FFFF));
        if (!used.exists(key)) probe.push_back('{key, 0, 0, 0});
      end
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // A right outer join of distinct keys whose chain log passes the on-chip
  // match bits. Half its probes draw keys that sit in nodes past them, so
  // their matches are written as match bytes, and the others absent keys.
  function automatic desc_t hcl_match_byte_job(int c, int build_rows, int probe_rows,
                                               output int nodes, output int late_rows);
    /* verilator no_inline_task */
    plan_t  plan;
    tuple_t build [$];
    tuple_t probe [$];
    tuple_t late  [$];
    bit     used  [key_t];
    int     held  [int][$];
    int     node_of[$];
    int     group_log2;
    plan = join_plan(JT_RIGHT, CT_UNSIGNED, 8, 1'b0);
    chain_unique(plan, build_rows, build, used);
    group_log2 = bank_group_log2(u64_t'(build_rows), BANKS);

    // node of each row, in build order
    nodes = 0;
    foreach (build[r]) begin
      int bucket;
      bucket = bucket_of(chain_key(plan, build[r]), group_log2);
      node_of.push_back(-1);
      if (held.exists(bucket) && held[bucket].size() == BUCKET_SLOTS) begin
        foreach (held[bucket][i]) node_of[held[bucket][i]] = nodes;
        held[bucket].delete();
        nodes++;
      end
      held[bucket].push_back(r);
    end
    foreach (build[r]) if (node_of[r] >= HCL_CHIP_NODES + HCL_NODE_MARGIN) late.push_back(build[r]);
    late_rows = late.size();
    if (late_rows == 0)
      $fatal(1, "%s: a build of %0d rows leaves no row past node %0d (%0d nodes)", test_name,
             build_rows, HCL_CHIP_NODES + HCL_NODE_MARGIN, nodes);

    // probes
    while (probe.size() < probe_rows) begin
      tuple_t tuple;
      int     pick;
      pick = $urandom_range(late.size() - 1);
      if (roll(50)) tuple = late[pick];
      else begin
        do chain_random_tuple(plan, tuple); while (used.exists(chain_key(plan, tuple)));
      end
      probe.push_back(tuple);
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // Holds the write responses of every page recorded, adjacent pages as one range
  function automatic int hcl_hold_pages();
    /* verilator no_inline_task */
    u64_t pages[$];
    int   ranges;
    ranges = 0;
    foreach (hcl_pages[p]) pages.push_back(p);
    pages.sort();
    for (int i = 0; i < pages.size(); i++) begin
      int j;
      j = i;
      while (j + 1 < pages.size() && pages[j+1] == pages[j] + 1) j++;
      u_mem.hold_writes(pages[i] << 12, (pages[j] << 12) + 4095, HOLD_FOREVER);
      ranges++;
      i = j;
    end
    return ranges;
  endfunction

  // Job n of a context's three joins in turn: distinct keys, a right outer
  // join of one key (chain log and log scan), and a full outer join
  function automatic desc_t hcl_stream_job(int c, int n);
    /* verilator no_inline_task */
    if (n == 0) return stream_flat_job(c, JT_INNER, HCL_OTHER_BUILD, HCL_OTHER_PROBE / 2, 50, 1'b0);
    if (n == 1) return chain_equal_job(c, JT_RIGHT, 200, SLOTS_WALKS, SLOTS_ABSENT);
    return stream_flat_job(c, JT_FULL, 100, 1000, 50, 1'b0);
  endfunction

  function automatic int hcl_stream_bursts(int watches[$]);
    /* verilator no_inline_task */
    int total;
    total = 0;
    foreach (watches[i]) total += u_mem.watch_writes(watches[i]);
    return total;
  endfunction

  // ===========================================================================
  // Test: a sort's held output writes beside an on-chip join
  // ===========================================================================

  task automatic test_held_sort_out();
    /* verilator no_inline_task */
    localparam int S = 0;
    localparam int J = 1;
    desc_t  sorted;
    desc_t  other;
    longint alone;
    longint bound;
    longint rung;
    longint took;
    int     outstanding;
    int     other_watch;
    string  failures[$];
    iso_scratch();
    mix_open(S);
    mix_open(J);
    other = stream_flat_job(J, JT_INNER, HCL_OTHER_BUILD, HCL_OTHER_PROBE, 50, 1'b0);
    hcl_alone(J, KIND_JOIN, other, "on-chip join", alone, bound);

    // the sort, with every output response held
    sorted = iso_sort_job(S, HCL_SORT_ROWS);
    u_mem.hold_writes(sorted.out_addr, slots_out_hi(sorted), HOLD_FOREVER);
    mix_submit(S, KIND_SORT, sorted);
    slots_settle(sorted.out_addr, slots_out_hi(sorted), -1, outstanding);
    if (outstanding == 0)
      $fatal(1, "%s: ctx %0d's sort wrote no output within %0d cycles", test_name, S, HOLD_LIMIT);
    $display("[%0d] %s: ctx %0d sort of %0d records holds %0d output writes", cycle, test_name,
             S, HCL_SORT_ROWS, outstanding);

    // the join again, while the responses are held
    other = stream_again(other);
    other_watch = u_mem.add_watch(other.out_addr, slots_out_hi(other));
    rung = cycle;
    mix_submit(J, KIND_JOIN, other);
    held_wait_ctx(J, rung, bound, took);
    $display("[%0d] %s: ctx %0d join beside the held sort %s, %0d output bursts written", cycle,
             test_name, J,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed in %0d cycles", took),
             u_mem.watch_writes(other_watch));
    if (took < 0)
      failures.push_back($sformatf(
          "ctx %0d join did not complete within %0d cycles (alone %0d) while ctx %0d's sort held %0d output writes; it wrote %0d output bursts, and a job whose output writes wait stops only its own streams (interface specification, section 19.1)",
          J, bound, alone, S, outstanding, u_mem.watch_writes(other_watch)));
    if (u_mem.outstanding_in(sorted.out_addr, slots_out_hi(sorted), 1'b1) == 0 ||
        sort_q[S].size() == 0)
      failures.push_back($sformatf(
          "ctx %0d's sort completed or lost its held writes before the release", S));

    // release the sort
    u_mem.release_holds();
    slots_wait_all("after the output responses of the sort", failures);
    sort_check_pages("after the release");
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: held partition spill beside an on-chip join and a second spill
  // ===========================================================================

  task automatic test_held_part_spill();
    /* verilator no_inline_task */
    localparam int P = 0;
    localparam int J = 1;
    localparam int Q = 2;
    desc_t     part;
    desc_t     second;
    desc_t     other;
    job_expect e;
    u64_t      scratch_lo;
    u64_t      scratch_hi;
    longint    alone;
    longint    bound;
    longint    rung;
    longint    took;
    int        part_rule;
    int        second_rule;
    int        part_held;
    int        second_held;
    int        other_watch;
    string     failures[$];
    chain_scratch(CHAIN_BUILD_PAGES);
    for (int c = 0; c <= Q; c++) chain_open(c);
    scratch_lo = CHAIN_SCRATCH_BASE;
    scratch_hi = chain_scratch_end();
    other = stream_flat_job(J, JT_INNER, HCL_OTHER_BUILD, HCL_OTHER_PROBE, 50, 1'b0);
    slots_alone(J, other, "on-chip join", alone, bound);

    // the first partitioned join, its partition records held
    part = hcl_marked_part_job(P, PART_MARK, HCL_PART_BUILD, HCL_PART_PROBE, HCL_PART_FANOUT);
    part_rule = u_mem.hold_marked(scratch_lo, scratch_hi, PART_MARK, PART_MARK_MASK, HOLD_FOREVER);
    chain_submit(P, part, e);
    slots_settle(0, 0, part_rule, part_held);
    if (part_held == 0)
      $fatal(1, "%s: ctx %0d wrote no partition records within %0d cycles", test_name, P,
             HOLD_LIMIT);
    $display("[%0d] %s: ctx %0d partitioned join of %0d and %0d rows at fan-out %0d holds %0d partition writes",
             cycle, test_name, P, HCL_PART_BUILD, HCL_PART_PROBE, HCL_PART_FANOUT, part_held);

    // the on-chip join, then a second partitioned join, which must wait for the partitioner
    second = hcl_marked_part_job(Q, HCL_SECOND_MARK, HCL_PART_BUILD, HCL_PART_PROBE,
                                 HCL_PART_FANOUT);
    second_rule = u_mem.hold_marked(scratch_lo, scratch_hi, HCL_SECOND_MARK, PART_MARK_MASK,
                                    HOLD_FOREVER);
    other = stream_again(other);
    other_watch = u_mem.add_watch(other.out_addr, slots_out_hi(other));
    rung = cycle;
    chain_submit(J, other, e);
    wait_cycles(20);
    chain_submit(Q, second, e);
    held_wait_ctx(J, rung, bound, took);
    $display("[%0d] %s: ctx %0d join beside the held spill %s, %0d output bursts written", cycle,
             test_name, J,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed in %0d cycles", took),
             u_mem.watch_writes(other_watch));
    if (took < 0)
      failures.push_back($sformatf(
          "ctx %0d join did not complete within %0d cycles (alone %0d) while ctx %0d held %0d partition writes and ctx %0d's partitioned join waited; it wrote %0d output bursts (interface specification, sections 14.2 and 19.1)",
          J, bound, alone, P, part_held, Q, u_mem.watch_writes(other_watch)));

    // the second join waits to start its partitioning
    wait_cycles(SLOTS_SETTLE);
    second_held = u_mem.held_by(second_rule);
    part_held = u_mem.held_by(part_rule);
    $display("[%0d] %s: ctx %0d holds %0d partition writes, ctx %0d %0d, ctx %0d %s", cycle,
             test_name, P, part_held, Q, second_held, Q,
             held_ctx_done(Q) ? $sformatf("completed") : $sformatf("waiting"));
    if (second_held != 0)
      failures.push_back($sformatf(
          "ctx %0d's partitioned join wrote %0d partition records while ctx %0d's spill writes kept the partitioner; a job of another slot waits to start its partitioning (interface specification, section 14.2)",
          Q, second_held, P));
    if (held_ctx_done(Q))
      failures.push_back($sformatf(
          "ctx %0d's partitioned join completed while ctx %0d kept the partitioner", Q, P));
    if (part_held == 0 || held_ctx_done(P))
      failures.push_back($sformatf(
          "ctx %0d completed or lost its held writes before the release", P));

    // release both
    u_mem.release_holds();
    slots_wait_all("after the partition write responses", failures);
    chain_pool_check("after the release");
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: held match byte writes beside a sort and a join waiting for banks
  // ===========================================================================

  task automatic test_held_match_bytes();
    /* verilator no_inline_task */
    localparam int M = 0;
    localparam int S = 1;
    localparam int J = 2;
    desc_t  matched;
    desc_t  sorted;
    desc_t  waiting;
    longint alone;
    longint bound;
    longint rung;
    longint took;
    longint from;
    int     nodes;
    int     late_rows;
    int     probe_watch;
    int     ranges;
    int     outstanding;
    int     sort_watch;
    string  failures[$];
    iso_scratch();
    mix_open(M);
    mix_open(S);
    mix_open(J);
    sorted = iso_sort_job(S, HCL_SORT_ROWS);
    hcl_alone(S, KIND_SORT, sorted, "sort", alone, bound);

    // the right outer join alone in the engine, its log pages recorded
    matched = hcl_match_byte_job(M, HCL_MATCH_BUILD, HCL_MATCH_PROBES, nodes, late_rows);
    $display("[%0d] %s: ctx %0d right outer join of %0d rows, %0d chain nodes in the model, %0d rows past node %0d",
             cycle, test_name, M, HCL_MATCH_BUILD, nodes, late_rows,
             HCL_CHIP_NODES + HCL_NODE_MARGIN);
    probe_watch = column_watch(matched, 1'b1);
    hcl_pages.delete();
    hcl_pages_on = 1'b1;
    mix_submit(M, KIND_JOIN, matched);

    // Its walks read the log only once the log writes are answered, so the
    // hold starts then, and every later scratch write of the job is a match
    // byte write into the log's pages.
    from = cycle;
    while ((u_mem.watch_reads(probe_watch) == 0 ||
            u_mem.outstanding_in(iso_scratch_lo, iso_scratch_hi, 1'b1) != 0) &&
           cycle < from + HCL_SETTLE_LIMIT)
      @(posedge clk);
    hcl_pages_on = 1'b0;
    if (u_mem.watch_reads(probe_watch) == 0)
      $fatal(1, "%s: ctx %0d read no probe column within %0d cycles", test_name, M,
             HCL_SETTLE_LIMIT);
    ranges = hcl_hold_pages();
    $display("[%0d] %s: ctx %0d wrote %0d log pages, held as %0d ranges from its probe reads on",
             cycle, test_name, M, hcl_pages.size(), ranges);
    slots_settle(iso_scratch_lo, iso_scratch_hi, -1, outstanding);
    if (outstanding == 0)
      $fatal(1, "%s: ctx %0d wrote no match byte within %0d cycles", test_name, M, HOLD_LIMIT);
    $display("[%0d] %s: ctx %0d holds %0d match byte writes", cycle, test_name, M, outstanding);

    // the sort again, and a join that must wait for the banks
    sorted = stream_again(sorted);
    sort_watch = u_mem.add_watch(sorted.out_addr, slots_out_hi(sorted));
    waiting = stream_flat_job(J, JT_INNER, HCL_OTHER_BUILD, HCL_OTHER_PROBE / 4, 50, 1'b0);
    rung = cycle;
    mix_submit(S, KIND_SORT, sorted);
    mix_submit(J, KIND_JOIN, waiting);
    held_wait_ctx(S, rung, bound, took);
    $display("[%0d] %s: ctx %0d sort beside the held match bytes %s, %0d output bursts written",
             cycle, test_name, S,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed in %0d cycles", took),
             u_mem.watch_writes(sort_watch));
    if (took < 0)
      failures.push_back($sformatf(
          "ctx %0d sort did not complete within %0d cycles (alone %0d) while ctx %0d held %0d match byte writes; it wrote %0d output bursts (interface specification, sections 14.2 and 19.1)",
          S, bound, alone, M, outstanding, u_mem.watch_writes(sort_watch)));
    if (held_ctx_done(J))
      failures.push_back($sformatf(
          "ctx %0d's on-chip join completed while ctx %0d held every bank; a bank group is taken only from free banks (interface specification, section 13.3)",
          J, M));
    if (u_mem.outstanding_in(iso_scratch_lo, iso_scratch_hi, 1'b1) == 0 || held_ctx_done(M))
      failures.push_back($sformatf(
          "ctx %0d completed or lost its held match byte writes before the release", M));

    // release the match bytes
    u_mem.release_holds();
    slots_wait_all("after the match byte responses", failures);
    sort_check_pages("after the release");
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: held output of half the slots beside streams on the others
  // ===========================================================================

  // The held jobs are a sort and, on the large build, a join whose chain
  // walks emit the pairs. Each other context runs three joins in turn, so
  // they commit and end while the writes are held.
  task automatic test_held_half_slots();
    /* verilator no_inline_task */
    localparam int HELD = SLOTS / 2;
    localparam int OTHER = SLOTS / 2;
    desc_t  held       [HELD];
    desc_t  streams    [OTHER][$];
    int     watches    [OTHER][$];
    int     outstanding[HELD];
    longint alone      [OTHER];
    longint took       [OTHER];
    longint rung;
    longint longest;
    longint bound;
    int     total;
    string  failures[$];
    iso_scratch();
    for (int c = 0; c < HELD + OTHER; c++) mix_open(c);
    for (int k = 0; k < OTHER; k++)
      for (int n = 0; n < HCL_STREAM_JOBS; n++) streams[k].push_back(hcl_stream_job(HELD + k, n));

    // the streams alone, together
    rung = cycle;
    for (int k = 0; k < OTHER; k++)
      foreach (streams[k][n]) mix_submit(HELD + k, KIND_JOIN, streams[k][n]);
    longest = 0;
    for (int k = 0; k < OTHER; k++) begin
      held_wait_ctx(HELD + k, rung, HOLD_LIMIT, alone[k]);
      if (alone[k] < 0)
        $fatal(1, "%s: ctx %0d's stream did not complete alone", test_name, HELD + k);
      if (alone[k] > longest) longest = alone[k];
    end
    bound = longest + longest * HCQ_MARGIN_PCT / 100 + HOLD_SLACK;
    $display("[%0d] %s: streams of %0d joins on %0d contexts alone: longest %0d cycles, bound beside the held writes %0d",
             cycle, test_name, HCL_STREAM_JOBS, OTHER, longest, bound);

    // the held jobs in turn, every output response held
    total = 0;
    for (int k = 0; k < HELD; k++) begin
      held[k] = k == 0 ? iso_sort_job(k, HCL_SORT_ROWS) :
          chain_equal_job(k, JT_INNER, HCL_WALK_ROWS, HCL_WALK_PROBES, 0);
      u_mem.hold_writes(held[k].out_addr, slots_out_hi(held[k]), HOLD_FOREVER);
      mix_submit(k, k == 0 ? KIND_SORT : KIND_JOIN, held[k]);
      slots_settle(held[k].out_addr, slots_out_hi(held[k]), -1, outstanding[k]);
      if (outstanding[k] == 0)
        $fatal(1, "%s: ctx %0d wrote no output within %0d cycles", test_name, k, HOLD_LIMIT);
      total += outstanding[k];
      $display("[%0d] %s: ctx %0d %s holds %0d output writes", cycle, test_name, k,
               k == 0 ? $sformatf("sort of %0d records", HCL_SORT_ROWS) :
                        $sformatf("join of %0d walks down %0d equal keys", HCL_WALK_PROBES,
                                  HCL_WALK_ROWS), outstanding[k]);
    end

    // the streams again, while the responses are held
    rung = cycle;
    for (int k = 0; k < OTHER; k++) begin
      foreach (streams[k][n]) begin
        streams[k][n] = stream_again(streams[k][n]);
        watches[k].push_back(u_mem.add_watch(streams[k][n].out_addr, slots_out_hi(streams[k][n])));
      end
    end
    for (int k = 0; k < OTHER; k++)
      foreach (streams[k][n]) mix_submit(HELD + k, KIND_JOIN, streams[k][n]);
    for (int k = 0; k < OTHER; k++) held_wait_ctx(HELD + k, rung, bound, took[k]);
    for (int k = 0; k < OTHER; k++) begin
      $display("[%0d] %s: ctx %0d stream beside the held writes %s, %0d output bursts written",
               cycle, test_name, HELD + k,
               took[k] < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                             $sformatf("completed in %0d cycles", took[k]),
               hcl_stream_bursts(watches[k]));
      if (took[k] < 0)
        failures.push_back($sformatf(
            "ctx %0d stream of %0d joins did not complete within %0d cycles (alone %0d) while %0d contexts held %0d output writes; it wrote %0d output bursts, and while several jobs are held every other job still moves (interface specification, section 19.1)",
            HELD + k, HCL_STREAM_JOBS, bound, alone[k], HELD, total,
            hcl_stream_bursts(watches[k])));
    end
    for (int k = 0; k < HELD; k++) begin
      if (u_mem.outstanding_in(held[k].out_addr, slots_out_hi(held[k]), 1'b1) == 0 ||
          held_ctx_done(k))
        failures.push_back($sformatf(
            "ctx %0d completed or lost its held writes before the release", k));
    end

    // release the held contexts
    u_mem.release_holds();
    slots_wait_all("after the held output responses", failures);
    sort_check_pages("after the release");
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: long chains of two contexts under slow writes
  // ===========================================================================

  // Build rows of one or two 8-byte keys, probes of which 70% match, a
  // random join type; the last job of a round is partitioned
  function automatic desc_t slc_job(int c, bit partitioned);
    /* verilator no_inline_task */
    bit [7:0] types[6];
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    u64_t   keys [$];
    int     build_rows;
    int     probe_rows;
    types = '{JT_INNER, JT_LEFT, JT_RIGHT, JT_FULL, JT_SEMI, JT_ANTI};
    plan = join_plan(types[$urandom_range(5)], CT_UNSIGNED, 8, 1'b0);
    if (partitioned) plan.fanout = 16'(SLC_FANOUT);
    build_rows = $urandom_range(700, 100);
    probe_rows = $urandom_range(40, 4);
    keys.push_back(rand64());
    if (roll(50)) begin
      u64_t second;
      do second = rand64(); while (second == keys[0]);
      keys.push_back(second);
    end
    for (int r = 0; r < build_rows; r++)
      build.push_back('{keys[$urandom_range(keys.size() - 1)], 0, 0, 0});
    for (int r = 0; r < probe_rows; r++) begin
      u64_t key;
      if (roll(70)) key = keys[$urandom_range(keys.size() - 1)];
      else begin
        do key = rand64(); while (key == keys[0] || key == keys[keys.size() - 1]);
      end
      probe.push_back('{key, 0, 0, 0});
    end
    $display("%s: ctx %0d %s join type %0d, %0d build rows of %0d keys, %0d probes", test_name,
             c, partitioned ? $sformatf("partitioned") : $sformatf("on-chip"), plan.join_type, build_rows, keys.size(),
             probe_rows);
    return chain_lay(c, plan, build, probe);
  endfunction

  task automatic test_share_long_chains();
    /* verilator no_inline_task */
    job_expect e;
    longint    from;
    int        rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    chain_scratch(CHAIN_BUILD_PAGES);
    for (int c = 0; c < SLC_CTXS; c++) chain_open(c);
    u_mem.set_latency(50, 400);
    u_mem.set_ready(100);
    u_mem.awready_pct = 50;
    u_mem.wready_pct = 30;
    for (int round = 0; round < rounds; round++) begin
      for (int n = 0; n < SLC_JOBS; n++)
        for (int c = 0; c < SLC_CTXS; c++) chain_submit(c, slc_job(c, n == SLC_JOBS - 1), e);
      from = cycle;
      while (!held_all_done() && cycle < from + SLC_DONE_LIMIT) wait_cycles(50);
      if (!held_all_done()) begin
        for (int c = 0; c < SLC_CTXS; c++)
          $display("%s: ctx %0d still has %0d jobs without a completion", test_name, c,
                   exp_q[c].size());
        $fatal(1, "%s: round %0d: not every job completed within %0d cycles", test_name, round,
               SLC_DONE_LIMIT);
      end
      $display("[%0d] %s: round %0d: %0d joins of %0d contexts completed in %0d cycles", cycle,
               test_name, round, SLC_JOBS * SLC_CTXS, SLC_CTXS, cycle - from);
      chain_pool_check($sformatf("after round %0d", round));
    end
    finish_test();
  endtask
