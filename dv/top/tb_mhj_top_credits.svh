// =============================================================================
// tb_mhj_top_credits.svh : held writers, kills and memory ID floors
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int HOLD_CYCLES = 8000;
  localparam int HOLD_GAP_LIMIT = 500;
  localparam int HOLD_STEP_MARGIN = 32;
  localparam real KILL_RATE_TOLERANCE = 0.10;
  localparam int FLOOR_ACCEPT_LIMIT = 8;
  localparam int FLOOR_SORTS = 2;
`ifdef MHJ_SMALL
  localparam int FLOOR_RD_FLOOR[6] = '{1, 1, 3, 2, 1, 1};
  localparam int FLOOR_RD_CAP[6] = '{2, 6, 24, 20, 24, 8};
  localparam int FLOOR_WR_FLOOR[6] = '{1, 2, 2, 2, 1, 1};
  localparam int FLOOR_WR_CAP[6] = '{4, 9, 5, 5, 8, 8};
  localparam int HOLD_JOIN_BUILD = 1000;
  localparam int HOLD_JOIN_PROBE = 6000;
  localparam int HOLD_PART_BUILD = 2000;
  localparam int HOLD_PART_PROBE = 4000;
  localparam int HOLD_SORT_ROWS = 4096;
  localparam int KILL_JOIN_BUILD = 1000;
  localparam int KILL_JOIN_PROBE = 6000;
  localparam int KILL_PART_BUILD = 2000;
  localparam int KILL_PART_PROBE = 4000;
  localparam int KILL_SORT_ROWS = 4096;
  localparam int FLOOR_RD_SHARED = 23;
  localparam int FLOOR_WR_SHARED = 7;
  localparam int FLOOR_WALK_ROWS = 1024;
  localparam int FLOOR_JOIN_BUILD = 1000;
  localparam int FLOOR_JOIN_PROBE = 8000;
  localparam int FLOOR_SORT_ROWS = 8192;
`else
  localparam int FLOOR_RD_FLOOR[6] = '{1, 1, 4, 3, 1, 1};
  localparam int FLOOR_RD_CAP[6] = '{4, 12, 48, 52, 54, 16};
  localparam int FLOOR_WR_FLOOR[6] = '{1, 4, 4, 4, 1, 2};
  localparam int FLOOR_WR_CAP[6] = '{4, 20, 11, 7, 16, 18};
  localparam int HOLD_JOIN_BUILD = 2000;
  localparam int HOLD_JOIN_PROBE = 16000;
  localparam int HOLD_PART_BUILD = 3000;
  localparam int HOLD_PART_PROBE = 8000;
  localparam int HOLD_SORT_ROWS = 16384;
  localparam int KILL_JOIN_BUILD = 2000;
  localparam int KILL_JOIN_PROBE = 24000;
  localparam int KILL_PART_BUILD = 3000;
  localparam int KILL_PART_PROBE = 8000;
  localparam int KILL_SORT_ROWS = 8192;
  localparam int FLOOR_RD_SHARED = 53;
  localparam int FLOOR_WR_SHARED = 16;
  localparam int FLOOR_WALK_ROWS = 2000;
  localparam int FLOOR_JOIN_BUILD = 2000;
  localparam int FLOOR_JOIN_PROBE = 16000;
  localparam int FLOOR_SORT_ROWS = 32768;
