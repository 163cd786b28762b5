// =============================================================================
// tb_mhj_part_reader.sv : unit test of the partition reader
// =============================================================================

module tb_mhj_part_reader
  import mhj_pkg::*;
  import mhj_part_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_RECS = BEAT_BYTES / 32;
  localparam int POOL_PAGES = scratch_pages(BUILD);
  localparam int CREDITS = mhj_mem_port_pkg::rd_credit(BUILD, RD_PART);
  localparam page_t SCRATCH_BASE = 52'h2_0000;
  localparam int TEST_SLOT = 1;
  localparam int REC_BYTES = 32;
  localparam int PAGE_RECS = 128;
  localparam int INDEX_PAGES = 1023;
  // the port shows a picked beat three cycles later, as the reorder buffer does
  localparam int SHOW_DELAY = 3;
  // rows a cycle the reader must reach: memory gives one beat a cycle
  localparam real STREAM_TARGET = 0.9 * BEAT_RECS;
  localparam real DRAIN_TARGET = 0.9 * LANES;

  typedef struct {
    mem_req_t req;
    int       ready_cycle;
    int       sent;
    int       err_beat;
    logic     refused;
  } pending_t;

  typedef struct {
    int                    due;
    logic                  show;
    logic [AXI_DW-1:0]     data;
    logic                  err;
    logic                  last;
    logic [MEM_USER_W-1:0] user;
    logic [RD_BEAT_W-1:0]  beat;
  } shown_t;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    cycle = 0;
  int    max_cycles = 2_000_000;
  string test_name;
  int    errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  /* verilator lint_off MULTIDRIVEN */  // tasks raise it, the hand-over edge drops it
  logic                            cmd_valid;
  /* verilator lint_on MULTIDRIVEN */
  logic                            cmd_ready;
  part_read_cmd_t                  cmd;
  logic                            rd_req_valid;
  logic                            rd_req_ready;
  mem_req_t                        rd_req;
  logic                            rd_valid;
  logic           [    AXI_DW-1:0] rd_data;
  logic                            rd_err;
  logic                            rd_last;
  logic           [MEM_USER_W-1:0] rd_user;
  logic           [ RD_BEAT_W-1:0] rd_beat;
  logic                            beat_valid;
  logic                            beat_ready;
  beat_hdr_t                       beat_hdr;
  norm_lane_t                      beat_lane    [LANES];
  slot_state_t                     slot_state   [SLOTS];
  logic           [     SLOTS-1:0] slot_clear;
  logic           [     SLOTS-1:0] slot_idle;

  mhj_part_reader #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .i_scratch_base(SCRATCH_BASE),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req      (rd_req),
      .i_rd_valid    (rd_valid),
      .i_rd_data     (rd_data),
      .i_rd_err      (rd_err),
      .i_rd_last     (rd_last),
      .i_rd_user     (rd_user),
      .i_rd_beat     (rd_beat),
      .o_beat_valid  (beat_valid),
      .i_beat_ready  (beat_ready),
      .o_beat_hdr    (beat_hdr),
      .o_beat_lane   (beat_lane),
      .i_slot_state  (slot_state),
      .i_slot_clear  (slot_clear),
      .o_slot_idle   (slot_idle)
  );

  // The command is dropped by the edge that hands it over.
  int cmd_takes = 0;
  int take_edge = -1;
  int edges_out_of_reset = 0;
  int ready_in_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      edges_out_of_reset = 0;
      if (cmd_ready) ready_in_reset++;
    end else begin
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
        cmd_takes++;
        take_edge = edges_out_of_reset;
      end
      edges_out_of_reset++;
    end
  end

  // ===========================================================================
  // Scratch image of one partition
  // ===========================================================================

  // Records follow the documented layout: key byte 0 first, row id and hash
  // little-endian, flag byte with never-match in bit 0. Reserved bytes carry
  // junk, which the reader must ignore.
  logic         [AXI_DW-1:0] mem       [longint];
  int                        beat_reads[longint];
  int                        owned_page[int];
  norm_lane_t                expected  [$];
  job_tag_t                  job_tag;
  ctx_t                      job_ctx;
  stream_kind_e              job_kind;

  function automatic longint page_byte(int page);
    return longint'(SCRATCH_BASE + page_t'(page)) << 12;
  endfunction

  function automatic longint beat_of(longint byte_addr);
    return byte_addr - (byte_addr % BEAT_BYTES);
  endfunction

  function automatic void write_bytes(longint byte_addr, logic [255:0] value, int bytes);
    for (int index = 0; index < bytes; index++) begin
      longint addr;
      addr = byte_addr + longint'(index);
      if (!mem.exists(beat_of(addr))) mem[beat_of(addr)] = {AXI_DW / 32{$urandom}};
      mem[beat_of(addr)][8*int'(addr%BEAT_BYTES)+:8] = value[8*index+:8];
    end
  endfunction

  function automatic logic [255:0] encode_rec(norm_lane_t lane, logic junk);
    logic [255:0] raw;
    raw = junk ? {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom}
               : '0;
    for (int key_byte = 0; key_byte < 16; key_byte++) begin
      raw[8*key_byte+:8] = lane.key[127-8*key_byte-:8];
    end
    raw[8*16+:32] = lane.row;
    raw[8*20+:32] = lane.hash;
    raw[8*24]     = lane.never_match;
    return raw;
  endfunction

  function automatic norm_lane_t random_lane();
    norm_lane_t lane;
    lane.valid       = 1'b1;
    lane.never_match = ($urandom_range(7) == 0);
    lane.row         = $urandom;
    lane.key         = {$urandom, $urandom, $urandom, $urandom};
    lane.hash        = $urandom;
    return lane;
  endfunction

  function automatic void need_beat(longint byte_addr);
    beat_reads[beat_of(byte_addr)] = 0;
  endfunction

  // Record pages and index pages are drawn at random from the whole pool.
  task automatic build_partition(input int records, input logic junk, output part_info_t info);
    int page_pick[int];
    int rec_pages[$];
    int idx_pages[$];
    int pages;
    int index_count;

    mem.delete();
    beat_reads.delete();
    owned_page.delete();
    expected.delete();

    pages       = (records + PAGE_RECS - 1) / PAGE_RECS;
    index_count = (pages + INDEX_PAGES - 1) / INDEX_PAGES;
    while (page_pick.size() < pages + index_count) begin
      int page;
      page = $urandom_range(POOL_PAGES - 1);
      if (!page_pick.exists(page)) begin
        page_pick[page] = 1;
        if (rec_pages.size() < pages) rec_pages.push_back(page);
        else idx_pages.push_back(page);
      end
    end
    foreach (rec_pages[index]) owned_page[rec_pages[index]] = 1;
    foreach (idx_pages[index]) owned_page[idx_pages[index]] = 1;

    for (int rec = 0; rec < records; rec++) begin
      norm_lane_t lane;
      longint     addr;
      lane = random_lane();
      expected.push_back(lane);
      addr = page_byte(rec_pages[rec/PAGE_RECS]) + longint'((rec % PAGE_RECS) * REC_BYTES);
      write_bytes(addr, encode_rec(lane, junk), REC_BYTES);
      need_beat(addr);
    end
    // the rest of the last page holds stale records
    if (records % PAGE_RECS != 0) begin
      for (int rec = records % PAGE_RECS; rec < PAGE_RECS; rec++) begin
        write_bytes(page_byte(rec_pages[pages-1]) + longint'(rec * REC_BYTES), encode_rec(
                    random_lane(), 1'b1), REC_BYTES);
      end
    end

    for (int index_page = 0; index_page < index_count; index_page++) begin
      for (int entry = 0; entry < INDEX_PAGES + 1; entry++) begin
        int            page_number;
        logic   [31:0] value;
        longint        addr;
        page_number = index_page * INDEX_PAGES + entry;
        addr = page_byte(idx_pages[index_page]) + longint'(4 * entry);
        value = $urandom & 32'h7FFF_FFFF;
        if (entry < INDEX_PAGES && page_number < pages) begin
          value = 32'(rec_pages[page_number]);
          need_beat(addr);
        end else if (entry == INDEX_PAGES && index_page + 1 < index_count) begin
          value = 32'(idx_pages[index_page+1]) | (32'd1 << PART_IDX_VALID);
          need_beat(addr);
        end
        write_bytes(addr, 256'(value), 4);
      end
    end

    info.records = 32'(records);
    info.index_page = (index_count != 0) ? page_idx_t'(idx_pages[0]) :
        page_idx_t'($urandom_range(POOL_PAGES - 1));
  endtask

  // ===========================================================================
  // Memory port model: request order, credits, kill discard
  // ===========================================================================

  pending_t pending             [$];
  shown_t   shown               [$];
  int       min_latency = 50;
  int       max_latency = 400;
  int       fixed_latency = 0;
  int       ready_percent = 100;
  int       gap_percent = 0;
  int       reads_taken = 0;
  int       credits_used = 0;
  int       err_at_read = -1;
  int       err_beat_pick = 0;
  logic     err_refuse = 1'b0;
  int       err_cycle = -1;
  logic     check_reads = 1'b1;

  function automatic logic tag_dead(job_tag_t tag);
    slot_state_t state;
    state = slot_state[tag.slot];
    return !mhj_mem_port_pkg::tag_live(state, tag.epoch);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      shown.delete();
      credits_used = 0;
      rd_req_ready <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        pending_t entry;
        int       latency;
        latency = fixed_latency != 0 ? fixed_latency : $urandom_range(max_latency, min_latency);
        entry.req = rd_req;
        entry.ready_cycle = cycle + latency;
        entry.sent = 0;
        entry.refused = 1'b0;
        entry.err_beat = -1;
        if (reads_taken == err_at_read) begin
          entry.refused  = err_refuse;
          entry.err_beat = err_refuse ? 0 : err_beat_pick % (int'(rd_req.len) + 1);
        end
        if (!rd_req.scratch || rd_req.host) begin
          $display("cycle %0d: read not marked scratch", cycle);
          errors++;
        end
        if (rd_req.tag != job_tag || rd_req.ctx != job_ctx) begin
          $display("cycle %0d: read with tag %h ctx %0d", cycle, rd_req.tag, rd_req.ctx);
          errors++;
        end
        if ((rd_req.addr % BEAT_BYTES) != 0 || int'(rd_req.len) + 1 > 1024 / BEAT_BYTES
            || (rd_req.addr >> 12) != ((rd_req.addr + (rd_req.len + 1) * BEAT_BYTES - 1) >> 12)) begin
          $display("cycle %0d: bad read at %h len %0d", cycle, rd_req.addr, rd_req.len);
          errors++;
        end
        if (check_reads && !tag_dead(rd_req.tag)) begin
          for (int beat = 0; beat <= int'(rd_req.len); beat++) begin
            longint addr;
            addr = longint'(rd_req.addr) + longint'(beat * BEAT_BYTES);
            if (!beat_reads.exists(addr)) begin
              if (errors < 20) $display("cycle %0d: read of unneeded beat %h", cycle, addr);
              errors++;
            end else begin
              beat_reads[addr]++;
            end
          end
          if (!owned_page.exists(int'((rd_req.addr >> 12) - longint'(SCRATCH_BASE)))) begin
            $display("cycle %0d: read of a page the partition does not hold", cycle);
            errors++;
          end
        end
        pending.push_back(entry);
        reads_taken++;
        credits_used++;
      end
      rd_req_ready <= ($urandom_range(99) < ready_percent) && credits_used < CREDITS;

      // The head request sends one beat a cycle once its latency is over.
      if (pending.size() != 0 && pending[0].ready_cycle <= cycle && $urandom_range(
              99
          ) >= gap_percent) begin
        shown_t beat;
        longint addr;
        addr = longint'(pending[0].req.addr) + longint'(pending[0].sent * BEAT_BYTES);
        beat.due = cycle + SHOW_DELAY;
        beat.show = !tag_dead(pending[0].req.tag);
        beat.last = pending[0].sent == int'(pending[0].req.len);
        if (beat.show || beat.last) begin
          beat.data = pending[0].refused ? '0 : (mem.exists(addr) ? mem[addr] : '1);
          beat.err  = pending[0].refused || pending[0].sent == pending[0].err_beat;
          beat.user = pending[0].req.user;
          beat.beat = RD_BEAT_W'(pending[0].sent);
          if (beat.show && beat.err && err_cycle < 0) err_cycle = cycle + SHOW_DELAY;
          shown.push_back(beat);
        end
        pending[0].sent++;
        if (pending[0].sent == int'(pending[0].req.len) + 1) void'(pending.pop_front());
      end
    end
  end

  // A credit returns with the last beat of its read, shown or not.
  always @(posedge clk) begin
    rd_valid <= 1'b0;
    if (rst_n && shown.size() != 0 && shown[0].due <= cycle) begin
      shown_t beat;
      beat = shown.pop_front();
      if (beat.last) credits_used--;
      rd_valid <= beat.show;
      rd_data  <= beat.data;
      rd_err   <= beat.err;
      rd_last  <= beat.last;
      rd_user  <= beat.user;
      rd_beat  <= beat.beat;
    end
  end

  // ===========================================================================
  // Output checker
  // ===========================================================================

  int   out_ready_percent = 100;
  logic out_hold = 1'b0;
  int   out_index;
  int   out_beats;
  int   last_count;
  int   beats_after_err;
  int   first_cycle;
  int   last_cycle;

  always @(posedge clk) begin
    beat_ready <= !out_hold && ($urandom_range(99) < out_ready_percent);
    if (rst_n && beat_valid && beat_ready) begin
      int count;
      count = 0;
      if (out_beats == 0) first_cycle = cycle;
      last_cycle = cycle;
      out_beats++;
      if (err_cycle >= 0 && cycle > err_cycle) beats_after_err++;
      for (int lane = 0; lane < LANES; lane++) begin
        if (beat_lane[lane].valid) begin
          if (lane != count) begin
            $display("cycle %0d: lanes not filled from lane 0", cycle);
            errors++;
          end
          count++;
        end
      end
      if (beat_hdr.tag != job_tag || beat_hdr.kind != job_kind) begin
        $display("cycle %0d: beat with tag %h kind %0d", cycle, beat_hdr.tag, beat_hdr.kind);
        errors++;
      end
      for (int lane = 0; lane < count; lane++) begin
        if (out_index >= expected.size()) begin
          if (errors < 20) $display("cycle %0d: extra record", cycle);
          errors++;
        end else if (beat_lane[lane].key != expected[out_index].key
                     || beat_lane[lane].row != expected[out_index].row
                     || beat_lane[lane].hash != expected[out_index].hash
                     || beat_lane[lane].never_match != expected[out_index].never_match) begin
          if (errors < 20) begin
            $display("cycle %0d: record %0d got row %h key %h, expected row %h key %h", cycle,
                     out_index, beat_lane[lane].row, beat_lane[lane].key, expected[out_index].row,
                     expected[out_index].key);
          end
          errors++;
        end
        out_index++;
      end
      if (count == 0 && !(beat_hdr.last && expected.size() == 0)) begin
        $display("cycle %0d: beat without records", cycle);
        errors++;
      end
      if (beat_hdr.last != (out_index == expected.size() && (count != 0 || expected.size() == 0))) begin
        $display("cycle %0d: last %b after %0d of %0d records", cycle, beat_hdr.last, out_index,
                 expected.size());
        errors++;
      end
      if (beat_hdr.last) last_count++;
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic set_slot(input int slot, input epoch_t epoch);
    slot_state[slot]        = '0;
    slot_state[slot].active = 1'b1;
    slot_state[slot].epoch  = epoch;
  endtask

  task automatic reset_dut();
    rst_n      = 1'b0;
    cmd_valid  = 1'b0;
    slot_clear = '0;
    for (int slot = 0; slot < SLOTS; slot++) set_slot(slot, epoch_t'(slot + 1));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start(input int slot, input int records, input logic junk);
    part_info_t info;
    int         takes;
    build_partition(records, junk, info);
    job_tag         = '{slot: slot_t'(slot), epoch: slot_state[slot].epoch};
    job_ctx         = ctx_t'($urandom_range(num_ctx(BUILD) - 1));
    job_kind        = $urandom_range(1) ? KIND_PROBE : KIND_BUILD;
    out_index       = 0;
    out_beats       = 0;
    last_count      = 0;
    beats_after_err = 0;
    reads_taken     = 0;
    err_cycle       = -1;
    @(posedge clk);
    cmd.tag   <= job_tag;
    cmd.ctx   <= job_ctx;
    cmd.kind  <= job_kind;
    cmd.info  <= info;
    cmd_valid <= 1'b1;
    takes = cmd_takes;
    wait (cmd_takes != takes);
  endtask

  task automatic wait_last(input int limit);
    int start_cycle;
    start_cycle = cycle;
    while (last_count == 0) begin
      @(posedge clk);
      if (cycle - start_cycle > limit) begin
        $display("no last beat after %0d cycles: %0d of %0d records", limit, out_index,
                 expected.size());
        errors++;
        return;
      end
    end
    repeat (4) @(posedge clk);
    if (out_index != expected.size() || last_count != 1) begin
      $display("%0d of %0d records, %0d last beats", out_index, expected.size(), last_count);
      errors++;
    end
    if (slot_idle != '1 || !cmd_ready) begin
      $display("reader not idle after the last beat");
      errors++;
    end
    if (check_reads) begin
      foreach (beat_reads[addr]) begin
        if (beat_reads[addr] != 1) begin
          if (errors < 20) $display("beat %h read %0d times", addr, beat_reads[addr]);
          errors++;
        end
      end
    end
  endtask

  task automatic run_partition(input int records, input int slot = TEST_SLOT);
    start(slot, records, 1'b1);
    wait_last(40 * records + 20_000);
    if (records == 0 && reads_taken != 0) begin
      $display("%0d reads for an empty partition", reads_taken);
      errors++;
    end
    $display("partition of %0d records: %0d beats, %0d reads, cycle %0d", records, out_beats,
             reads_taken, cycle);
  endtask

  task automatic wait_idle(input string label, input int limit);
    int start_cycle;
    start_cycle = cycle;
    while (!(slot_idle == '1 && cmd_ready)) begin
      @(posedge clk);
      if (cycle - start_cycle > limit) begin
        $display("%s: reader not idle after %0d cycles", label, limit);
        errors++;
        return;
      end
    end
    $display("%s: idle %0d cycles later", label, cycle - start_cycle);
  endtask

  // A kill or slot clear in mid-read: the slot turns idle with nothing held,
  // no last beat is sent, and the next job of the slot reads cleanly.
  task automatic kill_test(input logic use_clear);
    int kill_cycle;
    int reads_at_kill;
    start(TEST_SLOT, 40_000, 1'b1);
    while (out_index < 3_000) @(posedge clk);
    repeat ($urandom_range(40)) @(posedge clk);
    $display("%s with %0d reads in flight, %0d records out", use_clear ? "clear" : "kill",
             pending.size(), out_index);
    if (pending.size() == 0) $display("note: no read in flight");
    if (use_clear) begin
      slot_clear[TEST_SLOT] = 1'b1;
      slot_state[TEST_SLOT] = '0;
      @(posedge clk);
      slot_clear[TEST_SLOT] = 1'b0;
    end else begin
      slot_state[TEST_SLOT].kill       = 1'b1;
      slot_state[TEST_SLOT].kill_epoch = slot_state[TEST_SLOT].epoch;
    end
    kill_cycle    = cycle;
    reads_at_kill = reads_taken;
    wait_idle(use_clear ? "clear" : "kill", 64);
    repeat (20) @(posedge clk);
    if (reads_taken > reads_at_kill + 1) begin
      $display("%0d reads taken after the kill", reads_taken - reads_at_kill);
      errors++;
    end
    if (last_count != 0) begin
      $display("last beat after a kill");
      errors++;
    end
    if (beat_valid) begin
      $display("record beat held after the kill");
      errors++;
    end
    while (pending.size() != 0 || shown.size() != 0) @(posedge clk);
    set_slot(TEST_SLOT, slot_state[TEST_SLOT].epoch + 8'd1);
    run_partition(3_000);
    run_partition(1);
  endtask

  // A read error: the reader stops at the error, lets the command's other
  // beats pass, goes idle while the tag is still live, and reads the next
  // command cleanly.
  task automatic error_test(input logic refuse);
    err_at_read   = 5 + $urandom_range(10);
    err_beat_pick = $urandom;
    err_refuse    = refuse;
    start(TEST_SLOT, 20_000, 1'b1);
    while (err_cycle < 0 || cycle < err_cycle) @(posedge clk);
    $display("error at cycle %0d after %0d records, %0d reads in flight", cycle, out_index,
             pending.size());
    wait_idle("error", 2_000);
    if (pending.size() != 0 || shown.size() != 0) begin
      $display("idle with %0d reads outstanding", pending.size() + shown.size());
      errors++;
    end
    if (last_count != 0) begin
      $display("last beat after an error");
      errors++;
    end
    // what was read before the error may still leave the output queue
    if (beats_after_err > 5) begin
      $display("%0d beats after the error", beats_after_err);
      errors++;
    end
    err_at_read = -1;
    run_partition(700);
    run_partition(129);
  endtask

  // Reset in mid-read, with the next command offered during reset: nothing
  // is accepted in reset and the command is taken at the first clock edge
  // after it.

  task automatic reset_test();
    part_info_t info;
    int         takes;
    start(TEST_SLOT, 30_000, 1'b1);
    while (out_index < 5_000) @(posedge clk);
    repeat ($urandom_range(30)) @(posedge clk);
    $display("reset with %0d reads in flight", pending.size());
    rst_n = 1'b0;
    build_partition(2_000, 1'b1, info);
    set_slot(TEST_SLOT, slot_state[TEST_SLOT].epoch + 8'd1);
    job_tag    = '{slot: slot_t'(TEST_SLOT), epoch: slot_state[TEST_SLOT].epoch};
    out_index  = 0;
    out_beats  = 0;
    last_count = 0;
    takes      = cmd_takes;
    cmd.tag   <= job_tag;
    cmd.ctx   <= job_ctx;
    cmd.kind  <= job_kind;
    cmd.info  <= info;
    cmd_valid <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (cmd_takes != takes);
    if (ready_in_reset != 0 || cmd_takes != takes + 1 || take_edge != 0) begin
      $display("command ready in %0d reset cycles, taken at edge %0d after reset", ready_in_reset,
               take_edge);
      errors++;
    end
    wait_last(200_000);
    run_partition(300);
  endtask

  // Rows a cycle with one beat a cycle of memory at 200 cycles of latency.
  task automatic rate_test();
    real rate;
    fixed_latency = 200;
    run_partition(64 * 1024);
    rate = real'(expected.size()) / real'(last_cycle - first_cycle + 1);
    $display("stream rate: %0d rows in %0d cycles, %.3f rows a cycle (target %.2f)",
             expected.size(), last_cycle - first_cycle + 1, rate, STREAM_TARGET);
    if (rate < STREAM_TARGET) errors++;
  endtask

  // Rows a cycle while the reader drains a full buffer with memory quiet.
  task automatic drain_test();
    real rate;
    int  start_index;
    int  window;
    fixed_latency = 200;
    out_hold      = 1'b1;
    start(TEST_SLOT, 20_000, 1'b1);
    while (!(int'(u_dut.buf_used_r) > u_dut.BUF_BEATS - u_dut.READ_BEATS && pending.size() == 0
             && shown.size() == 0)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    start_index = out_index;
    window      = 100;
    out_hold    = 1'b0;
    repeat (window + 1) @(posedge clk);
    rate = real'(out_index - start_index) / real'(window);
    $display("drain rate: %0d rows in %0d cycles, %.3f rows a cycle (target %.2f)",
             out_index - start_index, window, rate, DRAIN_TARGET);
    if (rate < DRAIN_TARGET) errors++;
    wait_last(200_000);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sizes";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    reset_dut();

    unique case (test_name)
      "sizes": begin
        int sizes[] = '{0, 1, 127, 128, 129, 0, 255, 256, 257, 2, 384, 1};
        foreach (sizes[index]) run_partition(sizes[index]);
      end
      "pages": begin
        run_partition(5_000);
        run_partition(20_000 + $urandom_range(127));
      end
      "index": begin
        // the first partition needs exactly one entry of a second index page
        run_partition(INDEX_PAGES * PAGE_RECS + 1);
        run_partition(2 * INDEX_PAGES * PAGE_RECS + 77);
      end
      "latency": begin
        ready_percent = 60;
        gap_percent   = 30;
        min_latency   = 1;
        max_latency   = 400;
        for (int index = 0; index < 6; index++) run_partition($urandom_range(3_000));
      end
      "ready": begin
        out_ready_percent = 30;
        run_partition(6_000);
        out_ready_percent = 80;
        ready_percent     = 50;
        run_partition(4_000);
      end
      "random": begin
        for (int index = 0; index < 20; index++) begin
          int slot;
          slot = $urandom_range(SLOTS - 1);
          set_slot(slot, slot_state[slot].epoch + 8'd1);
          out_ready_percent = 50 + $urandom_range(50);
          min_latency       = $urandom_range(100);
          gap_percent       = $urandom_range(20);
          run_partition($urandom_range(1) ? $urandom_range(300) : $urandom_range(6_000), slot);
        end
      end
      "kill": kill_test(1'b0);
      "clear": kill_test(1'b1);
      "error": error_test(1'b0);
      "refused": error_test(1'b1);
      "reset": reset_test();
      "rate": rate_test();
      "rate_drain": drain_test();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
