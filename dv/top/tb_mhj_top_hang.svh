// =============================================================================
// tb_mhj_top_hang.svh : periodic slot and job-end state trace
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // +hang_trace prints every slot's sequencer, job-end and quiet state every
  // +hang_every cycles (1000) from cycle +hang_from (0) to +hang_to.
  bit     hang_trace = 1'b0;
  longint hang_from  = 0;
  longint hang_to    = 64'h7fff_ffff_ffff_ffff;
  longint hang_every = 1000;
  bit     hang_tick;

  initial begin
    hang_trace = $test$plusargs("hang_trace");
    void'($value$plusargs("hang_from=%d", hang_from));
    void'($value$plusargs("hang_to=%d", hang_to));
    void'($value$plusargs("hang_every=%d", hang_every));
    if (hang_every < 1) hang_every = 1;
  end

  assign hang_tick = hang_trace && rst_n && cycle >= hang_from && cycle <= hang_to &&
      (cycle - hang_from) % hang_every == 0;

  // ===========================================================================
  // Shared state
  // ===========================================================================

  always @(posedge clk) begin
    if (hang_tick) begin
      $display("[%0d] hang: pool_free %0d resv_wait %b resv_held %b bank_wait %b part_lock %0d/%0d sort_lock %0d/%0d log_quiet %b log_hold %b walk_open %b/%b chain_fits %b/%b",
               cycle, u_dut.u_page_alloc.pool_free_r, u_dut.u_page_alloc.waiting_r,
               u_dut.u_page_alloc.held_r, u_dut.u_rac.u_banks.waiting_r,
               u_dut.u_sched.u_part_lock.owner_valid_r, u_dut.u_sched.u_part_lock.owner_r,
               u_dut.u_sched.u_sort.owner_valid_r, u_dut.u_sched.u_sort.owner_r,
               u_dut.log_quiet, u_dut.log_hold,
               u_dut.u_hash_table.u_walks.u_share.fits_r[0],
               u_dut.u_hash_table.u_walks.u_share.fits_r[1],
               u_dut.u_hash_table.u_chain.u_share.fits_r[0],
               u_dut.u_hash_table.u_chain.u_share.fits_r[mhj_ht_chain_pkg::SCAN_SIZES-1]);
    end
  end

  // ===========================================================================
  // Table input
  // ===========================================================================

  always @(posedge clk) begin
    if (hang_tick) begin
      $display("[%0d] hang: table in %0d/%0d slot %0d, normalizer %0d/%0d slot %0d, part reader %0d/%0d slot %0d, open %b, col cmd %0d/%0d, tuple %0d/%0d",
               cycle, u_dut.ht_in_valid, u_dut.ht_in_ready, u_dut.ht_in_hdr.tag.slot,
               u_dut.dest_valid[mhj_pkg::DEST_TABLE], u_dut.dest_ready[mhj_pkg::DEST_TABLE],
               u_dut.dest_hdr[mhj_pkg::DEST_TABLE].tag.slot, u_dut.read_valid,
               u_dut.read_ready, u_dut.read_hdr.tag.slot, u_dut.ht_slot_open,
               u_dut.col_cmd_valid, u_dut.col_cmd_ready, u_dut.tuple_valid, u_dut.tuple_ready);
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  always @(posedge clk) begin
    if (hang_tick) begin
      $display("[%0d] hang: read req %b ready %b credit_ok %b budget %0d control %0d turn %0d owner %b, arb %0d/%0d fw %0d/%0d issue %0d/%0d ar %0d/%0d, blocks ready %0d returned %0d hwm %0d, control blocks ready %0d returned %0d hwm %0d",
               cycle, u_dut.u_mem_port.u_rd_arb.i_req_valid,
               u_dut.u_mem_port.u_rd_arb.o_req_ready, u_dut.u_mem_port.u_rd_arb.id_room,
               u_dut.u_mem_port.u_rd_arb.budget_r, u_dut.u_mem_port.u_rd_arb.control_budget_r,
               u_dut.u_mem_port.u_rd_arb.turn_r,
               u_dut.u_mem_port.u_rd_arb.turn_owner_r, u_dut.u_mem_port.u_rd_arb.o_valid,
               u_dut.u_mem_port.u_rd_arb.i_ready, u_dut.u_mem_port.u_rd_fw.o_valid,
               u_dut.u_mem_port.u_rd_fw.i_ready, u_dut.u_mem_port.u_rd_issue.i_valid,
               u_dut.u_mem_port.u_rd_issue.o_ready, axi_arvalid, axi_arready,
               u_dut.u_mem_port.u_rob.u_blocks.count_r,
               u_dut.u_mem_port.u_rob.u_blocks.ret_count,
               u_dut.u_mem_port.u_rob.u_blocks.hwm_r,
               u_dut.u_mem_port.u_rob.u_control_blocks.count_r,
               u_dut.u_mem_port.u_rob.u_control_blocks.ret_count,
               u_dut.u_mem_port.u_rob.u_control_blocks.hwm_r);
    end
  end

  // ===========================================================================
  // Per slot
  // ===========================================================================

  for (genvar s = 0; s < SLOTS; s++) begin : g_hang
    always @(posedge clk) begin
      if (hang_tick) begin
        $display("[%0d] hang: slot %0d seq %s ctx %0d kill %0d ran %0d bound %0d | part %s lock %0d part %0d dirty %0d | load %s | state a%0d e%0d s%0d se%0d k%0d ke%0d | end %s quiet %0d mem %b/%b col %0d norm %0d ht %0d arb %0d rw %0d sort %0d | resv %0d drawn %0d | walks %0d chain %0d | writer queued %0d flush %0d pending %h held %0d busy %0d burst %0d overflow %0d/%0d piece %0d/%0d",
                 cycle, s, u_dut.u_sched.g_slot[s].u_seq.state_r.name(),
                 u_dut.u_sched.g_slot[s].u_seq.ctx_r, u_dut.u_sched.g_slot[s].u_seq.kill_r,
                 u_dut.u_sched.g_slot[s].u_seq.ran_r, u_dut.u_sched.g_slot[s].u_seq.bound_r,
                 u_dut.u_sched.g_slot[s].u_part.state_r.name(),
                 u_dut.u_sched.g_slot[s].u_part.lock_r, u_dut.u_sched.g_slot[s].u_part.part_r,
                 u_dut.u_sched.g_slot[s].u_part.dirty_r,
                 u_dut.u_sched.g_slot[s].u_loader.state_r.name(),
                 u_dut.slot_state[s].active, u_dut.slot_state[s].epoch,
                 u_dut.slot_state[s].shadow, u_dut.slot_state[s].shadow_epoch,
                 u_dut.slot_state[s].kill, u_dut.slot_state[s].kill_epoch,
                 u_dut.u_rac.state_r[s].name(), u_dut.u_rac.quiet[s],
                 u_dut.mem_req_busy[s], u_dut.mem_err_busy[s], u_dut.col_idle[s],
                 u_dut.norm_idle[s], u_dut.ht_idle[s], u_dut.ht_arb_idle[s], u_dut.rw_idle[s],
                 u_dut.sort_idle[s], u_dut.u_page_alloc.resv_r[s],
                 u_dut.u_page_alloc.drawn_r[s],
                 u_dut.u_hash_table.u_walks.u_share.held_r[s],
                 u_dut.u_hash_table.u_chain.u_share.held_r[s],
                 u_dut.u_result_writer.u_pack.queued_r[s],
                 u_dut.u_result_writer.u_pack.flush_req_r[s],
                 u_dut.u_result_writer.u_pack.pending_r[s],
                 u_dut.u_result_writer.u_pack.o_slot_held[s],
                 u_dut.u_result_writer.u_pack.o_slot_busy[s],
                 u_dut.u_result_writer.burst_busy[s],
                 u_dut.u_result_writer.overflow_wait_r[s],
                 u_dut.u_result_writer.error_pending_r[s],
                 u_dut.u_result_writer.u_pack.piece_valid_r,
                 u_dut.u_result_writer.u_pack.piece_slot_r);
      end
    end
  end
