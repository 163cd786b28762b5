// =============================================================================
// tb_mhj_merge_tree.sv : unit test of the merge tree
// =============================================================================

module tb_mhj_merge_tree
  import mhj_pkg::*;
  import mhj_sort_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int WAYS = merge_ways(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BLOCKS = (BUILD == BUILD_SMALL) ? 64 : 256;
  localparam page_t SCRATCH_BASE = 52'h100;
  localparam int TEST_SLOT = 1;
  localparam epoch_t TEST_EPOCH = 8'd5;
  // target scaled to the lane count: 3.5 of 4 records a cycle
  localparam real RATE_TARGET = 3.5 * LANES / 4.0;

  typedef enum int {
    KEYS_RANDOM,
    KEYS_EQUAL,
    KEYS_PRESORTED,
    KEYS_SKEW_LOW,
    KEYS_SKEW_HIGH,
    KEYS_FEW
  } keys_e;

  typedef struct {
    mem_req_t req;
    int       ready_cycle;
    int       beats_sent;
  } pending_t;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    cycle = 0;
  int    max_cycles = 2_000_000;
  string test_name;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                         cmd_valid;
  logic                         cmd_ready;
  merge_cmd_t                   cmd;
  logic                         rd_req_valid;
  logic                         rd_req_ready;
  mem_req_t                     rd_req;
  logic                         rd_valid;
  logic        [    AXI_DW-1:0] rd_data;
  logic        [MEM_USER_W-1:0] rd_user;
  logic        [ RD_BEAT_W-1:0] rd_beat;
  logic                         next_valid;
  page_idx_t                    next_page;
  logic                         next_ready;
  logic                         next_resp_valid;
  page_idx_t                    next_resp_page;
  logic                         rec_valid;
  logic                         rec_ready;
  rec_hdr_t                     rec_hdr;
  sort_rec_t   [     LANES-1:0] rec;
  logic                         rec_final;
  logic                         done_valid;
  job_tag_t                     done_tag;
  slot_state_t                  slot_state      [SLOTS];
  logic        [     SLOTS-1:0] slot_clear;
  logic        [     SLOTS-1:0] slot_idle;

  mhj_merge_tree #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cmd_valid      (cmd_valid),
      .o_cmd_ready      (cmd_ready),
      .i_cmd            (cmd),
      .i_scratch_base   (SCRATCH_BASE),
      .o_rd_req_valid   (rd_req_valid),
      .i_rd_req_ready   (rd_req_ready),
      .o_rd_req         (rd_req),
      .i_rd_valid       (rd_valid),
      .i_rd_data        (rd_data),
      .i_rd_err         (1'b0),
      .i_rd_last        (1'b0),
      .i_rd_user        (rd_user),
      .i_rd_beat        (rd_beat),
      .o_next_valid     (next_valid),
      .o_next_page      (next_page),
      .i_next_ready     (next_ready),
      .i_next_resp_valid(next_resp_valid),
      .i_next_resp_page (next_resp_page),
      .o_rec_valid      (rec_valid),
      .i_rec_ready      (rec_ready),
      .o_rec_hdr        (rec_hdr),
      .o_rec            (rec),
      .o_rec_final      (rec_final),
      .o_done_valid     (done_valid),
      .o_done_tag       (done_tag),
      .i_slot_state     (slot_state),
      .i_slot_clear     (slot_clear),
      .o_slot_idle      (slot_idle)
  );

  // ===========================================================================
  // Scratch memory and page lists
  // ===========================================================================

  logic [AXI_DW-1:0] mem                 [longint];
  int                next_of             [int];
  int                page_free           [$];
  int                fixed_latency = 0;
  int                min_latency = 50;
  int                max_latency = 400;
  int                ready_percent = 100;
  int                reorder = 1;
  // reads open at once, as the memory port's credit limit (0: no limit)
  int                credit_limit = 0;
  int                rate_latency = 200;
  bit                credit_room;

  // The memory port adds about 35 cycles to a read's credit hold at the top
  // level: arbitration, firewall and owner lookup, ID issue, reorder ring and
  // delivery, and the credit return.
  localparam int PORT_EXTRA = 35;

  function automatic longint page_byte(int page);
    return longint'(SCRATCH_BASE + page_t'(page)) << 12;
  endfunction

  function automatic void write_rec16(longint byte_addr, logic [127:0] value);
    longint beat_addr;
    int     offset;
    beat_addr = byte_addr - (byte_addr % BEAT_BYTES);
    offset    = int'(byte_addr % BEAT_BYTES);
    if (!mem.exists(beat_addr)) mem[beat_addr] = {AXI_DW{1'b1}};
    mem[beat_addr][8*offset+:128] = value;
  endfunction

  function automatic int draw_page();
    int index;
    index = $urandom_range(page_free.size() - 1);
    draw_page = page_free[index];
    page_free.delete(index);
  endfunction

  // ===========================================================================
  // Memory read model
  // ===========================================================================

  pending_t pending         [$];
  int       reads_issued;
  int       beats_delivered;
  logic     mem_quiet;

  assign mem_quiet = pending.size() == 0;

  always @(posedge clk) begin
    credit_room = credit_limit == 0
        || pending.size() + int'(rst_n && rd_req_valid && rd_req_ready) < credit_limit;
    rd_req_ready <= ($urandom_range(99) < ready_percent) && credit_room;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      pending_t entry;
      int       latency;
      latency = fixed_latency != 0 ? fixed_latency : $urandom_range(max_latency, min_latency);
      entry.req = rd_req;
      entry.ready_cycle = cycle + latency;
      entry.beats_sent = 0;
      if (!rd_req.scratch || rd_req.host) $fatal(1, "read not marked scratch");
      if (rd_req.tag.slot != slot_t'(TEST_SLOT)) $fatal(1, "read with wrong tag");
      if ((rd_req.addr % BEAT_BYTES) != 0) $fatal(1, "read not beat aligned");
      if (int'(rd_req.len) + 1 > MAX_RD_BYTES / BEAT_BYTES) $fatal(1, "read too long");
      if ((rd_req.addr >> 12) != ((rd_req.addr + (rd_req.len + 1) * BEAT_BYTES - 1) >> 12))
        $fatal(1, "read crosses a page");
      pending.push_back(entry);
      reads_issued++;
    end
  end

  // One beat a cycle; with reordering any ready request may send its next beat.
  always @(posedge clk) begin
    rd_valid <= 1'b0;
    if (rst_n && pending.size() != 0) begin
      automatic int candidates[$];
      for (int index = 0; index < pending.size(); index++) begin
        if (pending[index].ready_cycle <= cycle) candidates.push_back(index);
        if (!reorder) break;
      end
      if (candidates.size() != 0) begin
        int     pick;
        longint addr;
        pick = candidates[$urandom_range(candidates.size()-1)];
        addr = longint'(pending[pick].req.addr) + longint'(pending[pick].beats_sent * BEAT_BYTES);
        if (slot_state[TEST_SLOT].kill) begin
          // the port never delivers data of a dead tag
          pending.delete(pick);
        end else begin
          rd_valid <= 1'b1;
          rd_data  <= mem.exists(addr) ? mem[addr] : {AXI_DW{1'b0}};
          rd_user  <= pending[pick].req.user;
          rd_beat  <= RD_BEAT_W'(pending[pick].beats_sent);
          beats_delivered++;
          if (trace)
            $display(
                "cycle %0d: deliver user %h beat %0d addr %h (request %0d of %0d)",
                cycle,
                pending[pick].req.user,
                pending[pick].beats_sent,
                addr,
                pick,
                pending.size()
            );
          pending[pick].beats_sent++;
          if (pending[pick].beats_sent == int'(pending[pick].req.len) + 1) pending.delete(pick);
        end
      end
    end
  end

  // next-page lookups, in order, a few cycles each
  int lookup_queue[$];
  int lookup_cycle[$];

  always @(posedge clk) begin
    next_ready      <= ($urandom_range(3) != 0);
    next_resp_valid <= 1'b0;
    if (rst_n && next_valid && next_ready) begin
      if (!next_of.exists(int'(next_page))) $fatal(1, "lookup of page %0d without next", next_page);
      lookup_queue.push_back(next_of[int'(next_page)]);
      lookup_cycle.push_back(cycle + 2 + $urandom_range(4));
    end
    if (lookup_queue.size() != 0 && lookup_cycle[0] <= cycle) begin
      next_resp_valid <= 1'b1;
      next_resp_page  <= page_idx_t'(lookup_queue.pop_front());
      void'(lookup_cycle.pop_front());
    end
  end

  // ===========================================================================
  // Job layout and expected output
  // ===========================================================================

  logic [127:0] expected      [$];
  int           group_end     [$];
  int           total_records;
  int           row_counter;

  function automatic logic [127:0] make_rec(logic [95:0] key, logic [31:0] row);
    return {key, row};
  endfunction

  // Runs go contiguously into list 0 pages from a random 16-byte start, as the
  // run writer lays them, and the run list into fresh list 2 pages.
  task automatic build_job(input int runs, input int min_len, input int max_len, input keys_e keys,
                           output merge_cmd_t job);
    int           data_page;
    int           data_pos;
    int           list_page;
    int           list_first;
    int           lengths    [$];
    logic [127:0] group_recs [$];
    logic [ 95:0] key_base;

    mem.delete();
    next_of.delete();
    page_free.delete();
    expected.delete();
    group_end.delete();
    for (int page = 0; page < 4000; page++) page_free.push_back(page);
    total_records = 0;
    row_counter   = 0;
    key_base      = {$urandom, $urandom, $urandom};

    data_page     = draw_page();
    data_pos      = 16 * $urandom_range(255);
    list_page     = draw_page();
    list_first    = list_page;

    for (int run = 0; run < runs; run++) begin
      lengths.push_back($urandom_range(max_len, min_len));
    end

    for (int run = 0; run < runs; run++) begin
      logic       [127:0] run_recs   [$];
      run_entry_t         entry;
      longint             entry_addr;
      for (int index = 0; index < lengths[run]; index++) begin
        logic [95:0] key;
        unique case (keys)
          KEYS_RANDOM: key = {$urandom, $urandom, $urandom};
          KEYS_EQUAL: key = key_base;
          KEYS_PRESORTED: key = 96'(row_counter);
          KEYS_SKEW_LOW:
          key = (run % WAYS == 0) ? 96'($urandom_range(1000)) : 96'(64'd1 << 40) + 96'($urandom);
          KEYS_SKEW_HIGH:
          key = (run % WAYS == 0) ? 96'(64'd1 << 60) + 96'($urandom) : 96'($urandom);
          default: key = 96'($urandom_range(3));
        endcase
        run_recs.push_back(make_rec(key, 32'(row_counter)));
        row_counter++;
      end
      run_recs.sort();

      entry.page   = 32'(data_page);
      entry.offset = 32'(data_pos);
      entry.count  = 32'(lengths[run]);
      foreach (run_recs[index]) begin
        write_rec16(page_byte(data_page) + longint'(data_pos), run_recs[index]);
        data_pos += 16;
        if (data_pos == 4096) begin
          int fresh;
          fresh = draw_page();
          next_of[data_page] = fresh;
          data_page = fresh;
          data_pos = 0;
        end
      end

      if (run != 0 && run % 256 == 0) begin
        int fresh;
        fresh = draw_page();
        next_of[list_page] = fresh;
        list_page = fresh;
      end
      entry_addr = page_byte(list_page) + longint'(16 * (run % 256));
      write_rec16(entry_addr, 128'(run_entry_pack(entry)));

      foreach (run_recs[index]) group_recs.push_back(run_recs[index]);
      total_records += lengths[run];
      if (run % WAYS == WAYS - 1 || run == runs - 1) begin
        group_recs.sort();
        foreach (group_recs[index]) expected.push_back(group_recs[index]);
        group_end.push_back(expected.size());
        group_recs.delete();
      end
    end

    job.tag        = '{slot: slot_t'(TEST_SLOT), epoch: TEST_EPOCH};
    job.ctx        = ctx_t'(3);
    job.list_page  = page_idx_t'(list_first);
    job.runs       = 32'(runs);
    job.final_pass = 1'($urandom_range(1));
  endtask

  // ===========================================================================
  // Output checker
  // ===========================================================================

  int   out_index;
  int   out_group;
  int   out_beats;
  int   first_rec_cycle;
  int   last_rec_cycle;
  int   errors;
  int   done_count;
  logic expect_final;
  logic checking;

  always @(posedge clk) begin
    rec_ready <= ($urandom_range(99) < out_ready_percent);
    if (rst_n && done_valid) done_count++;
    if (rst_n && rec_valid && rec_ready) begin
      int count;
      count = 0;
      out_beats++;
      if (out_index == 0) first_rec_cycle = cycle;
      last_rec_cycle = cycle;
      for (int lane = 0; lane < MAX_LANES; lane++) begin
        if (rec_hdr.mask[lane]) begin
          if (lane >= LANES || lane != count) begin
            $display("mask not filled from lane 0: %b", rec_hdr.mask);
            errors++;
          end
          count++;
        end
      end
      if (rec_hdr.tag != '{slot: slot_t'(TEST_SLOT), epoch: TEST_EPOCH}) begin
        $display("beat with wrong tag");
        errors++;
      end
      if (rec_final != expect_final) begin
        $display("final flag %b, expected %b", rec_final, expect_final);
        errors++;
      end
      if (!checking) out_index += count;
      if (checking) begin
        for (int lane = 0; lane < count; lane++) begin
          if (out_index >= expected.size()) begin
            $display("extra record %h", rec[lane]);
            errors++;
          end else if (rec[lane] != expected[out_index]) begin
            if (errors < 10) begin
              $display("record %0d: got %h expected %h", out_index, rec[lane], expected[out_index]);
            end
            errors++;
          end
          out_index++;
        end
        if (out_group < group_end.size()) begin
          logic run_end;
          run_end = out_index == group_end[out_group];
          if (rec_hdr.run_last != run_end) begin
            $display("run_last %b at record %0d, group end %0d", rec_hdr.run_last, out_index,
                     group_end[out_group]);
            errors++;
          end
          if (rec_hdr.last != (run_end && out_group == group_end.size() - 1)) begin
            $display("last %b at record %0d", rec_hdr.last, out_index);
            errors++;
          end
          if (run_end) out_group++;
        end
      end
    end
  end

  int out_ready_percent = 100;
  int stage_ready[] = '{30, 50, 70, 90};

  // ===========================================================================
  // Rate monitors
  // ===========================================================================

  int mon_root_valid;
  int mon_root_full;
  int mon_claims;
  int mon_sentinel_claims;
  int mon_fill_pause;
  int mon_ready_idle;
  int mon_issues;
  int mon_lends;
  int mon_drops;
  int mon_dropped;
  int mon_pending_sum;
  int mon_cycles;
  // cases around the claim register: the same leaf claimed in consecutive
  // cycles, a drop of read data, a block given back while its leaf's claim
  // waits to be read, and read data taken straight from the pool
  int mon_claim_again;
  int mon_read_drops;
  int mon_free_under_read;
  int mon_bypass;

  always @(posedge clk) begin
    if (rst_n && u_dut.run) begin
      mon_cycles++;
      mon_pending_sum += pending.size();
      if (u_dut.root_valid) mon_root_valid++;
      if (u_dut.root_push && u_dut.root_count == 3'(LANES)) mon_root_full++;
      if (u_dut.u_feed.claim) mon_claims++;
      if (u_dut.u_feed.claim && u_dut.u_feed.sentinel_beat) mon_sentinel_claims++;
      if (u_dut.u_feed.fill_pause) mon_fill_pause++;
      if (!u_dut.u_feed.claim && u_dut.leaf_ready != '0) mon_ready_idle++;
      if (u_dut.u_fetch.issue) mon_issues++;
      if (u_dut.u_fetch.lend_take) mon_lends++;
      if (u_dut.u_feed.claim && u_dut.u_feed.rd_valid_r
          && u_dut.u_feed.claim_leaf == u_dut.u_feed.rd_leaf_r)
        mon_claim_again++;
      if (u_dut.u_feed.s1_drop) mon_read_drops++;
      if (u_dut.u_feed.o_rd_en && u_dut.free_valid[0] && u_dut.free_leaf == u_dut.u_feed.rd_leaf_r)
        mon_free_under_read++;
      if (u_dut.u_feed.s1_take) mon_bypass++;
      if (u_dut.u_feed.drop_valid) begin
        mon_drops++;
        mon_dropped += $countones(u_dut.u_feed.drop_mask) + int'(u_dut.u_feed.s1_drop);
      end
      if (trace && mon_cycles % 500 == 0) begin
        $display(
            "cycle %0d: reads in flight %0d, shared used %0d, free %0d, winner %b/%0d, lend %0d, own %b, claims %0d",
            cycle, pending.size(), u_dut.u_fetch.shared_used_r, u_dut.free_count,
            u_dut.u_fetch.winner.valid, u_dut.u_fetch.winner.leaf,
            $countones(u_dut.u_fetch.lend_ok), u_dut.u_fetch.own_any, mon_claims);
        for (int leaf = 0; leaf < WAYS; leaf++) begin
          if (u_dut.u_fetch.held_r[leaf] > 2 || u_dut.u_feed.left_r[leaf] != 0 && u_dut.u_feed.left_r[leaf] < 1024)
            $display(
                "  leaf %0d: held %0d listed %0d fetch left %0d feed left %0d head filled %b ready %b inflight %0d",
                leaf,
                u_dut.u_fetch.held_r[leaf],
                u_dut.u_feed.listed_r[leaf],
                u_dut.u_fetch.left_r[leaf],
                u_dut.u_feed.left_r[leaf],
                u_dut.u_feed.head_filled_r[leaf],
                u_dut.leaf_ready[leaf],
                u_dut.u_feed.inflight_r[leaf]
            );
        end
      end
    end
  end

  // block ownership as the testbench sees it
  int block_owner[int];

  always @(posedge clk) begin
    if (rst_n && u_dut.issue_valid) begin
      if (block_owner.exists(int'(u_dut.issue_block))) begin
        $display("cycle %0d: block %0d issued to leaf %0d while held by leaf %0d", cycle,
                 u_dut.issue_block, u_dut.issue_leaf, block_owner[int'(u_dut.issue_block)]);
        errors++;
      end
      block_owner[int'(u_dut.issue_block)] = int'(u_dut.issue_leaf);
      if (trace)
        $display(
            "cycle %0d: issue block %0d leaf %0d addr %h len %0d",
            cycle,
            u_dut.issue_block,
            u_dut.issue_leaf,
            u_dut.u_fetch.o_req.addr,
            u_dut.u_fetch.o_req.len
        );
    end
    for (int port = 0; port < 2; port++) begin
      if (rst_n && u_dut.free_valid[port]) begin
        if (!block_owner.exists(int'(u_dut.free_block[port]))) begin
          $display("cycle %0d: free of block %0d not held", cycle, u_dut.free_block[port]);
          errors++;
        end else if (block_owner[int'(u_dut.free_block[port])] != int'(u_dut.free_leaf)) begin
          $display("cycle %0d: leaf %0d frees block %0d of leaf %0d", cycle, u_dut.free_leaf,
                   u_dut.free_block[port], block_owner[int'(u_dut.free_block[port])]);
          errors++;
        end
        block_owner.delete(int'(u_dut.free_block[port]));
      end
    end
    if (rst_n && u_dut.group_reset) block_owner.delete();
  end

  always @(negedge clk) begin
    if (trace && rst_n && u_dut.write_valid) begin
      $display("cycle %0d: write block %0d beat %0d arrived %0d expect %0d", cycle,
               u_dut.write_block, u_dut.write_beat, u_dut.u_feed.arrived_r[u_dut.write_block],
               u_dut.u_feed.expect_r[u_dut.write_block]);
    end
  end

  logic trace = 1'b0;
  initial trace = $test$plusargs("trace");

  // ===========================================================================
  // Group clears
  // ===========================================================================

  // The clear reaches the leaf level LEVELS cycles after the tree's clear
  // state, and no leaf beat may be taken in between. Waits count the cycles
  // in which the next group's run list was complete (state S_LIST, encoded 2)
  // while the net was still clearing.
  localparam int LEVELS = $clog2(WAYS);

  int clear_cycle = -1;
  int clear_waits = 0;
  int early_leaf_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_cycle <= -1;
    end else begin
      if (u_dut.group_reset) clear_cycle <= cycle;
      if (int'(u_dut.state_r) == 2 && u_dut.list_beats_r == u_dut.list_beats
          && !u_dut.rd_req_valid_r && u_dut.net_clearing)
        clear_waits++;
      if (clear_cycle >= 0 && cycle > clear_cycle && cycle <= clear_cycle + LEVELS
          && (u_dut.leaf_valid & u_dut.leaf_ready) != '0) begin
        early_leaf_beats++;
        $display("cycle %0d: leaf beat taken %0d cycles after the clear", cycle,
                 cycle - clear_cycle);
      end
    end
  end

  function automatic void check_clear_order();
    $display("clear: %0d cycles with the next run list waiting, %0d early leaf beats", clear_waits,
             early_leaf_beats);
    if (early_leaf_beats != 0) errors++;
  endfunction

  function automatic void print_monitors();
    $display("run cycles %0d: root valid %0d, full root beats %0d, claims %0d (%0d sentinel)",
             mon_cycles, mon_root_valid, mon_root_full, mon_claims, mon_sentinel_claims);
    $display(
        "fill pauses %0d, idle with a ready leaf %0d, reads %0d (%0d lent), reads in flight %.1f",
        mon_fill_pause, mon_ready_idle, mon_issues, mon_lends,
        real'(mon_pending_sum) / real'(mon_cycles + 1));
    $display("drops %0d, beats dropped %0d", mon_drops, mon_dropped);
    $display("claims again %0d, read data dropped %0d, frees under a read %0d, bypassed beats %0d",
             mon_claim_again, mon_read_drops, mon_free_under_read, mon_bypass);
  endfunction

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic reset_dut();
    rst_n      = 1'b0;
    cmd_valid  = 1'b0;
    slot_clear = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot] = '0;
    end
    slot_state[TEST_SLOT].active = 1'b1;
    slot_state[TEST_SLOT].epoch  = TEST_EPOCH;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic start(input merge_cmd_t job);
    out_index    = 0;
    out_group    = 0;
    out_beats    = 0;
    done_count   = 0;
    checking     = 1'b1;
    expect_final = job.final_pass;
    // groups of zero records each show one empty beat
    @(posedge clk);
    cmd       <= job;
    cmd_valid <= 1'b1;
    do @(posedge clk); while (!cmd_ready);
    cmd_valid <= 1'b0;
  endtask

  task automatic wait_done(input int limit);
    int start_cycle;
    start_cycle = cycle;
    while (done_count == 0) begin
      @(posedge clk);
      if (cycle - start_cycle > limit) begin
        $display("no done after %0d cycles: %0d of %0d records out", limit, out_index,
                 expected.size());
        errors++;
        return;
      end
    end
    if (out_index != expected.size()) begin
      $display("done after %0d of %0d records", out_index, expected.size());
      errors++;
    end
    if (done_tag != '{slot: slot_t'(TEST_SLOT), epoch: TEST_EPOCH}) begin
      $display("done with wrong tag");
      errors++;
    end
    repeat (4) @(posedge clk);
    if (done_count != 1) begin
      $display("%0d done pulses", done_count);
      errors++;
    end
    if (slot_idle != '1) begin
      $display("slot not idle after done");
      errors++;
    end
  endtask

  task automatic run_job(input int runs, input int min_len, input int max_len, input keys_e keys);
    merge_cmd_t job;
    build_job(runs, min_len, max_len, keys, job);
    $display("job: %0d runs, %0d records at cycle %0d", runs, total_records, cycle);
    start(job);
    wait_done(400_000);
  endtask

  // group ends for empty groups are marked by an empty beat, so the checker
  // counts them by the run_last flags
  task automatic rate_job(input keys_e keys, input string label, output real rate);
    fixed_latency = rate_latency;
    reorder       = 0;
    run_job(WAYS, 1024, 1024, keys);
    rate = real'(total_records) / real'(last_rec_cycle - first_rec_cycle + 1);
    $display("rate %s: %0d records in %0d cycles, %.3f records a cycle (target %.3f)", label,
             total_records, last_rec_cycle - first_rec_cycle + 1, rate, RATE_TARGET);
    print_monitors();
  endtask

  task automatic kill_test();
    merge_cmd_t job;
    int         start_cycle;
    build_job(WAYS, 200, 1200, KEYS_RANDOM, job);
    start(job);
    checking = 1'b0;
    while (out_index < 100 && cycle < 200_000) @(posedge clk);
    repeat ($urandom_range(50)) @(posedge clk);
    if (pending.size() == 0) $display("note: no read in flight at the kill");
    $display("kill with %0d reads in flight", pending.size());
    slot_state[TEST_SLOT].kill       = 1'b1;
    slot_state[TEST_SLOT].kill_epoch = TEST_EPOCH;
    start_cycle                      = cycle;
    while (!slot_idle[TEST_SLOT]) begin
      @(posedge clk);
      if (cycle - start_cycle > 512) begin
        $display("slot not idle 512 cycles after the kill");
        errors++;
        break;
      end
    end
    $display("idle %0d cycles after the kill", cycle - start_cycle);
    repeat (4) @(posedge clk);
    if (u_dut.free_count != (u_dut.BLOCK_W + 1)'(BLOCKS)) begin
      $display("%0d of %0d blocks free after the kill", u_dut.free_count, BLOCKS);
      errors++;
    end
    if (done_count != 0) begin
      $display("done after a kill");
      errors++;
    end
    if (rec_valid) begin
      $display("record beat after a kill");
      errors++;
    end
    // the next job of the slot runs clean
    while (pending.size() != 0) @(posedge clk);
    slot_state[TEST_SLOT].kill = 1'b0;
    fixed_latency = 0;
    run_job(WAYS + 3, 0, 300, KEYS_RANDOM);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    real rate;
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("credit_limit=%d", credit_limit));
    void'($value$plusargs("rate_latency=%d", rate_latency));
    reset_dut();

    unique case (test_name)
      "basic": begin
        run_job(1, 1, 40, KEYS_RANDOM);
        run_job(2, 1, 100, KEYS_RANDOM);
        run_job(0, 0, 0, KEYS_RANDOM);
        run_job(1, 0, 0, KEYS_RANDOM);
      end
      "runs16":    run_job(16, 0, 500, KEYS_RANDOM);
      "runs64": begin
        run_job(64, 0, 300, KEYS_RANDOM);
        run_job(WAYS * 2 + 5, 0, 100, KEYS_FEW);
      end
      "pages": begin
        run_job(8, 1000, 3000, KEYS_RANDOM);
        run_job(300, 0, 20, KEYS_RANDOM);
      end
      "skew": begin
        max_cycles = 1_000_000;
        run_job(WAYS, 500, 1500, KEYS_SKEW_LOW);
        run_job(WAYS, 500, 1500, KEYS_SKEW_HIGH);
      end
      "equal":     run_job(WAYS, 100, 1000, KEYS_EQUAL);
      "presorted": run_job(WAYS, 100, 1000, KEYS_PRESORTED);
      "ready": begin
        out_ready_percent = 40;
        ready_percent     = 50;
        run_job(WAYS + 7, 0, 400, KEYS_FEW);
        run_job(WAYS, 0, 400, KEYS_EQUAL);
      end
      "claim_stage": begin
        // Output and port backpressure make leaves block with beats in
        // flight and claim the same leaf in consecutive cycles, and commits
        // give blocks back while a claim waits to be read. The checker and
        // the feed's assertions catch a record handed twice or a read of a
        // block given back. A drop of read data needs a leaf that streams
        // with a buffered beat and is passed over twice, and is only
        // reported.
        ready_percent = 50;
        foreach (stage_ready[index]) begin
          out_ready_percent = stage_ready[index];
          run_job(WAYS + 5, 0, 300, KEYS_FEW);
          run_job(WAYS, 0, 400, KEYS_EQUAL);
          run_job(WAYS, 20, 200, KEYS_RANDOM);
          run_job(WAYS, 0, 60, KEYS_SKEW_LOW);
        end
        print_monitors();
        if (mon_claim_again == 0 || mon_free_under_read == 0 || mon_bypass == 0) begin
          $display("a case around the claim register was not reached");
          errors++;
        end
      end
      "kill":      kill_test();
      "two_groups": begin
        // Run lists come back within a few cycles, so the second group's
        // list is read while the clear of the first is still on its way.
        fixed_latency = 1;
        reorder       = 0;
        run_job(2 * WAYS, 0, 40, KEYS_RANDOM);
        run_job(2 * WAYS, 1, 8, KEYS_FEW);
        run_job(2 * WAYS, 0, 3, KEYS_RANDOM);
        fixed_latency = 0;
        reorder       = 1;
        run_job(2 * WAYS, 0, 60, KEYS_RANDOM);
        check_clear_order();
      end
      "rate_random": begin
        rate_job(KEYS_RANDOM, "random", rate);
        if (rate < RATE_TARGET) errors++;
      end
      "rate_equal": begin
        rate_job(KEYS_EQUAL, "equal", rate);
        if (rate < RATE_TARGET) errors++;
      end
      "rate_presorted": begin
        rate_job(KEYS_PRESORTED, "presorted", rate);
        if (rate < RATE_TARGET) errors++;
      end
      "rate_port_random", "rate_port_equal", "rate_port_presorted": begin
        rate_latency = 200 + PORT_EXTRA;
        credit_limit = mhj_mem_port_pkg::rd_credit(BUILD, RD_MERGE);
        $display("port model: %0d cycles, %0d reads open", rate_latency, credit_limit);
        if (test_name == "rate_port_random") rate_job(KEYS_RANDOM, "random", rate);
        else if (test_name == "rate_port_equal") rate_job(KEYS_EQUAL, "equal", rate);
        else rate_job(KEYS_PRESORTED, "presorted", rate);
        if (rate < RATE_TARGET) errors++;
      end
      default:     $fatal(1, "unknown test %s", test_name);
    endcase

    if (early_leaf_beats != 0) errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
