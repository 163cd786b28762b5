// =============================================================================
// tb_mhj_hash_table.sv : unit testbench of the hash build and probe unit
// =============================================================================

module tb_mhj_hash_table #(
    parameter bit SMALL = 1'b0
);

  import mhj_pkg::*;

  localparam build_e BUILD = SMALL ? BUILD_SMALL : BUILD_LARGE;
  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int BANKS = num_banks(BUILD);

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int WAIT_LIMIT = 400_000;
  localparam int SWEEP_CYCLES = 256;
  localparam int WAYS = BUCKET_SLOTS;
  localparam int NUM_KINDS = 8;
  localparam int TB_LANES = 4;

  // {slot, epoch, kind, unit}
  typedef logic [SLOT_W+EPOCH_W+3+OUT_UNIT_W-1:0] pair_key_t;

  typedef struct packed {
    beat_hdr_t                 hdr;
    norm_lane_t [TB_LANES-1:0] lane;
  } tb_beat_t;

  typedef struct packed {
    key_t key;
    logic never_match;
  } tb_row_info_t;

  typedef struct {
    int         slot;
    join_type_e join_type;
    int         base;
    int         log2;
    int         build_rows;
    int         probe_rows;
    int         pool_size;
    int         dup_pct;
    int         match_pct;
    int         old_pct;
    int         never_pct;
    int         bucket_bits;
    int         full_key_copies;
    int         kill_after;
    bit         skip_bank_wait;
  } job_cfg_t;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  string       test_name;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                         beat_valid;
  logic                         beat_ready;
  beat_hdr_t                    beat_hdr;
  norm_lane_t                   beat_lane      [LANES];
  slot_job_t                    slot_job       [SLOTS];
  slot_state_t                  slot_state     [SLOTS];
  logic         [    SLOTS-1:0] slot_clear;
  logic         [    SLOTS-1:0] slot_idle;
  logic         [          3:0] bank_base      [SLOTS];
  logic         [          2:0] bank_log2      [SLOTS];
  logic                         gen_bump_valid;
  logic         [MAX_BANKS-1:0] gen_bump_mask;
  logic         [MAX_BANKS-1:0] bank_ready;
  logic         [    SLOTS-1:0] scan_start;
  logic                         done_valid;
  job_tag_t                     done_tag;
  stream_kind_e                 done_kind;
  logic                         res_valid;
  logic                         res_ready;
  beat_hdr_t                    res_hdr;
  res_lane_t                    res_lane       [LANES];
  err_evt_t                     err;

  mhj_hash_table #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_beat_valid     (beat_valid),
      .o_beat_ready     (beat_ready),
      .i_beat_hdr       (beat_hdr),
      .i_beat_lane      (beat_lane),
      .i_slot_job       (slot_job),
      .i_slot_state     (slot_state),
      .i_slot_clear     (slot_clear),
      .o_slot_idle      (slot_idle),
      .i_bank_base      (bank_base),
      .i_bank_group_log2(bank_log2),
      .i_gen_bump_valid (gen_bump_valid),
      .i_gen_bump_mask  (gen_bump_mask),
      .o_bank_ready     (bank_ready),
      .i_scan_start     (scan_start),
      .o_done_valid     (done_valid),
      .o_done_tag       (done_tag),
      .o_done_kind      (done_kind),
      .o_res_valid      (res_valid),
      .i_res_ready      (res_ready),
      .o_res_hdr        (res_hdr),
      .o_res_lane       (res_lane),
      .o_err            (err)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic longint unsigned rand64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int urand(int limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic key_t rand_key();
    return {rand64(), rand64()};
  endfunction

  // ===========================================================================
  // Stimulus knobs and bookkeeping
  // ===========================================================================

  int           stall_pct = 0;
  int           backpressure_pct = 0;
  bit           abort_all = 1'b0;
  longint       pairs_checked = 0;

  tb_beat_t     beat_q               [     SLOTS] [        $];
  int           beat_slot;
  bit           beat_fire;
  bit           res_fire;

  epoch_t       job_epoch            [     SLOTS];
  bit           job_running          [     SLOTS];
  bit           job_expect_full      [     SLOTS];
  bit           killed               [     SLOTS] [      256];
  int           exp_count            [pair_key_t];
  int           rcv_count            [pair_key_t];
  int           exp_total            [     SLOTS] [NUM_KINDS];
  int           rcv_total            [     SLOTS] [NUM_KINDS];
  bit           done_seen            [     SLOTS] [NUM_KINDS];
  bit           err_seen             [     SLOTS];
  int           stream_beats         [     SLOTS];
  int           fired_beats          [     SLOTS];
  int unsigned  probe_first_cycle    [     SLOTS];
  int unsigned  probe_last_cycle     [     SLOTS];
  bit           bump_busy = 1'b0;
  key_t         last_build_keys      [     SLOTS] [        $];
  tb_row_info_t row_info             [     row_t];

  // ===========================================================================
  // Beat driver
  // ===========================================================================

  task automatic idle_inputs();
    beat_valid     = 1'b0;
    beat_hdr       = '0;
    gen_bump_valid = 1'b0;
    gen_bump_mask  = '0;
    scan_start     = '0;
    slot_clear     = '0;
    res_ready      = 1'b0;
    for (int lane = 0; lane < LANES; lane++) beat_lane[lane] = '0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      beat_valid = 1'b0;
      beat_fire  = 1'b0;
      res_fire   = 1'b0;
      if (beat_ready) $fatal(1, "beat ready while in reset");
      if (res_valid) $fatal(1, "result valid while in reset");
      if (done_valid || err.valid) $fatal(1, "done or error while in reset");
    end else begin
      // transfers that happened at the last rising edge
      if (beat_fire) begin
        void'(beat_q[beat_slot].pop_front());
        fired_beats[beat_slot]++;
        if (beat_hdr.kind == KIND_PROBE) begin
          if (probe_first_cycle[beat_slot] == 0) probe_first_cycle[beat_slot] = cycle;
          probe_last_cycle[beat_slot] = cycle;
        end
        beat_valid = 1'b0;
      end
      check_events();
      check_idle();

      // next beat
      if (!beat_valid && urand(100) >= stall_pct) begin
        int start;
        start = urand(SLOTS);
        for (int step = 0; step < SLOTS && !beat_valid; step++) begin
          int slot;
          slot = (start + step) % SLOTS;
          if (beat_q[slot].size() != 0) begin
            beat_slot  = slot;
            beat_valid = 1'b1;
            beat_hdr   = beat_q[slot][0].hdr;
            for (int lane = 0; lane < LANES; lane++) beat_lane[lane] = beat_q[slot][0].lane[lane];
          end
        end
      end

      // A result is recorded when its transfer is decided, since the payload
      // changes at the edge that takes it.
      res_ready = urand(100) >= backpressure_pct;
      beat_fire = beat_valid && beat_ready;
      res_fire  = res_valid && res_ready;
      if (res_fire) record_results();
    end
  end

  // ===========================================================================
  // Result, done and error monitors
  // ===========================================================================

  function automatic pair_key_t make_key(int slot, epoch_t epoch, stream_kind_e kind,
                                         logic [OUT_UNIT_W-1:0] unit);
    return {slot_t'(slot), epoch, kind, unit};
  endfunction

  function automatic void record_results();
    int slot;
    slot = int'(res_hdr.tag.slot);
    if (slot >= SLOTS) $fatal(1, "result for slot %0d", slot);
    if (killed[slot][res_hdr.tag.epoch]) return;
    if (!job_running[slot] || res_hdr.tag.epoch != job_epoch[slot]) begin
      $fatal(1, "result for slot %0d epoch %0d with no running job", slot, res_hdr.tag.epoch);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int unit = 0; unit < OUT_UNITS; unit++) begin
        if (res_lane[lane].mask[unit]) begin
          pair_key_t key;
          key = make_key(slot, res_hdr.tag.epoch, res_hdr.kind, res_lane[lane].unit[unit]);
          rcv_count[key] = rcv_count.exists(key) ? rcv_count[key] + 1 : 1;
          rcv_total[slot][res_hdr.kind]++;
          pairs_checked++;
          if (!exp_count.exists(key) || rcv_count[key] > exp_count[key]) begin
            row_t build_row;
            row_t probe_row;
            build_row = res_lane[lane].unit[unit][63:32];
            probe_row = res_lane[lane].unit[unit][31:0];
            if (row_info.exists(build_row)) begin
              $display("build row %h key %h never %0d", build_row, row_info[build_row].key,
                       row_info[build_row].never_match);
            end
            if (row_info.exists(probe_row)) begin
              $display("probe row %h key %h never %0d", probe_row, row_info[probe_row].key,
                       row_info[probe_row].never_match);
            end
            $fatal(1, "slot %0d: unexpected pair kind %0d build %h probe %h (%0d of %0d)", slot,
                   res_hdr.kind, build_row, probe_row, rcv_count[key], exp_count.exists(key
                   ) ? exp_count[key] : 0);
          end
        end
      end
    end
  endfunction

  function automatic void check_events();
    if (done_valid) begin
      int slot;
      slot = int'(done_tag.slot);
      if (slot >= SLOTS || !job_running[slot] || done_tag.epoch != job_epoch[slot]) begin
        $fatal(1, "done for slot %0d epoch %0d with no running job", slot, done_tag.epoch);
      end
      if (done_seen[slot][done_kind])
        $fatal(1, "second done kind %0d on slot %0d", done_kind, slot);
      if (!slot_idle[slot]) $fatal(1, "done on slot %0d while the slot is not idle", slot);
      done_seen[slot][done_kind] = 1'b1;
    end
    if (err.valid) begin
      int slot;
      slot = int'(err.tag.slot);
      if (slot >= SLOTS || !job_running[slot] || err.tag.epoch != job_epoch[slot] ||
          !job_expect_full[slot] || err.status != ST_BUCKET_FULL) begin
        $fatal(1, "unexpected error event slot %0d epoch %0d status %0d", slot, err.tag.epoch,
               err.status);
      end
      err_seen[slot] = 1'b1;
    end
  endfunction

  // A slot with results still owed must not look idle once its beats are in.
  function automatic void check_idle();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (job_running[slot] && !job_expect_full[slot] && !killed[slot][job_epoch[slot]] &&
          stream_beats[slot] != 0 && beat_q[slot].size() == 0 && slot_idle[slot] &&
          !done_seen[slot][KIND_PROBE]) begin
        if (rcv_total[slot][KIND_PROBE] != exp_total[slot][KIND_PROBE] ||
            rcv_total[slot][KIND_BUILD] != exp_total[slot][KIND_BUILD]) begin
          $fatal(1, "slot %0d idle with %0d of %0d probe results delivered", slot,
                 rcv_total[slot][KIND_PROBE], exp_total[slot][KIND_PROBE]);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Waits
  // ===========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_done(int slot, stream_kind_e kind);
    int waited;
    waited = 0;
    while (!done_seen[slot][kind] && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT)
        $fatal(1, "timed out waiting for done kind %0d on slot %0d", kind, slot);
    end
  endtask

  task automatic wait_error(int slot);
    int waited;
    waited = 0;
    while (!err_seen[slot] && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "timed out waiting for the error on slot %0d", slot);
    end
  endtask

  task automatic wait_idle(int slot);
    int waited;
    waited = 0;
    while (!slot_idle[slot] && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "timed out waiting for slot %0d idle", slot);
    end
  endtask

  task automatic wait_beats_sent(int slot);
    int waited;
    waited = 0;
    while (beat_q[slot].size() != 0 && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "timed out sending beats of slot %0d", slot);
    end
  endtask

  // ===========================================================================
  // Bank allocation
  // ===========================================================================

  function automatic logic [MAX_BANKS-1:0] group_mask(int base, int log2);
    logic [MAX_BANKS-1:0] mask;
    mask = '0;
    for (int bank = 0; bank < (1 << log2); bank++) mask[base+bank] = 1'b1;
    return mask;
  endfunction

  task automatic bump_banks(logic [MAX_BANKS-1:0] mask);
    while (bump_busy) @(negedge clk);
    bump_busy = 1'b1;
    gen_bump_valid = 1'b1;
    gen_bump_mask = mask;
    @(negedge clk);
    gen_bump_valid = 1'b0;
    gen_bump_mask  = '0;
    bump_busy      = 1'b0;
  endtask

  task automatic wait_banks_ready(logic [MAX_BANKS-1:0] mask);
    int waited;
    waited = 0;
    while ((bank_ready & mask) != mask && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "timed out waiting for banks %h", mask);
    end
  endtask

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    row_t row;
    key_t key;
    bit   never_match;
  } tb_row_t;

  function automatic hash_t row_hash(key_t key, int bucket_bits);
    hash_t hash;
    hash = key_hash(key);
    if (bucket_bits < BUCKET_W) hash[BUCKET_W-1:0] = hash[BUCKET_W-1:0] & ((1 << bucket_bits) - 1);
    return hash;
  endfunction

  function automatic int bucket_index(job_cfg_t cfg, key_t key);
    hash_t hash;
    int    bank;
    hash = row_hash(key, cfg.bucket_bits);
    bank = cfg.base + int'(hash[HASH_BANK_LSB+:BANK_W] & 4'((1 << cfg.log2) - 1));
    return bank * 256 + int'(hash[HASH_BUCKET_LSB+:BUCKET_W]);
  endfunction

  function automatic void expect_pair(int slot, stream_kind_e kind, row_t build_row,
                                      row_t probe_row);
    pair_key_t key;
    key = make_key(slot, job_epoch[slot], kind, {build_row, probe_row});
    exp_count[key] = exp_count.exists(key) ? exp_count[key] + 1 : 1;
    exp_total[slot][kind]++;
  endfunction

  // Expected pairs of each join type, row by row
  function automatic void model_join(job_cfg_t cfg, tb_row_t build[$], tb_row_t probe[$]);
    row_t matched_by_key[key_t] [$];
    bit   build_matched [row_t];
    int   slot;
    slot = cfg.slot;
    for (int index = 0; index < build.size(); index++) begin
      if (!build[index].never_match) matched_by_key[build[index].key].push_back(build[index].row);
    end

    for (int index = 0; index < probe.size(); index++) begin
      tb_row_t row;
      row_t    hits[$];
      row = probe[index];
      hits.delete();
      if (!row.never_match && matched_by_key.exists(row.key)) hits = matched_by_key[row.key];
      foreach (hits[hit]) build_matched[hits[hit]] = 1'b1;
      case (cfg.join_type)
        JT_INNER, JT_RIGHT: begin
          foreach (hits[hit]) expect_pair(slot, KIND_PROBE, hits[hit], row.row);
        end
        JT_LEFT, JT_FULL: begin
          foreach (hits[hit]) expect_pair(slot, KIND_PROBE, hits[hit], row.row);
          if (hits.size() == 0) expect_pair(slot, KIND_PROBE, ROW_NONE, row.row);
        end
        JT_SEMI: if (hits.size() != 0) expect_pair(slot, KIND_PROBE, ROW_NONE, row.row);
        JT_ANTI: if (hits.size() == 0) expect_pair(slot, KIND_PROBE, ROW_NONE, row.row);
        default: $fatal(1, "bad join type");
      endcase
    end

    if (cfg.join_type inside {JT_RIGHT, JT_FULL}) begin
      for (int index = 0; index < build.size(); index++) begin
        if (build[index].never_match) begin
          expect_pair(slot, KIND_BUILD, build[index].row, ROW_NONE);
        end else if (!build_matched.exists(build[index].row)) begin
          expect_pair(slot, KIND_SCAN, build[index].row, ROW_NONE);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Row generation
  // ===========================================================================

  function automatic void make_rows(job_cfg_t cfg, ref tb_row_t build[$], ref tb_row_t probe[$]);
    int fill[int];
    key_t pool[$];
    key_t kept[$];
    row_t build_base;
    row_t probe_base;
    int slot;
    slot       = cfg.slot;
    build_base = row_t'(urand(1 << 30));
    probe_base = row_t'(urand(1 << 30)) + 32'h4000_0000;

    for (int index = 0; index < cfg.build_rows; index++) begin
      tb_row_t row;
      bit      placed;
      row.row         = build_base + row_t'(index);
      row.never_match = urand(100) < cfg.never_pct;
      placed          = 1'b0;
      if (row.never_match) begin
        row.key = (pool.size() != 0 && urand(2) == 0) ? pool[urand(pool.size())] : rand_key();
        placed  = 1'b1;
      end else begin
        for (int attempt = 0; attempt < 8 && !placed; attempt++) begin
          int bucket;
          if (pool.size() != 0 && (pool.size() >= cfg.pool_size || urand(100) < cfg.dup_pct)) begin
            row.key = pool[urand(pool.size())];
          end else begin
            row.key = rand_key();
          end
          bucket = bucket_index(cfg, row.key);
          if (!fill.exists(bucket)) fill[bucket] = 0;
          if (fill[bucket] < WAYS) begin
            fill[bucket]++;
            placed = 1'b1;
            if (pool.size() < cfg.pool_size) pool.push_back(row.key);
            kept.push_back(row.key);
          end
        end
      end
      if (placed) begin
        build.push_back(row);
        row_info[row.row] = '{key: row.key, never_match: row.never_match};
      end
    end

    // rows that overflow one bucket, for the bucket full case
    if (cfg.full_key_copies != 0) begin
      key_t key;
      key = rand_key();
      for (int copy = 0; copy < cfg.full_key_copies; copy++) begin
        tb_row_t row;
        row.row         = build_base + row_t'(cfg.build_rows + copy);
        row.key         = key;
        row.never_match = 1'b0;
        build.insert(urand(build.size() + 1), row);
      end
    end

    for (int index = 0; index < cfg.probe_rows; index++) begin
      tb_row_t row;
      int      pick;
      row.row         = probe_base + row_t'(index);
      row.never_match = urand(100) < cfg.never_pct;
      pick            = urand(100);
      if (pick < cfg.match_pct && kept.size() != 0) row.key = kept[urand(kept.size())];
      else if (pick < cfg.match_pct + cfg.old_pct && last_build_keys[slot].size() != 0) begin
        row.key = last_build_keys[slot][urand(last_build_keys[slot].size())];
      end else row.key = rand_key();
      probe.push_back(row);
      row_info[row.row] = '{key: row.key, never_match: row.never_match};
    end

    last_build_keys[slot] = kept;
  endfunction

  function automatic void queue_stream(job_cfg_t cfg, tb_row_t rows[$], stream_kind_e kind);
    int index;
    index = 0;
    do begin
      tb_beat_t beat;
      int       used;
      beat          = '0;
      beat.hdr.tag  = '{slot: slot_t'(cfg.slot), epoch: job_epoch[cfg.slot]};
      beat.hdr.kind = kind;
      // random fill, gaps included, with contiguous valid lanes from lane 0
      used          = (urand(4) == 0) ? 1 + urand(LANES) : LANES;
      for (int lane = 0; lane < LANES; lane++) begin
        beat.lane[lane].hash = hash_t'(rand64());
        beat.lane[lane].key  = rand_key();
        beat.lane[lane].row  = row_t'(rand64());
        if (lane < used && index < rows.size()) begin
          beat.lane[lane].valid       = 1'b1;
          beat.lane[lane].never_match = rows[index].never_match;
          beat.lane[lane].row         = rows[index].row;
          beat.lane[lane].key         = rows[index].key;
          if (!rows[index].never_match) begin
            beat.lane[lane].hash = row_hash(rows[index].key, cfg.bucket_bits);
          end
          index++;
        end
      end
      beat.hdr.last = (index >= rows.size());
      beat_q[cfg.slot].push_back(beat);
      stream_beats[cfg.slot]++;
    end while (index < rows.size());
  endfunction

  // ===========================================================================
  // Job sequence, as the scheduler and job-end controller would run it
  // ===========================================================================

  task automatic start_job(job_cfg_t cfg);
    int                   slot;
    logic [MAX_BANKS-1:0] mask;
    slot = cfg.slot;
    mask = group_mask(cfg.base, cfg.log2);

    bank_base[slot] = 4'(cfg.base);
    bank_log2[slot] = 3'(cfg.log2);
    if (!cfg.skip_bank_wait) begin
      bump_banks(mask);
      wait_banks_ready(mask);
    end

    job_epoch[slot]               = job_epoch[slot] + 1'b1;
    slot_job[slot]                = '0;
    slot_job[slot].plan.op        = OP_JOIN;
    slot_job[slot].plan.join_type = cfg.join_type;
    slot_state[slot]              = '0;
    slot_state[slot].active       = 1'b1;
    slot_state[slot].epoch        = job_epoch[slot];
    job_expect_full[slot]         = (cfg.full_key_copies > WAYS);
    err_seen[slot]                = 1'b0;
    probe_first_cycle[slot]       = 0;
    probe_last_cycle[slot]        = 0;
    stream_beats[slot]            = 0;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      exp_total[slot][kind] = 0;
      rcv_total[slot][kind] = 0;
      done_seen[slot][kind] = 1'b0;
    end
    job_running[slot] = 1'b1;
  endtask

  task automatic end_job(int slot);
    wait_idle(slot);
    @(negedge clk);
    slot_clear[slot] = 1'b1;
    @(negedge clk);
    slot_clear[slot]  = 1'b0;
    job_running[slot] = 1'b0;
  endtask

  task automatic kill_job(int slot);
    slot_state[slot].kill         = 1'b1;
    slot_state[slot].kill_epoch   = job_epoch[slot];
    killed[slot][job_epoch[slot]] = 1'b1;
    // The beat on the wires stays, since it must still be accepted and dropped.
    while (beat_q[slot].size() > ((beat_valid && beat_slot == slot) ? 1 : 0)) begin
      void'(beat_q[slot].pop_back());
    end
  endtask

  task automatic check_kind(int slot, stream_kind_e kind);
    if (rcv_total[slot][kind] != exp_total[slot][kind]) begin
      $fatal(1, "slot %0d kind %0d: %0d results, expected %0d", slot, kind, rcv_total[slot][kind],
             exp_total[slot][kind]);
    end
  endtask

  task automatic run_job(job_cfg_t cfg);
    tb_row_t build[$];
    tb_row_t probe[$];
    int      slot;
    slot = cfg.slot;

    start_job(cfg);
    if (abort_all) return;
    make_rows(cfg, build, probe);
    model_join(cfg, build, probe);
    queue_stream(cfg, build, KIND_BUILD);
    queue_stream(cfg, probe, KIND_PROBE);

    // A job that overflows a bucket waits for its error and is then killed.
    if (job_expect_full[slot]) begin
      wait_error(slot);
      kill_job(slot);
      end_job(slot);
      return;
    end

    if (cfg.kill_after != 0) begin
      wait_cycles(cfg.kill_after);
      if (abort_all) return;
      kill_job(slot);
      end_job(slot);
      return;
    end

    wait_done(slot, KIND_PROBE);
    if (abort_all) return;
    check_kind(slot, KIND_PROBE);
    check_kind(slot, KIND_BUILD);

    if (cfg.join_type inside {JT_RIGHT, JT_FULL}) begin
      @(negedge clk);
      scan_start[slot] = 1'b1;
      @(negedge clk);
      scan_start[slot] = 1'b0;
      wait_done(slot, KIND_SCAN);
      if (abort_all) return;
      check_kind(slot, KIND_SCAN);
    end
    check_kind(slot, KIND_SCAN);

    end_job(slot);
  endtask

  function automatic job_cfg_t default_cfg(int slot, join_type_e join_type);
    job_cfg_t cfg;
    cfg.slot            = slot;
    cfg.join_type       = join_type;
    cfg.log2            = (BANKS / SLOTS >= 2) ? 1 : 0;
    cfg.base            = slot * (BANKS / SLOTS);
    cfg.build_rows      = 200 + urand(200);
    cfg.probe_rows      = 200 + urand(300);
    cfg.pool_size       = 64;
    cfg.dup_pct         = 30;
    cfg.match_pct       = 50;
    cfg.old_pct         = 20;
    cfg.never_pct       = 8;
    cfg.bucket_bits     = BUCKET_W;
    cfg.full_key_copies = 0;
    cfg.kill_after      = 0;
    cfg.skip_bank_wait  = 1'b0;
    return cfg;
  endfunction

  // ===========================================================================
  // Job workers, one per slot
  // ===========================================================================

  job_cfg_t job_q        [SLOTS] [$];
  bit       worker_busy  [SLOTS];
  int       jobs_run = 0;

  task automatic worker(int slot);
    forever begin
      @(negedge clk);
      if (abort_all) job_q[slot].delete();
      if (job_q[slot].size() != 0) begin
        worker_busy[slot] = 1'b1;
        run_job(job_q[slot][0]);
        void'(job_q[slot].pop_front());
        if (!abort_all) jobs_run++;
        worker_busy[slot] = 1'b0;
      end
    end
  endtask

  function automatic bit workers_idle();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (worker_busy[slot] || job_q[slot].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_workers();
    @(negedge clk);
    while (!workers_idle()) @(negedge clk);
  endtask

  function automatic void submit(job_cfg_t cfg);
    job_q[cfg.slot].push_back(cfg);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic reset_dut(int cycles);
    hold_reset(cycles);
    rst_n = 1'b1;
  endtask

  task automatic hold_reset(int cycles);
    rst_n = 1'b0;
    idle_inputs();
    for (int slot = 0; slot < SLOTS; slot++) begin
      beat_q[slot].delete();
      slot_state[slot]  = '0;
      slot_job[slot]    = '0;
      bank_base[slot]   = '0;
      bank_log2[slot]   = '0;
      job_running[slot] = 1'b0;
    end
    wait_cycles(cycles);
  endtask

  function automatic join_type_e join_type_at(int index);
    join_type_e types[6] = '{JT_INNER, JT_LEFT, JT_RIGHT, JT_FULL, JT_SEMI, JT_ANTI};
    return types[index%6];
  endfunction

  // Every join type in turn on one slot, so each job reuses the last one's banks.
  function automatic void test_joins();
    int never_pcts[6] = '{8, 40, 0, 15, 8, 60};
    stall_pct        = 20;
    backpressure_pct = 30;
    for (int round = 0; round < 18; round++) begin
      for (int index = 0; index < 6; index++) begin
        job_cfg_t cfg;
        cfg           = default_cfg(0, join_type_at(index));
        cfg.never_pct = never_pcts[round%6];
        cfg.log2      = (round + index) % ($clog2(BANKS / SLOTS) + 1);
        if (round % 6 == 2 && index < 3) cfg.probe_rows = 0;
        if (round % 6 == 3 && index >= 3) cfg.build_rows = 0;
        submit(cfg);
      end
    end
  endfunction

  // All slots at once with one bank each, so their lookups contend for lanes.
  function automatic void test_interleave();
    stall_pct        = 10;
    backpressure_pct = 40;
    for (int round = 0; round < 36; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        job_cfg_t cfg;
        cfg      = default_cfg(slot, join_type_at(slot + 2 * round));
        cfg.log2 = 0;
        submit(cfg);
      end
    end
  endfunction

  // Few buckets, few keys and outer joins make inserts, probes and match-bit
  // writes meet on the same bucket back to back.
  task automatic test_hazard();
    join_type_e types[4] = '{JT_RIGHT, JT_FULL, JT_INNER, JT_SEMI};
    for (int round = 0; round < 48; round++) begin
      stall_pct        = (round % 2 == 0) ? 0 : 15;
      backpressure_pct = (round % 4 < 2) ? 0 : 50;
      for (int slot = 0; slot < SLOTS; slot++) begin
        job_cfg_t cfg;
        cfg             = default_cfg(slot, types[(slot+round)%4]);
        cfg.log2        = ((1 << (round % 2)) > BANKS / SLOTS) ? 0 : round % 2;
        cfg.bucket_bits = 3;
        cfg.pool_size   = 12;
        cfg.dup_pct     = 70;
        cfg.match_pct   = 80;
        cfg.build_rows  = 32 * (1 << cfg.log2);
        cfg.probe_rows  = 300;
        submit(cfg);
      end
      wait_workers();
    end
  endtask

  // A fifth copy of one key overflows its bucket while other slots carry on.
  task automatic test_bucket_full();
    stall_pct        = 10;
    backpressure_pct = 20;
    for (int round = 0; round < 12; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        job_cfg_t cfg;
        cfg = default_cfg(slot, (slot == 0) ? JT_INNER : JT_FULL);
        if (slot == 0) cfg.full_key_copies = WAYS + 1;
        submit(cfg);
      end
      wait_workers();
    end
    for (int slot = 0; slot < SLOTS; slot++) submit(default_cfg(slot, JT_RIGHT));
  endtask

  // Kill one slot in mid-stream, then reset the whole unit under traffic.
  task automatic test_kill_reset();
    job_cfg_t cfg;
    stall_pct        = 10;
    backpressure_pct = 30;
    for (int round = 0; round < 8; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        cfg = default_cfg(slot, join_type_at(slot + round));
        if (slot == round % SLOTS) cfg.kill_after = 40 + 35 * round;
        submit(cfg);
      end
      submit(default_cfg(round % SLOTS, JT_FULL));
      wait_workers();

      // reset in mid-traffic
      for (int slot = 0; slot < SLOTS; slot++) submit(default_cfg(slot, join_type_at(round + 3)));
      wait_cycles(60 + 40 * round);
      abort_all = 1'b1;
      rst_n     = 1'b0;
      wait_workers();
      hold_reset(5);
      abort_all          = 1'b0;

      // The first job's beats are queued during reset, so they sit on the wires
      // from the first cycle after it, while every bank still sweeps.
      cfg                = default_cfg(0, join_type_at(round));
      cfg.skip_bank_wait = 1'b1;
      submit(cfg);
      while (beat_q[0].size() == 0) @(negedge clk);
      stall_pct = 0;
      rst_n     = 1'b1;
      @(negedge clk);
      if (!beat_valid) $fatal(1, "no beat in the first cycle after reset");
      if (bank_ready != '0) $fatal(1, "banks ready during the sweep after reset");
      stall_pct = 10;
      wait_workers();
      for (int slot = 0; slot < SLOTS; slot++) submit(default_cfg(slot, join_type_at(slot + 5)));
      wait_workers();
    end
  endtask

  // 255 bumps bring the generation back to the one of the first job, so only
  // the sweep at the wrap keeps that job's rows from matching again.
  task automatic test_gen_wrap();
    job_cfg_t                 cfg;
    logic     [MAX_BANKS-1:0] mask;
    int                       sweeps;
    stall_pct        = 0;
    backpressure_pct = 0;
    cfg              = default_cfg(0, JT_INNER);
    submit(cfg);
    wait_workers();
    mask   = group_mask(cfg.base, cfg.log2);
    sweeps = 0;
    for (int bump = 0; bump < 254; bump++) begin
      bump_banks(mask);
      if ((bank_ready & mask) != '0) begin
        if ((bank_ready & mask) != mask) $fatal(1, "banks of one group out of step");
      end else begin
        sweeps++;
        wait_banks_ready(mask);
      end
    end
    if (sweeps != 1) $fatal(1, "%0d sweeps in 254 bumps", sweeps);
    cfg.old_pct   = 60;
    cfg.match_pct = 20;
    submit(cfg);
  endtask

  // A probe stream into a large table with no stalls and no backpressure.
  task automatic test_throughput();
    job_cfg_t cfg;
    real      rate;
    stall_pct        = 0;
    backpressure_pct = 0;
    cfg              = default_cfg(0, JT_INNER);
    cfg.base         = 0;
    cfg.log2         = $clog2(BANKS);
    cfg.build_rows   = 256 * BANKS;
    cfg.probe_rows   = SMALL ? 4096 : 16384;
    cfg.pool_size    = cfg.build_rows;
    cfg.dup_pct      = 0;
    cfg.match_pct    = 25;
    cfg.old_pct      = 0;
    cfg.never_pct    = 0;
    submit(cfg);
    wait_workers();
    rate = real'(cfg.probe_rows) / real'(probe_last_cycle[0] - probe_first_cycle[0] + 1);
    $display("throughput: %0d build rows in %0d banks, %0d probes, %0.2f lookups per cycle",
             last_build_keys[0].size(), BANKS, cfg.probe_rows, rate);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "joins";
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (seed * 64'hD6E8_FEB8_6659_FD93);
    for (int warm = 0; warm < 8; warm++) void'(rand64());

    for (int slot = 0; slot < SLOTS; slot++) begin
      job_epoch[slot]   = epoch_t'(urand(256));
      worker_busy[slot] = 1'b0;
      for (int epoch = 0; epoch < 256; epoch++) killed[slot][epoch] = 1'b0;
    end
    reset_dut(4);
    wait_cycles(SWEEP_CYCLES + 4);

    for (int slot = 0; slot < SLOTS; slot++) begin
      fork
        automatic int worker_slot = slot;
        worker(worker_slot);
      join_none
    end

    case (test_name)
      "joins":       test_joins();
      "interleave":  test_interleave();
      "hazard":      test_hazard();
      "bucket_full": test_bucket_full();
      "kill_reset":  test_kill_reset();
      "gen_wrap":    test_gen_wrap();
      "throughput":  test_throughput();
      default:       $fatal(1, "unknown test %s", test_name);
    endcase
    wait_workers();

    wait_cycles(20);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_idle[slot]) $fatal(1, "slot %0d not idle at the end", slot);
    end
    if (jobs_run == 0) $fatal(1, "no job ran");
    $display("jobs: %0d, pairs checked: %0d, cycles: %0d", jobs_run, pairs_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
