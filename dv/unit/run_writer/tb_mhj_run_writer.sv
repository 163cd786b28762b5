// =============================================================================
// tb_mhj_run_writer.sv : unit testbench of the run writer
// =============================================================================

module tb_mhj_run_writer #(
    parameter bit SMALL = 1'b0
);

  import mhj_pkg::*;
  import mhj_sort_pkg::*;

  localparam build_e BUILD = SMALL ? BUILD_SMALL : BUILD_LARGE;
  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int POOL_PAGES = scratch_pages(BUILD);
  localparam int RECS_PER_PAGE = PAGE_BYTES / REC_BYTES;
  localparam int DEFAULT_MAX_CYCLES = 4_000_000;

  typedef enum int {
    RUNS_GENERATOR,
    RUNS_MERGE,
    RUNS_TINY,
    RUNS_MIXED
  } run_mode_e;

  typedef struct {
    int        gap;
    rec_hdr_t  hdr;
    sort_rec_t rec[LANES];
  } tb_beat_t;

  typedef struct {
    int         gap;
    beat_hdr_t  hdr;
    norm_lane_t lane[LANES];
  } gen_beat_t;

  typedef struct {
    int unsigned due;
    logic [15:0] user;
    job_tag_t    tag;
  } tb_resp_t;

  typedef struct {
    mem_req_t req;
    int       beats;
  } tb_burst_t;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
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

  page_t                      scratch_base = 52'h0_0123_4560;
  logic                       cmd_valid = 1'b0;
  logic                       cmd_ready;
  run_cmd_t                   cmd = '0;
  logic                       rec_valid = 1'b0;
  logic                       rec_ready;
  rec_hdr_t                   rec_hdr = '0;
  sort_rec_t                  rec                            [LANES];
  logic                       draw_valid;
  logic                       draw_ready = 1'b0;
  slot_t                      draw_slot;
  list_t                      draw_list;
  page_idx_t                  draw_page = '0;
  logic                       wr_req_valid;
  logic                       wr_req_ready = 1'b0;
  mem_req_t                   wr_req;
  logic                       wr_data_valid;
  logic                       wr_data_ready = 1'b0;
  logic        [  AXI_DW-1:0] wr_data;
  logic        [AXI_DW/8-1:0] wr_strb;
  logic                       wr_resp_valid = 1'b0;
  logic                       wr_resp_err = 1'b0;
  logic        [        15:0] wr_resp_user = '0;
  logic                       done_valid;
  run_done_t                  done;
  slot_state_t                slot_state                     [SLOTS];
  logic        [   SLOTS-1:0] slot_clear = '0;
  logic        [   SLOTS-1:0] slot_idle;

  // The run generator can feed the writer, to check the two together.
  bit                         use_gen = 1'b0;
  logic                       gen_in_valid = 1'b0;
  logic                       gen_in_ready;
  beat_hdr_t                  gen_in_hdr = '0;
  norm_lane_t                 gen_in_lane                    [LANES];
  logic                       gen_out_valid;
  rec_hdr_t                   gen_out_hdr;
  sort_rec_t                  gen_out_rec                    [LANES];
  logic        [   SLOTS-1:0] gen_idle;
  logic                       dut_rec_valid;
  rec_hdr_t                   dut_rec_hdr;
  sort_rec_t                  dut_rec                        [LANES];

  mhj_run_gen #(
      .BUILD(BUILD)
  ) u_gen (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(gen_in_valid),
      .o_beat_ready(gen_in_ready),
      .i_beat_hdr  (gen_in_hdr),
      .i_beat_lane (gen_in_lane),
      .o_rec_valid (gen_out_valid),
      .i_rec_ready (rec_ready && use_gen),
      .o_rec_hdr   (gen_out_hdr),
      .o_rec       (gen_out_rec),
      .i_slot_state(slot_state),
      .i_slot_clear(slot_clear),
      .o_slot_idle (gen_idle)
  );

  always_comb begin
    dut_rec_valid = use_gen ? gen_out_valid : rec_valid;
    dut_rec_hdr   = use_gen ? gen_out_hdr : rec_hdr;
    for (int lane = 0; lane < LANES; lane++)
    dut_rec[lane] = use_gen ? gen_out_rec[lane] : rec[lane];
  end

  mhj_run_writer #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_scratch_base (scratch_base),
      .i_cmd_valid    (cmd_valid),
      .o_cmd_ready    (cmd_ready),
      .i_cmd          (cmd),
      .i_rec_valid    (dut_rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec_hdr      (dut_rec_hdr),
      .i_rec          (dut_rec),
      .o_draw_valid   (draw_valid),
      .i_draw_ready   (draw_ready),
      .o_draw_slot    (draw_slot),
      .o_draw_list    (draw_list),
      .i_draw_page    (draw_page),
      .o_wr_req_valid (wr_req_valid),
      .i_wr_req_ready (wr_req_ready),
      .o_wr_req       (wr_req),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(wr_data_ready),
      .o_wr_data      (wr_data),
      .o_wr_strb      (wr_strb),
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_err  (wr_resp_err),
      .i_wr_resp_user (wr_resp_user),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .i_slot_state   (slot_state),
      .i_slot_clear   (slot_clear),
      .o_slot_idle    (slot_idle)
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

  // ===========================================================================
  // Knobs and model state
  // ===========================================================================

  int           gap_pct = 0;
  int           req_stall_pct = 0;
  int           data_stall_pct = 0;
  int           draw_latency = 4;
  int           draw_min = 0;
  int           resp_min = 10;
  int           resp_max = 200;

  tb_beat_t     in_q               [         $];
  gen_beat_t    gen_q              [         $];
  int           gen_id = 0;
  job_tag_t     gen_tag;
  ctx_t         gen_ctx;
  list_t        gen_list;
  bit           gen_running = 1'b0;
  bit           gen_killed = 1'b0;
  bit           gen_done = 1'b0;
  sort_rec_t    gen_recs           [         $];
  int           gen_counts         [         $];
  page_idx_t    data_pages         [         $];
  page_idx_t    list_pages         [         $];
  int           page_gen           [page_idx_t];
  bit           page_is_list       [page_idx_t];
  int           page_ord           [page_idx_t];
  bit           page_used          [page_idx_t];
  byte unsigned mem                [longint];
  tb_burst_t    burst_q            [         $];
  tb_resp_t     resp_q             [         $];
  int           outstanding = 0;
  int           data_bursts = 0;
  int           list_bursts = 0;
  int           draw_delay = -1;
  int unsigned  first_in_cycle;
  int unsigned  last_in_cycle;

  function automatic bit tag_live(job_tag_t tag);
    return beat_live(slot_state[tag.slot], tag.epoch);
  endfunction

  function automatic page_idx_t fresh_page();
    page_idx_t page;
    do page = page_idx_t'(urand(POOL_PAGES)); while (page_used.exists(page));
    page_used[page] = 1'b1;
    return page;
  endfunction

  // ===========================================================================
  // Stimulus: runs of records as record beats
  // ===========================================================================

  function automatic int run_length(run_mode_e mode, int left);
    int length;
    case (mode)
      RUNS_GENERATOR: length = 16;
      RUNS_MERGE:     length = 1 + urand(3000);
      RUNS_TINY:      length = 1 + urand(6);
      default:        length = (urand(2) == 0) ? 1 + urand(40) : 1 + urand(700);
    endcase
    return (length < left) ? length : left;
  endfunction

  function automatic void make_generation(int records, run_mode_e mode, bit empty_end);
    int left;
    gen_recs.delete();
    gen_counts.delete();
    left = records;
    while (left > 0) begin
      int length;
      length = run_length(mode, left);
      gen_counts.push_back(length);
      left -= length;
    end
    foreach (gen_counts[run]) begin
      for (int first = 0; first < gen_counts[run]; first += LANES) begin
        tb_beat_t beat;
        beat.gap = (urand(100) < gap_pct) ? urand(5) : 0;
        beat.hdr = '0;
        beat.hdr.tag = gen_tag;
        for (int lane = 0; lane < LANES; lane++) begin
          beat.rec[lane] = {rand64(), rand64()};
          if (first + lane < gen_counts[run]) begin
            beat.hdr.mask[lane] = 1'b1;
            gen_recs.push_back(beat.rec[lane]);
          end
        end
        beat.hdr.run_last = first + LANES >= gen_counts[run];
        in_q.push_back(beat);
      end
    end
    if (empty_end || records == 0) begin
      tb_beat_t beat;
      beat.gap = 0;
      beat.hdr = '0;
      beat.hdr.tag = gen_tag;
      for (int lane = 0; lane < LANES; lane++) beat.rec[lane] = {rand64(), rand64()};
      in_q.push_back(beat);
    end
    in_q[in_q.size()-1].hdr.last = 1'b1;
  endfunction

  // Normalized rows for the run generator. Memory then holds each group of
  // 16 arrival-order records sorted, one run a group.
  function automatic void make_generator_input(int records);
    sort_rec_t group  [$];
    int        placed;
    gen_recs.delete();
    gen_counts.delete();
    placed = 0;
    while (placed < records || gen_q.size() == 0) begin
      gen_beat_t beat;
      beat.gap = (urand(100) < gap_pct) ? urand(5) : 0;
      beat.hdr = '{tag: gen_tag, kind: KIND_SORT, last: 1'b0};
      for (int lane = 0; lane < LANES; lane++) begin
        beat.lane[lane] = '0;
        beat.lane[lane].key = {rand64(), rand64()};
        beat.lane[lane].row = row_t'(rand64());
        if (placed < records && urand(4) != 0) begin
          beat.lane[lane].valid = 1'b1;
          group.push_back(sort_rec(beat.lane[lane].key, beat.lane[lane].row));
          placed++;
          if (group.size() == 16 || placed == records) begin
            group.sort();
            foreach (group[index]) gen_recs.push_back(group[index]);
            gen_counts.push_back(group.size());
            group.delete();
          end
        end
      end
      gen_q.push_back(beat);
    end
    if (urand(3) == 0) begin
      gen_beat_t beat;
      beat.gap = 0;
      beat.hdr = '{tag: gen_tag, kind: KIND_SORT, last: 1'b0};
      for (int lane = 0; lane < LANES; lane++) beat.lane[lane] = '0;
      gen_q.push_back(beat);
    end
    gen_q[gen_q.size()-1].hdr.last = 1'b1;
  endfunction

  // ===========================================================================
  // Drivers, sampled at the rising edge and driven at the falling edge
  // ===========================================================================

  bit in_fire;
  bit gen_fire;
  bit cmd_fire;
  bit draw_fire;
  bit req_fire;
  bit data_fire;

  always @(posedge clk) begin
    in_fire   = rst_n && dut_rec_valid && rec_ready;
    gen_fire  = rst_n && gen_in_valid && gen_in_ready;
    cmd_fire  = rst_n && cmd_valid && cmd_ready;
    draw_fire = rst_n && draw_valid && draw_ready;
    req_fire  = rst_n && wr_req_valid && wr_req_ready;
    data_fire = rst_n && wr_data_valid && wr_data_ready;
    if (!rst_n && (rec_ready || cmd_ready || draw_valid || wr_req_valid || wr_data_valid ||
                   done_valid)) begin
      $fatal(1, "port active in reset");
    end
    if (in_fire) begin
      if (first_in_cycle == 0) first_in_cycle = cycle;
      last_in_cycle = cycle;
    end
    if (draw_fire) take_draw();
    if (req_fire) take_request();
    if (data_fire) take_data();
    if (rst_n && wr_resp_valid && tag_live(gen_tag) && wr_resp_user[9:0] == gen_tag) outstanding--;
    if (rst_n && done_valid) take_done();
  end

  always @(negedge clk) begin
    if (in_fire && !use_gen) begin
      void'(in_q.pop_front());
      rec_valid = 1'b0;
    end
    if (gen_fire) begin
      void'(gen_q.pop_front());
      gen_in_valid = 1'b0;
    end
    if (!gen_in_valid && gen_q.size() != 0 && rst_n) begin
      if (gen_q[0].gap != 0) begin
        gen_q[0].gap--;
      end else begin
        gen_in_valid = 1'b1;
        gen_in_hdr   = gen_q[0].hdr;
        for (int lane = 0; lane < LANES; lane++) gen_in_lane[lane] = gen_q[0].lane[lane];
      end
    end
    if (!rec_valid && in_q.size() != 0 && rst_n) begin
      if (in_q[0].gap != 0) begin
        in_q[0].gap--;
      end else begin
        rec_valid = 1'b1;
        rec_hdr   = in_q[0].hdr;
        for (int lane = 0; lane < LANES; lane++) rec[lane] = in_q[0].rec[lane];
      end
    end
    if (cmd_fire) cmd_valid = 1'b0;

    // allocator
    if (draw_fire) begin
      draw_ready = 1'b0;
      draw_delay = -1;
    end
    if (draw_valid && !draw_ready) begin
      if (draw_delay < 0) draw_delay = draw_min + urand(draw_latency - draw_min + 1);
      if (draw_delay == 0) begin
        draw_ready = 1'b1;
        draw_page  = fresh_page();
      end else begin
        draw_delay--;
      end
    end

    // write port
    wr_req_ready  = urand(100) >= req_stall_pct;
    wr_data_ready = urand(100) >= data_stall_pct;
    wr_resp_valid = 1'b0;
    begin
      int pick;
      pick = -1;
      foreach (resp_q[index]) begin
        if (resp_q[index].due <= cycle && (pick < 0 || resp_q[index].due < resp_q[pick].due)) begin
          pick = index;
        end
      end
      if (pick >= 0) begin
        // The memory port drops responses of dead tags.
        if (tag_live(resp_q[pick].tag)) begin
          wr_resp_valid = 1'b1;
          wr_resp_user  = resp_q[pick].user;
          wr_resp_err   = 1'(rand64());
        end
        resp_q.delete(pick);
      end
    end
  end

  // ===========================================================================
  // Allocator and memory checks
  // ===========================================================================

  function automatic void take_draw();
    if (draw_slot != gen_tag.slot) $fatal(1, "draw for slot %0d", draw_slot);
    page_gen[draw_page] = gen_id;
    if (draw_list == gen_list) begin
      page_is_list[draw_page] = 1'b0;
      page_ord[draw_page] = data_pages.size();
      data_pages.push_back(draw_page);
    end else if (draw_list == list_t'(LIST_RUN_LIST)) begin
      page_is_list[draw_page] = 1'b1;
      page_ord[draw_page] = list_pages.size();
      list_pages.push_back(draw_page);
    end else begin
      $fatal(1, "draw on list %0d", draw_list);
    end
  endfunction

  function automatic page_idx_t addr_page(addr_t addr);
    return page_idx_t'((addr >> 12) - addr_t'(scratch_base));
  endfunction

  function automatic void take_request();
    page_idx_t page;
    if (!wr_req.scratch || wr_req.host) $fatal(1, "request not marked scratch");
    if (wr_req.tag != gen_tag || wr_req.ctx != gen_ctx) begin
      $fatal(1, "request tag %h ctx %0d, job %h ctx %0d", wr_req.tag, wr_req.ctx, gen_tag, gen_ctx);
    end
    if (wr_req.addr[$clog2(BEAT_BYTES)-1:0] != '0)
      $fatal(1, "address %h not beat aligned", wr_req.addr);
    if ((int'(wr_req.len) + 1) * BEAT_BYTES > MAX_WR_BYTES) $fatal(1, "burst over 1 KiB");
    if (int'(wr_req.addr[11:0]) + (int'(wr_req.len) + 1) * BEAT_BYTES > PAGE_BYTES) begin
      $fatal(1, "burst at %h len %0d crosses 4 KiB", wr_req.addr, wr_req.len);
    end
    page = addr_page(wr_req.addr);
    if ((wr_req.addr >> 12) < addr_t'(scratch_base) || !page_gen.exists(
            page
        ) || page_gen[page] != gen_id) begin
      $fatal(1, "write to page %0d not drawn for this generation", page);
    end
    if (page_is_list[page]) list_bursts++;
    else data_bursts++;
    burst_q.push_back('{req: wr_req, beats: 0});
  endfunction

  // Every strobed byte must lie inside the generation's records or entries.
  function automatic void take_data();
    addr_t     addr;
    page_idx_t page;
    longint    limit;
    longint    place;
    if (burst_q.size() == 0) $fatal(1, "write data without a request");
    addr  = burst_q[0].req.addr + addr_t'(burst_q[0].beats * BEAT_BYTES);
    page  = addr_page(addr);
    limit = page_is_list[page] ? 16 * gen_counts.size() : 16 * gen_recs.size();
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (wr_strb[index]) begin
        place = longint'(page_ord[page]) * PAGE_BYTES + longint'(addr[11:0]) + index;
        if (place >= limit)
          $fatal(1, "strobed byte %0d beyond the written stream (%0d)", place, limit);
        mem[longint'(addr)+index] = wr_data[8*index+:8];
      end
    end
    burst_q[0].beats++;
    if (burst_q[0].beats == int'(burst_q[0].req.len) + 1) begin
      resp_q.push_back('{due: cycle + resp_min + urand(resp_max - resp_min + 1),
                       user: burst_q[0].req.user, tag: burst_q[0].req.tag});
      outstanding++;
      void'(burst_q.pop_front());
    end
  endfunction

  function automatic logic [127:0] read16(addr_t addr);
    logic [127:0] value;
    for (int index = 0; index < 16; index++) begin
      if (!mem.exists(longint'(addr) + index)) $fatal(1, "byte %h never written", addr + index);
      value[8*index+:8] = mem[longint'(addr)+index];
    end
    return value;
  endfunction

  // ===========================================================================
  // Completion check: run list entries, records and page counts
  // ===========================================================================

  function automatic int ceil_div(int value, int unit);
    return (value + unit - 1) / unit;
  endfunction

  function automatic void take_done();
    int start;
    if (!gen_running || gen_killed) $fatal(1, "done with no generation running");
    if (done.tag != gen_tag) $fatal(1, "done tag %h", done.tag);
    if (outstanding != 0 || burst_q.size() != 0) begin
      $fatal(1, "done with %0d responses outstanding", outstanding);
    end
    if (done.runs != 32'(gen_counts.size()))
      $fatal(1, "done runs %0d, expected %0d", done.runs, gen_counts.size());
    if (done.records != 32'(gen_recs.size())) begin
      $fatal(1, "done records %0d, expected %0d", done.records, gen_recs.size());
    end
    if (data_pages.size() != ceil_div(gen_recs.size(), RECS_PER_PAGE)) begin
      $fatal(1, "%0d data pages drawn for %0d records", data_pages.size(), gen_recs.size());
    end
    if (list_pages.size() != ceil_div(gen_counts.size(), RECS_PER_PAGE)) begin
      $fatal(1, "%0d list pages drawn for %0d runs", list_pages.size(), gen_counts.size());
    end
    if (gen_counts.size() != 0 && done.list_page != list_pages[0]) begin
      $fatal(1, "done list page %0d, first drawn %0d", done.list_page, list_pages[0]);
    end
    if (data_bursts != ceil_div(16 * gen_recs.size(), MAX_WR_BYTES)) begin
      $fatal(1, "%0d data bursts for %0d bytes", data_bursts, 16 * gen_recs.size());
    end
    if (list_bursts != ceil_div(16 * gen_counts.size(), MAX_WR_BYTES)) begin
      $fatal(1, "%0d list bursts for %0d entries", list_bursts, gen_counts.size());
    end

    start = 0;
    foreach (gen_counts[run]) begin
      run_entry_t entry;
      addr_t      addr;
      addr = page_addr(scratch_base, list_pages[run/RECS_PER_PAGE]) +
          addr_t'(16 * (run % RECS_PER_PAGE));
      entry = run_entry_unpack(read16(addr));
      if (entry.page != 32'(data_pages[start/RECS_PER_PAGE]) ||
          entry.offset != 32'(16 * (start % RECS_PER_PAGE)) || entry.count != 32'(gen_counts[run])) begin
        $fatal(1, "run %0d entry page %0d offset %0d count %0d, expected %0d %0d %0d", run,
               entry.page, entry.offset, entry.count, data_pages[start/RECS_PER_PAGE],
               16 * (start % RECS_PER_PAGE), gen_counts[run]);
      end
      start += gen_counts[run];
    end
    foreach (gen_recs[index]) begin
      addr_t     addr;
      sort_rec_t value;
      addr = page_addr(scratch_base, data_pages[index/RECS_PER_PAGE]) +
          addr_t'(16 * (index % RECS_PER_PAGE));
      value = read16(addr);
      if (value != gen_recs[index]) begin
        $fatal(1, "record %0d reads %h, expected %h", index, value, gen_recs[index]);
      end
    end
    gen_done = 1'b1;
  endfunction

  // ===========================================================================
  // Test steps
  // ===========================================================================

  epoch_t epoch_next = 8'd1;

  task automatic reset_dut();
    rst_n = 1'b0;
    in_q.delete();
    rec_valid  = 1'b0;
    cmd_valid  = 1'b0;
    draw_ready = 1'b0;
    draw_delay = -1;
    burst_q.delete();
    resp_q.delete();
    for (int slot = 0; slot < SLOTS; slot++) slot_state[slot] = '0;
    gen_running = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic open_job(int slot);
    gen_tag = '{slot: slot_t'(slot), epoch: epoch_next};
    gen_ctx = ctx_t'(urand(num_ctx(BUILD)));
    epoch_next++;
    slot_state[slot] = '0;
    slot_state[slot].active = 1'b1;
    slot_state[slot].epoch = gen_tag.epoch;
    list_pages.delete();
    // The run generator takes liveness a cycle late, so a job's first beat
    // follows its commit by a cycle, as in the engine.
    @(negedge clk);
  endtask

  task automatic start_generation(int list, int records, run_mode_e mode, bit empty_end);
    gen_id++;
    gen_list = list_t'(list);
    gen_running = 1'b1;
    gen_killed = 1'b0;
    gen_done = 1'b0;
    data_pages.delete();
    list_pages.delete();
    data_bursts = 0;
    list_bursts = 0;
    outstanding = 0;
    first_in_cycle = 0;
    cmd = '{tag: gen_tag, ctx: gen_ctx, list: gen_list};
    cmd_valid = 1'b1;
    make_generation(records, mode, empty_end);
  endtask

  task automatic wait_generation();
    int unsigned start;
    start = cycle;
    while (!gen_done) begin
      @(negedge clk);
      if (cycle - start > 1_000_000) $fatal(1, "generation did not finish");
    end
    gen_running = 1'b0;
    @(negedge clk);
    if (!slot_idle[gen_tag.slot]) $fatal(1, "slot not idle after done");
  endtask

  task automatic run_generation(int list, int records, run_mode_e mode, bit empty_end);
    start_generation(list, records, mode, empty_end);
    wait_generation();
    $display("- generation %0d: %0d records in %0d runs, %0d + %0d pages, %0d + %0d bursts",
             gen_id, records, gen_counts.size(), data_pages.size(), list_pages.size(), data_bursts,
             list_bursts);
  endtask

  // A job of a few generations, alternating the two data lists.
  task automatic run_job(int generations, int max_records, run_mode_e mode);
    open_job(urand(SLOTS));
    for (int generation = 0; generation < generations; generation++) begin
      run_generation(generation % 2, urand(max_records + 1), mode, urand(4) == 0);
    end
  endtask

  task automatic run_kill();
    int slot;
    int wait_cycles;
    slot = urand(SLOTS);
    open_job(slot);
    start_generation(urand(2), 200 + urand(3000), RUNS_MIXED, 1'b0);
    wait_cycles = urand(1500);
    for (int step = 0; step < wait_cycles && !gen_done; step++) @(negedge clk);
    if (gen_done) begin
      $display("- generation finished before the kill");
      gen_running = 1'b0;
      return;
    end
    slot_state[slot].kill = 1'b1;
    slot_state[slot].kill_epoch = gen_tag.epoch;
    gen_killed = 1'b1;
    repeat (urand(10)) @(negedge clk);
    in_q.delete();
    rec_valid = 1'b0;
    begin
      int unsigned start;
      start = cycle;
      while (!slot_idle[slot] || burst_q.size() != 0) begin
        @(negedge clk);
        if (cycle - start > 2000) $fatal(1, "slot %0d not idle after kill", slot);
      end
    end
    slot_clear[slot] = 1'b1;
    @(negedge clk);
    slot_clear[slot] = 1'b0;
    slot_state[slot] = '0;
    gen_running = 1'b0;
    $display("- killed after %0d cycles", wait_cycles);
    open_job(slot);
    run_generation(0, 1 + urand(1200), RUNS_MIXED, 1'b0);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    longint seed;
    for (int lane = 0; lane < LANES; lane++) begin
      rec[lane] = '0;
      gen_in_lane[lane] = '0;
    end
    for (int slot = 0; slot < SLOTS; slot++) slot_state[slot] = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "generator";
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (seed * 64'hD6E8_FEB8_6659_FD93);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    scratch_base = page_t'(rand64() >> 20);
    reset_dut();

    case (test_name)
      "generator": begin
        int sizes[] = '{1, 16, 17, 1025, 256, 257, 4097, 3};
        gap_pct = 20;
        req_stall_pct = 20;
        data_stall_pct = 20;
        open_job(0);
        foreach (sizes[index])
        run_generation(index % 2, sizes[index], RUNS_GENERATOR, urand(3) == 0);
      end
      "merge": begin
        gap_pct = 10;
        req_stall_pct = 30;
        data_stall_pct = 10;
        resp_max = 400;
        run_job(4, 9000, RUNS_MERGE);
        run_job(3, 3000, RUNS_MIXED);
      end
      "tiny": begin
        gap_pct = 30;
        req_stall_pct = 10;
        data_stall_pct = 10;
        run_job(3, 2500, RUNS_TINY);
      end
      "empty": begin
        open_job(1 % SLOTS);
        run_generation(0, 0, RUNS_GENERATOR, 1'b1);
        run_generation(1, 16, RUNS_GENERATOR, 1'b1);
        run_generation(0, 4096, RUNS_GENERATOR, 1'b1);
        run_generation(1, 0, RUNS_GENERATOR, 1'b1);
      end
      "backpressure": begin
        gap_pct = 50;
        req_stall_pct = 70;
        data_stall_pct = 60;
        draw_latency = 40;
        resp_min = 50;
        resp_max = 400;
        run_job(3, 2000, RUNS_MIXED);
      end
      "from_generator": begin
        int sizes[] = '{1, 17, 1025, 0, 16, 300, 4096, 33};
        gap_pct = 20;
        req_stall_pct = 20;
        data_stall_pct = 20;
        use_gen = 1'b1;
        open_job(urand(SLOTS));
        foreach (sizes[index]) begin
          start_generation(index % 2, 0, RUNS_GENERATOR, 1'b0);
          in_q.delete();
          make_generator_input(sizes[index]);
          wait_generation();
          $display("- generation %0d from the run generator: %0d records in %0d runs", gen_id,
                   sizes[index], gen_counts.size());
          if (!(&gen_idle)) $fatal(1, "run generator not idle");
        end
      end
      "slow_draw": begin
        draw_min = 100;
        draw_latency = 400;
        resp_max = 50;
        run_job(3, 3000, RUNS_MIXED);
        run_job(2, 2000, RUNS_TINY);
      end
      "kill": begin
        gap_pct = 10;
        req_stall_pct = 20;
        data_stall_pct = 20;
        draw_latency = 10;
        resp_max = 400;
        for (int index = 0; index < 10; index++) run_kill();
      end
      "reset": begin
        req_stall_pct = 20;
        open_job(0);
        start_generation(0, 3000, RUNS_MIXED, 1'b0);
        repeat (300 + urand(300)) @(negedge clk);
        reset_dut();
        open_job(0);
        run_generation(1, 700, RUNS_MIXED, 1'b0);
      end
      "throughput": begin
        real rate;
        draw_latency = 6;
        resp_min = 200;
        resp_max = 200;
        open_job(0);
        run_generation(0, 8192, RUNS_MERGE, 1'b0);
        rate = real'(8192) / real'(last_in_cycle - first_in_cycle + 1);
        $display("- input rate %0.2f records a cycle", rate);
        if (rate < 0.9 * LANES) $fatal(1, "input rate %0.2f below %0.2f", rate, 0.9 * LANES);
        run_generation(1, 4096, RUNS_GENERATOR, 1'b0);
        rate = real'(4096) / real'(last_in_cycle - first_in_cycle + 1);
        $display("- input rate %0.2f records a cycle with 16-record runs", rate);
        if (rate < 0.85 * LANES) $fatal(1, "input rate %0.2f below %0.2f", rate, 0.85 * LANES);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
