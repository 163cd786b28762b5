
  // ===========================================================================
  // Timeline and sizes
  // ===========================================================================

  // Cycles are counted from the reset that starts each run
  localparam int ISODIFF_SEED = 32'h1D1F_0001;
  localparam int ISODIFF_WINDOW = 1000;
  localparam int ISODIFF_OPEN_AT = 1500;
  localparam int ISODIFF_COMMIT_AT = 6000;
  localparam int ISODIFF_COMMIT_GAP = 1500;
  localparam int ISODIFF_COMMITS = 6;
  localparam int ISODIFF_ABORT_AT = 18500;
  localparam int ISODIFF_ABORT_GAP = 500;
  localparam int ISODIFF_RUN_LIMIT = 400_000;
  localparam int ISODIFF_RUN_B = 0;
  localparam int ISODIFF_RUN_A = 1;
  localparam int ISODIFF_RUN_PLANT = 2;
  localparam int ISODIFF_RUNS = 3;
`ifdef MHJ_SMALL
  localparam int ISODIFF_JOIN_BUILD = 1000;
  localparam int ISODIFF_JOIN_PROBE = 30000;
  localparam int ISODIFF_ABORT_BUILD = 500;
  localparam int ISODIFF_ABORT_PROBE = 4000;
  localparam bit ISODIFF_WITH_SORT = 1'b0;
  localparam bit ISODIFF_WITH_PART = 1'b0;
  localparam int ISODIFF_PLANT_EVENT = 4;
`else
  localparam int ISODIFF_JOIN_BUILD = 2000;
  localparam int ISODIFF_JOIN_PROBE = 60000;
  localparam int ISODIFF_ABORT_BUILD = 1500;
  localparam int ISODIFF_ABORT_PROBE = 12000;
  localparam bit ISODIFF_WITH_SORT = 1'b1;
  localparam bit ISODIFF_WITH_PART = 1'b1;
  localparam int ISODIFF_PLANT_EVENT = 1;
