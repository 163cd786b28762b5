// =============================================================================
// tb_mhj_top_chaos.svh : random jobs, aborts and holds on every context
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // The simulator places string locals of an inlined task in the module, where
  // the drivers of other contexts overwrite them while the task waits. Every
  // job maker therefore waits for ring space first and then runs to its end
  // without waiting.

  localparam int     CHAOS_CHIP   = 0;
  localparam int     CHAOS_PART   = 1;
  localparam int     CHAOS_SORT   = 2;
  localparam int     CHAOS_WINDOW = 3;
  localparam int     CHAOS_KINDS  = 4;
  localparam string  CHAOS_KIND_NAME[CHAOS_KINDS] = '{"on-chip join", "partitioned join", "sort",
                                                      "window violation"};
  localparam longint CHAOS_STALL_BOUND = 200_000;

`ifdef MHJ_SMALL
  localparam int CHAOS_JOBS      = 24;
  localparam int CHAOS_JOIN_ROWS = 400;
  localparam int CHAOS_BIG_ROWS  = 1500;
  localparam int CHAOS_PART_ROWS = 500;
  localparam int CHAOS_SORT_ROWS = 250;
`else
  localparam int CHAOS_JOBS      = 7;
  localparam int CHAOS_JOIN_ROWS = 600;
  localparam int CHAOS_BIG_ROWS  = 3000;
  localparam int CHAOS_PART_ROWS = 800;
  localparam int CHAOS_SORT_ROWS = 1000;
