// =============================================================================
// tb_mhj_top_isodiff.svh : isolation of each event against a run without it
// =============================================================================

  // ===========================================================================
  // Timeline and sizes
  // ===========================================================================

  // Cycles are counted from the reset that starts each run
  localparam int ISODIFF_SEED = 32'h1D1F_0001;
  localparam int ISODIFF_OPEN_AT = 1500;
  localparam int ISODIFF_COMMIT_AT = 6000;
  localparam int ISODIFF_COMMIT_GAP = 1500;
  localparam int ISODIFF_COMMITS = 6;
  localparam int ISODIFF_ABORT_AT = 18500;
  localparam int ISODIFF_ABORT_GAP = 500;
  localparam int ISODIFF_RUN_LIMIT = 400_000;
  localparam int ISODIFF_TAIL = 500;
  localparam int ISODIFF_MARGIN = 500;
  localparam int ISODIFF_STREAMS = 16;

  // events: the commits, then the aborts in build and in probe
  localparam int ISODIFF_EVENTS = ISODIFF_COMMITS + 2;
  localparam int ISODIFF_EV_BUILD = ISODIFF_COMMITS;
  localparam int ISODIFF_EV_PROBE = ISODIFF_COMMITS + 1;

  // runs: A, one without each event, and A with the plant
  localparam int ISODIFF_RUN_A = 0;
  localparam int ISODIFF_RUN_PLANT = ISODIFF_EVENTS + 1;
  localparam int ISODIFF_RUNS = ISODIFF_EVENTS + 2;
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

  function automatic int isodiff_without(int event_index);
    return 1 + event_index;
  endfunction

  // Events of context 0 unless a test names them and their context
  int    isodiff_ev_ctx = 0;
  string isodiff_names[ISODIFF_EVENTS];

  function automatic string isodiff_event_name(int event_index);
    if (isodiff_names[event_index] != "") return isodiff_names[event_index];
    if (event_index < ISODIFF_COMMITS) return $sformatf("commit %0d", event_index);
    return event_index == ISODIFF_EV_BUILD ? "abort in build" : "abort in probe";
  endfunction

  function automatic string isodiff_run_name(int run);
    if (run == ISODIFF_RUN_A) return "A";
    if (run == ISODIFF_RUN_PLANT) return "A with the plant";
    return {"A without ", isodiff_event_name(run - 1)};
  endfunction

  function automatic string isodiff_run_file(int run);
    if (run == ISODIFF_RUN_A) return "A";
    if (run == ISODIFF_RUN_PLANT) return "P";
    return $sformatf("A-%0d", run - 1);
  endfunction

  // ===========================================================================
  // Run state
  // ===========================================================================

  int             isodiff_run_index = -1;
  longint         isodiff_start = 0;
  bit     [ 31:0] isodiff_rng_fold = '0;
  bit     [127:0] isodiff_log              [ISODIFF_RUNS] [  $];
  longint         isodiff_log_until = 0;
  longint         isodiff_beats            [ISODIFF_RUNS] [ISODIFF_STREAMS] [$];
  longint         isodiff_event_at         [ISODIFF_RUNS] [ISODIFF_EVENTS];
  int             isodiff_event_job        [ISODIFF_RUNS] [ISODIFF_EVENTS];
  longint         isodiff_cpl_at           [ISODIFF_RUNS] [  $];
  longint         isodiff_stop_at          [ISODIFF_RUNS];
  bit             isodiff_full             [ISODIFF_RUNS];
  bit             isodiff_left_busy = 1'b0;

  // settings of the current run
  int             isodiff_skip = -1;
  int             isodiff_stop_event = -1;
  longint         isodiff_stop_cycle = -1;
  int             isodiff_jobs0 = 0;
  int             isodiff_cpl_count = 0;

  // streams of the other contexts, in the same order in every run
  int             isodiff_handles          [  $];
  int             isodiff_stream_count = 0;
  int             isodiff_stream_seen = 0;
  int             isodiff_stream_ctx       [ISODIFF_STREAMS];
  string          isodiff_stream_label     [ISODIFF_STREAMS];

  // abort cycles, each set by the run that leaves out that abort
  longint         isodiff_abort_after      [2];
  longint         isodiff_second_at = 0;
  bit             isodiff_calibrated       [2] = '{1'b0, 1'b0};

  int             isodiff_plant_cycles = 0;
  int             isodiff_plant_event = 0;

  function automatic longint isodiff_now();
    return cycle - isodiff_start;
  endfunction

  function automatic bit isodiff_stopped();
    return isodiff_stop_cycle >= 0 && isodiff_now() >= isodiff_stop_cycle;
  endfunction

  // Cycle of an event in every run that applies it, or -1 while not known
  function automatic longint isodiff_planned(int event_index);
    if (event_index < ISODIFF_COMMITS) return ISODIFF_COMMIT_AT + event_index * ISODIFF_COMMIT_GAP;
    if (!isodiff_calibrated[event_index-ISODIFF_EV_BUILD]) return -1;
    if (event_index == ISODIFF_EV_BUILD) return ISODIFF_ABORT_AT + isodiff_abort_after[0];
    return isodiff_second_at + isodiff_abort_after[1];
  endfunction

  // Completion write of the event's job in a run that applies it, or -1
  function automatic longint isodiff_end(int run, int event_index);
    int job;
    job = isodiff_event_job[run][event_index];
    if (job < 0 || job >= isodiff_cpl_at[run].size()) return -1;
    return isodiff_cpl_at[run][job];
  endfunction

  // ===========================================================================
  // Memory model random stream
  // ===========================================================================

  // The memory model draws from the simulator's shared random stream to pick
  // among due reads and responses. Reseeding it from the run's cycle before
  // every edge makes every run draw the same numbers at the same cycle, so a
  // pick differs only where the model's state differs. The value is folded
  // and printed only to keep the call from being removed as unused.
  always @(negedge clk) begin
    if (isodiff_run_index >= 0) isodiff_rng_fold ^= $urandom(ISODIFF_SEED + 32'(isodiff_now()));
  end

  // ===========================================================================
  // Completion writes of the event context
  // ===========================================================================

  // A run with a stop event ends its window's margin after that event's job
  // has written its completion.
  always @(posedge clk) begin
    if (isodiff_run_index >= 0 && rst_n) begin
      while (isodiff_cpl_count < cpl_writes[isodiff_ev_ctx]) begin
        isodiff_cpl_count++;
        isodiff_cpl_at[isodiff_run_index].push_back(isodiff_now());
      end
      if (isodiff_stop_event >= 0 && isodiff_stop_cycle < 0 &&
          isodiff_end(isodiff_run_index, isodiff_stop_event) >= 0)
        isodiff_stop_cycle = isodiff_end(isodiff_run_index, isodiff_stop_event) + ISODIFF_TAIL +
            ISODIFF_MARGIN;
    end
  end

  // ===========================================================================
  // Handshake log up to the compared event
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
    if (isodiff_run_index >= 0 && rst_n && isodiff_now() < isodiff_log_until) begin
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
  // PREFIX_A.txt, PREFIX_A-K.txt for the run without event K and PREFIX_P.txt
  // for the plant run.
  string  isodiff_trace_prefix = "";
  longint isodiff_trace_from = 0;
  longint isodiff_trace_to = 0;
  int     isodiff_trace_fd = 0;
  int     isodiff_trace_run = -1;

  function automatic string isodiff_trace_line();
    string line;
    line = $sformatf("%0d pk=%0d/%0d sr=%h is=%0d%0d cr=%h,%h,%h ht=%0d%0d/%0d rm=%0d dv=%b",
                     isodiff_now(), u_dut.u_col_reader.pick, u_dut.u_col_reader.pick_slot,
                     u_dut.u_col_reader.u_assembler.slot_ready,
                     u_dut.u_col_reader.u_assembler.issue_valid_r,
                     u_dut.u_col_reader.issue_stall,
                     u_dut.u_col_reader.u_assembler.credit_ok[0],
                     u_dut.u_col_reader.u_assembler.credit_ok[1],
                     u_dut.u_col_reader.u_assembler.credit_ok[2], u_dut.ht_in_valid,
                     u_dut.ht_in_ready, u_dut.ht_in_hdr.tag.slot, u_dut.u_hash_table.room,
                     u_dut.dest_valid);
    line = {line, $sformatf(" rq=%b/%b wq=%b/%b wd=%b/%b", u_dut.rd_req_valid, u_dut.rd_req_ready,
                            u_dut.wr_req_valid, u_dut.wr_req_ready, u_dut.wr_data_valid,
                            u_dut.wr_data_ready)};
    line = {line, $sformatf(" sc=%b%b ho=%0d%0d/%0d mx=%0d%0d/%0d", u_dut.u_hash_table.scan_valid[0],
                            u_dut.u_hash_table.scan_claim_r, u_dut.ht_res_valid,
                            u_dut.ht_res_ready, u_dut.ht_res_hdr.tag.slot, u_dut.res_valid,
                            u_dut.res_ready, u_dut.res_hdr.tag.slot)};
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
                                            isodiff_run_file(isodiff_run_index)), "w");
        isodiff_trace_run = isodiff_run_index;
      end
      if (isodiff_now() >= isodiff_trace_from && isodiff_now() < isodiff_trace_to)
        $fdisplay(isodiff_trace_fd, "%s", isodiff_trace_line());
    end
  end

  // The run without an event must repeat every handshake of the run with it
  // up to the event's cycle.
  task automatic isodiff_check_prefix(int with_run, int without_run, int event_index);
    /* verilator no_inline_task */
    longint at;
    int     count_with = 0;
    int     count_without = 0;
    at = isodiff_event_at[with_run][event_index];
    for (int i = 0; i < isodiff_log[with_run].size(); i++)
      if (longint'(isodiff_log[with_run][i][127:96]) < at) count_with++;
    for (int i = 0; i < isodiff_log[without_run].size(); i++)
      if (longint'(isodiff_log[without_run][i][127:96]) < at) count_without++;
    for (int i = 0; i < count_with && i < count_without; i++) begin
      if (isodiff_log[with_run][i] != isodiff_log[without_run][i])
        $fatal(1,
               "%s: runs %s and %s differ before %s: handshake %0d is %032h and %032h (cycle, channel, id, address or data)",
               test_name, isodiff_run_name(with_run), isodiff_run_name(without_run),
               isodiff_event_name(event_index), i, isodiff_log[with_run][i],
               isodiff_log[without_run][i]);
    end
    if (count_with != count_without)
      $fatal(1, "%s: runs %s and %s differ before %s: %0d and %0d handshakes", test_name,
             isodiff_run_name(with_run), isodiff_run_name(without_run),
             isodiff_event_name(event_index), count_with, count_without);
    for (int e = 0; e < ISODIFF_EVENTS; e++) begin
      if (e == event_index || isodiff_event_at[without_run][e] < 0) continue;
      if (isodiff_event_at[without_run][e] != isodiff_event_at[with_run][e])
        $fatal(1, "%s: %s fell at cycle %0d in run %s and %0d in run %s", test_name,
               isodiff_event_name(e), isodiff_event_at[with_run][e], isodiff_run_name(with_run),
               isodiff_event_at[without_run][e], isodiff_run_name(without_run));
    end
    $display("%s: runs %s and %s match cycle for cycle before %s (%0d handshakes in %0d cycles)",
             test_name, isodiff_run_name(with_run), isodiff_run_name(without_run),
             isodiff_event_name(event_index), count_with, at);
  endtask

  // ===========================================================================
  // Streams of the other contexts
  // ===========================================================================

  function automatic void isodiff_stream(int c, string label, u64_t lo, u64_t hi, bit is_write);
    int index;
    index = isodiff_stream_seen++;
    isodiff_handles.push_back(iso_add(label, lo, hi, is_write, 1'b0));
    if (index == isodiff_stream_count) begin
      if (index == ISODIFF_STREAMS)
        $fatal(1, "%s: more than %0d streams", test_name, ISODIFF_STREAMS);
      isodiff_stream_ctx[index] = c;
      isodiff_stream_label[index] = label;
      isodiff_stream_count++;
    end else if (isodiff_stream_label[index] != label) begin
      $fatal(1, "%s: stream %0d is %s in this run and %s in the first", test_name, index, label,
             isodiff_stream_label[index]);
    end
  endfunction

  // Column and output ranges of a job, kept as streams of the bus monitor
  function automatic void isodiff_watch(int c, desc_t desc, bit sort_job);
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
        isodiff_stream(c, label, entry.data, entry.data + rows * u64_t'(plan.col_width[i]) - 1,
                       1'b0);
        if (entry.valid != 0)
          isodiff_stream(c, {label, " bitmap"}, entry.valid, entry.valid + (rows + 7) / 8 - 1,
                         1'b0);
      end
    end
    if (desc.out_size != 0)
      isodiff_stream(c, $sformatf("ctx %0d output", c), desc.out_addr,
                     desc.out_addr + desc.out_size - 1, 1'b1);
  endfunction

  // Beats of each stream in time order, in cycles of the run
  function automatic void isodiff_collect(int run);
    for (int j = 0; j < isodiff_handles.size(); j++) begin
      int handle;
      handle = isodiff_handles[j];
      isodiff_beats[run][j].delete();
      for (int i = 0; i < iso_beats[handle].size(); i++)
        isodiff_beats[run][j].push_back(iso_beats[handle][i] - isodiff_start);
      isodiff_beats[run][j].sort();
    end
    if (isodiff_trace_prefix != "") begin
      int fd;
      fd = $fopen($sformatf("%s_%s_beats.txt", isodiff_trace_prefix, isodiff_run_file(run)), "w");
      for (int j = 0; j < isodiff_handles.size(); j++)
        foreach (isodiff_beats[run][j][i])
          $fdisplay(fd, "%0d %0d %0d", j, i, isodiff_beats[run][j][i]);
      $fclose(fd);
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

  // Waits for a step of the run, unless the run stops first
  task automatic isodiff_until(longint at, string what, output bit go);
    /* verilator no_inline_task */
    if (isodiff_now() > at)
      $fatal(1, "%s: %s due at cycle %0d of the run, reached at %0d", test_name, what, at,
             isodiff_now());
    while (isodiff_now() < at && !isodiff_stopped()) @(posedge clk);
    go = !isodiff_stopped();
  endtask

  task automatic isodiff_drain_ctx0(output bit go);
    /* verilator no_inline_task */
    while (exp_q[0].size() != 0 && !isodiff_stopped()) wait_cycles(10);
    go = !isodiff_stopped();
  endtask

  // Holds every channel of the memory model
  task automatic isodiff_plant(int cycles);
    /* verilator no_inline_task */
    u_mem.set_ready(0);
    $display("[%0d] %s: memory model held for %0d cycles", cycle, test_name, cycles);
    repeat (cycles) @(posedge clk);
    u_mem.set_ready(100);
  endtask

  task automatic isodiff_event(int event_index, int job);
    /* verilator no_inline_task */
    if (isodiff_run_index == ISODIFF_RUN_PLANT && event_index == isodiff_plant_event)
      fork
        isodiff_plant(isodiff_plant_cycles);
      join_none
    isodiff_event_at[isodiff_run_index][event_index] = isodiff_now();
    isodiff_event_job[isodiff_run_index][event_index] = job;
  endtask

  // Aborts the running job of context 0 inside the phase of the given column
  task automatic isodiff_abort(int event_index, int job, int column, output bit go);
    /* verilator no_inline_task */
    longint at;
    int     seen;
    if (exp_q[0].size() != 1)
      $fatal(1, "%s: %s: %0d jobs queued on ctx 0, expected 1", test_name,
             isodiff_event_name(event_index), exp_q[0].size());
    exp_q[0][0].result.status = ST_ABORTED;
    exp_q[0][0].result.rows_exact = 1'b0;
    exp_q[0][0].result.pairs_exact = 1'b0;
    exp_q[0][0].allow_ok = 1'b1;
    at = cycle;
    isodiff_event(event_index, job);
    reg_write(creg(0, CTX_CTRL), CTRL_ABORT);
    seen = iso_seen_before(column, at);
    if (seen == 0 || seen >= iso_total(column))
      $fatal(1, "%s: %s fell outside the phase: %0d of %0d column beats read", test_name,
             isodiff_event_name(event_index), seen, iso_total(column));
    isodiff_drain_ctx0(go);
    if (go) reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
  endtask

  // Jobs cut off by a stop are forgotten, and the reset that starts the next
  // run drops their traffic.
  task automatic isodiff_reset();
    stop_collectors();
    u_host.flush();
    if (!isodiff_left_busy) while (!u_mem.idle()) @(posedge clk);
    for (int c = 0; c < CTXS; c++) begin
      sort_submitted -= sort_q[c].size();
      exp_q[c].delete();
      sort_q[c].delete();
    end

    // The engine of a run that stopped is held in reset from here, so no
    // handshake of it reaches the next run's log.
    if (isodiff_left_busy) rst_n <= 1'b0;
    isodiff_left_busy = 1'b0;
    @(posedge clk);
  endtask

  // The run applies every event but skip. A run that leaves out abort k
  // (calibrate = k) sets that abort's cycle where half of the job's key
  // column has been read, and stops when the job ends. The run without the
  // abort in build also sets the second job's doorbell. A run with a stop
  // event stops a margin after that event's window, and one with a stop
  // cycle at that cycle.
  task automatic isodiff_run(int run, int skip, int calibrate, int stop_event,
                             longint stop_cycle);
    bit     go;
    longint doorbell;
    int     column;
    bit     busy;

    // reset, then every register as in the other runs
    isodiff_run_index = -1;
    isodiff_reset();
    isodiff_run_index = run;
    isodiff_start = cycle;
    isodiff_skip = skip;
    isodiff_stop_event = stop_event;
    isodiff_stop_cycle = stop_cycle;
    isodiff_jobs0 = 0;
    isodiff_cpl_count = cpl_writes[0];
    isodiff_cpl_at[run].delete();
    isodiff_log[run].delete();
    for (int e = 0; e < ISODIFF_EVENTS; e++) begin
      isodiff_event_at[run][e]  = -1;
      isodiff_event_job[run][e] = -1;
    end
    if (calibrate >= 0) isodiff_log_until = longint'(1) <<< 62;
    else if (run == ISODIFF_RUN_A && stop_event < 0)
      isodiff_log_until = isodiff_planned(ISODIFF_EV_PROBE);
    else if (run == ISODIFF_RUN_A || run == ISODIFF_RUN_PLANT)
      isodiff_log_until = isodiff_planned(stop_event);
    else isodiff_log_until = isodiff_planned(run - 1);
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
    isodiff_until(ISODIFF_OPEN_AT, "first doorbell", go);
    isodiff_watch(1, isodiff_join_job, 1'b0);
    submit(1, isodiff_join_job);
    if (ISODIFF_WITH_SORT) begin
      isodiff_watch(ISODIFF_SORT_CTX, isodiff_sort_job, 1'b1);
      sort_submit(ISODIFF_SORT_CTX, isodiff_sort_job);
    end
    if (ISODIFF_WITH_PART) begin
      isodiff_watch(ISODIFF_PART_CTX, isodiff_part_job, 1'b0);
      submit(ISODIFF_PART_CTX, isodiff_part_job);
    end

    // commits of short jobs on context 0
    for (int n = 0; n < ISODIFF_COMMITS && go; n++) begin
      isodiff_until(ISODIFF_COMMIT_AT + n * ISODIFF_COMMIT_GAP, "commit", go);
      if (!go || n == skip) continue;
      isodiff_event(n, isodiff_jobs0++);
      submit(0, isodiff_commit_job[n]);
    end

    // a job aborted in build, then one aborted in probe
    for (int k = 0; k < 2 && go; k++) begin
      int event_index;
      int job;
      event_index = ISODIFF_EV_BUILD + k;
      doorbell = k == 0 ? longint'(ISODIFF_ABORT_AT) : isodiff_second_at;
      if (k == 1 && isodiff_second_at == 0)
        $fatal(1, "%s: no doorbell cycle set for the job aborted in probe", test_name);
      isodiff_until(doorbell, "abort job", go);
      if (!go) break;
      column = iso_add_column($sformatf("ctx 0 abort job %0d %s", k, k == 0 ? "build" : "probe"),
                              isodiff_abort_job[k], k == 1, 1'b0);
      job = isodiff_jobs0++;
      submit(0, isodiff_abort_job[k]);
      if (event_index == skip) begin
        if (calibrate == k) begin
          while (iso_seen(column) < (iso_total(column) + 1) / 2 && !isodiff_stopped())
            @(posedge clk);
          isodiff_abort_after[k] = isodiff_now() - doorbell;
          isodiff_calibrated[k] = 1'b1;
          isodiff_log_until = isodiff_now();
        end
        isodiff_drain_ctx0(go);
        if (calibrate == k && go) begin
          if (k == 0) isodiff_second_at = (isodiff_now() + ISODIFF_ABORT_GAP + 99) / 100 * 100;
          go = 1'b0;
        end
      end else begin
        if (!isodiff_calibrated[k])
          $fatal(1, "%s: %s reached with no abort cycle set", test_name,
                 isodiff_event_name(event_index));
        isodiff_until(doorbell + isodiff_abort_after[k], "abort", go);
        if (go) isodiff_abort(event_index, job, column, go);
      end
    end

    // every job of the run completes and is checked, unless it stops first
    busy = 1'b1;
    while (go && isodiff_now() < ISODIFF_RUN_LIMIT && !isodiff_stopped()) begin
      busy = 1'b0;
      for (int c = 0; c < CTXS; c++) busy |= sort_q[c].size() != 0 || exp_q[c].size() != 0;
      if (!busy) break;
      wait_cycles(50);
    end
    if (busy && stop_cycle < 0 && stop_event < 0 && calibrate < 0)
      $fatal(1, "%s: run %s still busy at cycle %0d", test_name, isodiff_run_name(run),
             isodiff_now());
    isodiff_stop_at[run] = isodiff_now();
    isodiff_full[run] = !busy;
    isodiff_left_busy = busy;
    isodiff_collect(run);
    if (busy)
      $display("[%0d] %s: run %s stops at cycle %0d of the run (random fold %08h)", cycle,
               test_name, isodiff_run_name(run), isodiff_now(), isodiff_rng_fold);
    else
      $display("[%0d] %s: run %s ends at cycle %0d of the run (random fold %08h)", cycle,
               test_name, isodiff_run_name(run), isodiff_now(), isodiff_rng_fold);
    for (int j = 0; j < isodiff_stream_count; j++)
      $display("%s: run %s: %s: %0d beats, last at %0d", test_name, isodiff_run_name(run),
               isodiff_stream_label[j], isodiff_beats[run][j].size(),
               isodiff_beats[run][j].size() != 0 ? isodiff_beats[run][j][$] : -1);
    if (!busy) isodiff_check_quiet(run);
  endtask

  // A run that ends leaves the pool free, no slot busy and no transaction
  // outstanding.
  task automatic isodiff_check_quiet(int run);
    /* verilator no_inline_task */
    bit [31:0] data;
    wait_cycles(1000);
    sort_check_pages($sformatf("end of run %s", isodiff_run_name(run)));
    reg_read(REG_SLOT_STATUS, data);
    if (data != 0)
      $fatal(1, "%s: SLOT_STATUS %08h at the end of run %s", test_name, data,
             isodiff_run_name(run));
    if (!u_mem.idle())
      $fatal(1, "%s: memory transactions outstanding at the end of run %s", test_name,
             isodiff_run_name(run));
  endtask

  // ===========================================================================
  // Charge of one event
  // ===========================================================================

  // Beat i of a stream in the run with the event is compared with beat i of
  // the same stream in the run without it. The charge is the largest delay of
  // any beat that the run without the event moves between the event and the
  // end of the window. A beat that the run with the event had not moved by
  // its stop is charged at least to that stop.
  typedef struct {
    longint charge;
    int     stream;
    int     beat;
    longint with_at;
    longint without_at;
    bit     at_least;
    int     judged;
    longint ahead;
    longint window_end;
    longint job_end;
  } isodiff_charge_t;

  function automatic isodiff_charge_t isodiff_charge(int with_run, int without_run,
                                                     int event_index);
    isodiff_charge_t charge;
    longint          from;
    from = isodiff_event_at[with_run][event_index];
    charge = '{charge: 0, stream: -1, beat: -1, with_at: -1, without_at: -1, at_least: 1'b0,
               judged: 0, ahead: 0, window_end: -1, job_end: -1};
    if (from < 0)
      $fatal(1, "%s: %s did not happen in run %s", test_name, isodiff_event_name(event_index),
             isodiff_run_name(with_run));
    charge.job_end = isodiff_end(with_run, event_index);
    if (charge.job_end < 0)
      $fatal(1, "%s: the job of %s wrote no completion in run %s", test_name,
             isodiff_event_name(event_index), isodiff_run_name(with_run));
    charge.window_end = charge.job_end + ISODIFF_TAIL;
    if (!isodiff_full[without_run] && isodiff_stop_at[without_run] < charge.window_end)
      $fatal(1, "%s: run %s stopped at %0d, before the window of %s ends at %0d", test_name,
             isodiff_run_name(without_run), isodiff_stop_at[without_run],
             isodiff_event_name(event_index), charge.window_end);
    for (int j = 0; j < isodiff_stream_count; j++) begin
      for (int i = 0; i < isodiff_beats[without_run][j].size(); i++) begin
        longint with_at;
        longint without_at;
        longint delay;
        bit     at_least;
        without_at = isodiff_beats[without_run][j][i];
        if (without_at > charge.window_end) break;
        at_least = i >= isodiff_beats[with_run][j].size();
        with_at = at_least ? isodiff_stop_at[with_run] : isodiff_beats[with_run][j][i];
        if (without_at < from) begin
          if (with_at != without_at)
            $fatal(1, "%s: %s beat %0d at %0d in run %s and %0d in run %s, before %s", test_name,
                   isodiff_stream_label[j], i, with_at, isodiff_run_name(with_run), without_at,
                   isodiff_run_name(without_run), isodiff_event_name(event_index));
          continue;
        end
        charge.judged++;
        delay = with_at - without_at;
        if (delay > charge.charge) begin
          charge.charge = delay;
          charge.stream = j;
          charge.beat = i;
          charge.with_at = with_at;
          charge.without_at = without_at;
          charge.at_least = at_least;
        end
        if (delay < charge.ahead) charge.ahead = delay;
      end
    end
    return charge;
  endfunction

  function automatic void isodiff_show(int with_run, int without_run, int event_index,
                                       isodiff_charge_t charge);
    string line;
    string bound = "";
    if (charge.at_least) bound = "at least ";
    line = $sformatf("%s: %s at cycle %0d of run %s, window to %0d (completion at %0d): charge %s%0d",
                     test_name, isodiff_event_name(event_index),
                     isodiff_event_at[with_run][event_index], isodiff_run_name(with_run),
                     charge.window_end, charge.job_end, bound, charge.charge);
    if (charge.stream >= 0)
      line = {line, $sformatf(" on %s beat %0d (cycle %0d, %0d without the event)",
                              isodiff_stream_label[charge.stream], charge.beat, charge.with_at,
                              charge.without_at)};
    line = {line, $sformatf(", %0d beats judged, furthest ahead %0d", charge.judged,
                            -charge.ahead)};
    $display("%s", line);
  endfunction

  // ===========================================================================
  // Charge of one event by request address
  // ===========================================================================

  // Every AR and AW request that touches a watched stream is kept with its
  // cycle. The n-th request of an address in the run without the event is
  // matched with the n-th request of that address in the run with it, so a
  // request that the event moves behind others of its stream is charged its
  // own delay.
  typedef struct packed {
    bit     is_write;
    u64_t   addr;
    longint at;
  } isodiff_req_t;

  isodiff_req_t isodiff_reqs[ISODIFF_RUNS][$];
  int           isodiff_req_run = -1;

  function automatic bit isodiff_watched(u64_t addr, int len, bit is_write);
    u64_t last;
    last = addr + u64_t'(len + 1) * u64_t'(DW / 8) - 1;
    foreach (isodiff_handles[j]) begin
      int handle;
      handle = isodiff_handles[j];
      if (iso_write[handle] == is_write && last >= iso_lo[handle] && addr <= iso_hi[handle])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (isodiff_run_index < 0) begin
      isodiff_req_run = -1;
    end else if (rst_n) begin
      if (isodiff_req_run != isodiff_run_index) begin
        isodiff_reqs[isodiff_run_index].delete();
        isodiff_req_run = isodiff_run_index;
      end
      if (axi_arvalid && axi_arready && isodiff_watched(axi_araddr, int'(axi_arlen), 1'b0))
        isodiff_reqs[isodiff_run_index].push_back('{1'b0, axi_araddr, isodiff_now()});
      if (axi_awvalid && axi_awready && isodiff_watched(axi_awaddr, int'(axi_awlen), 1'b1))
        isodiff_reqs[isodiff_run_index].push_back('{1'b1, axi_awaddr, isodiff_now()});
    end
  end

  typedef struct {
    longint charge;
    bit     is_write;
    u64_t   addr;
    longint with_at;
    longint without_at;
    bit     at_least;
    int     judged;
  } isodiff_req_charge_t;

  // With once set, an address that the run without the event requests more
  // than once is left out, such as a chain node read by every walk that
  // reaches it, because its n-th request can belong to another walk in the
  // other run.
  function automatic isodiff_req_charge_t isodiff_req_charge(int with_run, int without_run,
                                                             int event_index,
                                                             longint window_end,
                                                             bit once = 1'b0);
    /* verilator no_inline_task */
    isodiff_req_charge_t charge;
    longint              from;
    longint              with_at       [bit [80:0]];
    int                  with_count    [bit [64:0]];
    int                  without_count [bit [64:0]];
    int                  total         [bit [64:0]];
    from = isodiff_event_at[with_run][event_index];
    foreach (isodiff_reqs[without_run][i]) begin
      bit [64:0] name;
      name = {isodiff_reqs[without_run][i].is_write, isodiff_reqs[without_run][i].addr};
      total[name] = total.exists(name) ? total[name] + 1 : 1;
    end
    charge = '{charge: 0, is_write: 1'b0, addr: '0, with_at: -1, without_at: -1,
               at_least: 1'b0, judged: 0};
    foreach (isodiff_reqs[with_run][i]) begin
      bit [64:0] name;
      name = {isodiff_reqs[with_run][i].is_write, isodiff_reqs[with_run][i].addr};
      if (!with_count.exists(name)) with_count[name] = 0;
      with_at[{16'(with_count[name]), name}] = isodiff_reqs[with_run][i].at;
      with_count[name]++;
    end
    foreach (isodiff_reqs[without_run][i]) begin
      bit [64:0] name;
      bit [80:0] key;
      longint    without_at;
      longint    at;
      bit        at_least;
      name = {isodiff_reqs[without_run][i].is_write, isodiff_reqs[without_run][i].addr};
      if (!without_count.exists(name)) without_count[name] = 0;
      key = {16'(without_count[name]), name};
      without_count[name]++;
      without_at = isodiff_reqs[without_run][i].at;
      if (without_at < from || without_at > window_end) continue;
      if (once && total[name] > 1) continue;
      at_least = !with_at.exists(key);
      at = at_least ? isodiff_stop_at[with_run] : with_at[key];
      charge.judged++;
      if (at - without_at > charge.charge) begin
        charge.charge = at - without_at;
        charge.is_write = name[64];
        charge.addr = name[63:0];
        charge.with_at = at;
        charge.without_at = without_at;
        charge.at_least = at_least;
      end
    end
    return charge;
  endfunction

  function automatic void isodiff_req_show(int with_run, int event_index,
                                           isodiff_req_charge_t charge);
    string line;
    string bound = "";
    string kind = "read";
    if (charge.at_least) bound = "at least ";
    if (charge.is_write) kind = "write";
    line = $sformatf("%s: %s in run %s: request charge %s%0d", test_name,
                     isodiff_event_name(event_index), isodiff_run_name(with_run), bound,
                     charge.charge);
    if (charge.with_at >= 0)
      line = {line, $sformatf(" on the %s at %h (cycle %0d, %0d without the event)", kind,
                              charge.addr, charge.with_at, charge.without_at)};
    line = {line, $sformatf(", %0d requests judged", charge.judged)};
    $display("%s", line);
  endfunction

  // ===========================================================================
  // Judgement
  // ===========================================================================

  task automatic isodiff_judge(int events[$]);
    /* verilator no_inline_task */
    longint stall = 0;
    string  stall_event = "none";
    int     unjudged = 0;
    foreach (events[n]) begin
      isodiff_charge_t charge;
      int              without_run;
      without_run = isodiff_without(events[n]);
      isodiff_check_prefix(ISODIFF_RUN_A, without_run, events[n]);
      charge = isodiff_charge(ISODIFF_RUN_A, without_run, events[n]);
      isodiff_show(ISODIFF_RUN_A, without_run, events[n], charge);
      if (charge.judged == 0) unjudged++;
      if (charge.charge > stall) begin
        stall = charge.charge;
        stall_event = isodiff_event_name(events[n]);
      end
    end
    $display("isolation diff stall=%0d at %s, events=%0d, limit=%0d", stall, stall_event,
             events.size(), ISO_STALL_LIMIT);
    if (unjudged != 0)
      $fatal(1, "%s: %0d events met no beat of another context in their windows", test_name,
             unjudged);
    if (stall > ISO_STALL_LIMIT)
      miss_target($sformatf("%s: %s delayed another context's beat by %0d cycles against the run without it, over %0d",
                            test_name, stall_event, stall, ISO_STALL_LIMIT));
  endtask

  // The plant run must match run A on every handshake before the planted
  // event. Against the run without the event, run A must charge the event no
  // more than the limit and the plant run more than the limit.
  task automatic isodiff_judge_plant();
    /* verilator no_inline_task */
    isodiff_charge_t own;
    isodiff_charge_t planted;
    int              event_index;
    int              without_run;
    event_index = isodiff_plant_event;
    without_run = isodiff_without(event_index);
    if (isodiff_plant_cycles <= 0)
      $fatal(1, "%s: no hold planted (%0d cycles)", test_name, isodiff_plant_cycles);
    isodiff_check_prefix(ISODIFF_RUN_A, ISODIFF_RUN_PLANT, event_index);
    isodiff_check_prefix(ISODIFF_RUN_A, without_run, event_index);
    own = isodiff_charge(ISODIFF_RUN_A, without_run, event_index);
    planted = isodiff_charge(ISODIFF_RUN_PLANT, without_run, event_index);
    isodiff_show(ISODIFF_RUN_A, without_run, event_index, own);
    isodiff_show(ISODIFF_RUN_PLANT, without_run, event_index, planted);
    $display("isolation diff plant=%0d at %s: charged %0d without the hold, %0d with it",
             isodiff_plant_cycles, isodiff_event_name(event_index), own.charge, planted.charge);
    if (own.judged == 0 || planted.judged == 0)
      $fatal(1, "%s: no beat of another context in the window of %s", test_name,
             isodiff_event_name(event_index));
    if (own.charge > ISO_STALL_LIMIT)
      miss_target($sformatf("%s: %s is charged %0d cycles without the hold, over %0d, so the hold cannot be told apart",
                            test_name, isodiff_event_name(event_index), own.charge,
                            ISO_STALL_LIMIT));
    if (planted.charge <= ISO_STALL_LIMIT)
      miss_target($sformatf("%s: a hold of %0d cycles at %s is charged %0d cycles, not over %0d",
                            test_name, isodiff_plant_cycles, isodiff_event_name(event_index),
                            planted.charge, ISO_STALL_LIMIT));
  endtask

  // A last run that stopped leaves jobs in flight. The engine is reset and
  // given its scratch region again, so the end of the test finds it idle.
  task automatic isodiff_close();
    isodiff_run_index = -1;
    if (!isodiff_left_busy) return;
    isodiff_reset();
    rst_n <= 1'b0;
    wait_cycles(8);
    rst_n <= 1'b1;
    iso_scratch();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Every event against its own run without it, or one event alone
  // (+isodiff_event=K, and always in the plant test) with the runs stopped
  // after its window
  task automatic test_iso_diff(bit plant);
    int     focus = -1;
    longint stop;
    int     events[$];
    if (plant) begin
      isodiff_plant_cycles = ISO_PLANT_CYCLES;
      isodiff_plant_event  = ISODIFF_PLANT_EVENT;
      void'($value$plusargs("isodiff_plant=%d", isodiff_plant_cycles));
      void'($value$plusargs("isodiff_plant_event=%d", isodiff_plant_event));
      focus = isodiff_plant_event;
    end else begin
      void'($value$plusargs("isodiff_event=%d", focus));
    end
    if (focus >= ISODIFF_EVENTS)
      $fatal(1, "%s: event %0d of %0d", test_name, focus, ISODIFF_EVENTS);
    void'($value$plusargs("isodiff_trace=%s", isodiff_trace_prefix));
    void'($value$plusargs("isodiff_trace_from=%d", isodiff_trace_from));
    void'($value$plusargs("isodiff_trace_to=%d", isodiff_trace_to));
    isodiff_make_jobs();

    // the runs without each abort come first, because they set its cycle
    if (focus < 0 || focus >= ISODIFF_EV_BUILD)
      isodiff_run(isodiff_without(ISODIFF_EV_BUILD), ISODIFF_EV_BUILD, 0, -1, -1);
    if (focus < 0 || focus == ISODIFF_EV_PROBE)
      isodiff_run(isodiff_without(ISODIFF_EV_PROBE), ISODIFF_EV_PROBE, 1, -1, -1);
    if (focus < 0) begin
      isodiff_run(ISODIFF_RUN_A, -1, -1, -1, -1);
      iso_hold_judge("run A of the differential test");
      for (int e = 0; e < ISODIFF_EVENTS; e++) begin
        events.push_back(e);
        if (e < ISODIFF_COMMITS)
          isodiff_run(isodiff_without(e), e, -1, -1,
                      isodiff_end(ISODIFF_RUN_A, e) + ISODIFF_TAIL + 1);
      end
    end else begin
      isodiff_run(ISODIFF_RUN_A, -1, -1, focus, -1);
      stop = isodiff_end(ISODIFF_RUN_A, focus);
      if (plant) begin
        isodiff_run(ISODIFF_RUN_PLANT, -1, -1, focus, -1);
        if (isodiff_end(ISODIFF_RUN_PLANT, focus) > stop)
          stop = isodiff_end(ISODIFF_RUN_PLANT, focus);
      end
      if (stop < 0)
        $fatal(1, "%s: the job of %s wrote no completion", test_name, isodiff_event_name(focus));
      if (focus < ISODIFF_COMMITS)
        isodiff_run(isodiff_without(focus), focus, -1, -1, stop + ISODIFF_TAIL + 1);
      events.push_back(focus);
    end
    isodiff_close();
    if (plant) isodiff_judge_plant();
    else isodiff_judge(events);
    sort_finish_any();
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "iso_diff" || test_name == "iso_diff_plant") begin
      tests_started++;
      test_iso_diff(test_name == "iso_diff_plant");
    end
  end

  // ===========================================================================
  // Commits queued behind a running outer join
  // ===========================================================================

  // Context 0 streams an inner on-chip join and then a left outer join
  // partitioned with fan-out 8. Context 1 runs a right outer join, and its
  // queued jobs are rung right behind it, so they commit at its end. The
  // event is the doorbell of the queued jobs, and its window ends 500 cycles
  // after the completion write of the last of them. Context 1 rings ISOCASE_LEAD
  // cycles ahead of context 0, which places the shadow load of its first
  // queued job just ahead of the descriptor read of context 0's first job.
  localparam int ISOCASE_STREAM_CTX = 0;
  localparam int ISOCASE_EVENT_CTX = 1;
  localparam int ISOCASE_FANOUT = 8;
  localparam int ISOCASE_LEAD = 700;
`ifdef MHJ_SMALL
  localparam int ISOCASE_JOIN_BUILD = 300;
  localparam int ISOCASE_JOIN_PROBE = 600;
  localparam int ISOCASE_PART_BUILD = 200;
  localparam int ISOCASE_PART_PROBE = 500;
  localparam int ISOCASE_RUNNING_BUILD = 300;
  localparam int ISOCASE_RUNNING_PROBE = 400;
`else
  localparam int ISOCASE_JOIN_BUILD = 900;
  localparam int ISOCASE_JOIN_PROBE = 1800;
  localparam int ISOCASE_PART_BUILD = 600;
  localparam int ISOCASE_PART_PROBE = 1500;
  localparam int ISOCASE_RUNNING_BUILD = 900;
  localparam int ISOCASE_RUNNING_PROBE = 1200;
`endif

  // Reorder blocks at the shadow load are seen at the ports only. The column
  // reads of the three joins are found by address in each run's handshake
  // log, and a read holds its blocks from its AR to its last beat. Blocks
  // freed at one a cycle and reads of other clients are not counted, so the
  // count is a floor on what the stream pool holds.
`ifdef MHJ_SMALL
  localparam int ISOCASE_STREAM_BLOCKS = 64;
`else
  localparam int ISOCASE_STREAM_BLOCKS = 128;
`endif
  localparam int ISOCASE_BLOCK_BYTES = 128;
  localparam int ISOCASE_WIDE_BLOCKS = 4;

  typedef struct {
    longint at;
    longint done;
    u64_t   addr;
    int     beats;
  } isocase_read_t;

  typedef struct {
    u64_t lo;
    u64_t hi;
    bit   stream_ctx;
  } isocase_range_t;

  typedef struct {
    longint desc_at;
    longint desc_done;
    int     held;
    longint held_at;
    bit     held_stream_ctx;
    u64_t   held_addr;
    longint moved_with;
    longint moved_without;
    u64_t   moved_addr;
  } isocase_fill_t;

  u64_t           isocase_desc_addr = '0;
  isocase_range_t isocase_columns[$];

  function automatic void isocase_add_columns(desc_t desc, bit stream_ctx);
    plan_t plan;
    plan = image.read_plan(desc.plan_addr);
    for (int side = 0; side < 2; side++) begin
      u64_t rows;
      rows = u64_t'(side == 0 ? desc.build_rows : desc.probe_rows);
      for (int i = 0; i < int'(plan.keys) && i < 4 && rows != 0; i++) begin
        column_ref_t entry;
        entry = image.read_column_ref(side == 0 ? desc.build_table : desc.probe_table, i);
        isocase_columns.push_back('{entry.data, entry.data + rows * u64_t'(plan.col_width[i]) - 1,
                                    stream_ctx});
        if (entry.valid != 0)
          isocase_columns.push_back('{entry.valid, entry.valid + (rows + 7) / 8 - 1, stream_ctx});
      end
    end
  endfunction

  // Column range that a read touches, or -1
  function automatic int isocase_column_of(isocase_read_t read);
    u64_t last;
    last = read.addr + u64_t'(read.beats) * u64_t'(DW / 8) - 1;
    foreach (isocase_columns[k])
      if (last >= isocase_columns[k].lo && read.addr <= isocase_columns[k].hi) return k;
    return -1;
  endfunction

  function automatic int isocase_blocks(isocase_read_t read);
    return (read.beats * (DW / 8) + ISOCASE_BLOCK_BYTES - 1) / ISOCASE_BLOCK_BYTES;
  endfunction

  // Reads of a run in AR order. The memory model answers each ID in order.
  function automatic void isocase_reads(int run, ref isocase_read_t reads[$]);
    int waiting[64][$];
    reads.delete();
    foreach (isodiff_log[run][i]) begin
      bit [127:0] entry;
      int         id;
      entry = isodiff_log[run][i];
      id = int'(entry[77:72]);
      if (entry[95:88] == 8'd0) begin
        waiting[id].push_back(reads.size());
        reads.push_back('{at: longint'(entry[127:96]), done: -1, addr: entry[63:0],
                          beats: int'(entry[71:64]) + 1});
      end else if (entry[95:88] == 8'd3 && entry[66] && waiting[id].size() != 0) begin
        reads[waiting[id].pop_front()].done = longint'(entry[127:96]);
      end
    end
  endfunction

  // The queued job's descriptor read in the run with it, the most blocks that
  // column reads held in the run without it at a column AR while that read
  // was in flight, and the first read of context 0 that the event moved
  function automatic isocase_fill_t isocase_fill(int with_run, int without_run);
    isocase_read_t reads[$];
    isocase_fill_t fill;
    longint        from;
    longint        with_at       [u64_t][$];
    int            without_count [u64_t];
    fill = '{desc_at: -1, desc_done: -1, held: 0, held_at: -1, held_stream_ctx: 1'b0,
             held_addr: '0, moved_with: -1, moved_without: -1, moved_addr: '0};
    from = isodiff_event_at[with_run][0];

    // descriptor read
    isocase_reads(with_run, reads);
    foreach (reads[i]) begin
      u64_t last;
      last = reads[i].addr + u64_t'(reads[i].beats) * u64_t'(DW / 8) - 1;
      if (reads[i].at >= from && reads[i].addr <= isocase_desc_addr &&
          last >= isocase_desc_addr) begin
        fill.desc_at = reads[i].at;
        fill.desc_done = reads[i].done;
        break;
      end
    end

    // column blocks held in the run without the event
    isocase_reads(without_run, reads);
    if (fill.desc_at >= 0) begin
      foreach (reads[i]) begin
        int column;
        int held = 0;
        if (reads[i].at < fill.desc_at) continue;
        if (fill.desc_done >= 0 && reads[i].at > fill.desc_done) break;
        column = isocase_column_of(reads[i]);
        if (column < 0) continue;
        for (int j = 0; j <= i; j++)
          if ((reads[j].done < 0 || reads[j].done > reads[i].at) &&
              isocase_column_of(reads[j]) >= 0)
            held += isocase_blocks(reads[j]);
        if (held > fill.held) begin
          fill.held = held;
          fill.held_at = reads[i].at;
          fill.held_addr = reads[i].addr;
          fill.held_stream_ctx = isocase_columns[column].stream_ctx;
        end
      end
    end

    // first read of context 0 on another cycle, matched by address
    foreach (isodiff_reqs[with_run][i]) begin
      if (isodiff_reqs[with_run][i].is_write) continue;
      with_at[isodiff_reqs[with_run][i].addr].push_back(isodiff_reqs[with_run][i].at);
    end
    foreach (isodiff_reqs[without_run][i]) begin
      u64_t   addr;
      int     n;
      longint at;
      if (isodiff_reqs[without_run][i].is_write) continue;
      addr = isodiff_reqs[without_run][i].addr;
      n = without_count.exists(addr) ? without_count[addr] : 0;
      without_count[addr] = n + 1;
      if (isodiff_reqs[without_run][i].at < from) continue;
      at = with_at.exists(addr) && n < with_at[addr].size() ? with_at[addr][n] :
          isodiff_stop_at[with_run];
      if (at != isodiff_reqs[without_run][i].at) begin
        fill.moved_with = at;
        fill.moved_without = isodiff_reqs[without_run][i].at;
        fill.moved_addr = addr;
        break;
      end
    end
    return fill;
  endfunction

  function automatic void isocase_fill_show(isocase_fill_t fill);
    string line;
    line = $sformatf("%s: queued job's descriptor read at cycle %0d, last beat at %0d", test_name,
                     fill.desc_at, fill.desc_done);
    if (fill.held_at >= 0)
      line = {line, $sformatf(
          "; without the event column reads held %0d of %0d reorder blocks at the AR of ctx %0d at %h (cycle %0d)",
          fill.held, ISOCASE_STREAM_BLOCKS,
          fill.held_stream_ctx ? ISOCASE_STREAM_CTX : ISOCASE_EVENT_CTX, fill.held_addr,
          fill.held_at)};
    $display("%s", line);
    if (fill.moved_without >= 0)
      $display("%s: first read of ctx %0d on another cycle: %h at cycle %0d, %0d without the event",
               test_name, ISOCASE_STREAM_CTX, fill.moved_addr, fill.moved_with,
               fill.moved_without);
    else
      $display("%s: every read of ctx %0d on the cycle of the run without the event", test_name,
               ISOCASE_STREAM_CTX);
  endfunction

  // Kinds of context 0's stream
  localparam int ISOCASE_MIXED = 0;
  localparam int ISOCASE_PART = 1;
  localparam int ISOCASE_SORT = 2;
  localparam int ISOCASE_CHAIN = 3;
  localparam int ISOCASE_KINDS = 4;
  localparam string ISOCASE_KIND_NAME[ISOCASE_KINDS] = '{
      "on-chip and partitioned joins", "partitioned join", "sort", "on-chip join with long chains"
  };

  // Probe partitions of 1,000 rows keep the partition reader's buffer full
  // of 1 KiB reads. The chained build fills half the banks, so context 1's
  // running join finds a bank group beside it, and puts its rows in every
  // sixth bucket, about 12 to a bucket.
`ifdef MHJ_SMALL
  localparam int ISOCASE_KIND_PART_BUILD = 1000;
  localparam int ISOCASE_KIND_PART_PROBE = 4000;
  localparam int ISOCASE_KIND_FANOUT = 4;
  localparam int ISOCASE_KIND_SORT_ROWS = 4096;
  localparam int ISOCASE_KIND_CHAIN_BUILD = 1024;
  localparam int ISOCASE_KIND_CHAIN_PROBE = 4096;
  localparam int ISOCASE_KIND_LEAD[ISOCASE_KINDS] = '{ISOCASE_LEAD, -27000, -19000, -8000};
`else
  localparam int ISOCASE_KIND_PART_BUILD = 2000;
  localparam int ISOCASE_KIND_PART_PROBE = 8000;
  localparam int ISOCASE_KIND_FANOUT = 8;
  localparam int ISOCASE_KIND_SORT_ROWS = 16384;
  localparam int ISOCASE_KIND_CHAIN_BUILD = 4096;
  localparam int ISOCASE_KIND_CHAIN_PROBE = 16384;
  localparam int ISOCASE_KIND_LEAD[ISOCASE_KINDS] = '{ISOCASE_LEAD, -23000, -25000, -4000};
`endif
  localparam int ISOCASE_KIND_CHAIN_SPREAD = 6;
  localparam int ISOCASE_KIND_CHAIN_MATCH = 25;

  desc_t isocase_join;
  desc_t isocase_part;
  desc_t isocase_running;
  desc_t isocase_empty_sort;
  desc_t isocase_full;
  desc_t isocase_stream_job;
  bit    isocase_with_full = 1'b0;
  int    isocase_kind = ISOCASE_MIXED;

  // Key bytes of the on-chip joins (+isocase_key_bytes=N), where 16 bytes are
  // two columns of 8
  int    isocase_key_bytes = 4;

  // On-chip join of distinct build keys of any join type
  function automatic desc_t isocase_join_job(int c, bit [7:0] join_type, int build_rows,
                                             int probe_rows);
    /* verilator no_inline_task */
    gen_t  g;
    plan_t plan;
    plan = join_plan(join_type, CT_UNSIGNED, isocase_key_bytes == 16 ? 8 : isocase_key_bytes,
                     1'b0);
    if (isocase_key_bytes == 16) begin
      plan.keys = 2;
      plan.col_type[1] = CT_UNSIGNED;
      plan.col_width[1] = 8'd8;
    end
    g = gen_default(plan, build_rows, probe_rows);
    g.unique_build = 1'b1;
    g.match_pct = 50;
    g.null_pct = 0;
    g.special_pct = 0;
    g.bitmap_pct = 0;
    return jobs.make_join(c, g);
  endfunction

  // Partitioned left outer join of distinct build keys
  function automatic desc_t isocase_part_job(int c, int build_rows, int probe_rows, int fanout);
    /* verilator no_inline_task */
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

  function automatic void isocase_make_jobs();
    /* verilator no_inline_task */
    gen_t g;
    if (isocase_kind != ISOCASE_MIXED) begin
      isocase_make_kind_jobs();
      return;
    end
    isocase_join = isocase_join_job(ISOCASE_STREAM_CTX, JT_INNER, ISOCASE_JOIN_BUILD,
                                    ISOCASE_JOIN_PROBE);
    isocase_part = isocase_part_job(ISOCASE_STREAM_CTX, ISOCASE_PART_BUILD, ISOCASE_PART_PROBE,
                                    ISOCASE_FANOUT);
    isocase_running = isocase_join_job(ISOCASE_EVENT_CTX, JT_RIGHT, ISOCASE_RUNNING_BUILD,
                                       ISOCASE_RUNNING_PROBE);
    isocase_empty_sort = iso_sort_job(ISOCASE_EVENT_CTX, 0);
    g = gen_default(join_plan(JT_FULL, CT_UNSIGNED, 4, 1'b0), 10, 20);
    g.null_pct = 0;
    isocase_full = jobs.make_join(ISOCASE_EVENT_CTX, g);
    isocase_columns.delete();
    isocase_add_columns(isocase_join, 1'b1);
    isocase_add_columns(isocase_part, 1'b1);
    isocase_add_columns(isocase_running, 1'b0);
  endfunction

  // Inner join of distinct 8-byte keys whose build rows fall only into
  // every spread-th bucket of the group
  function automatic desc_t isocase_chain_job(int c, int build_rows, int probe_rows, int spread,
                                              int match_pct);
    /* verilator no_inline_task */
    plan_t    plan;
    tuple_t   build     [$];
    tuple_t   probe     [$];
    bit       used      [key_t];
    int       group_log2;
    chain_map map;
    longint   walk_reads = 0;
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    group_log2 = bank_group_log2(u64_t'(build_rows), BANKS);
    while (build.size() < build_rows) begin
      tuple_t tuple;
      key_t   key;
      chain_random_tuple(plan, tuple);
      key = chain_key(plan, tuple);
      if (bucket_of(key, group_log2) % spread == 0 && !used.exists(key)) begin
        used[key] = 1'b1;
        build.push_back(tuple);
      end
    end
    map = chain_map_of(plan, build);
    for (int r = 0; r < probe_rows; r++) begin
      tuple_t tuple;
      if (roll(match_pct)) tuple = build[$urandom_range(build.size() - 1)];
      else do chain_random_tuple(plan, tuple); while (used.exists(chain_key(plan, tuple)));
      walk_reads += longint'(map.walk_reads(chain_key(plan, tuple)));
      probe.push_back(tuple);
    end
    $display("%s: ctx %0d chained build of %0d rows in %0d banks: %0d nodes, %0d node reads for %0d probes",
             test_name, c, build_rows, 1 << group_log2, map.total_nodes, walk_reads, probe_rows);
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // Context 1's jobs build no chain, so every scratch access belongs to
  // context 0 and is watched as its stream.
  function automatic void isocase_make_kind_jobs();
    /* verilator no_inline_task */
    case (isocase_kind)
      ISOCASE_PART:
      isocase_stream_job = iso_part_job(
          ISOCASE_STREAM_CTX, ISOCASE_KIND_PART_BUILD, ISOCASE_KIND_PART_PROBE, ISOCASE_KIND_FANOUT
      );
      ISOCASE_SORT: isocase_stream_job = iso_sort_job(ISOCASE_STREAM_CTX, ISOCASE_KIND_SORT_ROWS);
      default:
      isocase_stream_job = isocase_chain_job(ISOCASE_STREAM_CTX, ISOCASE_KIND_CHAIN_BUILD,
                                             ISOCASE_KIND_CHAIN_PROBE, ISOCASE_KIND_CHAIN_SPREAD,
                                             ISOCASE_KIND_CHAIN_MATCH);
    endcase
    isocase_running = flat_join_job(ISOCASE_EVENT_CTX, ISOCASE_RUNNING_BUILD,
                                    ISOCASE_RUNNING_PROBE, JT_RIGHT);
    isocase_empty_sort = iso_sort_job(ISOCASE_EVENT_CTX, 0);
    isocase_full = flat_join_job(ISOCASE_EVENT_CTX, 10, 20, JT_FULL);
  endfunction

  function automatic int isocase_stream_kind();
    return isocase_kind == ISOCASE_SORT ? KIND_SORT : KIND_JOIN;
  endfunction

  // Key columns and output of one job of context 0
  function automatic void isocase_watch(string name, desc_t desc);
    plan_t plan;
    plan = image.read_plan(desc.plan_addr);
    for (int side = 0; side < 2; side++) begin
      u64_t rows;
      rows = u64_t'(side == 0 ? desc.build_rows : desc.probe_rows);
      for (int i = 0; i < int'(plan.keys) && i < 4; i++) begin
        column_ref_t entry;
        string       label;
        entry = image.read_column_ref(side == 0 ? desc.build_table : desc.probe_table, i);
        label = $sformatf("%s %s column", name, side == 0 ? "build" : "probe");
        if (i != 0) label = $sformatf("%s %0d", label, i);
        isodiff_stream(ISOCASE_STREAM_CTX, label, entry.data,
                       entry.data + rows * u64_t'(plan.col_width[i]) - 1, 1'b0);
      end
    end
    isodiff_stream(ISOCASE_STREAM_CTX, {name, " output"}, desc.out_addr,
                   desc.out_addr + desc.out_size - 1, 1'b1);
  endfunction

  // Lead of context 1 over context 0 in cycles (+isocase_lead=N), where a
  // negative lead rings context 0 first
  int     isocase_lead = ISOCASE_LEAD;
  int     isocase_open = ISODIFF_OPEN_AT;
  longint isocase_stream_at[ISODIFF_RUNS];

  // The queued jobs' doorbell writes hold the register port for a few
  // cycles, so the run without them waits for run A's cycle. Otherwise a
  // short lead would ring context 0 earlier in that run alone.
  task automatic isocase_ring_stream(int run, bit queued);
    /* verilator no_inline_task */
    if (!queued) begin
      while (isodiff_now() < isocase_stream_at[ISODIFF_RUN_A]) @(posedge clk);
      if (isodiff_now() != isocase_stream_at[ISODIFF_RUN_A])
        $fatal(1, "%s: ctx %0d rung at cycle %0d in run %s and %0d in run %s", test_name,
               ISOCASE_STREAM_CTX, isodiff_now(), isodiff_run_name(run),
               isocase_stream_at[ISODIFF_RUN_A], isodiff_run_name(ISODIFF_RUN_A));
    end
    isocase_stream_at[run] = isodiff_now();
    if (isocase_kind != ISOCASE_MIXED) begin
      mix_submit(ISOCASE_STREAM_CTX, isocase_stream_kind(), isocase_stream_job);
      return;
    end
    submit(ISOCASE_STREAM_CTX, isocase_join);
    submit(ISOCASE_STREAM_CTX, isocase_part);
  endtask

  // The queued jobs commit when the running join ends
  task automatic isocase_ring_events(int run, bit queued);
    /* verilator no_inline_task */
    mix_submit(ISOCASE_EVENT_CTX, KIND_JOIN, isocase_running);
    if (!queued) return;
    isodiff_event(0, isocase_with_full ? 2 : 1);
    mix_submit(ISOCASE_EVENT_CTX, KIND_SORT, isocase_empty_sort);
    isocase_desc_addr = sq_base[ISOCASE_EVENT_CTX] + u64_t'(DESC_BYTES) *
        u64_t'(16'(sw_tail[ISOCASE_EVENT_CTX] - 16'd1) & 16'(ring_size(ISOCASE_EVENT_CTX) - 1));
    if (isocase_with_full) mix_submit(ISOCASE_EVENT_CTX, KIND_JOIN, isocase_full);
    if (isodiff_cpl_at[run].size() != 0)
      $fatal(1, "%s: the running join of ctx %0d ended before its queued jobs were rung",
             test_name, ISOCASE_EVENT_CTX);
  endtask

  // Run A rings the queued jobs and the run without them does not
  task automatic isocase_run(int run, bit queued, longint stop_cycle);
    /* verilator no_inline_task */
    bit go;
    bit busy;

    // reset, then every register as in the other run
    isodiff_run_index = -1;
    isodiff_reset();
    isodiff_run_index = run;
    isodiff_start = cycle;
    isodiff_skip = queued ? -1 : 0;
    isodiff_stop_event = -1;
    isodiff_stop_cycle = stop_cycle;
    isodiff_cpl_count = cpl_writes[ISOCASE_EVENT_CTX];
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
    isodiff_poison(isocase_join);
    isodiff_poison(isocase_part);
    isodiff_poison(isocase_running);
    isodiff_poison(isocase_empty_sort);
    isodiff_poison(isocase_full);
    if (isocase_kind != ISOCASE_MIXED) isodiff_poison(isocase_stream_job);
    iso_scratch();
    if (isocase_kind == ISOCASE_MIXED) ctx_open(ISOCASE_STREAM_CTX);
    else mix_open(ISOCASE_STREAM_CTX);
    mix_open(ISOCASE_EVENT_CTX);

    // context 0's streams and context 1's jobs, in the order of their cycles
    isodiff_until(isocase_open, "first doorbell", go);
    if (isocase_kind == ISOCASE_MIXED) begin
      isocase_watch("join", isocase_join);
      isocase_watch("partitioned join", isocase_part);
    end else begin
      isodiff_watch(ISOCASE_STREAM_CTX, isocase_stream_job, isocase_kind == ISOCASE_SORT);
      isodiff_stream(ISOCASE_STREAM_CTX, "scratch reads", iso_scratch_lo, iso_scratch_hi, 1'b0);
      isodiff_stream(ISOCASE_STREAM_CTX, "scratch writes", iso_scratch_lo, iso_scratch_hi, 1'b1);
    end
    if (isocase_lead < 0) begin
      isocase_ring_stream(run, queued);
      while (isodiff_now() < isocase_open - isocase_lead) @(posedge clk);
    end
    isocase_ring_events(run, queued);
    if (isocase_lead >= 0) begin
      while (isodiff_now() < isocase_open + isocase_lead) @(posedge clk);
      isocase_ring_stream(run, queued);
    end

    // every job completes and is checked, unless the run stops first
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

  // Run A first, then the run without the queued jobs to the end of their
  // window. A key set other than the default is picked by +key_seed=N.
  task automatic test_iso_queued(bit with_full, int kind);
    /* verilator no_inline_task */
    int                  key_seed = 0;
    isodiff_charge_t     charge;
    isodiff_req_charge_t requests;
    longint              stall;
    isocase_fill_t       fill;
    string               failures[$];
    isocase_kind = kind;
    isocase_lead = ISOCASE_KIND_LEAD[kind];
    void'($value$plusargs("key_seed=%d", key_seed));
    void'($value$plusargs("isocase_lead=%d", isocase_lead));
    void'($value$plusargs("isocase_open=%d", isocase_open));
    void'($value$plusargs("isocase_key_bytes=%d", isocase_key_bytes));
    if (isocase_key_bytes != 4 && isocase_key_bytes != 8 && isocase_key_bytes != 16)
      $fatal(1, "%s: +isocase_key_bytes=%0d, expected 4, 8 or 16", test_name, isocase_key_bytes);
    void'($value$plusargs("isodiff_trace=%s", isodiff_trace_prefix));
    void'($value$plusargs("isodiff_trace_from=%d", isodiff_trace_from));
    void'($value$plusargs("isodiff_trace_to=%d", isodiff_trace_to));
    if (key_seed != 0) void'($urandom(key_seed));
    isodiff_ev_ctx = ISOCASE_EVENT_CTX;
    isocase_with_full = with_full;
    isodiff_names[0] = with_full ?
        "commit of a sort of zero records and a full outer join of 10 by 20 rows behind a right outer join" :
        "commit of a sort of zero records behind a right outer join";
    isocase_make_jobs();
    $display("%s: queued on ctx %0d: descriptors at %h, plans at %h and %h, chunk tables at %h, %h and %h",
             test_name, ISOCASE_EVENT_CTX, region_of(ISOCASE_EVENT_CTX) + u64_t'(DESC_BYTES),
             isocase_empty_sort.plan_addr, isocase_full.plan_addr,
             isocase_empty_sort.build_table, isocase_full.build_table, isocase_full.probe_table);
    isocase_run(ISODIFF_RUN_A, 1'b1, -1);
    if (isodiff_end(ISODIFF_RUN_A, 0) < 0)
      $fatal(1, "%s: the queued jobs wrote no completion", test_name);
    isocase_run(isodiff_without(0), 1'b0, isodiff_end(ISODIFF_RUN_A, 0) + ISODIFF_TAIL + 1);
    isodiff_close();

    // charge
    isodiff_check_prefix(ISODIFF_RUN_A, isodiff_without(0), 0);
    charge = isodiff_charge(ISODIFF_RUN_A, isodiff_without(0), 0);
    isodiff_show(ISODIFF_RUN_A, isodiff_without(0), 0, charge);
    requests = isodiff_req_charge(ISODIFF_RUN_A, isodiff_without(0), 0, charge.window_end,
                                  kind != ISOCASE_MIXED);
    isodiff_req_show(ISODIFF_RUN_A, 0, requests);
    if (kind != ISOCASE_MIXED) begin
      isodiff_req_charge_t repeated;
      repeated = isodiff_req_charge(ISODIFF_RUN_A, isodiff_without(0), 0, charge.window_end);
      $display("%s: with addresses requested more than once, request charge %0d (not judged)",
               test_name, repeated.charge);
    end
    stall = charge.charge > requests.charge ? charge.charge : requests.charge;
    $display("isolation diff stall=%0d at %s, key set %0d, lead %0d, stream %s, limit=%0d",
             stall, isodiff_event_name(0), key_seed, isocase_lead, ISOCASE_KIND_NAME[kind],
             ISO_STALL_LIMIT);

    // The case needs column reads that leave less than one wide read's
    // blocks while the shadow load is in flight (+isocase_fill).
    fill = isocase_fill(ISODIFF_RUN_A, isodiff_without(0));
    isocase_fill_show(fill);
    if ($test$plusargs("isocase_fill") && fill.desc_at < 0)
      failures.push_back("no descriptor read of the queued job after its doorbell");
    else if ($test$plusargs("isocase_fill") &&
             fill.held < ISOCASE_STREAM_BLOCKS - ISOCASE_WIDE_BLOCKS)
      failures.push_back($sformatf(
          "column reads held at most %0d of %0d reorder blocks while the queued job's descriptor read was in flight, fewer than %0d",
          fill.held, ISOCASE_STREAM_BLOCKS, ISOCASE_STREAM_BLOCKS - ISOCASE_WIDE_BLOCKS));
    if (charge.judged == 0 || requests.judged == 0)
      failures.push_back("the event met no beat of another context in its window");
    if (stall > ISO_STALL_LIMIT)
      failures.push_back($sformatf(
          "%s delayed another context's beat by %0d cycles against the run without it, over %0d",
          isodiff_event_name(0), stall, ISO_STALL_LIMIT));

    // end of test
    sort_wait_all();
    wait_cycles(200);
    sort_check_pages("end of test");
    stream_finish(failures);
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "iso_diff_queued" || test_name == "iso_diff_queued_empty") begin
      tests_started++;
      test_iso_queued(test_name == "iso_diff_queued", ISOCASE_MIXED);
    end
  end

  initial begin
    wait (tests_go);
    for (int kind = ISOCASE_PART; kind < ISOCASE_KINDS; kind++) begin
      string name;
      name = kind == ISOCASE_PART ? "iso_diff_queued_part" :
          kind == ISOCASE_SORT ? "iso_diff_queued_sort" : "iso_diff_queued_chain";
      if (test_name == name || test_name == {name, "_empty"}) begin
        tests_started++;
        test_iso_queued(test_name == name, kind);
      end
    end
  end
