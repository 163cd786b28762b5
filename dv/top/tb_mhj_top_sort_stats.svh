// =============================================================================
// tb_mhj_top_sort_stats.svh : final merge pass stall counters
// =============================================================================

  // ===========================================================================
  // Counters, enabled with +sort_stats
  // ===========================================================================

  // The window opens at the first root push of a final pass and closes when
  // the merge tree reports the command done.
  bit     sort_stats_en = 1'b0;
  bit     sort_stats_on = 1'b0;
  longint sort_stats[string];

  initial sort_stats_en = $test$plusargs("sort_stats");

  function automatic void sort_stat_add(string name, longint value);
    if (!sort_stats.exists(name)) sort_stats[name] = 0;
    sort_stats[name] += value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && sort_stats_en) begin
      if (u_dut.u_merge_tree.root_push && u_dut.mt_final) sort_stats_on = 1'b1;
      if (sort_stats_on) begin
        bit starved;
        starved = !u_dut.u_merge_tree.root_valid;
        sort_stat_add("cycles", 1);

        // merge root
        sort_stat_add("root.push", longint'(u_dut.u_merge_tree.root_push));
        sort_stat_add("root.records", u_dut.u_merge_tree.root_push ?
                                      longint'(u_dut.u_merge_tree.root_count) : 0);
        sort_stat_add("root.starved", longint'(starved));
        sort_stat_add("root.blocked", longint'(u_dut.u_merge_tree.root_valid &&
                                               !u_dut.u_merge_tree.out_fifo_ready));
        sort_stat_add("root.not_run", longint'(!u_dut.u_merge_tree.run));
        sort_stat_add("leaf.empty", longint'(SORT_WAYS -
                                             $countones(u_dut.u_merge_tree.leaf_valid)));

        // leaf fetch
        sort_stat_add("fetch.issue", longint'(u_dut.u_merge_tree.u_fetch.issue));
        sort_stat_add("fetch.own_want", longint'(u_dut.u_merge_tree.u_fetch.own_any));
        sort_stat_add("fetch.lend_want", longint'(u_dut.u_merge_tree.u_fetch.winner.valid));
        sort_stat_add("fetch.shared_full", longint'(!u_dut.u_merge_tree.u_fetch.shared_free));
        sort_stat_add("fetch.blocks_free", longint'(u_dut.u_merge_tree.free_count));
        sort_stat_add("fetch.req_wait", longint'(u_dut.rd_req_valid[mhj_pkg::RD_MERGE] &&
                                                 !u_dut.rd_req_ready[mhj_pkg::RD_MERGE]));
        sort_stat_add("fetch.credit_out",
                      longint'(u_dut.u_mem_port.u_rd_arb.used[mhj_pkg::RD_MERGE]));
        sort_stat_add("fetch.credit_none",
                      longint'(!u_dut.u_mem_port.u_rd_arb.id_room[mhj_pkg::RD_MERGE]));
        sort_stat_add("fetch.starved_req_wait", longint'(starved &&
                                                         u_dut.rd_req_valid[mhj_pkg::RD_MERGE] &&
                                                         !u_dut.rd_req_ready[mhj_pkg::RD_MERGE]));
        sort_stat_add("fetch.starved_idle", longint'(starved &&
                                                     !u_dut.rd_req_valid[mhj_pkg::RD_MERGE]));

        // memory port read side
        sort_stat_add("rd.ids_busy",
                      longint'(RD_IDS - $countones(u_dut.u_mem_port.u_rd_issue.free_r)));
        sort_stat_add("rd.ids_none", longint'(u_dut.u_mem_port.u_rd_issue.free_r == '0));
        sort_stat_add("rd.fw_wait", longint'(u_dut.u_mem_port.rd_fw_valid &&
                                             !u_dut.u_mem_port.rd_fw_ready));
        sort_stat_add("rd.merge_beats", longint'(u_dut.rd_valid[mhj_pkg::RD_MERGE]));
        sort_stat_add("axi.ar", longint'(axi_arvalid && axi_arready));
        sort_stat_add("axi.r", longint'(axi_rvalid && axi_rready));
        sort_stat_add("axi.r_stall", longint'(axi_rvalid && !axi_rready));
        sort_stat_add("mem.rd_out", longint'(u_mem.rd_outstanding));

        // output side
        sort_stat_add("out.stall", longint'(u_dut.mt_valid && !u_dut.mt_ready));
        sort_stat_add("res.stall", longint'(u_dut.res_valid && !u_dut.res_ready));
        sort_stat_add("rw.beat_stall", longint'(u_dut.u_result_writer.beat_valid &&
                                                !u_dut.u_result_writer.beat_ready));
        sort_stat_add("rw.req_wait", longint'(u_dut.wr_req_valid[mhj_pkg::WR_RESULT] &&
                                              !u_dut.wr_req_ready[mhj_pkg::WR_RESULT]));
        sort_stat_add("rw.data_wait", longint'(u_dut.wr_data_valid[mhj_pkg::WR_RESULT] &&
                                               !u_dut.wr_data_ready[mhj_pkg::WR_RESULT]));
        sort_stat_add("rw.credit_out",
                      longint'(u_dut.u_mem_port.u_wr_arb.used[mhj_pkg::WR_RESULT]));
        sort_stat_add("axi.w", longint'(axi_wvalid && axi_wready));
        sort_stat_add("axi.w_stall", longint'(axi_wvalid && !axi_wready));
        sort_stat_add("axi.aw_stall", longint'(axi_awvalid && !axi_awready));
        sort_stat_add("mem.wr_out", longint'(u_mem.wr_outstanding));
      end
      if (u_dut.merge_done_valid && sort_stats_on) begin
        sort_stats_on = 1'b0;
        sort_stats_show();
      end
    end
  end

  function automatic void sort_stats_show();
    real cycles;
    cycles = real'(sort_stats["cycles"]);
    $display("sort stats over %0d cycles (per cycle):", sort_stats["cycles"]);
    foreach (sort_stats[name]) begin
      if (name != "cycles")
        $display("  %-24s %10d  %8.3f", name, sort_stats[name], real'(sort_stats[name]) / cycles);
    end
    sort_stats.delete();
  endfunction
