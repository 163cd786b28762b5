// =============================================================================
// tb_mhj_top_misc_faults.svh : log scan beside a walk, faulted descriptor reads
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int SBW_WALK_PROBES = 64;
  localparam int SBW_GROUPS      = 32;
  localparam int SBW_COPIES      = 12;
  localparam int SBW_SINGLES     = 128;
  localparam int SBW_PROBES      = 96;
  localparam int SBW_LATENCY     = 400;
  localparam int SBW_SLACK       = 5000;
  localparam int SBW_HOLD_LIMIT  = 50000;
`ifdef MHJ_SMALL
  // Two thousand rows would take all four banks and leave the outer join none.
  localparam int SBW_WALK_ROWS   = 1024;
  localparam int SBW_FLOOR       = 4;
  localparam int SBW_HOLD_READS  = 16;
`else
  localparam int SBW_WALK_ROWS   = 2000;
  localparam int SBW_FLOOR       = 2;
  localparam int SBW_HOLD_READS  = 48;
`endif

  localparam int FBF_SETTLE      = 500;
  localparam int FBF_LIMIT       = 200000;

  // ===========================================================================
  // Jobs of the scan test
  // ===========================================================================

  // Every build row and every probe holds one key
  function automatic desc_t sbw_walk_job(int c);
    /* verilator no_inline_task */
    plan_t  plan;
    tuple_t one;
    tuple_t build[$];
    tuple_t probe[$];
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    one = '{rand64(), 0, 0, 0};
    for (int r = 0; r < SBW_WALK_ROWS; r++) build.push_back(one);
    for (int r = 0; r < SBW_WALK_PROBES; r++) probe.push_back(one);
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  // Groups of equal build keys that chain and that no probe matches, and
  // single keys of which the probes match those whose bucket never walks.
  // The node count of the chain map sizes the log scan.
  function automatic desc_t sbw_outer_job(int c, output int nodes, output int walk_reads);
    /* verilator no_inline_task */
    plan_t    plan;
    tuple_t   build[$];
    tuple_t   groups[$];
    tuple_t   singles[$];
    tuple_t   probe[$];
    bit       used[key_t];
    chain_map map;
    plan = join_plan(JT_RIGHT, CT_UNSIGNED, 8, 1'b0);
    chain_unique(plan, SBW_GROUPS, groups, used);
    chain_unique(plan, SBW_SINGLES, singles, used);
    foreach (groups[g]) for (int k = 0; k < SBW_COPIES; k++) build.push_back(groups[g]);
    foreach (singles[s]) build.push_back(singles[s]);
    build.shuffle();
    map = chain_map_of(plan, build);

    // matching probes first, then absent keys, none of them walking
    foreach (singles[s]) begin
      if (probe.size() >= SBW_PROBES / 2) break;
      if (map.walk_reads(chain_key(plan, singles[s])) == 0) probe.push_back(singles[s]);
    end
    while (probe.size() < SBW_PROBES) begin
      tuple_t tuple;
      key_t   key;
      chain_random_tuple(plan, tuple);
      key = chain_key(plan, tuple);
      if (!used.exists(key) && map.walk_reads(key) == 0) probe.push_back(tuple);
    end
    probe.shuffle();
    walk_reads = 0;
    foreach (probe[p]) walk_reads += map.walk_reads(chain_key(plan, probe[p]));
    nodes = map.total_nodes;
    return chain_lay(c, plan, build, probe, 1'b0);
  endfunction

  task automatic sbw_run(int c, desc_t desc, output longint took);
    /* verilator no_inline_task */
    job_expect e;
    longint    from;
    enqueue(c, desc, 1'b0, 1'b1, e);
    from = cycle;
    reg_write(creg(c, CTX_SQ_TAIL), 32'(sw_tail[c]));
    while (exp_q[c].size() != 0) @(posedge clk);
    took = cycle - from;
  endtask

  // ===========================================================================
  // Test: outer join log scan beside a long chain walk
  // ===========================================================================

  // The bound on the outer join beside the walk is its time alone plus one
  // scan burst at a time at its slot's floor of chain engine entries, each
  // read at most SBW_LATENCY cycles and granted once per further latency.
  task automatic test_scan_beside_walk();
    /* verilator no_inline_task */
    localparam int W = 0;
    localparam int J = 1;
    desc_t     walk_desc;
    desc_t     outer_desc;
    job_expect e;
    int        nodes;
    int        walk_reads;
    int        peak = 0;
    longint    alone;
    longint    bound;
    longint    from;
    longint    took;
    ctx_open(W);
    ctx_open(J);

    // the outer join alone
    outer_desc = sbw_outer_job(J, nodes, walk_reads);
    sbw_run(J, outer_desc, alone);
    $display("[%0d] %s: right outer join of %0d build rows (%0d chain nodes, %0d walk reads) and %0d probes took %0d cycles alone",
             cycle, test_name, outer_desc.build_rows, nodes, walk_reads, outer_desc.probe_rows,
             alone);
    if (nodes < SBW_GROUPS) $fatal(1, "%s: the outer join has %0d chain nodes", test_name, nodes);

    // the walk, until its chain reads hold the engine
    walk_desc = sbw_walk_job(W);
    enqueue(W, walk_desc, 1'b1, 1'b1, e);
    if (e.result.rows != u64_t'(SBW_WALK_ROWS * SBW_WALK_PROBES))
      $fatal(1, "%s: the model gives %0d pairs for the walk", test_name, e.result.rows);
    from = cycle;
    while (peak < SBW_HOLD_READS && cycle < from + SBW_HOLD_LIMIT) begin
      int held;
      held = u_mem.outstanding_in(SCRATCH_BASE, SCRATCH_BASE + u64_t'(SCRATCH_PAGES) * 4096 - 1,
                                  1'b0);
      if (held > peak) peak = held;
      @(posedge clk);
    end
    if (peak < SBW_HOLD_READS)
      $fatal(1, "%s: the walk held at most %0d chain reads in %0d cycles, under %0d", test_name,
             peak, SBW_HOLD_LIMIT, SBW_HOLD_READS);
    $display("[%0d] %s: walk of %0d probes down %0d equal keys holds %0d chain reads", cycle,
             test_name, SBW_WALK_PROBES, SBW_WALK_ROWS, peak);

    // the outer join beside it
    outer_desc = sbw_outer_job(J, nodes, walk_reads);
    bound = alone + longint'((nodes + walk_reads + SBW_FLOOR - 1) / SBW_FLOOR) * 2 * SBW_LATENCY +
        SBW_SLACK;
    enqueue(J, outer_desc, 1'b0, 1'b1, e);
    from = cycle;
    reg_write(creg(J, CTX_SQ_TAIL), 32'(sw_tail[J]));
    while (exp_q[J].size() != 0 && cycle < from + bound) @(posedge clk);
    if (exp_q[J].size() != 0) begin
      miss_target($sformatf("%s: ctx %0d right outer join did not complete within %0d cycles beside the walk (%0d alone, %0d chain nodes)",
                            test_name, J, bound, alone, nodes));
      while (exp_q[J].size() != 0) @(posedge clk);
      $display("[%0d] %s: ctx %0d completed %0d cycles after its doorbell, walk %s", cycle,
               test_name, J, cycle - from, exp_q[W].size() != 0 ? "still running" : "ended");
    end else begin
      took = cycle - from;
      if (exp_q[W].size() == 0)
        $fatal(1, "%s: the walk ended before ctx %0d completed (%0d cycles), so the case did not arise",
               test_name, J, took);
      $display("[%0d] %s: ctx %0d completed in %0d cycles beside the walk (bound %0d, %0d alone)",
               cycle, test_name, J, took, bound, alone);
    end
    finish_test();
  endtask

  // ===========================================================================
  // Test: faulted descriptor reads
  // ===========================================================================

  int        fbf_ar_len = -1;
  u64_t      fbf_ar_slot = 0;

  always @(posedge clk) begin
    if (rst_n && axi_arvalid && axi_arready && fbf_ar_slot != 0 && axi_araddr >= fbf_ar_slot &&
        axi_araddr < fbf_ar_slot + DESC_BYTES)
      fbf_ar_len = int'(axi_arlen);
  end

  function automatic u64_t fbf_slot(int c, bit [15:0] index);
    /* verilator no_inline_task */
    return sq_base[c] + u64_t'(DESC_BYTES) * u64_t'(index & 16'(ring_size(c) - 1));
  endfunction

  // A descriptor whose read faults, so it gets no completion and no expectation
  task automatic fbf_place(int c, desc_t desc);
    /* verilator no_inline_task */
    image.write_desc(fbf_slot(c, sw_tail[c]), desc);
    sw_tail[c]++;
    reg_write(creg(c, CTX_SQ_TAIL), 32'(sw_tail[c]));
  endtask

  // One faulted descriptor between two good ones. The fault must be raised
  // once with no completion and SQ_HEAD must pass it once, so the next
  // descriptor runs when the context is enabled again (interface
  // specification, sections 5.1 and 5.4).
  task automatic fbf_case(int c, bit by_window);
    /* verilator no_inline_task */
    gen_t      g;
    desc_t     desc;
    bit [15:0] index;
    bit [31:0] data;
    int        plan_watch;
    int        slot_watch;
    longint    from;
    string     what;
    what = by_window ? "descriptor read outside the window" : "first beat SLVERR";
    ctx_open(c, 4, 1, 1'b0);
    reg_write(creg(c, CTX_IRQ_ENABLE), IRQ_FAULT);
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), 100, 100);
    submit(c, jobs.make_join(c, g));
    wait_all_done();

    // the faulted descriptor
    desc = jobs.make_join(c, g);
    index = sw_tail[c];
    plan_watch = u_mem.add_watch(desc.plan_addr, desc.plan_addr + PLAN_BYTES - 1);
    slot_watch = u_mem.add_watch(fbf_slot(c, index), fbf_slot(c, index) + DESC_BYTES - 1);
    fbf_ar_slot = fbf_slot(c, index);
    fbf_ar_len = -1;
    if (by_window) set_window(c, region_of(c) + HEAP_OFFSET, REGION_SIZE - HEAP_OFFSET);
    else u_mem.add_beat_error(fbf_slot(c, index), fbf_slot(c, index) + DESC_BYTES - 1, 16'h1, 1);
    fbf_place(c, desc);
    poll_until(creg(c, CTX_STATUS), STATUS_FAULT, STATUS_FAULT, 2);
    reg_write(creg(c, CTX_IRQ_STATUS), IRQ_FAULT);

    // every beat of the read returned, then the fault and SQ_HEAD once
    from = cycle;
    while (u_mem.outstanding_in(fbf_slot(c, index), fbf_slot(c, index) + DESC_BYTES - 1, 1'b0) != 0)
      @(posedge clk);
    wait_cycles(FBF_SETTLE);
    $display("[%0d] %s: %s: fault seen, read of %0d beats settled after %0d cycles", cycle,
             test_name, what, fbf_ar_len + 1, cycle - from);
    if (by_window && u_mem.watch_reads(slot_watch) != 0)
      $fatal(1, "%s: %s: the refused read was issued", test_name, what);
    if (!by_window && fbf_ar_len < 0) $fatal(1, "%s: %s: no read of the slot", test_name, what);
`ifdef MHJ_SMALL
    if (!by_window && fbf_ar_len != 1)
      $fatal(1, "%s: %s: the read has %0d beats, not two", test_name, what, fbf_ar_len + 1);
