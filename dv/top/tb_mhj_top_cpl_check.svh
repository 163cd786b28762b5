// =============================================================================
// tb_mhj_top_cpl_check.svh : completion writes against submitted jobs
// =============================================================================

  // ===========================================================================
  // Submitted jobs
  // ===========================================================================

  // Every descriptor put on a ring is listed with its context, index and
  // cookie. Every completion write seen at the memory port must match one
  // listed job of the ring it lands in, and only once. A job whose ring is
  // set up again, or that a reset has forgotten, can no longer complete.
  localparam int CPL_WAITING = 0;
  localparam int CPL_WRITTEN = 1;
  localparam int CPL_RETIRED = 2;
  localparam string CPL_STATE_NAME[3] = '{"waiting", "written", "retired"};

  typedef struct {
    bit [15:0] index;
    bit [31:0] cookie;
    int        state;
    longint    written_at;
  } cpl_job_t;

  cpl_job_t cpl_jobs     [CTXS][$];
  int       cpl_writes   [CTXS];
  int       cpl_area_hits[CTXS];

  function automatic void cpl_expect(int c, bit [15:0] index, bit [31:0] cookie);
    cpl_job_t job;
    job.index = index;
    job.cookie = cookie;
    job.state = CPL_WAITING;
    job.written_at = -1;
    cpl_jobs[c].push_back(job);
  endfunction

  function automatic void cpl_retire(int c);
    foreach (cpl_jobs[c][i]) if (cpl_jobs[c][i].state == CPL_WAITING) cpl_jobs[c][i].state = CPL_RETIRED;
  endfunction

  function automatic int cpl_waiting(int c);
    int count = 0;
    foreach (cpl_jobs[c][i]) if (cpl_jobs[c][i].state == CPL_WAITING) count++;
    return count;
  endfunction

  // Context whose completion area holds the address, or -1
  function automatic int cpl_area(u64_t addr);
    int c;
    if (addr < REGION_BASE || addr >= REGION_BASE + u64_t'(CTXS) * REGION_SIZE) return -1;
    c = int'((addr - REGION_BASE) / REGION_SIZE);
    if (addr < region_of(c) + CQ_OFFSET || addr >= region_of(c) + HEAP_OFFSET) return -1;
    return c;
  endfunction

  // ===========================================================================
  // Completion entries on the write channel
  // ===========================================================================

  function automatic void cpl_entry(int c, u64_t addr, bit [255:0] bytes);
    bit [31:0] cookie;
    bit [15:0] status;
    bit [ 7:0] ctx;
    bit [63:0] rows;
    bit [15:0] index;
    string     what;
    int        found;
    cookie = bytes[31:0];
    status = bytes[47:32];
    ctx    = bytes[63:56];
    rows   = bytes[127:64];
    index  = bytes[143:128];
    what   = $sformatf("%s: completion write at %h in the ring of ctx %0d (cookie %08h status %s rows %0d index %0d context field %0d)",
                       test_name, addr, c, cookie, status_name(status), rows, index, ctx);
    cpl_area_hits[c]++;
    if (addr < cq_base[c] || addr >= cq_base[c] + u64_t'(CPL_BYTES * ring_size(c)))
      $fatal(1, "%s lies outside the ring of %0d entries", what, ring_size(c));
    if (int'(ctx) != c) $fatal(1, "%s names another context", what);

    found = -1;
    foreach (cpl_jobs[c][i]) begin
      if (cpl_jobs[c][i].index == index && cpl_jobs[c][i].cookie == cookie &&
          cpl_jobs[c][i].state == CPL_WAITING) begin
        found = i;
        break;
      end
    end
    if (found >= 0) begin
      cpl_jobs[c][found].state = CPL_WRITTEN;
      cpl_jobs[c][found].written_at = cycle;
      cpl_writes[c]++;
      return;
    end
    foreach (cpl_jobs[c][i]) begin
      if (cpl_jobs[c][i].index == index && cpl_jobs[c][i].cookie == cookie) begin
        if (cpl_jobs[c][i].state == CPL_WRITTEN)
          $fatal(1, "%s repeats the completion written at cycle %0d", what,
                 cpl_jobs[c][i].written_at);
        $fatal(1, "%s belongs to a job the ring or a reset has dropped", what);
      end
    end
    $fatal(1, "%s matches no submitted job (%0d jobs waiting)", what, cpl_waiting(c));
  endfunction

  // W beats are matched to their AW in order, and may arrive before it
  u64_t            cpl_aw_addr[$];
  int              cpl_aw_len [$];
  bit [  DW-1:0]   cpl_w_data [$];
  bit [DW/8-1:0]   cpl_w_strb [$];
  int              cpl_w_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_aw_addr.delete();
      cpl_aw_len.delete();
      cpl_w_data.delete();
      cpl_w_strb.delete();
      cpl_w_beat = 0;
      for (int c = 0; c < CTXS; c++) cpl_retire(c);
    end else begin
      if (axi_awvalid && axi_awready) begin
        cpl_aw_addr.push_back(axi_awaddr);
        cpl_aw_len.push_back(int'(axi_awlen));
      end
      if (axi_wvalid && axi_wready) begin
        cpl_w_data.push_back(axi_wdata);
        cpl_w_strb.push_back(axi_wstrb);
      end
      while (cpl_aw_addr.size() != 0 && cpl_w_data.size() != 0) begin
        bit [  DW-1:0] data;
        bit [DW/8-1:0] strobe;
        u64_t          beat_addr;
        int            c;
        data = cpl_w_data.pop_front();
        strobe = cpl_w_strb.pop_front();
        beat_addr = cpl_aw_addr[0] + u64_t'(cpl_w_beat * (DW / 8));
        c = cpl_area(cpl_aw_addr[0]);
        if (c >= 0) begin
          for (int k = 0; k < DW / 256; k++) begin
            bit [31:0] lanes;
            lanes = strobe[32*k+:32];
            if (lanes == 0) continue;
            if (lanes != '1)
              $fatal(1, "%s: write of strobes %08h at %h in the completion ring of ctx %0d", test_name,
                     lanes, beat_addr + u64_t'(32 * k), c);
            cpl_entry(c, beat_addr + u64_t'(32 * k), data[256*k+:256]);
          end
        end
        cpl_w_beat++;
        if (cpl_w_beat == cpl_aw_len[0] + 1) begin
          cpl_w_beat = 0;
          void'(cpl_aw_addr.pop_front());
          void'(cpl_aw_len.pop_front());
        end
      end
    end
  end

  function automatic int cpl_total_writes();
    int total = 0;
    for (int c = 0; c < CTXS; c++) total += cpl_writes[c];
    return total;
  endfunction

  // ===========================================================================
  // Test: completion ring faults, then more jobs and long idle periods
  // ===========================================================================

  localparam int CPL_FAULT_IDLE = 40000;
`ifdef MHJ_SMALL
  localparam int CPL_FAULT_LONG_BUILD = 1000;
  localparam int CPL_FAULT_LONG_PROBE = 8000;
  localparam int CPL_FAULT_SORT_ROWS = 2000;
`else
  localparam int CPL_FAULT_LONG_BUILD = 2000;
  localparam int CPL_FAULT_LONG_PROBE = 24000;
  localparam int CPL_FAULT_SORT_ROWS = 6000;
`endif

  int cpl_sorts_running = 0;

  task automatic cpl_sort_stream(int c, int count);
    /* verilator no_inline_task */
    cpl_sorts_running++;
    for (int n = 0; n < count; n++)
      sort_random_job(c, sort_gen_default(random_sort_plan(), $urandom_range(CPL_FAULT_SORT_ROWS, 100)));
    cpl_sorts_running--;
  endtask

  // Joins on contexts 1 and 2 and sorts on context 3
  task automatic cpl_streams(int count);
    /* verilator no_inline_task */
    fork
      stream(1, count);
      stream(2, count);
      cpl_sort_stream(3, count / 3 + 1);
    join_none
    wait_cycles(1);
  endtask

  task automatic cpl_streams_wait();
    /* verilator no_inline_task */
    while (streams_running != 0 || cpl_sorts_running != 0) wait_cycles(50);
    while (exp_q[1].size() != 0 || exp_q[2].size() != 0 || sort_q[3].size() != 0) wait_cycles(50);
  endtask

  // No completion write at all and no ring pointer moved while nothing runs
  task automatic cpl_idle(string what, int cycles);
    /* verilator no_inline_task */
    int        hits  [CTXS];
    bit [31:0] data;
    foreach (hits[c]) hits[c] = cpl_area_hits[c];
    wait_cycles(cycles);
    for (int c = 0; c < CTXS; c++) begin
      if (cpl_area_hits[c] != hits[c])
        $fatal(1, "%s: %s: %0d completion writes on ctx %0d with no job running", test_name, what,
               cpl_area_hits[c] - hits[c], c);
      if (!collector_on[c]) continue;
      reg_read(creg(c, CTX_CQ_TAIL), data);
      if (data[15:0] != cq_seen[c])
        $fatal(1, "%s: %s: ctx %0d CQ_TAIL %0d, %0d completions taken", test_name, what, c,
               data[15:0], cq_seen[c]);
      reg_read(creg(c, CTX_STATUS), data);
      if (data != 0) $fatal(1, "%s: %s: ctx %0d STATUS %08h", test_name, what, c, data);
    end
    $display("[%0d] %s: %s: %0d idle cycles, no completion write, %0d completions matched so far",
             cycle, test_name, what, cycles, cpl_total_writes());
  endtask

  // An active job whose completion fails and a shadow job whose completion
  // must wait while FAULT is set, then land in the slot the first one missed.
  // The other contexts are idle until the shadow is granted, so that it
  // takes the shadow of the active job's slot, and stream from then on.
  task automatic cpl_fault_pair(int c, bit by_error);
    /* verilator no_inline_task */
    desc_t     desc_a;
    desc_t     desc_b;
    job_expect e;
    bit [15:0] index_b;
    u64_t      slot_b;
    u64_t      slot_cpl;
    int        grant_watch;
    int        cpl_watch;
    int        out_watch;
    bit [31:0] data;
    string     what;
    what = "live window moved off the ring";
    if (by_error) what = "SLVERR on the completion write";
    while (exp_q[c].size() != 0) wait_cycles(20);
    cpl_streams_wait();
    desc_a = flat_join_job(c, CPL_FAULT_LONG_BUILD, CPL_FAULT_LONG_PROBE);
    desc_b = flat_join_job(c, 200, 400);
    enqueue(c, desc_a, 1'b0, 1'b1, e);
    enqueue(c, desc_b, 1'b0, 1'b1, e);
    index_b = e.index;
    slot_b = sq_base[c] + u64_t'(DESC_BYTES) * u64_t'(index_b & 16'(ring_size(c) - 1));
    grant_watch = u_mem.add_watch(slot_b, slot_b + DESC_BYTES - 1);
    slot_cpl = cq_base[c] + u64_t'(CPL_BYTES) * u64_t'(cq_seen[c] & 16'(ring_size(c) - 1));
    cpl_watch = u_mem.add_watch(cq_base[c], cq_base[c] + u64_t'(CPL_BYTES * ring_size(c)) - 1);
    out_watch = u_mem.add_watch(desc_b.out_addr, desc_b.out_addr + desc_b.out_size - 1);
    if (by_error) u_mem.add_error(slot_cpl, slot_cpl + CPL_BYTES - 1, 1'b0, 1'b1, 0, -1);
    reg_write(creg(c, CTX_SQ_TAIL), 32'(sw_tail[c]));

    // both jobs granted, then the fault arrives with the first completion
    while (u_mem.watch_reads(grant_watch) == 0) @(posedge clk);
    if (!by_error) set_window(c, region_of(c) + HEAP_OFFSET, REGION_SIZE - HEAP_OFFSET);
    cpl_streams(6);
    if (u_mem.watch_writes(cpl_watch) != 0)
      $fatal(1, "%s: %s: the first job completed before the fault was set up", test_name, what);
    expect_fault(c, what);
    if (exp_q[c].size() != 2)
      $fatal(1, "%s: %s: %0d jobs waiting at the fault, 2 expected", test_name, what,
             exp_q[c].size());
    void'(exp_q[c].pop_front());

    // the second job ends and its completion stays in its entry
    while (u_mem.watch_resp_last(out_watch) < 0) @(posedge clk);
    wait_cycles(3000);
    if (u_mem.watch_writes(cpl_watch) != (by_error ? 1 : 0))
      $fatal(1, "%s: %s: %0d completion writes while FAULT is set", test_name, what,
             u_mem.watch_writes(cpl_watch));
    u_host.read_expect(creg(c, CTX_STATUS), STATUS_BUSY | STATUS_FAULT,
                       STATUS_BUSY | STATUS_FAULT);
    u_host.read_expect(creg(c, CTX_CQ_TAIL), 32'(cq_seen[c]), 32'hFFFF);

    // the host fixes the ring and enables the context again
    if (by_error) u_mem.clear_errors();
    else set_window(c, region_of(c), REGION_SIZE);
    reg_write(creg(c, CTX_CTRL), CTRL_ENABLE);
    while (exp_q[c].size() != 0) wait_cycles(20);
    if (u_mem.watches[cpl_watch].last < 0 ||
        image.read_cpl(slot_cpl).cookie != desc_b.cookie)
      $fatal(1, "%s: %s: the waiting completion did not land in the slot the failed one missed",
             test_name, what);
    $display("[%0d] %s: %s: the shadow job's completion written after the fault", cycle,
             test_name, what);
  endtask

  task automatic test_ring_fault_cq();
    /* verilator no_inline_task */
    localparam int F = 0;
    gen_t      g;
    job_expect e;
    int        seed = 0;
    // Runs of other seeds share the build folder, so sort files are numbered apart
    void'($value$plusargs("seed=%d", seed));
    sort_file_seq = seed * 100_000;
    sort_scratch(SORT_MAX_PAGES);
    ctx_open(F, 3, 1, 1'b0);
    reg_write(creg(F, CTX_IRQ_ENABLE), IRQ_FAULT);
    ctx_open(1);
    ctx_open(2);
    sort_open(3);
    cpl_streams(8);
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), 100, 100);
    submit(F, jobs.make_join(F, g));
    while (exp_q[F].size() != 0) wait_cycles(20);

    // a job refused at commit whose completion also falls outside the window
    set_window(F, region_of(F), CQ_OFFSET);
    enqueue(F, jobs.make_join(F, g), 1'b1, 1'b1, e);
    expect_fault(F, "completion outside the window");
    recover(F);
    for (int n = 0; n < 3; n++) submit(F, jobs.make_join(F, g));
    while (exp_q[F].size() != 0) wait_cycles(20);

    // faults with a second completion waiting behind the first
    cpl_fault_pair(F, 1'b0);
    for (int n = 0; n < 2; n++) submit(F, jobs.make_join(F, g));
    cpl_fault_pair(F, 1'b1);
    for (int n = 0; n < 2; n++) submit(F, jobs.make_join(F, g));
    while (exp_q[F].size() != 0) wait_cycles(20);

    // a doorbell past the ring size, and the ring set up again
    cpl_streams(4);
    reg_write(creg(F, CTX_SQ_TAIL), 32'(sw_tail[F] + 16'(ring_size(F)) + 16'd1));
    expect_fault(F, "doorbell overflow");
    recover(F);
    for (int n = 0; n < 2; n++) submit(F, jobs.make_join(F, g));

    // long idle periods with jobs on every context between them
    cpl_streams_wait();
    sort_wait_all();
    cpl_idle("after the faults", CPL_FAULT_IDLE);
    for (int c = 0; c < 3; c++) submit(c, jobs.make_join(c, g));
    sort_random_job(3, sort_gen_default(random_sort_plan(), 500));
    sort_wait_all();
    cpl_idle("after the jobs behind the faults", CPL_FAULT_IDLE);
    submit(F, jobs.make_join(F, g));
    sort_wait_all();
    sort_finish();
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "ring_fault_cq") begin
      tests_started++;
      test_ring_fault_cq();
    end
  end
