// =============================================================================
// tb_mhj_top_probe_stats.svh : probe phase stall counters
// =============================================================================

  // ===========================================================================
  // Counters, enabled with +probe_stats
  // ===========================================================================

  // The phase runs from the first probe beat offered to the hash table until
  // the table reports the probe stream done.
  bit     probe_stats_en = 1'b0;
  bit     probe_stats_on = 1'b0;
  longint probe_stats[string];

  initial probe_stats_en = $test$plusargs("probe_stats");

  function automatic void probe_stat_add(string name, longint value);
    if (!probe_stats.exists(name)) probe_stats[name] = 0;
    probe_stats[name] += value;
  endfunction

  // A key column stream with beats left to read that the pool refuses a block
  function automatic logic col_pool_wait();
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int col = 0; col < mhj_pkg::KEY_COLS; col++) begin
        int fetch_stream = slot * 2 * mhj_pkg::KEY_COLS + col;
        if (u_dut.u_col_reader.u_fetch.active_r[fetch_stream]
            && u_dut.u_col_reader.u_fetch.left_r[fetch_stream] != '0
            && !u_dut.u_col_reader.take_ok[slot*mhj_pkg::KEY_COLS+col])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic table_take;

  assign table_take = u_dut.dest_valid[mhj_pkg::DEST_TABLE] && u_dut.dest_ready[mhj_pkg::DEST_TABLE];

  always @(posedge clk) begin
    if (rst_n && probe_stats_en) begin
      if (u_dut.dest_valid[mhj_pkg::DEST_TABLE] &&
          u_dut.dest_hdr[mhj_pkg::DEST_TABLE].kind == mhj_pkg::KIND_PROBE)
        probe_stats_on = 1'b1;
      if (probe_stats_on) begin
        probe_stat_add("cycles", 1);

        // column reader into the normalizer
        probe_stat_add("col.take", longint'(u_dut.tuple_valid && u_dut.tuple_ready));
        probe_stat_add("col.empty", longint'(!u_dut.tuple_valid));
        probe_stat_add("col.stall", longint'(u_dut.tuple_valid && !u_dut.tuple_ready));

        probe_stat_add("col.pick", longint'(u_dut.u_col_reader.u_assembler.pick));
        probe_stat_add("col.credit_none",
                       longint'(u_dut.u_col_reader.u_assembler.credit_ok[mhj_pkg::DEST_TABLE] == '0));

        // table queue into the hash table
        probe_stat_add("queue.take", longint'(table_take));
        probe_stat_add("queue.empty", longint'(!u_dut.dest_valid[mhj_pkg::DEST_TABLE]));
        probe_stat_add("queue.stall.room", longint'(u_dut.dest_valid[mhj_pkg::DEST_TABLE] &&
                                                    !u_dut.u_hash_table.room));
        probe_stat_add("queue.stall.scan", longint'(u_dut.dest_valid[mhj_pkg::DEST_TABLE] &&
                                                    u_dut.u_hash_table.scan_claim_r));
        if (u_dut.ht_in_valid && u_dut.ht_in_ready)
          probe_stat_add("table.lanes", longint'($countones(u_dut.u_hash_table.beat_enter)));

        // dispatch window
        probe_stat_add("win.held", longint'($countones(u_dut.u_hash_table.u_window.valid_r)));
        probe_stat_add("win.grant", longint'($countones(u_dut.u_hash_table.u_window.grant)));
        probe_stat_add("win.eligible",
                       longint'($countones(u_dut.u_hash_table.u_window.valid_r &
                                           u_dut.u_hash_table.u_window.live_r &
                                           ~u_dut.u_hash_table.u_window.blocked_r)));
        probe_stat_add("win.blocked", longint'($countones(u_dut.u_hash_table.u_window.valid_r &
                                                          u_dut.u_hash_table.u_window.blocked_r)));
        probe_stat_add("win.bank_lost", longint'($countones(u_dut.u_hash_table.u_window.bank_lost)));
        probe_stat_add("win.credit_low", longint'(!u_dut.u_hash_table.u_window.i_credit_ok));

        // chain walks and results
        probe_stat_add("walk.take", longint'(u_dut.u_hash_table.walk_valid &&
                                             u_dut.u_hash_table.walk_ready));
        probe_stat_add("walk.stall", longint'(u_dut.u_hash_table.walk_valid &&
                                              !u_dut.u_hash_table.walk_ready));
        probe_stat_add("res.beat", longint'(u_dut.ht_res_valid && u_dut.ht_res_ready));
        probe_stat_add("res.stall", longint'(u_dut.ht_res_valid && !u_dut.ht_res_ready));

        // memory port
        probe_stat_add("rd.col.stall", longint'(u_dut.rd_req_valid[mhj_pkg::RD_COL] &&
                                                !u_dut.rd_req_ready[mhj_pkg::RD_COL]));
        probe_stat_add("rd.col.take", longint'(u_dut.rd_req_valid[mhj_pkg::RD_COL] &&
                                               u_dut.rd_req_ready[mhj_pkg::RD_COL]));
        probe_stat_add("rd.chain.stall", longint'(u_dut.rd_req_valid[mhj_pkg::RD_CHAIN] &&
                                                  !u_dut.rd_req_ready[mhj_pkg::RD_CHAIN]));
        probe_stat_add("rd.chain.take", longint'(u_dut.rd_req_valid[mhj_pkg::RD_CHAIN] &&
                                                 u_dut.rd_req_ready[mhj_pkg::RD_CHAIN]));
        probe_stat_add("rd.ids_busy",
                       longint'(RD_IDS - $countones(u_dut.u_mem_port.u_rd_issue.free_r)));
        probe_stat_add("rd.ids_none", longint'(u_dut.u_mem_port.u_rd_issue.free_r == '0));
        probe_stat_add("rob.blocks_avail", longint'(u_dut.u_mem_port.rob_blocks_avail));
        probe_stat_add("rd.bus", longint'(axi_rvalid && axi_rready));
        probe_stat_add("rd.col.inflight", longint'(u_dut.u_mem_port.u_rd_arb.used[mhj_pkg::RD_COL]));
        probe_stat_add("rd.chain.inflight",
                       longint'(u_dut.u_mem_port.u_rd_arb.used[mhj_pkg::RD_CHAIN]));
        probe_stat_add("col.pool_wait", longint'(col_pool_wait()));
      end
      if (u_dut.ht_done_valid && u_dut.ht_done_kind == mhj_pkg::KIND_PROBE && probe_stats_on) begin
        probe_stats_on = 1'b0;
        probe_stats_show();
      end
    end
  end

  function automatic void probe_stats_show();
    real cycles;
    cycles = real'(probe_stats["cycles"]);
    $display("probe stats over %0d cycles (per cycle):", probe_stats["cycles"]);
    foreach (probe_stats[name]) begin
      if (name != "cycles")
        $display("  %-18s %10d  %8.3f", name, probe_stats[name], real'(probe_stats[name]) / cycles);
    end
    probe_stats.delete();
  endfunction

  // ===========================================================================
  // Read channel utilization, for the probe-rate tests
  // ===========================================================================

  // R beats taken up to each memory model cycle, so a test can read the
  // channel's use over any window it measured with the model's watches.
  bit     rd_util_on = 1'b0;
  longint rd_beats_total = 0;
  longint rd_beats_at[longint];

  always @(posedge clk) begin
    if (rst_n && rd_util_on) begin
      if (axi_rvalid && axi_rready) rd_beats_total++;
      rd_beats_at[u_mem.cycle] = rd_beats_total;
    end
  end

  function automatic real read_util(longint first, longint last);
    if (!rd_beats_at.exists(first) || !rd_beats_at.exists(last) || last <= first) return 0.0;
    return real'(rd_beats_at[last] - rd_beats_at[first]) / real'(last - first);
  endfunction

  // ===========================================================================
  // Phase events, enabled with +probe_stats
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && probe_stats_en) begin
      if (u_dut.ht_done_valid)
        $display("[%0d] probe stats: hash table done, kind %0d", cycle, u_dut.ht_done_kind);
      if (u_dut.scan_start != '0)
        $display("[%0d] probe stats: scan start %b", cycle, u_dut.scan_start);
      if (u_dut.u_hash_table.scan_finish)
        $display("[%0d] probe stats: bucket scan finished", cycle);
      if (u_dut.u_hash_table.chain_scan_done != '0)
        $display("[%0d] probe stats: log scan done", cycle);
    end
  end
