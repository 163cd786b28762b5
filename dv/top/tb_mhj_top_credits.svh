// =============================================================================
// tb_mhj_top_credits.svh : held writers, kills and memory ID floors
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int HOLD_CYCLES = 8000;
  localparam int HOLD_GAP_LIMIT = 500;
  localparam real KILL_RATE_TOLERANCE = 0.10;
  localparam int FLOOR_ACCEPT_LIMIT = 8;
  localparam int FLOOR_ACTIVE = 400;
  localparam int FLOOR_MIN_REQUESTS = 40;
  localparam int FLOOR_MIN_CYCLES = 6000;
  localparam int FLOOR_TIMEOUT = 400000;
`ifdef MHJ_SMALL
  localparam int FLOOR_RD_FLOOR[6] = '{1, 1, 3, 2, 1, 1};
  localparam int FLOOR_RD_CAP[6] = '{2, 2, 24, 20, 24, 8};
  localparam int FLOOR_WR_FLOOR[6] = '{1, 1, 1, 1, 1, 1};
  localparam int FLOOR_WR_CAP[6] = '{4, 11, 4, 4, 8, 11};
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
  localparam int FLOOR_WALK_ROWS = 1024;
  localparam int FLOOR_SORT_ROWS = 8192;
`else
  localparam int FLOOR_RD_FLOOR[6] = '{1, 1, 4, 3, 1, 1};
  localparam int FLOOR_RD_CAP[6] = '{2, 2, 48, 52, 54, 16};
  localparam int FLOOR_WR_FLOOR[6] = '{1, 2, 1, 1, 1, 2};
  localparam int FLOOR_WR_CAP[6] = '{4, 24, 8, 4, 16, 26};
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
  localparam int FLOOR_WALK_ROWS = 2000;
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

  // The held job's scratch writes get no response for HOLD_CYCLES once its
  // first one is seen, so its write IDs and buffers fill. The join on
  // another context has no scratch traffic, and its column reads and output
  // writes must keep moving.
  task automatic test_hold(bit sort_held);
    localparam int H = 1;
    localparam int J = 2;
    desc_t  held;
    desc_t  join_desc;
    int     scratch_watch;
    int     streams[$];
    longint hold_at;
    longint hold_end;
    longint from;
    longint to;
    longint last;
    longint gap;
    longint gap_at;
    int     outstanding;
    int     beats_inside;
    iso_scratch();
    scratch_watch = u_mem.add_watch(iso_scratch_lo, iso_scratch_hi);
    if (sort_held) begin
      sort_open(H);
      held = iso_sort_job(H, HOLD_SORT_ROWS);
      sort_submit(H, held);
    end else begin
      ctx_open(H);
      held = iso_part_job(H, HOLD_PART_BUILD, HOLD_PART_PROBE, 16);
      submit(H, held);
    end
    ctx_open(J);
    join_desc = flat_join_job(J, HOLD_JOIN_BUILD, HOLD_JOIN_PROBE);
    streams.push_back(iso_add_column("join build reads", join_desc, 1'b0, 1'b1));
    streams.push_back(iso_add_column("join probe reads", join_desc, 1'b1, 1'b1));
    streams.push_back(iso_add("join output", join_desc.out_addr, join_desc.out_addr + join_desc.out_size - 1,
                              1'b1, 1'b1));

    // hold from the first scratch write on
    for (int n = 0; n < 200000 && u_mem.watch_writes(scratch_watch) == 0; n++) @(posedge clk);
    if (u_mem.watch_writes(scratch_watch) == 0)
      $fatal(1, "%s: the %s wrote nothing to scratch", test_name, sort_held ? "sort" : "join");
    u_mem.hold_writes(iso_scratch_lo, iso_scratch_hi, HOLD_CYCLES);
    hold_at = cycle;
    hold_end = cycle + HOLD_CYCLES;
    submit(J, join_desc);
    while (cycle < hold_end - 20) @(posedge clk);
    outstanding = u_mem.outstanding_in(iso_scratch_lo, iso_scratch_hi, 1'b1);
    while (cycle < hold_end) @(posedge clk);
    if (outstanding == 0)
      $fatal(1, "%s: no scratch write was held at the end of the hold", test_name);

    // the join's beats inside the hold
    from = first_beat(streams);
    last = last_beat(streams);
    if (from < 0 || from >= hold_end)
      $fatal(1, "%s: the join moved no beat while the writes were held", test_name);
    to = last < hold_end ? last : hold_end;
    gap = stream_gap(streams, from, to, last >= hold_end, gap_at);
    beats_inside = 0;
    foreach (streams[s]) beats_inside += iso_seen_between(streams[s], hold_at, hold_end);
    $display(
        "[%0d] %s: %0d scratch writes held at the end of a %0d-cycle hold; join beats inside it %0d, first %0d cycles after the hold began, join %s inside it",
        cycle, test_name, outstanding, HOLD_CYCLES, beats_inside, from - hold_at,
        last < hold_end ? "finished" : "still running");
    $display("%s: longest gap of the join while writes were held %0d cycles, from cycle %0d (limit %0d)",
             test_name, gap, gap_at, HOLD_GAP_LIMIT);
    if (gap > HOLD_GAP_LIMIT)
      $fatal(1, "%s: the join stopped for %0d cycles while the %s writes were held, over %0d",
             test_name, gap, sort_held ? "run" : "spill", HOLD_GAP_LIMIT);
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
    if (kind == KIND_SORT) while (sort_q[1].size() != 0) wait_cycles(20);
    else while (exp_q[0].size() != 0) wait_cycles(20);
  endtask

  task automatic test_kill_then_each();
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
      $fatal(1, "%s: %0d jobs after a kill ran more than %0.0f%% away from their rate alone",
             test_name, failures, 100.0 * KILL_RATE_TOLERANCE);
    sort_finish();
  endtask

  // ===========================================================================
  // Test: read and write ID floors
  // ===========================================================================

  // Client requests at the memory port. A request is held from its grant
  // to its last read beat or its write response. A wait is counted as
  // contended when, at its grant, every heavy client of the round has had a
  // grant in the last FLOOR_ACTIVE cycles or is asking. A wait below the
  // floor counts the cycles a client asks while it holds fewer than its floor.
  localparam int FLOOR_RD = mhj_pkg::NUM_RD_CLIENTS;
  localparam int FLOOR_WR = mhj_pkg::NUM_WR_CLIENTS;
  localparam string FLOOR_RD_NAME[FLOOR_RD] = '{"host", "sched", "column", "chain", "merge",
                                                "partition"};
  localparam string FLOOR_WR_NAME[FLOOR_WR] = '{"host", "result", "chain", "match", "run",
                                                "partition"};

  bit     floor_on = 1'b0;
  bit     floor_stop = 1'b0;
  int     floor_running = 0;
  bit     floor_heavy_chain = 1'b0;
  bit     floor_heavy_merge = 1'b0;
  longint floor_contended = 0;
  int     floor_rd_held[FLOOR_RD];
  int     floor_wr_held[FLOOR_WR];
  int     floor_rd_peak[FLOOR_RD];
  int     floor_wr_peak[FLOOR_WR];
  longint floor_rd_wait[FLOOR_RD];
  longint floor_wr_wait[FLOOR_WR];
  longint floor_rd_below[FLOOR_RD];
  longint floor_wr_below[FLOOR_WR];
  longint floor_rd_last[FLOOR_RD];
  longint floor_wr_last[FLOOR_WR];
  longint floor_rd_worst[FLOOR_RD];
  longint floor_wr_worst[FLOOR_WR];
  longint floor_rd_bworst[FLOOR_RD];
  longint floor_wr_bworst[FLOOR_WR];
  longint floor_rd_cworst[FLOOR_RD];
  longint floor_wr_cworst[FLOOR_WR];
  int     floor_rd_creqs[FLOOR_RD];
  int     floor_wr_creqs[FLOOR_WR];

  function automatic void floor_clear();
    floor_contended = 0;
    for (int i = 0; i < FLOOR_RD; i++) begin
      floor_rd_last[i] = -FLOOR_ACTIVE - 1;
      floor_rd_peak[i] = 0;
      floor_rd_worst[i] = 0;
      floor_rd_bworst[i] = 0;
      floor_rd_cworst[i] = 0;
      floor_rd_creqs[i] = 0;
    end
    for (int i = 0; i < FLOOR_WR; i++) begin
      floor_wr_last[i] = -FLOOR_ACTIVE - 1;
      floor_wr_peak[i] = 0;
      floor_wr_worst[i] = 0;
      floor_wr_bworst[i] = 0;
      floor_wr_cworst[i] = 0;
      floor_wr_creqs[i] = 0;
    end
  endfunction

  function automatic bit floor_active(int client);
    return u_dut.u_mem_port.i_rd_req_valid[client] || cycle - floor_rd_last[client] <= FLOOR_ACTIVE;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      floor_rd_held = '{default: 0};
      floor_wr_held = '{default: 0};
      floor_rd_wait = '{default: 0};
      floor_wr_wait = '{default: 0};
      floor_rd_below = '{default: 0};
      floor_wr_below = '{default: 0};
    end else begin
      bit contended;
      contended = (!floor_heavy_chain || floor_active(mhj_pkg::RD_CHAIN)) &&
          (!floor_heavy_merge || floor_active(mhj_pkg::RD_MERGE));
      if (floor_on && contended) floor_contended++;
      for (int i = 0; i < FLOOR_RD; i++) begin
        bit ask;
        bit take;
        ask  = u_dut.u_mem_port.i_rd_req_valid[i];
        take = ask && u_dut.u_mem_port.o_rd_req_ready[i];
        if (ask && !take && floor_rd_held[i] < FLOOR_RD_FLOOR[i]) floor_rd_below[i]++;
        else floor_rd_below[i] = 0;
        if (floor_on && floor_rd_below[i] > floor_rd_bworst[i]) floor_rd_bworst[i] = floor_rd_below[i];
        if (take) begin
          if (floor_on) begin
            if (floor_rd_wait[i] > floor_rd_worst[i]) floor_rd_worst[i] = floor_rd_wait[i];
            if (contended) begin
              floor_rd_creqs[i]++;
              if (floor_rd_wait[i] > floor_rd_cworst[i]) floor_rd_cworst[i] = floor_rd_wait[i];
            end
          end
          floor_rd_wait[i] = 0;
          floor_rd_last[i] = cycle;
          floor_rd_held[i]++;
        end else if (ask) begin
          floor_rd_wait[i]++;
        end
        if (u_dut.u_mem_port.o_rd_valid[i] && u_dut.u_mem_port.o_rd_last) floor_rd_held[i]--;
        if (floor_on && floor_rd_held[i] > floor_rd_peak[i]) floor_rd_peak[i] = floor_rd_held[i];
      end
      for (int i = 0; i < FLOOR_WR; i++) begin
        bit ask;
        bit take;
        ask  = u_dut.u_mem_port.i_wr_req_valid[i];
        take = ask && u_dut.u_mem_port.o_wr_req_ready[i];
        if (ask && !take && floor_wr_held[i] < FLOOR_WR_FLOOR[i]) floor_wr_below[i]++;
        else floor_wr_below[i] = 0;
        if (floor_on && floor_wr_below[i] > floor_wr_bworst[i]) floor_wr_bworst[i] = floor_wr_below[i];
        if (take) begin
          if (floor_on) begin
            if (floor_wr_wait[i] > floor_wr_worst[i]) floor_wr_worst[i] = floor_wr_wait[i];
            if (contended) begin
              floor_wr_creqs[i]++;
              if (floor_wr_wait[i] > floor_wr_cworst[i]) floor_wr_cworst[i] = floor_wr_wait[i];
            end
          end
          floor_wr_wait[i] = 0;
          floor_wr_last[i] = cycle;
          floor_wr_held[i]++;
        end else if (ask) begin
          floor_wr_wait[i]++;
        end
        if (u_dut.u_mem_port.o_wr_resp_valid[i]) floor_wr_held[i]--;
        if (floor_on && floor_wr_held[i] > floor_wr_peak[i]) floor_wr_peak[i] = floor_wr_held[i];
      end
    end
  end

  // Stall counts along the join path, printed as the measure runs
  localparam int FLOOR_TRACE = 20000;
  localparam int FLOOR_STALLS = 7;
  localparam string FLOOR_STALL_NAME[FLOOR_STALLS] = '{"column ask", "tuple held", "table queue held",
                                                      "table input held", "table credit low",
                                                      "chain full", "result held"};
  longint floor_stall[FLOOR_STALLS];
  longint floor_rd_grants[FLOOR_RD];
  longint floor_wr_grants[FLOOR_WR];
  longint floor_norm_slot[SLOTS];

  always @(posedge clk) begin
    if (rst_n && floor_on) begin
      bit stall[FLOOR_STALLS];
      stall[0] = u_dut.u_mem_port.i_rd_req_valid[mhj_pkg::RD_COL];
      stall[1] = u_dut.tuple_valid && !u_dut.tuple_ready;
      stall[2] = u_dut.dest_valid[mhj_pkg::DEST_TABLE] && !u_dut.dest_ready[mhj_pkg::DEST_TABLE];
      stall[3] = u_dut.ht_in_valid && !u_dut.ht_in_ready;
      stall[4] = !u_dut.u_hash_table.u_out.credit_ok_r;
      stall[5] = !u_dut.u_hash_table.u_chain.alloc_avail_r;
      stall[6] = u_dut.ht_res_valid && !u_dut.ht_res_ready;
      for (int i = 0; i < FLOOR_STALLS; i++) floor_stall[i] += longint'(stall[i]);
      if (stall[2]) floor_norm_slot[u_dut.dest_hdr[mhj_pkg::DEST_TABLE].tag.slot]++;
      for (int i = 0; i < FLOOR_RD; i++)
      floor_rd_grants[i] += longint'(u_dut.u_mem_port.i_rd_req_valid[i] &&
                                     u_dut.u_mem_port.o_rd_req_ready[i]);
      for (int i = 0; i < FLOOR_WR; i++)
      floor_wr_grants[i] += longint'(u_dut.u_mem_port.i_wr_req_valid[i] &&
                                     u_dut.u_mem_port.o_wr_req_ready[i]);
    end
  end

  function automatic void floor_trace(longint start);
    string line;
    line = $sformatf("[%0d] %s: after %0d cycles, grants", cycle, test_name, cycle - start);
    for (int i = 0; i < FLOOR_RD; i++)
    line = {line, $sformatf(" rd %s %0d", FLOOR_RD_NAME[i], floor_rd_grants[i])};
    for (int i = 0; i < FLOOR_WR; i++)
    line = {line, $sformatf(" wr %s %0d", FLOOR_WR_NAME[i], floor_wr_grants[i])};
    line = {line, ", stall cycles"};
    for (int i = 0; i < FLOOR_STALLS; i++)
    line = {line, $sformatf(" %s %0d", FLOOR_STALL_NAME[i], floor_stall[i])};
    line = {line, ", table queue held by slot"};
    foreach (floor_norm_slot[slot]) line = {line, $sformatf(" %0d", floor_norm_slot[slot])};
    $display("%s", line);
  endfunction

  task automatic floor_join_stream(int c);
    floor_running++;
    while (!floor_stop) begin
      submit(c, flat_join_job(c, 2000, 16000));
      while (exp_q[c].size() != 0 && !floor_stop) wait_cycles(50);
    end
    floor_running--;
  endtask

  task automatic floor_part_stream(int c);
    floor_running++;
    while (!floor_stop) begin
      submit(c, iso_part_job(c, 3000, 8000, 16));
      while (exp_q[c].size() != 0 && !floor_stop) wait_cycles(50);
    end
    floor_running--;
  endtask

  task automatic floor_sort_stream(int c);
    floor_running++;
    while (!floor_stop) begin
      sort_submit(c, iso_sort_job(c, FLOOR_SORT_ROWS));
      while (sort_q[c].size() != 0 && !floor_stop) wait_cycles(50);
    end
    floor_running--;
  endtask

  // One round: heavy clients on their contexts, victims on theirs, measured
  // until every victim client has been granted enough while contended
  task automatic floor_round(int walk_ctx, int sort_ctx, int join_ctx, int part_ctx);
    int     victims_rd[$];
    int     victims_wr[$];
    longint start;
    bit     enough;
    bit     walk_ended = 1'b0;
    int     failures = 0;
    floor_clear();
    floor_stall = '{default: 0};
    floor_rd_grants = '{default: 0};
    floor_wr_grants = '{default: 0};
    floor_norm_slot = '{default: 0};
    floor_heavy_chain = walk_ctx >= 0;
    floor_heavy_merge = sort_ctx >= 0;
    if (join_ctx >= 0) begin
      victims_rd.push_back(mhj_pkg::RD_COL);
      victims_wr.push_back(mhj_pkg::WR_RESULT);
    end
    if (part_ctx >= 0) begin
      victims_rd.push_back(mhj_pkg::RD_PART);
      if (join_ctx < 0) victims_wr.push_back(mhj_pkg::WR_RESULT);
    end

    // heavy jobs: a long walk of equal keys and a sort stream
    if (walk_ctx >= 0) begin
      submit(walk_ctx, chain_equal_job(walk_ctx, JT_INNER, FLOOR_WALK_ROWS, 64, 0));
    end
    if (sort_ctx >= 0)
      fork
        floor_sort_stream(sort_ctx);
      join_none
    if (join_ctx >= 0)
      fork
        floor_join_stream(join_ctx);
      join_none
    if (part_ctx >= 0)
      fork
        floor_part_stream(part_ctx);
      join_none

    // measure
    floor_on = 1'b1;
    start = cycle;
    do begin
      wait_cycles(200);
      enough = floor_contended >= FLOOR_MIN_CYCLES;
      foreach (victims_rd[v]) enough &= floor_rd_creqs[victims_rd[v]] >= FLOOR_MIN_REQUESTS;
      foreach (victims_wr[v]) enough &= floor_wr_creqs[victims_wr[v]] >= FLOOR_MIN_REQUESTS;
      walk_ended = walk_ctx >= 0 && exp_q[walk_ctx].size() == 0;
      if ((cycle - start) % FLOOR_TRACE < 200 || enough || walk_ended) floor_trace(start);
    end while (!enough && !walk_ended && cycle - start < FLOOR_TIMEOUT);
    floor_on = 1'b0;

    // waits still open count too
    for (int i = 0; i < FLOOR_RD; i++)
    if (floor_rd_wait[i] > floor_rd_worst[i]) floor_rd_worst[i] = floor_rd_wait[i];
    for (int i = 0; i < FLOOR_WR; i++)
    if (floor_wr_wait[i] > floor_wr_worst[i]) floor_wr_worst[i] = floor_wr_wait[i];

    $display("[%0d] %s: %0d cycles measured, %0d with every heavy client active", cycle,
             test_name, cycle - start, floor_contended);
    for (int i = 0; i < FLOOR_RD; i++) begin
      $display(
          "%s: read client %-9s floor %2d cap %2d: held up to %2d, longest wait %5d cycles, %5d while contended over %0d grants, %3d below its floor",
          test_name, FLOOR_RD_NAME[i], FLOOR_RD_FLOOR[i], FLOOR_RD_CAP[i], floor_rd_peak[i],
          floor_rd_worst[i], floor_rd_cworst[i], floor_rd_creqs[i], floor_rd_bworst[i]);
      if (floor_rd_bworst[i] > FLOOR_ACCEPT_LIMIT || floor_rd_peak[i] > FLOOR_RD_CAP[i]) failures++;
    end
    for (int i = 0; i < FLOOR_WR; i++) begin
      $display(
          "%s: write client %-9s floor %2d cap %2d: held up to %2d, longest wait %5d cycles, %5d while contended over %0d grants, %3d below its floor",
          test_name, FLOOR_WR_NAME[i], FLOOR_WR_FLOOR[i], FLOOR_WR_CAP[i], floor_wr_peak[i],
          floor_wr_worst[i], floor_wr_cworst[i], floor_wr_creqs[i], floor_wr_bworst[i]);
      if (floor_wr_bworst[i] > FLOOR_ACCEPT_LIMIT || floor_wr_peak[i] > FLOOR_WR_CAP[i]) failures++;
    end
    if (walk_ended)
      $fatal(1, "%s: the chain walk ended before the measure", test_name);
    if (!enough)
      $fatal(1, "%s: the victims were not granted %0d times each under contention in %0d cycles",
             test_name, FLOOR_MIN_REQUESTS, FLOOR_TIMEOUT);
    if (failures != 0)
      $fatal(1, "%s: %0d clients waited more than %0d cycles below their floor or held more than their cap",
             test_name, failures, FLOOR_ACCEPT_LIMIT);

    // end the heavy jobs, let the victims' last jobs finish
    floor_stop = 1'b1;
    while (floor_running != 0) wait_cycles(20);
    floor_stop = 1'b0;
    if (walk_ctx >= 0 && exp_q[walk_ctx].size() != 0) begin
      exp_q[walk_ctx][0].result.status = ST_ABORTED;
      exp_q[walk_ctx][0].result.rows_exact = 1'b0;
      exp_q[walk_ctx][0].result.pairs_exact = 1'b0;
      exp_q[walk_ctx][0].allow_ok = 1'b1;
      reg_write(creg(walk_ctx, CTX_CTRL), CTRL_ABORT);
    end
    if (sort_ctx >= 0 && sort_q[sort_ctx].size() != 0) begin
      sort_q[sort_ctx][0].status = ST_ABORTED;
      sort_q[sort_ctx][0].rows_exact = 1'b0;
      sort_q[sort_ctx][0].allow_ok = 1'b1;
      reg_write(creg(sort_ctx, CTX_CTRL), CTRL_ABORT);
    end
    sort_wait_all();
    if (walk_ctx >= 0) reg_write(creg(walk_ctx, CTX_CTRL), CTRL_ENABLE);
    if (sort_ctx >= 0) reg_write(creg(sort_ctx, CTX_CTRL), CTRL_ENABLE);
  endtask

  task automatic test_id_floors();
    iso_scratch();
`ifdef MHJ_SMALL
    ctx_open(1);
    ctx_open(2);
    sort_open(3);
    floor_round(1, -1, 2, -1);
    floor_round(-1, 3, -1, 2);
`else
    ctx_open(1);
    sort_open(2);
    ctx_open(3);
    ctx_open(4);
    floor_round(1, 2, 3, 4);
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
