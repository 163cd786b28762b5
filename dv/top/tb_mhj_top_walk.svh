// =============================================================================
// tb_mhj_top_walk.svh : long chain walk beside other contexts
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int WALK_GAP_LIMIT = 500;
  localparam int WALK_PROBES = 64;
  localparam int WALK_MIN_WINDOW = 20000;
  localparam int WALK_MIN_ACTIVE = 4000;
  localparam int WALK_FANOUT = 16;
`ifdef MHJ_SMALL
  localparam int WALK_ROWS = 1024;
  localparam int WALK_JOIN_BUILD = 1000;
  localparam int WALK_JOIN_PROBE = 6000;
  localparam int WALK_PART_BUILD = 2000;
  localparam int WALK_PART_PROBE = 4000;
  localparam int WALK_SORT_ROWS = 4000;
`else
  localparam int WALK_ROWS = 2000;
  localparam int WALK_JOIN_BUILD = 2000;
  localparam int WALK_JOIN_PROBE = 16000;
  localparam int WALK_PART_BUILD = 3000;
  localparam int WALK_PART_PROBE = 8000;
  localparam int WALK_SORT_ROWS = 16384;
`endif
  localparam int WALK_KINDS = 3;
  localparam string WALK_KIND_NAME[WALK_KINDS] = '{"on-chip join", "partitioned join", "sort"};

  // ===========================================================================
  // Motion of each context on the memory port
  // ===========================================================================

  // A context moves when a request, data beat or response of its own passes
  // the AXI4 port, or a beat of its job passes a shared stage (below). Host addresses belong to the context whose region holds
  // them. A scratch page belongs to the context whose job wrote it last: a
  // write that holds the walked key is the walk's chain log, one that holds a
  // build key of an on-chip join is that join's chain log, one of four
  // strobed bytes or of partition records whose hash field matches the key is
  // the partitioned join's, and any other is the sort's.
  bit     walk_on = 1'b0;
  bit     walk_window = 1'b0;
  bit     walk_stop = 1'b0;
  int     walk_running = 0;
  int     walk_ctx = -1;
  int     walk_part_ctx = -1;
  int     walk_sort_ctx = -1;
  u64_t   walk_key = 0;
  int     walk_join_key[u64_t];
  int     walk_join_logs = 0;
  longint walk_open_at = -1;
  longint walk_close_at = -1;
  int     walk_owner[longint];

  typedef struct {
    u64_t lo;
    u64_t hi;
  } walk_range_t;

  walk_range_t walk_columns[CTXS][$];
  bit          walk_active [CTXS];
  longint      walk_from   [CTXS];
  longint      walk_last   [CTXS];
  longint      walk_worst  [CTXS];
  longint      walk_worst_at[CTXS];
  int          walk_last_kind[CTXS];
  u64_t        walk_last_addr[CTXS];
  string       walk_worst_what[CTXS];
  longint      walk_busy   [CTXS];
  int          walk_spans  [CTXS];
  int          walk_done   [CTXS];

  int          walk_ar_owner[64];
  int          walk_aw_owner[64];
  u64_t        walk_ar_addr[64];
  u64_t        walk_aw_at[64];
  u64_t        walk_aw_addr[$];
  int          walk_aw_len [$];
  int          walk_aw_id  [$];
  bit [  DW-1:0] walk_w_data[$];
  bit [DW/8-1:0] walk_w_strb[$];
  int          walk_w_beat = 0;

  function automatic bit walk_scratch(u64_t addr);
    return iso_scratch_hi != 0 && addr >= iso_scratch_lo && addr <= iso_scratch_hi;
  endfunction

  function automatic int walk_region(u64_t addr);
    if (addr < REGION_BASE || addr >= REGION_BASE + u64_t'(CTXS) * REGION_SIZE) return -1;
    return int'((addr - REGION_BASE) / REGION_SIZE);
  endfunction

  function automatic int walk_read_owner(u64_t addr);
    longint page;
    if (!walk_scratch(addr)) return walk_region(addr);
    page = longint'((addr - iso_scratch_lo) >> 12);
    return walk_owner.exists(page) ? walk_owner[page] : -1;
  endfunction

  function automatic bit walk_is_column(int c, u64_t addr, int len);
    u64_t last;
    last = addr + u64_t'((len + 1) * (DW / 8)) - 1;
    foreach (walk_columns[c][i]) if (addr <= walk_columns[c][i].hi && last >= walk_columns[c][i].lo) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [7:0] walk_byte(bit [DW-1:0] data, int index);
    return data[8*index+:8];
  endfunction

  // Writer of a scratch burst, from its first beat
  function automatic int walk_classify(bit [DW-1:0] data, bit [DW/8-1:0] strobe);
    bit records;
    for (int offset = 0; offset + 8 <= DW / 8; offset++) begin
      u64_t big;
      u64_t little;
      for (int b = 0; b < 8; b++) begin
        big[63-8*b-:8] = walk_byte(data, offset + b);
        little[8*b+:8] = walk_byte(data, offset + b);
      end
      if (big == walk_key || little == walk_key) return walk_ctx;
      if (walk_join_key.exists(big) || walk_join_key.exists(little)) begin
        walk_join_logs++;
        return walk_join_key.exists(big) ? walk_join_key[big] : walk_join_key[little];
      end
    end
    if ($countones(strobe) == 4) return walk_part_ctx;
    records = 1'b0;
    for (int k = 0; k < DW / 256; k++) begin
      key_t       key;
      bit  [31:0] hash;
      bit         zero;
      if (strobe[32*k+:32] == 0) continue;
      if (strobe[32*k+:32] != '1) return walk_sort_ctx;
      for (int b = 0; b < 16; b++) key[127-8*b-:8] = walk_byte(data, 32 * k + b);
      for (int b = 0; b < 4; b++) hash[8*b+:8] = walk_byte(data, 32 * k + 20 + b);
      zero = walk_byte(data, 32 * k + 24) <= 8'd1;
      for (int b = 25; b < 32; b++) if (walk_byte(data, 32 * k + b) != 0) zero = 1'b0;
      if (key_hash(key) != hash || !zero) return walk_sort_ctx;
      records = 1'b1;
    end
    return records ? walk_part_ctx : walk_sort_ctx;
  endfunction

  localparam string WALK_MOVE_NAME[7] = '{"AR", "R", "AW", "W", "B", "start", "beat"};

  function automatic void walk_move(int c, longint when, int kind = 5, u64_t addr = 0);
    if (c < 0 || !walk_window || !walk_active[c]) return;
    if (when - walk_last[c] > walk_worst[c]) begin
      walk_worst[c] = when - walk_last[c];
      walk_worst_at[c] = walk_last[c];
      walk_worst_what[c] = $sformatf("%s %h to %s %h", WALK_MOVE_NAME[walk_last_kind[c]],
                                     walk_last_addr[c], WALK_MOVE_NAME[kind], addr);
    end
    if (when >= walk_last[c]) begin
      walk_last[c] = when;
      walk_last_kind[c] = kind;
      walk_last_addr[c] = addr;
    end
  endfunction

  function automatic void walk_span_start(int c, longint when);
    if (walk_active[c]) return;
    walk_active[c] = 1'b1;
    walk_from[c] = when;
    walk_last[c] = when;
    walk_last_kind[c] = 5;
    walk_last_addr[c] = 0;
    if (walk_window) walk_spans[c]++;
  endfunction

  function automatic void walk_span_end(int c, longint when);
    if (!walk_active[c]) return;
    walk_move(c, when);
    if (walk_window) begin
      walk_busy[c] += when - walk_from[c];
      walk_done[c]++;
    end
    walk_active[c] = 1'b0;
  endfunction

  function automatic void walk_open(longint when);
    walk_window = 1'b1;
    walk_open_at = when;
    for (int c = 0; c < CTXS; c++) begin
      if (!walk_active[c]) continue;
      walk_from[c] = when;
      walk_last[c] = when;
      walk_last_kind[c] = 5;
      walk_last_addr[c] = 0;
      walk_spans[c]++;
    end
  endfunction

  function automatic void walk_close(longint when);
    for (int c = 0; c < CTXS; c++) begin
      if (!walk_active[c]) continue;
      walk_move(c, when);
      walk_busy[c] += when - walk_from[c];
    end
    walk_window = 1'b0;
    walk_close_at = when;
  endfunction

  // A beat of a slot's job that passes the column reader output, a
  // destination queue, the hash table input or output, the result mux or the
  // merge tree output is a move of the slot's context too. A stream that
  // works through data it has already read moves nothing on the memory port,
  // and its own gaps between phases are not stalls. The address of the move
  // names the stage, in this order from 0.
  function automatic bit walk_beat(int s, output int stage);
    stage = 0;
    if (u_dut.tuple_valid && u_dut.tuple_ready && u_dut.tuple_hdr.tag.slot == s) return 1'b1;
    stage = 1;
    for (int d = 0; d < mhj_pkg::NUM_DESTS; d++)
      if (u_dut.dest_valid[d] && u_dut.dest_ready[d] && u_dut.dest_hdr[d].tag.slot == s) return 1'b1;
    stage = 2;
    if (u_dut.ht_in_valid && u_dut.ht_in_ready && u_dut.ht_in_hdr.tag.slot == s) return 1'b1;
    stage = 3;
    if (u_dut.ht_res_valid && u_dut.ht_res_ready && u_dut.ht_res_hdr.tag.slot == s) return 1'b1;
    stage = 4;
    if (u_dut.res_valid && u_dut.res_ready && u_dut.res_hdr.tag.slot == s) return 1'b1;
    stage = 5;
    if (u_dut.mt_valid && u_dut.mt_ready && u_dut.mt_hdr.tag.slot == s) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && walk_on) begin
      for (int s = 0; s < SLOTS; s++) begin
        int stage;
        if (u_dut.slot_state[s].active && walk_beat(s, stage))
          walk_move(int'(u_dut.slot_job[s].ctx), cycle, 6, u64_t'(stage));
      end
    end
  end

  // ===========================================================================
  // Walk trace (+walk_trace)
  // ===========================================================================

  // Each AXI4 request is matched to the client request the memory port took
  // for it, in order, which gives the context the engine issued it for. A
  // scratch request whose context differs from the page owner above is
  // counted and its first few are printed. Every handshake and, for each
  // slot, a word of stage bits a cycle are kept, and the gap of a context
  // that exceeds the limit is printed with them.
  localparam int WALK_TRACE_MISMATCHES = 20;
  localparam int WALK_TRACE_MARGIN = 20;
  localparam int WALK_BITS = 20;
  localparam string WALK_BIT_NAME[WALK_BITS] = '{
      "col_ask", "col_take", "part_ask", "part_take", "chain_ask", "chain_take", "tuple",
      "tuple_move", "dest", "dest_move", "ht_in", "ht_in_move", "ht_res", "ht_res_move",
      "res", "res_move", "out_ask", "out_take", "slot_open", "active"
  };

  typedef struct {
    u64_t addr;
    int   ctx;
    int   client;
  } walk_port_t;

  typedef struct {
    longint when;
    int     kind;
    int     owner;
    int     ctx;
    int     client;
    u64_t   addr;
  } walk_event_t;

  bit          walk_trace = 1'b0;
  walk_port_t  walk_port_rd[$];
  walk_port_t  walk_port_wr[$];
  int          walk_port_rd_ctx[64];
  int          walk_port_rd_client[64];
  int          walk_port_wr_ctx[64];
  int          walk_port_wr_client[64];
  int          walk_mismatch = 0;
  int          walk_unmatched = 0;
  walk_event_t walk_events[$];
  int          walk_bits[$][SLOTS];
  int          walk_bits_ctx[$][SLOTS];
  longint      walk_bits_from = -1;

  initial walk_trace = $test$plusargs("walk_trace");

  // The port request of the next address handshake, skipping requests the
  // window check refused
  function automatic walk_port_t walk_port_match(ref walk_port_t queue[$], input u64_t addr);
    walk_port_t none;
    none = '{addr: addr, ctx: -1, client: -1};
    foreach (queue[i]) begin
      if (queue[i].addr == addr) begin
        walk_port_t found;
        found = queue[i];
        for (int k = 0; k <= i; k++) void'(queue.pop_front());
        return found;
      end
    end
    walk_unmatched++;
    return none;
  endfunction

  function automatic void walk_trace_event(int kind, int owner, int ctx, int client, u64_t addr);
    walk_events.push_back('{when: cycle, kind: kind, owner: owner, ctx: ctx, client: client,
                            addr: addr});
  endfunction

  function automatic void walk_trace_check(string what, u64_t addr, int owner, int ctx);
    if (!walk_scratch(addr) || owner == ctx) return;
    walk_mismatch++;
    if (walk_mismatch <= WALK_TRACE_MISMATCHES)
      $display("[%0d] walk_trace: %s %h charged to ctx %0d, issued for ctx %0d", cycle, what,
               addr, owner, ctx);
  endfunction

  function automatic int walk_slot_bits(int s);
    int word = 0;
    word |= int'(u_dut.rd_req_valid[mhj_pkg::RD_COL] && u_dut.rd_req[mhj_pkg::RD_COL].tag.slot == s) << 0;
    word |= int'(u_dut.rd_req_valid[mhj_pkg::RD_COL] && u_dut.rd_req_ready[mhj_pkg::RD_COL] &&
                 u_dut.rd_req[mhj_pkg::RD_COL].tag.slot == s) << 1;
    word |= int'(u_dut.rd_req_valid[mhj_pkg::RD_PART] && u_dut.rd_req[mhj_pkg::RD_PART].tag.slot == s) << 2;
    word |= int'(u_dut.rd_req_valid[mhj_pkg::RD_PART] && u_dut.rd_req_ready[mhj_pkg::RD_PART] &&
                 u_dut.rd_req[mhj_pkg::RD_PART].tag.slot == s) << 3;
    word |= int'(u_dut.rd_req_valid[mhj_pkg::RD_CHAIN] && u_dut.rd_req[mhj_pkg::RD_CHAIN].tag.slot == s) << 4;
    word |= int'(u_dut.rd_req_valid[mhj_pkg::RD_CHAIN] && u_dut.rd_req_ready[mhj_pkg::RD_CHAIN] &&
                 u_dut.rd_req[mhj_pkg::RD_CHAIN].tag.slot == s) << 5;
    word |= int'(u_dut.tuple_valid && u_dut.tuple_hdr.tag.slot == s) << 6;
    word |= int'(u_dut.tuple_valid && u_dut.tuple_ready && u_dut.tuple_hdr.tag.slot == s) << 7;
    for (int d = 0; d < mhj_pkg::NUM_DESTS; d++) begin
      word |= int'(u_dut.dest_valid[d] && u_dut.dest_hdr[d].tag.slot == s) << 8;
      word |= int'(u_dut.dest_valid[d] && u_dut.dest_ready[d] && u_dut.dest_hdr[d].tag.slot == s) << 9;
    end
    word |= int'(u_dut.ht_in_valid && u_dut.ht_in_hdr.tag.slot == s) << 10;
    word |= int'(u_dut.ht_in_valid && u_dut.ht_in_ready && u_dut.ht_in_hdr.tag.slot == s) << 11;
    word |= int'(u_dut.ht_res_valid && u_dut.ht_res_hdr.tag.slot == s) << 12;
    word |= int'(u_dut.ht_res_valid && u_dut.ht_res_ready && u_dut.ht_res_hdr.tag.slot == s) << 13;
    word |= int'(u_dut.res_valid && u_dut.res_hdr.tag.slot == s) << 14;
    word |= int'(u_dut.res_valid && u_dut.res_ready && u_dut.res_hdr.tag.slot == s) << 15;
    word |= int'(u_dut.wr_req_valid[mhj_pkg::WR_RESULT] &&
                 u_dut.wr_req[mhj_pkg::WR_RESULT].tag.slot == s) << 16;
    word |= int'(u_dut.wr_req_valid[mhj_pkg::WR_RESULT] && u_dut.wr_req_ready[mhj_pkg::WR_RESULT] &&
                 u_dut.wr_req[mhj_pkg::WR_RESULT].tag.slot == s) << 17;
    word |= int'(u_dut.ht_slot_open[s]) << 18;
    word |= int'(u_dut.slot_state[s].active) << 19;
    return word;
  endfunction

  always @(posedge clk) begin
    if (walk_trace && walk_on && rst_n) begin
      int word[SLOTS];
      int ctx_of[SLOTS];
      for (int i = 0; i < mhj_pkg::NUM_RD_CLIENTS; i++)
        if (u_dut.rd_req_valid[i] && u_dut.rd_req_ready[i])
          walk_port_rd.push_back('{addr: u_dut.rd_req[i].addr, ctx: int'(u_dut.rd_req[i].ctx),
                                   client: i});
      for (int i = 0; i < mhj_pkg::NUM_WR_CLIENTS; i++)
        if (u_dut.wr_req_valid[i] && u_dut.wr_req_ready[i])
          walk_port_wr.push_back('{addr: u_dut.wr_req[i].addr, ctx: int'(u_dut.wr_req[i].ctx),
                                   client: i});
      if (walk_bits_from < 0) walk_bits_from = cycle;
      for (int s = 0; s < SLOTS; s++) begin
        word[s] = walk_slot_bits(s);
        ctx_of[s] = int'(u_dut.slot_job[s].ctx);
      end
      walk_bits.push_back(word);
      walk_bits_ctx.push_back(ctx_of);
    end
  end

  // Stage bits of every slot that ran a job of context c in a span
  task automatic walk_trace_gap(int c, longint from, longint to);
    /* verilator no_inline_task */
    if (walk_bits_from < 0) return;
    for (int s = 0; s < SLOTS; s++) begin
      int     count[WALK_BITS];
      longint first[WALK_BITS];
      longint last [WALK_BITS];
      int     cycles = 0;
      string  line;
      count = '{default: 0};
      first = '{default: -1};
      last = '{default: -1};
      for (longint t = from; t <= to; t++) begin
        longint index;
        index = t - walk_bits_from;
        if (index < 0 || index >= longint'(walk_bits.size())) continue;
        if (walk_bits_ctx[index][s] != c || ((walk_bits[index][s] >> 19) & 1) == 0) continue;
        cycles++;
        for (int b = 0; b < WALK_BITS; b++) begin
          if (((walk_bits[index][s] >> b) & 1) == 0) continue;
          count[b]++;
          if (first[b] < 0) first[b] = t;
          last[b] = t;
        end
      end
      if (cycles == 0) continue;
      line = $sformatf("walk_trace: ctx %0d slot %0d in %0d of the %0d cycles from %0d:", c, s,
                       cycles, to - from + 1, from);
      for (int b = 0; b < WALK_BITS; b++)
        if (count[b] != 0)
          line = {line, $sformatf(" %s=%0d (%0d..%0d)", WALK_BIT_NAME[b], count[b], first[b], last[b])};
      $display("%s", line);
    end
    foreach (walk_events[i]) begin
      if (walk_events[i].when < from - WALK_TRACE_MARGIN || walk_events[i].when > to + WALK_TRACE_MARGIN)
        continue;
      $display("walk_trace: [%0d] %-2s %h charged ctx %0d, issued for ctx %0d client %0d",
               walk_events[i].when, WALK_MOVE_NAME[walk_events[i].kind], walk_events[i].addr,
               walk_events[i].owner, walk_events[i].ctx, walk_events[i].client);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || !walk_on) begin
      walk_aw_addr.delete();
      walk_aw_len.delete();
      walk_aw_id.delete();
      walk_w_data.delete();
      walk_w_strb.delete();
      walk_w_beat = 0;
    end else begin
      // reads: a column read starts a span, the first chain read opens the window
      if (axi_arvalid && axi_arready) begin
        int owner;
        owner = walk_read_owner(axi_araddr);
        walk_ar_owner[axi_arid] = owner;
        if (owner >= 0 && owner != walk_ctx && !walk_scratch(axi_araddr) &&
            walk_is_column(owner, axi_araddr, int'(axi_arlen)))
          walk_span_start(owner, cycle);
        if (owner == walk_ctx && walk_scratch(axi_araddr) && walk_open_at < 0) walk_open(cycle);
        walk_ar_addr[axi_arid] = axi_araddr;
        walk_move(owner, cycle, 0, axi_araddr);
        if (walk_trace) begin
          walk_port_t port;
          port = walk_port_match(walk_port_rd, axi_araddr);
          walk_port_rd_ctx[axi_arid] = port.ctx;
          walk_port_rd_client[axi_arid] = port.client;
          walk_trace_check("AR", axi_araddr, owner, port.ctx);
          walk_trace_event(0, owner, port.ctx, port.client, axi_araddr);
        end
      end
      if (axi_rvalid && axi_rready) begin
        walk_move(walk_ar_owner[axi_rid], cycle, 1, walk_ar_addr[axi_rid]);
        if (walk_trace)
          walk_trace_event(1, walk_ar_owner[axi_rid], walk_port_rd_ctx[axi_rid],
                           walk_port_rd_client[axi_rid], walk_ar_addr[axi_rid]);
      end

      // writes: a completion write ends a span, the walk's own closes the window
      if (axi_awvalid && axi_awready) begin
        int owner;
        owner = walk_scratch(axi_awaddr) ? -1 : walk_region(axi_awaddr);
        walk_aw_addr.push_back(axi_awaddr);
        walk_aw_len.push_back(int'(axi_awlen));
        walk_aw_id.push_back(int'(axi_awid));
        walk_aw_owner[axi_awid] = owner;
        walk_aw_at[axi_awid] = axi_awaddr;
        walk_move(owner, cycle, 2, axi_awaddr);
        if (walk_trace) begin
          walk_port_t port;
          port = walk_port_match(walk_port_wr, axi_awaddr);
          walk_port_wr_ctx[axi_awid] = port.ctx;
          walk_port_wr_client[axi_awid] = port.client;
          walk_trace_event(2, owner, port.ctx, port.client, axi_awaddr);
        end
        if (owner >= 0 && cpl_area(axi_awaddr) == owner) begin
          if (owner == walk_ctx) begin
            if (walk_window) walk_close(cycle);
          end else begin
            walk_span_end(owner, cycle);
          end
        end
      end
      if (axi_wvalid && axi_wready) begin
        walk_w_data.push_back(axi_wdata);
        walk_w_strb.push_back(axi_wstrb);
      end
      while (walk_aw_addr.size() != 0 && walk_w_data.size() != 0) begin
        bit [  DW-1:0] data;
        bit [DW/8-1:0] strobe;
        int            id;
        data = walk_w_data.pop_front();
        strobe = walk_w_strb.pop_front();
        id = walk_aw_id[0];
        if (walk_w_beat == 0 && walk_scratch(walk_aw_addr[0])) begin
          walk_aw_owner[id] = walk_classify(data, strobe);
          walk_owner[longint'((walk_aw_addr[0] - iso_scratch_lo) >> 12)] = walk_aw_owner[id];
          if (walk_trace) walk_trace_check("AW", walk_aw_addr[0], walk_aw_owner[id], walk_port_wr_ctx[id]);
        end
        walk_move(walk_aw_owner[id], cycle, 3, walk_aw_addr[0]);
        if (walk_trace && walk_w_beat == 0)
          walk_trace_event(3, walk_aw_owner[id], walk_port_wr_ctx[id], walk_port_wr_client[id],
                           walk_aw_addr[0]);
        walk_w_beat++;
        if (walk_w_beat == walk_aw_len[0] + 1) begin
          walk_w_beat = 0;
          void'(walk_aw_addr.pop_front());
          void'(walk_aw_len.pop_front());
          void'(walk_aw_id.pop_front());
        end
      end
      if (axi_bvalid && axi_bready) begin
        walk_move(walk_aw_owner[axi_bid], cycle, 4, walk_aw_at[axi_bid]);
        if (walk_trace)
          walk_trace_event(4, walk_aw_owner[axi_bid], walk_port_wr_ctx[axi_bid],
                           walk_port_wr_client[axi_bid], walk_aw_at[axi_bid]);
      end
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  function automatic void walk_note_columns(int c, desc_t desc, bit sort_job);
    plan_t plan;
    plan = image.read_plan(desc.plan_addr);
    for (int side = 0; side < (sort_job ? 1 : 2); side++) begin
      u64_t table_addr;
      u64_t rows;
      table_addr = side == 0 ? desc.build_table : desc.probe_table;
      rows = u64_t'(side == 0 ? desc.build_rows : desc.probe_rows);
      for (int i = 0; i < int'(plan.keys) && i < 4 && rows != 0; i++) begin
        column_ref_t entry;
        walk_range_t range;
        entry = image.read_column_ref(table_addr, i);
        range.lo = entry.data;
        range.hi = entry.data + rows * u64_t'(plan.col_width[i]) - 1;
        walk_columns[c].push_back(range);
        if (entry.valid != 0) begin
          range.lo = entry.valid;
          range.hi = entry.valid + (rows + 7) / 8 - 1;
          walk_columns[c].push_back(range);
        end
      end
    end
  endfunction

  // Build keys of an on-chip join, so that a chain log it writes is its own
  function automatic void walk_note_keys(int c, desc_t desc);
    column_ref_t entry;
    entry = image.read_column_ref(desc.build_table, 0);
    for (int r = 0; r < int'(desc.build_rows); r++)
      walk_join_key[image.column_value(entry.data, 8, u64_t'(r))] = c;
  endfunction

  // Every build row holds the walked key, and so does every probe
  function automatic desc_t walk_job(int c, int probes);
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    for (int r = 0; r < WALK_ROWS; r++) build.push_back('{walk_key, 0, 0, 0});
    for (int r = 0; r < probes; r++) probe.push_back('{walk_key, 0, 0, 0});
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // Distinct build keys with at most four a bucket in each partition, so
  // that the join writes partition records and index entries only
  function automatic desc_t walk_part_job(int c);
    plan_t  plan;
    tuple_t build[$];
    tuple_t probe[$];
    bit     used [key_t];
    int     fill [int];
    int     group_log2;
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    plan.fanout = 16'(WALK_FANOUT);
    group_log2 = bank_group_log2(u64_t'((WALK_PART_BUILD + WALK_FANOUT - 1) / WALK_FANOUT), BANKS);
    while (build.size() < WALK_PART_BUILD) begin
      tuple_t tuple;
      key_t   key;
      int     place;
      tuple = '{rand64(), 0, 0, 0};
      key = chain_key(plan, tuple);
      place = partition_of(key, WALK_FANOUT) * 65536 + bucket_of(key, group_log2);
      if (!fill.exists(place)) fill[place] = 0;
      if (!used.exists(key) && tuple[0] != walk_key && fill[place] < BUCKET_SLOTS) begin
        fill[place]++;
        used[key] = 1'b1;
        build.push_back(tuple);
      end
    end
    for (int r = 0; r < WALK_PART_PROBE; r++) begin
      tuple_t tuple;
      int     pick;
      pick = $urandom_range(build.size() - 1);
      if (roll(50)) tuple = build[pick];
      else do tuple = '{rand64(), 0, 0, 0}; while (used.exists(chain_key(plan, tuple)));
      probe.push_back(tuple);
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // Keeps an active and a shadow job queued until told to stop
  task automatic walk_stream(int c, int kind);
    /* verilator no_inline_task */
    walk_running++;
    while (!walk_stop) begin
      desc_t desc;
      case (kind)
        0: desc = flat_join_job(c, WALK_JOIN_BUILD, WALK_JOIN_PROBE);
        1: desc = walk_part_job(c);
        default: desc = iso_sort_job(c, WALK_SORT_ROWS);
      endcase
      walk_note_columns(c, desc, kind == 2);
      if (kind == 0) walk_note_keys(c, desc);
      if (kind == 2) sort_submit(c, desc);
      else submit(c, desc);
      while ((kind == 2 ? sort_q[c].size() : exp_q[c].size()) >= 2 && !walk_stop) wait_cycles(20);
    end
    walk_running--;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task automatic test_walk_isolation();
    /* verilator no_inline_task */
    localparam int W = 0;
    desc_t     walk_desc;
    int        probes = WALK_PROBES;
    job_expect e;
    u64_t      trailer_slot;
    int        trailer_watch;
    int        failures = 0;
    iso_scratch();
    ctx_open(W);
    for (int k = 0; k < WALK_KINDS; k++) begin
      if (k == 2) sort_open(W + 1 + k);
      else ctx_open(W + 1 + k);
    end
    walk_ctx = W;
    walk_part_ctx = W + 2;
    walk_sort_ctx = W + 3;
    walk_key = rand64();

    // The walk and a short job behind it, so that the walk's slot has its
    // shadow and the other contexts take slots of their own.
    void'($value$plusargs("walk_probes=%d", probes));
    walk_desc = walk_job(W, probes);
    enqueue(W, walk_desc, 1'b0, 1'b1, e);
    if (e.result.rows != u64_t'(WALK_ROWS * probes))
      $fatal(1, "%s: the model gives %0d pairs for the walk", test_name, e.result.rows);
    enqueue(W, flat_join_job(W, 100, 100), 1'b0, 1'b1, e);
    trailer_slot = sq_base[W] + u64_t'(DESC_BYTES) * u64_t'(e.index & 16'(ring_size(W) - 1));
    trailer_watch = u_mem.add_watch(trailer_slot, trailer_slot + DESC_BYTES - 1);
    walk_on = 1'b1;
    reg_write(creg(W, CTX_SQ_TAIL), 32'(sw_tail[W]));
    while (u_mem.watch_reads(trailer_watch) == 0) @(posedge clk);

    for (int k = 0; k < WALK_KINDS; k++) begin
      automatic int ctx = W + 1 + k;
      automatic int kind = k;
      fork
        walk_stream(ctx, kind);
      join_none
    end

    // the walk runs from its first chain read to its completion
    while (walk_open_at < 0) begin
      if (exp_q[W].size() != 2) $fatal(1, "%s: the walk ended before any chain read", test_name);
      wait_cycles(20);
    end
    $display("[%0d] %s: walk of %0d probes down %0d equal keys started", cycle, test_name,
             probes, WALK_ROWS);
    while (walk_close_at < 0) wait_cycles(50);
    walk_stop = 1'b1;
    while (walk_running != 0) wait_cycles(50);
    sort_wait_all();

    // the other contexts over the walk
    $display("%s: walk window %0d cycles, from %0d to %0d, %0d chain log bursts of the on-chip joins",
             test_name, walk_close_at - walk_open_at, walk_open_at, walk_close_at, walk_join_logs);
    for (int k = 0; k < WALK_KINDS; k++) begin
      int c = W + 1 + k;
      $display("%s: ctx %0d %s: busy %0d cycles of the walk in %0d spans, %0d jobs ended, longest time without a move %0d cycles from %0d, %s (limit %0d)",
               test_name, c, WALK_KIND_NAME[k], walk_busy[c], walk_spans[c], walk_done[c],
               walk_worst[c], walk_worst_at[c], walk_worst_what[c], WALK_GAP_LIMIT);
      if (walk_worst[c] > WALK_GAP_LIMIT) begin
        failures++;
        if (walk_trace) walk_trace_gap(c, walk_worst_at[c], walk_worst_at[c] + walk_worst[c]);
      end
      if (walk_busy[c] < WALK_MIN_ACTIVE)
        $fatal(1, "%s: ctx %0d ran its %s for %0d cycles of the walk, under %0d", test_name, c,
               WALK_KIND_NAME[k], walk_busy[c], WALK_MIN_ACTIVE);
    end
    if (walk_trace)
      $display("walk_trace: %0d scratch requests charged to another context than the engine's, %0d address handshakes with no port request",
               walk_mismatch, walk_unmatched);
    if (walk_close_at - walk_open_at < WALK_MIN_WINDOW)
      $fatal(1, "%s: the walk took %0d cycles, under %0d", test_name, walk_close_at - walk_open_at,
             WALK_MIN_WINDOW);
    if (failures != 0)
      miss_target($sformatf("%s: %0d contexts stood still for more than %0d cycles beside the walk",
                            test_name, failures, WALK_GAP_LIMIT));
    walk_on = 1'b0;
    sort_finish();
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "walk_isolation") begin
      tests_started++;
      test_walk_isolation();
    end
  end
