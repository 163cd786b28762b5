// =============================================================================
// tb_mhj_top_order.svh : last result beats, ring slot reuse, window rows
// =============================================================================

  // ===========================================================================
  // Tests: a sort's last beat behind join beats
  // ===========================================================================

`ifdef MHJ_SMALL
  localparam int LAST_BEAT_ROUNDS = 16;
  localparam int LAST_BEAT_PROBE = 2000;
`else
  localparam int LAST_BEAT_ROUNDS = 16;
  localparam int LAST_BEAT_PROBE = 6000;
`endif
  localparam longint ORDER_ROUND_CYCLES = 200_000;

  // Waits for every queued job, failing when a round runs past its bound
  task automatic order_round_wait(int round, longint limit);
    /* verilator no_inline_task */
    longint start;
    bit     busy;
    start = cycle;
    do begin
      busy = 1'b0;
      for (int c = 0; c < CTXS; c++) busy |= sort_q[c].size() != 0 || exp_q[c].size() != 0;
      if (busy && cycle - start > limit) begin
        for (int c = 0; c < CTXS; c++)
          if (sort_q[c].size() != 0 || exp_q[c].size() != 0)
            $display("%s: round %0d: ctx %0d has %0d sorts and %0d joins open", test_name, round,
                     c, sort_q[c].size(), exp_q[c].size());
        $fatal(1, "%s: round %0d: jobs still open %0d cycles after the round started", test_name,
               round, limit);
      end
      if (busy) wait_cycles(50);
    end while (busy);
  endtask

  // Context 1 queues three on-chip joins and context 0 sorts a few records
  // beside them, so the sort's last record beat can wait in the result path
  // behind join beats when its flush comes. The first round is 300 by 300
  // rows and one sort of 33 records. Later rounds probe longer with few
  // matches, so that beats of one or two pairs hold the writer while six
  // sorts pass.
  task automatic test_sort_last_beat();
    /* verilator no_inline_task */
    int rounds = LAST_BEAT_ROUNDS;
    void'($value$plusargs("rounds=%d", rounds));
    u_mem.set_latency(50, 400);
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0);
    ctx_open(1, 4, 1);
    sort_set_quota(1, 16'hFFFF);

    for (int round = 0; round < rounds; round++) begin
      int probe_rows;
      int sorts;
      probe_rows = round == 0 ? 300 : LAST_BEAT_PROBE;
      sorts = round == 0 ? 1 : 6;

      for (int n = 0; n < 3; n++) begin
        gen_t g;
        g = gen_default(random_join_plan(8'($urandom_range(5))), 300, probe_rows);
        if (round != 0) g.match_pct = 30;
        submit(1, jobs.make_join(1, g));
      end

      for (int n = 0; n < sorts; n++) begin
        int        records;
        sort_gen_t g;
        wait_cycles($urandom_range(round == 0 ? 1500 : 800));
        records = round == 0 ? 33 : $urandom_range(40, 1);
        g = sort_gen_default(n % 2 == 0 ? sort_plan(CT_UNSIGNED, 4, 1'b0, 1'b0) :
                                 random_sort_plan(), records);
        sort_random_job(0, g);
        $display("[%0d] %s: round %0d, sort of %0d records beside three joins", cycle,
                 test_name, round, records);
      end
      order_round_wait(round, ORDER_ROUND_CYCLES);
    end
    sort_finish();
  endtask

  // ===========================================================================
  // Tests: ring slots reused as SQ_HEAD frees them
  // ===========================================================================

  bit order_ar_toggle = 1'b0;

  // Holds AR low for most of each period, so descriptor reads wait at the port
  task automatic order_ar_toggler(int low, int high);
    /* verilator no_inline_task */
    while (order_ar_toggle) begin
      u_mem.set_ar_ready(0);
      wait_cycles(low);
      u_mem.set_ar_ready(100);
      wait_cycles(high);
    end
  endtask

  // A host that writes descriptor n once SQ_HEAD shows its slot free
  task automatic order_head_host(int c, int count, ref int cookies);
    /* verilator no_inline_task */
    bit [31:0] data;
    job_expect e;
    for (int n = 0; n < count; n++) begin
      desc_t desc;
      gen_t  g;
      forever begin
        reg_read(creg(c, CTX_SQ_HEAD), data);
        if (16'(sw_tail[c] - data[15:0]) < 16'(ring_size(c))) break;
        wait_cycles(2);
      end
      g = gen_default(random_join_plan(8'($urandom_range(5))), $urandom_range(60, 1),
                      $urandom_range(60, 1));
      desc = jobs.make_join(c, g);
      desc.cookie = {16'($urandom), 16'(cookies)};
      cookies++;
      enqueue(c, desc, 1'b1, 1'b0, e);
    end
  endtask

  // Ring of one entry with AR held, then a ring of two with AR ready on 15%
  // of the cycles. Every completion must carry the cookie of the job written
  // for its ring index.
  task automatic test_sq_head_reuse();
    /* verilator no_inline_task */
    int cookies = 0;
    u_mem.set_latency(200, 200);
    ctx_open(0, 0, 1);

    // one entry, AR held
    order_ar_toggle = 1'b1;
    fork
      order_ar_toggler(400, 60);
    join_none
    order_head_host(0, 8, cookies);
    wait_all_done();
    order_ar_toggle = 1'b0;
    wait_cycles(500);
    u_mem.set_ar_ready(100);
    $display("[%0d] %s: ring of one entry done, %0d jobs", cycle, test_name, jobs_done[0]);

    // two entries, AR ready on 15% of the cycles
    ctx_restart(0, 1);
    u_mem.set_ar_ready(15);
    order_head_host(0, 40, cookies);
    wait_all_done();
    u_mem.set_ar_ready(80);
    if (jobs_done[0] != cookies)
      $fatal(1, "%s: %0d jobs completed of %0d written", test_name, jobs_done[0], cookies);
    finish_test();
  endtask

  // ===========================================================================
  // Tests: rows of a job ended by the window on an output write
  // ===========================================================================

  // The window ends at a 4 KiB boundary inside the output buffer. The job
  // ends ST_WINDOW, nothing at or past the boundary is written, and rows
  // count the whole records in front of it.
  task automatic test_window_rows();
    /* verilator no_inline_task */
    u64_t       limit;
    int         watch[2];
    sort_gen_t  g;
    tuple_t     rows[$];
    bit         valid[$][4];
    desc_t      desc;
    sort_expect s;
    job_expect  e;
    u_mem.set_latency(200, 200);
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0);
    ctx_open(1, 4, 1);
    sort_set_quota(1, 16'hFFFF);

    // sort of 64 records, 1,024-byte buffer at the boundary less 960
    g = sort_gen_default(sort_plan(CT_UNSIGNED, 4, 1'b0, 1'b0), 64);
    sort_rows(jobs, g, rows, valid);
    desc = lay_sort(jobs, 0, g, rows, valid, 1024);
    limit = align_up(jobs.heap[0] + 4096, 4096);
    desc.out_addr = limit - 960;
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
    watch[0] = u_mem.add_watch(limit, limit + 4095);
    set_window(0, region_of(0), limit - region_of(0));
    sort_enqueue(0, desc, 1'b1, s);
    if (s.status != ST_WINDOW) $fatal(1, "%s: model status %s for the sort", test_name,
                                      status_name(s.status));
    s.rows = (limit - desc.out_addr) / REC_BYTES;
    s.rows_exact = 1'b1;

    // left join whose pair buffer runs at least 64 bytes past the boundary
    begin
      gen_t      g_join;
      job_result full;
      u64_t      front;
      g_join = gen_default(join_plan(JT_LEFT, CT_UNSIGNED, 4, 1'b0), 200, 200);
      desc = jobs.make_join(1, g_join);
      full = job_model::run_job(image, desc, fence[1], BANKS, PARTS);
      desc.out_size = PAIR_BYTES * u64_t'(full.pairs.size());
      front = (desc.out_size - 64) / 64 * 64;
      limit = align_up(jobs.heap[1] + desc.out_size + 4096, 4096);
      desc.out_addr = limit - front;
    end
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
    watch[1] = u_mem.add_watch(limit, limit + 4095);
    set_window(1, region_of(1), limit - region_of(1));
    enqueue(1, desc, 1'b1, 1'b1, e);
    if (e.result.status != ST_WINDOW) $fatal(1, "%s: model status %s for the join", test_name,
                                             status_name(e.result.status));
    e.result.rows = (limit - desc.out_addr) / PAIR_BYTES;
    e.result.rows_exact = 1'b1;

    sort_wait_all();
    for (int k = 0; k < 2; k++)
      if (u_mem.watch_writes(watch[k]) != 0)
        $fatal(1, "%s: ctx %0d wrote %0d times past the window end", test_name, k,
               u_mem.watch_writes(watch[k]));
    set_window(0, region_of(0), REGION_SIZE);
    set_window(1, region_of(1), REGION_SIZE);
    sort_finish();
  endtask
