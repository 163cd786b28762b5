// =============================================================================
// tb_mhj_top_isodiff_abort.svh : abort charges swept over a job's life
// =============================================================================

  // ===========================================================================
  // Sizes and timeline
  // ===========================================================================

  localparam int ISOABORT_STREAM_CTX = 0;
  localparam int ISOABORT_EVENT_CTX = 1;
  localparam int ISOABORT_STEP = 50;
  localparam int ISOABORT_SORT_ROWS = 500;
  localparam int ISOABORT_FANOUT = 8;
  localparam int ISOABORT_MAX_POINTS = 200;
  localparam int ISOABORT_OPEN_AT = 300;
`ifdef MHJ_SMALL
  localparam int ISOABORT_SCALE = 1;
  localparam longint ISOABORT_SORT_EXTRA = 2038;
`else
  localparam int ISOABORT_SCALE = 3;
  localparam longint ISOABORT_SORT_EXTRA = -1;
`endif
  localparam int ISOABORT_JOIN_BUILD = 300 * ISOABORT_SCALE;
  localparam int ISOABORT_JOIN_PROBE = 600 * ISOABORT_SCALE;
  localparam int ISOABORT_PART_BUILD = 200 * ISOABORT_SCALE;
  localparam int ISOABORT_PART_PROBE = 500 * ISOABORT_SCALE;
  localparam int ISOABORT_VICTIM_BUILD = 300 * ISOABORT_SCALE;
  localparam int ISOABORT_VICTIM_PROBE = 1200 * ISOABORT_SCALE;

  // run slots of the differential tasks: A holds the abort
  localparam int ISOABORT_WITH = ISODIFF_RUN_A;
  localparam int ISOABORT_WITHOUT = 1;

  desc_t  isoabort_join;
  desc_t  isoabort_part;
  desc_t  isoabort_victim       [2];
  longint isoabort_doorbell;
  longint isoabort_stream_at = ISOABORT_OPEN_AT;
  longint isoabort_event_at = ISOABORT_OPEN_AT;
  int     isoabort_step = ISOABORT_STEP;
  bit     isoabort_on = 1'b0;
  int     isoabort_plant = 0;

  // AR and AW handshakes of context 0 by address, a write with bit 63 set
  longint isoabort_req_with     [u64_t][$];
  longint isoabort_req_without  [u64_t][$];

  // ===========================================================================
  // Jobs
  // ===========================================================================

  // Left outer join of distinct build keys, partitioned
  function automatic desc_t isoabort_part_job(int c, int build_rows, int probe_rows, int fanout);
    plan_t  plan;
    tuple_t build[    $];
    tuple_t probe[    $];
    bit     used [key_t];
    plan = join_plan(JT_LEFT, CT_UNSIGNED, 8, 1'b0);
    plan.fanout = 16'(fanout);
    chain_unique(plan, build_rows, build, used);
    for (int r = 0; r < probe_rows; r++) begin
      tuple_t tuple;
      int     pick;
      pick = $urandom_range(build.size() - 1);
      if (roll(50)) tuple = build[pick];
      else chain_random_tuple(plan, tuple);
      probe.push_back(tuple);
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  function automatic void isoabort_make_jobs();
    isoabort_join = iso_join_job(ISOABORT_STREAM_CTX, ISOABORT_JOIN_BUILD, ISOABORT_JOIN_PROBE);
    isoabort_part = isoabort_part_job(ISOABORT_STREAM_CTX, ISOABORT_PART_BUILD,
                                      ISOABORT_PART_PROBE, ISOABORT_FANOUT);
    isoabort_victim[0] = iso_sort_job(ISOABORT_EVENT_CTX, ISOABORT_SORT_ROWS);
    isoabort_victim[1] = iso_join_job(ISOABORT_EVENT_CTX, ISOABORT_VICTIM_BUILD,
                                      ISOABORT_VICTIM_PROBE);
  endfunction

  function automatic string isoabort_kind_name(int kind);
    return kind == 0 ? "sort" : "join";
  endfunction

  // ===========================================================================
  // Requests of context 0 by address
  // ===========================================================================

  function automatic bit isoabort_stream_addr(u64_t addr);
    return addr >= region_of(ISOABORT_STREAM_CTX) &&
        addr < region_of(ISOABORT_STREAM_CTX) + REGION_SIZE;
  endfunction

  function automatic void isoabort_note(u64_t key);
    if (isodiff_run_index == ISOABORT_WITH) isoabort_req_with[key].push_back(isodiff_now());
    else isoabort_req_without[key].push_back(isodiff_now());
  endfunction

  always @(posedge clk) begin
    if (isoabort_on && rst_n &&
        (isodiff_run_index == ISOABORT_WITH || isodiff_run_index == ISOABORT_WITHOUT)) begin
      if (axi_arvalid && axi_arready && isoabort_stream_addr(u64_t'(axi_araddr)))
        isoabort_note(u64_t'(axi_araddr));
      if (axi_awvalid && axi_awready && isoabort_stream_addr(u64_t'(axi_awaddr)))
        isoabort_note(u64_t'(axi_awaddr) | (u64_t'(1) << 63));
    end
  end

  typedef struct {
    longint charge;
    u64_t   key;
    longint with_at;
    longint without_at;
    bit     at_least;
    int     judged;
  } isoabort_req_charge_t;

  // Occurrence k of a request address in the run with the abort against
  // occurrence k in the run without it, over the abort's window. A request
  // the run with the abort had not made by its stop is charged to that stop.
  function automatic isoabort_req_charge_t isoabort_req_charge(longint from, longint window_end,
                                                               longint stop_at);
    isoabort_req_charge_t charge;
    charge = '{charge: 0, key: '0, with_at: -1, without_at: -1, at_least: 1'b0, judged: 0};
    foreach (isoabort_req_without[key]) begin
      foreach (isoabort_req_without[key][k]) begin
        longint without_at;
        longint with_at;
        bit     at_least;
        without_at = isoabort_req_without[key][k];
        if (without_at < from || without_at > window_end) continue;
        at_least = !isoabort_req_with.exists(key) || k >= isoabort_req_with[key].size();
        with_at = at_least ? stop_at : isoabort_req_with[key][k];
        charge.judged++;
        if (with_at - without_at > charge.charge) begin
          charge.charge = with_at - without_at;
          charge.key = key;
          charge.with_at = with_at;
          charge.without_at = without_at;
          charge.at_least = at_least;
        end
      end
    end
    return charge;
  endfunction

  function automatic void isoabort_req_show(isoabort_req_charge_t charge);
    string line;
    string bound = "";
    if (charge.at_least) bound = "at least ";
    line = $sformatf("%s: %s: request charge %s%0d", test_name, isodiff_event_name(0), bound,
                     charge.charge);
    if (charge.charge > 0)
      line = {line, $sformatf(" on %s %h (cycle %0d, %0d without the abort)",
                              charge.key[63] ? "AW" : "AR", {1'b0, charge.key[62:0]},
                              charge.with_at, charge.without_at)};
    line = {line, $sformatf(", %0d requests judged", charge.judged)};
    $display("%s", line);
  endfunction

  // ===========================================================================
  // One run
  // ===========================================================================

  // Aborts context 1's job and waits for its completion, unless the run stops
  task automatic isoabort_abort(int kind, output bit go);
    /* verilator no_inline_task */
    if (kind == 0) begin
      if (sort_q[ISOABORT_EVENT_CTX].size() != 1)
        $fatal(1, "%s: %0d sorts queued at the abort", test_name,
               sort_q[ISOABORT_EVENT_CTX].size());
      sort_q[ISOABORT_EVENT_CTX][0].status = ST_ABORTED;
      sort_q[ISOABORT_EVENT_CTX][0].rows_exact = 1'b0;
      sort_q[ISOABORT_EVENT_CTX][0].allow_ok = 1'b1;
    end else begin
      if (exp_q[ISOABORT_EVENT_CTX].size() != 1)
        $fatal(1, "%s: %0d joins queued at the abort", test_name,
               exp_q[ISOABORT_EVENT_CTX].size());
      exp_q[ISOABORT_EVENT_CTX][0].result.status = ST_ABORTED;
      exp_q[ISOABORT_EVENT_CTX][0].result.rows_exact = 1'b0;
      exp_q[ISOABORT_EVENT_CTX][0].result.pairs_exact = 1'b0;
      exp_q[ISOABORT_EVENT_CTX][0].allow_ok = 1'b1;
    end
    isodiff_event(0, 0);
    if (isoabort_plant > 0)
      fork
        isodiff_plant(isoabort_plant);
      join_none
    reg_write(creg(ISOABORT_EVENT_CTX, CTX_CTRL), CTRL_ABORT);
    while ((sort_q[ISOABORT_EVENT_CTX].size() != 0 || exp_q[ISOABORT_EVENT_CTX].size() != 0) &&
           !isodiff_stopped())
      wait_cycles(10);
    go = !isodiff_stopped();
    if (go) reg_write(creg(ISOABORT_EVENT_CTX, CTX_CTRL), CTRL_ENABLE);
  endtask

  // Doorbells of context 0's two joins
  task automatic isoabort_ring_streams(output bit go);
    /* verilator no_inline_task */
    go = 1'b1;
    if (isodiff_now() < isoabort_stream_at) isodiff_until(isoabort_stream_at, "doorbell", go);
    isodiff_watch(ISOABORT_STREAM_CTX, isoabort_join, 1'b0);
    isodiff_watch(ISOABORT_STREAM_CTX, isoabort_part, 1'b0);
    submit(ISOABORT_STREAM_CTX, isoabort_join);
    submit(ISOABORT_STREAM_CTX, isoabort_part);
  endtask

  // Doorbell of context 1's job, at the same cycle in every run
  task automatic isoabort_ring_job(int run, int kind, output bit go);
    /* verilator no_inline_task */
    go = 1'b1;
    if (isodiff_now() < isoabort_event_at) isodiff_until(isoabort_event_at, "doorbell", go);
    mix_submit(ISOABORT_EVENT_CTX, kind == 0 ? KIND_SORT : KIND_JOIN, isoabort_victim[kind]);
    if (run == ISOABORT_WITHOUT) isoabort_doorbell = isodiff_now();
    else if (isodiff_now() != isoabort_doorbell)
      $fatal(1, "%s: doorbell of ctx %0d at cycle %0d, %0d in the run without the abort",
             test_name, ISOABORT_EVENT_CTX, isodiff_now(), isoabort_doorbell);
  endtask

  // Context 0 streams its two joins, and context 1 rings its job right
  // after them. A run with an abort (abort_at >= 0) stops a margin after the
  // abort's window, and the run without it runs every job to its end.
  task automatic isoabort_run(int run, int kind, longint abort_at);
    /* verilator no_inline_task */
    bit go;
    bit busy;

    // reset, then every register as in the other runs
    isodiff_run_index = -1;
    isodiff_reset();
    isodiff_run_index = run;
    isodiff_start = cycle;
    isodiff_skip = -1;
    isodiff_stop_event = abort_at < 0 ? -1 : 0;
    isodiff_stop_cycle = -1;
    isodiff_cpl_count = cpl_writes[ISOABORT_EVENT_CTX];
    isodiff_cpl_at[run].delete();
    isodiff_log[run].delete();
    for (int e = 0; e < ISODIFF_EVENTS; e++) begin
      isodiff_event_at[run][e]  = -1;
      isodiff_event_job[run][e] = -1;
    end
    isodiff_event_job[run][0] = 0;
    if (run == ISOABORT_WITH) isoabort_req_with.delete();
    else isoabort_req_without.delete();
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
    isodiff_poison(isoabort_join);
    isodiff_poison(isoabort_part);
    isodiff_poison(isoabort_victim[kind]);
    iso_scratch();
    ctx_open(ISOABORT_STREAM_CTX);
    mix_open(ISOABORT_EVENT_CTX);

    // context 0's streams and context 1's job, the earlier first
    if (isoabort_stream_at <= isoabort_event_at) begin
      isoabort_ring_streams(go);
      isoabort_ring_job(run, kind, go);
    end else begin
      isoabort_ring_job(run, kind, go);
      isoabort_ring_streams(go);
    end

    // the abort
    if (abort_at >= 0) begin
      isodiff_until(abort_at, "abort", go);
      if (go) isoabort_abort(kind, go);
    end

    // every job completes, unless the run stops first
    busy = 1'b1;
    while (isodiff_now() < ISODIFF_RUN_LIMIT && !isodiff_stopped()) begin
      busy = 1'b0;
      for (int c = 0; c < CTXS; c++) busy |= sort_q[c].size() != 0 || exp_q[c].size() != 0;
      if (!busy) break;
      wait_cycles(50);
    end
    if (busy && abort_at < 0)
      $fatal(1, "%s: run %s still busy at cycle %0d", test_name, isodiff_run_name(run),
             isodiff_now());
    isodiff_stop_at[run] = isodiff_now();
    isodiff_full[run] = !busy;
    isodiff_left_busy = busy;
    isodiff_collect(run);
    if (!busy) isodiff_check_quiet(run);
  endtask

  // ===========================================================================
  // Sweep of one job's abort
  // ===========================================================================

  // A point is judged only where context 0 moves a beat within ISODIFF_TAIL
  // cycles of it in the run without the abort. The spill of the partitioned
  // join shares the scratch region with the sort and is not watched.
  function automatic bit isoabort_stream_moves(longint at);
    for (int j = 0; j < isodiff_stream_count; j++)
      foreach (isodiff_beats[ISOABORT_WITHOUT][j][i])
        if (isodiff_beats[ISOABORT_WITHOUT][j][i] >= at &&
            isodiff_beats[ISOABORT_WITHOUT][j][i] < at + ISODIFF_TAIL)
          return 1'b1;
    return 1'b0;
  endfunction

  // The run without the abort sets the job's span from its doorbell to its
  // completion write. An abort falls every ISOABORT_STEP cycles of that span,
  // and at any extra cycle inside it. +isoabort_at=N makes the one abort at
  // cycle N of the run.
  task automatic isoabort_sweep(int kind, longint extra[$], ref longint worst,
                                ref string worst_name, ref int points, ref int unjudged);
    /* verilator no_inline_task */
    longint done;
    longint at[$];
    longint only = -1;
    longint kind_worst = 0;
    int     idle = 0;
    void'($value$plusargs("isoabort_at=%d", only));
    isodiff_names[0] = {"abort of the ", isoabort_kind_name(kind)};
    isoabort_run(ISOABORT_WITHOUT, kind, -1);
    if (isodiff_cpl_at[ISOABORT_WITHOUT].size() != 1)
      $fatal(1, "%s: ctx %0d wrote %0d completions in the run without the abort", test_name,
             ISOABORT_EVENT_CTX, isodiff_cpl_at[ISOABORT_WITHOUT].size());
    done = isodiff_cpl_at[ISOABORT_WITHOUT][0];
    $display("%s: %s of ctx %0d rung at cycle %0d, completion written at %0d without the abort",
             test_name, isoabort_kind_name(kind), ISOABORT_EVENT_CTX, isoabort_doorbell, done);

    // abort cycles
    if (only >= 0) at.push_back(only);
    else begin
      for (longint t = (isoabort_doorbell / isoabort_step + 1) * isoabort_step; t < done;
           t += isoabort_step)
        if (isoabort_stream_moves(t)) at.push_back(t);
        else idle++;
      foreach (extra[i]) if (extra[i] > isoabort_doorbell && extra[i] < done) at.push_back(extra[i]);
    end
    if (at.size() == 0 || at.size() > ISOABORT_MAX_POINTS)
      $fatal(1, "%s: %0d abort cycles in the span of the %s", test_name, at.size(),
             isoabort_kind_name(kind));

    // one run with each abort against the run without it
    foreach (at[i]) begin
      isodiff_charge_t      charge;
      isoabort_req_charge_t request;
      isodiff_names[0] = $sformatf("abort of the %s at cycle %0d", isoabort_kind_name(kind),
                                   at[i]);
      isoabort_run(ISOABORT_WITH, kind, at[i]);
      isodiff_check_prefix(ISOABORT_WITH, ISOABORT_WITHOUT, 0);
      charge = isodiff_charge(ISOABORT_WITH, ISOABORT_WITHOUT, 0);
      isodiff_show(ISOABORT_WITH, ISOABORT_WITHOUT, 0, charge);
      request = isoabort_req_charge(isodiff_event_at[ISOABORT_WITH][0], charge.window_end,
                                    isodiff_stop_at[ISOABORT_WITH]);
      isoabort_req_show(request);
      if (request.charge > charge.charge) charge.charge = request.charge;
      points++;
      if (charge.judged == 0) unjudged++;
      if (charge.charge > kind_worst) kind_worst = charge.charge;
      if (charge.charge > worst) begin
        worst = charge.charge;
        worst_name = isodiff_event_name(0);
      end
    end
    $display("%s: largest charge of %0d aborts of the %s: %0d (%0d cycles of the step left out, with no beat of ctx %0d near them)",
             test_name, at.size(), isoabort_kind_name(kind), kind_worst, idle,
             ISOABORT_STREAM_CTX);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  // Aborts of a sort of 500 records and of an on-chip join of context 1,
  // each swept over its life, beside context 0's joins
  task automatic test_iso_diff_abort_sweep();
    longint worst = 0;
    string  worst_name = "none";
    int     points = 0;
    int     unjudged = 0;
    string  failures[$];
    string  kinds = "sort,join";
    longint extra[$];
    longint none[$];
    void'($value$plusargs("isodiff_trace=%s", isodiff_trace_prefix));
    void'($value$plusargs("isodiff_trace_from=%d", isodiff_trace_from));
    void'($value$plusargs("isodiff_trace_to=%d", isodiff_trace_to));
    void'($value$plusargs("isoabort_kinds=%s", kinds));
    void'($value$plusargs("isoabort_stream_at=%d", isoabort_stream_at));
    void'($value$plusargs("isoabort_event_at=%d", isoabort_event_at));
    void'($value$plusargs("isoabort_step=%d", isoabort_step));
    void'($value$plusargs("isoabort_plant=%d", isoabort_plant));
    isodiff_ev_ctx = ISOABORT_EVENT_CTX;
    isoabort_on = 1'b1;
    isoabort_make_jobs();
    if (ISOABORT_SORT_EXTRA >= 0) extra.push_back(ISOABORT_SORT_EXTRA);
    for (int kind = 0; kind < 2; kind++) begin
      if (kinds != "sort,join" && kinds != isoabort_kind_name(kind)) continue;
      if (kind == 0) isoabort_sweep(kind, extra, worst, worst_name, points, unjudged);
      else isoabort_sweep(kind, none, worst, worst_name, points, unjudged);
    end
    isodiff_close();
    isoabort_on = 1'b0;
    $display("isolation diff stall=%0d at %s, events=%0d, limit=%0d", worst, worst_name, points,
             ISO_STALL_LIMIT);
    if (unjudged != 0)
      failures.push_back($sformatf("%0d aborts met no beat of another context in their windows",
                                   unjudged));
    if (worst > ISO_STALL_LIMIT)
      failures.push_back($sformatf(
          "%s delayed another context's beat by %0d cycles against the run without it, over %0d",
          worst_name, worst, ISO_STALL_LIMIT));

    // end of test
    sort_wait_all();
    wait_cycles(200);
    sort_check_pages("end of test");
    stream_finish(failures);
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "iso_diff_abort_sweep") begin
      tests_started++;
      test_iso_diff_abort_sweep();
    end
  end
