// =============================================================================
// tb_mhj_top_iso.svh : isolation, abort reclaim and reset tests
// =============================================================================

  // ===========================================================================
  // Limits and settings
  // ===========================================================================

  localparam int ISO_STALL_LIMIT = 32;
  localparam int ISO_FREE_LIMIT = 512;
  localparam int ISO_PRE = 100;
  localparam int ISO_POST = 400;
  localparam int ISO_EDGE = 500;
  localparam int ISO_MAX = 160;
  localparam int ISO_BEAT = DW / 8;
  localparam int ISO_PLANT_CYCLES = 64;
  localparam int ISO_PLANT_AFTER = 3;
`ifdef MHJ_SMALL
  localparam int ISO_BACKGROUND = 1;
  localparam int ISO_JOIN_BUILD = 1000;
  localparam int ISO_JOIN_PROBE = 12000;
  localparam int ISO_SORT_ROWS = 4000;
  localparam int ISO_LONG_BUILD = 1000;
  localparam int ISO_LONG_PROBE = 12000;
  localparam int ISO_WALK_ROWS = 1000;
  localparam int ISO_PART_ROWS = 6000;
  localparam int ISO_FANOUT = 16;
  localparam int ISO_PART_STREAM_BUILD = 3000;
  localparam int ISO_PART_STREAM_PROBE = 6000;
  localparam int ISO_PART_STREAM_FANOUT = 16;
`else
  localparam int ISO_BACKGROUND = 3;
  localparam int ISO_JOIN_BUILD = 2000;
  localparam int ISO_JOIN_PROBE = 40000;
  localparam int ISO_SORT_ROWS = 16384;
  localparam int ISO_LONG_BUILD = 4000;
  localparam int ISO_LONG_PROBE = 40000;
  localparam int ISO_WALK_ROWS = 3000;
  localparam int ISO_PART_ROWS = 24000;
  localparam int ISO_FANOUT = 64;
  localparam int ISO_PART_STREAM_BUILD = 3000;
  localparam int ISO_PART_STREAM_PROBE = 8000;
  localparam int ISO_PART_STREAM_FANOUT = 16;