`endif
  localparam int KIND_JOIN = 0;
  localparam int KIND_PART = 1;
  localparam int KIND_SORT = 2;
  localparam string KIND_NAME[3] = '{"on-chip join", "partitioned join", "sort"};

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic longint stream_gap(int handles[$], longint from, longint to,
                                        bit to_is_open, output longint at);
    longint times[$];
    longint previous;
    longint longest = 0;
    foreach (handles[h]) begin
      foreach (iso_beats[handles[h]][i]) begin
        if (iso_beats[handles[h]][i] >= from && iso_beats[handles[h]][i] <= to)
          times.push_back(iso_beats[handles[h]][i]);
      end
    end
    times.sort();
    previous = from;
    at = from;
    foreach (times[i]) begin
      if (times[i] - previous > longest) begin
        longest = times[i] - previous;
        at = previous;
      end
      previous = times[i];
    end
    if (to_is_open && to - previous > longest) begin
      longest = to - previous;
      at = previous;
    end
    return longest;
  endfunction

  function automatic longint first_beat(int handles[$]);
    longint first = -1;
    foreach (handles[h])
    if (iso_beats[handles[h]].size() != 0 && (first < 0 || iso_beats[handles[h]][0] < first))
      first = iso_beats[handles[h]][0];
    return first;
  endfunction

  function automatic longint last_beat(int handles[$]);
    longint last = -1;
    foreach (handles[h])
    if (iso_beats[handles[h]].size() != 0 && iso_beats[handles[h]][$] > last)
      last = iso_beats[handles[h]][$];
    return last;
  endfunction

  function automatic int column_watch(desc_t desc, bit probe_side);
    u64_t lo;
    u64_t hi;
    iso_column_range(desc, probe_side, lo, hi);
    return u_mem.add_watch(lo, hi);
  endfunction

  // ===========================================================================
  // Test: a held partitioner or run generator beside an on-chip join
  // ===========================================================================

  typedef struct {
    longint build_first;
    longint build_last;
    longint probe_first;
    longint last;
    longint build_gap;
    longint build_gap_at;
    longint step;
    longint probe_gap;
    longint probe_gap_at;
  } hold_phase_t;

  function automatic longint beat_within(int handle, longint from, longint to, bit want_last);
    longint found = -1;
    foreach (iso_beats[handle][i]) begin
      if (iso_beats[handle][i] >= from && iso_beats[handle][i] <= to) begin
        if (!want_last) return iso_beats[handle][i];
        found = iso_beats[handle][i];
      end
    end
    return found;
  endfunction

  // Phases of one run of the join inside [from, to]: its build reads, the
  // step from the last build read to the first probe read, and its probe
  // reads with its output. A phase still open at cycle to ends there.
  function automatic hold_phase_t hold_phases(int build, int probe, int out, longint from,
                                              longint to);
    hold_phase_t phase;
    int          build_side[$];
    int          probe_side[$];
    build_side = '{build};
    probe_side = '{probe, out};
    phase.build_first = beat_within(build, from, to, 1'b0);
    phase.build_last = beat_within(build, from, to, 1'b1);
    if (phase.build_first < 0)
      $fatal(1, "%s: no build read of the join from cycle %0d", test_name, from);
    phase.probe_first = beat_within(probe, from, to, 1'b0);
    if (phase.probe_first < 0) phase.probe_first = to;
    phase.last = beat_within(probe, from, to, 1'b1);
    if (beat_within(out, from, to, 1'b1) > phase.last) phase.last = beat_within(out, from, to, 1'b1);
    if (phase.probe_first < phase.build_last)
      $fatal(1, "%s: probe reads of the join before its last build read", test_name);
    phase.build_gap = stream_gap(build_side, phase.build_first, phase.build_last, 1'b0,
                                 phase.build_gap_at);
    phase.step = phase.probe_first - phase.build_last;
    phase.probe_gap = 0;
    phase.probe_gap_at = phase.probe_first;
    if (phase.probe_first < to)
      phase.probe_gap = stream_gap(probe_side, phase.probe_first, to, 1'b1, phase.probe_gap_at);
    return phase;
  endfunction

  function automatic void hold_print(string label, hold_phase_t phase);
    $display(
        "%s: join %s: build reads %0d cycles, longest gap %0d; step to probe reads %0d cycles (cycle %0d to %0d); probe reads and output longest gap %0d from cycle %0d",
        test_name, label, phase.build_last - phase.build_first, phase.build_gap, phase.step,
        phase.build_last, phase.probe_first, phase.probe_gap, phase.probe_gap_at);
  endfunction

  // The join runs alone first. Then the held job's scratch writes get no
  // response for HOLD_CYCLES once its first one is seen, so its write IDs
  // and buffers fill, and the same join runs again on another context. It
  // has no scratch traffic, and each of its phases is judged against the
  // same phase of its run alone.
  task automatic test_hold(bit sort_held);
    /* verilator no_inline_task */
    localparam int H = 1;
    localparam int J = 2;
    desc_t       held;
    desc_t       join_desc;
    hold_phase_t alone;
    hold_phase_t beside;
    int          scratch_watch;
    int          streams[$];
    longint      alone_at;
    longint      hold_at;
    longint      hold_end;
    longint      last;
    longint      step_limit;
    int          outstanding;
    int          beats_inside;
    iso_scratch();
    scratch_watch = u_mem.add_watch(iso_scratch_lo, iso_scratch_hi);
    ctx_open(J);
    join_desc = flat_join_job(J, HOLD_JOIN_BUILD, HOLD_JOIN_PROBE);
    streams.push_back(iso_add_column("join build reads", join_desc, 1'b0, 1'b1));
    streams.push_back(iso_add_column("join probe reads", join_desc, 1'b1, 1'b1));
    streams.push_back(iso_add("join output", join_desc.out_addr, join_desc.out_addr + join_desc.out_size - 1,
                              1'b1, 1'b1));

    // the join alone
    alone_at = cycle;
    submit(J, join_desc);
    wait_all_done();
    alone = hold_phases(streams[0], streams[1], streams[2], alone_at, last_beat(streams));
    hold_print("alone", alone);

    if (sort_held) begin
      sort_open(H);
      held = iso_sort_job(H, HOLD_SORT_ROWS);
      sort_submit(H, held);
    end else begin
      ctx_open(H);
      held = iso_part_job(H, HOLD_PART_BUILD, HOLD_PART_PROBE, 16);
      submit(H, held);
    end

    // hold from the first scratch write on
    for (int n = 0; n < 200000 && u_mem.watch_writes(scratch_watch) == 0; n++) @(posedge clk);
    if (u_mem.watch_writes(scratch_watch) == 0)
      $fatal(1, "%s: the %s wrote nothing to scratch", test_name, sort_held ? "sort" : "join");
    u_mem.hold_writes(iso_scratch_lo, iso_scratch_hi, HOLD_CYCLES);
    hold_at = cycle;
    hold_end = cycle + HOLD_CYCLES;
    image.fill(join_desc.out_addr, join_desc.out_size + 64, POISON);
    submit(J, join_desc);
    while (cycle < hold_end - 20) @(posedge clk);
    outstanding = u_mem.outstanding_in(iso_scratch_lo, iso_scratch_hi, 1'b1);
    while (cycle < hold_end) @(posedge clk);
    if (outstanding == 0)
      $fatal(1, "%s: no scratch write was held at the end of the hold", test_name);

    // the join's beats inside the hold
    if (beat_within(streams[0], hold_at, hold_end, 1'b0) < 0)
      $fatal(1, "%s: the join moved no beat while the writes were held", test_name);
    last = last_beat(streams);
    beside = hold_phases(streams[0], streams[1], streams[2], hold_at, last < hold_end ? last : hold_end);
    beats_inside = 0;
    foreach (streams[s]) beats_inside += iso_seen_between(streams[s], hold_at, hold_end);
    $display(
        "[%0d] %s: %0d scratch writes held at the end of a %0d-cycle hold; join beats inside it %0d, first %0d cycles after the hold began, join %s inside it",
        cycle, test_name, outstanding, HOLD_CYCLES, beats_inside, beside.build_first - hold_at,
        last < hold_end ? "finished" : "still running");
    hold_print("beside the held writes", beside);
    step_limit = alone.step + HOLD_STEP_MARGIN;
    $display("%s: limits: %0d cycles within a phase, %0d cycles for the step to probe reads",
             test_name, HOLD_GAP_LIMIT, step_limit);
    if (beside.build_gap > HOLD_GAP_LIMIT)
      miss_target($sformatf("%s: the join's build reads stopped for %0d cycles while the %s writes were held, over %0d",
                                     test_name, beside.build_gap, sort_held ? "run" : "spill", HOLD_GAP_LIMIT));
    if (beside.step > step_limit)
      miss_target($sformatf("%s: the join's step to probe reads took %0d cycles while the %s writes were held, %0d alone, over %0d",
                                     test_name, beside.step, sort_held ? "run" : "spill", alone.step, step_limit));
    if (beside.probe_gap > HOLD_GAP_LIMIT)
      miss_target($sformatf("%s: the join's probe reads and output stopped for %0d cycles while the %s writes were held, over %0d",
                                     test_name, beside.probe_gap, sort_held ? "run" : "spill", HOLD_GAP_LIMIT));
    if (sort_held) sort_finish();
    else finish_test();
  endtask

  // ===========================================================================
  // Test: a kill in mid-stream, then a job of each kind
  // ===========================================================================

  desc_t kill_desc[3];

  function automatic desc_t kill_make(int kind);
    if (kind == KIND_JOIN) return flat_join_job(0, KILL_JOIN_BUILD, KILL_JOIN_PROBE);
    if (kind == KIND_PART) return iso_part_job(0, KILL_PART_BUILD, KILL_PART_PROBE, 16);
    return iso_sort_job(1, KILL_SORT_ROWS);
  endfunction

  // Starts a job and returns watches on its first and last column streams
  // and its output
  task automatic kill_start(int kind, desc_t desc, output int watch[3]);
    /* verilator no_inline_task */
    watch[0] = column_watch(desc, 1'b0);
    watch[1] = kind == KIND_SORT ? watch[0] : column_watch(desc, 1'b1);
    watch[2] = u_mem.add_watch(desc.out_addr, desc.out_addr + desc.out_size - 1);
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
    if (kind == KIND_SORT) sort_submit(1, desc);
    else submit(0, desc);
  endtask

  // Rows a cycle: probe rows over the probe phase of a join, both sides over
  // the column reads of a partitioned join, input rows over those of a sort
  function automatic real kill_rate(int kind, desc_t desc, int watch[3], output longint span);
    longint first;
    longint last;
    longint rows;
    if (kind == KIND_JOIN) begin
      first = u_mem.watches[watch[1]].first;
      last = u_mem.watches[watch[1]].last;
      if (u_mem.watches[watch[2]].last > last) last = u_mem.watches[watch[2]].last;
      rows = longint'(desc.probe_rows);
    end else begin
      first = u_mem.watches[watch[0]].first;
      last = u_mem.watches[watch[1]].last;
      rows = longint'(desc.build_rows) + (kind == KIND_PART ? longint'(desc.probe_rows) : 0);
    end
    if (first < 0 || last < first) $fatal(1, "%s: no column reads of the %s", test_name, KIND_NAME[kind]);
    span = last - first + 1;
    return real'(rows) / real'(span);
  endfunction

  task automatic kill_wait(int kind);
    /* verilator no_inline_task */
    if (kind == KIND_SORT) while (sort_q[1].size() != 0) wait_cycles(20);
    else while (exp_q[0].size() != 0) wait_cycles(20);
  endtask

  task automatic test_kill_then_each();
    /* verilator no_inline_task */
    real    base_rate[3];
    longint base_span[3];
    int     watch[3];
    int     failures = 0;
    iso_scratch();
    ctx_open(0);
    sort_open(1);
    foreach (kill_desc[k]) kill_desc[k] = kill_make(k);

    // each kind alone
    for (int k = 0; k < 3; k++) begin
      kill_start(k, kill_desc[k], watch);
      kill_wait(k);
      base_rate[k] = kill_rate(k, kill_desc[k], watch, base_span[k]);
      $display("[%0d] %s: %s alone: %0.3f rows/cycle over %0d cycles", cycle, test_name,
               KIND_NAME[k], base_rate[k], base_span[k]);
    end

    for (int killed = 0; killed < 3; killed++) begin
      desc_t  victim;
      int     ctx;
      longint start;
      ctx = killed == KIND_SORT ? 1 : 0;

      // kill halfway through the column stream
      victim = kill_make(killed);
      kill_start(killed, victim, watch);
      while (u_mem.watches[watch[killed == KIND_JOIN]].first < 0) @(posedge clk);
      start = u_mem.watches[watch[killed == KIND_JOIN]].first;
      while (u_mem.cycle < start + base_span[killed] / 2) @(posedge clk);
      if (killed == KIND_SORT) begin
        if (sort_q[1].size() == 0) $fatal(1, "%s: the sort ended before its kill", test_name);
        sort_q[1][0].status = ST_ABORTED;
        sort_q[1][0].rows_exact = 1'b0;
        sort_q[1][0].allow_ok = 1'b1;
      end else begin
        if (exp_q[0].size() == 0)
          $fatal(1, "%s: the %s ended before its kill", test_name, KIND_NAME[killed]);
        exp_q[0][0].result.status = ST_ABORTED;
        exp_q[0][0].result.rows_exact = 1'b0;
        exp_q[0][0].result.pairs_exact = 1'b0;
        exp_q[0][0].allow_ok = 1'b1;
      end
      $display("[%0d] %s: kill of the %s, %0d column reads issued", cycle, test_name,
               KIND_NAME[killed], u_mem.watch_reads(watch[0]) + u_mem.watch_reads(watch[1]));
      reg_write(creg(ctx, CTX_CTRL), CTRL_ABORT);
      kill_wait(killed);
      reg_write(creg(ctx, CTX_CTRL), CTRL_ENABLE);

      // every kind again at the rate it had alone
      for (int k = 0; k < 3; k++) begin
        real    rate;
        longint span;
        kill_start(k, kill_desc[k], watch);
        kill_wait(k);
        rate = kill_rate(k, kill_desc[k], watch, span);
        $display("[%0d] %s: %s after the kill of the %s: %0.3f rows/cycle over %0d cycles, %0.1f%% of its rate alone",
                 cycle, test_name, KIND_NAME[k], KIND_NAME[killed], rate, span,
                 100.0 * rate / base_rate[k]);
        if (rate < base_rate[k] * (1.0 - KILL_RATE_TOLERANCE) ||
            rate > base_rate[k] * (1.0 + KILL_RATE_TOLERANCE))
          failures++;
      end
    end
    if (failures != 0)
      miss_target($sformatf("%s: %0d jobs after a kill ran more than %0.0f%% away from their rate alone",
                            test_name, failures, 100.0 * KILL_RATE_TOLERANCE));
    sort_finish();
  endtask

  // ===========================================================================
  // Test: read and write ID floors
  // ===========================================================================

  // Client requests at the memory port. A request is held from its grant
  // to its last read beat or its write response. The test asks of each
  // client what the interface specification promises: a client below its
  // floor is granted within FLOOR_ACCEPT_LIMIT cycles, no client holds more
  // than its cap, and the requests held in one direction never exceed its
  // IDs. A write marked above_floor has no such bound. Each client's waits
  // are printed.
  localparam int FLOOR_RD = mhj_pkg::NUM_RD_CLIENTS;
  localparam int FLOOR_WR = mhj_pkg::NUM_WR_CLIENTS;
  localparam string FLOOR_RD_NAME[FLOOR_RD] = '{"host", "sched", "column", "chain", "merge",
                                                "partition"};
  localparam string FLOOR_WR_NAME[FLOOR_WR] = '{"host", "result", "chain", "match", "run",
                                                "partition"};

  typedef struct {
    int     held;
    longint wait_now;
    longint below;
    int     peak;
    longint worst;
    longint bworst;
    longint bworst_at;
    longint reqs;
    longint waited;
    longint full;
    longint blocked;
  } floor_stat_t;

  bit          floor_on = 1'b0;
  bit          floor_stop = 1'b0;
  bit          floor_sorting = 1'b0;
  int          floor_running = 0;
  floor_stat_t floor_rd[FLOOR_RD];
  floor_stat_t floor_wr[FLOOR_WR];
  int          floor_rd_total_peak = 0;
  int          floor_wr_total_peak = 0;
  int          floor_negative = 0;

  function automatic void floor_clear();
    for (int i = 0; i < FLOOR_RD; i++) begin
      floor_rd[i].peak = floor_rd[i].held;
      floor_rd[i].worst = 0;
      floor_rd[i].bworst = 0;
      floor_rd[i].bworst_at = -1;
      floor_rd[i].reqs = 0;
      floor_rd[i].waited = 0;
      floor_rd[i].full = 0;
      floor_rd[i].blocked = 0;
    end
    for (int i = 0; i < FLOOR_WR; i++) begin
      floor_wr[i].peak = floor_wr[i].held;
      floor_wr[i].worst = 0;
      floor_wr[i].bworst = 0;
      floor_wr[i].bworst_at = -1;
      floor_wr[i].reqs = 0;
      floor_wr[i].waited = 0;
      floor_wr[i].full = 0;
      floor_wr[i].blocked = 0;
    end
    floor_rd_total_peak = 0;
    floor_wr_total_peak = 0;
    floor_negative = 0;
  endfunction

  // One client of one direction for one cycle. The wait of a request runs
  // from its first cycle of asking to its grant. A wait below the floor
  // counts the cycles it asks while the client holds fewer than its floor.
  // A read whose reorder blocks are not free, or that waits behind another
  // read's block turn, is outside the promise, so such a cycle starts the
  // count again and is counted apart.
  function automatic floor_stat_t floor_step(floor_stat_t st, bit ask, bit marked, bit take,
                                             bit done, int floor_ids, bit shared_full,
                                             bit blocked);
    if (ask && !marked && !take && st.held < floor_ids && !blocked) st.below++;
    else st.below = 0;
    if (floor_on && ask && !take && blocked) st.blocked++;
    if (floor_on && st.below > st.bworst) begin
      st.bworst = st.below;
      st.bworst_at = cycle - st.below + 1;
    end
    if (floor_on && ask && !take && st.held >= floor_ids && shared_full) st.full++;
    if (take) begin
      if (floor_on) begin
        st.reqs++;
        st.waited += st.wait_now;
        if (st.wait_now > st.worst) st.worst = st.wait_now;
      end
      st.wait_now = 0;
      st.held++;
    end else if (ask) begin
      st.wait_now++;
    end
    if (done) st.held--;
    if (st.held < 0) begin
      floor_negative++;
      st.held = 0;
    end
    if (floor_on && st.held > st.peak) st.peak = st.held;
    return st;
  endfunction

  // ===========================================================================
  // Floor wait trace (+floor_trace)
  // ===========================================================================

  // A read or write client that asks below its floor, one line a cycle: the
  // arbiter's registered stage, the firewall stage, the issue stage with its
  // reorder room and the address channel, and the requests held in the
  // direction. The lines of a wait are printed once it passes the limit, up
  // to FLOOR_TRACE_LINES a client.
  localparam int FLOOR_TRACE_LINES = 600;

  bit    floor_trace = 1'b0;
  string floor_rd_lines[FLOOR_RD][$];
  string floor_wr_lines[FLOOR_WR][$];
  int    floor_rd_printed[FLOOR_RD];
  int    floor_wr_printed[FLOOR_WR];

  initial floor_trace = $test$plusargs("floor_trace");

  function automatic string floor_rd_line(int i, int total);
    return $sformatf(
        "[%0d] floor_trace rd %-9s held %2d below %3d | arb v%0d r%0d client %0d | fw v%0d r%0d client %0d | issue v%0d r%0d pass %0d len %0d | ar v%0d r%0d | budget %0d blocks %0d | control budget %0d blocks %0d | held %2d",
        cycle, FLOOR_RD_NAME[i], floor_rd[i].held, floor_rd[i].below,
        u_dut.u_mem_port.u_rd_arb.o_valid, u_dut.u_mem_port.u_rd_arb.i_ready,
        u_dut.u_mem_port.u_rd_arb.o_client, u_dut.u_mem_port.u_rd_fw.o_valid,
        u_dut.u_mem_port.u_rd_fw.i_ready, u_dut.u_mem_port.u_rd_fw.o_client,
        u_dut.u_mem_port.u_rd_issue.i_valid, u_dut.u_mem_port.u_rd_issue.o_ready,
        u_dut.u_mem_port.u_rd_issue.i_pass, u_dut.u_mem_port.u_rd_issue.i_len,
        u_dut.u_mem_port.u_rd_issue.o_axi_valid, u_dut.u_mem_port.u_rd_issue.i_axi_ready,
        u_dut.u_mem_port.u_rd_arb.budget_r, u_dut.u_mem_port.u_rob.o_blocks_avail,
        u_dut.u_mem_port.u_rd_arb.control_budget_r, u_dut.u_mem_port.u_rob.o_control_blocks_avail,
        total);
  endfunction

  function automatic string floor_wr_line(int i, int total);
    return $sformatf(
        "[%0d] floor_trace wr %-9s held %2d below %3d | arb v%0d r%0d client %0d | fw v%0d r%0d client %0d | issue v%0d r%0d pass %0d len %0d | aw v%0d r%0d | held %2d",
        cycle, FLOOR_WR_NAME[i], floor_wr[i].held, floor_wr[i].below,
        u_dut.u_mem_port.u_wr_arb.o_valid, u_dut.u_mem_port.u_wr_arb.i_ready,
        u_dut.u_mem_port.u_wr_arb.o_client, u_dut.u_mem_port.u_wr_fw.o_valid,
        u_dut.u_mem_port.u_wr_fw.i_ready, u_dut.u_mem_port.u_wr_fw.o_client,
        u_dut.u_mem_port.u_wr_issue.i_valid, u_dut.u_mem_port.u_wr_issue.o_ready,
        u_dut.u_mem_port.u_wr_issue.i_pass, u_dut.u_mem_port.u_wr_issue.i_len, u_dut.u_mem_port.u_wr_issue.o_axi_valid,
        u_dut.u_mem_port.u_wr_issue.i_axi_ready, total);
  endfunction

  // Keeps the lines of a wait below the floor and prints them past the limit
  function automatic void floor_trace_step(bit write, int i);
    longint below;
    below = write ? floor_wr[i].below : floor_rd[i].below;
    if (below == 0) begin
      if (write) floor_wr_lines[i].delete();
      else floor_rd_lines[i].delete();
      return;
    end
    if (write) floor_wr_lines[i].push_back(floor_wr_line(i, floor_wr_held()));
    else floor_rd_lines[i].push_back(floor_rd_line(i, floor_rd_held()));
    if (below <= FLOOR_ACCEPT_LIMIT) return;
    while ((write ? floor_wr_lines[i].size() : floor_rd_lines[i].size()) != 0) begin
      string text;
      if (write) begin
        text = floor_wr_lines[i].pop_front();
        if (floor_wr_printed[i] < FLOOR_TRACE_LINES) $display("%s", text);
        floor_wr_printed[i]++;
      end else begin
        text = floor_rd_lines[i].pop_front();
        if (floor_rd_printed[i] < FLOOR_TRACE_LINES) $display("%s", text);
        floor_rd_printed[i]++;
      end
    end
  endfunction

  function automatic int floor_rd_held();
    int total = 0;
    for (int i = 0; i < FLOOR_RD; i++) total += floor_rd[i].held;
    return total;
  endfunction

  function automatic int floor_wr_held();
    int total = 0;
    for (int i = 0; i < FLOOR_WR; i++) total += floor_wr[i].held;
    return total;
  endfunction

  function automatic void floor_trace_cycle();
    for (int i = 0; i < FLOOR_RD; i++) floor_trace_step(1'b0, i);
    for (int i = 0; i < FLOOR_WR; i++) floor_trace_step(1'b1, i);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < FLOOR_RD; i++) floor_rd[i] = '{default: 0};
      for (int i = 0; i < FLOOR_WR; i++) floor_wr[i] = '{default: 0};
    end else begin
      int rd_shared;
      int wr_shared;
      int rd_total;
      int wr_total;
      rd_shared = 0;
      wr_shared = 0;
      rd_total = 0;
      wr_total = 0;
      for (int i = 0; i < FLOOR_RD; i++)
      if (floor_rd[i].held > FLOOR_RD_FLOOR[i]) rd_shared += floor_rd[i].held - FLOOR_RD_FLOOR[i];
      for (int i = 0; i < FLOOR_WR; i++)
      if (floor_wr[i].held > FLOOR_WR_FLOOR[i]) wr_shared += floor_wr[i].held - FLOOR_WR_FLOOR[i];
      for (int i = 0; i < FLOOR_RD; i++) begin
        bit ask;
        ask = u_dut.u_mem_port.i_rd_req_valid[i];
        floor_rd[i] = floor_step(floor_rd[i], ask, 1'b0, ask && u_dut.u_mem_port.o_rd_req_ready[i],
                                 u_dut.u_mem_port.o_rd_valid[i] && u_dut.u_mem_port.o_rd_last,
                                 FLOOR_RD_FLOOR[i], rd_shared >= FLOOR_RD_SHARED,
                                 !u_dut.u_mem_port.u_rd_arb.block_ok[i]);
        rd_total += floor_rd[i].held;
      end
      for (int i = 0; i < FLOOR_WR; i++) begin
        bit ask;
        ask = u_dut.u_mem_port.i_wr_req_valid[i];
        floor_wr[i] = floor_step(floor_wr[i], ask, u_dut.u_mem_port.i_wr_req[i].above_floor,
                                 ask && u_dut.u_mem_port.o_wr_req_ready[i],
                                 u_dut.u_mem_port.o_wr_resp_valid[i], FLOOR_WR_FLOOR[i],
                                 wr_shared >= FLOOR_WR_SHARED, 1'b0);
        wr_total += floor_wr[i].held;
      end
      if (floor_on && rd_total > floor_rd_total_peak) floor_rd_total_peak = rd_total;
      if (floor_on && wr_total > floor_wr_total_peak) floor_wr_total_peak = wr_total;
      if (floor_trace && floor_on) floor_trace_cycle();
    end
  end

  task automatic floor_join_stream(int c);
    /* verilator no_inline_task */
    floor_running++;
    while (!floor_stop) begin
      submit(c, flat_join_job(c, FLOOR_JOIN_BUILD, FLOOR_JOIN_PROBE));
      while (exp_q[c].size() != 0 && !floor_stop) wait_cycles(50);
    end
    floor_running--;
  endtask

  task automatic floor_part_stream(int c);
    /* verilator no_inline_task */
    floor_running++;
    while (!floor_stop) begin
      submit(c, iso_part_job(c, 3000, 8000, 16));
      while (exp_q[c].size() != 0 && !floor_stop) wait_cycles(50);
    end
    floor_running--;
  endtask

  // A stream of count sorts, or of sorts until told to stop when count is 0
  task automatic floor_sort_stream(int c, int count);
    /* verilator no_inline_task */
    floor_running++;
    floor_sorting = 1'b1;
    for (int n = 0; (count == 0 || n < count) && !(count == 0 && floor_stop); n++) begin
      sort_submit(c, iso_sort_job(c, FLOOR_SORT_ROWS));
      while (sort_q[c].size() != 0) wait_cycles(50);
    end
    floor_sorting = 1'b0;
    floor_running--;
  endtask

  // Prints one client and returns 1 when it broke a promise
  function automatic int floor_report(string direction, string name, int floor_ids, int cap,
                                      floor_stat_t st);
    $display(
        "%s: %s client %-9s floor %2d cap %2d: %0d requests, held up to %2d, wait longest %0d mean %0.2f cycles, longest below its floor %0d (from cycle %0d), %0d cycles asking with the shared part full, %0d cycles short of reorder blocks or behind the block turn",
        test_name, direction, name, floor_ids, cap, st.reqs, st.peak, st.worst,
        st.reqs != 0 ? real'(st.waited) / real'(st.reqs) : 0.0, st.bworst, st.bworst_at, st.full,
        st.blocked);
    return int'(st.bworst > FLOOR_ACCEPT_LIMIT || st.peak > cap);
  endfunction

  // One round: a walk of equal keys and a sort stream hold many read IDs
  // while joins and partitioned joins stream on other contexts. The round
  // runs until the walk, or the given number of sorts, has ended, and then
  // until every job has ended.
  task automatic floor_round(string name, int walk_ctx, int sort_ctx, int join_ctx, int part_ctx,
                             int sorts);
    /* verilator no_inline_task */
    bit     rd_used[FLOOR_RD];
    bit     wr_used[FLOOR_WR];
    int     failures = 0;
    longint start;
    rd_used = '{default: 1'b0};
    wr_used = '{default: 1'b0};
    rd_used[mhj_pkg::RD_HOST] = 1'b1;
    rd_used[mhj_pkg::RD_SCHED] = 1'b1;
    rd_used[mhj_pkg::RD_COL] = 1'b1;
    wr_used[mhj_pkg::WR_HOST] = 1'b1;
    wr_used[mhj_pkg::WR_RESULT] = 1'b1;
    floor_clear();
    floor_on = 1'b1;
    start = cycle;
    if (walk_ctx >= 0) begin
      rd_used[mhj_pkg::RD_CHAIN] = 1'b1;
      wr_used[mhj_pkg::WR_CHAIN] = 1'b1;
      submit(walk_ctx, chain_equal_job(walk_ctx, JT_INNER, FLOOR_WALK_ROWS, 64, 0));
    end
    if (sort_ctx >= 0) begin
      rd_used[mhj_pkg::RD_MERGE] = 1'b1;
      wr_used[mhj_pkg::WR_RUN] = 1'b1;
      fork
        floor_sort_stream(sort_ctx, walk_ctx >= 0 ? 0 : sorts);
      join_none
    end
    if (join_ctx >= 0)
      fork
        floor_join_stream(join_ctx);
      join_none
    if (part_ctx >= 0) begin
      rd_used[mhj_pkg::RD_PART] = 1'b1;
      wr_used[mhj_pkg::WR_PART] = 1'b1;
      fork
        floor_part_stream(part_ctx);
      join_none
    end

    // the walk or the sorts set the length of the round
    wait_cycles(200);
    if (walk_ctx >= 0) begin
      while (exp_q[walk_ctx].size() != 0) wait_cycles(200);
    end else begin
      while (floor_sorting) wait_cycles(200);
    end
    floor_stop = 1'b1;
    while (floor_running != 0) wait_cycles(50);
    floor_stop = 1'b0;
    sort_wait_all();
    while (!u_mem.idle()) @(posedge clk);
    wait_cycles(20);
    floor_on = 1'b0;

    $display("[%0d] %s: round %s measured over %0d cycles, at most %0d of %0d read and %0d of %0d write requests held at once",
             cycle, test_name, name, cycle - start, floor_rd_total_peak, RD_IDS,
             floor_wr_total_peak, WR_IDS);
    for (int i = 0; i < FLOOR_RD; i++) begin
      failures += floor_report("read", FLOOR_RD_NAME[i], FLOOR_RD_FLOOR[i], FLOOR_RD_CAP[i],
                               floor_rd[i]);
      if (rd_used[i] && floor_rd[i].reqs == 0)
        $fatal(1, "%s: round %s: the %s read client made no request", test_name, name,
               FLOOR_RD_NAME[i]);
      if (floor_rd[i].held != 0)
        $fatal(1, "%s: round %s: the %s read client still holds %0d requests with the engine idle",
               test_name, name, FLOOR_RD_NAME[i], floor_rd[i].held);
    end
    for (int i = 0; i < FLOOR_WR; i++) begin
      failures += floor_report("write", FLOOR_WR_NAME[i], FLOOR_WR_FLOOR[i], FLOOR_WR_CAP[i],
                               floor_wr[i]);
      if (wr_used[i] && floor_wr[i].reqs == 0)
        $fatal(1, "%s: round %s: the %s write client made no request", test_name, name,
               FLOOR_WR_NAME[i]);
      if (floor_wr[i].held != 0)
        $fatal(1, "%s: round %s: the %s write client still holds %0d requests with the engine idle",
               test_name, name, FLOOR_WR_NAME[i], floor_wr[i].held);
    end
    if (floor_negative != 0)
      $fatal(1, "%s: round %s: %0d responses of clients that held no request", test_name, name,
             floor_negative);
    if (floor_rd_total_peak > RD_IDS || floor_wr_total_peak > WR_IDS)
      $fatal(1, "%s: round %s: %0d reads and %0d writes held at once, over %0d and %0d IDs",
             test_name, name, floor_rd_total_peak, floor_wr_total_peak, RD_IDS, WR_IDS);
    if (failures != 0)
      $fatal(1, "%s: round %s: %0d clients waited more than %0d cycles below their floor or held more than their cap",
             test_name, name, failures, FLOOR_ACCEPT_LIMIT);
  endtask

  task automatic test_id_floors();
    /* verilator no_inline_task */
    iso_scratch();
`ifdef MHJ_SMALL
    ctx_open(1);
    ctx_open(2);
    sort_open(3);
    floor_round("walk and joins", 1, -1, 2, -1, 0);
    floor_round("sorts and partitioned joins", -1, 3, -1, 2, FLOOR_SORTS);
`else
    ctx_open(1);
    sort_open(2);
    ctx_open(3);
    ctx_open(4);
    floor_round("walk, sorts, joins and partitioned joins", 1, 2, 3, 4, 0);
`endif
    sort_finish();
  endtask

  // ===========================================================================
  // Test processes
  // ===========================================================================

`define CREDIT_TEST(NAME, CALL) \
  initial begin \
    wait (tests_go); \
    if (test_name == NAME) begin \
      tests_started++; \
      CALL; \
    end \
  end

  `CREDIT_TEST("hold_spill", test_hold(1'b0))
  `CREDIT_TEST("hold_sort", test_hold(1'b1))
  `CREDIT_TEST("kill_then_each", test_kill_then_each())
  `CREDIT_TEST("id_floors", test_id_floors())

`undef CREDIT_TEST