`endif

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  class chaos_job;
    int         kind;
    string      label;
    job_expect  join_exp;
    sort_expect sort_exp;
    bit [15:0]  index;
    int         group = -1;
  endclass

  chaos_job  chaos_q        [CTXS][$];
  bit [15:0] chaos_rung     [CTXS];
  bit        chaos_open     [CTXS];
  bit        chaos_disabled [CTXS];
  bit        chaos_kick     [CTXS];
  longint    chaos_progress [CTXS];
  longint    chaos_hold_end [CTXS];
  int        chaos_group_aborts[int];
  int        chaos_groups   = 0;
  int        chaos_drivers  = 0;
  bit        chaos_on       = 1'b0;
  bit        chaos_end      = 1'b0;
  int        chaos_join_turn = 0;
  longint    chaos_gap      = 0;
  int        chaos_gap_ctx  = 0;

  // outcome counts
  int chaos_done[CHAOS_KINDS];
  int chaos_aborted     = 0;
  int chaos_abort_runs  = 0;
  int chaos_abort_rows  = 0;
  int chaos_holds       = 0;
  int chaos_multi_pass  = 0;
  int chaos_empty       = 0;
  int chaos_weights     = 0;
  int chaos_patterns    = 0;
  bit [5:0] chaos_types = '0;

  // ===========================================================================
  // Progress at the memory port
  // ===========================================================================

  // A data beat counts as progress of the context whose region holds its
  // address. Scratch beats name no context and are not counted.
  int chaos_ar_ctx[64][$];
  int chaos_aw_ctx[$];
  int chaos_aw_len[$];
  int chaos_w_early = 0;
  int chaos_w_beat  = 0;

  function automatic int chaos_ctx_of(u64_t addr);
    if (addr < REGION_BASE || addr >= REGION_BASE + u64_t'(CTXS) * REGION_SIZE) return -1;
    return int'((addr - REGION_BASE) / REGION_SIZE);
  endfunction

  // The index lies before the tail in ring order
  function automatic bit chaos_before(bit [15:0] index, bit [15:0] tail);
    bit [15:0] distance;
    distance = tail - index;
    return distance != 0 && distance < 16'h8000;
  endfunction

  function automatic void chaos_beat(int c);
    if (c >= 0) chaos_progress[c] = cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n && chaos_on) begin
      if (axi_arvalid && axi_arready) chaos_ar_ctx[axi_arid].push_back(chaos_ctx_of(axi_araddr));
      if (axi_rvalid && axi_rready && chaos_ar_ctx[axi_rid].size() != 0) begin
        chaos_beat(chaos_ar_ctx[axi_rid][0]);
        if (axi_rlast) void'(chaos_ar_ctx[axi_rid].pop_front());
      end
      if (axi_awvalid && axi_awready) begin
        chaos_aw_ctx.push_back(chaos_ctx_of(axi_awaddr));
        chaos_aw_len.push_back(int'(axi_awlen) + 1);
      end
      if (axi_wvalid && axi_wready) chaos_w_early++;
      while (chaos_w_early != 0 && chaos_aw_ctx.size() != 0) begin
        chaos_beat(chaos_aw_ctx[0]);
        chaos_w_early--;
        chaos_w_beat++;
        if (chaos_w_beat == chaos_aw_len[0]) begin
          chaos_w_beat = 0;
          void'(chaos_aw_ctx.pop_front());
          void'(chaos_aw_len.pop_front());
        end
      end
    end
  end

  // ===========================================================================
  // Watchdog per context
  // ===========================================================================

  task automatic chaos_stall_report(int c);
    /* verilator no_inline_task */
    bit [31:0] status;
    bit [31:0] ctrl;
    bit [31:0] sq_head;
    bit [31:0] cq_tail;
    bit [31:0] cq_head;
    bit [31:0] pages;
    bit [31:0] irq_status;
    bit [31:0] slots;
    bit [31:0] pool;
    chaos_job  j;
    string     waiting;
    longint    last;
    last = chaos_progress[c];
    reg_read(creg(c, CTX_STATUS), status);
    reg_read(creg(c, CTX_CTRL), ctrl);
    reg_read(creg(c, CTX_SQ_HEAD), sq_head);
    reg_read(creg(c, CTX_CQ_TAIL), cq_tail);
    reg_read(creg(c, CTX_CQ_HEAD), cq_head);
    reg_read(creg(c, CTX_PAGES), pages);
    reg_read(creg(c, CTX_IRQ_STATUS), irq_status);
    reg_read(REG_SLOT_STATUS, slots);
    reg_read(REG_POOL_FREE, pool);
    j = chaos_q[c][0];
    if (cq_tail[15:0] != cq_seen[c]) waiting = "the host to see a written completion";
    else if (!chaos_before(j.index, sq_head[15:0])) waiting = "a grant";
    else if (status & STATUS_CPL_WAIT) waiting = "completion ring space";
    else waiting = "the end of a granted job";
    $fatal(1, "%s: ctx %0d made no progress for %0d cycles (last beat or completion at cycle %0d), waiting for %s: job %0d (%s, cookie %08h), %0d jobs pending; SQ_TAIL %0d SQ_HEAD %0d CQ_TAIL %0d CQ_HEAD %0d, %0d completions taken, STATUS %08h CTRL %08h PAGES %08h IRQ_STATUS %08h irq %0d; SLOT_STATUS %08h POOL_FREE %0d",
           test_name, c, cycle - last, last, waiting, j.index, j.label,
           j.kind == CHAOS_SORT ? j.sort_exp.desc.cookie : j.join_exp.desc.cookie,
           chaos_q[c].size(), chaos_rung[c], sq_head[15:0], cq_tail[15:0], cq_head[15:0],
           cq_seen[c], status, ctrl, pages, irq_status, irq[c], slots, pool[14:0]);
  endtask

  // The clock of a context runs only while it has rung jobs pending, is
  // enabled and its host consumes completions.
  task automatic chaos_watchdog();
    /* verilator no_inline_task */
    while (!chaos_end) begin
      wait_cycles(1000);
      for (int c = 0; c < CTXS; c++) begin
        if (hold_head[c] && cycle >= chaos_hold_end[c]) begin
          hold_head[c] = 1'b0;
          chaos_kick[c] = 1'b1;
        end
        if (!chaos_open[c] || hold_head[c] || chaos_disabled[c] || chaos_q[c].size() == 0 ||
            !chaos_before(chaos_q[c][0].index, chaos_rung[c]))
          chaos_progress[c] = cycle;
        else if (cycle - chaos_progress[c] > CHAOS_STALL_BOUND)
          chaos_stall_report(c);
        else if (cycle - chaos_progress[c] > chaos_gap) begin
          chaos_gap = cycle - chaos_progress[c];
          chaos_gap_ctx = c;
        end
      end
    end
  endtask

  // ===========================================================================
  // Completions
  // ===========================================================================

  // An aborted job may end in its own way if its end beat the abort. Within
  // one abort the aborted jobs follow every normally ended one, there are at
  // most two, and the second was a shadow that never ran.
  function automatic void chaos_abort_rule(int c, chaos_job j, cpl_t cpl, string where);
    int   g;
    bit   shadow;
    bit   model_ok;
    g = j.group;
    if (cpl.status != ST_ABORTED) begin
      if (chaos_group_aborts[g] != 0)
        $fatal(1, "%s: status %s after an aborted job of the same abort, out of ring order", where,
               status_name(cpl.status));
      return;
    end
    if (chaos_group_aborts[g] >= 2)
      $fatal(1, "%s: a third job ended ST_ABORTED by one abort", where);
    shadow = chaos_group_aborts[g] != 0;
    chaos_group_aborts[g]++;
    if (j.kind == CHAOS_SORT) begin
      model_ok = j.sort_exp.status == ST_OK;
      j.sort_exp.status = ST_ABORTED;
      j.sort_exp.rows = (shadow || !model_ok) ? 0 : u64_t'(j.sort_exp.order.size());
      j.sort_exp.rows_exact = shadow;
      j.sort_exp.allow_ok = 1'b0;
    end else begin
      model_ok = j.join_exp.result.status inside {ST_OK, ST_OUT_OVERFLOW};
      j.join_exp.result.status = ST_ABORTED;
      j.join_exp.result.rows = (shadow || !model_ok) ? 0 : u64_t'(j.join_exp.result.pairs.size());
      j.join_exp.result.rows_exact = shadow;
      j.join_exp.result.pairs_exact = 1'b0;
      j.join_exp.allow_ok = 1'b0;
    end
  endfunction

  task automatic chaos_check(int c, bit [15:0] tail);
    /* verilator no_inline_task */
    chaos_job j;
    cpl_t     cpl;
    u64_t     addr;
    string    where;
    addr = cq_base[c] + u64_t'(CPL_BYTES) * u64_t'(tail & 16'(ring_size(c) - 1));
    cpl = image.read_cpl(addr);
    where = $sformatf("%s: ctx %0d completion %0d", test_name, c, tail);
    if (chaos_q[c].size() == 0)
      $fatal(1, "%s: no job pending (cookie %08h status %s rows %0d index %0d)", where, cpl.cookie,
             status_name(cpl.status), cpl.rows, cpl.index);
    j = chaos_q[c].pop_front();
    if (j.group >= 0) chaos_abort_rule(c, j, cpl, where);
    if (cpl.status == ST_ABORTED) begin
      chaos_aborted++;
      chaos_abort_rows += int'(cpl.rows);
    end
    $display("[%0d] %s: %s%s", cycle, where, j.label, j.group >= 0 ? ", under abort" : "");
    if (j.kind == CHAOS_SORT) begin
      if (sort_q[c].size() == 0 || sort_q[c][0] != j.sort_exp)
        $fatal(1, "%s: sort queue out of step", where);
      sort_check_completion(c, tail);
    end else begin
      if (exp_q[c].size() == 0 || exp_q[c][0] != j.join_exp)
        $fatal(1, "%s: join queue out of step", where);
      check_completion(c, tail);
    end
    chaos_done[j.kind]++;
  endtask

  // A released hold kicks the collector, because no interrupt may follow it
  task automatic chaos_collector(int c);
    /* verilator no_inline_task */
    bit [31:0] data;
    bit [15:0] tail;
    collectors_running++;
    while (!collectors_stop) begin
      if (irq_mode[c]) begin
        while (!irq[c] && !chaos_kick[c] && !collectors_stop) @(posedge clk);
        if (collectors_stop) break;
        chaos_kick[c] = 1'b0;
        reg_read(creg(c, CTX_IRQ_STATUS), data);
        if (data != 0) reg_write(creg(c, CTX_IRQ_STATUS), data);
        if (data & IRQ_FAULT) $fatal(1, "%s: unexpected ring fault on ctx %0d", test_name, c);
      end else begin
        wait_cycles($urandom_range(300, 20));
      end
      read_cq_tail(c, tail);
      while (cq_seen[c] != tail) begin
        chaos_check(c, cq_seen[c]);
        cq_seen[c]++;
      end
      if (!hold_head[c] && head_written[c] != cq_seen[c]) begin
        reg_write(creg(c, CTX_CQ_HEAD), 32'(cq_seen[c]));
        head_written[c] = cq_seen[c];
      end
    end
    collector_on[c] = 1'b0;
    collectors_running--;
  endtask

  // ===========================================================================
  // Submission
  // ===========================================================================

  task automatic chaos_ring(int c);
    /* verilator no_inline_task */
    if (chaos_rung[c] != sw_tail[c]) begin
      reg_write(creg(c, CTX_SQ_TAIL), 32'(sw_tail[c]));
      chaos_rung[c] = sw_tail[c];
    end
  endtask

  // Jobs not yet rung may fill the ring, so they are rung before waiting
  task automatic chaos_room(int c);
    /* verilator no_inline_task */
    if (16'(sw_tail[c] - cq_seen[c]) < 16'(ring_size(c))) return;
    chaos_ring(c);
    while (16'(sw_tail[c] - cq_seen[c]) >= 16'(ring_size(c))) @(posedge clk);
  endtask

  task automatic chaos_put_join(int c, int kind, desc_t desc, string label, output chaos_job j);
    /* verilator no_inline_task */
    job_expect e;
    enqueue(c, desc, 1'b0, 1'b0, e);
    e.result = job_model::run_job(image, desc, fence[c], BANKS, PARTS, chain_pages, chain_quota[c]);
    j = new();
    j.kind = kind;
    j.join_exp = e;
    j.index = e.index;
    j.label = $sformatf("%s, %s %0d/%0d rows, expected %s", CHAOS_KIND_NAME[kind], label,
                        desc.build_rows, desc.probe_rows, status_name(e.result.status));
    chaos_q[c].push_back(j);
  endtask

  function automatic bit [7:0] chaos_next_type();
    bit [7:0] join_type;
    join_type = 8'(chaos_join_turn % 6);
    chaos_join_turn++;
    return join_type;
  endfunction

  task automatic chaos_chip(int c);
    /* verilator no_inline_task */
    gen_t     g;
    chaos_job j;
    int       rows_b;
    int       rows_p;
    bit [7:0] join_type;
    int       format;
    chaos_room(c);
    join_type = chaos_next_type();
    case ($urandom_range(19))
      0, 1, 2: begin
        rows_b = $urandom_range(3);
        rows_p = roll(30) ? 0 : $urandom_range(5);
      end
      3, 4: begin
        rows_b = $urandom_range(CHAOS_BIG_ROWS, CHAOS_JOIN_ROWS);
        rows_p = $urandom_range(2 * CHAOS_BIG_ROWS, 1);
      end
      default: begin
        rows_b = $urandom_range(CHAOS_JOIN_ROWS, 1);
        rows_p = $urandom_range(CHAOS_JOIN_ROWS, 1);
      end
    endcase
    format = $urandom_range(9);
    if (rows_b <= 120 && roll(40))
      g = gen_default(join_plan(join_type, FORMAT_TYPE[format], FORMAT_WIDTH[format], 1'($urandom)),
                      rows_b, rows_p);
    else g = gen_default(sized_plan(join_type, rows_b), rows_b, rows_p);
    if (roll(25)) begin
      g.pool = rows_b / 4 + 1;
      g.match_pct = 80;
    end
    g.special_pct = 20;
    g.overflow = roll(6);
    if (rows_b == 0 || rows_p == 0) chaos_empty++;
    chaos_put_join(c, CHAOS_CHIP, jobs.make_join(c, g), part_type_name(join_type), j);
    chaos_types[join_type] = 1'b1;
  endtask

  task automatic chaos_part(int c);
    /* verilator no_inline_task */
    part_gen_t   g;
    part_stats_t st;
    desc_t       desc;
    chaos_job    j;
    int          fanout;
    bit [7:0]    join_type;
    chaos_room(c);
    join_type = 8'($urandom_range(5));
    fanout = roll(10) ? 64 : (2 << $urandom_range(3));
    g = part_gen_default(join_type, fanout, $urandom_range(CHAOS_PART_ROWS, 20),
                         $urandom_range(CHAOS_PART_ROWS, 20), $urandom_range(5));
    g.heavy_rows = $urandom_range(60, 8);
    desc = part_make(c, g, st);
    part_note(st);
    chaos_put_join(c, CHAOS_PART, desc, $sformatf("%s fan-out %0d", part_type_name(join_type), fanout),
                   j);
  endtask

  task automatic chaos_window(int c);
    /* verilator no_inline_task */
    gen_t        g;
    desc_t       desc;
    column_ref_t entry;
    chaos_job    j;
    u64_t        moved;
    u64_t        bytes;
    int          piece;
    string       what;
    chaos_room(c);
    g = gen_default(join_plan(chaos_next_type(), CT_UNSIGNED, 2, 1'b1), $urandom_range(200, 50),
                    $urandom_range(200, 50));
    desc = jobs.make_join(c, g);
    piece = $urandom_range(3);
    case (piece)
      0: begin
        moved = jobs.alloc_outside(PLAN_BYTES);
        for (int b = 0; b < PLAN_BYTES; b++) image.wr8(moved + b, image.rd8(desc.plan_addr + b));
        desc.plan_addr = moved;
        what = "plan";
      end
      1, 2: begin
        u64_t table_addr;
        table_addr = (piece == 1) ? desc.build_table : desc.probe_table;
        entry = image.read_column_ref(table_addr, 0);
        bytes = 2 * u64_t'(piece == 1 ? desc.build_rows : desc.probe_rows) + 64;
        moved = jobs.alloc_outside(bytes) + (entry.data & 63);
        for (u64_t b = 0; b < bytes; b++) image.wr8(moved + b, image.rd8(entry.data + b));
        image.write_column_ref(table_addr, 0, moved, entry.valid);
        what = piece == 1 ? "build column" : "probe column";
      end
      default: begin
        moved = jobs.alloc_outside(desc.out_size + 64);
        image.fill(moved, desc.out_size + 64, POISON);
        desc.out_addr = moved;
        what = "output";
      end
    endcase
    // An output of no pairs is never written, so that job ends ST_OK
    chaos_put_join(c, CHAOS_WINDOW, desc, $sformatf("%s outside", what), j);
    if (j.join_exp.result.status != ST_WINDOW && !(piece == 3 && j.join_exp.result.pairs.size() == 0))
      $fatal(1, "%s: ctx %0d %s outside the window not refused by the model", test_name, c, what);
    if (piece == 0) begin
      j.join_exp.result.rows = 0;
      j.join_exp.result.rows_exact = 1'b1;
    end
    if (piece == 3) j.join_exp.check_output = 1'b0;
  endtask

  task automatic chaos_sort(int c, bit multi_pass);
    /* verilator no_inline_task */
    sort_gen_t  g;
    sort_expect e;
    tuple_t     rows[$];
    bit         valid[$][4];
    desc_t      desc;
    chaos_job   j;
    int         count;
    int         one_pass;
    int         tiny[5] = '{0, 1, 2, 16, 17};
    chaos_room(c);
    one_pass = RUN_RECORDS * SORT_WAYS;
    if (multi_pass || roll(25)) count = $urandom_range(2 * one_pass, one_pass + 1);
    else if (roll(20)) count = tiny[$urandom_range(4)];
    else count = $urandom_range(CHAOS_SORT_ROWS, 1);
    g = sort_gen_default(random_sort_plan(), count);
    if (roll(30)) g.pool = count / 4 + 1;
    g.special_pct = 20;
    sort_rows(jobs, g, rows, valid);
    desc = lay_sort(jobs, c, g, rows, valid, u64_t'(REC_BYTES * count) + 16 * u64_t'($urandom_range(2)));
    sort_enqueue(c, desc, 1'b0, e);
    if (count > one_pass) chaos_multi_pass++;
    if (count == 0) chaos_empty++;
    j = new();
    j.kind = CHAOS_SORT;
    j.sort_exp = e;
    j.index = e.index;
    j.label = $sformatf("sort, %0d rows in %0d passes, expected %s", count,
                        sort_passes(u64_t'(count)), status_name(e.status));
    chaos_q[c].push_back(j);
  endtask

  // ===========================================================================
  // Host events
  // ===========================================================================

  // The watchdog ends the hold
  function automatic void chaos_hold(int c, int cycles);
    hold_head[c] = 1'b1;
    chaos_hold_end[c] = cycle + longint'(cycles);
    chaos_holds++;
  endfunction

  // Every rung job may be granted when the abort lands. SQ_HEAD, read once
  // the context is idle, tells which were, and the others must run normally
  // after ENABLE.
  task automatic chaos_abort(int c);
    /* verilator no_inline_task */
    bit [31:0] data;
    bit [15:0] head;
    int        group;
    longint    start;
    while (hold_head[c]) @(posedge clk);
    chaos_ring(c);
    for (int n = 0; n < 4000; n += 20) begin
      bit [31:0] tail;
      reg_read(creg(c, CTX_SQ_HEAD), data);
      reg_read(creg(c, CTX_CQ_TAIL), tail);
      if (data[15:0] != tail[15:0]) break;
      wait_cycles(20);
    end
    wait_cycles($urandom_range(roll(50) ? 200 : 3000));
    group = chaos_groups++;
    chaos_group_aborts[group] = 0;
    foreach (chaos_q[c][i]) if (chaos_before(chaos_q[c][i].index, chaos_rung[c]))
      chaos_q[c][i].group = group;
    chaos_disabled[c] = 1'b1;
    chaos_abort_runs++;
    $display("[%0d] %s: abort of ctx %0d, %0d jobs rung and pending", cycle, test_name, c,
             16'(chaos_rung[c] - cq_seen[c]));
    reg_write(creg(c, CTX_CTRL), roll(50) ? (CTRL_ENABLE | CTRL_ABORT) : CTRL_ABORT);
    u_host.read_expect(creg(c, CTX_CTRL), 0);
    start = cycle;
    forever begin
      reg_read(creg(c, CTX_STATUS), data);
      if ((data & (STATUS_BUSY | STATUS_CPL_WAIT | STATUS_FAULT)) == 0) break;
      if (cycle - start > CHAOS_STALL_BOUND)
        $fatal(1, "%s: ctx %0d STATUS %08h %0d cycles after the abort", test_name, c, data,
               cycle - start);
      wait_cycles(20);
    end
    reg_read(creg(c, CTX_SQ_HEAD), data);
    head = data[15:0];
    foreach (chaos_q[c][i]) if (chaos_q[c][i].group == group &&
                                !chaos_before(chaos_q[c][i].index, head))
      chaos_q[c][i].group = -1;
    for (longint n = 0; cq_seen[c] != head; n++) begin
      if (n > CHAOS_STALL_BOUND)
        $fatal(1, "%s: ctx %0d: %0d completions taken %0d cycles after the abort, SQ_HEAD %0d",
               test_name, c, cq_seen[c], n, head);
      @(posedge clk);
    end
    reg_read(creg(c, CTX_CQ_TAIL), data);
    if (data[15:0] != head)
      $fatal(1, "%s: ctx %0d idle after the abort with CQ_TAIL %0d and SQ_HEAD %0d", test_name, c,
             data[15:0], head);
    wait_cycles($urandom_range(500));
    reg_write(creg(c, CTX_CTRL), CTRL_ENABLE);
    chaos_disabled[c] = 1'b0;
  endtask

  // Latency, ready and interleave patterns of the memory model
  task automatic chaos_memory();
    /* verilator no_inline_task */
    int ready[4] = '{100, 90, 60, 30};
    while (!chaos_end) begin
      case ($urandom_range(4))
        0: u_mem.set_latency(50, 400);
        1: u_mem.set_latency(50, 80);
        2: u_mem.set_latency(300, 400);
        3: u_mem.set_latency(200, 200);
        default: u_mem.set_latency_rw(50, 150, 250, 400);
      endcase
      u_mem.awready_pct = ready[$urandom_range(3)];
      u_mem.wready_pct = ready[$urandom_range(3)];
      u_mem.arready_pct = ready[$urandom_range(3)];
      u_mem.rvalid_pct = ready[$urandom_range(3)];
      u_mem.bvalid_pct = ready[$urandom_range(3)];
      u_mem.interleave_pct = $urandom_range(60);
      chaos_patterns++;
      for (int n = $urandom_range(20, 1); n > 0 && !chaos_end; n--) wait_cycles(1000);
    end
    u_mem.set_latency(50, 400);
    u_mem.set_ready(100);
  endtask

  // ===========================================================================
  // Context driver
  // ===========================================================================

  task automatic chaos_driver(int c);
    /* verilator no_inline_task */
    for (int n = 0; n < CHAOS_JOBS; n++) begin
      int kind;
      int pick;
      pick = $urandom_range(99);
      if (n == 0) kind = c % CHAOS_KINDS;
      else if (pick < 45) kind = CHAOS_CHIP;
      else if (pick < 65) kind = CHAOS_PART;
      else if (pick < 92) kind = CHAOS_SORT;
      else kind = CHAOS_WINDOW;
      case (kind)
        CHAOS_CHIP:   chaos_chip(c);
        CHAOS_PART:   chaos_part(c);
        CHAOS_SORT:   chaos_sort(c, n == 0);
        default:      chaos_window(c);
      endcase
      if (roll(55)) chaos_ring(c);
      if (roll(30)) wait_cycles($urandom_range(3000));
      else if (roll(50)) wait_cycles($urandom_range(60));
      if (roll(10)) begin
        reg_write(creg(c, CTX_WEIGHT), 32'($urandom_range(15)));
        chaos_weights++;
      end
      if (roll(8) && !hold_head[c]) chaos_hold(c, $urandom_range(30000, 2000));
      if (roll(9)) chaos_abort(c);
    end
    chaos_ring(c);
    chaos_drivers--;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task automatic test_chaos();
    /* verilator no_inline_task */
    int seed = 0;
    void'($value$plusargs("seed=%d", seed));
    // Runs of other seeds share the build folder, so sort files are numbered apart
    sort_file_seq = seed * 100_000;
    part_setup();
    chain_scratch(CHAIN_BUILD_PAGES);
    sort_pages_written = u64_t'(CHAIN_BUILD_PAGES);
    foreach (chaos_done[k]) chaos_done[k] = 0;
    for (int c = 0; c < CTXS; c++) begin
      chaos_rung[c] = 0;
      chaos_disabled[c] = 1'b0;
      chaos_kick[c] = 1'b0;
      chaos_progress[c] = cycle;
    end
    chaos_on = 1'b1;

    // every context with its own ring size, weight and interrupt use
    for (int c = 0; c < CTXS; c++) begin
      automatic int ctx = c;
      collector_on[c] = 1'b1;
      ctx_open(c, $urandom_range(4, 2), $urandom_range(15), 1'($urandom));
      chain_set_quota(c, 16'hFFFF);
      sort_quota[c] = 16'hFFFF;
      sort_q[c].delete();
      chaos_open[c] = 1'b1;
      fork
        chaos_collector(ctx);
      join_none
    end
    $display("%s: seed %0d, %0d contexts, %0d jobs each", test_name, seed, CTXS, CHAOS_JOBS);

    fork
      chaos_memory();
      chaos_watchdog();
    join_none
    chaos_drivers = CTXS;
    for (int c = 0; c < CTXS; c++) begin
      automatic int ctx = c;
      fork
        chaos_driver(ctx);
      join_none
    end
    while (chaos_drivers != 0) wait_cycles(100);
    for (int c = 0; c < CTXS; c++) while (chaos_q[c].size() != 0) wait_cycles(100);
    chaos_end = 1'b1;
    wait_cycles(1000);

    $display("%s: %0d on-chip joins, %0d partitioned joins, %0d sorts (%0d of more than one pass), %0d window violations, %0d empty jobs",
             test_name, chaos_done[CHAOS_CHIP], chaos_done[CHAOS_PART], chaos_done[CHAOS_SORT],
             chaos_multi_pass, chaos_done[CHAOS_WINDOW], chaos_empty);
    $display("%s: %0d aborts ended %0d jobs ST_ABORTED with %0d rows, %0d ring holds, %0d weight writes, %0d memory patterns",
             test_name, chaos_abort_runs, chaos_aborted, chaos_abort_rows, chaos_holds,
             chaos_weights, chaos_patterns);
    $display("%s: longest time without progress %0d cycles (ctx %0d, sampled every 1,000), bound %0d",
             test_name, chaos_gap, chaos_gap_ctx, CHAOS_STALL_BOUND);
    for (int k = 0; k < CHAOS_KINDS; k++)
      if (chaos_done[k] == 0) $fatal(1, "%s: no %s completed", test_name, CHAOS_KIND_NAME[k]);
    if (chaos_types != 6'h3F) $fatal(1, "%s: on-chip join types %06b, not all six", test_name, chaos_types);
    if (chaos_multi_pass == 0) $fatal(1, "%s: no sort of more than one pass", test_name);
    if (chaos_aborted == 0) $fatal(1, "%s: no job ended ST_ABORTED", test_name);
    chain_pool_check("end of test");
    sort_finish();
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "chaos") begin
      tests_started++;
      test_chaos();
    end
  end
