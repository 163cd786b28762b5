// =============================================================================
// tb_mhj_run_gen.sv : unit testbench of the run generator
// =============================================================================

module tb_mhj_run_gen #(
    parameter bit SMALL = 1'b0
);

  import mhj_pkg::*;

  localparam build_e BUILD = SMALL ? BUILD_SMALL : BUILD_LARGE;
  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int GROUP = 16;
  localparam int DEFAULT_MAX_CYCLES = 2_000_000;

  typedef enum int {
    KEYS_RANDOM,
    KEYS_EQUAL,
    KEYS_SORTED,
    KEYS_REVERSED,
    KEYS_FEW
  } key_mode_e;

  typedef struct {
    int         gap;
    beat_hdr_t  hdr;
    norm_lane_t lane[LANES];
  } tb_beat_t;

  typedef sort_rec_t run_t[$];

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned kill_cycle = 0;
  int unsigned max_cycles = DEFAULT_MAX_CYCLES;
  string       test_name;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                    beat_valid = 1'b0;
  logic                    beat_ready;
  beat_hdr_t               beat_hdr = '0;
  norm_lane_t              beat_lane         [LANES];
  logic                    rec_valid;
  logic                    rec_ready = 1'b0;
  rec_hdr_t                rec_hdr;
  sort_rec_t               rec               [LANES];
  slot_state_t             slot_state        [SLOTS];
  logic        [SLOTS-1:0] slot_clear = '0;
  logic        [SLOTS-1:0] slot_idle;

  mhj_run_gen #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat_hdr  (beat_hdr),
      .i_beat_lane (beat_lane),
      .o_rec_valid (rec_valid),
      .i_rec_ready (rec_ready),
      .o_rec_hdr   (rec_hdr),
      .o_rec       (rec),
      .i_slot_state(slot_state),
      .i_slot_clear(slot_clear),
      .o_slot_idle (slot_idle)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic longint unsigned rand64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int urand(int limit);
    return int'(rand64() % 64'(limit));
  endfunction

  // ===========================================================================
  // Model: groups of 16 input records in arrival order, each sorted
  // ===========================================================================

  tb_beat_t    in_q            [$];
  key_t        keys_scratch    [$];
  row_t        rows_scratch    [$];
  run_t        exp_runs        [$];
  bit          exp_empty_last;
  job_tag_t    stream_tag;
  bit          stream_killed;
  bit          stream_done;
  int          gap_pct = 0;
  int          empty_pct = 0;
  int          stall_pct = 0;
  int          records_out = 0;
  int          runs_out = 0;
  int unsigned first_out_cycle;
  int unsigned last_out_cycle;

  function automatic void sort_run(ref sort_rec_t run[$]);
    run.sort();
  endfunction

  // Builds the beats of one stream and the runs it must produce.
  function automatic void make_stream(job_tag_t tag, int records, key_mode_e mode);
    sort_rec_t all               [$];
    key_t      key;
    key_t      few               [4];
    int        placed;
    int        last_beat_records;
    for (int index = 0; index < 4; index++) few[index] = {rand64(), rand64()};
    key = {rand64(), rand64()};
    for (int index = 0; index < records; index++) begin
      key_t lane_key;
      row_t row;
      case (mode)
        KEYS_EQUAL:    lane_key = {key[KEY_W-1:32], 32'(rand64())};
        KEYS_SORTED:   lane_key = {32'd0, 32'(index), 64'(rand64())};
        KEYS_REVERSED: lane_key = {32'd7, 32'(records - index), 64'(rand64())};
        KEYS_FEW:      lane_key = few[urand(4)];
        default:       lane_key = {rand64(), rand64()};
      endcase
      row = (mode == KEYS_EQUAL || mode == KEYS_SORTED) ? row_t'(index) : row_t'(rand64());
      all.push_back(sort_rec(lane_key, row));
      keys_scratch.push_back(lane_key);
      rows_scratch.push_back(row);
    end

    // beats with random lane gaps
    placed = 0;
    last_beat_records = 0;
    while (placed < records) begin
      tb_beat_t beat;
      beat.gap = (urand(100) < gap_pct) ? urand(6) : 0;
      beat.hdr = '{tag: tag, kind: KIND_SORT, last: 1'b0};
      last_beat_records = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        beat.lane[lane] = '0;
        beat.lane[lane].key = {rand64(), rand64()};
        beat.lane[lane].row = row_t'(rand64());
        if (placed < records && urand(100) >= empty_pct) begin
          beat.lane[lane].valid = 1'b1;
          beat.lane[lane].key = keys_scratch[placed];
          beat.lane[lane].row = rows_scratch[placed];
          beat.lane[lane].hash = hash_t'(rand64());
          beat.lane[lane].never_match = 1'(rand64());
          placed++;
          last_beat_records++;
        end
      end
      in_q.push_back(beat);
    end
    // A trailing beat without records ends some streams.
    if (records == 0 || urand(4) == 0) begin
      tb_beat_t beat;
      beat.gap = 0;
      beat.hdr = '{tag: tag, kind: KIND_SORT, last: 1'b0};
      for (int lane = 0; lane < LANES; lane++) begin
        beat.lane[lane] = '0;
        beat.lane[lane].key = {rand64(), rand64()};
      end
      in_q.push_back(beat);
      last_beat_records = 0;
    end
    in_q[in_q.size()-1].hdr.last = 1'b1;

    exp_runs.delete();
    for (int start = 0; start < records; start += GROUP) begin
      sort_rec_t run[$];
      for (int index = start; index < records && index < start + GROUP; index++) begin
        run.push_back(all[index]);
      end
      sort_run(run);
      exp_runs.push_back(run);
    end
    exp_empty_last = (records % GROUP == 0) && last_beat_records == 0;
    keys_scratch.delete();
    rows_scratch.delete();
    stream_tag = tag;
    stream_killed = 1'b0;
    stream_done = 1'b0;
    records_out = 0;
    runs_out = 0;
    first_out_cycle = 0;
  endfunction

  // ===========================================================================
  // Beat driver and output checker
  // ===========================================================================

  bit        in_fire;
  bit        out_fire;
  sort_rec_t cur_run  [$];

  // Transfers are sampled at the rising edge, before the design's registers move.
  always @(posedge clk) begin
    in_fire  = rst_n && beat_valid && beat_ready;
    out_fire = rst_n && rec_valid && rec_ready;
    if (!rst_n && (beat_ready || rec_valid)) $fatal(1, "port active in reset");
    if (out_fire) check_beat();
  end

  always @(negedge clk) begin
    if (in_fire) begin
      void'(in_q.pop_front());
      beat_valid = 1'b0;
    end
    if (!beat_valid && in_q.size() != 0) begin
      if (in_q[0].gap != 0) begin
        in_q[0].gap--;
      end else begin
        beat_valid = 1'b1;
        beat_hdr   = in_q[0].hdr;
        for (int lane = 0; lane < LANES; lane++) beat_lane[lane] = in_q[0].lane[lane];
      end
    end
    rec_ready = urand(100) >= stall_pct;
  end

  function automatic bit tag_dead(job_tag_t tag);
    return !beat_live(slot_state[tag.slot], tag.epoch);
  endfunction

  function automatic void check_beat();
    int count;
    // A kill reaches the valid one cycle late, and the run writer drops the
    // beat offered in that cycle.
    if (tag_dead(rec_hdr.tag) && stream_killed && cycle == kill_cycle) return;
    if (tag_dead(rec_hdr.tag)) $fatal(1, "beat of dead tag %h", rec_hdr.tag);
    if (rec_hdr.tag != stream_tag) $fatal(1, "beat tag %h, stream %h", rec_hdr.tag, stream_tag);
    if (stream_done) $fatal(1, "beat after the stream's last beat");
    if (first_out_cycle == 0) first_out_cycle = cycle;
    last_out_cycle = cycle;
    count = 0;
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      if (rec_hdr.mask[lane]) begin
        if (lane >= LANES || lane != count) $fatal(1, "mask %b not packed", rec_hdr.mask);
        cur_run.push_back(rec[lane]);
        count++;
      end
    end
    records_out += count;
    if (count == 0) begin
      if (!exp_empty_last || exp_runs.size() != 0 || cur_run.size() != 0 || !rec_hdr.last ||
          rec_hdr.run_last) begin
        $fatal(1, "unexpected empty beat (run_last %0d last %0d, %0d runs left)", rec_hdr.run_last,
               rec_hdr.last, exp_runs.size());
      end
      stream_done = 1'b1;
      return;
    end
    if (!rec_hdr.run_last) begin
      if (count != LANES) $fatal(1, "short beat inside a run");
      if (rec_hdr.last) $fatal(1, "last without run_last");
      if (cur_run.size() >= GROUP) $fatal(1, "run longer than %0d", GROUP);
      return;
    end
    if (exp_runs.size() == 0) $fatal(1, "more runs than expected");
    if (cur_run.size() != exp_runs[0].size()) begin
      $fatal(1, "run %0d has %0d records, expected %0d", runs_out, cur_run.size(),
             exp_runs[0].size());
    end
    foreach (cur_run[index]) begin
      if (cur_run[index] != exp_runs[0][index]) begin
        $fatal(1, "run %0d record %0d: %h, expected %h", runs_out, index, cur_run[index],
               exp_runs[0][index]);
      end
    end
    void'(exp_runs.pop_front());
    cur_run.delete();
    runs_out++;
    if (rec_hdr.last != (exp_runs.size() == 0 && !exp_empty_last)) begin
      $fatal(1, "last flag %0d on run %0d", rec_hdr.last, runs_out - 1);
    end
    if (rec_hdr.last) stream_done = 1'b1;
  endfunction

  // ===========================================================================
  // Test steps
  // ===========================================================================

  epoch_t epoch_next = 8'd1;

  task automatic reset_dut();
    rst_n = 1'b0;
    in_q.delete();
    beat_valid = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) slot_state[slot] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The design takes liveness one cycle late, so a job's first beat follows
  // its commit by at least a cycle, as it does in the engine.
  task automatic open_job(input int slot, output job_tag_t tag);
    tag = '{slot: slot_t'(slot), epoch: epoch_next};
    epoch_next++;
    slot_state[slot] = '0;
    slot_state[slot].active = 1'b1;
    slot_state[slot].epoch = tag.epoch;
    @(negedge clk);
  endtask

  task automatic wait_stream();
    int unsigned start;
    start = cycle;
    while (!stream_done) begin
      @(negedge clk);
      if (cycle - start > 200_000) $fatal(1, "stream did not finish");
    end
    if (exp_runs.size() != 0) $fatal(1, "%0d runs missing", exp_runs.size());
    repeat (2) @(negedge clk);
    if (!(&slot_idle)) $fatal(1, "slots not idle after the stream: %b", slot_idle);
  endtask

  task automatic run_one(int records, key_mode_e mode);
    job_tag_t tag;
    open_job(urand(SLOTS), tag);
    make_stream(tag, records, mode);
    wait_stream();
    $display("- stream of %0d records, mode %0d: %0d runs", records, mode, runs_out);
  endtask

  // Kills the stream after a random number of input beats, then checks that
  // nothing of it leaves and that the next job on the slot sorts correctly.
  task automatic run_kill(int records);
    job_tag_t tag;
    int       slot;
    int       beats_before;
    slot = urand(SLOTS);
    open_job(slot, tag);
    make_stream(tag, records, KEYS_RANDOM);
    beats_before = urand(in_q.size());
    while (in_q.size() > beats_before && !stream_done) @(negedge clk);
    repeat (urand(8)) @(negedge clk);
    slot_state[slot].kill = 1'b1;
    slot_state[slot].kill_epoch = tag.epoch;
    stream_killed = 1'b1;
    kill_cycle = cycle;
    repeat (urand(20)) @(negedge clk);
    in_q.delete();
    beat_valid = 1'b0;
    repeat (40) @(negedge clk);
    if (!slot_idle[slot]) $fatal(1, "slot %0d not idle after kill", slot);
    slot_clear[slot] = 1'b1;
    @(negedge clk);
    slot_clear[slot] = 1'b0;
    slot_state[slot] = '0;
    cur_run.delete();
    $display("- kill after %0d of %0d records out", records_out, records);
    run_one(1 + urand(100), KEYS_RANDOM);
  endtask

  task automatic run_throughput(int records);
    job_tag_t tag;
    real      rate;
    gap_pct   = 0;
    empty_pct = 0;
    stall_pct = 0;
    open_job(0, tag);
    make_stream(tag, records, KEYS_RANDOM);
    wait_stream();
    rate = real'(records) / real'(last_out_cycle - first_out_cycle + 1);
    $display("- throughput %0.2f records a cycle over %0d records", rate, records);
    if (rate < 0.9 * LANES) $fatal(1, "throughput %0.2f below %0.2f", rate, 0.9 * LANES);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    longint seed;
    for (int lane = 0; lane < LANES; lane++) beat_lane[lane] = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (seed * 64'hD6E8_FEB8_6659_FD93);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    reset_dut();

    case (test_name)
      "random": begin
        gap_pct   = 30;
        empty_pct = 20;
        stall_pct = 30;
        for (int index = 0; index < 40; index++) begin
          run_one(urand(200), key_mode_e'(urand(5)));
        end
      end
      "sizes": begin
        int sizes[] = '{1, 16, 17, 1025, 15, 32, 33, 0, 2};
        gap_pct   = 20;
        empty_pct = 25;
        stall_pct = 20;
        foreach (sizes[index]) run_one(sizes[index], KEYS_RANDOM);
      end
      "equal": begin
        stall_pct = 40;
        empty_pct = 10;
        run_one(1025, KEYS_EQUAL);
        run_one(64, KEYS_EQUAL);
        run_one(300, KEYS_FEW);
      end
      "presorted": begin
        stall_pct = 10;
        run_one(1024, KEYS_SORTED);
        run_one(517, KEYS_REVERSED);
      end
      "backpressure": begin
        gap_pct   = 50;
        empty_pct = 50;
        stall_pct = 80;
        for (int index = 0; index < 10; index++) run_one(1 + urand(300), KEYS_RANDOM);
      end
      "kill": begin
        gap_pct   = 20;
        empty_pct = 20;
        stall_pct = 30;
        for (int index = 0; index < 12; index++) run_kill(20 + urand(200));
      end
      "reset": begin
        job_tag_t tag;
        stall_pct = 20;
        open_job(0, tag);
        make_stream(tag, 500, KEYS_RANDOM);
        repeat (60) @(negedge clk);
        reset_dut();
        cur_run.delete();
        run_one(100, KEYS_RANDOM);
      end
      "throughput": run_throughput(4096);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