`endif
  localparam int ISO_PART_COMMITS = 8;
  localparam int ISO_PART_ABORTS = 3;

  localparam int ISO_KIND_JOIN = 0;
  localparam int ISO_KIND_SORT = 1;
  localparam int ISO_KIND_PART = 2;

  typedef struct {
    u64_t lo;
    u64_t hi;
  } iso_range_t;

  // ===========================================================================
  // Bus monitor
  // ===========================================================================

  // A stream is the beats of one address range in one direction. Read beats
  // are placed by their burst address and beat index, write beats by AW order.
  int                iso_count = 0;
  string             iso_label           [ISO_MAX];
  u64_t              iso_lo              [ISO_MAX];
  u64_t              iso_hi              [ISO_MAX];
  bit                iso_write           [ISO_MAX];
  bit                iso_gauge           [ISO_MAX];
  longint            iso_beats           [ISO_MAX] [$];

  // Requests and responses in a mark range are event anchors
  iso_range_t        iso_marks           [      $];
  longint            iso_events          [      $];

  u64_t              iso_ar_addr         [     64];
  int                iso_ar_beat         [     64];
  u64_t              iso_aw_addr         [     64];
  u64_t              iso_w_addr          [      $];
  int                iso_w_len           [      $];
  longint            iso_w_cycle         [      $];
  int                iso_w_beat = 0;
  bit         [15:0] iso_lite_aw         [      $];
  bit         [31:0] iso_lite_w          [      $];
  longint            iso_abort_seen      [   CTXS];
  u64_t              iso_cpl_lo = '1;
  u64_t              iso_cpl_hi = 0;
  longint            iso_cpl_aw          [      $];

  bit                iso_stop = 1'b0;
  int                iso_running = 0;
  longint            iso_free_worst = -1;
  int                iso_aborts = 0;
  u64_t              iso_scratch_lo = 0;
  u64_t              iso_scratch_hi = 0;
  bit                iso_abort_scratch = 1'b0;

  // Idle runs of the other contexts' traffic, each from the cycle after one
  // of their beats to the cycle before the next
  bit     [CTXS-1:0] iso_event_ctx = '0;
  longint            iso_last_move = -1;
  longint            iso_idle_lo         [      $];
  longint            iso_idle_hi         [      $];
  longint            iso_planted_at = -1;

  function automatic void iso_note(u64_t addr, bit is_write, longint when);
    for (int s = 0; s < iso_count; s++) begin
      if (iso_write[s] == is_write && addr + u64_t'(ISO_BEAT) > iso_lo[s] && addr <= iso_hi[s])
        iso_beats[s].push_back(when);
    end
  endfunction

  // Scratch belongs to the event contexts while their aborted jobs use it,
  // and to the streams otherwise.
  function automatic bit iso_other(u64_t addr);
    int c;
    if (iso_scratch_hi != 0 && addr >= iso_scratch_lo && addr <= iso_scratch_hi)
      return !iso_abort_scratch;
    if (addr < REGION_BASE || addr >= REGION_BASE + u64_t'(CTXS) * REGION_SIZE) return 1'b0;
    c = int'((addr - REGION_BASE) / REGION_SIZE);
    return !iso_event_ctx[c];
  endfunction

  function automatic void iso_move(u64_t addr, longint when);
    if (!iso_other(addr)) return;
    if (when > iso_last_move) begin
      if (iso_last_move >= 0 && when > iso_last_move + 1) begin
        iso_idle_lo.push_back(iso_last_move + 1);
        iso_idle_hi.push_back(when - 1);
      end
      iso_last_move = when;
      return;
    end

    // A W beat that ran ahead of its AW is placed late, so it splits the
    // idle run that it fell in.
    for (int r = iso_idle_lo.size() - 1; r >= 0 && iso_idle_hi[r] >= when; r--) begin
      if (iso_idle_lo[r] <= when) begin
        longint hi;
        hi = iso_idle_hi[r];
        if (when < hi) begin
          iso_idle_lo.insert(r + 1, when + 1);
          iso_idle_hi.insert(r + 1, hi);
        end
        if (when > iso_idle_lo[r]) iso_idle_hi[r] = when - 1;
        else begin
          iso_idle_lo.delete(r);
          iso_idle_hi.delete(r);
        end
        break;
      end
    end
  endfunction

  function automatic void iso_mark(u64_t addr);
    foreach (iso_marks[m]) begin
      if (addr >= iso_marks[m].lo && addr <= iso_marks[m].hi) begin
        iso_events.push_back(cycle);
        break;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      iso_w_addr.delete();
      iso_w_len.delete();
      iso_w_cycle.delete();
      iso_w_beat = 0;
      iso_lite_aw.delete();
      iso_lite_w.delete();
    end else begin
      // reads
      if (axi_arvalid && axi_arready) begin
        iso_ar_addr[axi_arid] = axi_araddr;
        iso_ar_beat[axi_arid] = 0;
        iso_mark(axi_araddr);
        iso_move(axi_araddr, cycle);
      end
      if (axi_rvalid && axi_rready) begin
        iso_note(iso_ar_addr[axi_rid] + u64_t'(iso_ar_beat[axi_rid] * ISO_BEAT), 1'b0, cycle);
        iso_move(iso_ar_addr[axi_rid], cycle);
        iso_ar_beat[axi_rid]++;
        if (axi_rlast) iso_mark(iso_ar_addr[axi_rid]);
      end

      // writes
      if (axi_awvalid && axi_awready) begin
        iso_aw_addr[axi_awid] = axi_awaddr;
        if (axi_awaddr >= iso_cpl_lo && axi_awaddr <= iso_cpl_hi) iso_cpl_aw.push_back(cycle);
        iso_w_addr.push_back(axi_awaddr);
        iso_w_len.push_back(int'(axi_awlen));
        iso_mark(axi_awaddr);
        iso_move(axi_awaddr, cycle);
      end
      if (axi_bvalid && axi_bready) begin
        iso_mark(iso_aw_addr[axi_bid]);
        iso_move(iso_aw_addr[axi_bid], cycle);
      end
      if (axi_wvalid && axi_wready) iso_w_cycle.push_back(cycle);
      while (iso_w_addr.size() != 0 && iso_w_cycle.size() != 0) begin
        longint when;
        when = iso_w_cycle.pop_front();
        iso_note(iso_w_addr[0] + u64_t'(iso_w_beat * ISO_BEAT), 1'b1, when);
        iso_move(iso_w_addr[0], when);
        iso_w_beat++;
        if (iso_w_beat == iso_w_len[0] + 1) begin
          iso_w_beat = 0;
          void'(iso_w_addr.pop_front());
          void'(iso_w_len.pop_front());
        end
      end

      // abort writes take effect by their response
      if (axil_awvalid && axil_awready) iso_lite_aw.push_back(axil_awaddr);
      if (axil_wvalid && axil_wready) iso_lite_w.push_back(axil_wdata);
      if (axil_bvalid && axil_bready && iso_lite_aw.size() != 0 && iso_lite_w.size() != 0) begin
        bit [15:0] addr;
        bit [31:0] data;
        addr = iso_lite_aw.pop_front();
        data = iso_lite_w.pop_front();
        if (addr >= 16'h1000 && addr[7:0] == CTX_CTRL[7:0] && (data & CTRL_ABORT) != 0 &&
            int'((addr - 16'h1000) >> 8) < CTXS)
          iso_abort_seen[int'((addr-16'h1000)>>8)] = cycle;
      end
    end
  end

  function automatic int iso_add(string label, u64_t lo, u64_t hi, bit is_write, bit gauge);
    if (iso_count == ISO_MAX) $fatal(1, "%s: more than %0d monitored streams", test_name, ISO_MAX);
    iso_label[iso_count] = label;
    iso_lo[iso_count] = lo;
    iso_hi[iso_count] = hi;
    iso_write[iso_count] = is_write;
    iso_gauge[iso_count] = gauge;
    iso_beats[iso_count].delete();
    iso_count++;
    return iso_count - 1;
  endfunction

  // Data beats that cover the range
  function automatic int iso_total(int handle);
    return int'(iso_hi[handle] / u64_t'(ISO_BEAT) - iso_lo[handle] / u64_t'(ISO_BEAT) + 1);
  endfunction

  function automatic int iso_seen(int handle);
    return iso_beats[handle].size();
  endfunction

  function automatic int iso_seen_before(int handle, longint when);
    int count = 0;
    for (int i = 0; i < iso_beats[handle].size(); i++) if (iso_beats[handle][i] < when) count++;
    return count;
  endfunction

  function automatic int iso_seen_between(int handle, longint from, longint to);
    int count = 0;
    for (int i = 0; i < iso_beats[handle].size(); i++)
    if (iso_beats[handle][i] >= from && iso_beats[handle][i] < to) count++;
    return count;
  endfunction

  function automatic void iso_mark_range(u64_t lo, u64_t hi);
    iso_range_t range;
    range.lo = lo;
    range.hi = hi;
    iso_marks.push_back(range);
  endfunction

  // Descriptor and completion traffic of the context, and its job tables
  function automatic void iso_mark_job(int c, desc_t desc);
    iso_event_ctx[c] = 1'b1;
    iso_mark_range(region_of(c), region_of(c) + HEAP_OFFSET - 1);
    iso_mark_range(desc.plan_addr, desc.plan_addr + PLAN_BYTES - 1);
    iso_mark_range(desc.build_table, desc.build_table + TABLE_BYTES - 1);
    iso_mark_range(desc.probe_table, desc.probe_table + TABLE_BYTES - 1);
  endfunction

  function automatic void iso_column_range(desc_t desc, bit probe_side, output u64_t lo,
                                           output u64_t hi);
    plan_t       plan;
    column_ref_t entry;
    u64_t        rows;
    plan = image.read_plan(desc.plan_addr);
    entry = image.read_column_ref(probe_side ? desc.probe_table : desc.build_table, 0);
    rows = u64_t'(probe_side ? desc.probe_rows : desc.build_rows);
    lo = entry.data;
    hi = entry.data + rows * u64_t'(plan.col_width[0]) - 1;
  endfunction

  function automatic int iso_add_column(string label, desc_t desc, bit probe_side, bit gauge);
    u64_t lo;
    u64_t hi;
    iso_column_range(desc, probe_side, lo, hi);
    return iso_add(label, lo, hi, 1'b0, gauge);
  endfunction

  // ===========================================================================
  // Stall trace (+iso_trace)
  // ===========================================================================

  // Running counts of shared handshakes, one entry a cycle, so that a gap can
  // be laid against what the engine's shared paths did inside it.
  localparam int ISO_PROBES = 14;
  localparam string ISO_PROBE_NAME[ISO_PROBES] = '{
      "col_out_stall",
      "col_out_stall_ctx0",
      "dest_queue_stall",
      "ht_in_stall",
      "ht_in_stall_ctx0",
      "col_req_stall",
      "col_req",
      "col_beats",
      "ht_res_stall",
      "res_in_stall",
      "res_req_stall",
      "col_cmd_stall",
      "tuples",
      "tuples_ctx0"
  };

  bit     iso_trace_on = 1'b0;
  longint iso_trace_from = 0;
  int     iso_probe_sum[ISO_PROBES];
  int     iso_trace    [ISO_PROBES] [$];

  always @(posedge clk) begin
    if (iso_trace_on && rst_n) begin
      bit hit[ISO_PROBES];
      bit tuple_ctx0;
      bit ht_ctx0;
      tuple_ctx0 = u_dut.slot_job[u_dut.tuple_hdr.tag.slot].ctx == 0;
      ht_ctx0 = u_dut.slot_job[u_dut.ht_in_hdr.tag.slot].ctx == 0;
      hit[0] = u_dut.tuple_valid && !u_dut.tuple_ready;
      hit[1] = hit[0] && tuple_ctx0;
      hit[2] = (u_dut.dest_valid & ~u_dut.dest_ready) != 0;
      hit[3] = u_dut.ht_in_valid && !u_dut.ht_in_ready;
      hit[4] = hit[3] && ht_ctx0;
      hit[5] = u_dut.rd_req_valid[mhj_pkg::RD_COL] && !u_dut.rd_req_ready[mhj_pkg::RD_COL];
      hit[6] = u_dut.rd_req_valid[mhj_pkg::RD_COL] && u_dut.rd_req_ready[mhj_pkg::RD_COL];
      hit[7] = u_dut.rd_valid[mhj_pkg::RD_COL];
      hit[8] = u_dut.ht_res_valid && !u_dut.ht_res_ready;
      hit[9] = u_dut.res_valid && !u_dut.res_ready;
      hit[10] = u_dut.wr_req_valid[mhj_pkg::WR_RESULT] && !u_dut.wr_req_ready[mhj_pkg::WR_RESULT];
      hit[11] = u_dut.col_cmd_valid && !u_dut.col_cmd_ready;
      hit[12] = u_dut.tuple_valid && u_dut.tuple_ready;
      hit[13] = hit[12] && tuple_ctx0;
      if (iso_trace[0].size() == 0) iso_trace_from = cycle;
      for (int p = 0; p < ISO_PROBES; p++) begin
        iso_probe_sum[p] += int'(hit[p]);
        iso_trace[p].push_back(iso_probe_sum[p]);
      end
    end
  end

  task automatic iso_trace_span(string what, longint lo, longint hi);
    /* verilator no_inline_task */
    string line;
    longint a;
    longint b;
    if (!iso_trace_on) return;
    a = lo - iso_trace_from;
    b = hi - iso_trace_from;
    if (a < 0 || b >= longint'(iso_trace[0].size())) return;
    line = $sformatf("iso_trace %s [%0d, %0d):", what, lo, hi);
    for (int p = 0; p < ISO_PROBES; p++)
      line = {line, $sformatf(" %s=%0d", ISO_PROBE_NAME[p], iso_trace[p][b] - iso_trace[p][a])};
    $display("%s", line);
    line = "iso_trace   ctx 0 events:";
    foreach (iso_events[e])
      if (iso_events[e] > lo - ISO_POST && iso_events[e] < hi + ISO_PRE)
        line = {line, $sformatf(" %0d", iso_events[e])};
    $display("%s", line);
  endtask

  // ===========================================================================
  // Stall of every other context
  // ===========================================================================

  // The streams are steady from ISO_EDGE cycles after a gauge stream's first
  // beat to ISO_EDGE cycles before its last. Outside that span a stream waits
  // on its own descriptor, plan and table reads and on its last responses.
  longint iso_steady_lo[$];
  longint iso_steady_hi[$];

  function automatic void iso_steady_spans();
    longint lo[$];
    longint hi[$];
    iso_steady_lo.delete();
    iso_steady_hi.delete();
    for (int s = 0; s < iso_count; s++) begin
      int at;
      if (!iso_gauge[s] || iso_beats[s].size() < 2) continue;
      if (iso_beats[s][$] - iso_beats[s][0] <= 2 * ISO_EDGE) continue;
      at = 0;
      while (at < lo.size() && lo[at] < iso_beats[s][0] + ISO_EDGE) at++;
      lo.insert(at, iso_beats[s][0] + ISO_EDGE);
      hi.insert(at, iso_beats[s][$] - ISO_EDGE);
    end
    foreach (lo[i]) begin
      if (iso_steady_hi.size() != 0 && lo[i] <= iso_steady_hi[$] + 1) begin
        if (hi[i] > iso_steady_hi[$]) iso_steady_hi[$] = hi[i];
      end else begin
        iso_steady_lo.push_back(lo[i]);
        iso_steady_hi.push_back(hi[i]);
      end
    end
  endfunction

  // Every idle run of the other contexts' traffic is clipped to the steady
  // spans. A clipped run that overlaps an event window counts near the
  // events, any other run counts away from them. The near figure is held to
  // ISO_STALL_LIMIT.
  task automatic iso_judge_idle(string what, output longint near, output longint away,
                                output int judged);
    /* verilator no_inline_task */
    longint near_lo = -1;
    longint away_lo = -1;
    int     span = 0;
    int     e = 0;
    near   = 0;
    away   = 0;
    judged = 0;
    iso_steady_spans();
    foreach (iso_events[i]) begin
      foreach (iso_steady_lo[k]) begin
        if (iso_events[i] + ISO_POST > iso_steady_lo[k] &&
            iso_events[i] - ISO_PRE <= iso_steady_hi[k]) begin
          judged++;
          break;
        end
      end
    end
    foreach (iso_idle_lo[r]) begin
      while (span < iso_steady_lo.size() && iso_steady_hi[span] < iso_idle_lo[r]) span++;
      for (int k = span; k < iso_steady_lo.size() && iso_steady_lo[k] <= iso_idle_hi[r]; k++) begin
        longint lo;
        longint hi;
        longint length;
        lo = iso_idle_lo[r] > iso_steady_lo[k] ? iso_idle_lo[r] : iso_steady_lo[k];
        hi = iso_idle_hi[r] < iso_steady_hi[k] ? iso_idle_hi[r] : iso_steady_hi[k];
        length = hi - lo + 1;
        while (e < iso_events.size() && iso_events[e] + ISO_POST <= lo) e++;
        if (e < iso_events.size() && iso_events[e] - ISO_PRE <= hi) begin
          if (length > near) begin
            near = length;
            near_lo = lo;
          end
        end else if (length > away) begin
          away = length;
          away_lo = lo;
        end
      end
    end
    if (near_lo >= 0) begin
      $display("%s: longest idle run of the other contexts near an event: %0d cycles from %0d",
               what, near, near_lo);
      iso_trace_span("all others near", near_lo, near_lo + near);
    end
    if (away_lo >= 0) begin
      $display("%s: longest idle run of the other contexts away from events: %0d cycles from %0d",
               what, away, away_lo);
      iso_trace_span("all others away", away_lo, away_lo + away);
    end
    if (iso_planted_at >= 0) begin
      foreach (iso_idle_lo[r]) begin
        if (iso_idle_lo[r] <= iso_planted_at + ISO_PLANT_CYCLES && iso_idle_hi[r] >= iso_planted_at)
          $display("%s: idle run %0d to %0d (%0d cycles) overlaps the planted stall", what,
                   iso_idle_lo[r], iso_idle_hi[r], iso_idle_hi[r] - iso_idle_lo[r] + 1);
      end
    end
  endtask

  // ===========================================================================
  // Gap of each stream, kept for comparison
  // ===========================================================================

  // A gap is the distance between two consecutive beats of a stream. It is
  // attributed to a commit or abort when it overlaps the window from ISO_PRE
  // cycles before to ISO_POST cycles after an event anchor: the event
  // context's descriptor reads and completion writes, the responses to its
  // plan and chunk table reads, each abort write and the aborted job's last
  // response. The other gaps form the stream's baseline. Gaps within
  // ISO_EDGE cycles of a stream's first or last beat count for neither. This
  // figure includes a stream's own pacing, so it is printed and not judged.
  task automatic iso_judge_streams(string what, output longint worst_stall,
                                   output longint worst_gap, output longint worst_base);
    /* verilator no_inline_task */
    int    judged = 0;
    string worst_label = "none";
    worst_stall = 0;
    worst_gap   = 0;
    worst_base  = 0;
    for (int s = 0; s < iso_count; s++) begin
      longint first;
      longint last;
      longint base = 0;
      longint near = 0;
      longint near_lo = 0;
      longint base_lo = 0;
      int     n_base = 0;
      int     n_near = 0;
      int     e = 0;
      if (!iso_gauge[s] || iso_beats[s].size() < 2) continue;
      first = iso_beats[s][0];
      last  = iso_beats[s][$];
      for (int i = 1; i < iso_beats[s].size(); i++) begin
        longint lo;
        longint hi;
        longint gap;
        bit     attributed;
        lo  = iso_beats[s][i-1];
        hi  = iso_beats[s][i];
        gap = hi - lo;
        if (lo < first + ISO_EDGE || hi > last - ISO_EDGE) continue;
        while (e < iso_events.size() && iso_events[e] + ISO_POST <= lo) e++;
        attributed = e < iso_events.size() && iso_events[e] - ISO_PRE < hi;
        if (attributed) begin
          n_near++;
          if (gap > near) begin
            near = gap;
            near_lo = lo;
          end
        end else begin
          n_base++;
          if (gap > base) begin
            base = gap;
            base_lo = lo;
          end
        end
      end
      if (n_near == 0 && n_base == 0) continue;
      $display("%s: %s: %0d beats, %0d gaps near events (longest %0d), %0d away (longest %0d)",
               what, iso_label[s], iso_beats[s].size(), n_near, near, n_base, base);
      if (n_near != 0) iso_trace_span({iso_label[s], " near"}, near_lo, near_lo + near);
      if (n_base != 0) iso_trace_span({iso_label[s], " away"}, base_lo, base_lo + base);
      if (n_near == 0 || n_base == 0) continue;
      judged++;
      if (near - base > worst_stall || judged == 1) begin
        worst_stall = near > base ? near - base : 0;
        worst_gap   = near;
        worst_base  = base;
        worst_label = iso_label[s];
      end
    end
    $display("%s: per-stream gap less baseline %0d (gap %0d, baseline %0d, %0d streams, %s)",
             what, worst_stall, worst_gap, worst_base, judged, worst_label);
  endtask

  task automatic iso_judge(string what);
    /* verilator no_inline_task */
    longint near;
    longint away;
    longint stream_stall;
    longint stream_gap;
    longint stream_base;
    int     judged;
    iso_events.sort();
    iso_judge_streams(what, stream_stall, stream_gap, stream_base);
    iso_judge_idle(what, near, away, judged);
    $display(
        "isolation stall=%0d away=%0d events=%0d judged=%0d stream_stall=%0d stream_gap=%0d stream_base=%0d (%s)",
        near, away, iso_events.size(), judged, stream_stall, stream_gap, stream_base, what);
    if (judged == 0) $fatal(1, "%s: no event fell while another context was streaming", test_name);
    iso_hold_judge(what);
  endtask

  // ===========================================================================
  // Hold checker results
  // ===========================================================================

  localparam int ISO_STAGES = 6;
  localparam int ISO_TYPES = 4;
  localparam int ISO_EV_END = 0;

  // hold_t bits from the least significant
  localparam int HOLD_CPL = 0;
  localparam int HOLD_LOAD = 1;
  localparam int HOLD_FLUSH = 2;
  localparam int HOLD_LIST = 3;
  localparam int HOLD_PAGES = 4;
  localparam int HOLD_SWEEP = 5;
  localparam int HOLD_KILL = 6;
  localparam int HOLD_CMD = 7;

  string iso_type_name[ISO_TYPES] = '{"job end", "shadow load", "partition restart",
                                      "merge pass end"};
  string iso_stage_name[ISO_STAGES] = '{"command arbiter", "column reader", "hash table",
                                        "page allocator", "result writer", "memory port"};
  string iso_bit_name[mhj_pkg::HOLD_BITS] = '{"cpl", "load", "flush", "list", "pages", "sweep",
                                              "kill", "cmd"};

  // longest hold of each stage and cause, from the architecture's table of holds
  function automatic int iso_stage_bound(int stage, int bit_index);
    case (stage)
      0: return bit_index == HOLD_CMD ? 4 : 0;
      1: return bit_index == HOLD_CMD ? 4 : bit_index == HOLD_KILL ? 1 : 0;
      2: return bit_index == HOLD_KILL ? 2 : 0;
      3: return bit_index == HOLD_PAGES ? 5 : bit_index == HOLD_LIST ? 3 : 0;
      4: return bit_index == HOLD_FLUSH ? 1 : 0;
      default: return bit_index == HOLD_LOAD ? (DW == 256 ? 12 : 8) : bit_index == HOLD_CPL ? 2 : 0;
    endcase
  endfunction

  // Every cycle in which a stage holds work of one slot by a cause of another
  // (+iso_held_trace): the event slot and its open event, the held slot, the
  // count so far and the hold bits that meet the held slot's work at each
  // stage
  bit iso_held_trace = 1'b0;

  initial iso_held_trace = $test$plusargs("iso_held_trace");

  always @(negedge clk) begin
    if (iso_held_trace && rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int other = 0; other < SLOTS; other++) begin
          if (u_dut.iso_held[slot][other]) begin
            string line;
            line = $sformatf("[%0d] iso held: slot %0d (type %0d open %0d tail %0d) holds slot %0d, count %0d:",
                             cycle, slot, u_dut.iso_type_r[slot], u_dut.iso_open_r[slot],
                             u_dut.iso_tail_r[slot], other, u_dut.iso_count_r[slot][other]);
            for (int stage = 0; stage < 6; stage++)
              if ((u_dut.iso_hold[stage][slot] & u_dut.iso_at[stage][other]) != '0)
                line = {line, $sformatf(" stage %0d bits %b", stage,
                                        u_dut.iso_hold[stage][slot] & u_dut.iso_at[stage][other])};
            $display("%s", line);
          end
        end
      end
    end
  end

  // Longest run of issue stalls at the column reader, and longest stay of a
  // group of a dead slot in its issue stage, printed beside the kill hold
  int iso_issue_stall_run = 0;
  int iso_issue_stall_max = 0;
  int iso_dead_issue_run = 0;
  int iso_dead_issue_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      iso_issue_stall_run = 0;
      iso_dead_issue_run  = 0;
    end else begin
      if (u_dut.u_col_reader.u_assembler.issue_valid_r && u_dut.u_col_reader.issue_stall)
        iso_issue_stall_run++;
      else iso_issue_stall_run = 0;
      if (u_dut.u_col_reader.u_assembler.issue_valid_r &&
          !u_dut.u_col_reader.live_r[u_dut.u_col_reader.u_assembler.issue_slot])
        iso_dead_issue_run++;
      else iso_dead_issue_run = 0;
      if (iso_issue_stall_run > iso_issue_stall_max) iso_issue_stall_max = iso_issue_stall_run;
      if (iso_dead_issue_run > iso_dead_issue_max) iso_dead_issue_max = iso_dead_issue_run;
    end
  end

  // The checker's own assertion stops the run on a count over the limit, so
  // this judges the stage bounds and that some event met another stream.
  task automatic iso_hold_judge(string what);
    /* verilator no_inline_task */
    int worst = 0;
    int over = 0;
    for (int kind = 0; kind < ISO_TYPES; kind++) begin
      string line;
      line = $sformatf("isolation hold_max %s: events=%0d judged=%0d", iso_type_name[kind],
                       u_dut.iso_events[kind], u_dut.iso_judged[kind]);
      for (int c = 0; c < CTXS; c++) begin
        line = {line, $sformatf(" ctx%0d=%0d", c, u_dut.iso_hold_max[kind][c])};
        if (u_dut.iso_hold_max[kind][c] > worst) worst = u_dut.iso_hold_max[kind][c];
      end
      $display("%s", line);
    end
    for (int stage = 0; stage < ISO_STAGES; stage++) begin
      for (int bit_index = 0; bit_index < mhj_pkg::HOLD_BITS; bit_index++) begin
        int longest;
        int bound;
        longest = u_dut.iso_stage_max[stage][bit_index];
        bound = iso_stage_bound(stage, bit_index);
        if (longest == 0 && bound == 0) continue;
        $display("isolation stage_hold %s %s=%0d (bound %0d)", iso_stage_name[stage],
                 iso_bit_name[bit_index], longest, bound);
        if (longest > bound) begin
          over++;
          $display("%s: %s holds %s for %0d cycles, over its bound of %0d", test_name,
                   iso_stage_name[stage], iso_bit_name[bit_index], longest, bound);
        end
      end
    end
    $display("isolation issue_stall_run=%0d dead_issue_run=%0d", iso_issue_stall_max,
             iso_dead_issue_max);
    $display("isolation hold=%0d limit=%0d stages_over=%0d (%s)", worst, ISO_STALL_LIMIT, over,
             what);
    if (u_dut.iso_judged[ISO_EV_END] == 0)
      $fatal(1, "%s: no job end fell while another slot was ready", test_name);
    if (worst > ISO_STALL_LIMIT)
      miss_target($sformatf("%s: an event held another context for %0d cycles, over %0d",
                            test_name, worst, ISO_STALL_LIMIT));
    if (over != 0) miss_target($sformatf("%s: %0d stage holds over their bounds", test_name, over));
  endtask

  // ===========================================================================
  // Planted stall (+iso_plant_stall)
  // ===========================================================================

  // Holds every channel of the memory model for ISO_PLANT_CYCLES cycles from
  // the third event anchor after the streams are steady. It shows that the
  // measure catches a stall of the shared path.
  task automatic iso_plant_stall();
    /* verilator no_inline_task */
    int seen;
    int ar_pct;
    int aw_pct;
    int w_pct;
    int r_pct;
    int b_pct;
    seen = iso_events.size();
    while (iso_events.size() < seen + ISO_PLANT_AFTER) @(posedge clk);
    ar_pct = u_mem.arready_pct;
    aw_pct = u_mem.awready_pct;
    w_pct  = u_mem.wready_pct;
    r_pct  = u_mem.rvalid_pct;
    b_pct  = u_mem.bvalid_pct;
    u_mem.set_ready(0);
    iso_planted_at = cycle;
    $display("[%0d] %s: memory model held for %0d cycles", cycle, test_name, ISO_PLANT_CYCLES);
    repeat (ISO_PLANT_CYCLES) @(posedge clk);
    u_mem.arready_pct = ar_pct;
    u_mem.awready_pct = aw_pct;
    u_mem.wready_pct  = w_pct;
    u_mem.rvalid_pct  = r_pct;
    u_mem.bvalid_pct  = b_pct;
  endtask

  // ===========================================================================
  // Jobs
  // ===========================================================================

  // An on-chip inner join of distinct build keys: no chain and no scratch traffic
  function automatic desc_t iso_join_job(int c, int build_rows, int probe_rows);
    gen_t g;
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), build_rows, probe_rows);
    g.unique_build = 1'b1;
    g.match_pct = 50;
    g.null_pct = 0;
    g.special_pct = 0;
    g.bitmap_pct = 0;
    return jobs.make_join(c, g);
  endfunction

  function automatic desc_t iso_sort_job(int c, int rows);
    sort_gen_t g;
    tuple_t    keys [$];
    bit        valid[$] [4];
    g = sort_gen_default(sort_plan(CT_UNSIGNED, 8, 1'b0, 1'b0), rows);
    g.bitmap_pct = 0;
    sort_rows(jobs, g, keys, valid);
    return lay_sort(jobs, c, g, keys, valid, u64_t'(REC_BYTES * rows));
  endfunction

  // Partitioned join of distinct build keys; the model runs it as partitioned
  function automatic desc_t iso_part_job(int c, int build_rows, int probe_rows, int fanout);
    plan_t  plan;
    tuple_t build[    $];
    tuple_t probe[    $];
    bit     used [key_t];
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    plan.fanout = 16'(fanout);
    chain_unique(plan, build_rows, build, used);
    for (int r = 0; r < probe_rows; r++) begin
      tuple_t tuple;
      int     pick;
      pick = $urandom_range(build.size() - 1);
      if (roll(50)) tuple = build[pick];
      else chain_random_tuple(plan, tuple);
      probe.push_back(tuple);
    end
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // ===========================================================================
  // Background streams
  // ===========================================================================

  task automatic iso_join_stream(int c);
    /* verilator no_inline_task */
    iso_running++;
    while (!iso_stop) begin
      desc_t desc;
      desc = iso_join_job(c, ISO_JOIN_BUILD, ISO_JOIN_PROBE);
      void'(iso_add_column($sformatf("ctx %0d join probe reads", c), desc, 1'b1, 1'b1));
      void'(iso_add(
          $sformatf(
              "ctx %0d join output", c
          ),
          desc.out_addr,
          desc.out_addr + desc.out_size - 1,
          1'b1,
          1'b1
      ));
      submit(c, desc);
      while (exp_q[c].size() != 0) wait_cycles(50);
    end
    iso_running--;
  endtask

  task automatic iso_sort_stream(int c);
    /* verilator no_inline_task */
    iso_running++;
    while (!iso_stop) begin
      desc_t desc;
      desc = iso_sort_job(c, ISO_SORT_ROWS);
      void'(iso_add_column($sformatf("ctx %0d sort column reads", c), desc, 1'b0, 1'b1));
      void'(iso_add(
          $sformatf(
              "ctx %0d sort output", c
          ),
          desc.out_addr,
          desc.out_addr + desc.out_size - 1,
          1'b1,
          1'b1
      ));
      sort_submit(c, desc);
      while (sort_q[c].size() != 0) wait_cycles(50);
    end
    iso_running--;
  endtask

  task automatic iso_part_stream(int c);
    /* verilator no_inline_task */
    iso_running++;
    while (!iso_stop) begin
      desc_t desc;
      desc = iso_part_job(c, ISO_PART_STREAM_BUILD, ISO_PART_STREAM_PROBE, ISO_PART_STREAM_FANOUT);
      void'(iso_add_column($sformatf("ctx %0d part probe reads", c), desc, 1'b1, 1'b1));
      void'(iso_add(
          $sformatf(
              "ctx %0d part output", c
          ),
          desc.out_addr,
          desc.out_addr + desc.out_size - 1,
          1'b1,
          1'b1
      ));
      submit(c, desc);
      while (exp_q[c].size() != 0) wait_cycles(50);
    end
    iso_running--;
  endtask

  // Contexts 1 .. n stream the kinds given, each on a context of its own
  task automatic iso_background(int kinds[$]);
    /* verilator no_inline_task */
    foreach (kinds[k]) begin
      automatic int ctx = k + 1;
      automatic int kind = kinds[k];
      if (kind == ISO_KIND_SORT) sort_open(ctx);
      else ctx_open(ctx);
      fork
        begin
          if (kind == ISO_KIND_JOIN) iso_join_stream(ctx);
          else if (kind == ISO_KIND_SORT) iso_sort_stream(ctx);
          else iso_part_stream(ctx);
        end
      join_none
    end
    while (iso_running != kinds.size()) @(posedge clk);
  endtask

  task automatic iso_background_stop();
    /* verilator no_inline_task */
    iso_stop = 1'b1;
    while (iso_running != 0) wait_cycles(50);
    iso_stop = 1'b0;
  endtask

  // Waits until every background stream has reached its steady phase
  // Streams added while this waits belong to later jobs and are not waited
  // for, because with several streams a newer job can always be starting.
  task automatic iso_background_wait(int first_handle);
    /* verilator no_inline_task */
    int last_handle;
    last_handle = iso_count;
    for (int s = first_handle; s < last_handle; s++) begin
      if (!iso_gauge[s] || iso_write[s]) continue;
      while (iso_seen(s) == 0) wait_cycles(20);
    end
    wait_cycles(ISO_EDGE + 200);
    if ($test$plusargs("iso_plant_stall"))
      fork
        iso_plant_stall();
      join_none
  endtask

  function automatic int iso_background_kinds(int flavour, ref int kinds[$]);
    kinds.delete();
    for (int k = 0; k < ISO_BACKGROUND; k++) begin
      if (flavour == ISO_KIND_PART) kinds.push_back(k == 1 ? ISO_KIND_SORT : ISO_KIND_PART);
      else if (ISO_BACKGROUND == 1) kinds.push_back(flavour);
      else kinds.push_back(k == 1 ? ISO_KIND_SORT : ISO_KIND_JOIN);
    end
    return kinds.size();
  endfunction

  // ===========================================================================
  // Abort with reclaim timing
  // ===========================================================================

  // The job's own traffic is its descriptor slot, plan, tables, columns and
  // output, and scratch when the job is its only user. A shadow job of the
  // same context has ranges of its own, so its late reads are not counted.
  int iso_job_watch[$];

  function automatic void iso_job_ranges(int c, desc_t desc, bit [15:0] index, bit sort_job);
    plan_t plan;
    u64_t  slot;
    iso_job_watch.delete();
    slot = sq_base[c] + u64_t'(DESC_BYTES) * u64_t'(index & 16'(ring_size(c) - 1));
    iso_job_watch.push_back(u_mem.add_watch(slot, slot + DESC_BYTES - 1));
    iso_job_watch.push_back(u_mem.add_watch(desc.plan_addr, desc.plan_addr + PLAN_BYTES - 1));
    plan = image.read_plan(desc.plan_addr);
    for (int side = 0; side < (sort_job ? 1 : 2); side++) begin
      u64_t table_addr;
      u64_t rows;
      table_addr = side == 0 ? desc.build_table : desc.probe_table;
      rows  = u64_t'(side == 0 ? desc.build_rows : desc.probe_rows);
      iso_job_watch.push_back(u_mem.add_watch(table_addr, table_addr + TABLE_BYTES - 1));
      for (int i = 0; i < int'(plan.keys) && i < 4 && rows != 0; i++) begin
        column_ref_t entry;
        entry = image.read_column_ref(table_addr, i);
        iso_job_watch.push_back(u_mem.add_watch(
                                entry.data, entry.data + rows * u64_t'(plan.col_width[i]) - 1));
        if (entry.valid != 0)
          iso_job_watch.push_back(u_mem.add_watch(entry.valid, entry.valid + (rows + 7) / 8 - 1));
      end
    end
    if (desc.out_size != 0)
      iso_job_watch.push_back(u_mem.add_watch(desc.out_addr, desc.out_addr + desc.out_size - 1));
    if (iso_abort_scratch) iso_job_watch.push_back(u_mem.add_watch(iso_scratch_lo, iso_scratch_hi));
  endfunction

  function automatic longint iso_last_response();
    longint last = -1;
    foreach (iso_job_watch[i])
    if (u_mem.watch_resp_last(iso_job_watch[i]) > last)
      last = u_mem.watch_resp_last(iso_job_watch[i]);
    return last;
  endfunction

  function automatic longint iso_last_request();
    longint last = -1;
    foreach (iso_job_watch[i])
    if (u_mem.watches[iso_job_watch[i]].last > last) last = u_mem.watches[iso_job_watch[i]].last;
    return last;
  endfunction

  // Aborts context c, whose first queued job is running, and times the
  // reclaim: PAGES read 0 and the completion write, against the later of the
  // abort and the job's last response. A fail_writes above 0 turns that many
  // of the job's outstanding scratch writes into SLVERR after the abort.
  task automatic iso_abort(int c, bit sort_ctx, string what, int fail_writes = 0);
    /* verilator no_inline_task */
    bit     [15:0] index;
    u64_t          cpl_addr;
    int            cpl_watch;
    int            queued;
    int            failed = 0;
    longint        abort_at;
    longint        pages_at;
    longint        cpl_at;
    longint        last_resp;
    longint        last_req;
    longint        base;
    longint        free_after;
    bit     [31:0] data;
    queued = sort_ctx ? sort_q[c].size() : exp_q[c].size();
    if (queued == 0) $fatal(1, "%s: %s: the job ended before the abort", test_name, what);
    index = sort_ctx ? sort_q[c][0].index : exp_q[c][0].index;

    // A response before these watches exist is also before the abort, which
    // is then the base of the reclaim time.
    iso_job_ranges(c, sort_ctx ? sort_q[c][0].desc : exp_q[c][0].desc, index, sort_ctx);
    cpl_addr  = cq_base[c] + u64_t'(CPL_BYTES) * u64_t'(index & 16'(ring_size(c) - 1));
    cpl_watch = u_mem.add_watch(cpl_addr, cpl_addr + CPL_BYTES - 1);

    // the active job ends aborted with some of its rows; a shadow with none
    if (sort_ctx) begin
      for (int j = 0; j < sort_q[c].size(); j++) begin
        sort_q[c][j].status = ST_ABORTED;
        sort_q[c][j].rows_exact = 1'b0;
        if (j > 0) begin
          sort_q[c][j].rows = 0;
          sort_q[c][j].rows_exact = 1'b1;
        end
      end
    end else begin
      for (int j = 0; j < exp_q[c].size(); j++) begin
        exp_q[c][j].result.status = ST_ABORTED;
        exp_q[c][j].result.rows_exact = 1'b0;
        exp_q[c][j].result.pairs_exact = 1'b0;
        if (j > 0) begin
          exp_q[c][j].result.rows = 0;
          exp_q[c][j].result.rows_exact = 1'b1;
        end
      end
    end
    iso_abort_seen[c] = -1;
    reg_write(creg(c, CTX_CTRL), CTRL_ABORT);

    // the monitor may note the response after this task resumes in its cycle
    for (int n = 0; n < 4 && iso_abort_seen[c] < 0; n++) @(posedge clk);
    abort_at = iso_abort_seen[c];
    if (abort_at < 0)
      $fatal(1, "%s: %s: the abort write was not seen on the host port", test_name, what);
    iso_events.push_back(abort_at);
    if (fail_writes > 0)
      failed = u_mem.fail_outstanding_writes(iso_scratch_lo, iso_scratch_hi, fail_writes);

    // pages back, then the completion
    do begin
      reg_read(creg(c, CTX_PAGES), data);
      pages_at = cycle;
    end while (data[14:0] != 0 || data[30:16] != 0);
    if (sort_ctx) while (sort_q[c].size() != 0) wait_cycles(10);
    else while (exp_q[c].size() != 0) wait_cycles(10);
    cpl_at = u_mem.watches[cpl_watch].first;
    last_resp = iso_last_response();
    last_req = iso_last_request();
    if (cpl_at < 0) $fatal(1, "%s: %s: no completion write seen", test_name, what);
    if (last_resp > cpl_at)
      $fatal(
          1,
          "%s: %s: completion written at %0d before the job's last response at %0d",
          test_name,
          what,
          cpl_at,
          last_resp
      );
    iso_events.push_back(last_resp);
    base = last_resp > abort_at ? last_resp : abort_at;
    free_after = (pages_at > cpl_at ? pages_at : cpl_at) - base;
    $display(
        "[%0d] %s: abort %s: %0d SLVERR after it; cycles from the abort: last request %0d, last response %0d, PAGES 0 by %0d, completion %0d; free %0d cycles after the last response",
        cycle, test_name, what, failed, last_req - abort_at, last_resp - abort_at,
        pages_at - abort_at, cpl_at - abort_at, free_after);
    if (fail_writes > 0 && failed == 0)
      $fatal(1, "%s: %s: no scratch write was outstanding at the abort", test_name, what);
    iso_aborts++;
    if (free_after > iso_free_worst) iso_free_worst = free_after;
    reg_write(creg(c, CTX_CTRL), CTRL_ENABLE);
  endtask

  task automatic iso_abort_report();
    /* verilator no_inline_task */
    if (iso_aborts == 0) $fatal(1, "%s: no abort was timed", test_name);
    $display("abort free_after=%0d (worst of %0d aborts)", iso_free_worst, iso_aborts);
    if (iso_free_worst > ISO_FREE_LIMIT)
      $fatal(
          1,
          "%s: resources free %0d cycles after the last response, over %0d",
          test_name,
          iso_free_worst,
          ISO_FREE_LIMIT
      );
  endtask

  task automatic iso_scratch();
    /* verilator no_inline_task */
    sort_scratch(SORT_MAX_PAGES);
    iso_scratch_lo = SCRATCH_REGION;
    iso_scratch_hi = SCRATCH_REGION + sort_usable_pages() * 4096 - 1;
  endtask

  // ===========================================================================
  // Tests: isolation
  // ===========================================================================

  // Short jobs of varied plans on context 0, each doorbell timed to land
  // near the commit of the job before it: after the probe reads or the first
  // output response of the job two places ahead, plus 0 to 80 cycles.
  task automatic iso_commit_events(int a, int count);
    /* verilator no_inline_task */
    desc_t     desc         [$];
    int        probe_counter[$];
    int        out_watch    [$];
    longint    rung         [$];
    job_expect e;
    if (!collector_on[a]) ctx_open(a, 4, 1, 1'b1);
    for (int n = 0; n < count; n++) begin
      gen_t g;
      g = gen_default(random_join_plan(8'(n % 6)), $urandom_range(80, 30), $urandom_range(80, 30));
      desc.push_back(jobs.make_join(a, g));
      iso_mark_job(a, desc[n]);
      probe_counter.push_back(iso_add_column(
                              $sformatf("ctx %0d job %0d probe", a, n), desc[n], 1'b1, 1'b0));
      out_watch.push_back(u_mem.add_watch(desc[n].out_addr,
                                          desc[n].out_addr + desc[n].out_size + 63));
    end
    iso_cpl_lo = cq_base[a];
    iso_cpl_hi = cq_base[a] + u64_t'(CPL_BYTES * ring_size(a)) - 1;
    iso_cpl_aw.delete();
    enqueue(a, desc[0], 1'b0, 1'b1, e);
    enqueue(a, desc[1], 1'b1, 1'b1, e);
    for (int n = 2; n < count; n++) begin
      int ahead;
      bit by_output;
      int delay;
      enqueue(a, desc[n], 1'b0, 1'b1, e);
      ahead = n - 2;
      by_output = roll(50);
      delay = $urandom_range(80);
      while (cq_seen[a] <= 16'(ahead)) begin
        if (by_output && u_mem.watch_resp_last(out_watch[ahead]) >= 0) break;
        if (!by_output && iso_seen(probe_counter[ahead]) >= iso_total(probe_counter[ahead])) break;
        @(posedge clk);
      end
      wait_cycles(delay);
      reg_write(creg(a, CTX_SQ_TAIL), 32'(sw_tail[a]));
      rung.push_back(cycle);
    end
    while (exp_q[a].size() != 0) wait_cycles(20);

    // where each doorbell fell against the completion of the job two ahead
    begin
      longint early = 0;
      longint late = 0;
      int     early_count = 0;
      if (iso_cpl_aw.size() < count)
        $fatal(1, "%s: %0d completion writes seen of %0d", test_name, iso_cpl_aw.size(), count);
      foreach (rung[i]) begin
        longint offset;
        offset = rung[i] - iso_cpl_aw[i];
        if (offset < early) early = offset;
        if (offset > late) late = offset;
        if (offset < 0) early_count++;
      end
      $display(
          "%s: %0d doorbells from %0d to %0d cycles around the completion write two jobs ahead, %0d before it",
          test_name, rung.size(), early, late, early_count);
    end
  endtask

  task automatic test_iso_commit();
    /* verilator no_inline_task */
    int kinds [$];
    int first;
    iso_scratch();
    u_mem.set_latency(200, 200);
    u_mem.set_ready(100);
    iso_trace_on = $test$plusargs("iso_trace");
    void'(iso_background_kinds(ISO_KIND_JOIN, kinds));
    first = iso_count;
    iso_background(kinds);
    iso_background_wait(first);
    iso_commit_events(0, 24);
    iso_background_stop();
    iso_judge("commits");
    wait_all_done();
    sort_finish_any();
  endtask

  // Long joins on context 0 aborted in build or probe, some with a shadow
  task automatic iso_abort_events(int a, int rounds);
    /* verilator no_inline_task */
    if (!collector_on[a]) ctx_open(a, 4, 1, 1'b1);
    iso_abort_scratch = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      desc_t desc;
      int    build_counter;
      int    probe_counter;
      bit    in_build;
      bit    shadow;
      string what;
      in_build = round % 2 == 0;
      shadow = round % 3 == 2;
      desc = iso_join_job(a, ISO_LONG_BUILD, ISO_LONG_PROBE);
      iso_mark_job(a, desc);
      build_counter =
          iso_add_column($sformatf("ctx %0d round %0d build", a, round), desc, 1'b0, 1'b0);
      probe_counter =
          iso_add_column($sformatf("ctx %0d round %0d probe", a, round), desc, 1'b1, 1'b0);
      submit(a, desc);
      if (shadow) begin
        bit [31:0] data;
        submit(a, iso_join_job(a, 100, 100));
        do reg_read(REG_SLOT_STATUS, data); while (data[15:8] == 0 && exp_q[a].size() != 0);
      end
      if (in_build) begin
        while (iso_seen(build_counter) < iso_total(build_counter) / 4 &&
               exp_q[a].size() != 0) @(posedge clk);
      end else begin
        while (iso_seen(probe_counter) < iso_total(probe_counter) / 4 &&
               exp_q[a].size() != 0) @(posedge clk);
      end
      what = $sformatf("round %0d in %s%s", round, in_build ? "build" : "probe",
                       shadow ? " with a shadow" : "");
      iso_abort(a, 1'b0, what);
      if (in_build && iso_seen_before(build_counter, iso_abort_seen[a]) >= iso_total(build_counter))
        $fatal(1, "%s: %s: every build beat was read before the abort", test_name, what);
      if (!in_build && iso_seen_before(
              probe_counter, iso_abort_seen[a]
          ) >= iso_total(
              probe_counter
          ))
        $fatal(1, "%s: %s: every probe beat was read before the abort", test_name, what);
      wait_cycles($urandom_range(2000, 600));
    end
  endtask

  task automatic test_iso_abort();
    /* verilator no_inline_task */
    int kinds [$];
    int first;
    iso_scratch();
    u_mem.set_latency(200, 200);
    u_mem.set_ready(100);
    void'(iso_background_kinds(ISO_BACKGROUND == 1 ? ISO_KIND_SORT : ISO_KIND_JOIN, kinds));
    first = iso_count;
    iso_background(kinds);
    iso_background_wait(first);
    iso_abort_events(0, 6);
    iso_background_stop();
    iso_abort_report();
    iso_judge("aborts");
    sort_finish_any();
  endtask

  // Partitioned joins stream while context 0 commits and aborts
  task automatic test_iso_part();
    /* verilator no_inline_task */
    int kinds [$];
    int first;
    iso_scratch();
    u_mem.set_latency(200, 200);
    u_mem.set_ready(100);
    void'(iso_background_kinds(ISO_KIND_PART, kinds));
    first = iso_count;
    iso_background(kinds);
    iso_background_wait(first);
    iso_commit_events(0, ISO_PART_COMMITS);
    iso_abort_events(0, ISO_PART_ABORTS);
    iso_background_stop();
    iso_abort_report();
    iso_judge("commits and aborts beside partitioned joins");
    sort_finish_any();
  endtask

  // Sort contexts are checked by sort_finish, the others by finish_test
  task automatic sort_finish_any();
    /* verilator no_inline_task */
    sort_wait_all();
    if (sort_submitted != 0) sort_finish();
    finish_test();
  endtask

  // ===========================================================================
  // Tests: bank sweeps
  // ===========================================================================

  localparam int ISO_SWEEP_JOBS = 600;

  // Bank sweeps begin where a bank's ready falls
  int                   iso_sweeps = 0;
  logic [mhj_pkg::MAX_BANKS-1:0] iso_ready_last = '0;

  always @(posedge clk) begin
    if (rst_n && tests_go) begin
      if ((iso_ready_last & ~u_dut.u_hash_table.o_bank_ready) != '0) iso_sweeps++;
      iso_ready_last <= u_dut.u_hash_table.o_bank_ready;
    end
  end

  // Context 0 runs a partitioned join of the build's largest fan-out, whose
  // restarts wrap the generation of its bank group, and then one-bank joins
  // until a grant wraps a bank too, beside an on-chip probe stream of
  // context 1 at a fixed 50-cycle latency. The owner waits for its sweeps, so
  // the hold checker must charge no sweep hold.
  task automatic test_iso_sweep();
    /* verilator no_inline_task */
    int    kinds [$];
    int    first;
    int    part_sweeps;
    int    grant_sweeps;
    int    jobs_sent;
    desc_t desc;
    iso_scratch();
    u_mem.set_latency(50, 50);
    u_mem.set_ready(100);
    kinds.push_back(ISO_KIND_JOIN);
    first = iso_count;
    iso_background(kinds);
    iso_background_wait(first);

    ctx_open(0);
    iso_event_ctx[0] = 1'b1;
    iso_mark_range(region_of(0), region_of(0) + HEAP_OFFSET - 1);
    desc = iso_part_job(0, 16 * PARTS, 16 * PARTS, PARTS);
    iso_mark_job(0, desc);
    iso_sweeps = 0;
    submit(0, desc);
    while (exp_q[0].size() != 0) wait_cycles(20);
    part_sweeps = iso_sweeps;

    jobs_sent = 0;
    while (iso_sweeps == part_sweeps && jobs_sent < ISO_SWEEP_JOBS) begin
      submit(0, iso_join_job(0, 40, 40));
      jobs_sent++;
      while (exp_q[0].size() > 8) wait_cycles(10);
    end
    while (exp_q[0].size() != 0) wait_cycles(20);
    grant_sweeps = iso_sweeps - part_sweeps;
    $display("%s: %0d sweeps in the partitioned join (%0d restarts), %0d at grants in %0d one-bank joins",
             test_name, part_sweeps, u_dut.iso_events[2], grant_sweeps, jobs_sent);
    if (PARTS > 255 && part_sweeps == 0) $fatal(1, "%s: no restart wrapped a bank", test_name);
    if (grant_sweeps == 0) $fatal(1, "%s: no grant wrapped a bank", test_name);
    iso_background_stop();
    iso_judge("bank sweeps");
    sort_finish_any();
  endtask

  // ===========================================================================
  // Tests: abort reclaim
  // ===========================================================================

  // On-chip join streams run beside, so every scratch access is the aborted job's
  task automatic test_abort_reclaim();
    /* verilator no_inline_task */
    localparam int J = 0;
`ifdef MHJ_SMALL
    localparam int S = 3;
    localparam int STREAMS = 1;
    localparam int SORT_ROWS = 4000;