`endif
    reg_read(creg(c, CTX_SQ_HEAD), data);
    if (data[15:0] != 16'(index + 1))
      $fatal(1, "%s: %s: SQ_HEAD %0d after the faulted descriptor %0d, expected %0d", test_name,
             what, data[15:0], index, 16'(index + 1));
    u_host.read_expect(creg(c, CTX_CTRL), 0, CTRL_ENABLE);
    u_host.read_expect(creg(c, CTX_STATUS), STATUS_FAULT, STATUS_FAULT | STATUS_BUSY);
    reg_read(creg(c, CTX_IRQ_STATUS), data);
    if (data & IRQ_FAULT) $fatal(1, "%s: %s: the fault was raised again", test_name, what);
    reg_read(creg(c, CTX_CQ_TAIL), data);
    if (data[15:0] != cq_seen[c]) $fatal(1, "%s: %s: completion written", test_name, what);
    if (u_mem.watch_hits(plan_watch) != 0)
      $fatal(1, "%s: %s: the faulted descriptor's plan was read", test_name, what);
    u_mem.clear_errors();
    fbf_ar_slot = 0;

    // the next descriptor runs once the context is enabled again
    set_window(c, region_of(c), REGION_SIZE);
    submit(c, jobs.make_join(c, g));
    reg_write(creg(c, CTX_CTRL), CTRL_ENABLE);
    from = cycle;
    while (exp_q[c].size() != 0 && cycle < from + FBF_LIMIT) @(posedge clk);
    if (exp_q[c].size() != 0) begin
      reg_read(creg(c, CTX_SQ_HEAD), data);
      $fatal(1, "%s: %s: descriptor %0d did not complete within %0d cycles of the enable (SQ_HEAD %0d)",
             test_name, what, 16'(index + 1), FBF_LIMIT, data[15:0]);
    end
    $display("[%0d] %s: %s: descriptor %0d completed after the fault", cycle, test_name, what,
             16'(index + 1));
    finish_test();
  endtask

  initial begin
    wait (tests_go);
    if (test_name inside {"scan_beside_walk", "fetch_beat_fault", "fetch_window_fault"}) begin
      tests_started++;
      case (test_name)
        "scan_beside_walk": test_scan_beside_walk();
        "fetch_beat_fault": fbf_case(0, 1'b0);
        default: fbf_case(0, 1'b1);
      endcase
    end
  end
