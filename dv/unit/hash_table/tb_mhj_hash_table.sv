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
  localparam int AXI_DW = axi_data_w(BUILD);

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int WAIT_LIMIT = 400_000;
  localparam int SWEEP_CYCLES = 256;
  localparam int WAYS = BUCKET_SLOTS;
  localparam int NUM_KINDS = 8;
  localparam int TB_LANES = 4;

  // {slot, epoch, kind, unit}
  typedef logic [SLOT_W+EPOCH_W+3+OUT_UNIT_W-1:0] pair_key_t;

  // gap is the number of idle input cycles before the beat is offered
  typedef struct packed {
    logic [7:0]                gap;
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
    int         max_fill;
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
  logic         [    SLOTS-1:0] slot_open;
  logic         [    SLOTS-1:0] out_room = '1;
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
  logic         [    SLOTS-1:0] log_hold;
  logic         [    SLOTS-1:0] log_restart;
  logic         [    SLOTS-1:0] log_quiet;
  logic                         done_valid;
  job_tag_t                     done_tag;
  stream_kind_e                 done_kind;
  logic                         res_valid;
  logic                         res_ready;
  beat_hdr_t                    res_hdr;
  res_lane_t                    res_lane       [LANES];

  localparam page_t SCRATCH_BASE = 52'h0_0004_2000;

  logic                      chain_rd_req_valid;
  logic                      chain_rd_req_ready;
  mem_req_t                  chain_rd_req;
  logic                      chain_rd_valid;
  logic      [   AXI_DW-1:0] chain_rd_data;
  logic                      chain_rd_err;
  logic                      chain_rd_last;
  logic      [         15:0] chain_rd_user;
  logic      [RD_BEAT_W-1:0] chain_rd_beat;
  logic      [          1:0] wr_req_valid;
  logic      [          1:0] wr_req_ready;
  mem_req_t                  wr_req             [2];
  logic      [          1:0] wr_data_valid;
  logic      [          1:0] wr_data_ready;
  logic      [   AXI_DW-1:0] wr_data            [2];
  logic      [ AXI_DW/8-1:0] wr_strb            [2];
  logic      [          1:0] wr_resp_valid;
  logic                      wr_resp_err;
  logic      [         15:0] wr_resp_user       [2];
  logic                      draw_valid;
  slot_t                     draw_slot;
  list_t                     draw_list;
  logic                      draw_ready;
  page_idx_t                 draw_page;
  logic                      next_valid;
  page_idx_t                 next_page;
  logic                      next_ready;
  logic                      next_resp_valid;
  page_idx_t                 next_resp_page;

  mhj_hash_table #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_beat_valid         (beat_valid),
      .o_beat_ready         (beat_ready),
      .o_slot_open          (slot_open),
      .i_out_room           (out_room),
      .i_beat_hdr           (beat_hdr),
      .i_beat_lane          (beat_lane),
      .i_slot_job           (slot_job),
      .i_slot_state         (slot_state),
      .i_slot_clear         (slot_clear),
      .o_slot_idle          (slot_idle),
      .i_bank_base          (bank_base),
      .i_bank_group_log2    (bank_log2),
      .i_gen_bump_valid     (gen_bump_valid),
      .i_gen_bump_mask      (gen_bump_mask),
      .o_bank_ready         (bank_ready),
      .i_scan_start         (scan_start),
      .i_log_hold           (log_hold),
      .i_log_restart        (log_restart),
      .o_log_quiet          (log_quiet),
      .o_done_valid         (done_valid),
      .o_done_tag           (done_tag),
      .o_done_kind          (done_kind),
      .o_res_valid          (res_valid),
      .i_res_ready          (res_ready),
      .o_res_hdr            (res_hdr),
      .o_res_lane           (res_lane),
      .i_scratch_base       (SCRATCH_BASE),
      .o_chain_rd_req_valid (chain_rd_req_valid),
      .i_chain_rd_req_ready (chain_rd_req_ready),
      .o_chain_rd_req       (chain_rd_req),
      .i_chain_rd_valid     (chain_rd_valid),
      .i_chain_rd_data      (chain_rd_data),
      .i_chain_rd_err       (chain_rd_err),
      .i_chain_rd_last      (chain_rd_last),
      .i_chain_rd_user      (chain_rd_user),
      .i_chain_rd_beat      (chain_rd_beat),
      .o_log_wr_req_valid   (wr_req_valid[0]),
      .i_log_wr_req_ready   (wr_req_ready[0]),
      .o_log_wr_req         (wr_req[0]),
      .o_log_wr_data_valid  (wr_data_valid[0]),
      .i_log_wr_data_ready  (wr_data_ready[0]),
      .o_log_wr_data        (wr_data[0]),
      .o_log_wr_strb        (wr_strb[0]),
      .i_log_wr_resp_valid  (wr_resp_valid[0]),
      .i_log_wr_resp_err    (wr_resp_err),
      .i_log_wr_resp_user   (wr_resp_user[0]),
      .o_match_wr_req_valid (wr_req_valid[1]),
      .i_match_wr_req_ready (wr_req_ready[1]),
      .o_match_wr_req       (wr_req[1]),
      .o_match_wr_data_valid(wr_data_valid[1]),
      .i_match_wr_data_ready(wr_data_ready[1]),
      .o_match_wr_data      (wr_data[1]),
      .o_match_wr_strb      (wr_strb[1]),
      .i_match_wr_resp_valid(wr_resp_valid[1]),
      .i_match_wr_resp_err  (wr_resp_err),
      .i_match_wr_resp_user (wr_resp_user[1]),
      .i_resv_held          ('1),
      .o_draw_valid         (draw_valid),
      .o_draw_slot          (draw_slot),
      .o_draw_list          (draw_list),
      .i_draw_ready         (draw_ready),
      .i_draw_page          (draw_page),
      .o_next_valid         (next_valid),
      .o_next_page          (next_page),
      .i_next_ready         (next_ready),
      .i_next_resp_valid    (next_resp_valid),
      .i_next_resp_page     (next_resp_page)
  );

  tb_mhj_ht_mem #(
      .BUILD(BUILD)
  ) u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_state     (slot_state),
      .slot_clear     (slot_clear),
      .scratch_base   (SCRATCH_BASE),
      .rd_req_valid   (chain_rd_req_valid),
      .rd_req_ready   (chain_rd_req_ready),
      .rd_req         (chain_rd_req),
      .rd_valid       (chain_rd_valid),
      .rd_data        (chain_rd_data),
      .rd_err         (chain_rd_err),
      .rd_last        (chain_rd_last),
      .rd_user        (chain_rd_user),
      .rd_beat        (chain_rd_beat),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req         (wr_req),
      .wr_data_valid  (wr_data_valid),
      .wr_data_ready  (wr_data_ready),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .wr_resp_valid  (wr_resp_valid),
      .wr_resp_err    (wr_resp_err),
      .wr_resp_user   (wr_resp_user),
      .draw_valid     (draw_valid),
      .draw_slot      (draw_slot),
      .draw_list      (draw_list),
      .draw_ready     (draw_ready),
      .draw_page      (draw_page),
      .next_valid     (next_valid),
      .next_page      (next_page),
      .next_ready     (next_ready),
      .next_resp_valid(next_resp_valid),
      .next_resp_page (next_resp_page)
  );

  // ===========================================================================
  // Take sizes of the share instances
  // ===========================================================================

  // Walk places are taken for one and two beats of probes, and chain engine
  // entries for log scan bursts of 1, 2, 4 and 8 nodes (architecture, sections
  // 8.3 and 8.4). Each instance must see exactly these sizes.
  localparam int PLACE_TAKES[2] = '{LANES, 2 * LANES};
  localparam int ENTRY_TAKES[4] = '{1, 2, 4, 8};

  initial begin
    for (int need = 0; need < 2; need++) begin
      if (int'(u_dut.u_walks.u_share.NEED[need]) != PLACE_TAKES[need]) begin
        $fatal(1, "take sizes: walk places flag %0d is for %0d, not %0d", need,
               int'(u_dut.u_walks.u_share.NEED[need]), PLACE_TAKES[need]);
      end
    end
    if (u_dut.u_chain.u_share.NEEDS != 4) begin
      $fatal(1, "take sizes: chain engine entries have %0d flags, not 4",
             u_dut.u_chain.u_share.NEEDS);
    end
    for (int need = 0; need < 4; need++) begin
      if (int'(u_dut.u_chain.u_share.NEED[need]) != ENTRY_TAKES[need]) begin
        $fatal(1, "take sizes: chain engine entries flag %0d is for %0d, not %0d", need,
               int'(u_dut.u_chain.u_share.NEED[need]), ENTRY_TAKES[need]);
      end
    end
  end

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
  bit           pick_ahead = 1'b0;
  logic         [SLOTS-1:0] open_before = '0;
  bit           abort_all = 1'b0;
  bit           kill_request         [     SLOTS];
  longint       pairs_checked = 0;

  tb_beat_t     beat_q               [     SLOTS] [        $];
  int           beat_slot;
  bit           beat_fire;
  bit           res_fire;

  epoch_t       job_epoch            [     SLOTS];
  bit           job_running          [     SLOTS];
  bit           killed               [     SLOTS] [      256];
  int           exp_count            [pair_key_t];
  int           rcv_count            [pair_key_t];
  int           exp_total            [     SLOTS] [NUM_KINDS];
  int           rcv_total            [     SLOTS] [NUM_KINDS];
  bit           done_seen            [     SLOTS] [NUM_KINDS];
  int           stream_beats         [     SLOTS];
  int           fired_beats          [     SLOTS];
  int           probe_beats          [     SLOTS];
  int unsigned  probe_first_cycle    [     SLOTS];
  int unsigned  probe_last_cycle     [     SLOTS];
  int unsigned  build_first_cycle    [     SLOTS];
  int unsigned  build_last_cycle     [     SLOTS];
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
    log_hold       = '0;
    log_restart    = '0;
    slot_clear     = '0;
    res_ready      = 1'b0;
    for (int lane = 0; lane < LANES; lane++) beat_lane[lane] = '0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      beat_valid = 1'b0;
      beat_fire  = 1'b0;
      res_fire   = 1'b0;
      #1;
      if (!rst_n && beat_ready) $fatal(1, "beat ready while in reset");
      if (res_valid) $fatal(1, "result valid while in reset");
      if (done_valid) $fatal(1, "done while in reset");
    end else begin
      // transfers that happened at the last rising edge
      if (beat_fire) begin
        void'(beat_q[beat_slot].pop_front());
        fired_beats[beat_slot]++;
        if (beat_hdr.kind == KIND_PROBE) begin
          probe_beats[beat_slot]++;
          if (probe_first_cycle[beat_slot] == 0) probe_first_cycle[beat_slot] = cycle;
          probe_last_cycle[beat_slot] = cycle;
        end
        if (beat_hdr.kind == KIND_BUILD) begin
          if (build_first_cycle[beat_slot] == 0) build_first_cycle[beat_slot] = cycle;
          build_last_cycle[beat_slot] = cycle;
        end
        beat_valid = 1'b0;
      end
      check_events();
      check_idle();

      // The table's open flags depend on the beat at its port, so they are
      // read only once the taken beat has left the wires.
      if (beat_fire) #1;

      // Next beat, chosen as the table's upstream does: only a beat of a slot
      // the table is open to, or one whose job was killed. With pick_ahead the
      // choice reads the flags of the cycle before, as the engine's registered
      // pick does in the cycle it hands a beat over.
      if (!beat_valid && urand(100) >= stall_pct) begin
        logic [SLOTS-1:0] open_now;
        int               start;
        open_now = pick_ahead ? open_before : slot_open;
        start    = urand(SLOTS);
        for (int step = 0; step < SLOTS && !beat_valid; step++) begin
          int slot;
          slot = (start + step) % SLOTS;
          if (beat_q[slot].size() != 0 && beat_q[slot][0].gap != '0) begin
            beat_q[slot][0].gap = beat_q[slot][0].gap - 1'b1;
          end else if (beat_q[slot].size() != 0 &&
                       (open_now[slot] || killed[slot][beat_q[slot][0].hdr.tag.epoch])) begin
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
      res_fire  = res_valid && res_ready;
      if (res_fire) record_results();

      // The table's ready follows the offered beat's slot, so it is read once
      // the new beat has settled on the wires.
      #1;
      beat_fire   = beat_valid && beat_ready;
      open_before = slot_open;
      if (beat_fire) log_allocation();
      if (beat_valid && !killed[beat_slot][beat_hdr.tag.epoch] && !u_dut.beat_places) begin
        $fatal(1, "a beat of open slot %0d found no walk places", beat_slot);
      end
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
  endfunction

  // A slot with results still owed must not look idle once its beats are in.
  function automatic void check_idle();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (job_running[slot] && !killed[slot][job_epoch[slot]] &&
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
  // Bank pipeline monitors
  // ===========================================================================

  // Lookups entering the window, kept for a few cycles so that bank reads and
  // slot writes can be matched against the cycle each lookup arrived.
  typedef struct {
    int unsigned period;
    int          bank;
    int          bucket;
  } tb_alloc_t;

  tb_alloc_t             alloc_log       [    $];
  int                    write_cycle_hits[BANKS];
  int                    same_cycle_hits [BANKS];

  logic      [BANKS-1:0] mon_read;
  logic      [BANKS-1:0] mon_read_writer;
  int                    mon_read_bucket [BANKS];
  logic      [BANKS-1:0] mon_write;
  int                    mon_write_bucket[BANKS];

  function automatic void log_allocation();
    int slot;
    slot = int'(beat_hdr.tag.slot);
    if (slot >= SLOTS || !job_running[slot] || beat_hdr.tag.epoch != job_epoch[slot]) return;
    if (killed[slot][beat_hdr.tag.epoch]) return;
    if (!(beat_hdr.kind inside {KIND_BUILD, KIND_PROBE})) return;
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_lane[lane].valid && !beat_lane[lane].never_match) begin
        logic [BANK_W-1:0] offset;
        offset = beat_lane[lane].hash[HASH_BANK_LSB+:BANK_W] & BANK_W'((1 << bank_log2[slot]) - 1);
        alloc_log.push_back('{period: cycle, bank: int'(BANK_W'(bank_base[slot] + offset)),
                            bucket: int'(beat_lane[lane].hash[HASH_BUCKET_LSB+:BUCKET_W])});
      end
    end
  endfunction

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_monitor
    assign mon_read[bank]         = u_dut.g_bank[bank].u_bank.i_req_valid;
    assign mon_read_writer[bank]  = u_dut.g_bank[bank].u_bank.i_req.writer;
    assign mon_read_bucket[bank]  = int'(u_dut.g_bank[bank].u_bank.i_req.bucket);
    assign mon_write[bank]        = u_dut.g_bank[bank].u_bank.write_en != '0;
    assign mon_write_bucket[bank] = int'(u_dut.g_bank[bank].u_bank.write_addr);

    // Every slot macro has one port, so a bucket read must reach each of them
    // as a read and never meet a slot write.
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      a_macro_read_alone :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_dut.g_bank[bank].u_bank.i_req_valid |->
          u_dut.g_bank[bank].u_bank.g_way[way].u_ram.i_en &&
          !u_dut.g_bank[bank].u_bank.g_way[way].u_ram.i_we)
      else $fatal(1, "bank %0d way %0d: read and write in one cycle", bank, way);
    end
  end

  // A write-cycle hit is a lookup of another bucket whose read, issued at
  // once, would land on a slot write of its bank. A same-cycle hit is a lookup
  // entering the window in the cycle an older writer of its bucket issues.
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (alloc_log[index]) begin
        int bank;
        bank = alloc_log[index].bank;
        if (bank < BANKS) begin
          if (mon_write[bank] && alloc_log[index].period + 2 == cycle &&
              alloc_log[index].bucket != mon_write_bucket[bank]) begin
            write_cycle_hits[bank]++;
          end
          if (mon_read[bank] && mon_read_writer[bank] && alloc_log[index].period + 1 == cycle &&
              alloc_log[index].bucket == mon_read_bucket[bank]) begin
            same_cycle_hits[bank]++;
          end
        end
      end
      while (alloc_log.size() != 0 && alloc_log[0].period + 4 < cycle) void'(alloc_log.pop_front());
    end else begin
      alloc_log.delete();
    end
  end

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
          if (fill[bucket] < cfg.max_fill) begin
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

    // copies of one key, for spills and long chains
    if (cfg.full_key_copies != 0) begin
      key_t key;
      key = rand_key();
      for (int copy = 0; copy < cfg.full_key_copies; copy++) begin
        tb_row_t row;
        row.row         = build_base + row_t'(cfg.build_rows + copy);
        row.key         = key;
        row.never_match = 1'b0;
        build.insert(urand(build.size() + 1), row);
        row_info[row.row] = '{key: row.key, never_match: 1'b0};
      end
      kept.push_back(key);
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
    probe_first_cycle[slot]       = 0;
    probe_last_cycle[slot]        = 0;
    build_first_cycle[slot]       = 0;
    build_last_cycle[slot]        = 0;
    stream_beats[slot]            = 0;
    probe_beats[slot]             = 0;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      exp_total[slot][kind] = 0;
      rcv_total[slot][kind] = 0;
      done_seen[slot][kind] = 1'b0;
    end
    job_running[slot] = 1'b1;
  endtask

  // the page bound of the interface specification: B / 128 + 1 chain log pages
  function automatic void set_bound(int slot, int build_rows);
    u_mem.page_bound[slot] = build_rows / 128 + 1;
  endfunction

  // As the job-end controller does, the slot is cleared only once the memory
  // port holds none of its writes.
  task automatic end_job(int slot);
    int waited;
    wait_idle(slot);
    waited = 0;
    while (u_mem.writes_held(slot) != 0 && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "timed out waiting for the writes of slot %0d", slot);
    end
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
    set_bound(slot, build.size());
    model_join(cfg, build, probe);
    queue_stream(cfg, build, KIND_BUILD);
    queue_stream(cfg, probe, KIND_PROBE);
    finish_job(cfg);
  endtask

  task automatic finish_job(job_cfg_t cfg);
    int slot;
    slot = cfg.slot;

    if (cfg.kill_after != 0) begin
      if (cfg.kill_after > 0) wait_cycles(cfg.kill_after);
      else while (!kill_request[slot] && !abort_all) @(negedge clk);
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
    cfg.max_fill        = WAYS;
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
  // Directed streams
  // ===========================================================================

  localparam int BUILD_SIDE = 0;
  localparam int PROBE_SIDE = 1;
  localparam int QUIET_GAP = 8;

  // The small build has a single lane position, so it repeats each case with
  // other buckets and seeds instead.
  localparam int DIRECTED_ROUNDS = (LANES == 1) ? 4 : 1;

  tb_beat_t plan_beats        [2] [$];
  row_t     plan_next_row     [2];
  key_t     plan_keys         [$];
  key_t     plan_fillers      [$];
  int       plan_groups;
  int       plan_filler_count;

  // A directed key holds its bank offset and bucket in its low twelve bits,
  // and its hash repeats them, so equal keys always share a bucket.
  function automatic key_t placed_key(int bank_offset, int bucket);
    key_t key;
    key       = rand_key();
    key[11:0] = {4'(bank_offset), 8'(bucket)};
    return key;
  endfunction

  function automatic hash_t placed_hash(key_t key);
    hash_t hash;
    hash       = key_hash(key);
    hash[11:0] = key[11:0];
    return hash;
  endfunction

  function automatic void plan_start(job_cfg_t cfg);
    for (int side = 0; side < 2; side++) plan_beats[side].delete();
    plan_next_row[BUILD_SIDE] = row_t'(urand(1 << 30));
    plan_next_row[PROBE_SIDE] = row_t'(urand(1 << 30)) + 32'h4000_0000;
    plan_keys.delete();
    plan_fillers.delete();
    plan_groups       = 1 << cfg.log2;
    plan_filler_count = urand(256);
  endfunction

  function automatic void plan_beat(int side, int gap);
    tb_beat_t beat;
    beat     = '0;
    beat.gap = 8'(gap);
    for (int lane = 0; lane < LANES; lane++) begin
      beat.lane[lane].hash = hash_t'(rand64());
      beat.lane[lane].key  = rand_key();
      beat.lane[lane].row  = row_t'(rand64());
    end
    plan_beats[side].push_back(beat);
  endfunction

  function automatic int plan_lanes_used(int side);
    int beat;
    int used;
    beat = plan_beats[side].size() - 1;
    used = 0;
    while (used < LANES && plan_beats[side][beat].lane[used].valid) used++;
    return used;
  endfunction

  // Rows fill the last beat from lane 0 up, so valid lanes stay contiguous.
  function automatic void plan_row(int side, key_t key);
    int beat;
    int lane;
    beat = plan_beats[side].size() - 1;
    lane = plan_lanes_used(side);
    if (lane == LANES) $fatal(1, "directed beat overfilled");
    plan_beats[side][beat].lane[lane] = '{
        valid: 1'b1,
        never_match: 1'b0,
        row: plan_next_row[side],
        key: key,
        hash: placed_hash(key)
    };
    row_info[plan_next_row[side]] = '{key: key, never_match: 1'b0};
    plan_next_row[side]++;
    if (side == BUILD_SIDE) plan_keys.push_back(key);
  endfunction

  // Fillers use the other banks of the group, at most three to a bucket, so
  // they never meet the target bank. Probe fillers often match a build filler.
  function automatic void plan_fill(int side, int count);
    for (int index = 0; index < count; index++) begin
      key_t key;
      if (side == PROBE_SIDE && plan_fillers.size() != 0 && urand(2) == 0) begin
        key = plan_fillers[urand(plan_fillers.size())];
      end else begin
        key = placed_key(1 + plan_filler_count % (plan_groups - 1), plan_filler_count / 3 % 256);
        plan_filler_count++;
        if (side == BUILD_SIDE) plan_fillers.push_back(key);
      end
      plan_row(side, key);
    end
  endfunction

  function automatic void plan_spread(int side, key_t keys[$], int gap);
    plan_beat(side, gap);
    foreach (keys[index]) begin
      if (plan_lanes_used(side) == LANES) plan_beat(side, 0);
      plan_row(side, keys[index]);
    end
  endfunction

  // Inner joins end with a probe of every build key. Outer joins probe only
  // the fillers and leave the target bank to the scan, which must return
  // exactly its rows whose match bit is clear.
  function automatic void plan_tail(join_type_e join_type);
    key_t keys[$];
    if (join_type == JT_INNER) keys = plan_keys;
    else keys = plan_fillers;
    if (keys.size() != 0) plan_spread(PROBE_SIDE, keys, QUIET_GAP);
  endfunction

  function automatic void queue_planned(int slot, int side);
    if (plan_beats[side].size() == 0) plan_beat(side, 0);
    foreach (plan_beats[side][index]) begin
      tb_beat_t beat;
      beat          = plan_beats[side][index];
      beat.hdr.tag  = '{slot: slot_t'(slot), epoch: job_epoch[slot]};
      beat.hdr.kind = (side == BUILD_SIDE) ? KIND_BUILD : KIND_PROBE;
      beat.hdr.last = (index == plan_beats[side].size() - 1);
      beat_q[slot].push_back(beat);
      stream_beats[slot]++;
    end
  endfunction

  task automatic run_planned(job_cfg_t cfg);
    tb_row_t rows[2][$];
    start_job(cfg);
    for (int side = 0; side < 2; side++) begin
      foreach (plan_beats[side][beat]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          norm_lane_t lane_row;
          lane_row = plan_beats[side][beat].lane[lane];
          if (lane_row.valid)
            rows[side].push_back('{row: lane_row.row, key: lane_row.key, never_match: 1'b0});
        end
      end
    end
    set_bound(cfg.slot, rows[BUILD_SIDE].size());
    model_join(cfg, rows[BUILD_SIDE], rows[PROBE_SIDE]);
    queue_planned(cfg.slot, BUILD_SIDE);
    queue_planned(cfg.slot, PROBE_SIDE);
    finish_job(cfg);
    jobs_run++;
  endtask

  // One slot with a group wide enough for fillers outside the target bank
  function automatic job_cfg_t directed_cfg(join_type_e join_type);
    job_cfg_t cfg;
    cfg      = default_cfg(0, join_type);
    cfg.base = 0;
    cfg.log2 = (BANKS / SLOTS >= 4) ? 2 : 1;
    return cfg;
  endfunction

  function automatic int other_bucket(int bucket);
    return (bucket + 1 + urand(255)) % 256;
  endfunction

  function automatic void plan_seeds(int bucket, int count, ref key_t keys[$]);
    keys.delete();
    for (int index = 0; index < count; index++) keys.push_back(placed_key(0, bucket));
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

  // A fifth copy of one key spills its bucket into a chain node while other
  // slots carry on; the job then runs to its end like any other.
  task automatic test_spill();
    stall_pct        = 10;
    backpressure_pct = 20;
    for (int round = 0; round < 12; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        job_cfg_t cfg;
        cfg = default_cfg(slot, (slot == 0) ? join_type_at(round) : JT_FULL);
        if (slot == 0) cfg.full_key_copies = WAYS + 1 + urand(3);
        submit(cfg);
      end
      wait_workers();
    end
    for (int slot = 0; slot < SLOTS; slot++) submit(default_cfg(slot, JT_RIGHT));
  endtask

  // Many rows a bucket on every slot at once, every join type: buckets spill
  // again and again, and probes walk chains of several nodes.
  function automatic job_cfg_t chained_cfg(int slot, join_type_e join_type);
    job_cfg_t cfg;
    cfg             = default_cfg(slot, join_type);
    cfg.log2        = 0;
    cfg.bucket_bits = 2 + urand(3);
    cfg.max_fill    = 1 << 20;
    cfg.build_rows  = 100 + urand(400);
    cfg.probe_rows  = 100 + urand(300);
    cfg.pool_size   = 48;
    cfg.dup_pct     = 40;
    return cfg;
  endfunction

  task automatic test_chain_walk();
    for (int round = 0; round < 6; round++) begin
      stall_pct        = (round % 2 == 0) ? 0 : 20;
      backpressure_pct = (round % 3 == 0) ? 0 : 40;
      for (int slot = 0; slot < SLOTS; slot++)
      submit(chained_cfg(slot, join_type_at(slot + round)));
      wait_workers();
    end
  endtask

  // Probes mostly miss: keys that land in chained buckets with their filter
  // bit clear skip the walk, and those with it set walk and find nothing.
  task automatic test_filter();
    stall_pct        = 5;
    backpressure_pct = 10;
    for (int round = 0; round < 12; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        job_cfg_t cfg;
        cfg            = chained_cfg(slot, join_type_at(slot + round));
        cfg.match_pct  = 10;
        cfg.old_pct    = 10;
        cfg.probe_rows = 400;
        submit(cfg);
      end
      wait_workers();
    end
  endtask

  // Right and full outer joins scan the buckets and then the chain log. Each
  // job reuses pages the one before left full of its own nodes.
  task automatic test_log_scan();
    stall_pct        = 10;
    backpressure_pct = 30;
    for (int round = 0; round < 10; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        job_cfg_t cfg;
        cfg = chained_cfg(slot, ((slot + round) % 2 == 0) ? JT_RIGHT : JT_FULL);
        if (round % 3 == 2) cfg.probe_rows = 0;
        submit(cfg);
      end
      wait_workers();
    end
  endtask

  // All build keys equal: one bucket grows a long chain while the output
  // applies backpressure to the fan-out of every matching probe.
  task automatic test_all_equal();
    stall_pct        = 0;
    backpressure_pct = 50;
    for (int round = 0; round < 6; round++) begin
      job_cfg_t cfg;
      cfg                 = default_cfg(0, join_type_at(round));
      cfg.build_rows      = 0;
      cfg.full_key_copies = 200 + urand(200);
      cfg.probe_rows      = 40;
      cfg.match_pct       = 50;
      cfg.old_pct         = 0;
      cfg.never_pct       = 0;
      submit(cfg);
      wait_workers();
    end
  endtask

  // A probe right behind the last spill must not read the chain before the
  // log writes are answered: writes land late, reads come back early.
  task automatic test_chain_order();
    u_mem.wr_lat_min = 300;
    u_mem.wr_lat_max = 600;
    u_mem.rd_lat_min = 2;
    u_mem.rd_lat_max = 10;
    stall_pct        = 0;
    backpressure_pct = 0;
    for (int round = 0; round < 8; round++) begin
      job_cfg_t cfg;
      cfg                 = chained_cfg(0, join_type_at(round));
      cfg.full_key_copies = WAYS + 1 + urand(8);
      cfg.match_pct       = 70;
      submit(cfg);
      wait_workers();
    end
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

  // ===========================================================================
  // Isolation of one slot's sweep and walks
  // ===========================================================================

  localparam int ISO_BOUND = 32;
  localparam int ENTRY_FLOOR = mhj_ht_chain_pkg::entry_floor(BUILD);
  localparam int ENTRY_CAP = mhj_ht_chain_pkg::entry_cap(BUILD);
  localparam int PLACE_FLOOR = mhj_ht_pkg::walk_place_floor(BUILD);
  localparam int PLACE_CAP = mhj_ht_pkg::walk_place_cap(BUILD);

  // A walk of another slot that waits longer than this with none of its
  // slot's walks entering the engine waits for the long walks, not for its
  // own one-node walks.
  localparam int WALK_WAIT_BOUND = 1000;

  bit iso_watch = 1'b0;
  int iso_run = 0;
  int iso_longest = 0;
  int iso_slot = -1;

  // longest run of cycles in which an offered beat waits, of one slot or any
  always @(posedge clk) begin
    if (rst_n && iso_watch && beat_valid && !beat_ready &&
        (iso_slot < 0 || beat_slot == iso_slot)) begin
      iso_run++;
      if (iso_run > iso_longest) iso_longest = iso_run;
    end else begin
      iso_run = 0;
    end
  end

  int  entry_peak   [SLOTS];
  int  place_peak   [SLOTS];
  int  floor_excess = 0;
  int  entered      [SLOTS];
  int  entered_held [SLOTS];
  int  walk_wait    [SLOTS];
  int  walk_longest [SLOTS];
  bit  closed_seen  = 1'b0;

  // Engine entries and walk places a slot, walks of each slot that enter the
  // engine, and the longest time a slot has walks in the store and none of
  // them enters. While slot 0 holds its whole cap of entries the shared part
  // is full, so no other slot may hold more than its floor.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        int   entries;
        int   places;
        logic stored;
        entries = int'(u_dut.u_chain.slot_held[slot]);
        places  = int'(u_dut.u_walks.slot_held[slot]);
        if (entries > entry_peak[slot]) entry_peak[slot] = entries;
        if (places > place_peak[slot]) place_peak[slot] = places;
        if (slot != 0 && int'(u_dut.u_chain.slot_held[0]) == ENTRY_CAP && entries > ENTRY_FLOOR) begin
          floor_excess++;
        end
        stored = 1'b0;
        for (int entry = 0; entry < mhj_ht_pkg::walk_places(BUILD); entry++) begin
          if (u_dut.u_walks.valid_r[entry] && int'(u_dut.u_walks.walk_r[entry].tag.slot) == slot) begin
            stored = 1'b1;
          end
        end
        if (u_dut.walk_valid && u_dut.walk_ready && int'(u_dut.walk.tag.slot) == slot) begin
          entered[slot]++;
          if (int'(u_dut.u_chain.slot_held[0]) == ENTRY_CAP) entered_held[slot]++;
          walk_wait[slot] = 0;
        end else if (stored) begin
          walk_wait[slot]++;
          if (walk_wait[slot] > walk_longest[slot]) walk_longest[slot] = walk_wait[slot];
        end else begin
          walk_wait[slot] = 0;
        end
      end
      if (!slot_open[0] && beat_q[0].size() != 0) closed_seen = 1'b1;
    end
  end

  function automatic void clear_walk_stats();
    for (int slot = 0; slot < SLOTS; slot++) begin
      entry_peak[slot]   = 0;
      place_peak[slot]   = 0;
      entered[slot]      = 0;
      entered_held[slot] = 0;
      walk_wait[slot]    = 0;
      walk_longest[slot] = 0;
    end
    floor_excess = 0;
    closed_seen  = 1'b0;
  endfunction

  // Slot 0 probes one long chain with more probes than it may hold entries
  // and places together, so its walks fill its entries, then its places, and
  // its beats wait upstream.
  task automatic start_long_walks();
    job_cfg_t walker;
    int       waited;
    stall_pct              = 0;
    backpressure_pct       = 0;
    u_mem.rd_lat_min       = 100;
    u_mem.rd_lat_max       = 200;
    walker                 = default_cfg(0, JT_INNER);
    walker.build_rows      = 0;
    walker.full_key_copies = 400;
    walker.probe_rows      = ENTRY_CAP + PLACE_CAP + 8 * LANES;
    walker.match_pct       = 100;
    walker.old_pct         = 0;
    walker.never_pct       = 0;
    clear_walk_stats();
    submit(walker);
    waited = 0;
    while (!(entry_peak[0] == ENTRY_CAP && closed_seen) && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        $fatal(1, "slot 0 reached %0d entries and %0d places without closing", entry_peak[0],
               place_peak[0]);
      end
    end
  endtask

  function automatic void check_long_walks();
    $display("slot 0: %0d of %0d entries, %0d of %0d places at most", entry_peak[0], ENTRY_CAP,
             place_peak[0], PLACE_CAP);
    if (entry_peak[0] != ENTRY_CAP) $fatal(1, "slot 0 held %0d entries", entry_peak[0]);
    if (place_peak[0] > PLACE_CAP || place_peak[0] < PLACE_CAP - 2 * LANES) begin
      $fatal(1, "slot 0 held %0d places", place_peak[0]);
    end
  endfunction

  // A join of one-node chains beside the long walks
  function automatic job_cfg_t short_chain_cfg(int slot);
    job_cfg_t cfg;
    cfg             = default_cfg(slot, JT_INNER);
    cfg.log2        = 0;
    cfg.bucket_bits = 5;
    cfg.max_fill    = 2 * WAYS;
    cfg.build_rows  = 300;
    cfg.probe_rows  = 300;
    cfg.match_pct   = 60;
    cfg.old_pct     = 0;
    return cfg;
  endfunction

  // Floors and caps: while slot 0 holds its caps, every other slot runs a
  // join whose probes walk short chains. Each must keep within its floor of
  // entries while slot 0 holds the whole shared part, and its walks must still
  // enter the engine in that time and its join complete.
  task automatic test_walk_floors();
    start_long_walks();
    for (int slot = 1; slot < SLOTS; slot++) submit(short_chain_cfg(slot));
    for (int slot = 1; slot < SLOTS; slot++) begin
      while ((worker_busy[slot] || job_q[slot].size() != 0) && !abort_all) @(negedge clk);
    end
    check_long_walks();
    for (int slot = 1; slot < SLOTS; slot++) begin
      $display("slot %0d: %0d entries and %0d places at most, %0d walks entered, %0d of them beside slot 0's cap",
               slot, entry_peak[slot], place_peak[slot], entered[slot], entered_held[slot]);
      if (entered_held[slot] == 0) begin
        $fatal(1, "no walk of slot %0d entered the engine while slot 0 held its cap", slot);
      end
    end
    if (floor_excess != 0) begin
      $fatal(1, "another slot passed its floor of entries in %0d cycles", floor_excess);
    end
  endtask

  // Slot 1 runs a join whose chains are one node long while slot 0 is out of
  // places. Its beats must enter as the window has room, and its walks must
  // keep entering the engine.
  task automatic test_iso_walks();
    start_long_walks();
    iso_longest = 0;
    iso_slot    = 1;
    iso_watch   = 1'b1;
    submit(short_chain_cfg(1));
    while ((worker_busy[1] || job_q[1].size() != 0) && !abort_all) @(negedge clk);
    iso_watch = 1'b0;
    iso_slot  = -1;
    check_long_walks();
    if (done_seen[0][KIND_PROBE]) $fatal(1, "slot 0's walks ended before slot 1's join");
    $display("iso_walks: slot 1 done at cycle %0d, beats waited at most %0d cycles, %0d walks entered, at most %0d cycles without one",
             cycle, iso_longest, entered[1], walk_longest[1]);
    if (entered[1] == 0) $fatal(1, "slot 1 walked no chain");
    if (iso_longest > ISO_BOUND) $fatal(1, "a beat of slot 1 waited %0d cycles", iso_longest);
    if (walk_longest[1] > WALK_WAIT_BOUND) begin
      $fatal(1, "slot 1's walks waited %0d cycles for the engine", walk_longest[1]);
    end
  endtask

  // Slot 0's walks hold all but four of the entries its cap allows, which
  // leaves slot 1 room for six entries on the large build and eight on the
  // small one. Slot 1's log scans then run beside them.
  localparam int SCAN_HOLD = ENTRY_CAP - 4;
  localparam int ENTRY_SHARED = mhj_ht_chain_pkg::chain_entries(BUILD) - SLOTS * ENTRY_FLOOR;

  int scan_hold = -1;
  int scan_beside [SLOTS];
  int scan_burst_peak [SLOTS];
  int shared_peak = 0;
  int shared_excess = 0;

  // Entries held past the floors, against the shared part, and the scan
  // bursts taken while slot 0 holds exactly scan_hold entries
  always @(posedge clk) begin
    if (rst_n) begin
      int shared;
      shared = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        int held;
        held = int'(u_dut.u_chain.slot_held[slot]);
        if (held > ENTRY_FLOOR) shared += held - ENTRY_FLOOR;
      end
      if (shared > shared_peak) shared_peak = shared;
      if (shared > ENTRY_SHARED) shared_excess++;
      if (u_dut.u_chain.scan_alloc_grant && int'(u_dut.u_chain.slot_held[0]) == scan_hold) begin
        int slot;
        int nodes;
        slot  = int'(u_dut.u_chain.scan_alloc_tag.slot);
        nodes = int'(u_dut.u_chain.scan_grant_nodes);
        scan_beside[slot]++;
        if (nodes > scan_burst_peak[slot]) scan_burst_peak[slot] = nodes;
      end
    end
  end

  // Slot 0 walks SCAN_HOLD probes down a chain of 400 equal keys. Slot 1 then
  // runs a right and a full outer join of short chains, whose log scans must
  // take bursts while slot 0's walks hold their entries. The entries held
  // past the floors may never exceed the shared part.
  task automatic test_scan_shared();
    job_cfg_t walker;
    int       waited;
    for (int slot = 0; slot < SLOTS; slot++) begin
      scan_beside[slot]     = 0;
      scan_burst_peak[slot] = 0;
    end
    shared_peak            = 0;
    shared_excess          = 0;
    stall_pct              = 0;
    backpressure_pct       = 0;
    u_mem.rd_lat_min       = 100;
    u_mem.rd_lat_max       = 200;
    walker                 = default_cfg(0, JT_INNER);
    walker.build_rows      = 0;
    walker.full_key_copies = 400;
    walker.probe_rows      = SCAN_HOLD;
    walker.match_pct       = 100;
    walker.old_pct         = 0;
    walker.never_pct       = 0;
    submit(walker);
    waited = 0;
    while (int'(u_dut.u_chain.slot_held[0]) != SCAN_HOLD && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        $fatal(1, "slot 0 holds %0d entries, not %0d", u_dut.u_chain.slot_held[0], SCAN_HOLD);
      end
    end

    scan_hold = SCAN_HOLD;
    for (int round = 0; round < 2; round++) begin
      job_cfg_t cfg;
      cfg           = short_chain_cfg(1);
      cfg.join_type = (round == 0) ? JT_RIGHT : JT_FULL;
      submit(cfg);
    end
    while ((worker_busy[1] || job_q[1].size() != 0) && !abort_all) @(negedge clk);
    scan_hold = -1;

    $display("scan_shared: slot 1 took %0d scan bursts beside slot 0's %0d entries, of at most %0d nodes; at most %0d of %0d shared entries held",
             scan_beside[1], SCAN_HOLD, scan_burst_peak[1], shared_peak, ENTRY_SHARED);
    if (done_seen[0][KIND_PROBE]) $fatal(1, "slot 0's walks ended before slot 1's joins");
    if (scan_beside[1] == 0) $fatal(1, "slot 1 took no scan burst beside slot 0's walks");
    if (shared_excess != 0) begin
      $fatal(1, "the slots held %0d shared entries, more than the shared part of %0d, on %0d cycles",
             shared_peak, ENTRY_SHARED, shared_excess);
    end
  endtask

  // Slot 1 probes a table without chains while slot 0's walks hold all the
  // places it may take. Its probe beats must still enter about one a cycle,
  // as they do with the table to itself.
  localparam int RATE_BANKS_LOG2 = SMALL ? 1 : 3;
  localparam real MIN_BEAT_RATE = 0.8;

  function automatic job_cfg_t rate_cfg();
    job_cfg_t cfg;
    cfg            = default_cfg(1, JT_INNER);
    cfg.log2       = RATE_BANKS_LOG2;
    cfg.base       = BANKS - (1 << RATE_BANKS_LOG2);
    cfg.build_rows = 1000;
    cfg.probe_rows = 1000 * LANES;
    cfg.pool_size  = cfg.build_rows;
    cfg.dup_pct    = 0;
    cfg.match_pct  = 25;
    cfg.old_pct    = 0;
    cfg.never_pct  = 0;
    return cfg;
  endfunction

  function automatic real probe_beat_rate(int slot);
    return real'(probe_beats[slot]) / real'(probe_last_cycle[slot] - probe_first_cycle[slot] + 1);
  endfunction

  task automatic test_iso_walk_rate();
    real alone;
    real beside;
    submit(rate_cfg());
    wait_workers();
    alone = probe_beat_rate(1);
    start_long_walks();
    submit(rate_cfg());
    while ((worker_busy[1] || job_q[1].size() != 0) && !abort_all) @(negedge clk);
    beside = probe_beat_rate(1);
    check_long_walks();
    if (done_seen[0][KIND_PROBE]) $fatal(1, "slot 0's walks ended before slot 1's join");
    $display("iso_walk_rate: slot 1 probe beats %0.2f a cycle alone, %0.2f beside slot 0's walks, holding at most %0d places",
             alone, beside, place_peak[1]);
    if (alone < MIN_BEAT_RATE) $fatal(1, "slot 1 alone sent %0.2f probe beats a cycle", alone);
    if (beside < MIN_BEAT_RATE) begin
      $fatal(1, "slot 1 sent %0.2f probe beats a cycle beside the walks", beside);
    end
  endtask

  // Slot 1 runs the same join beside a build of slot 0 whose keys are all
  // equal, so that slot 0's inserts into one bucket wait on each other in the
  // window. The two slots share the one input port, so the table must take
  // their beats together at about slot 1's rate alone, and slot 1 must keep at
  // least its half of the port's round robin.
  localparam int EQUAL_BUILD_ROWS = 3000;
  localparam int EQUAL_LEAD = 200;
  localparam int WINDOW_RATE_PCT = 90;
  localparam int WINDOW_SHARE_PCT = 50;

  bit window_watch = 1'b0;
  int window_other_beats = 0;

  // slot 0's beats taken while slot 1 still has beats to send
  always @(posedge clk) begin
    if (rst_n && window_watch && beat_valid && beat_ready && beat_slot == 0 &&
        beat_q[1].size() != 0) begin
      window_other_beats++;
    end
  end

  function automatic real job_beat_rate(int slot);
    return real'(stream_beats[slot]) / real'(probe_last_cycle[slot] - build_first_cycle[slot] + 1);
  endfunction

  task automatic test_iso_window_rate();
    job_cfg_t builder;
    real      alone;
    real      beside;
    real      both;
    int       waited;
    stall_pct        = 0;
    backpressure_pct = 0;
    submit(rate_cfg());
    wait_workers();
    alone = job_beat_rate(1);

    builder                 = default_cfg(0, JT_INNER);
    builder.build_rows      = 0;
    builder.full_key_copies = EQUAL_BUILD_ROWS;
    builder.probe_rows      = LANES;
    builder.match_pct       = 100;
    builder.old_pct         = 0;
    builder.never_pct       = 0;
    submit(builder);
    waited = 0;
    while ((build_first_cycle[0] == 0 || cycle < build_first_cycle[0] + EQUAL_LEAD) && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "slot 0's build did not start");
    end
    window_other_beats = 0;
    window_watch = 1'b1;
    submit(rate_cfg());
    while ((worker_busy[1] || job_q[1].size() != 0) && !abort_all) @(negedge clk);
    window_watch = 1'b0;
    beside = job_beat_rate(1);
    both = real'(stream_beats[1] + window_other_beats) /
        real'(probe_last_cycle[1] - build_first_cycle[1] + 1);
    $display("iso_window_rate: slot 1 beats %0.3f a cycle alone, %0.3f beside slot 0's build of %0d equal keys (%0.1f%%, at least %0d%%), both slots %0.3f (%0.1f%%, at least %0d%%)",
             alone, beside, EQUAL_BUILD_ROWS, 100.0 * beside / alone, WINDOW_SHARE_PCT, both,
             100.0 * both / alone, WINDOW_RATE_PCT);
    if (alone < MIN_BEAT_RATE) $fatal(1, "slot 1 alone sent %0.3f beats a cycle", alone);
    if (beside * 100.0 < alone * real'(WINDOW_SHARE_PCT)) begin
      $fatal(1, "slot 1 sent %0.3f beats a cycle beside slot 0's equal keys, %0.3f alone", beside,
             alone);
    end
    if (both * 100.0 < alone * real'(WINDOW_RATE_PCT)) begin
      $fatal(1, "the table took %0.3f beats a cycle of both slots beside slot 0's equal keys, %0.3f of slot 1 alone",
             both, alone);
    end
    if (probe_first_cycle[0] != 0) $fatal(1, "slot 0's build ended before slot 1's join");
  endtask

  // Slot 0 builds groups of twelve rows, four distinct keys and then eight
  // equal ones, beside slot 1's join. The upstream picks from the flags of the
  // cycle before, so each beat of equal keys must close slot 0 itself, and
  // slot 0's chained lookups must leave slot 1 at least BOUND_OTHER_ENTRIES
  // of the window.
  localparam int BOUND_GROUPS = 100;
  localparam int BOUND_WINDOW = 12;
  localparam int BOUND_OTHER_ENTRIES = 8;

  localparam int BOUND_OVERLAP = 500;

  bit chain_watch = 1'b0;
  int chain_peak = 0;
  int chain_cycles = 0;
  int chain_overlap = 0;

  // counted only while slot 1's join runs beside the build
  always @(posedge clk) begin
    if (rst_n && chain_watch && worker_busy[1]) begin
      int held;
      held = 0;
      for (int entry = 0; entry < BOUND_WINDOW; entry++) begin
        if (u_dut.u_window.valid_r[entry] && u_dut.u_window.chained_r[entry] &&
            u_dut.u_window.entry_r[entry].tag.slot == '0) begin
          held++;
        end
      end
      if (held > chain_peak) chain_peak = held;
      if (BOUND_WINDOW - held < BOUND_OTHER_ENTRIES) chain_cycles++;
      chain_overlap++;
    end
  end

  function automatic void plan_next(int side, key_t key);
    if (plan_lanes_used(side) == LANES) plan_beat(side, 0);
    plan_row(side, key);
  endfunction

  task automatic test_chain_bound();
    job_cfg_t cfg;
    key_t     probes[$];
    int       waited;
    stall_pct        = 0;
    backpressure_pct = 0;
    pick_ahead       = 1'b1;
    cfg              = directed_cfg(JT_INNER);
    plan_start(cfg);
    plan_beat(BUILD_SIDE, 0);
    for (int group = 0; group < BOUND_GROUPS; group++) begin
      int   bucket;
      key_t equal;
      bucket = urand(256);
      equal  = placed_key(urand(1 << cfg.log2), bucket);
      for (int index = 0; index < 4; index++) begin
        key_t key;
        key = placed_key(urand(1 << cfg.log2), other_bucket(bucket));
        plan_next(BUILD_SIDE, key);
        if (group % 10 == 0) probes.push_back(key);
      end
      for (int index = 0; index < 8; index++) plan_next(BUILD_SIDE, equal);
      if (group % 20 == 0) probes.push_back(equal);
    end
    plan_spread(PROBE_SIDE, probes, 0);

    submit(rate_cfg());
    waited = 0;
    while (build_first_cycle[1] == 0 && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "slot 1's build did not start");
    end
    chain_watch = 1'b1;
    run_planned(cfg);
    chain_watch = 1'b0;
    wait_workers();
    $display("chain_bound: over %0d cycles beside slot 1's join, slot 0 held at most %0d chained entries, leaving slot 1 %0d of %0d (at least %0d), short on %0d cycles",
             chain_overlap, chain_peak, BOUND_WINDOW - chain_peak, BOUND_WINDOW,
             BOUND_OTHER_ENTRIES, chain_cycles);
    if (chain_overlap < BOUND_OVERLAP) begin
      $fatal(1, "slot 0's build ran beside slot 1's join on %0d cycles, fewer than %0d",
             chain_overlap, BOUND_OVERLAP);
    end
    if (BOUND_WINDOW - chain_peak < BOUND_OTHER_ENTRIES) begin
      $fatal(1, "slot 0 held %0d chained entries, leaving slot 1 %0d of %0d entries on %0d cycles",
             chain_peak, BOUND_WINDOW - chain_peak, BOUND_WINDOW, chain_cycles);
    end
  endtask

  // Slot 1 wraps the generation of its one bank while slot 0 streams probes.
  // With the wait for the sweep, slot 0's input must keep moving. Without it,
  // slot 1's inserts wait in the window for the sweep, and the measure must
  // then see slot 0's input held past the bound. Slot 1's keys are distinct,
  // because a lookup chained behind another of its bucket would close slot 1
  // before its inserts fill the window.
  task automatic test_iso_sweep();
    int longest[2];
    stall_pct        = 0;
    backpressure_pct = 0;
    for (int round = 0; round < 2; round++) begin
      job_cfg_t             stream;
      job_cfg_t             owner;
      logic [MAX_BANKS-1:0] mask;
      owner            = default_cfg(1, JT_INNER);
      owner.log2       = 0;
      owner.build_rows = 300;
      owner.probe_rows = 100;
      owner.dup_pct    = 0;
      owner.pool_size  = owner.build_rows;
      mask             = group_mask(owner.base, owner.log2);
      for (int bump = 0; bump < 254; bump++) begin
        bump_banks(mask);
        if ((bank_ready & mask) != mask) $fatal(1, "bank swept before the wrap, bump %0d", bump);
      end

      stream            = default_cfg(0, JT_INNER);
      stream.probe_rows = 8000;
      stream.match_pct  = 25;
      submit(stream);
      while (probe_first_cycle[0] == 0 && !abort_all) @(negedge clk);
      wait_cycles(20);

      // measured from the wrapping bump to 20 cycles after the sweep
      iso_longest = 0;
      iso_watch   = 1'b1;
      if (round == 0) begin
        submit(owner);
        while ((bank_ready & mask) == mask && !abort_all) @(negedge clk);
      end else begin
        bump_banks(mask);
        if ((bank_ready & mask) != '0) $fatal(1, "no sweep at the wrap");
        owner.skip_bank_wait = 1'b1;
        submit(owner);
      end
      wait_banks_ready(mask);
      wait_cycles(20);
      iso_watch = 1'b0;
      if (beat_q[0].size() == 0) $fatal(1, "slot 0's stream ended before the sweep did");
      longest[round] = iso_longest;
      wait_workers();
    end

    $display("iso_sweep: input held at most %0d cycles with the wait for the sweep, %0d without",
             longest[0], longest[1]);
    if (longest[0] > ISO_BOUND) $fatal(1, "input held %0d cycles by a sweep", longest[0]);
    if (longest[1] <= ISO_BOUND) $fatal(1, "the measure did not see the hold without the wait");
  endtask

  // Slot 0's chain log writes get no response, as from a slow target, while
  // the memory applies the port's cap on the client. Slot 1 then builds long
  // chains of its own, and its log writes must keep going and its join
  // complete before slot 0's responses are released.
  localparam int LOG_HOLD_BOUND = 60_000;

  task automatic test_log_hold();
    job_cfg_t    held;
    job_cfg_t    other;
    int          waited;
    int unsigned other_start;
    stall_pct        = 0;
    backpressure_pct = 0;
    u_mem.wr_lat_min = 100;
    u_mem.wr_lat_max = 200;
    u_mem.wr_cap_on  = 1'b1;
    u_mem.held_slot  = 0;

    held                 = default_cfg(0, JT_INNER);
    held.build_rows      = 0;
    held.full_key_copies = 2400;
    held.probe_rows      = 40;
    held.match_pct       = 50;
    held.old_pct         = 0;
    held.never_pct       = 0;
    submit(held);
    while (build_first_cycle[0] == 0 && !abort_all) @(negedge clk);
    wait_cycles(4000);
    if (u_mem.writes_of_slot[0][0] == 0) $fatal(1, "slot 0 wrote no chain log");

    other                 = held;
    other.slot            = 1;
    other.base            = BANKS / SLOTS;
    other.full_key_copies = 400;
    submit(other);
    other_start = cycle;
    waited      = 0;
    while ((worker_busy[1] || job_q[1].size() != 0) && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > LOG_HOLD_BOUND) begin
        $fatal(1, "slot 1 wrote %0d log bursts and did not complete in %0d cycles beside slot 0's %0d held log writes",
               u_mem.writes_of_slot[0][1], LOG_HOLD_BOUND, u_mem.writes_of_slot[0][0]);
      end
    end
    $display("log_hold: slot 1 wrote %0d log bursts and completed in %0d cycles, slot 0 held %0d",
             u_mem.writes_of_slot[0][1], cycle - other_start, u_mem.writes_of_slot[0][0]);
    if (u_mem.writes_of_slot[0][1] == 0) $fatal(1, "slot 1 wrote no chain log");
    if (u_mem.resps_of_slot[0][0] != 0) $fatal(1, "a response of slot 0 was not held");
    if (done_seen[0][KIND_PROBE]) $fatal(1, "slot 0's join ended while its writes were held");
    u_mem.held_slot = -1;
  endtask

  // The port's shared part is full of other clients' writes, and slot 0's
  // chain log responses are held. Slot 0 keeps its one floor write at the
  // port and its runs above the floor wait, while slot 1's runs still go out
  // through its own floor and its join completes.
  task automatic test_log_floors();
    job_cfg_t    held;
    job_cfg_t    other;
    int          waited;
    int unsigned other_start;
    stall_pct           = 0;
    backpressure_pct    = 0;
    u_mem.wr_lat_min    = 100;
    u_mem.wr_lat_max    = 200;
    u_mem.wr_cap_on     = 1'b1;
    u_mem.floors_on     = 1'b1;
    u_mem.shared_closed = 1'b1;
    u_mem.held_slot     = 0;

    held                 = default_cfg(0, JT_INNER);
    held.build_rows      = 0;
    held.full_key_copies = 2400;
    held.probe_rows      = 40;
    held.match_pct       = 50;
    held.old_pct         = 0;
    held.never_pct       = 0;
    submit(held);
    while (build_first_cycle[0] == 0 && !abort_all) @(negedge clk);
    wait_cycles(4000);
    if (u_mem.held_of_slot[0][0] != 1) begin
      $fatal(1, "slot 0 holds %0d chain log writes at the port, expected its floor of 1",
             u_mem.held_of_slot[0][0]);
    end

    other                 = held;
    other.slot            = 1;
    other.base            = BANKS / SLOTS;
    other.full_key_copies = 400;
    submit(other);
    other_start = cycle;
    waited      = 0;
    while ((worker_busy[1] || job_q[1].size() != 0) && !abort_all) begin
      @(negedge clk);
      waited++;
      if (waited > LOG_HOLD_BOUND) begin
        $fatal(1, "slot 1 wrote %0d log bursts and did not complete in %0d cycles beside slot 0's floor write, with the shared part full",
               u_mem.writes_of_slot[0][1], LOG_HOLD_BOUND);
      end
    end
    $display("log_floors: slot 1 wrote %0d log bursts and completed in %0d cycles, slot 0 held %0d, %0d withdrawals",
             u_mem.writes_of_slot[0][1], cycle - other_start, u_mem.held_of_slot[0][0],
             u_mem.withdrawals[0]);
    if (u_mem.writes_of_slot[0][1] < 2) $fatal(1, "slot 1 wrote fewer than two log bursts");
    if (u_mem.writes_of_slot[0][0] != 1) begin
      $fatal(1, "slot 0 had %0d log writes taken with the shared part full",
             u_mem.writes_of_slot[0][0]);
    end
    if (done_seen[0][KIND_PROBE]) $fatal(1, "slot 0's join ended while its writes were held");

    // Slot 0 then runs to its end with the shared part open.
    u_mem.shared_closed = 1'b0;
    u_mem.held_slot     = -1;
  endtask

  // Slot 0's chain log responses are held until it holds its slot cap of
  // writes, and its job is then killed. The port keeps its writes, and so
  // does its count, while slot 1 (large build) holds its own writes too.
  // The last slot's join must still complete through its floor. Every
  // write is released at the end, and slot 0 is cleared only after that.
  localparam int LOG_SLOT_CAP = mhj_mem_port_pkg::wr_credit(BUILD, WR_CHAIN) - (SLOTS - 1);

  task automatic test_log_kill_held();
    job_cfg_t held;
    job_cfg_t other;
    job_cfg_t last;
    int       waited;
    int       last_slot;
    stall_pct        = 0;
    backpressure_pct = 0;
    u_mem.wr_lat_min = 100;
    u_mem.wr_lat_max = 200;
    u_mem.wr_cap_on  = 1'b1;
    u_mem.floors_on  = 1'b1;
    u_mem.held_mask  = '1;
    last_slot        = SLOTS - 1;
    u_mem.held_mask[last_slot] = 1'b0;

    held                 = default_cfg(0, JT_INNER);
    held.build_rows      = 0;
    held.full_key_copies = 2400;
    held.probe_rows      = 40;
    held.match_pct       = 50;
    held.old_pct         = 0;
    held.never_pct       = 0;
    held.kill_after      = -1;
    submit(held);
    waited = 0;
    while (u_mem.held_of_slot[0][0] < LOG_SLOT_CAP && !abort_all) begin
      @(negedge clk);
      if (++waited > LOG_HOLD_BOUND) begin
        $fatal(1, "slot 0 reached %0d held log writes, not its slot cap of %0d",
               u_mem.held_of_slot[0][0], LOG_SLOT_CAP);
      end
    end
    kill_request[0] = 1'b1;
    while (!killed[0][job_epoch[0]] && !abort_all) @(negedge clk);
    wait_cycles(200);

    if (SLOTS > 2) begin
      other                 = held;
      other.slot            = 1;
      other.base            = BANKS / SLOTS;
      other.full_key_copies = 800;
      other.kill_after      = 0;
      submit(other);
    end
    last                 = held;
    last.slot            = last_slot;
    last.base            = last_slot * (BANKS / SLOTS);
    last.full_key_copies = 400;
    last.kill_after      = 0;
    submit(last);
    waited = 0;
    while ((worker_busy[last_slot] || job_q[last_slot].size() != 0) && !abort_all) begin
      @(negedge clk);
      if (++waited > LOG_HOLD_BOUND) begin
        $fatal(1, "slot %0d wrote %0d log bursts and did not complete in %0d cycles beside killed slot 0's %0d held writes",
               last_slot, u_mem.writes_of_slot[0][last_slot], LOG_HOLD_BOUND,
               u_mem.held_of_slot[0][0]);
      end
    end
    $display("log_kill_held: slot %0d completed in %0d cycles with %0d log bursts, killed slot 0 held %0d, slot 1 at most %0d",
             last_slot, waited, u_mem.writes_of_slot[0][last_slot], u_mem.held_of_slot[0][0],
             u_mem.max_held_of_slot[0][1]);
    if (u_mem.held_of_slot[0][0] != LOG_SLOT_CAP) $fatal(1, "slot 0's held writes left the port");
    if (u_mem.writes_of_slot[0][last_slot] < 2) $fatal(1, "the last slot wrote fewer than two log bursts");
    if (SLOTS > 2 && u_mem.max_held_of_slot[0][1] != 1) begin
      $fatal(1, "slot 1 held %0d log writes beside slot 0's whole share, expected its floor of 1",
             u_mem.max_held_of_slot[0][1]);
    end
    if (!worker_busy[0]) $fatal(1, "slot 0 was cleared while the port held its writes");

    u_mem.held_mask = '0;
    kill_request[0] = 1'b0;
  endtask

  // Slot 0's output room is withdrawn in the middle of a left outer probe.
  // Its results that still leave the table are at most those of two input
  // beats, the dispatch window, the result credits of every port and the
  // output register (architecture, section 8.5), and the join of slot 1 runs
  // to its end beside it.
  localparam int OUT_ROOM_PAIRS = (2 * LANES + 12 + 8 * LANES) * OUT_UNITS + LANES * OUT_UNITS;
  localparam int OUT_ROOM_BOUND = 60_000;

  task automatic test_out_room();
    job_cfg_t held;
    job_cfg_t other;
    int       waited;
    int       pairs_at_close;
    int       pairs_after;
    stall_pct        = 0;
    backpressure_pct = 0;

    held            = default_cfg(0, JT_LEFT);
    held.build_rows = 120;
    held.probe_rows = 3000;
    held.dup_pct    = 0;
    held.match_pct  = 60;
    submit(held);
    while (rcv_total[0][KIND_PROBE] < 40 && !abort_all) @(negedge clk);
    out_room[0]    = 1'b0;
    pairs_at_close = rcv_total[0][KIND_PROBE];

    other            = default_cfg(1, JT_INNER);
    other.build_rows = 100;
    other.probe_rows = 600;
    other.dup_pct    = 0;
    submit(other);
    waited = 0;
    while ((worker_busy[1] || job_q[1].size() != 0) && !abort_all) begin
      @(negedge clk);
      if (++waited > OUT_ROOM_BOUND) begin
        $fatal(1, "slot 1 did not complete in %0d cycles beside slot 0 without room", waited);
      end
    end
    wait_cycles(500);
    pairs_after = rcv_total[0][KIND_PROBE] - pairs_at_close;
    $display("out_room: slot 1 completed in %0d cycles, slot 0 sent %0d pairs after its room went (bound %0d)",
             waited, pairs_after, OUT_ROOM_PAIRS);
    if (pairs_after > OUT_ROOM_PAIRS) begin
      $fatal(1, "slot 0 sent %0d pairs after its room was withdrawn, over %0d", pairs_after,
             OUT_ROOM_PAIRS);
    end
    if (done_seen[0][KIND_PROBE]) $fatal(1, "slot 0's probe ended without output room");
    out_room[0] = 1'b1;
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

  // The probe-target build: 12,288 uniform keys in 16 banks spill about 760
  // nodes. The build time is reported beside the probe rate.
  task automatic test_build_rate();
    job_cfg_t cfg;
    real      rate;
    stall_pct        = 0;
    backpressure_pct = 0;
    cfg              = default_cfg(0, JT_INNER);
    cfg.base         = 0;
    cfg.log2         = $clog2(BANKS);
    cfg.build_rows   = 768 * BANKS;
    cfg.probe_rows   = SMALL ? 4096 : 16384;
    cfg.max_fill     = 1 << 20;
    cfg.pool_size    = cfg.build_rows;
    cfg.dup_pct      = 0;
    cfg.match_pct    = 25;
    cfg.old_pct      = 0;
    cfg.never_pct    = 0;
    submit(cfg);
    wait_workers();
    rate = real'(cfg.probe_rows) / real'(probe_last_cycle[0] - probe_first_cycle[0] + 1);
    $display("build rate: %0d rows in %0d cycles, %0d log bursts; %0.3f probes per cycle",
             cfg.build_rows, build_last_cycle[0] - build_first_cycle[0] + 1, u_mem.log_writes,
             rate);
  endtask

  // ===========================================================================
  // Directed tests of the bank pipeline rules
  // ===========================================================================

  // Two lookups of different buckets in one bank, the second entering the
  // window in the cycle the first reads, so that its own read, issued at once,
  // would fall on the first one's slot write. Shapes: insert then insert,
  // last insert then first probe, probe then probe.
  task automatic run_write_cycle_case(join_type_e join_type, int shape, int first, int second);
    job_cfg_t cfg;
    int       bucket_first;
    int       bucket_second;
    key_t     seeds_first   [$];
    key_t     seeds_second  [$];
    key_t     seeds         [$];

    cfg = directed_cfg(join_type);
    plan_start(cfg);
    bucket_first  = urand(256);
    bucket_second = other_bucket(bucket_first);
    plan_seeds(bucket_first, 1 + urand(2), seeds_first);
    plan_seeds(bucket_second, 1 + urand(2), seeds_second);
    seeds = {seeds_first, seeds_second};
    plan_spread(BUILD_SIDE, seeds, 0);

    case (shape)
      0: begin
        plan_beat(BUILD_SIDE, QUIET_GAP);
        plan_fill(BUILD_SIDE, first);
        plan_row(BUILD_SIDE, placed_key(0, bucket_first));
        plan_beat(BUILD_SIDE, 1);
        plan_fill(BUILD_SIDE, second);
        plan_row(BUILD_SIDE, placed_key(0, bucket_second));
      end
      1: begin
        plan_beat(BUILD_SIDE, QUIET_GAP);
        plan_fill(BUILD_SIDE, first);
        plan_row(BUILD_SIDE, placed_key(0, bucket_first));
        plan_beat(PROBE_SIDE, 1);
        plan_fill(PROBE_SIDE, second);
        plan_row(PROBE_SIDE, seeds_second[urand(seeds_second.size())]);
      end
      default: begin
        plan_beat(PROBE_SIDE, QUIET_GAP);
        plan_fill(PROBE_SIDE, first);
        plan_row(PROBE_SIDE, seeds_first[urand(seeds_first.size())]);
        plan_beat(PROBE_SIDE, 1);
        plan_fill(PROBE_SIDE, second);
        plan_row(PROBE_SIDE, seeds_second[urand(seeds_second.size())]);
      end
    endcase
    plan_tail(join_type);
    run_planned(cfg);
  endtask

  task automatic test_bank_write_cycle();
    join_type_e types     [2] = '{JT_INNER, JT_RIGHT};
    int         cases = 0;
    for (int pass = 0; pass < 2 * DIRECTED_ROUNDS; pass++) begin
      stall_pct        = 0;
      backpressure_pct = (pass % 2 == 0) ? 0 : 50;
      foreach (types[index]) begin
        for (int shape = 0; shape < 3; shape++) begin
          for (int first = 0; first < LANES; first++) begin
            for (int second = 0; second < LANES; second++) begin
              int hits;
              hits = write_cycle_hits[0];
              run_write_cycle_case(types[index], shape, first, second);

              // Inner probes write nothing, so only the other cases must meet
              // a slot write.
              if (pass % 2 == 0 && (shape != 2 || types[index] != JT_INNER)) begin
                if (write_cycle_hits[0] == hits) begin
                  $fatal(1, "join %0d shape %0d lanes %0d %0d: no read met a slot write",
                         types[index], shape, first, second);
                end
                cases++;
              end
            end
          end
        end
      end
    end
    $display("write-cycle cases: %0d, hits: %0d", cases, write_cycle_hits[0]);
  endtask

  // A lookup entering the window in the cycle an older writer of its bucket
  // issues. Shapes: last insert then first probe in the next beat, insert then
  // insert in the next beat, outer probe then probe in the next beat, writer
  // and lookup in one beat, and a last insert held back by older inserts of
  // its bank while the probe beat comes after a varying gap.
  task automatic run_same_cycle_case(join_type_e join_type, int shape, int first, int second,
                                     int gap);
    job_cfg_t cfg;
    int       bucket;
    key_t     seeds  [$];
    key_t     target;
    key_t     other;

    cfg = directed_cfg(join_type);
    plan_start(cfg);
    bucket = urand(256);
    target = placed_key(0, bucket);
    other  = placed_key(0, bucket);
    plan_seeds(bucket, (shape == 2) ? urand(2) : urand(3), seeds);
    if (shape == 2) seeds = {seeds, target, other};
    plan_spread(BUILD_SIDE, seeds, 0);

    case (shape)
      0: begin
        plan_beat(BUILD_SIDE, QUIET_GAP);
        plan_fill(BUILD_SIDE, first);
        plan_row(BUILD_SIDE, target);
        plan_beat(PROBE_SIDE, 0);
        plan_fill(PROBE_SIDE, second);
        plan_row(PROBE_SIDE, target);
      end
      1: begin
        plan_beat(BUILD_SIDE, QUIET_GAP);
        plan_fill(BUILD_SIDE, first);
        plan_row(BUILD_SIDE, target);
        plan_beat(BUILD_SIDE, 0);
        plan_fill(BUILD_SIDE, second);
        plan_row(BUILD_SIDE, other);
      end
      2: begin
        plan_beat(PROBE_SIDE, QUIET_GAP);
        plan_fill(PROBE_SIDE, first);
        plan_row(PROBE_SIDE, target);
        plan_beat(PROBE_SIDE, 0);
        plan_fill(PROBE_SIDE, second);
        plan_row(PROBE_SIDE, (urand(4) == 0) ? target : other);
      end
      3: begin
        // one beat, lanes first and second, with inserts or outer probes
        int side;
        side = (join_type == JT_FULL && urand(2) == 0 && seeds.size() != 0) ? PROBE_SIDE :
            BUILD_SIDE;
        if (side == PROBE_SIDE) begin
          target = seeds[urand(seeds.size())];
          other  = seeds[urand(seeds.size())];
        end
        plan_beat(side, QUIET_GAP);
        plan_fill(side, first);
        plan_row(side, target);
        plan_fill(side, second - first - 1);
        plan_row(side, other);
      end
      default: begin
        plan_beat(BUILD_SIDE, QUIET_GAP);
        for (int lane = 0; lane < first; lane++) begin
          plan_row(BUILD_SIDE, placed_key(0, other_bucket(bucket)));
        end
        plan_row(BUILD_SIDE, target);
        plan_beat(PROBE_SIDE, gap);
        plan_fill(PROBE_SIDE, second);
        plan_row(PROBE_SIDE, target);
      end
    endcase
    plan_tail(join_type);
    run_planned(cfg);
  endtask

  task automatic test_same_cycle_hazard();
    join_type_e types     [2] = '{JT_INNER, JT_FULL};
    int         cases = 0;
    for (int pass = 0; pass < 2 * DIRECTED_ROUNDS; pass++) begin
      stall_pct        = 0;
      backpressure_pct = (pass % 2 == 0) ? 0 : 50;
      foreach (types[index]) begin
        for (int shape = 0; shape < 4; shape++) begin
          if (shape == 2 && types[index] == JT_INNER) continue;
          for (int first = 0; first < LANES; first++) begin
            for (int second = 0; second < LANES; second++) begin
              int hits;
              if (shape == 3 && second <= first) continue;
              hits = same_cycle_hits[0];
              run_same_cycle_case(types[index], shape, first, second, 0);
              if (pass % 2 == 0 && shape != 3) begin
                if (same_cycle_hits[0] == hits) begin
                  $fatal(1, "join %0d shape %0d lanes %0d %0d: no lookup met its writer's issue",
                         types[index], shape, first, second);
                end
                cases++;
              end
            end
          end
        end

        // The held-back insert issues late, so the probe beat gap is swept
        // until the probe arrives in the insert's issue cycle.
        for (int first = 1; first < LANES; first++) begin
          int hits;
          hits = same_cycle_hits[0];
          for (int gap = 0; gap < 4 * LANES; gap++) begin
            run_same_cycle_case(types[index], 4, first, gap % LANES, gap);
          end
          if (pass % 2 == 0) begin
            if (same_cycle_hits[0] == hits) begin
              $fatal(1, "join %0d: no probe met the issue of an insert behind %0d others",
                     types[index], first);
            end
            cases++;
          end
        end
      end
    end
    $display("same-cycle cases: %0d, hits: %0d", cases, same_cycle_hits[0]);
  endtask

  // ===========================================================================
  // Kill of a waiting scan request
  // ===========================================================================

  localparam int KILL_IDLE_LIMIT = 4;
  localparam int KILL_DELAY_MAX = 32;

  task automatic queue_job(job_cfg_t cfg);
    tb_row_t build[$];
    tb_row_t probe[$];
    start_job(cfg);
    make_rows(cfg, build, probe);
    set_bound(cfg.slot, build.size());
    model_join(cfg, build, probe);
    queue_stream(cfg, build, KIND_BUILD);
    queue_stream(cfg, probe, KIND_PROBE);
  endtask

  task automatic pulse_scan_start(int slot);
    scan_start[slot] = 1'b1;
    @(negedge clk);
    scan_start[slot] = 1'b0;
  endtask

  // The scanner is busy with slot first while the request of slot second
  // waits. Killing the second job must let its slot go idle with no slot
  // clear, because the job-end controller clears a slot only once it is idle.
  task automatic run_scan_kill_case(int first, int second, int delay);
    int waited;

    queue_job(default_cfg(first, (urand(2) == 0) ? JT_RIGHT : JT_FULL));
    queue_job(default_cfg(second, (urand(2) == 0) ? JT_RIGHT : JT_FULL));
    wait_done(first, KIND_PROBE);
    wait_done(second, KIND_PROBE);
    check_kind(first, KIND_PROBE);
    check_kind(first, KIND_BUILD);
    check_kind(second, KIND_PROBE);
    check_kind(second, KIND_BUILD);

    // scan requests on consecutive cycles
    @(negedge clk);
    pulse_scan_start(first);
    pulse_scan_start(second);
    wait_cycles(delay);
    if (!(u_dut.u_scan.active_r && int'(u_dut.u_scan.tag_r.slot) == first &&
          u_dut.u_scan.pending_r[second])) begin
      $fatal(1, "slot %0d scan request is not waiting behind slot %0d", second, first);
    end

    // kill while waiting
    kill_job(second);
    waited = 0;
    while (!slot_idle[second]) begin
      @(negedge clk);
      waited++;
      if (slot_clear != '0) $fatal(1, "slot clear while waiting for the killed slot");
      if (waited > KILL_IDLE_LIMIT) begin
        $fatal(1, "slot %0d not idle %0d cycles after the kill of its waiting scan", second,
               waited);
      end
    end
    if (done_seen[first][KIND_SCAN]) $fatal(1, "scan of slot %0d ended before the kill", first);
    if (done_seen[second][KIND_SCAN]) $fatal(1, "killed slot %0d reported a scan done", second);
    end_job(second);

    // The next job of the killed slot runs while the first scan may still be going.
    submit(default_cfg(second, (urand(2) == 0) ? JT_RIGHT : JT_FULL));
    wait_done(first, KIND_SCAN);
    check_kind(first, KIND_SCAN);
    end_job(first);
    jobs_run++;
  endtask

  task automatic test_scan_kill_waiting();
    for (int round = 0; round < 8; round++) begin
      int first;
      int second;
      stall_pct        = 10;
      backpressure_pct = (round % 2 == 0) ? 0 : 50;
      first            = urand(SLOTS);
      second           = (first + 1 + urand(SLOTS - 1)) % SLOTS;
      run_scan_kill_case(first, second, urand(KILL_DELAY_MAX));
      wait_workers();
    end
  endtask

  // ===========================================================================
  // Outer scans of tables without rows
  // ===========================================================================

  localparam int SCAN_EMPTY_LIMIT = 32;

  int scan_offers = 0;
  int scan_takes = 0;
  int empty_scans = 0;
  int full_scans = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.scan_valid[0]) scan_offers++;
    if (rst_n && u_dut.scan_take) scan_takes++;
  end

  // The scan reads each group of SCAN_MARK_BUCKETS buckets that holds a build
  // row, at each bucket index in every bank whose group is marked, at most
  // one bucket of a bank and LANES buckets a take.
  localparam int SCAN_MARK_BUCKETS = 2;

  function automatic int scan_takes_expected(job_cfg_t cfg, tb_row_t build[$]);
    bit marked[int][int];
    int takes;
    foreach (build[index]) begin
      int place;
      if (build[index].never_match) continue;
      place = bucket_index(cfg, build[index].key);
      marked[place%256/SCAN_MARK_BUCKETS][place/256] = 1'b1;
    end
    takes = 0;
    foreach (marked[group]) takes += SCAN_MARK_BUCKETS * ((marked[group].num() + LANES - 1) / LANES);
    return takes;
  endfunction

  // Clears the table between partitions as the partitioned flow does: hold
  // the chain log, wait until it is quiet, restart it, then bump the banks.
  task automatic restart_table(job_cfg_t cfg);
    logic [MAX_BANKS-1:0] mask;
    int                   waited;
    mask = group_mask(cfg.base, cfg.log2);
    wait_idle(cfg.slot);
    @(negedge clk);
    log_hold[cfg.slot] = 1'b1;
    waited = 0;
    while (!log_quiet[cfg.slot]) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "chain log of slot %0d never quiet", cfg.slot);
    end
    log_restart[cfg.slot] = 1'b1;
    @(negedge clk);
    log_restart[cfg.slot] = 1'b0;
    bump_banks(mask);
    log_hold[cfg.slot] = 1'b0;
    wait_banks_ready(mask);
  endtask

  // One partition: build, probe, then a timed scan. A table that holds a row
  // is scanned whole, one take of LANES buckets at a time. A table that holds
  // none ends its scan within SCAN_EMPTY_LIMIT cycles and never offers a
  // lookup to the write port.
  task automatic run_scan_part(job_cfg_t cfg);
    tb_row_t     build    [$];
    tb_row_t     probe    [$];
    int          slot;
    int          offers;
    int          takes;
    int unsigned started;
    bit          has_rows;
    slot = cfg.slot;
    for (int kind = 0; kind < NUM_KINDS; kind++) done_seen[slot][kind] = 1'b0;
    make_rows(cfg, build, probe);
    u_mem.page_bound[slot] += build.size() / 128 + 1;
    model_join(cfg, build, probe);
    has_rows = 1'b0;
    foreach (build[index]) if (!build[index].never_match) has_rows = 1'b1;
    queue_stream(cfg, build, KIND_BUILD);
    queue_stream(cfg, probe, KIND_PROBE);
    wait_done(slot, KIND_PROBE);
    check_kind(slot, KIND_PROBE);
    check_kind(slot, KIND_BUILD);

    @(negedge clk);
    offers  = scan_offers;
    takes   = scan_takes;
    started = cycle;
    pulse_scan_start(slot);
    wait_done(slot, KIND_SCAN);
    check_kind(slot, KIND_SCAN);
    if (has_rows) begin
      if (scan_takes - takes != scan_takes_expected(cfg, build)) begin
        $fatal(1, "slot %0d: scan of %0d banks took %0d lookups, expected %0d", slot,
               1 << cfg.log2, scan_takes - takes, scan_takes_expected(cfg, build));
      end
      full_scans++;
    end else begin
      if (scan_offers != offers) begin
        $fatal(1, "slot %0d: scan of a table without rows offered lookups in %0d cycles", slot,
               scan_offers - offers);
      end
      if (cycle - started > SCAN_EMPTY_LIMIT) begin
        $fatal(1, "slot %0d: scan of a table without rows took %0d cycles", slot, cycle - started);
      end
      empty_scans++;
    end
  endtask

  // ===========================================================================
  // Scan of a small outer join
  // ===========================================================================

  // A right or full outer join of 10 build rows by 20 probe rows on every
  // group size. Its scan must read only the marked groups, so it takes the
  // write port at most SCAN_MARK_BUCKETS times a build row.
  localparam int SMALL_BUILD_ROWS = 10;
  localparam int SMALL_PROBE_ROWS = 20;

  task automatic test_scan_marks();
    for (int round = 0; round < 2; round++) begin
      stall_pct = (round == 0) ? 0 : 10;
      for (int log2 = 0; (1 << log2) <= BANKS; log2++) begin
        job_cfg_t cfg;
        int       takes;
        int       shapes[$];
        shapes         = {4};
        cfg            = default_cfg(0, (round == 0) ? JT_FULL : JT_RIGHT);
        cfg.base       = 0;
        cfg.log2       = log2;
        cfg.build_rows = SMALL_BUILD_ROWS;
        cfg.probe_rows = SMALL_PROBE_ROWS;
        cfg.never_pct  = 0;
        takes          = scan_takes;
        run_scan_job(cfg, shapes);
        takes = scan_takes - takes;
        $display("scan_marks: %0d build rows on %0d banks, scan took the write port %0d times",
                 SMALL_BUILD_ROWS, 1 << log2, takes);
        if (takes > SCAN_MARK_BUCKETS * SMALL_BUILD_ROWS) begin
          $fatal(1, "scan of %0d build rows on %0d banks took the write port %0d times, over %0d",
                 SMALL_BUILD_ROWS, 1 << log2, takes, SCAN_MARK_BUCKETS * SMALL_BUILD_ROWS);
        end
      end
    end
    if (full_scans == 0) $fatal(1, "no scan of a table with rows");
  endtask

  // Part shapes: no build rows, no rows at all, only never-match build rows,
  // no probe rows, rows on both sides.
  function automatic job_cfg_t scan_part_cfg(job_cfg_t cfg, int shape);
    job_cfg_t part;
    part = cfg;
    case (shape)
      0: part.build_rows = 0;
      1: begin
        part.build_rows = 0;
        part.probe_rows = 0;
      end
      2: part.never_pct = 100;
      3: part.probe_rows = 0;
      default: ;
    endcase
    return part;
  endfunction

  task automatic run_scan_job(job_cfg_t cfg, int shapes[$]);
    start_job(cfg);
    u_mem.page_bound[cfg.slot] = 0;
    foreach (shapes[part]) begin
      if (part != 0) restart_table(cfg);
      run_scan_part(scan_part_cfg(cfg, shapes[part]));
    end
    end_job(cfg.slot);
    jobs_run++;
  endtask

  // Right and full outer joins whose table holds no row, alone on the whole
  // bank set or beside inner and semi joins of the other slots, and jobs in
  // partitions where an empty table follows or precedes a full one.
  task automatic test_scan_empty();
    int jobs[6][3] = '{
        '{0, -1, -1},
        '{1, -1, -1},
        '{2, -1, -1},
        '{3, -1, -1},
        '{4, 0, 4},
        '{1, 2, 3}
    };
    for (int round = 0; round < 4; round++) begin
      stall_pct        = (round % 2 == 0) ? 0 : 10;
      backpressure_pct = (round < 2) ? 0 : 30;
      for (int index = 0; index < 2; index++) begin
        join_type_e join_type;
        join_type = (index == 0) ? JT_RIGHT : JT_FULL;
        foreach (jobs[shape]) begin
          job_cfg_t cfg;
          int       shapes[$];
          cfg      = default_cfg(0, join_type);
          cfg.base = 0;
          if (round % 2 == 0) begin
            wait_workers();
            cfg.log2 = $clog2(BANKS);
          end else begin
            cfg.log2 = $clog2(BANKS / SLOTS);
            for (int slot = 1; slot < SLOTS; slot++) begin
              if (job_q[slot].size() < 2) submit(default_cfg(slot, join_type_at(4 * (shape % 2))));
            end
          end
          shapes.delete();
          foreach (jobs[shape][part]) begin
            if (jobs[shape][part] >= 0) shapes.push_back(jobs[shape][part]);
          end
          run_scan_job(cfg, shapes);
        end
      end
    end
    if (empty_scans == 0 || full_scans == 0) $fatal(1, "scan cases not all reached");
    $display("outer scans: %0d of tables without rows, %0d of full tables", empty_scans,
             full_scans);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    longint unsigned seed = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "joins";
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (seed * 64'hD6E8_FEB8_6659_FD93);
    u_mem.seed(seed);
    for (int warm = 0; warm < 8; warm++) void'(rand64());

    for (int slot = 0; slot < SLOTS; slot++) begin
      job_epoch[slot]   = epoch_t'(urand(256));
      worker_busy[slot] = 1'b0;
      kill_request[slot] = 1'b0;
      for (int epoch = 0; epoch < 256; epoch++) killed[slot][epoch] = 1'b0;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      write_cycle_hits[bank] = 0;
      same_cycle_hits[bank]  = 0;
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
      "joins":                test_joins();
      "interleave":           test_interleave();
      "hazard":               test_hazard();
      "spill":                test_spill();
      "chain_walk":           test_chain_walk();
      "filter":               test_filter();
      "log_scan":             test_log_scan();
      "all_equal":            test_all_equal();
      "chain_order":          test_chain_order();
      "build_rate":           test_build_rate();
      "kill_reset":           test_kill_reset();
      "gen_wrap":             test_gen_wrap();
      "throughput":           test_throughput();
      "ht_bank_write_cycle":  test_bank_write_cycle();
      "ht_same_cycle_hazard": test_same_cycle_hazard();
      "scan_kill_waiting":    test_scan_kill_waiting();
      "scan_empty":           test_scan_empty();
      "walk_floors":          test_walk_floors();
      "iso_walks":            test_iso_walks();
      "scan_shared":          test_scan_shared();
      "iso_walk_rate":        test_iso_walk_rate();
      "iso_window_rate":      test_iso_window_rate();
      "iso_sweep":            test_iso_sweep();
      "log_hold":             test_log_hold();
      "log_floors":           test_log_floors();
      "log_kill_held":        test_log_kill_held();
      "out_room":             test_out_room();
      "scan_marks":           test_scan_marks();
      "chain_bound":          test_chain_bound();
      default:                $fatal(1, "unknown test %s", test_name);
    endcase
    wait_workers();
    if (test_name inside {"spill", "chain_walk", "filter", "log_scan", "all_equal", "chain_order",
                          "build_rate", "walk_floors", "iso_walks", "iso_walk_rate",
                          "iso_window_rate", "log_hold", "log_floors", "log_kill_held",
                          "chain_bound", "scan_shared"} &&
        (u_mem.log_writes == 0 || u_mem.chain_reads == 0)) begin
      $fatal(1, "no chain was written or read");
    end

    wait_cycles(20);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_idle[slot]) $fatal(1, "slot %0d not idle at the end", slot);
    end
    if (jobs_run == 0) $fatal(1, "no job ran");
    $display("jobs: %0d, pairs checked: %0d, cycles: %0d", jobs_run, pairs_checked, cycle);
    $display("chain log: %0d bursts, %0d beats; chain reads: %0d; match writes: %0d",
             u_mem.log_writes, u_mem.log_write_beats, u_mem.chain_reads, u_mem.match_writes);
    $display("TEST PASSED");
    $finish;
  end

endmodule
