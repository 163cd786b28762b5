// =============================================================================
// tb_mhj_top_stream.svh : other contexts' streams beside a held job
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int HELD_BUILD = 300;
  localparam int HELD_PROBE = 3000;
  localparam int HELD_OTHER_BUILD = 60;
  localparam int HELD_OTHER_PROBE = 4000;
  localparam int HELD_MARGIN_PCT = 100;
  localparam int HELD_FIRST_LIMIT = 200000;
  localparam int HELD_FOREVER = 100_000_000;
  localparam int BEAT_DELAY = 2000;
  localparam int BEAT_WALK_PROBES = 100;
  localparam int BEAT_JOIN_BUILD = 1000;
  localparam int BEAT_JOIN_PROBE = 3000;
  localparam int BEAT_MATCH_PCT = 25;
  localparam int BEAT_RATE_TOLERANCE_PCT = 10;
  localparam int BEAT_TIME_MARGIN_PCT = 25;
`ifdef MHJ_SMALL
  localparam int BEAT_WALK_ROWS = 1024;
`else
  localparam int BEAT_WALK_ROWS = 1500;
`endif

  // ===========================================================================
  // Job meter
  // ===========================================================================

  // Fetch and completion of one context's job at the memory port, its probe
  // column beats, and its beats into the hash table and those refused there
  bit     job_meter_on = 1'b0;
  int     job_meter_ctx = -1;
  u64_t   job_meter_col_lo = 0;
  u64_t   job_meter_col_hi = 0;
  longint job_meter_fetch = -1;
  longint job_meter_done = -1;
  longint job_meter_column[$];
  longint job_meter_table[$];
  longint job_meter_refused = 0;
  u64_t   job_meter_ar_addr[64];
  int     job_meter_ar_beat[64];

  always @(posedge clk) begin
    if (rst_n) begin
      u64_t sq_lo;
      u64_t cq_lo;
      int   c;
      c = job_meter_ctx < 0 ? 0 : job_meter_ctx;
      sq_lo = sq_base[c];
      cq_lo = cq_base[c];

      // port
      if (axi_rvalid && axi_rready) begin
        u64_t addr;
        addr = job_meter_ar_addr[axi_rid] + u64_t'(job_meter_ar_beat[axi_rid] * (DW / 8));
        if (job_meter_on && addr + u64_t'(DW / 8) > job_meter_col_lo && addr <= job_meter_col_hi)
          job_meter_column.push_back(cycle);
        job_meter_ar_beat[axi_rid]++;
      end
      if (axi_arvalid && axi_arready) begin
        job_meter_ar_addr[axi_arid] = axi_araddr;
        job_meter_ar_beat[axi_arid] = 0;
        if (job_meter_on && job_meter_fetch < 0 && axi_araddr >= sq_lo &&
            axi_araddr < sq_lo + u64_t'(DESC_BYTES << ring_log2[c]))
          job_meter_fetch = cycle;
      end
      if (job_meter_on && axi_awvalid && axi_awready && job_meter_done < 0 &&
          axi_awaddr >= cq_lo && axi_awaddr < cq_lo + u64_t'(CPL_BYTES << ring_log2[c]))
        job_meter_done = cycle;

      // hash table input
      for (int s = 0; s < SLOTS; s++) begin
        if (job_meter_on && u_dut.slot_state[s].active && int'(u_dut.slot_job[s].ctx) == c &&
            u_dut.ht_in_valid && u_dut.ht_in_hdr.tag.slot == s) begin
          if (u_dut.ht_in_ready) job_meter_table.push_back(cycle);
          else job_meter_refused++;
        end
      end
    end
  end

  // ===========================================================================
  // Window trace (+window_trace)
  // ===========================================================================

  // While the meter runs, the dispatch window's entries of each slot, the
  // reasons the metered context's beats are refused, and what blocks the
  // entries held while they are refused for want of room
  localparam int WT_N = mhj_ht_pkg::WINDOW_ENTRIES;
  localparam int WT_REASONS = 4;
  localparam int WT_BLOCKS = 6;

  bit     window_trace = 1'b0;
  longint wt_cycles;
  longint wt_held       [SLOTS];
  longint wt_inserts    [SLOTS];
  longint wt_histogram  [SLOTS][WT_N + 1];
  longint wt_refused    [WT_REASONS];
  longint wt_no_room;
  longint wt_no_room_first;
  longint wt_no_room_last;
  longint wt_room_held  [SLOTS];
  longint wt_room_block [SLOTS][WT_BLOCKS];
  longint wt_taken_other;
  longint wt_refused_other;

  initial window_trace = $test$plusargs("window_trace");

  function automatic void window_trace_clear();
    wt_cycles = 0;
    wt_no_room = 0;
    wt_no_room_first = -1;
    wt_no_room_last = -1;
    wt_taken_other = 0;
    wt_refused_other = 0;
    for (int r = 0; r < WT_REASONS; r++) wt_refused[r] = 0;
    for (int s = 0; s < SLOTS; s++) begin
      wt_held[s] = 0;
      wt_inserts[s] = 0;
      wt_room_held[s] = 0;
      for (int k = 0; k <= WT_N; k++) wt_histogram[s][k] = 0;
      for (int b = 0; b < WT_BLOCKS; b++) wt_room_block[s][b] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (window_trace && job_meter_on && rst_n) begin
      int  held      [SLOTS];
      int  metered;
      bit  mine;
      bit  refused;
      metered = -1;
      for (int s = 0; s < SLOTS; s++) begin
        held[s] = 0;
        if (u_dut.slot_state[s].active && int'(u_dut.slot_job[s].ctx) == job_meter_ctx) metered = s;
      end
      wt_cycles++;
      for (int e = 0; e < WT_N; e++) begin
        if (u_dut.u_hash_table.u_window.valid_r[e]) begin
          int s;
          s = int'(u_dut.u_hash_table.u_window.entry_r[e].tag.slot);
          held[s]++;
          if (u_dut.u_hash_table.u_window.entry_r[e].op == mhj_ht_pkg::OP_INSERT) wt_inserts[s]++;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        wt_held[s] += held[s];
        wt_histogram[s][held[s]]++;
      end

      mine = u_dut.ht_in_valid && metered >= 0 && int'(u_dut.ht_in_hdr.tag.slot) == metered;
      refused = u_dut.ht_in_valid && !u_dut.ht_in_ready;
      if (u_dut.ht_in_valid && !mine) begin
        if (u_dut.ht_in_ready) wt_taken_other++;
        else wt_refused_other++;
      end
      if (mine && refused) begin
        if (!u_dut.u_hash_table.room) wt_refused[0]++;
        else if (u_dut.u_hash_table.scan_claim_r) wt_refused[1]++;
        else if (!u_dut.u_hash_table.beat_places) wt_refused[2]++;
        else wt_refused[3]++;
        if (!u_dut.u_hash_table.room) begin
          wt_no_room++;
          if (wt_no_room_first < 0) wt_no_room_first = cycle;
          wt_no_room_last = cycle;
          for (int e = 0; e < WT_N; e++) begin
            if (u_dut.u_hash_table.u_window.valid_r[e]) begin
              int s;
              int b;
              s = int'(u_dut.u_hash_table.u_window.entry_r[e].tag.slot);
              wt_room_held[s]++;
              if (!u_dut.u_hash_table.u_window.live_r[e]) b = 5;
              else if (!u_dut.u_hash_table.u_window.i_credit_ok) b = 4;
              else if (u_dut.u_hash_table.u_window.dep_r[e] != '0 ||
                       u_dut.u_hash_table.u_window.wait_r[e] != 2'd0) b = 0;
              else if (u_dut.u_hash_table.u_window.entry_r[e].op == mhj_ht_pkg::OP_INSERT &&
                       !u_dut.u_hash_table.u_window.i_spill_ok[s]) b = 1;
              else if (u_dut.u_hash_table.u_window.blocked_r[e]) b = 2;
              else b = 3;
              wt_room_block[s][b]++;
            end
          end
        end
      end
    end
  end

  function automatic void window_trace_report(string phase);
    string line;
    if (!window_trace) return;
    $display("window_trace: %s: %0d cycles, refusals of the metered context: room %0d, scan %0d, walk places %0d, other %0d; beats of other slots taken %0d, refused %0d",
             phase, wt_cycles, wt_refused[0], wt_refused[1], wt_refused[2], wt_refused[3],
             wt_taken_other, wt_refused_other);
    $display("window_trace: %s: refusals for room from cycle %0d to %0d", phase, wt_no_room_first,
             wt_no_room_last);
    for (int s = 0; s < SLOTS; s++) begin
      if (wt_held[s] == 0) continue;
      line = "";
      for (int k = 0; k <= WT_N; k++) line = {line, $sformatf(" %0d", wt_histogram[s][k])};
      $display("window_trace: %s: slot %0d (ctx %0d) holds %0.2f entries on average (%0.2f inserts), cycles by entries held 0..%0d:%s",
               phase, s, int'(u_dut.slot_job[s].ctx), real'(wt_held[s]) / real'(wt_cycles),
               real'(wt_inserts[s]) / real'(wt_cycles), WT_N, line);
      if (wt_room_held[s] != 0)
        $display("window_trace: %s: slot %0d in the %0d cycles without room: %0.2f entries on average, entry-cycles by block: bucket hazard %0d, log room %0d, bank %0d, none %0d, credit %0d, dead %0d",
                 phase, s, wt_no_room, real'(wt_room_held[s]) / real'(wt_no_room),
                 wt_room_block[s][0], wt_room_block[s][1], wt_room_block[s][2],
                 wt_room_block[s][3], wt_room_block[s][4], wt_room_block[s][5]);
    end
  endfunction

  function automatic void job_meter_start(int c, desc_t desc);
    iso_column_range(desc, 1'b1, job_meter_col_lo, job_meter_col_hi);
    job_meter_ctx = c;
    job_meter_fetch = -1;
    job_meter_done = -1;
    job_meter_column.delete();
    job_meter_table.delete();
    job_meter_refused = 0;
    window_trace_clear();
    job_meter_on = 1'b1;
  endfunction

  function automatic real job_meter_table_rate();
    if (job_meter_table.size() < 2) return 0.0;
    return real'(job_meter_table.size()) / real'(job_meter_table[$] - job_meter_table[0] + 1);
  endfunction

  function automatic real job_meter_column_rate(int rows);
    if (job_meter_column.size() < 2) return 0.0;
    return real'(rows) / real'(job_meter_column[$] - job_meter_column[0] + 1);
  endfunction

  // ===========================================================================
  // Jobs and end of test
  // ===========================================================================

  // Distinct build keys of one 8-byte column with at most four a bucket, so
  // the job writes nothing to scratch. Matching probes draw build keys, each
  // once when unique_probe is set, and the others draw absent keys.
  function automatic desc_t stream_flat_job(int c, bit [7:0] join_type, int build_rows,
                                            int probe_rows, int match_pct, bit unique_probe);
    plan_t  plan;
    tuple_t build     [$];
    tuple_t probe     [$];
    tuple_t picks     [$];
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

    // probes
    picks = build;
    picks.shuffle();
    for (int r = 0; r < probe_rows; r++) begin
      tuple_t tuple;
      int     pick;
      pick = unique_probe ? r % picks.size() : $urandom_range(build.size() - 1);
      if (r < probe_rows * match_pct / 100) tuple = unique_probe ? picks[pick] : build[pick];
      else begin
        do tuple = '{rand64(), 0, 0, 0}; while (used.exists(tuple[0]));
        if (unique_probe) used[tuple[0]] = 1'b1;
      end
      probe.push_back(tuple);
    end
    probe.shuffle();
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // The same job again, with its output buffer poisoned and a new cookie
  function automatic desc_t stream_again(desc_t desc);
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
    desc.cookie = $urandom;
    return desc;
  endfunction

  // The end-of-test checks run before the test's own judgments
  task automatic stream_finish(string failures[$]);
    /* verilator no_inline_task */
    end_checks();
    foreach (failures[i]) $display("%s: FAILED: %s", test_name, failures[i]);
    if (failures.size() != 0) $fatal(1, "%s: %s", test_name, failures[0]);
    $display("TEST PASSED");
    $finish;
  endtask

  // ===========================================================================
  // Test: another context's join beside held output writes
  // ===========================================================================

  task automatic test_held_out_writes();
    /* verilator no_inline_task */
    localparam int H = 0;
    localparam int J = 1;
    desc_t  held;
    desc_t  other;
    int     held_watch;
    int     other_watch;
    int     other_beats;
    longint alone;
    longint bound;
    longint rung;
    longint took;
    longint hold_at;
    int     outstanding;
    bit     held_done;
    string  failures[$];
    ctx_open(H);
    ctx_open(J);
    held = stream_flat_job(H, JT_LEFT, HELD_BUILD, HELD_PROBE, 50, 1'b0);
    other = stream_flat_job(J, JT_INNER, HELD_OTHER_BUILD, HELD_OTHER_PROBE, 50, 1'b0);

    // context 1's join alone
    job_meter_start(J, other);
    rung = cycle;
    submit(J, other);
    while (job_meter_done < 0) @(posedge clk);
    alone = job_meter_done - rung;
    wait_all_done();
    job_meter_on = 1'b0;
    bound = alone + alone * HELD_MARGIN_PCT / 100;
    $display("[%0d] %s: ctx %0d join of %0d and %0d rows alone: %0d cycles from doorbell to completion write, bound beside the held writes %0d",
             cycle, test_name, J, HELD_OTHER_BUILD, HELD_OTHER_PROBE, alone, bound);

    // hold context 0's output responses from its first output write on
    held_watch = u_mem.add_watch(held.out_addr, held.out_addr + held.out_size - 1);
    submit(H, held);
    for (int n = 0; n < HELD_FIRST_LIMIT && u_mem.watch_writes(held_watch) == 0; n++)
      @(posedge clk);
    if (u_mem.watch_writes(held_watch) == 0)
      $fatal(1, "%s: ctx %0d wrote no output in %0d cycles", test_name, H, HELD_FIRST_LIMIT);
    u_mem.hold_writes(held.out_addr, held.out_addr + held.out_size - 1, HELD_FOREVER);
    hold_at = cycle;

    // context 1's join again, while the responses are held
    other = stream_again(other);
    other_watch = u_mem.add_watch(other.out_addr, other.out_addr + other.out_size - 1);
    job_meter_start(J, other);
    rung = cycle;
    submit(J, other);
    while (job_meter_done < 0 && cycle < rung + bound) @(posedge clk);
    took = job_meter_done < 0 ? -1 : job_meter_done - rung;
    other_beats = u_mem.watch_writes(other_watch);
    outstanding = u_mem.outstanding_in(held.out_addr, held.out_addr + held.out_size - 1, 1'b1);
    held_done = exp_q[H].size() == 0;
    $display("[%0d] %s: ctx %0d output writes held from cycle %0d, %0d outstanding; ctx %0d join %s, %0d output bursts written",
             cycle, test_name, H, hold_at, outstanding, J,
             took < 0 ? $sformatf("not complete after %0d cycles", cycle - rung) :
                        $sformatf("completed %0d cycles after its doorbell", took), other_beats);
    if (outstanding == 0)
      failures.push_back($sformatf("no output write of ctx %0d was held", H));
    if (held_done)
      failures.push_back($sformatf("ctx %0d completed while its output responses were held", H));
    if (took < 0)
      failures.push_back($sformatf(
          "ctx %0d join did not complete within %0d cycles of its doorbell (alone %0d, margin %0d%%) while ctx %0d held %0d output writes; it wrote %0d output bursts",
          J, bound, alone, HELD_MARGIN_PCT, H, outstanding, other_beats));

    // release context 0
    u_mem.release_holds();
    rung = cycle;
    wait_all_done();
    $display("[%0d] %s: every job completed %0d cycles after the release", cycle, test_name,
             cycle - rung);
    job_meter_on = 1'b0;
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Test: another context's beats into the hash table beside a long walk
  // ===========================================================================

  task automatic test_walk_beat_rate();
    /* verilator no_inline_task */
    localparam int W = 0;
    localparam int J = 1;
    desc_t     walk_desc;
    desc_t     other;
    job_expect e;
    int        walk_watch;
    int        walk_cpl;
    real       rate_alone;
    real       rate_beside;
    real       column_alone;
    real       column_beside;
    longint    time_alone;
    longint    time_beside;
    longint    refused_alone;
    longint    refused_beside;
    longint    walk_end;
    string     failures[$];
    iso_scratch();
    ctx_open(W);
    ctx_open(J);
    other = stream_flat_job(J, JT_INNER, BEAT_JOIN_BUILD, BEAT_JOIN_PROBE, BEAT_MATCH_PCT, 1'b1);

    // context 1's join alone
    job_meter_start(J, other);
    submit(J, other);
    wait_all_done();
    wait_cycles(100);
    job_meter_on = 1'b0;
    time_alone = job_meter_done - job_meter_fetch;
    rate_alone = job_meter_table_rate();
    column_alone = job_meter_column_rate(BEAT_JOIN_PROBE);
    refused_alone = job_meter_refused;
    if (job_meter_fetch < 0 || job_meter_done < 0 || job_meter_table.size() == 0 || job_meter_column.size() == 0)
      $fatal(1, "%s: the meter saw fetch %0d, completion %0d, %0d table beats and %0d column beats",
             test_name, job_meter_fetch, job_meter_done, job_meter_table.size(), job_meter_column.size());
    $display("[%0d] %s: ctx %0d join alone: %0d cycles from fetch to completion, %0d table beats at %0.3f a cycle, %0d refused, probe column %0.3f rows a cycle",
             cycle, test_name, J, time_alone, job_meter_table.size(), rate_alone, refused_alone,
             column_alone);
    window_trace_report("alone");

    // the walk, then the same join 2,000 cycles after its first column read
    walk_desc = chain_equal_job(W, JT_INNER, BEAT_WALK_ROWS, BEAT_WALK_PROBES, 0);
    walk_watch = column_watch(walk_desc, 1'b0);
    walk_cpl = u_mem.add_watch(cq_base[W], cq_base[W] + u64_t'(CPL_BYTES << ring_log2[W]) - 1);
    enqueue(W, walk_desc, 1'b1, 1'b1, e);
    if (e.result.rows != u64_t'(BEAT_WALK_ROWS * BEAT_WALK_PROBES))
      $fatal(1, "%s: the model gives %0d pairs for the walk", test_name, e.result.rows);
    while (u_mem.watch_reads(walk_watch) == 0) @(posedge clk);
    wait_cycles(BEAT_DELAY);
    other = stream_again(other);
    job_meter_start(J, other);
    submit(J, other);
    while (exp_q[J].size() != 0) wait_cycles(20);
    wait_cycles(100);
    job_meter_on = 1'b0;
    time_beside = job_meter_done - job_meter_fetch;
    rate_beside = job_meter_table_rate();
    column_beside = job_meter_column_rate(BEAT_JOIN_PROBE);
    refused_beside = job_meter_refused;
    if (job_meter_fetch < 0 || job_meter_done < 0 || job_meter_table.size() == 0 || job_meter_column.size() == 0)
      $fatal(1, "%s: the meter saw fetch %0d, completion %0d, %0d table beats and %0d column beats",
             test_name, job_meter_fetch, job_meter_done, job_meter_table.size(), job_meter_column.size());
    $display("[%0d] %s: ctx %0d join beside the walk of %0d probes down %0d equal keys: %0d cycles from fetch to completion, %0d table beats at %0.3f a cycle, %0d refused, probe column %0.3f rows a cycle",
             cycle, test_name, J, BEAT_WALK_PROBES, BEAT_WALK_ROWS, time_beside,
             job_meter_table.size(), rate_beside, refused_beside, column_beside);
    window_trace_report("beside the walk");
    if (u_mem.watch_writes(walk_cpl) != 0)
      failures.push_back($sformatf("the walk of ctx %0d ended before the join of ctx %0d", W, J));

    // walk end and checks
    wait_all_done();
    walk_end = cycle;
    $display("[%0d] %s: walk completed", walk_end, test_name);
    sort_check_pages("end of test");
    $display("%s: table beat rate %0.3f against %0.3f alone (%0.1f%%, at least %0d%%), time %0d against %0d alone (%0.1f%%, at most %0d%%)",
             test_name, rate_beside, rate_alone, 100.0 * rate_beside / rate_alone,
             100 - BEAT_RATE_TOLERANCE_PCT, time_beside, time_alone,
             100.0 * real'(time_beside) / real'(time_alone), 100 + BEAT_TIME_MARGIN_PCT);
    if (rate_beside < rate_alone * real'(100 - BEAT_RATE_TOLERANCE_PCT) / 100.0)
      failures.push_back($sformatf(
          "ctx %0d beats entered the hash table at %0.3f a cycle beside the walk, %0.3f alone, under %0d%% of alone",
          J, rate_beside, rate_alone, 100 - BEAT_RATE_TOLERANCE_PCT));
    if (time_beside > time_alone + time_alone * BEAT_TIME_MARGIN_PCT / 100)
      failures.push_back($sformatf(
          "ctx %0d join took %0d cycles from fetch to completion beside the walk, %0d alone, over %0d%% more",
          J, time_beside, time_alone, BEAT_TIME_MARGIN_PCT));
    stream_finish(failures);
  endtask

  // ===========================================================================
  // Differential runs: aborted sorts and commits behind a running join
  // ===========================================================================

  // Context 0 streams an on-chip join and then a partitioned join, and
  // context 1 raises the events. The runs, windows and charges are those of
  // iso_diff.
  localparam int ISOMODE_ABORT = 0;
  localparam int ISOMODE_COMMIT = 1;
  localparam int ISOMODE_STREAM_CTX = 0;
  localparam int ISOMODE_EVENT_CTX = 1;
  localparam int ISOMODE_ABORTS = 6;
  localparam int ISOMODE_COMMITS = 2;
  localparam int ISOMODE_SORT_ROWS = 500;
  localparam int ISOMODE_FANOUT = 8;
  localparam int ISOMODE_EVENT_AT = 3000;
  localparam int ISOMODE_COMMIT_LEAD = 1500;
  localparam int ISOMODE_COMMIT_GAP = 300;
  localparam int ISOMODE_ABORT_LEAD = 100;
`ifdef MHJ_SMALL
  localparam int ISOMODE_SCALE = 1;
  localparam int ISOMODE_SORT_SPACING = 9000;
