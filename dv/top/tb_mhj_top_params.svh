// =============================================================================
// tb_mhj_top_params.svh : take sizes seen by the share instances
// =============================================================================

  // Walk places are taken for one and two beats of probes, and chain engine
  // entries for log scan bursts of 1, 2, 4 and 8 nodes (architecture, sections
  // 8.3 and 8.4). Both instances must see exactly these sizes from time zero.
`ifdef MHJ_SMALL
  localparam int TAKE_LANES = 1;
`else
  localparam int TAKE_LANES = 4;
`endif
  localparam int PLACE_TAKES[2] = '{TAKE_LANES, 2 * TAKE_LANES};
  localparam int ENTRY_TAKES[4] = '{1, 2, 4, 8};

  initial begin
    if (u_dut.u_hash_table.u_walks.u_share.NEEDS != 2 ||
        u_dut.u_hash_table.u_chain.u_share.NEEDS != 4) begin
      $fatal(1, "take sizes: %0d flags for walk places and %0d for chain engine entries, not 2 and 4",
             u_dut.u_hash_table.u_walks.u_share.NEEDS, u_dut.u_hash_table.u_chain.u_share.NEEDS);
    end
    for (int need = 0; need < 2; need++) begin
      if (int'(u_dut.u_hash_table.u_walks.u_share.NEED[need]) != PLACE_TAKES[need]) begin
        $fatal(1, "take sizes: walk places flag %0d is for %0d, not %0d", need,
               int'(u_dut.u_hash_table.u_walks.u_share.NEED[need]), PLACE_TAKES[need]);
      end
    end
    for (int need = 0; need < 4; need++) begin
      if (int'(u_dut.u_hash_table.u_chain.u_share.NEED[need]) != ENTRY_TAKES[need]) begin
        $fatal(1, "take sizes: chain engine entries flag %0d is for %0d, not %0d", need,
               int'(u_dut.u_hash_table.u_chain.u_share.NEED[need]), ENTRY_TAKES[need]);
      end
    end
  end
