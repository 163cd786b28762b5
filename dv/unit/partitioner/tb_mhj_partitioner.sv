// =============================================================================
// tb_mhj_partitioner.sv : unit testbench of the radix partitioner
// =============================================================================

module tb_mhj_partitioner #(
    parameter bit SMALL = 1'b0
);

  import mhj_pkg::*;
  import mhj_part_pkg::*;

  localparam build_e BUILD = SMALL ? BUILD_SMALL : BUILD_LARGE;
  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int PARTS = num_partitions(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int POOL_PAGES = scratch_pages(BUILD);
  localparam int INFO_LATENCY = 2;
  localparam int DEFAULT_MAX_CYCLES = 4_000_000;

  typedef logic [8*PART_REC_BYTES-1:0] rec_t;

  typedef struct {
    int         gap;
    beat_hdr_t  hdr;
    norm_lane_t lane[LANES];
  } tb_beat_t;

  typedef struct {
    mem_req_t req;
    int       beats;
  } tb_burst_t;

  typedef struct {
    int unsigned due;
    logic [15:0] user;
    job_tag_t    tag;
  } tb_resp_t;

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

  page_t                      scratch_base = '0;
  logic                       cmd_valid = 1'b0;
  logic                       cmd_ready;
  part_cmd_t                  cmd = '0;
  logic                       beat_valid = 1'b0;
  logic                       beat_ready;
  beat_hdr_t                  beat_hdr = '0;
  norm_lane_t                 beat_lane              [LANES];
  logic                       done_valid;
  job_tag_t                   done_tag;
  logic                       info_valid = 1'b0;
  side_e                      info_side = SIDE_BUILD;
  logic        [         7:0] info_part = '0;
  logic                       info_out_valid;
  part_info_t                 info_out;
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
  slot_state_t                slot_state             [SLOTS];
  logic        [   SLOTS-1:0] slot_clear = '0;
  logic        [   SLOTS-1:0] slot_idle;

  mhj_partitioner #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_scratch_base (scratch_base),
      .i_cmd_valid    (cmd_valid),
      .o_cmd_ready    (cmd_ready),
      .i_cmd          (cmd),
      .i_beat_valid   (beat_valid),
      .o_beat_ready   (beat_ready),
      .i_beat_hdr     (beat_hdr),
      .i_beat_lane    (beat_lane),
      .o_done_valid   (done_valid),
      .o_done_tag     (done_tag),
      .i_info_valid   (info_valid),
      .i_info_side    (info_side),
      .i_info_part    (info_part),
      .o_info_valid   (info_out_valid),
      .o_info         (info_out),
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
      .i_slot_state   (slot_state),
      .i_slot_clear   (slot_clear),
      .o_slot_idle    (slot_idle)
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
  // Knobs and model state
  // ===========================================================================

  int                  gap_pct = 0;
  int                  lane_pct = 100;
  int                  req_stall_pct = 0;
  int                  data_stall_pct = 0;
  int                  draw_max = 3;
  int                  resp_min = 10;
  int                  resp_max = 100;
  int                  lookup_pct = 0;

  job_tag_t            job_tag;
  ctx_t                job_ctx;
  side_e               job_side;
  int                  job_fanout_log2;
  bit                  side_running = 1'b0;
  bit                  side_killed = 1'b0;
  bit                  side_done = 1'b0;

  tb_beat_t            in_q                  [         $];
  rec_t                model                 [         2] [] [$];
  int                  rows_sent;
  int                  page_list             [page_idx_t];
  job_tag_t            page_tag              [page_idx_t];
  bit                  page_used             [page_idx_t];
  int                  rec_pages_drawn;
  int                  index_pages_drawn;
  int                  draw_delay = -1;
  logic        [255:0] mem                   [longint];
  tb_burst_t           burst_q               [         $];
  tb_resp_t            resp_q                [         $];
  int                  outstanding = 0;
  int                  bursts_seen = 0;
  int                  index_writes_seen = 0;
  int unsigned         first_in_cycle;
  int unsigned         last_done_cycle;

  // lookups in flight, with the cycle their answer is due
  int unsigned         info_due_q            [         $];
  side_e               info_side_q           [         $];
  int                  info_part_q           [         $];
  bit                  info_early_q          [         $];
  part_info_t          info_got              [         2] [];
  int                  early_lookups = 0;

  function automatic bit tag_live(job_tag_t tag);
    return beat_live(slot_state[tag.slot], tag.epoch) && !slot_clear[tag.slot];
  endfunction

  function automatic page_idx_t fresh_page();
    page_idx_t page;
    do page = page_idx_t'(urand(POOL_PAGES)); while (page_used.exists(page));
    page_used[page] = 1'b1;
    return page;
  endfunction

  function automatic int fanout();
    return 1 << job_fanout_log2;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // hash whose top fan-out bits name the partition
  function automatic hash_t hash_for(int part);
    hash_t hash;
    hash = hash_t'(rand64());
    if (job_fanout_log2 != 0) begin
      hash = (hash >> job_fanout_log2) | (hash_t'(part) << (32 - job_fanout_log2));
    end
    return hash;
  endfunction

  function automatic norm_lane_t make_row(int part);
    norm_lane_t lane;
    lane.valid       = 1'b1;
    lane.never_match = urand(16) == 0;
    lane.row         = row_t'(rand64());
    lane.key         = {rand64(), rand64()};
    lane.hash        = hash_for(part);
    return lane;
  endfunction

  // Rows are spread over lanes with random holes. weights[p] is the share of
  // partition p; an empty list means uniform over the fan-out.
  function automatic void make_side(int rows, int weights[$], bit extra_empty);
    int           total;
    int           placed;
    tb_beat_t     beat;
    stream_kind_e kind;
    kind  = (job_side == SIDE_BUILD) ? KIND_PART_BUILD : KIND_PART_PROBE;
    total = 0;
    foreach (weights[index]) total += weights[index];
    model[job_side] = new[fanout()];
    placed = 0;
    while (placed < rows || in_q.size() == 0) begin
      beat.gap = (urand(100) < gap_pct) ? urand(6) : 0;
      beat.hdr = '{tag: job_tag, kind: kind, last: 1'b0};
      for (int lane = 0; lane < LANES; lane++) begin
        int part;
        if (total == 0) part = urand(fanout());
        else begin
          int pick;
          pick = urand(total);
          part = 0;
          while (pick >= weights[part]) begin
            pick -= weights[part];
            part++;
          end
        end
        beat.lane[lane] = make_row(part);
        if (placed < rows && urand(100) < lane_pct) begin
          model[job_side][part].push_back(part_rec_pack(beat.lane[lane]));
          placed++;
        end else begin
          beat.lane[lane].valid = 1'b0;
        end
      end
      in_q.push_back(beat);
    end
    if (extra_empty) begin
      beat.gap = 0;
      beat.hdr = '{tag: job_tag, kind: kind, last: 1'b0};
      for (int lane = 0; lane < LANES; lane++) begin
        beat.lane[lane] = make_row(0);
        beat.lane[lane].valid = 1'b0;
      end
      in_q.push_back(beat);
    end
    in_q[in_q.size()-1].hdr.last = 1'b1;
    rows_sent = rows;
  endfunction

  // ===========================================================================
  // Drivers, sampled at the rising edge and driven at the falling edge
  // ===========================================================================

  bit in_fire;
  bit cmd_fire;
  bit draw_fire;
  bit req_fire;
  bit data_fire;

  always @(posedge clk) begin
    in_fire   = rst_n && beat_valid && beat_ready;
    cmd_fire  = rst_n && cmd_valid && cmd_ready;
    draw_fire = rst_n && draw_valid && draw_ready;
    req_fire  = rst_n && wr_req_valid && wr_req_ready;
    data_fire = rst_n && wr_data_valid && wr_data_ready;
    if (!rst_n && (beat_ready || cmd_ready || draw_valid || wr_req_valid || wr_data_valid ||
                   done_valid || info_out_valid)) begin
      $fatal(1, "port active in reset");
    end
    if (in_fire && first_in_cycle == 0) first_in_cycle = cycle;
    if (draw_fire) take_draw();
    if (req_fire) take_request();
    if (data_fire) take_data();
    if (rst_n && wr_resp_valid && wr_resp_user[$bits(job_tag_t)-1:0] == job_tag) outstanding--;
    if (rst_n && done_valid) take_done();
    if (rst_n) check_info();
  end

  always @(negedge clk) begin
    if (in_fire) begin
      void'(in_q.pop_front());
      beat_valid = 1'b0;
    end
    if (!beat_valid && in_q.size() != 0 && rst_n) begin
      if (in_q[0].gap != 0) begin
        in_q[0].gap--;
      end else begin
        beat_valid = 1'b1;
        beat_hdr   = in_q[0].hdr;
        for (int lane = 0; lane < LANES; lane++) beat_lane[lane] = in_q[0].lane[lane];
      end
    end
    if (cmd_fire) cmd_valid = 1'b0;

    // allocator
    if (draw_fire) begin
      draw_ready = 1'b0;
      draw_delay = -1;
    end
    if (draw_valid && !draw_ready) begin
      if (draw_delay < 0) draw_delay = urand(draw_max + 1);
      if (draw_delay == 0) begin
        draw_ready = 1'b1;
        draw_page  = fresh_page();
      end else begin
        draw_delay--;
      end
    end

    // write port, responses in random order once due
    wr_req_ready  = urand(100) >= req_stall_pct;
    wr_data_ready = urand(100) >= data_stall_pct;
    wr_resp_valid = 1'b0;
    begin
      int due[$];
      foreach (resp_q[index]) if (resp_q[index].due <= cycle) due.push_back(index);
      if (due.size() != 0) begin
        int pick;
        pick = due[urand(due.size())];
        // The memory port drops responses of dead tags.
        if (tag_live(resp_q[pick].tag)) begin
          wr_resp_valid = 1'b1;
          wr_resp_user  = resp_q[pick].user;
          wr_resp_err   = urand(50) == 0;
        end
        resp_q.delete(pick);
      end
    end
  end

  // ===========================================================================
  // Allocator and memory checks
  // ===========================================================================

  function automatic void take_draw();
    if (draw_slot != job_tag.slot) $fatal(1, "draw for slot %0d", draw_slot);
    if (!side_running) $fatal(1, "draw with no side running");
    if (draw_list == list_t'(LIST_PART_REC)) rec_pages_drawn++;
    else if (draw_list == list_t'(LIST_PART_IDX)) index_pages_drawn++;
    else $fatal(1, "draw on list %0d", draw_list);
    page_list[draw_page] = int'(draw_list);
    page_tag[draw_page]  = job_tag;
  endfunction

  function automatic page_idx_t addr_page(addr_t addr);
    return page_idx_t'((addr >> 12) - addr_t'(scratch_base));
  endfunction

  function automatic void take_request();
    page_idx_t page;
    int        bytes;
    if (!wr_req.scratch || wr_req.host) $fatal(1, "request not marked scratch");
    if (wr_req.tag != job_tag || wr_req.ctx != job_ctx) begin
      $fatal(1, "request tag %h ctx %0d, job %h ctx %0d", wr_req.tag, wr_req.ctx, job_tag, job_ctx);
    end
    if (wr_req.addr[$clog2(BEAT_BYTES)-1:0] != '0)
      $fatal(1, "address %h not beat aligned", wr_req.addr);
    bytes = (int'(wr_req.len) + 1) * BEAT_BYTES;
    if (bytes > MAX_WR_BYTES) $fatal(1, "burst over 1 KiB");
    if (int'(wr_req.addr[11:0]) + bytes > PAGE_BYTES) begin
      $fatal(1, "burst at %h len %0d crosses 4 KiB", wr_req.addr, wr_req.len);
    end
    page = addr_page(wr_req.addr);
    if ((wr_req.addr >> 12) < addr_t'(scratch_base) || !page_tag.exists(
            page
        ) || page_tag[page] != job_tag) begin
      $fatal(1, "write to page %0d not drawn by the job", page);
    end
    if (page_list[page] == LIST_PART_REC) begin
      if (bytes > PART_BUF_BYTES || wr_req.addr[7:0] != '0)
        $fatal(1, "record burst at %h of %0d bytes", wr_req.addr, bytes);
      bursts_seen++;
    end else begin
      if (bytes != BEAT_BYTES) $fatal(1, "index write of %0d bytes", bytes);
      index_writes_seen++;
    end
    burst_q.push_back('{req: wr_req, beats: 0});
  endfunction

  function automatic void take_data();
    addr_t addr;
    bit    index_page;
    if (burst_q.size() == 0) $fatal(1, "write data without a request");
    addr = burst_q[0].req.addr + addr_t'(burst_q[0].beats * BEAT_BYTES);
    index_page = page_list[addr_page(addr)] == LIST_PART_IDX;
    if (index_page && $countones(wr_strb) != PART_IDX_BYTES)
      $fatal(1, "index write with strobes %h", wr_strb);
    for (int chunk = 0; chunk < BEAT_BYTES / 32; chunk++) begin
      longint         key;
      logic   [255:0] value;
      key   = longint'((addr >> 5) + addr_t'(chunk));
      value = mem.exists(key) ? mem[key] : '0;
      for (int index = 0; index < 32; index++) begin
        if (wr_strb[32*chunk+index]) value[8*index+:8] = wr_data[8*(32*chunk+index)+:8];
      end
      mem[key] = value;
    end
    burst_q[0].beats++;
    if (burst_q[0].beats == int'(burst_q[0].req.len) + 1) begin
      resp_q.push_back('{due: cycle + resp_min + urand(resp_max - resp_min + 1),
                       user: burst_q[0].req.user, tag: burst_q[0].req.tag});
      outstanding++;
      void'(burst_q.pop_front());
    end
  endfunction

  function automatic logic [255:0] read_chunk(addr_t addr);
    longint key;
    key = longint'(addr >> 5);
    if (!mem.exists(key)) $fatal(1, "bytes at %h never written", addr);
    return mem[key];
  endfunction

  function automatic logic [31:0] read_word(addr_t addr);
    logic [255:0] chunk;
    chunk = read_chunk(addr);
    return chunk[8*int'(addr[4:0])+:32];
  endfunction

  function automatic void take_done();
    if (!side_running || side_killed) $fatal(1, "done with no side running");
    if (done_tag != job_tag) $fatal(1, "done tag %h", done_tag);
    if (in_q.size() != 0) $fatal(1, "done before every beat was taken");
    if (outstanding != 0 || burst_q.size() != 0) begin
      $fatal(1, "done with %0d responses outstanding", outstanding);
    end
    last_done_cycle = cycle;
    side_done = 1'b1;
  endfunction

  // Answers come exactly INFO_LATENCY cycles after the lookup.
  function automatic void check_info();
    if (info_due_q.size() != 0 && info_due_q[0] == cycle) begin
      if (!info_out_valid) $fatal(1, "lookup answer missing");
      if (info_early_q[0]) begin
        if (info_out.records != 32'(model[info_side_q[0]][info_part_q[0]].size())) begin
          $fatal(1, "lookup of partition %0d during the probe side: %0d records, expected %0d",
                 info_part_q[0], info_out.records, model[info_side_q[0]][info_part_q[0]].size());
        end
        early_lookups++;
      end else begin
        info_got[info_side_q[0]][info_part_q[0]] = info_out;
      end
      void'(info_early_q.pop_front());
      void'(info_due_q.pop_front());
      void'(info_side_q.pop_front());
      void'(info_part_q.pop_front());
    end else if (info_out_valid) begin
      $fatal(1, "lookup answer with no lookup");
    end
  endfunction

  // ===========================================================================
  // Scratch image against the model
  // ===========================================================================

  function automatic int ceil_div(int value, int unit);
    return (value + unit - 1) / unit;
  endfunction

  // Records of one partition through its page index.
  function automatic void check_partition(side_e side, int part, part_info_t info,
                                          ref int rec_pages, ref int index_pages);
    rec_t      got        [         $];
    rec_t      want       [         $];
    int        pages;
    page_idx_t index_page;
    bit        seen       [page_idx_t];
    want = model[side][part];
    if (info.records != 32'(want.size())) begin
      $fatal(1, "side %0d partition %0d: %0d records, expected %0d", side, part, info.records,
             want.size());
    end
    if (want.size() == 0) return;
    pages = ceil_div(want.size(), PART_PAGE_RECS);
    rec_pages += pages;
    index_page = info.index_page;
    index_pages++;
    for (int page = 0; page < pages; page++) begin
      logic      [31:0] entry;
      page_idx_t        rec_page;
      int               slot;
      slot = page % PART_IDX_PAGES;
      if (page != 0 && slot == 0) begin
        entry = read_word(
            page_addr(scratch_base, index_page) + addr_t'(PART_IDX_PAGES * PART_IDX_BYTES));
        if (!entry[PART_IDX_VALID]) $fatal(1, "index link of partition %0d not valid", part);
        index_page = page_idx_t'(entry);
        index_pages++;
      end
      if (!page_list.exists(index_page) || page_list[index_page] != LIST_PART_IDX)
        $fatal(1, "index page %0d of partition %0d not an index page", index_page, part);
      entry = read_word(page_addr(scratch_base, index_page) + addr_t'(slot * PART_IDX_BYTES));
      rec_page = page_idx_t'(entry);
      if (entry[31:PAGE_IDX_W] != '0) $fatal(1, "index entry %h", entry);
      if (!page_list.exists(rec_page) || page_list[rec_page] != LIST_PART_REC)
        $fatal(1, "page %0d of partition %0d not a record page", rec_page, part);
      if (seen.exists(rec_page)) $fatal(1, "page %0d listed twice", rec_page);
      seen[rec_page] = 1'b1;
      for (
          int rec = 0; rec < PART_PAGE_RECS && page * PART_PAGE_RECS + rec < want.size(); rec++
      ) begin
        got.push_back(read_chunk(page_addr(scratch_base, rec_page) + addr_t'(32 * rec)));
      end
    end
    // a partition keeps its rows in arrival order
    foreach (want[index]) begin
      if (got[index] != want[index]) begin
        $fatal(1, "side %0d partition %0d: record %0d reads %h, expected %h", side, part, index,
               got[index], want[index]);
      end
    end
  endfunction

  // All lookups back to back, then every partition of the side is checked.
  task automatic check_side(side_e side);
    int rec_pages;
    int index_pages;
    int empty;
    int single;
    int multi_index;
    rec_pages = 0;
    index_pages = 0;
    empty = 0;
    single = 0;
    multi_index = 0;
    info_got[side] = new[fanout()];
    for (int part = 0; part < fanout(); part++) begin
      info_valid = 1'b1;
      info_side  = side;
      info_part  = 8'(part);
      info_due_q.push_back(cycle + INFO_LATENCY);
      info_side_q.push_back(side);
      info_part_q.push_back(part);
      info_early_q.push_back(1'b0);
      @(negedge clk);
    end
    info_valid = 1'b0;
    repeat (INFO_LATENCY + 1) @(negedge clk);
    for (int part = 0; part < fanout(); part++) begin
      int index_before;
      index_before = index_pages;
      check_partition(side, part, info_got[side][part], rec_pages, index_pages);
      if (model[side][part].size() == 0) empty++;
      if (model[side][part].size() == 1) single++;
      if (index_pages - index_before > 1) multi_index++;
    end
    $display("- side %0d: %0d partitions, %0d empty, %0d with one row, %0d over one index page",
             side, fanout(), empty, single, multi_index);
  endtask

  // ===========================================================================
  // Test steps
  // ===========================================================================

  epoch_t epoch_next = 8'd1;

  task automatic reset_dut();
    rst_n = 1'b0;
    in_q.delete();
    beat_valid = 1'b0;
    cmd_valid  = 1'b0;
    draw_ready = 1'b0;
    draw_delay = -1;
    info_valid = 1'b0;
    info_due_q.delete();
    info_side_q.delete();
    info_part_q.delete();
    info_early_q.delete();
    burst_q.delete();
    resp_q.delete();
    for (int slot = 0; slot < SLOTS; slot++) slot_state[slot] = '0;
    side_running = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic open_job(int slot, int fanout_log2);
    job_tag = '{slot: slot_t'(slot), epoch: epoch_next};
    job_ctx = ctx_t'(urand(num_ctx(BUILD)));
    job_fanout_log2 = fanout_log2;
    epoch_next++;
    slot_state[slot] = '0;
    slot_state[slot].active = 1'b1;
    slot_state[slot].epoch = job_tag.epoch;
    // the design takes liveness one cycle late, as the engine allows
    @(negedge clk);
  endtask

  task automatic close_job();
    slot_clear[job_tag.slot] = 1'b1;
    @(negedge clk);
    slot_clear[job_tag.slot] = 1'b0;
    slot_state[job_tag.slot] = '0;
  endtask

  task automatic start_side(side_e side, int rows, int weights[$], bit extra_empty);
    job_side = side;
    side_running = 1'b1;
    side_killed = 1'b0;
    side_done = 1'b0;
    rec_pages_drawn = 0;
    index_pages_drawn = 0;
    bursts_seen = 0;
    index_writes_seen = 0;
    outstanding = 0;
    first_in_cycle = 0;
    cmd = '{tag: job_tag, ctx: job_ctx, side: side, fanout_log2: 4'(job_fanout_log2)};
    cmd_valid = 1'b1;
    make_side(rows, weights, extra_empty);
  endtask

  // Draws must match the pages the records need, no more.
  task automatic wait_side();
    int unsigned start;
    int          want_rec;
    int          want_index;
    start = cycle;
    while (!side_done) begin
      @(negedge clk);
      if (cycle - start > max_cycles) $fatal(1, "side did not finish");
    end
    side_running = 1'b0;
    @(negedge clk);
    if (!slot_idle[job_tag.slot]) $fatal(1, "slot not idle after done");
    want_rec   = 0;
    want_index = 0;
    for (int part = 0; part < fanout(); part++) begin
      int pages;
      pages = ceil_div(model[job_side][part].size(), PART_PAGE_RECS);
      want_rec += pages;
      want_index += ceil_div(pages, PART_IDX_PAGES);
    end
    if (rec_pages_drawn != want_rec || index_pages_drawn != want_index) begin
      $fatal(1, "drew %0d record and %0d index pages, expected %0d and %0d", rec_pages_drawn,
             index_pages_drawn, want_rec, want_index);
    end
  endtask

  task automatic run_side(side_e side, int rows, int weights[$]);
    real rate;
    real spill;
    start_side(side, rows, weights, urand(4) == 0);
    wait_side();
    rate  = real'(rows) / real'(last_done_cycle - first_in_cycle + 1);
    spill = real'(bursts_seen * PART_BUF_BYTES) / real'(last_done_cycle - first_in_cycle + 1);
    $display(
        "- side %0d: %0d rows, %0d bursts, %0d index writes, %0.2f rows a cycle, %0.1f B a cycle",
        side, rows, bursts_seen, index_writes_seen, rate, spill);
  endtask

  // Both sides of a job, then every partition of both sides.
  task automatic run_job(int fanout_log2, int build_rows, int probe_rows, int weights[$]);
    open_job(urand(SLOTS), fanout_log2);
    run_side(SIDE_BUILD, build_rows, weights);
    early_lookups = 0;
    fork
      run_side(SIDE_PROBE, probe_rows, weights);
      lookups_while_running();
    join
    if (early_lookups != 0) $display("- %0d lookups answered during the probe side", early_lookups);
    check_side(SIDE_BUILD);
    check_side(SIDE_PROBE);
    close_job();
  endtask

  // Lookups of the finished build side, while the probe side runs
  task automatic lookups_while_running();
    while (side_running) begin
      @(negedge clk);
      if (side_running && urand(100) < lookup_pct) begin
        info_valid = 1'b1;
        info_side  = SIDE_BUILD;
        info_part  = 8'(urand(fanout()));
        info_due_q.push_back(cycle + INFO_LATENCY);
        info_side_q.push_back(SIDE_BUILD);
        info_part_q.push_back(int'(info_part));
        info_early_q.push_back(1'b1);
      end else begin
        info_valid = 1'b0;
      end
    end
    info_valid = 1'b0;
    repeat (INFO_LATENCY + 1) @(negedge clk);
  endtask

  task automatic wait_idle(int slot, int limit);
    int unsigned start;
    start = cycle;
    while (!slot_idle[slot] || burst_q.size() != 0) begin
      @(negedge clk);
      if (cycle - start > limit) $fatal(1, "slot %0d not idle", slot);
    end
  endtask

  // Kill a side with writes in flight, then run a whole job on the slot.
  task automatic run_kill(bit by_clear);
    int slot;
    int wait_cycles;
    int weights[$];
    slot = urand(SLOTS);
    open_job(slot, 2 + urand(4));
    start_side(urand(2) ? SIDE_BUILD : SIDE_PROBE, 2000 + urand(6000), weights, 1'b0);
    wait_cycles = 200 + urand(2000);
    for (int step = 0; step < wait_cycles && !side_done; step++) @(negedge clk);
    if (side_done) begin
      $display("- side finished before the kill");
      side_running = 1'b0;
      close_job();
      return;
    end
    if (outstanding == 0 && burst_q.size() == 0) $display("- kill with no write in flight");
    if (by_clear) begin
      slot_clear[slot] = 1'b1;
    end else begin
      slot_state[slot].kill = 1'b1;
      slot_state[slot].kill_epoch = job_tag.epoch;
    end
    side_killed = 1'b1;
    @(negedge clk);
    slot_clear[slot] = 1'b0;
    repeat (urand(4)) @(negedge clk);
    in_q.delete();
    beat_valid = 1'b0;
    wait_idle(slot, 2000);
    if (draw_valid) $fatal(1, "draw raised after idle");
    if (by_clear)
      $display("- cleared after %0d cycles, %0d responses outstanding", wait_cycles, outstanding);
    else $display("- killed after %0d cycles, %0d responses outstanding", wait_cycles, outstanding);
    close_job();
    side_running = 1'b0;
    run_job(2 + urand(5), urand(3000), urand(3000), weights);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    longint seed;
    int     none [$];
    for (int lane = 0; lane < LANES; lane++) beat_lane[lane] = '0;
    for (int slot = 0; slot < SLOTS; slot++) slot_state[slot] = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fanout16";
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (seed * 64'hD6E8_FEB8_6659_FD93);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    scratch_base = page_t'(rand64() >> 20);
    reset_dut();

    case (test_name)
      "fanout2": begin
        gap_pct  = 10;
        lane_pct = 80;
        run_job(1, 5000 + urand(3000), 3000 + urand(3000), none);
        run_job(1, 0, 1, none);
      end
      "fanout16": begin
        gap_pct = 10;
        lane_pct = 70;
        lookup_pct = 50;
        run_job(4, 8000 + urand(4000), 6000 + urand(4000), none);
        run_job(4, 17, 0, none);
      end
      "fanout_max": begin
        gap_pct  = 5;
        lane_pct = 90;
        run_job($clog2(PARTS), 4 * PARTS * 16 + urand(2000), 300, none);
        run_job($clog2(PARTS), PARTS / 2, 3 * PARTS, none);
      end
      "sparse": begin
        // one row, page edges and empty partitions
        int weights[$];
        weights = '{0, 0, 0, 1, 0, 129, 0, 0, 128, 0, 0, 127, 0, 0, 0, 257};
        run_job(4, 642, 642, weights);
        weights = '{1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
        run_job(4, 1, 7, weights);
        run_job(4, 8, 9, weights);
      end
      "index_pages": begin
        // one partition of over 1,023 pages, so it needs a second index page
        int weights[$];
        weights  = '{1, 400};
        lane_pct = 100;
        resp_max = 60;
        open_job(0, 1);
        run_side(SIDE_BUILD, PART_IDX_PAGES * PART_PAGE_RECS + 600, weights);
        run_side(SIDE_PROBE, 300, weights);
        check_side(SIDE_BUILD);
        check_side(SIDE_PROBE);
        close_job();
      end
      "latency": begin
        gap_pct = 20;
        lane_pct = 60;
        req_stall_pct = 40;
        data_stall_pct = 30;
        draw_max = 30;
        resp_min = 50;
        resp_max = 400;
        lookup_pct = 30;
        run_job(3, 6000, 4000, none);
        run_job($clog2(PARTS), 3000, 3000, none);
      end
      "kill": begin
        gap_pct = 10;
        req_stall_pct = 20;
        data_stall_pct = 20;
        draw_max = 8;
        resp_min = 100;
        resp_max = 400;
        for (int index = 0; index < 6; index++) run_kill(1'b0);
      end
      "clear": begin
        req_stall_pct = 10;
        resp_min = 100;
        resp_max = 300;
        for (int index = 0; index < 4; index++) run_kill(1'b1);
      end
      "reset": begin
        req_stall_pct = 20;
        resp_min = 50;
        resp_max = 200;
        open_job(0, 4);
        start_side(SIDE_BUILD, 6000, none, 1'b0);
        repeat (300 + urand(600)) @(negedge clk);
        reset_dut();
        // the command is offered in the first cycle out of reset
        run_job(4, 2000, 2000, none);
      end
      "throughput": begin
        resp_min = 200;
        resp_max = 200;
        draw_max = 2;
        run_job(4, 32768, 8192, none);
        run_job($clog2(PARTS), 32768, 8192, none);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