`else
  localparam int ISOMODE_SCALE = 3;
  localparam int ISOMODE_SORT_SPACING = 10000;
`endif
  localparam int ISOMODE_JOIN_BUILD = 1000 * ISOMODE_SCALE;
  localparam int ISOMODE_JOIN_PROBE = 15000 * ISOMODE_SCALE;
  localparam int ISOMODE_PART_BUILD = 3000 * ISOMODE_SCALE;
  localparam int ISOMODE_PART_PROBE = 9000 * ISOMODE_SCALE;
  localparam int ISOMODE_RUNNING_BUILD = 500 * ISOMODE_SCALE;
  localparam int ISOMODE_RUNNING_PROBE = 8000 * ISOMODE_SCALE;

  desc_t  isomode_join;
  desc_t  isomode_part;
  desc_t  isomode_running;
  desc_t  isomode_event_job[ISODIFF_EVENTS];
  longint isomode_doorbell [ISODIFF_EVENTS];
  longint isomode_after    [ISODIFF_EVENTS];
  bit     isomode_ready    [ISODIFF_EVENTS];

  function automatic int isomode_events(int mode);
    return mode == ISOMODE_ABORT ? ISOMODE_ABORTS : ISOMODE_COMMITS;
  endfunction

  function automatic void isomode_make_jobs(int mode);
    gen_t g;
    isomode_join = iso_join_job(ISOMODE_STREAM_CTX, ISOMODE_JOIN_BUILD, ISOMODE_JOIN_PROBE);
    isomode_part = iso_part_job(ISOMODE_STREAM_CTX, ISOMODE_PART_BUILD, ISOMODE_PART_PROBE,
                                ISOMODE_FANOUT);
    if (mode == ISOMODE_ABORT) begin
      for (int k = 0; k < ISOMODE_ABORTS; k++) begin
        isomode_event_job[k] = iso_sort_job(ISOMODE_EVENT_CTX, ISOMODE_SORT_ROWS);
        isodiff_names[k] = $sformatf("abort of sort %0d near %0d/%0d of its run", k, k + 1,
                                     ISOMODE_ABORTS + 1);
      end
      return;
    end
    isomode_running = iso_join_job(ISOMODE_EVENT_CTX, ISOMODE_RUNNING_BUILD,
                                   ISOMODE_RUNNING_PROBE);
    isomode_event_job[0] = iso_sort_job(ISOMODE_EVENT_CTX, 0);
    g = gen_default(join_plan(JT_FULL, CT_UNSIGNED, 4, 1'b0), 10, 20);
    g.null_pct = 0;
    isomode_event_job[1] = jobs.make_join(ISOMODE_EVENT_CTX, g);
    isodiff_names[0] = "commit of a sort of zero records";
    isodiff_names[1] = "commit of a full outer join of 10 by 20 rows";
    for (int k = 0; k < ISOMODE_COMMITS; k++) begin
      isomode_doorbell[k] = ISOMODE_EVENT_AT + ISOMODE_COMMIT_LEAD + k * ISOMODE_COMMIT_GAP;
      isomode_ready[k] = 1'b1;
    end
  endfunction

  // Column and output streams of one job
  function automatic void isomode_watch(string name, desc_t desc);
    plan_t plan;
    plan = image.read_plan(desc.plan_addr);
    for (int side = 0; side < 2; side++) begin
      column_ref_t entry;
      u64_t        rows;
      entry = image.read_column_ref(side == 0 ? desc.build_table : desc.probe_table, 0);
      rows = u64_t'(side == 0 ? desc.build_rows : desc.probe_rows);
      isodiff_stream(ISOMODE_STREAM_CTX, $sformatf("%s %s column", name,
                                                   side == 0 ? "build" : "probe"),
                     entry.data, entry.data + rows * u64_t'(plan.col_width[0]) - 1, 1'b0);
    end
    isodiff_stream(ISOMODE_STREAM_CTX, {name, " output"}, desc.out_addr,
                   desc.out_addr + desc.out_size - 1, 1'b1);
  endfunction

  // The abort falls ISOMODE_ABORT_LEAD cycles before a beat of context 0
  // inside the sort's span, so that its window holds that beat. The beat is
  // the first at or after (k + 1) / (ISOMODE_ABORTS + 1) of the span, or the
  // last before it where context 0 moves no beat later in the span. The
  // abort never comes before 1 / (2 * (ISOMODE_ABORTS + 1)) of the span, to
  // let the sort start first.
  function automatic longint isomode_abort_point(longint doorbell, longint done, int k);
    longint target;
    longint earliest;
    longint next = -1;
    longint last = -1;
    target = doorbell + (done - doorbell) * (k + 1) / (ISOMODE_ABORTS + 1);
    earliest = doorbell + (done - doorbell) / (2 * (ISOMODE_ABORTS + 1));
    foreach (isodiff_handles[j]) begin
      foreach (iso_beats[isodiff_handles[j]][i]) begin
        longint at;
        at = iso_beats[isodiff_handles[j]][i] - isodiff_start;
        if (at < earliest + ISOMODE_ABORT_LEAD || at >= done) continue;
        if (at >= target + ISOMODE_ABORT_LEAD) begin
          if (next < 0 || at < next) next = at;
        end else if (at > last) begin
          last = at;
        end
      end
    end
    if (next < 0) next = last;
    if (next < 0)
      $fatal(1, "%s: ctx %0d moved no beat while sort %0d ran (cycles %0d to %0d of the run)",
             test_name, ISOMODE_STREAM_CTX, k, earliest, done);
    return next - ISOMODE_ABORT_LEAD - doorbell;
  endfunction

  // Sort k of context 1 and its abort. The run without the abort sets its
  // cycle from the span from the doorbell to the completion write, and the
  // next doorbell ISOMODE_SORT_SPACING cycles
  // after this one, or 500 cycles after that write if later, rounded up to a
  // multiple of 100. It then runs to the end of the window. The spacing
  // spreads the aborts over every phase of context 0's streams.
  task automatic isomode_aborts(int run, int skip, output bit go);
    /* verilator no_inline_task */
    go = 1'b1;
    for (int k = 0; k < ISOMODE_ABORTS; k++) begin
      if (!isomode_ready[k]) $fatal(1, "%s: no doorbell cycle set for sort %0d", test_name, k);
      isodiff_until(isomode_doorbell[k], "sort doorbell", go);
      if (!go) return;
      isodiff_event_job[run][k] = k;
      mix_submit(ISOMODE_EVENT_CTX, KIND_SORT, isomode_event_job[k]);
      if (k == skip) begin
        longint done;
        while (isodiff_cpl_at[run].size() <= k) @(posedge clk);
        done = isodiff_cpl_at[run][k];
        isomode_after[k] = isomode_abort_point(isomode_doorbell[k], done, k);
        if (k + 1 < ISOMODE_ABORTS) begin
          longint next;
          next = done + ISODIFF_ABORT_GAP;
          if (next < isomode_doorbell[k] + ISOMODE_SORT_SPACING)
            next = isomode_doorbell[k] + ISOMODE_SORT_SPACING;
          isomode_doorbell[k+1] = (next + 99) / 100 * 100;
          isomode_ready[k+1] = 1'b1;
        end
        isodiff_stop_cycle = done + ISODIFF_TAIL + ISODIFF_MARGIN;
        return;
      end
      isodiff_until(isomode_doorbell[k] + isomode_after[k], "abort", go);
      if (!go) return;
      if (sort_q[ISOMODE_EVENT_CTX].size() != 1)
        $fatal(1, "%s: %s: %0d sorts queued", test_name, isodiff_event_name(k),
               sort_q[ISOMODE_EVENT_CTX].size());
      sort_q[ISOMODE_EVENT_CTX][0].status = ST_ABORTED;
      sort_q[ISOMODE_EVENT_CTX][0].rows_exact = 1'b0;
      sort_q[ISOMODE_EVENT_CTX][0].allow_ok = 1'b1;
      isodiff_event(k, k);
      reg_write(creg(ISOMODE_EVENT_CTX, CTX_CTRL), CTRL_ABORT);
      while (sort_q[ISOMODE_EVENT_CTX].size() != 0 && !isodiff_stopped()) wait_cycles(10);
      if (isodiff_stopped()) begin
        go = 1'b0;
        return;
      end
      reg_write(creg(ISOMODE_EVENT_CTX, CTX_CTRL), CTRL_ENABLE);
    end
  endtask

  // A running join of context 1, then the commits rung while it runs
  task automatic isomode_commits(int run, int skip, output bit go);
    /* verilator no_inline_task */
    int job = 1;
    isodiff_until(ISOMODE_EVENT_AT, "running join", go);
    if (!go) return;
    mix_submit(ISOMODE_EVENT_CTX, KIND_JOIN, isomode_running);
    for (int k = 0; k < ISOMODE_COMMITS; k++) begin
      isodiff_until(isomode_doorbell[k], "commit", go);
      if (!go) return;
      if (isodiff_cpl_at[run].size() != 0)
        $fatal(1, "%s: the running join of ctx %0d ended before %s", test_name,
               ISOMODE_EVENT_CTX, isodiff_event_name(k));
      if (k == skip) continue;
      isodiff_event(k, job++);
      mix_submit(ISOMODE_EVENT_CTX, k == 0 ? KIND_SORT : KIND_JOIN, isomode_event_job[k]);
    end
  endtask

  task automatic isomode_run(int mode, int run, int skip, longint stop_cycle);
    bit go;
    bit busy;

    // reset, then every register as in the other runs
    isodiff_run_index = -1;
    isodiff_reset();
    isodiff_run_index = run;
    isodiff_start = cycle;
    isodiff_skip = skip;
    isodiff_stop_event = -1;
    isodiff_stop_cycle = stop_cycle;
    isodiff_cpl_count = cpl_writes[ISOMODE_EVENT_CTX];
    isodiff_cpl_at[run].delete();
    isodiff_log[run].delete();
    for (int e = 0; e < ISODIFF_EVENTS; e++) begin
      isodiff_event_at[run][e]  = -1;
      isodiff_event_job[run][e] = -1;
    end
    isodiff_log_until = longint'(1) <<< 62;
    iso_count = 0;
    isodiff_handles.delete();
    isodiff_stream_seen = 0;
    rst_n <= 1'b0;
    wait_cycles(8);
    rst_n <= 1'b1;
    u_mem.set_latency(200, 200);
    u_mem.set_ready(100);
    u_mem.interleave_pct = 0;
    u_mem.in_order = 1'b1;
    isodiff_poison(isomode_join);
    isodiff_poison(isomode_part);
    if (mode == ISOMODE_COMMIT) isodiff_poison(isomode_running);
    for (int k = 0; k < isomode_events(mode); k++) isodiff_poison(isomode_event_job[k]);
    iso_scratch();
    ctx_open(ISOMODE_STREAM_CTX);
    mix_open(ISOMODE_EVENT_CTX);

    // context 0's streams
    isodiff_until(ISODIFF_OPEN_AT, "first doorbell", go);
    isomode_watch("join", isomode_join);
    isomode_watch("partitioned join", isomode_part);
    submit(ISOMODE_STREAM_CTX, isomode_join);
    submit(ISOMODE_STREAM_CTX, isomode_part);

    // events of context 1
    if (mode == ISOMODE_ABORT) isomode_aborts(run, skip, go);
    else isomode_commits(run, skip, go);

    // every job of the run completes and is checked, unless it stops first
    busy = 1'b1;
    while (isodiff_now() < ISODIFF_RUN_LIMIT && !isodiff_stopped()) begin
      busy = 1'b0;
      for (int c = 0; c < CTXS; c++) busy |= sort_q[c].size() != 0 || exp_q[c].size() != 0;
      if (!busy) break;
      wait_cycles(50);
    end
    if (busy && isodiff_stop_cycle < 0)
      $fatal(1, "%s: run %s still busy at cycle %0d", test_name, isodiff_run_name(run),
             isodiff_now());
    isodiff_stop_at[run] = isodiff_now();
    isodiff_full[run] = !busy;
    isodiff_left_busy = busy;
    isodiff_collect(run);
    $display("[%0d] %s: run %s %s at cycle %0d of the run (random fold %08h)", cycle, test_name,
             isodiff_run_name(run), busy ? "stops" : "ends", isodiff_now(), isodiff_rng_fold);
    for (int j = 0; j < isodiff_stream_count; j++)
      $display("%s: run %s: %s: %0d beats, last at %0d", test_name, isodiff_run_name(run),
               isodiff_stream_label[j], isodiff_beats[run][j].size(),
               isodiff_beats[run][j].size() != 0 ? isodiff_beats[run][j][$] : -1);
    if (!busy) isodiff_check_quiet(run);
  endtask

  // The aborts are calibrated in order by the runs without them, then run A
  // applies every one. Run A of the commits comes first and sets the stop of
  // each run without a commit.
  task automatic test_iso_mode(int mode);
    int     count;
    longint stall = 0;
    string  stall_event = "none";
    int     unjudged = 0;
    string  failures[$];
    count = isomode_events(mode);
    void'($value$plusargs("isodiff_trace=%s", isodiff_trace_prefix));
    void'($value$plusargs("isodiff_trace_from=%d", isodiff_trace_from));
    void'($value$plusargs("isodiff_trace_to=%d", isodiff_trace_to));
    isodiff_ev_ctx = ISOMODE_EVENT_CTX;
    isomode_doorbell[0] = ISOMODE_EVENT_AT;
    isomode_ready[0] = 1'b1;
    isomode_make_jobs(mode);
    if (mode == ISOMODE_ABORT) begin
      for (int k = 0; k < count; k++) isomode_run(mode, isodiff_without(k), k, -1);
      isomode_run(mode, ISODIFF_RUN_A, -1, -1);
    end else begin
      isomode_run(mode, ISODIFF_RUN_A, -1, -1);
      for (int k = 0; k < count; k++)
        isomode_run(mode, isodiff_without(k), k, isodiff_end(ISODIFF_RUN_A, k) + ISODIFF_TAIL + 1);
    end
    isodiff_close();

    // charges
    for (int k = 0; k < count; k++) begin
      isodiff_charge_t charge;
      isodiff_check_prefix(ISODIFF_RUN_A, isodiff_without(k), k);
      charge = isodiff_charge(ISODIFF_RUN_A, isodiff_without(k), k);
      isodiff_show(ISODIFF_RUN_A, isodiff_without(k), k, charge);
      if (charge.judged == 0) unjudged++;
      if (charge.charge > stall) begin
        stall = charge.charge;
        stall_event = isodiff_event_name(k);
      end
    end
    $display("isolation diff stall=%0d at %s, events=%0d, limit=%0d", stall, stall_event, count,
             ISO_STALL_LIMIT);
    if (unjudged != 0)
      failures.push_back($sformatf("%0d events met no beat of another context in their windows",
                                   unjudged));
    if (stall > ISO_STALL_LIMIT)
      failures.push_back($sformatf(
          "%s delayed another context's beat by %0d cycles against the run without it, over %0d",
          stall_event, stall, ISO_STALL_LIMIT));

    // end of test
    sort_wait_all();
    wait_cycles(200);
    sort_check_pages("end of test");
    stream_finish(failures);
  endtask

  task automatic test_iso_diff_abort();
    test_iso_mode(ISOMODE_ABORT);
  endtask

  task automatic test_iso_diff_commit();
    test_iso_mode(ISOMODE_COMMIT);
  endtask