`else
    localparam int S = 3;
    localparam int STREAMS = 2;
    localparam int SORT_ROWS = 20000;
`endif
    int        first;
    job_expect e;
    iso_scratch();
    u_mem.set_latency(100, 400);
    first = iso_count;
    for (int k = 0; k < STREAMS; k++) begin
      automatic int ctx = k + 1;
      ctx_open(ctx);
      fork
        iso_join_stream(ctx);
      join_none
    end
    while (iso_running != STREAMS) @(posedge clk);
    iso_background_wait(first);
    ctx_open(J, 4, 1, 1'b1);
    sort_open(S, 4, 1'b1);

    // build and probe of an on-chip join
    iso_abort_scratch = 1'b1;
    for (int k = 0; k < 2; k++) begin
      desc_t desc;
      int    counter;
      desc = iso_join_job(J, ISO_LONG_BUILD, ISO_LONG_PROBE);
      iso_mark_job(J, desc);
      counter = iso_add_column(k == 0 ? "abort build" : "abort probe", desc, k == 1, 1'b0);
      submit(J, desc);
      while (iso_seen(counter) < iso_total(counter) / 3 && exp_q[J].size() != 0) @(posedge clk);
      iso_abort(J, 1'b0, k == 0 ? "in build" : "in probe");
      if (iso_seen_before(counter, iso_abort_seen[J]) >= iso_total(counter))
        $fatal(
            1,
            "%s: the %s column was read whole before the abort",
            test_name,
            k == 0 ? "build" : "probe"
        );
    end

    // chain walk of equal keys
    begin
      int scratch_reads;
      scratch_reads = iso_add("walk scratch reads", iso_scratch_lo, iso_scratch_hi, 1'b0, 1'b0);
      chain_submit(J, chain_equal_job(J, JT_INNER, ISO_WALK_ROWS, 64, 32), e);
      iso_mark_job(J, e.desc);
      while (iso_seen(scratch_reads) < 400 && exp_q[J].size() != 0) @(posedge clk);
      iso_abort(J, 1'b0, "in chain walk");
    end

    // run generation, with an SLVERR on a run write after the abort
    begin
      desc_t desc;
      int    column;
      int    writes;
      u_mem.add_wr_delay(iso_scratch_lo, iso_scratch_hi, 300, -1);
      desc = iso_sort_job(S, SORT_ROWS);
      iso_mark_job(S, desc);
      column = iso_add_column("run generation columns", desc, 1'b0, 1'b0);
      writes = iso_add("run writes", iso_scratch_lo, iso_scratch_hi, 1'b1, 1'b0);
      sort_submit(S, desc);
      while ((iso_seen(
          column
      ) < iso_total(
          column
      ) / 3 || iso_seen(
          writes
      ) == 0 || u_mem.outstanding_in(
          iso_scratch_lo, iso_scratch_hi, 1'b1
      ) == 0) && sort_q[S].size() != 0)
      @(posedge clk);
      iso_abort(S, 1'b1, "in run generation", 1);
      if (iso_seen_before(column, iso_abort_seen[S]) >= iso_total(column))
        $fatal(1, "%s: the sort column was read whole before the abort", test_name);
    end

    // a merge pass that writes runs, not the output
    begin
      desc_t desc;
      int    column;
      int    reads;
      int    merge_output;
      desc = iso_sort_job(S, SORT_ROWS);
      iso_mark_job(S, desc);
      column = iso_add_column("merge columns", desc, 1'b0, 1'b0);
      reads = iso_add("merge reads", iso_scratch_lo, iso_scratch_hi, 1'b0, 1'b0);
      merge_output =
          iso_add("merge output", desc.out_addr, desc.out_addr + desc.out_size - 1, 1'b1, 1'b0);
      sort_submit(S, desc);
      while ((iso_seen(
          column
      ) < iso_total(
          column
      ) || iso_seen(
          reads
      ) < 64 || u_mem.outstanding_in(
          iso_scratch_lo, iso_scratch_hi, 1'b1
      ) == 0) && sort_q[S].size() != 0)
      @(posedge clk);
      iso_abort(S, 1'b1, "in a merge pass", 1);
      if (iso_seen_before(merge_output, iso_abort_seen[S]) != 0)
        $fatal(1, "%s: the merge reached its final pass before the abort", test_name);
      u_mem.clear_wr_delays();
    end

    // both contexts run clean jobs again
    submit(J, iso_join_job(J, 300, 300));
    sort_submit(S, iso_sort_job(S, 1500));
    iso_background_stop();
    sort_wait_all();
    iso_abort_report();
    iso_judge("aborts in every phase");
    sort_finish();
  endtask

  // Abort in partition spill with writes outstanding, then SLVERR on one of them
  task automatic test_abort_spill();
    /* verilator no_inline_task */
    localparam int P = 0;
    int first;
    int writes;
    desc_t desc;
    iso_scratch();
    u_mem.set_latency(100, 400);
    first = iso_count;
    ctx_open(1);
    fork
      iso_join_stream(1);
    join_none
    while (iso_running != 1) @(posedge clk);
    iso_background_wait(first);
    ctx_open(P, 4, 1, 1'b1);
    iso_abort_scratch = 1'b1;
    u_mem.add_wr_delay(iso_scratch_lo, iso_scratch_hi, 400, -1);
    for (int k = 0; k < 2; k++) begin
      desc = iso_part_job(P, ISO_PART_ROWS, ISO_PART_ROWS, ISO_FANOUT);
      iso_mark_job(P, desc);
      writes = iso_add("spill writes", iso_scratch_lo, iso_scratch_hi, 1'b1, 1'b0);
      submit(P, desc);
      if (exp_q[P][0].result.status != ST_OK) $fatal(1, "%s: model rejects the job", test_name);
      while ((iso_seen(
          writes
      ) < 32 * (k + 1) || u_mem.outstanding_in(
          iso_scratch_lo, iso_scratch_hi, 1'b1
      ) == 0) && exp_q[P].size() != 0)
      @(posedge clk);
      iso_abort(P, 1'b0, k == 0 ? "in build-side spill" : "in spill, second job", 2);
    end
    u_mem.clear_wr_delays();
    submit(P, iso_part_job(P, 2000, 2000, ISO_FANOUT));
    iso_background_stop();
    wait_all_done();
    iso_abort_report();
    iso_judge("spill aborts");
    sort_finish_any();
  endtask

  // ===========================================================================
  // Tests: commit racing a doorbell beside every job kind
  // ===========================================================================

  // Context 0 rings each doorbell either just after the previous one or near
  // the commit of the job ahead, while contexts 1 to 3 stream an on-chip join,
  // a partitioned join and a sort. Every output is checked against the models.
  task automatic test_commit_race_mixed();
    /* verilator no_inline_task */
    localparam int A = 0;
    int kinds[$];
    iso_scratch();
    kinds = '{ISO_KIND_JOIN, ISO_KIND_PART, ISO_KIND_SORT};
    iso_background(kinds);
    ctx_open(A, 3, $urandom_range(4, 1));
    for (int n = 0; n < 30; n++) begin
      gen_t  g;
      desc_t desc;
      g = gen_default(random_join_plan(8'(n % 6)), $urandom_range(200, 10), $urandom_range(200, 10));
      desc = jobs.make_join(A, g);
      wait_cycles($urandom_range(n % 3 == 0 ? 40 : 700));
      submit(A, desc);
    end
    while (exp_q[A].size() != 0) wait_cycles(50);
    iso_background_stop();
    sort_finish_any();
  endtask

  // ===========================================================================
  // Tests: reset with every unit busy
  // ===========================================================================

  localparam int RESET_SETTLE = 400;
  localparam int RESET_PART_WAIT = 1_000_000;
  localparam int RESET_ALIGN_WAIT = 50_000;

  // A scratch read beat is partition read-back when its page starts with a
  // partition record: a key followed by its own hash and zero padding. Run,
  // run-list, chain and index pages fail that test.
  int         reset_readback = -1;
  u64_t       reset_ar_addr  [64];
  int         reset_ar_beat  [64];

  function automatic bit reset_part_page(u64_t addr);
    u64_t page;
    key_t key;
    page = addr & ~u64_t'(4095);
    for (int b = 0; b < 16; b++) key[127-8*b-:8] = image.rd8(page + u64_t'(b));
    if (image.rd8(page + 24) > 8'd1 || image.rd(page + 25, 7) != 0) return 1'b0;
    return u32_t'(image.rd(page + 20, 4)) == key_hash(key);
  endfunction

  always @(posedge clk) begin
    if (rst_n && reset_readback >= 0) begin
      if (axi_arvalid && axi_arready) begin
        reset_ar_addr[axi_arid] = axi_araddr;
        reset_ar_beat[axi_arid] = 0;
      end
      if (axi_rvalid && axi_rready) begin
        u64_t addr;
        addr = reset_ar_addr[axi_rid] + u64_t'(reset_ar_beat[axi_rid] * ISO_BEAT);
        reset_ar_beat[axi_rid]++;
        if (addr >= iso_scratch_lo && addr <= iso_scratch_hi && reset_part_page(addr))
          iso_beats[reset_readback].push_back(cycle);
      end
    end
  end

  function automatic bit reset_all_active(int active[$]);
    foreach (active[i])
    if (iso_seen_between(active[i], cycle - RESET_SETTLE, cycle + 1) == 0) return 1'b0;
    return 1'b1;
  endfunction

  // Contexts: a chain walk and a sort on both builds, an on-chip join and a
  // partitioned join where slots allow. The small build's two slots hold the
  // partitioned join in place of the chain walk.
  task automatic iso_reset_round(int round, bit with_part);
    localparam int W = 0;
    localparam int S = 1;
    localparam int J = 2;
    localparam int P = 3;
`ifdef MHJ_SMALL
    localparam int SORT_ROWS = 4000;
    localparam bit WITH_J = 1'b0;
`else
    localparam int SORT_ROWS = 20000;
    localparam bit WITH_J = 1'b1;
`endif
    desc_t            desc;
    job_expect        e;
    int               active         [$];
    int               sort_column;
    int               sort_output;
    int               scratch_reads;
    int               scratch_writes;
    longint           rd_before;
    longint           wr_before;
    longint           reset_at;
    bit        [31:0] first_data;
    bit               with_walk;
    longint           deadline;
    with_walk = !(with_part && SLOTS < 3);
    iso_scratch();
    sort_open(S);
    if (with_walk) ctx_open(W);
    if (WITH_J) ctx_open(J);
    if (with_part) ctx_open(P);
    scratch_reads  = iso_add("scratch reads", iso_scratch_lo, iso_scratch_hi, 1'b0, 1'b0);
    scratch_writes = iso_add("scratch writes", iso_scratch_lo, iso_scratch_hi, 1'b1, 1'b0);

    // The partitioned join starts first and the others join it once its
    // read-back runs, because its spill of both sides outlasts an on-chip join.
    if (with_part) begin
      desc = iso_part_job(P, ISO_PART_ROWS, ISO_PART_ROWS, ISO_FANOUT);
      reset_readback = iso_add("partition read-back", 1, 0, 1'b0, 1'b0);
      active.push_back(reset_readback);
      submit(P, desc);
      deadline = cycle + RESET_PART_WAIT;
      while (iso_seen(reset_readback) < 64 && exp_q[P].size() != 0 && cycle < deadline)
        wait_cycles(10);
      if (iso_seen(reset_readback) < 64)
        $fatal(1, "%s: round %0d: no partition read-back within %0d cycles", test_name, round,
               RESET_PART_WAIT);
    end

    // a chain walk, then the other jobs beside it
    if (with_walk) begin
      desc = chain_equal_job(W, JT_INNER, ISO_WALK_ROWS, 40, 40);
      active.push_back(
          iso_add("walk output", desc.out_addr, desc.out_addr + desc.out_size - 1, 1'b1, 1'b0));
      chain_submit(W, desc, e);
      while (iso_seen(scratch_reads) < 100 && exp_q[W].size() != 0) wait_cycles(10);
      active.push_back(scratch_reads);
    end
    if (WITH_J) begin
      desc = iso_join_job(J, ISO_JOIN_BUILD, ISO_JOIN_PROBE);
      active.push_back(iso_add_column("join probe reads", desc, 1'b1, 1'b0));
      active.push_back(
          iso_add("join output", desc.out_addr, desc.out_addr + desc.out_size - 1, 1'b1, 1'b0));
      submit(J, desc);
    end
    desc = iso_sort_job(S, SORT_ROWS);
    sort_column = iso_add_column("sort column reads", desc, 1'b0, 1'b0);
    sort_output =
        iso_add("sort output", desc.out_addr, desc.out_addr + desc.out_size - 1, 1'b1, 1'b0);
    sort_submit(S, desc);

    // round 0 in run generation, round 1 in the first merge pass
    if (round == 0) begin
      while (iso_seen(sort_column) < iso_total(sort_column) / 3) wait_cycles(5);
      active.push_back(sort_column);
      active.push_back(scratch_writes);
    end else begin
      while (iso_seen(sort_column) < iso_total(sort_column)) wait_cycles(5);
      wait_cycles(400);
      if (iso_seen(sort_output) != 0)
        $fatal(1, "%s: the sort reached its output before the reset", test_name);
      active.push_back(scratch_writes);
    end

    // hold the reset until every stream moves data
    deadline = cycle + RESET_ALIGN_WAIT;
    while (!reset_all_active(active) && cycle < deadline) wait_cycles(5);
    if (round == 1 && iso_seen(sort_output) != 0)
      $fatal(1, "%s: the sort reached its output before the reset", test_name);
    stop_collectors();
    u_host.flush();
    reset_at = cycle;
    foreach (active[i]) begin
      int beats;
      beats = iso_seen_between(active[i], reset_at - RESET_SETTLE, reset_at + 1);
      $display("[%0d] %s: round %0d: %0d beats of %s in the %0d cycles before the reset", cycle,
               test_name, round, beats, iso_label[active[i]], RESET_SETTLE);
      if (beats == 0) $fatal(1, "%s: %s idle at the reset", test_name, iso_label[active[i]]);
    end
    if (u_mem.idle()) $fatal(1, "%s: no memory transaction outstanding at the reset", test_name);

    // reset, then an access in the first cycle after it
    @(posedge clk);
    reset_readback = -1;
    rst_n <= 1'b0;
    wait_cycles(8);
    rst_n <= 1'b1;
    fork
      u_host.read(creg(S, CTX_PAGES), first_data);
      u_host.write(creg(W, CTX_WEIGHT), 7);
    join
    if (first_data != 0)
      $fatal(1, "%s: PAGES %08h in the first cycle after reset", test_name, first_data);
    rd_before = u_mem.rd_count;
    wr_before = u_mem.wr_count;
    u_host.read_expect(creg(W, CTX_WEIGHT), 7, 32'hF);
    u_host.read_expect(REG_SLOT_STATUS, 0);
    u_host.read_expect(REG_POOL_FREE, 0);
    u_host.read_expect(REG_SCRATCH_PAGES, 0);
    for (int c = 0; c < CTXS; c++) begin
      u_host.read_expect(creg(c, CTX_CTRL), 0);
      u_host.read_expect(creg(c, CTX_STATUS), 0);
      u_host.read_expect(creg(c, CTX_PAGES), 0);
      u_host.read_expect(creg(c, CTX_SQ_HEAD), 0);
      u_host.read_expect(creg(c, CTX_CQ_TAIL), 0);
    end
    if (irq != 0) $fatal(1, "%s: interrupt after reset", test_name);
    if (u_mem.rd_count != rd_before || u_mem.wr_count != wr_before)
      $fatal(1, "%s: memory traffic after reset before any doorbell", test_name);

    // forget the jobs that the reset ended
    for (int c = 0; c < CTXS; c++) begin
      exp_q[c].delete();
      sort_submitted -= sort_q[c].size();
      sort_q[c].delete();
    end
  endtask

  task automatic iso_reset_test(bit with_part);
    localparam int W = 0;
    localparam int S = 1;
    localparam int P = 3;
    job_expect e;
    u_mem.set_latency(100, 400);
    for (int round = 0; round < 2; round++) iso_reset_round(round, with_part);

    // a clean job of each kind, the partitioned join last
    iso_scratch();
    ctx_open(W);
    sort_open(S);
    submit(W, iso_join_job(W, 500, 800));
    chain_submit(W, chain_equal_job(W, JT_FULL, 900, 6, 10), e);
    sort_submit(S, iso_sort_job(S, 3000));
    sort_wait_all();
    if (with_part) begin
      ctx_open(P);
      submit(P, iso_part_job(P, 3000, 3000, ISO_FANOUT));
      wait_all_done();
    end
    sort_finish();
  endtask

  task automatic test_reset_busy();
    iso_reset_test(1'b0);
  endtask

  task automatic test_reset_busy_part();
    iso_reset_test(1'b1);
  endtask

  // ===========================================================================
  // Test processes
  // ===========================================================================

`define MHJ_ISO_TEST(NAME, TASK) \
  initial begin \
    wait (tests_go); \
    if (test_name == NAME) begin \
      tests_started++; \
      TASK(); \
    end \
  end

  `MHJ_ISO_TEST("iso_commit", test_iso_commit)
  `MHJ_ISO_TEST("iso_abort", test_iso_abort)
  `MHJ_ISO_TEST("iso_part", test_iso_part)
  `MHJ_ISO_TEST("abort_reclaim", test_abort_reclaim)
  `MHJ_ISO_TEST("abort_spill", test_abort_spill)
  `MHJ_ISO_TEST("reset_busy", test_reset_busy)
  `MHJ_ISO_TEST("reset_busy_part", test_reset_busy_part)
  `MHJ_ISO_TEST("commit_race_mixed", test_commit_race_mixed)

`undef MHJ_ISO_TEST