`endif
  localparam int ISODIFF_SORT_CTX = 2;
  localparam int ISODIFF_PART_CTX = 3;

  // ===========================================================================
  // Run state
  // ===========================================================================

  // Run B leaves the events out, run A applies them, and the plant run
  // repeats run A with the memory model held at one of its events.
  int             isodiff_run_index = -1;
  longint         isodiff_start = 0;
  bit     [ 31:0] isodiff_rng_fold = '0;
  bit     [127:0] isodiff_log              [ISODIFF_RUNS] [   $];
  int             isodiff_handles          [ISODIFF_RUNS] [CTXS] [$];
  longint         isodiff_beats            [ISODIFF_RUNS] [CTXS] [$];
  longint         isodiff_event_at         [ISODIFF_RUNS] [   $];
  string          isodiff_event_name       [           $];

  // fixed in run B, replayed in the others
  longint         isodiff_abort_after      [           2];
  longint         isodiff_second_at = 0;

  // The hold is planted at a commit that is charged within the limit
  // without it: the semi join on the small build, the left join on the
  // large build, whose full outer, semi and anti commits are charged more.
  int             isodiff_plant_cycles = 0;
  int             isodiff_plant_event = 0;

  function automatic longint isodiff_now();
    return cycle - isodiff_start;
  endfunction

  function automatic string isodiff_run_name(int run);
    return run == ISODIFF_RUN_B ? "B" : run == ISODIFF_RUN_A ? "A" : "A with the plant";
  endfunction

  // ===========================================================================
  // Memory model random stream
  // ===========================================================================

  // The memory model draws from the simulator's shared random stream to pick
  // among due reads and responses. Reseeding it from the run's cycle before
  // every edge makes both runs draw the same numbers at the same cycle, so a
  // pick differs only where the model's state differs. The value is folded
  // and printed only to keep the call from being removed as unused.
  always @(negedge clk) begin
    if (isodiff_run_index >= 0) isodiff_rng_fold ^= $urandom(ISODIFF_SEED + 32'(isodiff_now()));
  end

  // ===========================================================================
  // Handshake log up to the first event
  // ===========================================================================

  function automatic bit [31:0] isodiff_fold(bit [DW-1:0] data);
    bit [31:0] fold = '0;
    for (int w = 0; w < DW / 32; w++) fold ^= data[32*w+:32];
    return fold;
  endfunction

  function automatic void isodiff_note(bit [7:0] channel, bit [79:0] fields);
    isodiff_log[isodiff_run_index].push_back({32'(isodiff_now()), channel, 8'b0, fields});
  endfunction

  always @(posedge clk) begin
    if (isodiff_run_index >= 0 && rst_n && isodiff_now() < ISODIFF_COMMIT_AT) begin
      if (axi_arvalid && axi_arready) isodiff_note(8'd0, {2'b0, axi_arid, axi_arlen, axi_araddr});
      if (axi_awvalid && axi_awready) isodiff_note(8'd1, {2'b0, axi_awid, axi_awlen, axi_awaddr});
      if (axi_wvalid && axi_wready) isodiff_note(8'd2, {47'b0, axi_wlast, isodiff_fold(axi_wdata)});
      if (axi_rvalid && axi_rready)
        isodiff_note(8'd3, {
                     2'b0, axi_rid, 5'b0, axi_rlast, axi_rresp, 32'b0, isodiff_fold(axi_rdata)});
      if (axi_bvalid && axi_bready) isodiff_note(8'd4, {2'b0, axi_bid, 6'b0, axi_bresp, 64'b0});
    end
  end

  // Cycle trace of every run (+isodiff_trace=PREFIX, with
  // +isodiff_trace_from=N and +isodiff_trace_to=M in cycles of the run): AXI4
  // handshakes and the state of the shared stages, one line a cycle, in
  // PREFIX_B.txt and PREFIX_A.txt for a side-by-side comparison.
  string  isodiff_trace_prefix = "";
  longint isodiff_trace_from = 0;
  longint isodiff_trace_to = 0;
  int     isodiff_trace_fd = 0;
  int     isodiff_trace_run = -1;

  function automatic string isodiff_trace_line();
    string line;
    line = $sformatf("%0d pk=%0d/%0d sr=%h is=%0d%0d cr=%0d,%0d,%0d ht=%0d%0d/%0d rm=%0d dv=%b",
                     isodiff_now(), u_dut.u_col_reader.pick, u_dut.u_col_reader.pick_slot,
                     u_dut.u_col_reader.u_assembler.slot_ready,
                     u_dut.u_col_reader.u_assembler.issue_valid_r,
                     u_dut.u_col_reader.issue_stall,
                     u_dut.u_col_reader.u_assembler.credit_r[0],
                     u_dut.u_col_reader.u_assembler.credit_r[1],
                     u_dut.u_col_reader.u_assembler.credit_r[2], u_dut.ht_in_valid,
                     u_dut.ht_in_ready, u_dut.ht_in_hdr.tag.slot, u_dut.u_hash_table.room,
                     u_dut.dest_valid);
    line = {line, $sformatf(" rq=%b/%b wq=%b/%b wd=%b/%b", u_dut.rd_req_valid, u_dut.rd_req_ready,
                            u_dut.wr_req_valid, u_dut.wr_req_ready, u_dut.wr_data_valid,
                            u_dut.wr_data_ready)};
    if (axi_arvalid && axi_arready) line = {line, $sformatf(" AR%0d:%h", axi_arid, axi_araddr)};
    if (axi_rvalid && axi_rready) line = {line, $sformatf(" R%0d", axi_rid)};
    if (axi_awvalid && axi_awready) line = {line, $sformatf(" AW%0d:%h", axi_awid, axi_awaddr)};
    if (axi_wvalid && axi_wready) line = {line, " W"};
    if (axi_bvalid && axi_bready) line = {line, $sformatf(" B%0d", axi_bid)};
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (u_dut.slot_state[slot].active || u_dut.slot_state[slot].kill)
        line = {line, $sformatf(" s%0d:%0d%0d", slot, u_dut.slot_state[slot].active,
                                u_dut.slot_state[slot].kill)};
      for (int stage = 0; stage < 6; stage++)
        if (u_dut.iso_hold[stage][slot] != '0)
          line = {line, $sformatf(" h%0d.%0d=%b", stage, slot, u_dut.iso_hold[stage][slot])};
    end
    return line;
  endfunction

  always @(posedge clk) begin
    if (isodiff_trace_prefix != "" && isodiff_run_index >= 0 && rst_n) begin
      if (isodiff_trace_run != isodiff_run_index) begin
        if (isodiff_trace_fd != 0) $fclose(isodiff_trace_fd);
        isodiff_trace_fd = $fopen($sformatf("%s_%s.txt", isodiff_trace_prefix,
                                            isodiff_run_index == ISODIFF_RUN_B ? "B" : "A"), "w");
        isodiff_trace_run = isodiff_run_index;
      end
      if (isodiff_now() >= isodiff_trace_from && isodiff_now() < isodiff_trace_to)
        $fdisplay(isodiff_trace_fd, "%s", isodiff_trace_line());
    end
  end

  task automatic isodiff_check_prefix(int run);
    int count;
    count = isodiff_log[ISODIFF_RUN_B].size() < isodiff_log[run].size() ?
        isodiff_log[ISODIFF_RUN_B].size() : isodiff_log[run].size();
    for (int i = 0; i < count; i++) begin
      if (isodiff_log[ISODIFF_RUN_B][i] != isodiff_log[run][i])
        $fatal(
            1,
            "%s: runs %s and B differ before the first event: handshake %0d is %032h in run %s and %032h in run B (cycle, channel, id, address or data)",
            test_name,
            isodiff_run_name(
                run
            ),
            i,
            isodiff_run_name(
                run
            ),
            isodiff_log[run][i],
            isodiff_log[ISODIFF_RUN_B][i]
        );
    end
    if (isodiff_log[ISODIFF_RUN_B].size() != isodiff_log[run].size())
      $fatal(
          1,
          "%s: runs %s and B differ before the first event: %0d handshakes in %s, %0d in B",
          test_name,
          isodiff_run_name(
              run
          ),
          isodiff_log[run].size(),
          isodiff_run_name(
              run
          ),
          isodiff_log[ISODIFF_RUN_B].size()
      );
    $display(
        "%s: runs %s and B match cycle for cycle before the first event (%0d handshakes in %0d cycles)",
        test_name, isodiff_run_name(run), count, ISODIFF_COMMIT_AT);
  endtask

  // ===========================================================================
  // Streams of the other contexts
  // ===========================================================================

  function automatic void isodiff_stream(int run, int c, string label, u64_t lo, u64_t hi,
                                         bit is_write);
    isodiff_handles[run][c].push_back(iso_add(label, lo, hi, is_write, 1'b0));
  endfunction

  // Column and output ranges of a job, kept as streams of the bus monitor
  function automatic void isodiff_watch(int run, int c, desc_t desc, bit sort_job);
    plan_t plan;
    plan = image.read_plan(desc.plan_addr);
    for (int side = 0; side < (sort_job ? 1 : 2); side++) begin
      u64_t  table_addr;
      u64_t  rows;
      string label;
      table_addr = side == 0 ? desc.build_table : desc.probe_table;
      rows = u64_t'(side == 0 ? desc.build_rows : desc.probe_rows);
      for (int i = 0; i < int'(plan.keys) && i < 4 && rows != 0; i++) begin
        column_ref_t entry;
        entry = image.read_column_ref(table_addr, i);
        label = $sformatf("ctx %0d side %0d column %0d", c, side, i);
        isodiff_stream(run, c, label, entry.data, entry.data + rows * u64_t'(plan.col_width[i]) - 1,
                       1'b0);
        if (entry.valid != 0)
          isodiff_stream(run, c, {label, " bitmap"}, entry.valid, entry.valid + (rows + 7) / 8 - 1,
                         1'b0);
      end
    end
    if (desc.out_size != 0)
      isodiff_stream(run, c, $sformatf("ctx %0d output", c), desc.out_addr,
                     desc.out_addr + desc.out_size - 1, 1'b1);
  endfunction

  // Beats of each context in time order, in cycles of the run
  function automatic void isodiff_collect(int run);
    for (int c = 0; c < CTXS; c++) begin
      isodiff_beats[run][c].delete();
      for (int h = 0; h < isodiff_handles[run][c].size(); h++) begin
        int s;
        s = isodiff_handles[run][c][h];
        for (int i = 0; i < iso_beats[s].size(); i++)
        isodiff_beats[run][c].push_back(iso_beats[s][i] - isodiff_start);
      end
      isodiff_beats[run][c].sort();
    end
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================

  desc_t isodiff_commit_job[ISODIFF_COMMITS];
  desc_t isodiff_abort_job [              2];
  desc_t isodiff_join_job;
  desc_t isodiff_sort_job;
  desc_t isodiff_part_job;

  function automatic void isodiff_make_jobs();
    for (int n = 0; n < ISODIFF_COMMITS; n++) begin
      gen_t g;
      g = gen_default(random_join_plan(8'(n % 6)), 0, 0);
      isodiff_commit_job[n] = jobs.make_join(0, g);
    end
    for (int k = 0; k < 2; k++)
    isodiff_abort_job[k] = iso_join_job(0, ISODIFF_ABORT_BUILD, ISODIFF_ABORT_PROBE);
    isodiff_join_job = iso_join_job(1, ISODIFF_JOIN_BUILD, ISODIFF_JOIN_PROBE);
    if (ISODIFF_WITH_SORT) isodiff_sort_job = iso_sort_job(ISODIFF_SORT_CTX, ISO_SORT_ROWS);
    if (ISODIFF_WITH_PART)
      isodiff_part_job = iso_part_job(
          ISODIFF_PART_CTX, ISO_PART_STREAM_BUILD, ISO_PART_STREAM_PROBE, ISO_PART_STREAM_FANOUT
      );
  endfunction

  function automatic void isodiff_poison(desc_t desc);
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
  endfunction

  // ===========================================================================
  // One run
  // ===========================================================================

  task automatic isodiff_wait(longint at, string what);
    if (isodiff_now() > at)
      $fatal(
          1,
          "%s: %s due at cycle %0d of the run, reached at %0d",
          test_name,
          what,
          at,
          isodiff_now()
      );
    while (isodiff_now() < at) @(posedge clk);
  endtask

  // Holds every channel of the memory model
  task automatic isodiff_plant(int cycles);
    u_mem.set_ready(0);
    $display("[%0d] %s: memory model held for %0d cycles", cycle, test_name, cycles);
    repeat (cycles) @(posedge clk);
    u_mem.set_ready(100);
  endtask

  task automatic isodiff_event(string what);
    if (isodiff_run_index == ISODIFF_RUN_PLANT &&
        isodiff_event_at[ISODIFF_RUN_PLANT].size() == isodiff_plant_event)
      fork
        isodiff_plant(isodiff_plant_cycles);
      join_none
    isodiff_event_at[isodiff_run_index].push_back(isodiff_now());
    if (isodiff_run_index == ISODIFF_RUN_A) isodiff_event_name.push_back(what);
  endtask

  // Aborts the running job of context 0 inside the phase of the given column
  task automatic isodiff_abort(string what, int column);
    longint at;
    int     seen;
    if (exp_q[0].size() != 1)
      $fatal(
          1, "%s: abort %s: %0d jobs queued on ctx 0, expected 1", test_name, what, exp_q[0].size()
      );
    exp_q[0][0].result.status = ST_ABORTED;
    exp_q[0][0].result.rows_exact = 1'b0;
    exp_q[0][0].result.pairs_exact = 1'b0;
    exp_q[0][0].allow_ok = 1'b1;
    at = cycle;
    isodiff_event({"abort ", what});
    reg_write(creg(0, CTX_CTRL), CTRL_ABORT);
    seen = iso_seen_before(column, at);
    if (seen == 0 || seen >= iso_total(column))
      $fatal(
          1,
          "%s: abort %s fell outside the phase: %0d of %0d column beats read",
          test_name,
          what,
          seen,
          iso_total(
              column
          )
      );
    while (exp_q[0].size() != 0) wait_cycles(10);
    reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
  endtask

  // Middle of a column's reads, in cycles after the job's doorbell
  function automatic longint isodiff_middle(int column, longint doorbell);
    if (iso_beats[column].size() == 0)
      $fatal(1, "%s: column %s was never read in run B", test_name, iso_label[column]);
    return (iso_beats[column][0] + iso_beats[column][$]) / 2 - isodiff_start - doorbell;
  endfunction

  task automatic isodiff_run(int run);
    bit     events;
    longint doorbell;
    int     column;
    events = run != ISODIFF_RUN_B;

    // reset, then every register as in the other runs
    stop_collectors();
    u_host.flush();
    while (!u_mem.idle()) @(posedge clk);
    @(posedge clk);
    isodiff_run_index = run;
    isodiff_start = cycle;
    rst_n <= 1'b0;
    wait_cycles(8);
    rst_n <= 1'b1;
    u_mem.set_latency(200, 200);
    u_mem.set_ready(100);
    u_mem.interleave_pct = 0;
    u_mem.in_order = 1'b1;
    for (int c = 0; c < CTXS; c++) begin
      exp_q[c].delete();
      sort_q[c].delete();
    end
    isodiff_poison(isodiff_join_job);
    if (ISODIFF_WITH_SORT) isodiff_poison(isodiff_sort_job);
    if (ISODIFF_WITH_PART) isodiff_poison(isodiff_part_job);
    foreach (isodiff_commit_job[n]) isodiff_poison(isodiff_commit_job[n]);
    foreach (isodiff_abort_job[k]) isodiff_poison(isodiff_abort_job[k]);
    iso_scratch();
    ctx_open(0);
    ctx_open(1);
    if (ISODIFF_WITH_SORT) sort_open(ISODIFF_SORT_CTX);
    if (ISODIFF_WITH_PART) ctx_open(ISODIFF_PART_CTX);

    // the other contexts
    isodiff_wait(ISODIFF_OPEN_AT, "first doorbell");
    isodiff_watch(run, 1, isodiff_join_job, 1'b0);
    submit(1, isodiff_join_job);
    if (ISODIFF_WITH_SORT) begin
      isodiff_watch(run, ISODIFF_SORT_CTX, isodiff_sort_job, 1'b1);
      sort_submit(ISODIFF_SORT_CTX, isodiff_sort_job);
    end
    if (ISODIFF_WITH_PART) begin
      isodiff_watch(run, ISODIFF_PART_CTX, isodiff_part_job, 1'b0);
      submit(ISODIFF_PART_CTX, isodiff_part_job);
    end

    // commits of short jobs on context 0
    for (int n = 0; n < ISODIFF_COMMITS; n++) begin
      isodiff_wait(ISODIFF_COMMIT_AT + n * ISODIFF_COMMIT_GAP, "commit");
      if (!events) continue;
      isodiff_event($sformatf("commit %0d", n));
      submit(0, isodiff_commit_job[n]);
    end

    // a job aborted in build, then one aborted in probe
    for (int k = 0; k < 2; k++) begin
      doorbell = k == 0 ? longint'(ISODIFF_ABORT_AT) : isodiff_second_at;
      isodiff_wait(doorbell, "abort job");
      column = iso_add_column(
          $sformatf(
              "ctx 0 abort job %0d %s", k, k == 0 ? "build" : "probe"
          ),
          isodiff_abort_job[k],
          k == 1,
          1'b0
      );
      submit(0, isodiff_abort_job[k]);
      if (events) begin
        isodiff_wait(doorbell + isodiff_abort_after[k], "abort");
        isodiff_abort(k == 0 ? "in build" : "in probe", column);
      end else begin
        while (exp_q[0].size() != 0) @(posedge clk);
        isodiff_abort_after[k] = isodiff_middle(column, doorbell);
        if (k == 0) isodiff_second_at = (isodiff_now() + ISODIFF_ABORT_GAP + 99) / 100 * 100;
      end
    end

    // every job of the run completes and is checked
    while (isodiff_now() < ISODIFF_RUN_LIMIT) begin
      bit busy = 1'b0;
      for (int c = 0; c < CTXS; c++) busy |= sort_q[c].size() != 0 || exp_q[c].size() != 0;
      if (!busy) break;
      wait_cycles(50);
    end
    isodiff_collect(run);
    $display("[%0d] %s: run %s ends at cycle %0d of the run (random fold %08h)", cycle, test_name,
             isodiff_run_name(run), isodiff_now(), isodiff_rng_fold);
  endtask

  // ===========================================================================
  // Differential stall
  // ===========================================================================

  // The k-th beat of a context in a run with events is compared with its
  // k-th beat in run B. An event is charged with the rise of that delay from
  // the context's last beat before the event to its largest delay up to the
  // next event, both in cycles of the run with events, because an event can
  // move only later beats of that run. A delay left by an earlier event is
  // then not charged again, and every rise after the first event is charged
  // to the event before it.
  typedef struct {
    longint rise;
    int     ctx;
    longint entry;
    longint peak;
    longint peak_after;
    int     beats;
  } isodiff_charge_t;

  function automatic isodiff_charge_t isodiff_charge(int run, int e);
    isodiff_charge_t charge;
    longint          from;
    longint          to;
    charge.rise = 0;
    charge.ctx = -1;
    charge.entry = 0;
    charge.peak = 0;
    charge.peak_after = -1;
    charge.beats = 0;
    from = isodiff_event_at[run][e];
    to = e + 1 < isodiff_event_at[run].size() ? isodiff_event_at[run][e+1] : longint'(1) <<< 62;
    for (int c = 1; c < CTXS; c++) begin
      int     count;
      int     beats = 0;
      longint entry = 0;
      longint peak = 0;
      longint peak_after = -1;
      count = isodiff_beats[ISODIFF_RUN_B][c].size() < isodiff_beats[run][c].size() ?
          isodiff_beats[ISODIFF_RUN_B][c].size() : isodiff_beats[run][c].size();
      for (int k = 0; k < count; k++) begin
        longint at;
        longint delay;
        at = isodiff_beats[run][c][k];
        delay = at - isodiff_beats[ISODIFF_RUN_B][c][k];
        if (at >= to) break;
        if (at < from) begin
          entry = delay;
          continue;
        end
        beats++;
        if (beats == 1 || delay > peak) begin
          peak = delay;
          peak_after = at - from;
        end
      end
      if (beats == 0) continue;
      if (charge.ctx < 0 || peak - entry > charge.rise) begin
        charge.rise = peak - entry;
        charge.ctx = c;
        charge.entry = entry;
        charge.peak = peak;
        charge.peak_after = peak_after;
      end
      charge.beats += beats;
    end
    return charge;
  endfunction

  function automatic void isodiff_show_charge(int run, int e, isodiff_charge_t charge);
    if (charge.ctx < 0)
      $display(
          "%s: run %s: %s at cycle %0d: no other context's beat before the next event",
          test_name,
          isodiff_run_name(
              run
          ),
          isodiff_event_name[e],
          isodiff_event_at[run][e]
      );
    else
      $display(
          "%s: run %s: %s at cycle %0d: charged %0d on ctx %0d, delay from %0d to %0d at %0d cycles after the event, %0d beats before the next event",
          test_name,
          isodiff_run_name(
              run
          ),
          isodiff_event_name[e],
          isodiff_event_at[run][e],
          charge.rise,
          charge.ctx,
          charge.entry,
          charge.peak,
          charge.peak_after,
          charge.beats
      );
  endfunction

  // Beats of each context, the largest delay carried over every earlier
  // event, and equal beats before the first event
  function automatic int isodiff_summary(int run, output longint carried);
    longint last_event;
    int     measured = 0;
    carried = 0;
    last_event = isodiff_event_at[run][$];
    for (int c = 1; c < CTXS; c++) begin
      int     count;
      int     after = 0;
      longint worst = 0;
      longint worst_at = -1;
      longint ahead = 0;
      if (isodiff_beats[ISODIFF_RUN_B][c].size() == 0 && isodiff_beats[run][c].size() == 0)
        continue;
      count = isodiff_beats[ISODIFF_RUN_B][c].size() < isodiff_beats[run][c].size() ?
          isodiff_beats[ISODIFF_RUN_B][c].size() : isodiff_beats[run][c].size();
      for (int k = 0; k < count; k++) begin
        longint a;
        longint b;
        longint delay;
        a = isodiff_beats[run][c][k];
        b = isodiff_beats[ISODIFF_RUN_B][c][k];
        delay = a - b;
        if (a < ISODIFF_COMMIT_AT && b < ISODIFF_COMMIT_AT) begin
          if (delay != 0)
            $fatal(
                1,
                "%s: runs %s and B differ before the first event: ctx %0d beat %0d at %0d and %0d",
                test_name,
                isodiff_run_name(
                    run
                ),
                c,
                k,
                a,
                b
            );
          continue;
        end
        after++;
        if (delay > worst) begin
          worst = delay;
          worst_at = b;
        end
        if (delay < ahead) ahead = delay;
      end
      $display(
          "%s: run %s: ctx %0d: %0d beats, %0d in run B, %0d after the first event, last at %0d; largest delay carried %0d (run B cycle %0d), furthest ahead %0d",
          test_name, isodiff_run_name(run), c, isodiff_beats[run][c].size(),
          isodiff_beats[ISODIFF_RUN_B][c].size(), after,
          isodiff_beats[ISODIFF_RUN_B][c].size() != 0 ? isodiff_beats[ISODIFF_RUN_B][c][$] : -1,
          worst, worst_at, -ahead);
      if (isodiff_beats[ISODIFF_RUN_B][c].size() != isodiff_beats[run][c].size())
        $display(
            "%s: ctx %0d moved a different number of beats in runs %s and B",
            test_name,
            c,
            isodiff_run_name(
                run
            )
        );
      if (isodiff_beats[ISODIFF_RUN_B][c].size() != 0 &&
          isodiff_beats[ISODIFF_RUN_B][c][$] < last_event + ISODIFF_WINDOW)
        $display(
            "%s: ctx %0d stopped streaming before the window of the last event closed", test_name, c
        );
      measured += after;
      if (worst > carried) carried = worst;
    end
    return measured;
  endfunction

  task automatic isodiff_judge();
    longint stall = 0;
    string  stall_event = "";
    longint carried;
    if (isodiff_summary(ISODIFF_RUN_A, carried) == 0)
      $fatal(1, "%s: no other context moved a beat after the first event", test_name);
    for (int e = 0; e < isodiff_event_at[ISODIFF_RUN_A].size(); e++) begin
      isodiff_charge_t charge;
      charge = isodiff_charge(ISODIFF_RUN_A, e);
      isodiff_show_charge(ISODIFF_RUN_A, e, charge);
      if (charge.ctx >= 0 && (stall_event == "" || charge.rise > stall)) begin
        stall = charge.rise;
        stall_event = isodiff_event_name[e];
      end
    end
    $display("isolation diff stall=%0d carried=%0d events=%0d", stall, carried,
             isodiff_event_at[ISODIFF_RUN_A].size());
    if (stall > ISO_STALL_LIMIT)
      $fatal(
          1,
          "%s: %s delayed another context's beats by %0d cycles against run B, over %0d",
          test_name,
          stall_event,
          stall,
          ISO_STALL_LIMIT
      );
  endtask

  // ===========================================================================
  // Planted hold
  // ===========================================================================

  // The plant run must match run A on every beat before the planted event,
  // charge that event with no more than the limit in run A, and charge it
  // with more than the limit in the plant run.
  task automatic isodiff_judge_plant();
    isodiff_charge_t own;
    isodiff_charge_t planted;
    longint          at;
    longint          carried;
    if (isodiff_plant_cycles <= 0 || isodiff_plant_event >= isodiff_event_at[ISODIFF_RUN_A].size())
      $fatal(
          1,
          "%s: no hold planted (%0d cycles at event %0d of %0d)",
          test_name,
          isodiff_plant_cycles,
          isodiff_plant_event,
          isodiff_event_at[ISODIFF_RUN_A].size()
      );
    for (int e = 0; e < isodiff_event_at[ISODIFF_RUN_A].size(); e++)
      if (e >= isodiff_event_at[ISODIFF_RUN_PLANT].size() ||
          isodiff_event_at[ISODIFF_RUN_PLANT][e] != isodiff_event_at[ISODIFF_RUN_A][e])
        $fatal(
            1,
            "%s: %s fell on different cycles in run A and the plant run",
            test_name,
            isodiff_event_name[e]
        );
    at = isodiff_event_at[ISODIFF_RUN_A][isodiff_plant_event];
    for (int c = 1; c < CTXS; c++) begin
      for (int k = 0; k < isodiff_beats[ISODIFF_RUN_A][c].size(); k++) begin
        if (isodiff_beats[ISODIFF_RUN_A][c][k] >= at) break;
        if (k >= isodiff_beats[ISODIFF_RUN_PLANT][c].size() ||
            isodiff_beats[ISODIFF_RUN_PLANT][c][k] != isodiff_beats[ISODIFF_RUN_A][c][k])
          $fatal(
              1,
              "%s: ctx %0d beat %0d differs between run A and the plant run before the hold",
              test_name,
              c,
              k
          );
      end
    end

    void'(isodiff_summary(ISODIFF_RUN_A, carried));
    void'(isodiff_summary(ISODIFF_RUN_PLANT, carried));
    for (int e = 0; e < isodiff_event_at[ISODIFF_RUN_A].size(); e++) begin
      isodiff_show_charge(ISODIFF_RUN_A, e, isodiff_charge(ISODIFF_RUN_A, e));
      isodiff_show_charge(ISODIFF_RUN_PLANT, e, isodiff_charge(ISODIFF_RUN_PLANT, e));
    end
    own = isodiff_charge(ISODIFF_RUN_A, isodiff_plant_event);
    planted = isodiff_charge(ISODIFF_RUN_PLANT, isodiff_plant_event);
    $display("isolation diff plant=%0d at %s: charged %0d without the hold, %0d with it",
             isodiff_plant_cycles, isodiff_event_name[isodiff_plant_event], own.rise, planted.rise);
    if (own.ctx < 0 || planted.ctx < 0)
      $fatal(
          1,
          "%s: no other context moved a beat between %s and the next event",
          test_name,
          isodiff_event_name[isodiff_plant_event]
      );
    if (own.rise > ISO_STALL_LIMIT)
      $fatal(
          1,
          "%s: %s is charged %0d cycles without the hold, over %0d, so the hold cannot be told apart",
          test_name,
          isodiff_event_name[isodiff_plant_event],
          own.rise,
          ISO_STALL_LIMIT
      );
    if (planted.rise <= ISO_STALL_LIMIT)
      $fatal(
          1,
          "%s: a hold of %0d cycles at %s is charged %0d cycles, not over %0d",
          test_name,
          isodiff_plant_cycles,
          isodiff_event_name[isodiff_plant_event],
          planted.rise,
          ISO_STALL_LIMIT
      );
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_iso_diff(bit plant);
    if (plant) begin
      isodiff_plant_cycles = ISO_PLANT_CYCLES;
      isodiff_plant_event  = ISODIFF_PLANT_EVENT;
      void'($value$plusargs("isodiff_plant=%d", isodiff_plant_cycles));
      void'($value$plusargs("isodiff_plant_event=%d", isodiff_plant_event));
    end
    void'($value$plusargs("isodiff_trace=%s", isodiff_trace_prefix));
    void'($value$plusargs("isodiff_trace_from=%d", isodiff_trace_from));
    void'($value$plusargs("isodiff_trace_to=%d", isodiff_trace_to));
    isodiff_make_jobs();
    isodiff_run(ISODIFF_RUN_B);
    isodiff_run(ISODIFF_RUN_A);
    if (plant) isodiff_run(ISODIFF_RUN_PLANT);
    isodiff_run_index = -1;
    isodiff_check_prefix(ISODIFF_RUN_A);
    if (plant) isodiff_check_prefix(ISODIFF_RUN_PLANT);
    if (plant) begin
      isodiff_judge_plant();
    end else begin
      iso_hold_judge("run A of the differential test");
      isodiff_judge();
    end
    sort_finish_any();
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "iso_diff" || test_name == "iso_diff_plant") begin
      tests_started++;
      test_iso_diff(test_name == "iso_diff_plant");
    end
  end
