// =============================================================================
// tb_mhj_sched_part.sv : unit test of the partitioned join phases
// =============================================================================

module tb_mhj_sched_part
  import mhj_pkg::*;
  import mhj_part_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int BANKS = num_banks(BUILD);
  localparam int PARTS = num_partitions(BUILD);
  localparam int SLOT = num_slots(BUILD) - 1;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test_name;
  int    cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                 commit;
  row_t                 ld_build_rows;
  row_t                 ld_probe_rows;
  join_type_e           ld_join_type;
  logic           [3:0] ld_fanout_log2;
  ctx_t                 ld_ctx;
  epoch_t               epoch;
  logic                 bound_valid;
  bound_t               bound;
  logic           [2:0] bank_log2;
  logic                 run;
  logic                 done;
  logic                 release_slot;
  logic                 lock_req;
  logic                 lock_grant;
  logic                 col_req;
  logic                 col_probe;
  logic                 col_take;
  logic                 part_cmd_valid;
  part_cmd_t            part_cmd;
  logic                 part_cmd_take;
  logic                 part_done;
  logic                 info_req;
  side_e                info_side;
  logic           [7:0] info_part;
  logic                 info_valid;
  part_info_t           info;
  logic                 read_cmd_valid;
  part_read_cmd_t       read_cmd;
  logic                 read_cmd_take;
  logic                 probe_done;
  logic                 scan_start;
  logic                 scan_done;
  logic                 log_hold;
  logic                 log_restart;
  logic                 log_quiet;
  logic                 bank_bump;
  logic                 bank_swept = 1'b1;
  int                   swept_due = 0;
  logic                 list_free;
  logic                 list_free_done;

  mhj_sched_part #(
      .BUILD(BUILD),
      .SLOT (SLOT)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_commit        (commit),
      .i_ld_build_rows (ld_build_rows),
      .i_ld_probe_rows (ld_probe_rows),
      .i_ld_join_type  (ld_join_type),
      .i_ld_fanout_log2(ld_fanout_log2),
      .i_ld_ctx        (ld_ctx),
      .i_epoch         (epoch),
      .o_bound_valid   (bound_valid),
      .o_bound         (bound),
      .o_bank_log2     (bank_log2),
      .i_run           (run),
      .o_done          (done),
      .i_release       (release_slot),
      .o_lock_req      (lock_req),
      .i_lock_grant    (lock_grant),
      .o_col_req       (col_req),
      .o_col_probe     (col_probe),
      .i_col_take      (col_take),
      .o_part_cmd_valid(part_cmd_valid),
      .o_part_cmd      (part_cmd),
      .i_part_cmd_take (part_cmd_take),
      .i_part_done     (part_done),
      .o_info_req      (info_req),
      .o_info_side     (info_side),
      .o_info_part     (info_part),
      .i_info_valid    (info_valid),
      .i_info          (info),
      .o_read_cmd_valid(read_cmd_valid),
      .o_read_cmd      (read_cmd),
      .i_read_cmd_take (read_cmd_take),
      .i_probe_done    (probe_done),
      .o_scan_start    (scan_start),
      .i_scan_done     (scan_done),
      .o_log_hold      (log_hold),
      .o_log_restart   (log_restart),
      .i_log_quiet     (log_quiet),
      .o_bank_bump     (bank_bump),
      .i_bank_swept    (bank_swept),
      .o_list_free     (list_free),
      .i_list_free_done(list_free_done)
  );

  // ===========================================================================
  // Job and expected values
  // ===========================================================================

  // records of each partition of each side, and the partitions that must be
  // read, from the result table of the specification
  int         records      [2] [PARTS];
  int         fanout;
  join_type_e join_type;
  int         expect_parts [$];
  int         info_latency;
  int         ready_pct;

  function automatic longint spec_bound(longint build_rows, longint probe_rows, longint parts);
    longint build_data;
    longint probe_data;
    build_data = build_rows / 128 + parts;
    probe_data = probe_rows / 128 + parts;
    return build_data + build_data / 1024 + parts + probe_data + probe_data / 1024 + parts +
        build_rows / 128 + 1;
  endfunction

  function automatic int spec_group_log2(longint build_rows, longint parts);
    longint per_part;
    int     group;
    per_part = (build_rows + parts - 1) / parts;
    group    = 1;
    while (group < BANKS && 512 * longint'(group) < per_part) group = group * 2;
    return $clog2(group);
  endfunction

  function automatic bit pairs_possible(int build_records, int probe_records, join_type_e kind);
    bit has_match;
    has_match = build_records > 0 && probe_records > 0;
    case (kind)
      JT_LEFT, JT_ANTI: return has_match || probe_records > 0;
      JT_RIGHT:         return has_match || build_records > 0;
      JT_FULL:          return build_records > 0 || probe_records > 0;
      default:          return has_match;
    endcase
  endfunction

  function automatic bit outer_scan(join_type_e kind);
    return kind == JT_RIGHT || kind == JT_FULL;
  endfunction

  // ===========================================================================
  // Unit models
  // ===========================================================================

  typedef enum int {
    PH_IDLE,
    PH_SIDES,
    PH_PARTS,
    PH_DONE
  } phase_e;

  phase_e phase;
  int     lock_wait;
  side_e  side_expect;
  bit     side_col_seen;
  bit     side_cmd_seen;
  int     side_done_due;
  int     info_due        [$];
  side_e  info_side_q     [$];
  int     info_part_q     [$];
  int     next_info_part;
  side_e  next_info_side;
  int     read_index;
  bit     read_build_seen;
  int     probe_due;
  int     scan_due;
  bit     scan_expected;
  bit     dirty;
  bit     clean_done;
  int     free_due;
  int     quiet_wait;
  int     parts_done;
  bit     done_seen;
  int     restarts;
  int     loop_start;
  int     loop_cycles;

  task automatic models_reset();
    phase         = PH_IDLE;
    lock_wait     = -1;
    side_expect   = SIDE_BUILD;
    side_col_seen = 1'b0;
    side_cmd_seen = 1'b0;
    side_done_due = -1;
    info_due.delete();
    info_side_q.delete();
    info_part_q.delete();
    next_info_part  = 0;
    next_info_side  = SIDE_BUILD;
    read_index      = 0;
    read_build_seen = 1'b0;
    probe_due       = -1;
    scan_due        = -1;
    scan_expected   = 1'b0;
    dirty           = 1'b0;
    clean_done      = 1'b0;
    free_due        = -1;
    quiet_wait      = 0;
    parts_done      = 0;
    done_seen       = 1'b0;
    restarts        = 0;
    loop_start      = -1;
    loop_cycles     = -1;
  endtask

  task automatic quiet_inputs();
    lock_grant     = 1'b0;
    col_take       = 1'b0;
    part_cmd_take  = 1'b0;
    part_done      = 1'b0;
    info_valid     = 1'b0;
    read_cmd_take  = 1'b0;
    probe_done     = 1'b0;
    scan_done      = 1'b0;
    list_free_done = 1'b0;
    log_quiet      = 1'b0;
  endtask

  // One call a cycle, just after the rising edge: sample the outputs the DUT
  // shows now and set the inputs it takes at the next edge.
  task automatic step();
    quiet_inputs();

    // lock
    if (lock_req) begin
      if (lock_wait < 0) lock_wait = $urandom_range(8);
      else if (lock_wait > 0) lock_wait--;
      lock_grant = (lock_wait == 0);
    end else begin
      lock_wait = -1;
    end
    if (!run && (col_req || part_cmd_valid || read_cmd_valid || info_req || log_hold))
      $fatal(1, "request while the sequencer does not run the phases");

    // side commands
    if (col_req) begin
      if (phase != PH_SIDES || side_col_seen) $fatal(1, "column command out of place");
      if (col_probe != (side_expect == SIDE_PROBE)) $fatal(1, "column command side %b", col_probe);
      if (chance(ready_pct)) begin
        col_take      = 1'b1;
        side_col_seen = 1'b1;
      end
    end
    if (part_cmd_valid) begin
      if (phase != PH_SIDES || side_cmd_seen) $fatal(1, "partitioner command out of place");
      if (part_cmd.side != side_expect || int'(part_cmd.fanout_log2) != $clog2(
              fanout
          ) || part_cmd.tag !=
          '{slot: slot_t'(SLOT), epoch: epoch}
          || part_cmd.ctx != ld_ctx)
        $fatal(1, "partitioner command fields %p", part_cmd);
      if (chance(ready_pct)) begin
        part_cmd_take = 1'b1;
        side_cmd_seen = 1'b1;
      end
    end
    if (phase == PH_SIDES && side_col_seen && side_cmd_seen && side_done_due < 0)
      side_done_due = cycle + 1 + $urandom_range(40);
    if (side_done_due >= 0 && cycle >= side_done_due) begin
      part_done     = 1'b1;
      side_done_due = -1;
      side_col_seen = 1'b0;
      side_cmd_seen = 1'b0;
      if (side_expect == SIDE_BUILD) begin
        side_expect = SIDE_PROBE;
      end else begin
        phase      = PH_PARTS;
        loop_start = cycle;
      end
    end

    // partition lookups, answered in order after a fixed latency
    if (info_req) begin
      if (phase != PH_PARTS) $fatal(1, "partition lookup before both sides are done");
      if (info_side != next_info_side || int'(info_part) != next_info_part)
        $fatal(
            1,
            "lookup side %0d partition %0d, expected %0d %0d",
            info_side,
            info_part,
            next_info_side,
            next_info_part
        );
      info_due.push_back(cycle + info_latency - 1);
      info_side_q.push_back(info_side);
      info_part_q.push_back(int'(info_part));
      if (next_info_side == SIDE_BUILD) begin
        next_info_side = SIDE_PROBE;
      end else begin
        next_info_side = SIDE_BUILD;
        next_info_part++;
      end
    end
    if (info_due.size() != 0 && info_due[0] <= cycle) begin
      void'(info_due.pop_front());
      info_valid = 1'b1;
      info.records = 32'(records[info_side_q[0]][info_part_q[0]]);
      info.index_page = page_idx_t'({info_side_q[0], 8'(info_part_q[0])});
      void'(info_side_q.pop_front());
      void'(info_part_q.pop_front());
    end

    // chain log and banks between partitions
    if (log_hold) begin
      if (!dirty) $fatal(1, "log restart without a partition to clear");
      if (quiet_wait == 0) quiet_wait = 1 + $urandom_range(30);
    end
    log_quiet = log_hold && quiet_wait == 1;
    if (quiet_wait > 1) quiet_wait--;
    if (log_restart || bank_bump || list_free) begin
      if (!(log_restart && bank_bump && list_free))
        $fatal(1, "log restart, bank bump and list free apart");
      if (!log_hold || quiet_wait != 1) $fatal(1, "log restart before the log was quiet");
      if (free_due >= 0) $fatal(1, "second list free");
      free_due   = cycle + 1 + $urandom_range(20);
      swept_due  = cycle + (chance(30) ? 258 : 2);
      quiet_wait = 0;
      restarts++;
    end
    if (free_due >= 0 && cycle >= free_due) begin
      list_free_done = 1'b1;
      free_due       = -1;
      clean_done     = 1'b1;
    end

    // partition reads
    if (read_cmd_valid) begin
      int part;
      if (!bank_swept) $fatal(1, "partition read command before the banks were swept");
      if (read_index >= expect_parts.size()) $fatal(1, "read command past the last partition");
      part = expect_parts[read_index];
      if (dirty && !clean_done) $fatal(1, "partition %0d read before the table was cleared", part);
      if (read_cmd.kind != (read_build_seen ? KIND_PROBE : KIND_BUILD) || read_cmd.tag !=
          '{slot: slot_t'(SLOT), epoch: epoch}
          || read_cmd.ctx != ld_ctx)
        $fatal(1, "read command fields %p", read_cmd);
      if (int'(read_cmd.info.records) != records[read_build_seen][part] ||
          read_cmd.info.index_page != page_idx_t'({read_build_seen, 8'(part)}))
        $fatal(1, "read command for partition %0d carries %p", part, read_cmd.info);
      if (chance(ready_pct)) begin
        read_cmd_take = 1'b1;
        if (!read_build_seen) begin
          read_build_seen = 1'b1;
        end else begin
          read_build_seen = 1'b0;
          probe_due       = cycle + 2 + $urandom_range(60);
        end
      end
    end
    if (probe_due >= 0 && cycle >= probe_due) begin
      probe_done = 1'b1;
      probe_due  = -1;
      dirty      = 1'b1;
      clean_done = 1'b0;
      if (outer_scan(join_type)) scan_expected = 1'b1;
      else parts_done++;
    end
    if (scan_start) begin
      if (!scan_expected) $fatal(1, "scan start out of place");
      scan_expected = 1'b0;
      scan_due      = cycle + 2 + $urandom_range(40);
    end
    if (scan_due >= 0 && cycle >= scan_due) begin
      scan_done = 1'b1;
      scan_due  = -1;
      parts_done++;
    end
    if (probe_done || scan_done) read_index = parts_done;

    if (done) begin
      if (done_seen || parts_done != expect_parts.size() || scan_expected || scan_due >= 0)
        $fatal(1, "done after %0d of %0d partitions", parts_done, expect_parts.size());
      done_seen   = 1'b1;
      loop_cycles = cycle - loop_start;
    end
    bank_swept = cycle >= swept_due;
  endtask

  // ===========================================================================
  // Job driver
  // ===========================================================================

  task automatic commit_job(longint build_rows, longint probe_rows, int fanout_log2,
                            join_type_e kind);
    commit         = 1'b1;
    ld_build_rows  = row_t'(build_rows);
    ld_probe_rows  = row_t'(probe_rows);
    ld_join_type   = kind;
    ld_fanout_log2 = 4'(fanout_log2);
    ld_ctx         = ctx_t'($urandom);
    fanout         = 1 << fanout_log2;
    join_type      = kind;
    tick();
    commit = 1'b0;
    epoch  = epoch + 1'b1;
    for (int wait_cycles = 0; !bound_valid; wait_cycles++) begin
      if (wait_cycles > 6) $fatal(1, "bound not ready");
      tick();
    end
    if (longint'(bound) != spec_bound(build_rows, probe_rows, fanout))
      $fatal(
          1,
          "bound %0d for B %0d P %0d F %0d, expected %0d",
          bound,
          build_rows,
          probe_rows,
          fanout,
          spec_bound(
              build_rows, probe_rows, fanout
          )
      );
    if (int'(bank_log2) != spec_group_log2(build_rows, fanout))
      $fatal(1, "bank group log2 %0d for B %0d F %0d", bank_log2, build_rows, fanout);
  endtask

  // empty_pct: chance that a side of a partition is empty
  task automatic fill_records(int empty_pct);
    expect_parts.delete();
    for (int part = 0; part < PARTS; part++) begin
      for (int side = 0; side < 2; side++) begin
        records[side][part] = chance(empty_pct) ? 0 : 1 + $urandom_range(5000);
      end
      if (part < fanout && pairs_possible(records[0][part], records[1][part], join_type))
        expect_parts.push_back(part);
    end
  endtask

  // every partition empty on both sides except busy_parts random ones
  task automatic fill_sparse(int busy_parts);
    bit busy[PARTS];
    for (int count = 0; count < busy_parts; count++) busy[$urandom_range(fanout-1)] = 1'b1;
    expect_parts.delete();
    for (int part = 0; part < PARTS; part++) begin
      for (int side = 0; side < 2; side++) begin
        records[side][part] = busy[part] ? 1 + $urandom_range(500) : 0;
      end
      if (part < fanout && pairs_possible(records[0][part], records[1][part], join_type))
        expect_parts.push_back(part);
    end
  endtask

  task automatic run_job(int limit);
    int start = cycle;
    models_reset();
    phase = PH_SIDES;
    run   = 1'b1;
    while (!done_seen) begin
      if (cycle - start > limit) $fatal(1, "job did not finish in %0d cycles", limit);
      tick();
      step();
    end
    run = 1'b0;
    tick();
    step();
    if (!lock_req) $fatal(1, "lock dropped before the slot release");
    release_slot = 1'b1;
    tick();
    step();
    release_slot = 1'b0;
    tick();
    step();
    if (lock_req) $fatal(1, "lock held after the slot release");
    if (restarts != ((expect_parts.size() > 1) ? expect_parts.size() - 1 : 0))
      $fatal(1, "%0d log restarts for %0d partitions", restarts, expect_parts.size());
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_phases();
    for (int job = 0; job < 40; job++) begin
      int fanout_log2 = 1 + $urandom_range($clog2(PARTS) - 1);
      commit_job($urandom_range(200000), $urandom_range(200000), fanout_log2,
                 join_type_e'($urandom_range(5)));
      fill_records($urandom_range(60));
      run_job(200000);
    end
  endtask

  // Every partition empty: the job must cost a few cycles a partition.
  task automatic test_empty();
    commit_job(0, 0, $clog2(PARTS), JT_FULL);
    fill_records(100);
    begin
      int start = cycle;
      run_job(PARTS * 4 + 400);
      $display("empty: %0d partitions in %0d cycles", PARTS, cycle - start);
    end
  endtask

  // bound corners, with the largest row counts
  task automatic test_bound();
    longint rows[5] = '{0, 1, 127, 128, 64'hFFFF_FFFF};
    for (int fanout_log2 = 1; fanout_log2 <= $clog2(PARTS); fanout_log2++) begin
      foreach (rows[build]) begin
        foreach (rows[probe]) commit_job(rows[build], rows[probe], fanout_log2, JT_INNER);
      end
    end
  endtask

  // The run drops in mid-phase: the controller stops, keeps the lock to the
  // release, and the next job runs from the start.
  task automatic test_kill();
    for (int job = 0; job < 20; job++) begin
      int stop_at;
      commit_job($urandom_range(50000), $urandom_range(50000), 1 + $urandom_range(3),
                 join_type_e'($urandom_range(5)));
      fill_records(30);
      models_reset();
      phase   = PH_SIDES;
      run     = 1'b1;
      stop_at = cycle + 1 + $urandom_range(800);
      while (cycle < stop_at && !done_seen) begin
        tick();
        step();
      end
      // The lock unit keeps the grant until the slot release, and it takes
      // any command still offered, so none may be offered once the run drops.
      run = 1'b0;
      begin
        logic grant = lock_grant;
        quiet_inputs();
        lock_grant = grant;
      end
      #1;
      if (col_req || part_cmd_valid || read_cmd_valid || info_req || log_hold)
        $fatal(1, "request offered in the cycle the run dropped");
      tick();
      if (col_req || part_cmd_valid || read_cmd_valid || info_req || log_hold)
        $fatal(1, "requests after the run dropped");
      release_slot = 1'b1;
      tick();
      release_slot = 1'b0;
      lock_grant   = 1'b0;
      tick();
      if (lock_req) $fatal(1, "lock held after the slot release");
    end
    commit_job(3000, 3000, 2, JT_LEFT);
    fill_records(20);
    run_job(100000);
  endtask

  // Cost of the partition loop at the widest fan-out, from the probe side's
  // done to the job's done, with the top level's lookup latency.
  task automatic test_loop_cost();
    int limit;
    info_latency = 3;
    ready_pct    = 100;
    commit_job(0, 0, $clog2(PARTS), JT_FULL);
    fill_records(100);
    run_job(PARTS * 12 + 400);
    $display("loop: %0d partitions, all empty, %0d cycles", PARTS, loop_cycles);
    limit = 2 * PARTS + 16;
    if (loop_cycles > limit)
      $fatal(1, "partition loop took %0d cycles, more than %0d", loop_cycles, limit);
    commit_job(4000, 4000, $clog2(PARTS), JT_INNER);
    fill_sparse(4);
    run_job(PARTS * 12 + 2000);
    $display("loop: %0d partitions, %0d of them read, %0d cycles", PARTS, expect_parts.size(),
             loop_cycles);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "phases";
    commit         = 1'b0;
    run            = 1'b0;
    release_slot   = 1'b0;
    epoch          = '0;
    log_quiet      = 1'b0;
    info_latency   = 1 + $urandom_range(4);
    ready_pct      = 30 + $urandom_range(70);
    ld_build_rows  = '0;
    ld_probe_rows  = '0;
    ld_join_type   = JT_INNER;
    ld_fanout_log2 = 4'd1;
    ld_ctx         = '0;
    models_reset();
    quiet_inputs();
    tick(4);
    rst_n = 1'b1;
    tick(2);
    case (test_name)
      "phases": test_phases();
      "empty": test_empty();
      "bound": test_bound();
      "kill": test_kill();
      "loop_cost": test_loop_cost();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
