// =============================================================================
// tb_mhj_ht_chain.sv : unit testbench of the chain engine
// =============================================================================

module tb_mhj_ht_chain #(
    parameter bit SMALL = 1'b0
);

  import mhj_pkg::*;
  import mhj_ht_pkg::*;

  localparam build_e BUILD = SMALL ? BUILD_SMALL : BUILD_LARGE;
  localparam int SLOTS = num_slots(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEATS = NODE_BYTES / BEAT_BYTES;
  localparam int ROWS = NODE_ROWS;
  localparam int ONCHIP_NODES = 8192;
  localparam int POOL_PAGES = 2048;
  localparam page_t SCRATCH_BASE = 52'h0_0000_0004_2000;
  localparam int BURST_NODES = 8;
  localparam int SCAN_NODES = SMALL ? 16 : 40;
  localparam int ENTRY_CAP = SMALL ? 28 : 58;
  localparam int ENTRY_FLOOR = SMALL ? 4 : 2;

  // Pairs of a slot that may still leave the engine once its output room
  // falls: the node stepped in that cycle, four queued nodes and the current
  // node of the serializer, four pairs each, and its output register.
  localparam int ROOM_ALLOWANCE = 6 * ROWS + 1;

  // {slot, epoch, kind, unit}
  typedef logic [SLOT_W+EPOCH_W+3+OUT_UNIT_W-1:0] pair_key_t;

  typedef struct {
    addr_t       addr;
    job_tag_t    tag;
    logic [15:0] user;
    int          beats;
    int          beat;
    bit          scan;
    longint      due;
  } rd_pend_t;

  typedef struct {
    addr_t    addr;
    job_tag_t tag;
    logic [15:0] user;
    bit       above;
    bit       in_floor;
  } wr_req_rec_t;

  typedef struct {
    job_tag_t    tag;
    logic [15:0] user;
    bit          above;
    bit          in_floor;
    longint      due;
  } wr_resp_t;

  typedef struct {
    page_idx_t page;
    longint    due;
  } next_pend_t;

  typedef struct {
    chain_walk_t walk;
    int          gap;
  } walk_item_t;

  // ===========================================================================
  // Clock, reset, watchdog, random numbers
  // ===========================================================================

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint          cycle = 0;
  longint          max_cycles = 3_000_000;
  string           test_name;
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;
  int              errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic key_t rnd_key();
    return {rnd(), rnd(), rnd(), rnd()};
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                        walk_valid;
  logic                        walk_ready;
  logic        [SLOTS-1:0]     walk_accept;
  chain_walk_t                 walk;
  logic                        res_valid;
  logic                        res_ready;
  result_t                     res;
  logic        [    SLOTS-1:0] log_acked;
  page_idx_t                   log_first_page  [SLOTS];
  logic        [         31:0] log_nodes       [SLOTS];
  logic        [    SLOTS-1:0] scan_start;
  logic        [    SLOTS-1:0] scan_done;
  logic        [    SLOTS-1:0] busy;
  slot_state_t                 slot_state      [SLOTS];
  slot_job_t                   slot_job        [SLOTS];
  logic        [    SLOTS-1:0] slot_clear;
  logic        [    SLOTS-1:0] out_room;
  logic                        rd_req_valid;
  logic                        rd_req_ready;
  mem_req_t                    rd_req;
  logic                        rd_valid;
  logic        [   AXI_DW-1:0] rd_data;
  logic                        rd_err;
  logic                        rd_last;
  logic        [         15:0] rd_user;
  logic        [RD_BEAT_W-1:0] rd_beat;
  logic                        wr_req_valid;
  logic                        wr_req_ready;
  mem_req_t                    wr_req;
  logic                        wr_data_valid;
  logic                        wr_data_ready;
  logic        [   AXI_DW-1:0] wr_data;
  logic        [ AXI_DW/8-1:0] wr_strb;
  logic                        wr_resp_valid;
  logic                        wr_resp_err;
  logic        [         15:0] wr_resp_user;
  logic                        next_valid;
  page_idx_t                   next_page;
  logic                        next_ready;
  logic                        next_resp_valid;
  page_idx_t                   next_resp_page;

  mhj_ht_chain #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_walk_valid     (walk_valid),
      .o_walk_ready     (walk_ready),
      .i_walk           (walk),
      .o_walk_accept    (walk_accept),
      .o_res_valid      (res_valid),
      .i_res_ready      (res_ready),
      .o_res            (res),
      .i_log_acked      (log_acked),
      .i_log_first_page (log_first_page),
      .i_log_nodes      (log_nodes),
      .i_scan_start     (scan_start),
      .o_scan_done      (scan_done),
      .o_busy           (busy),
      .i_slot_state     (slot_state),
      .i_slot_job       (slot_job),
      .i_slot_clear     (slot_clear),
      .i_out_room       (out_room),
      .i_scratch_base   (SCRATCH_BASE),
      .o_rd_req_valid   (rd_req_valid),
      .i_rd_req_ready   (rd_req_ready),
      .o_rd_req         (rd_req),
      .i_rd_valid       (rd_valid),
      .i_rd_data        (rd_data),
      .i_rd_err         (rd_err),
      .i_rd_last        (rd_last),
      .i_rd_user        (rd_user),
      .i_rd_beat        (rd_beat),
      .o_wr_req_valid   (wr_req_valid),
      .i_wr_req_ready   (wr_req_ready),
      .o_wr_req         (wr_req),
      .o_wr_data_valid  (wr_data_valid),
      .i_wr_data_ready  (wr_data_ready),
      .o_wr_data        (wr_data),
      .o_wr_strb        (wr_strb),
      .i_wr_resp_valid  (wr_resp_valid),
      .i_wr_resp_err    (wr_resp_err),
      .i_wr_resp_user   (wr_resp_user),
      .o_next_valid     (next_valid),
      .o_next_page      (next_page),
      .i_next_ready     (next_ready),
      .i_next_resp_valid(next_resp_valid),
      .i_next_resp_page (next_resp_page)
  );

  // Chain engine entries are taken for log scan bursts of 1, 2, 4 and 8 nodes
  // (architecture, section 8.4), and the share instance must see exactly
  // these sizes.
  localparam int ENTRY_TAKES[4] = '{1, 2, 4, 8};

  initial begin
    if (u_dut.u_share.NEEDS != 4) begin
      $fatal(1, "take sizes: chain engine entries have %0d flags, not 4", u_dut.u_share.NEEDS);
    end
    for (int need = 0; need < 4; need++) begin
      if (int'(u_dut.u_share.NEED[need]) != ENTRY_TAKES[need]) begin
        $fatal(1, "take sizes: chain engine entries flag %0d is for %0d, not %0d", need,
               int'(u_dut.u_share.NEED[need]), ENTRY_TAKES[need]);
      end
    end
  end

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  int rd_ready_pct = 70;
  int rd_beat_pct = 80;
  int rd_lat_min = 4;
  int rd_lat_max = 60;
  int wr_ready_pct = 60;
  int wr_lat_min = 4;
  int wr_lat_max = 80;

  // The port's cap of the client is applied only when wr_cap_on is set.
  // Responses to writes of held_slot wait until it is set back to -1.
  bit wr_cap_on = 1'b0;
  int wr_cap = mhj_mem_port_pkg::wr_credit(BUILD, WR_MATCH);
  int wr_held = 0;
  int held_slot = -1;
  bit [SLOTS-1:0] held_mask = '0;

  // Floors as the port keeps them, applied when floors_on is set: a request
  // sent with above_floor clear is counted in the client's floor of one write
  // a slot while that has room, and any other in its shared count, which is
  // refused while shared_closed stands for a shared part full of other
  // clients' writes. Each write remembers its count until its response.
  bit floors_on = 1'b0;
  bit shared_closed = 1'b0;
  int port_floor = SLOTS;
  int floor_used = 0;
  int shared_used = 0;
  int below_of_slot[SLOTS];
  int held_of_slot[SLOTS];
  int max_held_of_slot[SLOTS];
  int withdrawals = 0;

  function automatic bit slot_held(int slot);
    return slot == held_slot || held_mask[slot];
  endfunction

  function automatic bit port_takes(mem_req_t request);
    if (!floors_on) return 1'b1;
    if (!request.above_floor && floor_used < port_floor) return 1'b1;
    return !shared_closed && shared_used < wr_cap - port_floor;
  endfunction
  int res_ready_pct = 70;
  int walk_gap_max = 3;

  function automatic logic tag_live(job_tag_t tag);
    if (int'(tag.slot) >= SLOTS) return 1'b0;
    return beat_live(slot_state[tag.slot], tag.epoch) && !slot_clear[tag.slot];
  endfunction

  // ===========================================================================
  // Scratch memory and the slots' chain logs
  // ===========================================================================

  // memory is kept per 128-byte node, keyed by byte address / 128
  node_t      mem             [longint];
  int         page_owner      [POOL_PAGES];
  bit         page_used       [POOL_PAGES];
  int         log_pages       [     SLOTS] [$];
  int         log_count       [     SLOTS];
  key_t       node_key        [     SLOTS] [$];
  row_t       node_row        [     SLOTS] [$];
  int         node_next       [     SLOTS] [$];
  bit         node_match      [     SLOTS] [$];
  int         bucket_head     [     SLOTS] [$];
  key_t       bucket_keys     [     SLOTS] [$];
  int         keys_per_bucket [     SLOTS];
  join_type_e job_type        [     SLOTS];
  bit         job_on          [     SLOTS];
  int         row_counter = 1;

  function automatic longint node_number(int page, int node);
    return (longint'(SCRATCH_BASE) + longint'(page)) * NODES_PER_PAGE + longint'(node);
  endfunction

  function automatic node_ptr_t log_ptr(int slot, int index);
    return node_ptr_t'(log_pages[slot][index/NODES_PER_PAGE] * NODES_PER_PAGE +
                       index % NODES_PER_PAGE);
  endfunction

  // Pages come from the pool uncleared, so each is filled with junk first.
  task automatic take_pages(int slot, int pages);
    log_pages[slot].delete();
    for (int page = 0; page < pages; page++) begin
      int candidate;
      do candidate = rnd_range(0, POOL_PAGES - 1); while (page_used[candidate]);
      page_used[candidate]  = 1'b1;
      page_owner[candidate] = slot;
      log_pages[slot].push_back(candidate);
      for (int node = 0; node < NODES_PER_PAGE; node++) begin
        node_t junk;
        for (int word = 0; word < NODE_W / 32; word++) junk[32*word+:32] = rnd();
        mem[node_number(candidate, node)] = junk;
      end
    end
  endtask

  task automatic free_pages(int slot);
    foreach (log_pages[slot][index]) begin
      page_used[log_pages[slot][index]]  = 1'b0;
      page_owner[log_pages[slot][index]] = -1;
    end
    log_pages[slot].delete();
  endtask

  // Chains link each node to the previous node of its bucket, as spills do.
  task automatic build_log(int slot, int nodes, int buckets, int keys, int hot_first,
                           int hot_nodes);
    int last[$];
    take_pages(slot, (nodes + NODES_PER_PAGE - 1) / NODES_PER_PAGE + 1);
    log_count[slot] = nodes;
    keys_per_bucket[slot] = keys;
    node_key[slot].delete();
    node_row[slot].delete();
    node_next[slot].delete();
    node_match[slot].delete();
    bucket_head[slot].delete();
    bucket_keys[slot].delete();
    for (int bucket = 0; bucket < buckets; bucket++) begin
      last.push_back(-1);
      for (int key = 0; key < keys; key++) bucket_keys[slot].push_back(rnd_key());
    end
    for (int index = 0; index < nodes; index++) begin
      node_fields_t fields;
      int bucket;
      // nodes hot_first .. hot_first+hot_nodes-1 all go to bucket 0
      if (hot_nodes > 0) begin
        bucket = (index >= hot_first && index < hot_first + hot_nodes) ? 0 :
            (buckets > 1 ? rnd_range(1, buckets - 1) : 0);
      end else begin
        bucket = rnd_range(0, buckets - 1);
      end
      fields = '0;
      for (int entry = 0; entry < ROWS; entry++) begin
        fields.key[entry] = bucket_keys[slot][bucket*keys+rnd_range(0, keys-1)];
        fields.row[entry] = row_t'(row_counter++);
        node_key[slot].push_back(fields.key[entry]);
        node_row[slot].push_back(fields.row[entry]);
        node_match[slot].push_back(1'b0);
      end
      fields.next.valid = (last[bucket] >= 0);
      fields.next.ptr   = (last[bucket] >= 0) ? log_ptr(slot, last[bucket]) : '0;
      fields.index      = index;
      node_next[slot].push_back(last[bucket]);
      last[bucket] = index;
      mem[node_number(log_pages[slot][index/NODES_PER_PAGE], index%NODES_PER_PAGE)] =
          node_pack(fields);
    end
    foreach (last[bucket]) bucket_head[slot].push_back(last[bucket]);
  endtask

  // ===========================================================================
  // Expected and observed pairs
  // ===========================================================================

  int exp_count[pair_key_t];
  int obs_count[pair_key_t];
  int walks_sent[SLOTS];
  int walks_taken[SLOTS];
  int scan_done_seen[SLOTS];
  int results_seen = 0;
  int match_writes = 0;
  int match_writes_of[SLOTS];

  function automatic pair_key_t pair_key(job_tag_t tag, stream_kind_e kind, row_t build_row,
                                         row_t probe_row);
    return {tag.slot, tag.epoch, kind, pair(build_row, probe_row)};
  endfunction

  function automatic void expect_pair(job_tag_t tag, stream_kind_e kind, row_t build_row,
                                      row_t probe_row);
    pair_key_t key;
    key = pair_key(tag, kind, build_row, probe_row);
    if (exp_count.exists(key)) exp_count[key]++;
    else exp_count[key] = 1;
  endfunction

  // model of one walk: the pairs it writes and the matches it records
  function automatic void model_walk(chain_walk_t item, int slot, int head);
    bit any;
    any = 1'b0;
    if (item.matched && item.join_type inside {JT_SEMI, JT_ANTI}) return;
    for (int index = head; index >= 0; index = node_next[slot][index]) begin
      bit node_any;
      node_any = 1'b0;
      for (int entry = 0; entry < ROWS; entry++) begin
        if (node_key[slot][index*ROWS+entry] == item.key) begin
          node_any = 1'b1;
          if (!(item.join_type inside {JT_SEMI, JT_ANTI})) begin
            expect_pair(item.tag, item.kind, node_row[slot][index*ROWS+entry], item.row);
          end
          if (item.join_type inside {JT_RIGHT, JT_FULL}) node_match[slot][index*ROWS+entry] = 1'b1;
        end
      end
      if (node_any) any = 1'b1;
      if (node_any && item.join_type inside {JT_SEMI, JT_ANTI}) break;
    end
    case (item.join_type)
      JT_LEFT, JT_FULL:
      if (!any && !item.matched) expect_pair(item.tag, item.kind, ROW_NONE, item.row);
      JT_SEMI: if (any) expect_pair(item.tag, item.kind, ROW_NONE, item.row);
      JT_ANTI: if (!any) expect_pair(item.tag, item.kind, ROW_NONE, item.row);
      default: ;
    endcase
  endfunction

  function automatic void model_scan(int slot);
    job_tag_t tag;
    tag = '{slot: slot_t'(slot), epoch: slot_state[slot].epoch};
    for (int index = 0; index < log_count[slot]; index++) begin
      for (int entry = 0; entry < ROWS; entry++) begin
        if (!node_match[slot][index*ROWS+entry]) begin
          expect_pair(tag, KIND_SCAN, node_row[slot][index*ROWS+entry], ROW_NONE);
        end
      end
    end
  endfunction

  // Compares and forgets every pair of one job. A killed job may have
  // written any part of its pairs, but nothing else.
  task automatic check_job(int slot, epoch_t epoch, bit partial);
    pair_key_t keys[$];
    int expected;
    int observed;
    int missing;
    expected = 0;
    observed = 0;
    missing  = 0;
    foreach (exp_count[key]) begin
      if (key[$bits(
              pair_key_t
          )-1-:SLOT_W] == slot_t'(slot) && key[$bits(
              pair_key_t
          )-SLOT_W-1-:EPOCH_W] == epoch)
        keys.push_back(key);
    end
    foreach (keys[index]) begin
      int count;
      count = obs_count.exists(keys[index]) ? obs_count[keys[index]] : 0;
      expected += exp_count[keys[index]];
      observed += count;
      if (count > exp_count[keys[index]] || (!partial && count != exp_count[keys[index]])) begin
        if (missing++ < 8) begin
          fail($sformatf(
               "slot %0d epoch %0d pair %h: expected %0d, seen %0d",
               slot,
               epoch,
               keys[index][OUT_UNIT_W-1:0],
               exp_count[keys[index]],
               count
               ));
        end
      end
      exp_count.delete(keys[index]);
      if (obs_count.exists(keys[index])) obs_count.delete(keys[index]);
    end
    keys.delete();
    foreach (obs_count[key]) begin
      if (key[$bits(
              pair_key_t
          )-1-:SLOT_W] == slot_t'(slot) && key[$bits(
              pair_key_t
          )-SLOT_W-1-:EPOCH_W] == epoch)
        keys.push_back(key);
    end
    foreach (keys[index]) begin
      fail($sformatf(
           "slot %0d epoch %0d unexpected pair %h kind %0d (%0d times)",
           slot,
           epoch,
           keys[index][OUT_UNIT_W-1:0],
           keys[index][OUT_UNIT_W+:3],
           obs_count[keys[index]]
           ));
      obs_count.delete(keys[index]);
    end
    if (partial) begin
      $display("- slot %0d epoch %0d: %0d pairs expected, %0d seen (killed)", slot, epoch,
               expected, observed);
    end else begin
      $display("- slot %0d epoch %0d: %0d pairs expected, %0d seen", slot, epoch, expected,
               observed);
    end
  endtask

  // ===========================================================================
  // Walk input
  // ===========================================================================

  walk_item_t walk_queue    [$];
  int         walk_wait = 0;

  // Walks are offered in reset as well, so the first one meets the first
  // cycle after reset.
  always @(posedge clk) begin
    if (walk_valid && walk_ready) begin
      if (!rst_n) fail("walk taken in reset");
      walks_taken[walk.tag.slot]++;
      walk_valid <= 1'b0;
    end
    if (!(walk_valid && !walk_ready)) begin
      if (walk_wait > 0) begin
        walk_wait--;
        walk_valid <= 1'b0;
      end else if (walk_queue.size() != 0) begin
        walk_item_t item;
        item = walk_queue.pop_front();
        walk_valid <= 1'b1;
        walk       <= item.walk;
        walk_wait = item.gap;
      end else begin
        walk_valid <= 1'b0;
      end
    end
  end

  // One walk of the slot's job: its probe key is one of the bucket's keys,
  // or a fresh key that matches nothing.
  task automatic queue_walk(int slot, int match_pct, int bucket_matched_pct);
    chain_walk_t item;
    int bucket;
    int buckets;
    buckets = bucket_head[slot].size();
    do bucket = rnd_range(0, buckets - 1); while (bucket_head[slot][bucket] < 0);
    item = '0;
    item.tag = '{slot: slot_t'(slot), epoch: slot_state[slot].epoch};
    item.kind = chance(50) ? KIND_PROBE : KIND_PART_PROBE;
    item.join_type = job_type[slot];
    item.row = row_t'(row_counter++);
    item.key = chance(match_pct) ? bucket_keys[slot][
        bucket*keys_per_bucket[slot]+rnd_range(0, keys_per_bucket[slot]-1)] : rnd_key();
    item.head = log_ptr(slot, bucket_head[slot][bucket]);
    item.matched = chance(bucket_matched_pct);
    model_walk(item, slot, bucket_head[slot][bucket]);
    walks_sent[slot]++;
    walk_queue.push_back('{walk: item, gap: rnd_range(0, walk_gap_max)});
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================

  // The output takes at most ROOM_ALLOWANCE pairs of a slot after its room
  // fell, as the result writer's buffer does, and then no pair of any slot
  // until that room is back.
  int pairs_of    [SLOTS];
  int scan_pairs_of[SLOTS];
  int past_room   [SLOTS];
  int past_room_peak = 0;
  bit out_stuck = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_ready <= 1'b0;
    end else begin
      if (res_valid && res_ready) begin
        pair_key_t key;
        int slot;
        results_seen++;
        slot = int'(res.tag.slot);
        if (res.lane.mask != 4'b0001) fail($sformatf("result mask %b", res.lane.mask));
        key = {res.tag.slot, res.tag.epoch, res.kind, res.lane.unit[0]};
        if (obs_count.exists(key)) obs_count[key]++;
        else obs_count[key] = 1;
        pairs_of[slot]++;
        if (res.kind == KIND_SCAN) scan_pairs_of[slot]++;
        if (!out_room[slot]) begin
          past_room[slot]++;
          if (past_room[slot] > past_room_peak) past_room_peak = past_room[slot];
          if (past_room[slot] > ROOM_ALLOWANCE && !out_stuck) begin
            fail($sformatf("slot %0d: %0d pairs after its output room fell, more than %0d", slot,
                           past_room[slot], ROOM_ALLOWANCE));
            out_stuck = 1'b1;
          end
        end
      end
      res_ready <= chance(res_ready_pct) && !out_stuck;
    end
  end

  // ===========================================================================
  // Read port: arrival order, interleaved, dead tags dropped
  // ===========================================================================

  rd_pend_t rd_pend[$];

  // log scan reads: count, nodes, most outstanding at once
  longint scan_reads = 0;
  longint scan_nodes = 0;
  int     scan_reads_peak = 0;
  int     scan_pend_nodes;
  int     scan_burst_peak[SLOTS];
  bit     scanning [SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_valid     <= 1'b0;
      rd_pend.delete();
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        longint node;
        int page;
        int slot;
        int nodes;
        int index;
        int outstanding;
        node  = longint'(rd_req.addr >> 7);
        page  = int'((rd_req.addr >> 12) - addr_t'(SCRATCH_BASE));
        slot  = int'(rd_req.tag.slot);
        nodes = (int'(rd_req.len) + 1) / BEATS;
        index = -1;
        if (!log_acked[slot])
          fail($sformatf("slot %0d read before its log was acknowledged", slot));
        if (!rd_req.scratch || rd_req.host) fail("chain read not marked scratch");
        if (rd_req.addr[6:0] != 0) fail($sformatf("chain read address %h", rd_req.addr));
        if ((int'(rd_req.len) + 1) % BEATS != 0 || nodes > BURST_NODES)
          fail($sformatf("chain read len %0d", rd_req.len));
        if (!scanning[slot] && nodes != 1) fail($sformatf("walk read of %0d nodes", nodes));
        if (int'(node % NODES_PER_PAGE) + nodes > NODES_PER_PAGE)
          fail($sformatf("chain read at %h of %0d nodes crosses a page", rd_req.addr, nodes));
        if (rd_req.ctx != slot_job[slot].ctx) fail("chain read context");
        if (page < 0 || page >= POOL_PAGES || page_owner[page] != slot) begin
          fail($sformatf("slot %0d read of page %0d it does not hold", slot, page));
        end else begin
          for (int position = 0; position < log_pages[slot].size(); position++) begin
            if (log_pages[slot][position] == page) begin
              index = position * NODES_PER_PAGE + int'(node % NODES_PER_PAGE);
            end
          end
          if (index < 0 || index + nodes > log_count[slot]) begin
            fail($sformatf(
                 "slot %0d read of nodes %0d to %0d past its log (addr %h page %0d pages %p count %0d)",
                 slot,
                 index,
                 index + nodes - 1,
                 rd_req.addr,
                 page,
                 log_pages[slot],
                 log_count[slot]
                 ));
          end
        end

        // A scan burst of 1, 2, 4 or 8 nodes is aligned to its size in the
        // log, and only the log's last burst may be shorter than its size.
        if (scanning[slot]) begin
          int size;
          size = 1;
          while (size < nodes) size = size * 2;
          scan_reads++;
          scan_nodes += nodes;
          if (nodes > scan_burst_peak[slot]) scan_burst_peak[slot] = nodes;
          if (index % size != 0)
            fail($sformatf("scan burst of %0d nodes at log node %0d not aligned", nodes, index));
          if (nodes != size && index + nodes != log_count[slot])
            fail($sformatf("scan burst of %0d nodes at log node %0d of %0d", nodes, index,
                           log_count[slot]));
        end
        rd_pend.push_back('{addr: rd_req.addr, tag: rd_req.tag, user: rd_req.user,
                          beats: nodes * BEATS, beat: 0, scan: scanning[slot],
                          due: cycle + rnd_range(rd_lat_min, rd_lat_max)});
        outstanding = 0;
        scan_pend_nodes = 0;
        foreach (rd_pend[pend]) begin
          if (rd_pend[pend].scan) begin
            outstanding++;
            scan_pend_nodes += rd_pend[pend].beats / BEATS;
          end
        end
        if (outstanding > scan_reads_peak) scan_reads_peak = outstanding;
        if (scan_pend_nodes > SCAN_NODES)
          fail($sformatf("%0d scan nodes outstanding, more than %0d", scan_pend_nodes, SCAN_NODES));
      end
      rd_req_ready <= chance(rd_ready_pct);

      // dead tags lose their data, as at the memory port
      for (int index = rd_pend.size() - 1; index >= 0; index--) begin
        if (!tag_live(rd_pend[index].tag)) rd_pend.delete(index);
      end

      rd_valid <= 1'b0;
      if (rd_pend.size() != 0 && chance(rd_beat_pct)) begin
        automatic int ready[$];
        foreach (rd_pend[index]) if (rd_pend[index].due <= cycle) ready.push_back(index);
        if (ready.size() != 0) begin
          int pick;
          node_t node;
          rd_pend_t item;
          // copied first, because the entry may be deleted below
          pick = ready[rnd_range(0, ready.size()-1)];
          item = rd_pend[pick];
          node = mem[longint'(item.addr>>7)+longint'(item.beat/BEATS)];
          rd_valid <= 1'b1;
          rd_data  <= node[AXI_DW*(item.beat%BEATS)+:AXI_DW];
          rd_err   <= 1'b0;
          rd_user  <= item.user;
          rd_beat  <= RD_BEAT_W'(item.beat);
          rd_last  <= (item.beat == item.beats - 1);
          if (item.beat == item.beats - 1) rd_pend.delete(pick);
          else rd_pend[pick].beat = item.beat + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Match byte writes
  // ===========================================================================

  wr_req_rec_t wr_reqs[$];
  wr_resp_t    wr_resps[$];

  function automatic void release_write(int slot, bit above, bit in_floor);
    wr_held--;
    held_of_slot[slot]--;
    if (!above) below_of_slot[slot]--;
    if (in_floor) floor_used--;
    else if (floors_on) shared_used--;
  endfunction

  // A request still offered in the next cycle must be the same request,
  // unless it was sent above its floor, which the client may withdraw.
  logic     offered_q = 1'b0;
  mem_req_t offered_req_q;

  always @(posedge clk) begin
    if (rst_n && offered_q) begin
      if (!wr_req_valid) begin
        if (!offered_req_q.above_floor) fail("a match write below its floor was withdrawn");
        withdrawals++;
      end else if (wr_req != offered_req_q) begin
        fail("a match write request changed before the port took it");
      end
    end
    offered_q     <= rst_n && wr_req_valid && !wr_req_ready;
    offered_req_q <= wr_req;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_resp_valid <= 1'b0;
      wr_reqs.delete();
      wr_resps.delete();
      wr_held     = 0;
      floor_used  = 0;
      shared_used = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        below_of_slot[slot] = 0;
        held_of_slot[slot]  = 0;
      end
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        int  slot;
        bit  in_floor;
        slot     = int'(wr_req.tag.slot);
        in_floor = floors_on && !wr_req.above_floor && floor_used < port_floor;
        if (floors_on && !wr_req.above_floor && below_of_slot[slot] != 0) begin
          fail($sformatf("slot %0d sent a second match write below its floor of one", slot));
        end
        if (floors_on && wr_req.above_floor && shared_closed) begin
          fail("a match write above the floor taken while the shared part is full");
        end
        if (!wr_req.above_floor) below_of_slot[slot]++;
        if (in_floor) floor_used++;
        else if (floors_on) shared_used++;
        held_of_slot[slot]++;
        if (held_of_slot[slot] > max_held_of_slot[slot]) max_held_of_slot[slot] = held_of_slot[slot];
        wr_held++;
        match_writes_of[wr_req.tag.slot]++;
        if (!wr_req.scratch || wr_req.host || wr_req.len != 0) fail("match write request fields");
        if (wr_req.ctx != slot_job[wr_req.tag.slot].ctx) fail("match write context");
        wr_reqs.push_back('{addr: wr_req.addr, tag: wr_req.tag, user: wr_req.user,
                            above: wr_req.above_floor, in_floor: in_floor});
      end
      if (wr_data_valid && wr_data_ready) begin
        if (wr_reqs.size() == 0) begin
          fail("match write data before its request");
        end else begin
          wr_req_rec_t request;
          longint node;
          int page;
          int slot;
          int lane;
          node_t value;
          node_fields_t fields;
          request = wr_reqs.pop_front();
          node = longint'(request.addr >> 7);
          page = int'((request.addr >> 12) - addr_t'(SCRATCH_BASE));
          slot = int'(request.tag.slot);
          lane = int'(request.addr[6:0]);
          match_writes++;
          if (request.addr % BEAT_BYTES != 0) fail("match write not beat aligned");
          if (page < 0 || page >= POOL_PAGES || page_owner[page] != slot)
            fail("match write outside the log");
          value  = mem[node];
          fields = node_unpack(value);
          if (int'(fields.index) < ONCHIP_NODES)
            fail($sformatf("match write to node %0d, which has on-chip bits", fields.index));
          for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
            if (wr_strb[byte_index]) begin
              int offset;
              offset = lane + byte_index;
              if (offset < NODE_MATCH_OFF || offset >= NODE_MATCH_OFF + ROWS)
                fail($sformatf("match write strobes byte %0d", offset));
              else if (wr_data[8*byte_index+:8] != 8'd1) fail("match byte value");
              value[8*offset+:8] = wr_data[8*byte_index+:8];
            end
          end
          mem[node] = value;
          wr_resps.push_back('{tag: request.tag, user: request.user, above: request.above,
                             in_floor: request.in_floor,
                             due: cycle + rnd_range(wr_lat_min, wr_lat_max)});
        end
      end
      // A request taken in this cycle counts before the next ready. With
      // floors on, the port judges only a request it sees, so the ready
      // after a take or an empty cycle is low.
      wr_req_ready <= chance(wr_ready_pct) &&
          (!wr_cap_on || wr_held + int'(wr_req_valid && wr_req_ready) < wr_cap) &&
          (!floors_on || (wr_req_valid && !wr_req_ready && port_takes(wr_req)));
      wr_data_ready <= chance(wr_ready_pct);

      // The response of a dead tag is discarded when the memory gives it,
      // and its write stays held at the port until then.
      for (int index = wr_resps.size() - 1; index >= 0; index--) begin
        if (!tag_live(wr_resps[index].tag) && wr_resps[index].due <= cycle &&
            !slot_held(int'(wr_resps[index].tag.slot))) begin
          release_write(int'(wr_resps[index].tag.slot), wr_resps[index].above,
                        wr_resps[index].in_floor);
          wr_resps.delete(index);
        end
      end
      wr_resp_valid <= 1'b0;
      foreach (wr_resps[index]) begin
        if (wr_resps[index].due <= cycle && !slot_held(int'(wr_resps[index].tag.slot))) begin
          wr_resp_t resp;
          resp = wr_resps[index];
          wr_resps.delete(index);
          release_write(int'(resp.tag.slot), resp.above, resp.in_floor);
          wr_resp_valid <= 1'b1;
          wr_resp_user  <= resp.user;
          wr_resp_err   <= 1'b0;
          break;
        end
      end
    end
  end

  // ===========================================================================
  // Next page lookups
  // ===========================================================================

  next_pend_t next_pend[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      next_ready      <= 1'b0;
      next_resp_valid <= 1'b0;
      next_pend.delete();
    end else begin
      if (next_valid && next_ready) begin
        next_pend.push_back('{page: next_page, due: cycle + rnd_range(1, 12)});
      end
      next_ready      <= chance(60);
      next_resp_valid <= 1'b0;
      if (next_pend.size() != 0 && next_pend[0].due <= cycle) begin
        next_pend_t request;
        int slot;
        int found;
        request = next_pend.pop_front();
        slot    = page_owner[request.page];
        found   = -1;
        if (slot < 0) begin
          fail($sformatf("next lookup of free page %0d", request.page));
        end else begin
          foreach (log_pages[slot][position]) begin
            if (log_pages[slot][position] == int'(request.page)) found = position;
          end
          if (found + 1 >= log_pages[slot].size()) fail("next lookup past the list end");
        end
        next_resp_valid <= 1'b1;
        next_resp_page  <= (found >= 0 && found + 1 < log_pages[slot].size()) ?
            page_idx_t'(log_pages[slot][found+1]) : '0;
      end
    end
  end

  // ===========================================================================
  // Scan done pulses
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) if (scan_done[slot]) scan_done_seen[slot]++;
    end
  end

  // ===========================================================================
  // Outputs in reset
  // ===========================================================================

  logic rst_n_q = 1'b1;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q) begin
      if (walk_ready || res_valid || rd_req_valid || wr_req_valid || wr_data_valid || next_valid ||
          busy != '0 || scan_done != '0) begin
        fail("engine active in reset");
      end
    end
  end

  // ===========================================================================
  // Job control
  // ===========================================================================

  // The log of a slot is acknowledged at its due cycle.
  longint ack_due[SLOTS];

  always @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (ack_due[slot] >= 0 && cycle >= ack_due[slot]) begin
        log_acked[slot] <= 1'b1;
        ack_due[slot] = -1;
      end
    end
  end

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic start_job(int slot, join_type_e join_type);
    slot_state[slot].active       <= 1'b1;
    slot_state[slot].epoch        <= slot_state[slot].epoch + 1'b1;
    slot_state[slot].kill         <= 1'b0;
    slot_job[slot].ctx            <= ctx_t'(rnd());
    slot_job[slot].plan.join_type <= join_type;
    log_acked[slot]               <= 1'b0;
    ack_due[slot]  = -1;
    job_type[slot] = join_type;
    job_on[slot]   = 1'b1;
    @(posedge clk);
  endtask

  // waits until the slot's walks are all taken and the engine is idle for it
  task automatic wait_idle(int slot, int limit);
    int quiet;
    longint start;
    start = cycle;
    while (walks_taken[slot] != walks_sent[slot]) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "slot %0d: walks not taken (%0d of %0d, start %0d limit %0d)",
             slot,
             walks_taken[slot],
             walks_sent[slot],
             start,
             limit
             ));
        return;
      end
    end
    quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      quiet = busy[slot] ? 0 : quiet + 1;
      if (cycle - start > limit) begin
        fail($sformatf("slot %0d: still busy after %0d cycles", slot, limit));
        return;
      end
    end
  endtask

  task automatic run_scan(int slot, int limit);
    int seen;
    longint start;
    seen = scan_done_seen[slot];
    model_scan(slot);
    log_first_page[slot] <= page_idx_t'(log_pages[slot][0]);
    log_nodes[slot]      <= log_count[slot];
    scan_start[slot]     <= 1'b1;
    scanning[slot] = 1'b1;
    @(posedge clk);
    scan_start[slot] <= 1'b0;
    start = cycle;
    while (scan_done_seen[slot] == seen) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("slot %0d: scan did not end", slot));
        scanning[slot] = 1'b0;
        return;
      end
    end
    scanning[slot] = 1'b0;
    if (scan_done_seen[slot] != seen + 1) fail("more than one scan done pulse");
  endtask

  // As the job-end controller does, the slot is cleared only once the memory
  // port holds none of its writes.
  task automatic end_job(int slot, bit partial);
    epoch_t epoch;
    longint start;
    epoch = slot_state[slot].epoch;
    wait_cycles(2);
    start = cycle;
    while (rst_n && held_of_slot[slot] != 0) begin
      @(posedge clk);
      if (cycle - start > 400_000) begin
        fail($sformatf("slot %0d: the port still holds %0d match writes", slot,
                       held_of_slot[slot]));
        break;
      end
    end
    check_job(slot, epoch, partial);
    slot_clear[slot]        <= 1'b1;
    slot_state[slot].active <= 1'b0;
    log_acked[slot]         <= 1'b0;
    @(posedge clk);
    slot_clear[slot] <= 1'b0;
    @(posedge clk);
    free_pages(slot);
    job_on[slot] = 1'b0;
  endtask

  // One whole job: log, ack after a delay, walks, scan for outer joins.
  task automatic run_job(int slot, join_type_e join_type, int nodes, int buckets, int keys,
                         int walks, int match_pct, int ack_delay);
    start_job(slot, join_type);
    build_log(slot, nodes, buckets, keys, 0, 0);
    ack_due[slot] = cycle + longint'(ack_delay);
    for (int count = 0; count < walks; count++) begin
      queue_walk(slot, match_pct, 20);
      if (chance(30)) wait_cycles(rnd_range(0, 4));
    end
    wait_idle(slot, 400_000);
    if (join_type inside {JT_RIGHT, JT_FULL}) run_scan(slot, 400_000);
    wait_idle(slot, 10_000);
    end_job(slot, 1'b0);
  endtask

  function automatic join_type_e any_join_type();
    return join_type_e'(rnd_range(0, 5));
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // The per-slot part of each test, started once for every slot.
  task automatic slot_thread(string test, int slot, int round);
    case (test)
      "joins": begin
        run_job(slot, any_join_type(), rnd_range(1, 120), rnd_range(1, 24), rnd_range(1, 3),
                rnd_range(20, 200), 60, rnd_range(0, 300));
      end
      // walks of slot 0 arrive long before its log is acknowledged
      "ack_wait": begin
        run_job(slot, any_join_type(), rnd_range(8, 64), rnd_range(2, 8), 2, rnd_range(40, 120), 70,
                (slot == 0) ? 3000 : rnd_range(0, 20));
      end
      // all build keys equal: chains of hundreds of nodes, four matches a node
      "equal_keys": begin
        join_type_e types[4] = '{JT_INNER, JT_FULL, JT_SEMI, JT_RIGHT};
        run_job(slot, types[(slot+round)%4], rnd_range(200, 320), 1, 1, rnd_range(6, 12), 90,
                rnd_range(0, 50));
      end
      "scan_kill": begin
        if (slot != round % SLOTS) begin
          run_job(slot, any_join_type(), rnd_range(20, 120), rnd_range(2, 10), 2, rnd_range(40, 120
                  ), 60, rnd_range(0, 40));
        end else begin
          scan_kill_job(slot);
        end
      end
      "kill": begin
        if (slot != round % SLOTS) begin
          run_job(slot, any_join_type(), rnd_range(20, 120), rnd_range(2, 10), 2, rnd_range(40, 120
                  ), 60, rnd_range(0, 40));
        end else begin
          kill_job(slot);
        end
      end
      default: $fatal(1, "no slot thread for %s", test);
    endcase
  endtask

  task automatic spawn(string test, int slot, int round);
    fork
      slot_thread(test, slot, round);
    join_none
  endtask

  task automatic run_rounds(string test, int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) spawn(test, slot, round);
      wait fork;
    end
  endtask

  // A slot is killed with many walks in flight; the others finish normally.
  task automatic kill_job(int slot);
    longint start;
    start_job(slot, chance(50) ? JT_FULL : JT_INNER);
    build_log(slot, rnd_range(100, 300), rnd_range(1, 3), 1, 0, 0);
    log_acked[slot] <= 1'b1;
    for (int count = 0; count < 120; count++) queue_walk(slot, 80, 10);
    while (walks_taken[slot] < 60) @(posedge clk);
    wait_cycles(rnd_range(100, 800));
    // half the time the slot is cleared and released without a kill
    if (chance(50)) begin
      slot_state[slot].kill       <= 1'b1;
      slot_state[slot].kill_epoch <= slot_state[slot].epoch;
      @(posedge clk);
    end else begin
      slot_clear[slot]        <= 1'b1;
      slot_state[slot].active <= 1'b0;
      @(posedge clk);
      slot_clear[slot] <= 1'b0;
    end
    // walks still queued for the dead tag are offered and dropped
    start = cycle;
    wait_idle(slot, 100_000);
    $display("- slot %0d idle %0d cycles after the kill", slot, cycle - start);
    end_job(slot, 1'b1);
  endtask

  // A full outer join is killed while its log scan has bursts outstanding.
  int scan_kills = 0;

  task automatic scan_kill_job(int slot);
    longint start;
    int     seen;
    start_job(slot, JT_FULL);
    build_log(slot, rnd_range(150, 400), rnd_range(2, 8), 2, 0, 0);
    log_acked[slot] <= 1'b1;
    for (int count = 0; count < 40; count++) queue_walk(slot, 70, 20);
    wait_idle(slot, 400_000);
    seen = scan_done_seen[slot];
    model_scan(slot);
    log_first_page[slot] <= page_idx_t'(log_pages[slot][0]);
    log_nodes[slot]      <= log_count[slot];
    scan_start[slot]     <= 1'b1;
    scanning[slot] = 1'b1;
    @(posedge clk);
    scan_start[slot] <= 1'b0;
    wait_cycles(rnd_range(20, 300));
    if (scan_done_seen[slot] == seen) scan_kills++;
    if (chance(50)) begin
      slot_state[slot].kill       <= 1'b1;
      slot_state[slot].kill_epoch <= slot_state[slot].epoch;
      @(posedge clk);
    end else begin
      slot_clear[slot]        <= 1'b1;
      slot_state[slot].active <= 1'b0;
      @(posedge clk);
      slot_clear[slot] <= 1'b0;
    end
    start = cycle;
    wait_idle(slot, 100_000);
    scanning[slot] = 1'b0;
    $display("- slot %0d idle %0d cycles after the scan kill", slot, cycle - start);
    end_job(slot, 1'b1);
  endtask

  // Reset in mid-traffic, then new jobs whose first walk waits in reset.
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        start_job(slot, any_join_type());
        build_log(slot, rnd_range(60, 200), rnd_range(1, 6), 1, 0, 0);
        log_acked[slot] <= 1'b1;
        for (int count = 0; count < 80; count++) queue_walk(slot, 80, 20);
      end
      while (walks_taken[SLOTS-1] < 40) @(posedge clk);
      wait_cycles(rnd_range(0, 60));
      rst_n <= 1'b0;
      walk_queue.delete();
      walk_wait = 0;
      walk_valid <= 1'b0;
      wait_cycles(rnd_range(2, 6));
      for (int slot = 0; slot < SLOTS; slot++) begin
        walks_sent[slot]  = 0;
        walks_taken[slot] = 0;
        end_job(slot, 1'b1);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        start_job(slot, any_join_type());
        build_log(slot, rnd_range(20, 100), rnd_range(1, 12), 2, 0, 0);
        log_acked[slot] <= 1'b1;
      end
      walk_gap_max = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int count = 0; count < 30; count++) queue_walk(slot, 70, 20);
      end
      wait_cycles(2);
      if (!walk_valid) fail("no walk offered in reset");
      rst_n <= 1'b1;
      @(posedge clk);
      if (!walk_ready) fail("walk not taken in the first cycle after reset");
      walk_gap_max = 3;
      for (int slot = 0; slot < SLOTS; slot++) begin
        wait_idle(slot, 400_000);
        if (job_type[slot] inside {JT_RIGHT, JT_FULL}) run_scan(slot, 400_000);
        wait_idle(slot, 10_000);
        end_job(slot, 1'b0);
      end
    end
  endtask

  // A log longer than the on-chip bits: one hot chain crosses node 8,192.
  task automatic test_match_boundary();
    res_ready_pct = 90;
    walk_gap_max  = 1;
    for (int pass = 0; pass < 2; pass++) begin
      int slot;
      slot = pass % SLOTS;
      start_job(slot, pass == 0 ? JT_RIGHT : JT_FULL);
      build_log(slot, ONCHIP_NODES + 96, 40, 2, ONCHIP_NODES - 24, 48);
      log_acked[slot] <= 1'b1;
      for (int count = 0; count < 60; count++) begin
        chain_walk_t item;
        item           = '0;
        item.tag       = '{slot: slot_t'(slot), epoch: slot_state[slot].epoch};
        item.kind      = KIND_PROBE;
        item.join_type = job_type[slot];
        item.row       = row_t'(row_counter++);
        item.key       = chance(85) ? bucket_keys[slot][rnd_range(0, 1)] : rnd_key();
        item.head      = log_ptr(slot, bucket_head[slot][0]);
        item.matched   = chance(10);
        model_walk(item, slot, bucket_head[slot][0]);
        walks_sent[slot]++;
        walk_queue.push_back('{walk: item, gap: rnd_range(0, 2)});
      end
      wait_idle(slot, 400_000);
      if (match_writes == 0) fail("no match byte write beyond the on-chip bits");
      run_scan(slot, 1_000_000);
      wait_idle(slot, 10_000);
      end_job(slot, 1'b0);
    end
  endtask

  // Slot 0's match byte writes get no response, as from a slow target, while
  // the memory applies the port's cap on the client. Slot 1 then runs an
  // inner join, whose walks must keep moving and complete before slot 0's
  // responses are released.
  localparam int MATCH_HOLD_BOUND = 50_000;

  task automatic test_match_hold();
    int     walks;
    longint start;
    res_ready_pct = 90;
    walk_gap_max  = 1;
    wr_lat_min    = 50;
    wr_lat_max    = 200;
    wr_cap_on     = 1'b1;
    held_slot     = 0;

    // more walks of slot 0 than it may hold entries would stop the driver
    walks         = SMALL ? 20 : 40;
    start_job(0, JT_RIGHT);
    build_log(0, ONCHIP_NODES + 96, 40, 2, ONCHIP_NODES - 24, 48);
    log_acked[0] <= 1'b1;
    for (int count = 0; count < walks; count++) begin
      chain_walk_t item;
      item           = '0;
      item.tag       = '{slot: slot_t'(0), epoch: slot_state[0].epoch};
      item.kind      = KIND_PROBE;
      item.join_type = JT_RIGHT;
      item.row       = row_t'(row_counter++);
      item.key       = chance(85) ? bucket_keys[0][rnd_range(0, 1)] : rnd_key();
      item.head      = log_ptr(0, bucket_head[0][0]);
      item.matched   = chance(10);
      model_walk(item, 0, bucket_head[0][0]);
      walks_sent[0]++;
      walk_queue.push_back('{walk: item, gap: rnd_range(0, 2)});
    end
    start = cycle;
    while (walks_taken[0] != walks_sent[0] || match_writes_of[0] == 0) begin
      @(posedge clk);
      if (cycle - start > MATCH_HOLD_BOUND) begin
        $fatal(1, "slot 0: %0d of %0d walks taken, %0d match writes", walks_taken[0],
               walks_sent[0], match_writes_of[0]);
      end
    end
    wait_cycles(2000);

    start_job(1, JT_INNER);
    build_log(1, 100, 8, 2, 0, 0);
    log_acked[1] <= 1'b1;
    for (int count = 0; count < 100; count++) queue_walk(1, 60, 20);
    start = cycle;
    while (walks_taken[1] != walks_sent[1] || busy[1]) begin
      @(posedge clk);
      if (cycle - start > MATCH_HOLD_BOUND) begin
        $fatal(1, "slot 1: %0d of %0d walks taken in %0d cycles beside slot 0's %0d held match writes",
               walks_taken[1], walks_sent[1], MATCH_HOLD_BOUND, match_writes_of[0]);
      end
    end
    $display("- match_hold: slot 1 done in %0d cycles beside slot 0's %0d held match writes",
             cycle - start, match_writes_of[0]);
    end_job(1, 1'b0);

    held_slot = -1;
    wait_idle(0, 400_000);
    run_scan(0, 1_000_000);
    wait_idle(0, 10_000);
    end_job(0, 1'b0);
  endtask

  // A right outer join whose log runs past the on-chip bits, with walks down
  // its hot chain, so its matches past node 8,192 write match bytes.
  task automatic start_far_walks(int slot, int walks);
    start_job(slot, JT_RIGHT);
    build_log(slot, ONCHIP_NODES + 96, 40, 2, ONCHIP_NODES - 24, 48);
    log_acked[slot] <= 1'b1;
    for (int count = 0; count < walks; count++) begin
      chain_walk_t item;
      item           = '0;
      item.tag       = '{slot: slot_t'(slot), epoch: slot_state[slot].epoch};
      item.kind      = KIND_PROBE;
      item.join_type = JT_RIGHT;
      item.row       = row_t'(row_counter++);
      item.key       = chance(85) ? bucket_keys[slot][rnd_range(0, 1)] : rnd_key();
      item.head      = log_ptr(slot, bucket_head[slot][0]);
      item.matched   = chance(10);
      model_walk(item, slot, bucket_head[slot][0]);
      walks_sent[slot]++;
      walk_queue.push_back('{walk: item, gap: rnd_range(0, 2)});
    end
  endtask

  task automatic wait_walks_done(int slot, string what);
    longint start;
    start = cycle;
    while (walks_taken[slot] != walks_sent[slot] || busy[slot]) begin
      @(posedge clk);
      if (cycle - start > MATCH_HOLD_BOUND) begin
        $fatal(1, "slot %0d: %0d of %0d walks taken and %0d match writes in %0d cycles %s",
               slot, walks_taken[slot], walks_sent[slot], match_writes_of[slot],
               MATCH_HOLD_BOUND, what);
      end
    end
    $display("- slot %0d done in %0d cycles with %0d match writes %s", slot, cycle - start,
             match_writes_of[slot], what);
  endtask

  // The port's shared part is full of other clients' writes, and slot 0's
  // match byte responses are held. Slot 0 keeps its one floor write at the
  // port and its writes above the floor wait, while slot 1's match writes
  // still go out through its own floor and its join completes.
  task automatic test_match_floors();
    longint start;
    res_ready_pct = 90;
    walk_gap_max  = 1;
    wr_lat_min    = 50;
    wr_lat_max    = 200;
    wr_cap_on     = 1'b1;
    floors_on     = 1'b1;
    shared_closed = 1'b1;
    held_slot     = 0;

    start_far_walks(0, SMALL ? 20 : 40);
    start = cycle;
    while (walks_taken[0] != walks_sent[0] || match_writes_of[0] == 0) begin
      @(posedge clk);
      if (cycle - start > MATCH_HOLD_BOUND) begin
        $fatal(1, "slot 0: %0d of %0d walks taken, %0d match writes", walks_taken[0],
               walks_sent[0], match_writes_of[0]);
      end
    end
    wait_cycles(2000);
    if (held_of_slot[0] != 1) begin
      $fatal(1, "slot 0 holds %0d match writes at the port, expected its floor of 1",
             held_of_slot[0]);
    end

    start_far_walks(1, 40);
    wait_walks_done(1, "beside slot 0's floor write, with the shared part full");
    $display("- match_floors: slot 0 held %0d, %0d withdrawals", held_of_slot[0], withdrawals);
    if (match_writes_of[1] < 2) $fatal(1, "slot 1 wrote fewer than two match writes");
    if (match_writes_of[0] != 1) begin
      $fatal(1, "slot 0 had %0d match writes taken with the shared part full",
             match_writes_of[0]);
    end
    run_scan(1, 1_000_000);
    wait_idle(1, 10_000);
    end_job(1, 1'b0);

    shared_closed = 1'b0;
    held_slot     = -1;
    wait_idle(0, 400_000);
    run_scan(0, 1_000_000);
    wait_idle(0, 10_000);
    end_job(0, 1'b0);
  endtask

  // Slot 0's match byte responses are held until it holds its slot cap of
  // writes, and its job is then killed. The port keeps its writes, and so
  // does its count, while slot 1 (large build) holds its own writes too.
  // The last slot's join must still complete through its floor. Every write
  // is released at the end, and slot 0 is cleared only after that.
  localparam int MATCH_SLOT_CAP = mhj_mem_port_pkg::wr_credit(BUILD, WR_MATCH) - (SLOTS - 1);

  task automatic test_match_kill_held();
    longint start;
    int     last_slot;
    res_ready_pct = 90;
    walk_gap_max  = 1;
    wr_lat_min    = 50;
    wr_lat_max    = 200;
    wr_cap_on     = 1'b1;
    floors_on     = 1'b1;
    last_slot     = SLOTS - 1;
    held_mask     = '1;
    held_mask[last_slot] = 1'b0;

    start_far_walks(0, SMALL ? 20 : 40);
    start = cycle;
    while (held_of_slot[0] < MATCH_SLOT_CAP) begin
      @(posedge clk);
      if (cycle - start > MATCH_HOLD_BOUND) begin
        $fatal(1, "slot 0 reached %0d held match writes, not its slot cap of %0d",
               held_of_slot[0], MATCH_SLOT_CAP);
      end
    end
    slot_state[0].kill       <= 1'b1;
    slot_state[0].kill_epoch <= slot_state[0].epoch;
    @(posedge clk);
    wait_idle(0, 100_000);
    wait_cycles(200);

    if (SLOTS > 2) start_far_walks(1, 40);
    start_far_walks(last_slot, 40);
    wait_walks_done(last_slot, "beside killed slot 0's held match writes");
    $display("- match_kill_held: killed slot 0 held %0d, slot 1 at most %0d", held_of_slot[0],
             max_held_of_slot[1]);
    if (held_of_slot[0] != MATCH_SLOT_CAP) $fatal(1, "slot 0's held writes left the port");
    if (match_writes_of[last_slot] < 2) $fatal(1, "the last slot wrote fewer than two match writes");
    if (SLOTS > 2 && max_held_of_slot[1] != 1) begin
      $fatal(1, "slot 1 held %0d match writes beside slot 0's whole share, expected its floor of 1",
             max_held_of_slot[1]);
    end
    run_scan(last_slot, 1_000_000);
    wait_idle(last_slot, 10_000);
    end_job(last_slot, 1'b0);

    held_mask = '0;
    end_job(0, 1'b1);
    if (SLOTS > 2) begin
      wait_idle(1, 400_000);
      run_scan(1, 1_000_000);
      wait_idle(1, 10_000);
      end_job(1, 1'b0);
    end
  endtask

  // ===========================================================================
  // Output room
  // ===========================================================================

  localparam int ROOM_HOLD_BOUND = 50_000;

  task automatic withdraw_room(int slot);
    out_room[slot] <= 1'b0;
    past_room[slot] = 0;
    @(posedge clk);
  endtask

  task automatic restore_room(int slot);
    out_room[slot] <= 1'b1;
    out_stuck = 1'b0;
    @(posedge clk);
  endtask

  // Slot 1 runs an inner join of 100 walks, which must end within the bound.
  task automatic side_join(string phase);
    longint start;
    start_job(1, JT_INNER);
    build_log(1, 100, 8, 2, 0, 0);
    log_acked[1] <= 1'b1;
    for (int count = 0; count < 100; count++) queue_walk(1, 60, 20);
    start = cycle;
    while (walks_taken[1] != walks_sent[1] || busy[1]) begin
      @(posedge clk);
      if (cycle - start > ROOM_HOLD_BOUND) begin
        $fatal(1, "%s: slot 1 has %0d of %0d walks taken and is busy after %0d cycles", phase,
               walks_taken[1], walks_sent[1], ROOM_HOLD_BOUND);
      end
    end
    $display("- %s: slot 1 done in %0d cycles beside slot 0 without room", phase, cycle - start);
    end_job(1, 1'b0);
  endtask

  // Slot 0 runs a full outer join whose walks follow a chain of 200 nodes of
  // equal keys, four pairs a node. Its output room is withdrawn once it has
  // written 200 pairs, and again once its log scan has written 40. Both
  // times slot 1's join must end while slot 0 is without room, and slot 0
  // may write no more pairs than are past the engine's node step.
  task automatic test_room_hold();
    int walks;
    res_ready_pct = 90;
    walk_gap_max  = 1;
    walks         = SMALL ? 20 : 40;
    start_job(0, JT_FULL);
    build_log(0, 400, 8, 1, 0, 200);
    log_acked[0] <= 1'b1;
    for (int count = 0; count < walks; count++) begin
      chain_walk_t item;
      item           = '0;
      item.tag       = '{slot: slot_t'(0), epoch: slot_state[0].epoch};
      item.kind      = KIND_PROBE;
      item.join_type = JT_FULL;
      item.row       = row_t'(row_counter++);
      item.key       = bucket_keys[0][0];
      item.head      = log_ptr(0, bucket_head[0][0]);
      model_walk(item, 0, bucket_head[0][0]);
      walks_sent[0]++;
      walk_queue.push_back('{walk: item, gap: rnd_range(0, 1)});
    end
    while (pairs_of[0] < 200) @(posedge clk);
    withdraw_room(0);
    side_join("walks");
    wait_cycles(200);
    $display("- walks: slot 0 wrote %0d pairs after its room fell", past_room[0]);
    if (walks_taken[0] != walks_sent[0] || !busy[0]) fail("slot 0's walks ended without room");
    restore_room(0);
    wait_idle(0, 400_000);

    fork
      run_scan(0, 1_000_000);
      begin
        while (scan_pairs_of[0] < 40) @(posedge clk);
        withdraw_room(0);
        side_join("scan");
        wait_cycles(200);
        $display("- scan: slot 0 wrote %0d pairs after its room fell", past_room[0]);
        if (scan_done_seen[0] != 0) fail("slot 0's scan ended without room");
        restore_room(0);
      end
    join
    wait_idle(0, 10_000);
    end_job(0, 1'b0);
    $display("- room_hold: at most %0d pairs of a slot after its room fell, %0d allowed",
             past_room_peak, ROOM_ALLOWANCE);
  endtask

  // ===========================================================================
  // Log scan beside walks that hold the entries
  // ===========================================================================

  localparam int SCAN_FLOOR_BOUND = 30_000;

  // Slot 0's walks probe a chain of 600 nodes with keys that match nothing,
  // until slot 0 holds its cap of chain engine entries. Slot 1 then runs a
  // right outer join, and its log scan must end within the bound while slot
  // 0 still walks, in bursts of at most its floor of entries.
  task automatic test_scan_floor();
    longint start;
    rd_lat_min   = 20;
    rd_lat_max   = 60;
    walk_gap_max = 0;
    start_job(0, JT_INNER);
    build_log(0, 600, 1, 1, 0, 0);
    log_acked[0] <= 1'b1;
    for (int count = 0; count < ENTRY_CAP; count++) begin
      chain_walk_t item;
      item           = '0;
      item.tag       = '{slot: slot_t'(0), epoch: slot_state[0].epoch};
      item.kind      = KIND_PROBE;
      item.join_type = JT_INNER;
      item.row       = row_t'(row_counter++);
      item.key       = rnd_key();
      item.head      = log_ptr(0, bucket_head[0][0]);
      model_walk(item, 0, bucket_head[0][0]);
      walks_sent[0]++;
      walk_queue.push_back('{walk: item, gap: 0});
    end
    start = cycle;
    while (walks_taken[0] != ENTRY_CAP) begin
      @(posedge clk);
      if (cycle - start > 10_000) $fatal(1, "slot 0's walks not taken");
    end
    wait_cycles(4);
    if (walk_accept[0]) fail("slot 0 may take an entry past its cap");

    start_job(1, JT_RIGHT);
    build_log(1, 64, 16, 2, 0, 0);
    log_acked[1] <= 1'b1;
    for (int count = 0; count < 20; count++) queue_walk(1, 60, 20);
    wait_idle(1, SCAN_FLOOR_BOUND);
    scan_burst_peak[1] = 0;
    start = cycle;
    run_scan(1, SCAN_FLOOR_BOUND);
    $display("- scan_floor: slot 1 scanned %0d nodes in %0d cycles, bursts of at most %0d nodes",
             log_count[1], cycle - start, scan_burst_peak[1]);
    if (scan_burst_peak[1] > ENTRY_FLOOR)
      fail($sformatf("scan bursts of %0d nodes beside a slot at its cap", scan_burst_peak[1]));
    if (!busy[0] || walk_accept[0]) fail("slot 0 no longer held its cap when the scan ended");
    wait_idle(1, 10_000);
    end_job(1, 1'b0);
    wait_idle(0, 1_000_000);
    end_job(0, 1'b0);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    longint seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "joins";
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (seed * 64'hD6E8_FEB8_6659_FD93);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    for (int page = 0; page < POOL_PAGES; page++) page_owner[page] = -1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot]     = '0;
      slot_job[slot]       = '0;
      log_first_page[slot] = '0;
      log_nodes[slot]      = '0;
      walks_sent[slot]     = 0;
      walks_taken[slot]    = 0;
      scan_done_seen[slot] = 0;
      scanning[slot]       = 1'b0;
      scan_burst_peak[slot] = 0;
      pairs_of[slot]       = 0;
      scan_pairs_of[slot]  = 0;
      past_room[slot]      = 0;
      job_on[slot]         = 1'b0;
      ack_due[slot]        = -1;
      match_writes_of[slot] = 0;
      below_of_slot[slot]  = 0;
      held_of_slot[slot]   = 0;
      max_held_of_slot[slot] = 0;
    end
    walk_valid = 1'b0;
    walk       = '0;
    log_acked  = '0;
    scan_start = '0;
    slot_clear = '0;
    out_room   = '1;

    repeat (5) @(posedge clk);
    if (walk_ready) fail("walk ready in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "joins":          run_rounds(test_name, 6);
      "ack_wait": begin
        rd_lat_min = 2;
        rd_lat_max = 6;
        run_rounds(test_name, 3);
      end
      "equal_keys": begin
        res_ready_pct = 40;
        run_rounds(test_name, 2);
      end
      "match_boundary": test_match_boundary();
      "match_hold":     test_match_hold();
      "match_floors":   test_match_floors();
      "match_kill_held": test_match_kill_held();
      "room_hold":      test_room_hold();
      "scan_floor":     test_scan_floor();
      "reset":          test_reset();
      "kill": begin
        rd_lat_min = 20;
        rd_lat_max = 200;
        run_rounds(test_name, 4);
      end
      "scan_kill": begin
        rd_lat_min = 20;
        rd_lat_max = 200;
        run_rounds(test_name, 2 * SLOTS);
      end
      default:          $fatal(1, "unknown test %s", test_name);
    endcase

    wait_cycles(20);
    if (results_seen == 0) fail("no results at all");
    if (exp_count.size() != 0)
      fail($sformatf("%0d expected pairs never checked", exp_count.size()));
    if (obs_count.size() != 0) fail($sformatf("%0d observed pairs of no job", obs_count.size()));
    $display("- %0d results, %0d match byte writes, %0d cycles", results_seen, match_writes, cycle);
    $display("- log scan: %0d nodes in %0d reads, at most %0d reads outstanding", scan_nodes,
             scan_reads, scan_reads_peak);
    if (scan_nodes > 2 * BURST_NODES && scan_reads_peak < 2) fail("scan bursts never overlapped");
    if (test_name == "scan_kill") begin
      $display("- %0d kills in mid-scan", scan_kills);
      if (scan_kills == 0) fail("no kill met a scan in progress");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
