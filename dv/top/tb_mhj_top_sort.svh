// =============================================================================
// tb_mhj_top_sort.svh : sort tests of the top-level testbench
// =============================================================================

  // ===========================================================================
  // Sort settings and bookkeeping
  // ===========================================================================

`ifdef MHJ_SMALL
  localparam int SORT_WAYS = 16;
  localparam int SORT_MAX_PAGES = 4096;
`else
  localparam int SORT_WAYS = 64;
  localparam int SORT_MAX_PAGES = 16384;
`endif

  localparam u64_t SCRATCH_REGION = 64'h0000_0060_0000_0000;

  class sort_expect;
    desc_t      desc;
    bit [15:0]  index;
    bit [15:0]  status;
    u64_t       rows;
    bit         rows_exact;
    bit         allow_ok;
    bit [127:0] order[$];
  endclass

  u64_t       sort_pages_written = 0;
  u64_t       sort_quota[CTXS];
  sort_expect sort_q[CTXS][$];
  int         sort_submitted = 0;
  int         sort_checked = 0;
  longint     sort_records_checked = 0;
  string      sort_dir = "";
  int         sort_file_seq = 0;

  function automatic u64_t sort_usable_pages();
    return sort_pages_written < SORT_MAX_PAGES ? sort_pages_written : SORT_MAX_PAGES;
  endfunction

  function automatic u64_t sort_passes(u64_t rows);
    u64_t runs;
    u64_t passes = 1;
    runs = (rows + RUN_RECORDS - 1) / RUN_RECORDS;
    while (runs > u64_t'(SORT_WAYS)) begin
      runs = (runs + u64_t'(SORT_WAYS) - 1) / u64_t'(SORT_WAYS);
      passes++;
    end
    return passes;
  endfunction

  // ===========================================================================
  // Output meter: output W beats in AW order, for the sort rate
  // ===========================================================================

  bit     meter_on = 1'b0;
  u64_t   meter_lo = 0;
  u64_t   meter_hi = 0;
  longint meter_first = -1;
  longint meter_last = -1;
  longint meter_beats = 0;
  longint meter_wr_sum = 0;
  longint meter_wr_peak = 0;
  longint meter_wr_cycles = 0;
  longint meter_sum_at_last = 0;
  longint meter_cycles_at_last = 0;
  longint meter_r_beats = 0;
  longint meter_w_beats = 0;
  longint meter_r_at_last = 0;
  longint meter_w_at_last = 0;
  u64_t   meter_aw_addr[$];
  int     meter_aw_len[$];
  longint meter_w_cycle[$];
  int     meter_w_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      meter_aw_addr.delete();
      meter_aw_len.delete();
      meter_w_cycle.delete();
      meter_w_count = 0;
    end else if (meter_on) begin
      if (axi_awvalid && axi_awready) begin
        meter_aw_addr.push_back(axi_awaddr);
        meter_aw_len.push_back(int'(axi_awlen));
      end
      if (axi_wvalid && axi_wready) meter_w_cycle.push_back(cycle);
      while (meter_aw_addr.size() != 0 && meter_w_cycle.size() != 0) begin
        longint beat_cycle;
        beat_cycle = meter_w_cycle.pop_front();
        if (meter_aw_addr[0] >= meter_lo && meter_aw_addr[0] < meter_hi) begin
          if (meter_first < 0) meter_first = beat_cycle;
          meter_last = beat_cycle;
          meter_beats++;
          meter_sum_at_last = meter_wr_sum;
          meter_cycles_at_last = meter_wr_cycles;
          meter_r_at_last = meter_r_beats;
          meter_w_at_last = meter_w_beats;
        end
        meter_w_count++;
        if (meter_w_count == meter_aw_len[0] + 1) begin
          meter_w_count = 0;
          void'(meter_aw_addr.pop_front());
          void'(meter_aw_len.pop_front());
        end
      end
      // channel beats from the final pass's first output beat on
      if (meter_first >= 0) begin
        if (axi_rvalid && axi_rready) meter_r_beats++;
        if (axi_wvalid && axi_wready) meter_w_beats++;
        meter_wr_sum += longint'(u_mem.wr_outstanding);
        meter_wr_cycles++;
        if (longint'(u_mem.wr_outstanding) > meter_wr_peak)
          meter_wr_peak = longint'(u_mem.wr_outstanding);
      end
    end
  end

  task automatic meter_start(u64_t lo, u64_t hi);
    /* verilator no_inline_task */
    meter_lo = lo;
    meter_hi = hi;
    meter_first = -1;
    meter_last = -1;
    meter_beats = 0;
    meter_wr_sum = 0;
    meter_wr_peak = 0;
    meter_wr_cycles = 0;
    meter_r_beats = 0;
    meter_w_beats = 0;
    meter_r_at_last = 0;
    meter_w_at_last = 0;
    meter_on = 1'b1;
  endtask

  // ===========================================================================
  // Expected order from the lexsort script
  // ===========================================================================

  // The build folder is found from the simulator path (<build>/obj/sim)
  function automatic string sort_work_dir();
    string path = "";
    int    fd;
    int    ch;
    int    cut;
    if ($value$plusargs("sort_dir=%s", path)) return path;
    fd = $fopen("/proc/self/cmdline", "r");
    if (fd == 0) $fatal(1, "%s: cannot read the simulator path", test_name);
    ch = $fgetc(fd);
    while (ch > 0) begin
      path = $sformatf("%s%c", path, 8'(ch));
      ch = $fgetc(fd);
    end
    $fclose(fd);
    for (int level = 0; level < 2; level++) begin
      cut = -1;
      for (int i = 0; i < path.len(); i++) if (path[i] == "/") cut = i;
      if (cut < 0) return ".";
      if (level == 1 && path.substr(cut + 1, path.len() - 1) != "obj") return path.substr(0, cut - 1);
      path = path.substr(0, cut - 1);
    end
    return path;
  endfunction

  // Writes the records, runs the script and returns them in its order
  task automatic sort_expected_order(bit [127:0] records[$], sort_expect e);
    /* verilator no_inline_task */
    string      in_file;
    string      out_file;
    int         fd;
    int         status;
    int         index;
    bit         used[];
    bit [127:0] sorted[$];
    if (sort_dir == "") sort_dir = sort_work_dir();
    in_file = $sformatf("%s/%s_%0d.in", sort_dir, test_name, sort_file_seq);
    out_file = $sformatf("%s/%s_%0d.out", sort_dir, test_name, sort_file_seq);
    sort_file_seq++;
    fd = $fopen(in_file, "w");
    if (fd == 0) $fatal(1, "%s: cannot write %s", test_name, in_file);
    foreach (records[i]) $fwrite(fd, "%024h %08h\n", records[i][127:32], records[i][31:0]);
    $fclose(fd);
    status = $system($sformatf("python3 dv/top/sort_expect.py %s %s", in_file, out_file));
    if (status != 0) $fatal(1, "%s: sort_expect.py failed (status %0d)", test_name, status);

    fd = $fopen(out_file, "r");
    if (fd == 0) $fatal(1, "%s: sort_expect.py wrote no %s", test_name, out_file);
    used = new[records.size()];
    e.order.delete();
    while ($fscanf(fd, "%d", index) == 1) begin
      if (index < 0 || index >= records.size() || used[index])
        $fatal(1, "%s: %s is not a permutation (index %0d)", test_name, out_file, index);
      used[index] = 1'b1;
      e.order.push_back(records[index]);
    end
    $fclose(fd);
    if (e.order.size() != records.size())
      $fatal(1, "%s: %s holds %0d indexes for %0d records", test_name, out_file, e.order.size(),
             records.size());

    // the script and the model must agree on the order before the design is judged
    sorted = records;
    sorted.sort();
    foreach (sorted[i])
      if (sorted[i] != e.order[i])
        $fatal(1, "%s: lexsort and model order differ at record %0d", test_name, i);
  endtask

  // ===========================================================================
  // Scratch, contexts and submission
  // ===========================================================================

  // Every context must be disabled and idle
  task automatic sort_scratch(u64_t pages);
    /* verilator no_inline_task */
    reg_write(REG_SCRATCH_BASE_LO, SCRATCH_REGION[31:0]);
    reg_write(REG_SCRATCH_BASE_HI, SCRATCH_REGION[63:32]);
    reg_write(REG_SCRATCH_PAGES, 32'(pages));
    sort_pages_written = pages;
    for (int c = 0; c < CTXS; c++) begin
      fence[c].scratch_base = SCRATCH_REGION;
      fence[c].scratch_bytes = sort_usable_pages() * 4096;
    end
    u_host.read_expect(REG_SCRATCH_PAGES, 32'(pages), 32'hFFFF);
    u_host.read_expect(REG_POOL_FREE, 32'(sort_usable_pages()), 32'h7FFF);
  endtask

  task automatic sort_set_quota(int c, u64_t quota);
    /* verilator no_inline_task */
    reg_write(creg(c, CTX_QUOTA), 32'(quota));
    sort_quota[c] = quota;
  endtask

  // A context whose completions are sort completions
  task automatic sort_open(int c, int log2 = 4, bit use_irq = 1'b1);
    /* verilator no_inline_task */
    bit start;
    start = !collector_on[c];
    collector_on[c] = 1'b1;
    ctx_open(c, log2, 1, use_irq);
    sort_q[c].delete();
    sort_set_quota(c, 16'hFFFF);
    if (start) begin
      fork
        sort_collector(c);
      join_none
    end
  endtask

  task automatic sort_enqueue(int c, desc_t desc, bit ring, output sort_expect e);
    /* verilator no_inline_task */
    u64_t       addr;
    sort_env_t  env;
    sort_result result;
    while (sw_tail[c] - cq_seen[c] >= 16'(ring_size(c))) @(posedge clk);
    addr = sq_base[c] + u64_t'(DESC_BYTES) * u64_t'(sw_tail[c] & 16'(ring_size(c) - 1));
    image.write_desc(addr, desc);
    env = '{ways: SORT_WAYS, pages: sort_usable_pages(), quota: sort_quota[c]};
    result = sort_model::run(image, desc, fence[c], env);
    e = new();
    e.desc = desc;
    e.index = sw_tail[c];
    e.status = result.status;
    e.rows = result.rows;
    e.rows_exact = result.rows_exact;
    e.allow_ok = 1'b0;
    if (result.status != ST_NULL_KEY && result.records.size() != 0)
      sort_expected_order(result.records, e);
    sort_q[c].push_back(e);
    cpl_expect(c, sw_tail[c], desc.cookie);
    sort_submitted++;
    sw_tail[c]++;
    if (ring) reg_write(creg(c, CTX_SQ_TAIL), 32'(sw_tail[c]));
  endtask

  task automatic sort_submit(int c, desc_t desc);
    /* verilator no_inline_task */
    sort_expect e;
    sort_enqueue(c, desc, 1'b1, e);
  endtask

  // Lays out rows as a sort job and submits it; out_size < 0 fits the output
  task automatic sort_job(int c, sort_gen_t g, tuple_t rows[$], bit valid[$][4],
                          longint out_size = -1);
    /* verilator no_inline_task */
    desc_t desc;
    u64_t  size;
    size = out_size < 0 ? u64_t'(REC_BYTES * rows.size()) + 16 * u64_t'($urandom_range(2)) :
        u64_t'(out_size);
    desc = lay_sort(jobs, c, g, rows, valid, size);
    sort_submit(c, desc);
  endtask

  task automatic sort_random_job(int c, sort_gen_t g, longint out_size = -1);
    /* verilator no_inline_task */
    tuple_t rows[$];
    bit     valid[$][4];
    sort_rows(jobs, g, rows, valid);
    sort_job(c, g, rows, valid, out_size);
  endtask

  // ===========================================================================
  // Completion checking
  // ===========================================================================

  function automatic bit [127:0] read_record(u64_t addr);
    return {image.rd(addr + 8, 8), image.rd(addr, 8)};
  endfunction

  task automatic sort_check_completion(int c, bit [15:0] tail);
    /* verilator no_inline_task */
    u64_t       addr;
    cpl_t       cpl;
    sort_expect e;
    u64_t       capacity;
    u64_t       last;
    string      where;
    int         errors = 0;
    bit         free_inside;
    addr = cq_base[c] + u64_t'(CPL_BYTES) * u64_t'(tail & 16'(ring_size(c) - 1));
    cpl = image.read_cpl(addr);
    where = $sformatf("%s: ctx %0d completion %0d", test_name, c, tail);
    if (sort_q[c].size() == 0)
      $fatal(1, "%s: unexpected (cookie %08h status %s rows %0d index %0d)", where, cpl.cookie,
             status_name(cpl.status), cpl.rows, cpl.index);
    e = sort_q[c].pop_front();
    $display("[%0d] %s: sort of %0d rows, status %s rows %0d, expected %s rows %s%0d (buffer %0d bytes)",
             cycle, where, e.desc.build_rows, status_name(cpl.status), cpl.rows,
             status_name(e.status), e.rows_exact ? "" : "at most ", e.rows, e.desc.out_size);
    if (cpl.cookie != e.desc.cookie)
      $fatal(1, "%s: cookie %08h, expected %08h", where, cpl.cookie, e.desc.cookie);
    if (cpl.index != e.index) $fatal(1, "%s: index %0d, expected %0d", where, cpl.index, e.index);
    if (cpl.ctx != 8'(c)) $fatal(1, "%s: context field %0d", where, cpl.ctx);
    if (cpl.phase != cpl_phase(tail, ring_log2[c]))
      $fatal(1, "%s: phase %0d, expected %0d", where, cpl.phase, cpl_phase(tail, ring_log2[c]));
    if ((image.rd8(addr + 6) & 8'hFE) != 0) $fatal(1, "%s: byte 6 bits 7:1 not zero", where);
    if (image.rd(addr + 'h12, 6) != 0 || image.rd(addr + 'h18, 8) != 0)
      $fatal(1, "%s: bytes 0x12 to 0x1F not zero", where);

    // an abort that meets the normal end may leave the job ST_OK
    if (e.allow_ok && cpl.status == ST_OK) begin
      e.status = ST_OK;
      e.rows = u64_t'(e.order.size());
      e.rows_exact = 1'b1;
    end
    if (cpl.status != e.status)
      $fatal(1, "%s: status %s, expected %s", where, status_name(cpl.status),
             status_name(e.status));
    capacity = e.desc.out_size / REC_BYTES;
    if (e.rows_exact ? cpl.rows != e.rows : (cpl.rows > e.rows || cpl.rows > capacity))
      $fatal(1, "%s: rows %0d, expected %s%0d", where, cpl.rows, e.rows_exact ? "" : "at most ",
             e.rows);

    // counted records, in order
    for (u64_t n = 0; n < cpl.rows; n++) begin
      bit [127:0] seen;
      seen = read_record(e.desc.out_addr + REC_BYTES * n);
      if (seen != e.order[n]) begin
        if (errors < 8)
          $display("%s: record %0d is key %024h row %08h, expected key %024h row %08h", where, n,
                   seen[127:32], seen[31:0], e.order[n][127:32], e.order[n][31:0]);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%s: %0d of %0d records differ from lexsort", where, errors, cpl.rows);

    // The record that did not fit, and writes of a failed job, may leave bytes
    // inside the buffer; nothing past it is written.
    free_inside = cpl.status == ST_OUT_OVERFLOW || cpl.status == ST_MEM_ERROR;
    last = e.desc.out_addr + e.desc.out_size + 64;
    for (u64_t a = e.desc.out_addr + REC_BYTES * cpl.rows; a < last; a++) begin
      if (free_inside && a < e.desc.out_addr + e.desc.out_size) continue;
      if (image.rd8(a) != POISON) $fatal(1, "%s: byte at %h written beyond the reported rows", where, a);
    end
    sort_checked++;
    sort_records_checked += longint'(cpl.rows);
    jobs_done[c]++;
  endtask

  task automatic sort_collector(int c);
    /* verilator no_inline_task */
    bit [31:0] data;
    bit [15:0] tail;
    collectors_running++;
    while (!collectors_stop) begin
      if (irq_mode[c]) begin
        while (!irq[c] && !collectors_stop) @(posedge clk);
        if (collectors_stop) break;
        reg_read(creg(c, CTX_IRQ_STATUS), data);
        if (data != 0) reg_write(creg(c, CTX_IRQ_STATUS), data);
        if (data & IRQ_FAULT) $fatal(1, "%s: unexpected ring fault on ctx %0d", test_name, c);
      end else begin
        wait_cycles(50);
      end
      read_cq_tail(c, tail);
      while (cq_seen[c] != tail) begin
        sort_check_completion(c, cq_seen[c]);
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

  task automatic sort_wait_all();
    /* verilator no_inline_task */
    bit busy;
    do begin
      busy = 1'b0;
      for (int c = 0; c < CTXS; c++) busy |= sort_q[c].size() != 0 || exp_q[c].size() != 0;
      if (busy) wait_cycles(50);
    end while (busy);
  endtask

  // Every page back in the pool and no context holding any
  task automatic sort_check_pages(string what);
    /* verilator no_inline_task */
    bit [31:0] data;
    reg_read(REG_POOL_FREE, data);
    if (u64_t'(data[14:0]) != sort_usable_pages())
      $fatal(1, "%s: %s: POOL_FREE %0d, expected %0d", test_name, what, data[14:0],
             sort_usable_pages());
    for (int c = 0; c < CTXS; c++) begin
      reg_read(creg(c, CTX_PAGES), data);
      if (data != 0) $fatal(1, "%s: %s: ctx %0d PAGES %08h", test_name, what, c, data);
    end
  endtask

  task automatic sort_finish();
    /* verilator no_inline_task */
    sort_wait_all();
    wait_cycles(200);
    sort_check_pages("end of test");
    if (sort_submitted == 0 || sort_checked != sort_submitted)
      $fatal(1, "%s: %0d sort jobs checked of %0d submitted", test_name, sort_checked,
             sort_submitted);
    $display("%s: %0d sort jobs and %0d records checked", test_name, sort_checked,
             sort_records_checked);
    finish_test();
  endtask

  // ===========================================================================
  // Tests: sorts
  // ===========================================================================

  // Small sorts, equal keys, and the page bound against QUOTA and the pool
  task automatic test_sort_sizes();
    /* verilator no_inline_task */
    int        sizes[] = '{0, 1, 16, 17, 1024, 1025};
    u64_t      bound;
    sort_gen_t g;
    int        watches[$];
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0);
    sort_open(1);
    foreach (sizes[k]) begin
      for (int variant = 0; variant < 2; variant++) begin
        tuple_t rows[$];
        bit     valid[$][4];
        g = sort_gen_default(variant == 0 ? sort_plan(CT_UNSIGNED, 4, 1'b0, 1'b0) :
                                 random_sort_plan(), sizes[k]);
        sort_rows(jobs, g, rows, valid);
        if (sizes[k] == 1025) begin
          foreach (rows[r]) begin
            rows[r] = rows[0];
            valid[r] = valid[0];
          end
        end
        sort_job(variant, g, rows, valid);
      end
    end
    sort_wait_all();

    // QUOTA one page short of the bound, then exactly the bound
    bound = sort_page_bound(1025, SORT_WAYS);
    $display("%s: page bound of 1025 rows is %0d", test_name, bound);
    sort_set_quota(1, bound - 1);
    begin
      desc_t  desc;
      tuple_t rows[$];
      bit     valid[$][4];
      g = sort_gen_default(random_sort_plan(), 1025);
      sort_rows(jobs, g, rows, valid);
      desc = lay_sort(jobs, 1, g, rows, valid, 16 * 1025);
      watch_columns(desc, watches);
      sort_submit(1, desc);
      if (sort_q[1][$].status != ST_QUOTA) $fatal(1, "%s: model accepts the quota", test_name);
    end
    sort_wait_all();
    if (watched_hits(watches) != 0) $fatal(1, "%s: a job over its quota read its columns", test_name);
    sort_set_quota(1, bound);
    sort_random_job(1, sort_gen_default(random_sort_plan(), 1025));
    sort_wait_all();
    sort_set_quota(1, 0);
    sort_random_job(1, sort_gen_default(random_sort_plan(), 0));
    sort_random_job(1, sort_gen_default(random_sort_plan(), 1));
    if (sort_q[1][$].status != ST_QUOTA) $fatal(1, "%s: model accepts a zero quota", test_name);
    sort_wait_all();

    // a scratch region one page short of the bound
    reg_write(creg(0, CTX_CTRL), 0);
    reg_write(creg(1, CTX_CTRL), 0);
    poll_until(REG_SLOT_STATUS, '1, 0);
    sort_scratch(bound - 1);
    reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
    reg_write(creg(1, CTX_CTRL), CTRL_ENABLE);
    sort_set_quota(1, 16'hFFFF);
    sort_random_job(0, sort_gen_default(random_sort_plan(), 1025));
    if (sort_q[0][$].status != ST_SCRATCH_SIZE) $fatal(1, "%s: model fits the pool", test_name);
    sort_random_job(0, sort_gen_default(random_sort_plan(), 16));
    sort_random_job(1, sort_gen_default(random_sort_plan(), 200));
    sort_finish();
  endtask

  // More runs than merge ways: two passes, then several groups, then three passes
  task automatic test_sort_two_pass();
    /* verilator no_inline_task */
`ifdef MHJ_SMALL
    int sizes[] = '{300, 3000, 4500};
`else
    int sizes[] = '{1100, 20000, 66000};
`endif
    sort_scratch(SORT_MAX_PAGES);
    for (int c = 0; c < 3; c++) sort_open(c);
    foreach (sizes[k]) begin
      sort_gen_t g;
      case (k)
        0: g = sort_gen_default(sort_plan(CT_UNSIGNED, 8, 1'b0, 1'b0), sizes[k]);
        1: begin
          g = sort_gen_default(random_sort_plan(), sizes[k]);
          g.pool = sizes[k] / 8;
        end
        default: begin
          g = sort_gen_default(sort_plan(CT_SIGNED, 4, 1'b1, 1'b1), sizes[k]);
          g.pool = 5000;
          g.special_pct = 20;
        end
      endcase
      $display("%s: %0d rows, %0d passes, page bound %0d", test_name, sizes[k],
               sort_passes(u64_t'(sizes[k])), sort_page_bound(u64_t'(sizes[k]), SORT_WAYS));
      sort_random_job(k, g);
    end
    sort_finish();
  endtask

  // Spec examples of the sort key, then key types, flags, nulls, NaN and zeros
  task automatic test_sort_keys();
    /* verilator no_inline_task */
    plan_t     plan;
    sort_gen_t g;
    int        n = 0;
    int        ctxs;
    ctxs = CTXS < 4 ? CTXS : 4;

    // model against the examples of the specification
    begin
      u64_t       values[4][4];
      bit         valid[4][4];
      bit [95:0]  expect_key[4];
      key_t       key;
      plan = sort_plan(CT_UNSIGNED, 2, 1'b1, 1'b0);
      plan.keys = 2;
      plan.col_type[1] = CT_FLOAT;
      plan.col_width[1] = 4;
      plan.col_flags[1] = CF_DESCENDING;
      values = '{'{64'h1234, 64'h3F80_0000, 0, 0}, '{64'h1234, 64'h8000_0000, 0, 0},
                 '{64'h1234, 64'h7FC0_0000, 0, 0}, '{64'h0, 64'h3F80_0000, 0, 0}};
      valid = '{'{1, 1, 1, 1}, '{1, 1, 1, 1}, '{1, 1, 1, 1}, '{0, 1, 1, 1}};
      expect_key = '{96'h00_1234_407F_FFFF_0000_0000_00, 96'h00_1234_7FFF_FFFF_0000_0000_00,
                     96'h00_1234_FFFF_FFFF_0000_0000_00, 96'h01_0000_407F_FFFF_0000_0000_00};
      for (int r = 0; r < 4; r++) begin
        key = sort_key(plan, values[r], valid[r]);
        if (key[127:32] != expect_key[r])
          $fatal(1, "%s: model key %024h for example %0d, expected %024h", test_name, key[127:32],
                 r, expect_key[r]);
      end
    end

    sort_scratch(SORT_MAX_PAGES);
    for (int c = 0; c < ctxs; c++) sort_open(c);

    // every column format with each flag combination
    for (int f = 0; f < 10; f++) begin
      for (int flags = 0; flags < 4; flags++) begin
        g = sort_gen_default(sort_plan(FORMAT_TYPE[f], FORMAT_WIDTH[f], flags[0], flags[1]),
                             $urandom_range(160, 40));
        g.pool = 24;
        g.special_pct = 50;
        g.null_pct = 20;
        sort_random_job(n % ctxs, g);
        n++;
      end
    end

    // random plans of one to four columns
    for (int k = 0; k < 24; k++) begin
      int rows;
      rows = $urandom_range(500, 1);
      g = sort_gen_default(random_sort_plan(), rows);
      g.pool = roll(50) ? rows / 3 + 1 : 0;
      g.special_pct = 30;
      g.null_pct = 20;
      sort_random_job(n % ctxs, g);
      n++;
    end

    // sort keys of exactly 12 bytes
    for (int k = 0; k < 3; k++) begin
      plan = sort_plan(CT_FLOAT, 8, 1'b1, 1'($urandom));
      plan.keys = 2;
      plan.col_type[1] = k == 0 ? CT_SIGNED : CT_UNSIGNED;
      plan.col_width[1] = 2;
      plan.col_flags[1] = {6'h0, 1'($urandom), 1'b1};
      if (k == 2) begin
        plan = sort_plan(CT_FLOAT, 4, 1'b0, 1'b1);
        plan.keys = 3;
        plan.col_type[2:1] = {CT_SIGNED, CT_UNSIGNED};
        plan.col_width[2:1] = {8'd4, 8'd4};
        plan.col_flags[2:1] = {CF_DESCENDING, 8'h00};
      end
      if (sort_key_bytes(plan) != SORT_KEY_BYTES) $fatal(1, "%s: plan not 12 bytes", test_name);
      g = sort_gen_default(plan, $urandom_range(400, 100));
      g.pool = 40;
      g.special_pct = 40;
      g.null_pct = 25;
      sort_random_job(n % ctxs, g);
      n++;
    end

    // a null where the plan forbids it, and a key of 13 bytes
    g = sort_gen_default(sort_plan(CT_FLOAT, 4, 1'b0, 1'b0), 300);
    g.plan.keys = 2;
    g.plan.col_type[1] = CT_SIGNED;
    g.plan.col_width[1] = 2;
    g.plan.col_flags[1] = CF_NULLABLE;
    g.bad_null = 1'b1;
    sort_random_job(0, g);
    if (sort_q[0][$].status != ST_NULL_KEY) $fatal(1, "%s: model missed the null", test_name);
    g = sort_gen_default(sort_plan(CT_UNSIGNED, 8, 1'b1, 1'b0), 50);
    g.plan.keys = 2;
    g.plan.col_width[1] = 4;
    sort_random_job(0, g);
    if (sort_q[0][$].status != ST_PLAN_INVALID) $fatal(1, "%s: model takes 13 bytes", test_name);
    sort_random_job(0, sort_gen_default(random_sort_plan(), 100));
    sort_finish();
  endtask

  // Runs or groups whose keys lie all below or all above the others'
  task automatic test_sort_skew();
    /* verilator no_inline_task */
    int blocks;
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0);
    u_mem.set_latency(50, 400);
    for (int scale = 0; scale < 2; scale++) begin
      int block;
      int rows;
      block = scale == 0 ? RUN_RECORDS : RUN_RECORDS * SORT_WAYS;
      blocks = scale == 0 ? SORT_WAYS : 16;
      rows = block * blocks;
      for (int pattern = 0; pattern < 4; pattern++) begin
        sort_gen_t g;
        tuple_t    keys[$];
        bit        valid[$][4];
        int        chosen;
        chosen = $urandom_range(blocks - 1);
        g = sort_gen_default(sort_plan(CT_UNSIGNED, 8, 1'b0, 1'b0), rows);
        g.bitmap_pct = 0;
        for (int r = 0; r < rows; r++) begin
          int   b;
          u64_t band;
          b = r / block;
          case (pattern)
            0: band = (b == chosen) ? 0 : u64_t'($urandom_range(16'hFFFF, 1));
            1: band = (b == chosen) ? 16'hFFFF : u64_t'($urandom_range(16'hFFFE, 0));
            2: band = u64_t'(blocks - 1 - b);
            default: band = u64_t'(b);
          endcase
          keys.push_back('{(band << 48) | (rand64() & 64'h0000_FFFF_FFFF_FFFF), 0, 0, 0});
          valid.push_back('{1, 1, 1, 1});
        end
        $display("%s: %0d rows in blocks of %0d, pattern %0d, block %0d", test_name, rows, block,
                 pattern, chosen);
        sort_job(0, g, keys, valid);
      end
    end
    sort_finish();
  endtask

  // Output buffers too small for the records
  task automatic test_sort_overflow();
    /* verilator no_inline_task */
    int sizes[] = '{1, 17, 300, 1000, 2000};
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0);
    sort_open(1);
    u_mem.wready_pct = 40;
    for (int k = 0; k < 14; k++) begin
      sort_gen_t g;
      int        rows;
      longint    total;
      longint    size;
      rows = sizes[k % sizes.size()];
      total = longint'(REC_BYTES * rows);
      case (k / sizes.size())
        0: size = longint'($urandom_range(int'(total - 1)));
        1: size = total - longint'($urandom_range(15, 1));
        default: size = (k % 2 == 1) ? 0 : total - REC_BYTES;
      endcase
      g = sort_gen_default(random_sort_plan(), rows);
      g.pool = rows / 2 + 1;
      sort_random_job(k % 2, g, size);
      if (sort_q[k%2][$].status != ST_OUT_OVERFLOW)
        $fatal(1, "%s: job %0d does not overflow in the model", test_name, k);
    end
    sort_random_job(0, sort_gen_default(random_sort_plan(), 700), REC_BYTES * 700);
    sort_finish();
  endtask

  // SLVERR on scratch reads and writes
  task automatic test_sort_slverr();
    /* verilator no_inline_task */
    u64_t scratch_hi;
    int   single;
    int   two_pass;
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0);
    scratch_hi = SCRATCH_REGION + sort_usable_pages() * 4096 - 1;
    single = RUN_RECORDS * SORT_WAYS - 24;
    two_pass = RUN_RECORDS * SORT_WAYS * 3 + 40;
    for (int k = 0; k < 4; k++) begin
      int rows;
      rows = (k % 2 == 0) ? single : two_pass;
      case (k)
        0: u_mem.add_error(SCRATCH_REGION, scratch_hi, 1'b1, 1'b0, 4, 1);
        1: u_mem.add_error(SCRATCH_REGION, scratch_hi, 1'b1, 1'b0, 40, 1);
        2: u_mem.add_error(SCRATCH_REGION, scratch_hi, 1'b0, 1'b1, 0, 1);
        default: u_mem.add_error(SCRATCH_REGION, scratch_hi, 1'b0, 1'b1, 3, 1);
      endcase
      sort_random_job(0, sort_gen_default(sort_plan(CT_SIGNED, 8, 1'b0, k[0]), rows));
      sort_q[0][$].status = ST_MEM_ERROR;
      sort_q[0][$].rows_exact = 1'b0;
      sort_wait_all();
      if (u_mem.err_rules.size() != 1 || u_mem.err_rules[0].count != 0)
        $fatal(1, "%s: case %0d: the scratch error was never injected", test_name, k);
      u_mem.clear_errors();
      sort_check_pages($sformatf("after case %0d", k));
      sort_random_job(0, sort_gen_default(random_sort_plan(), rows));
      sort_wait_all();
    end
    sort_finish();
  endtask

  // Abort in a merge pass with reads in flight, then in the final pass
  task automatic test_sort_abort();
    /* verilator no_inline_task */
    int        scratch_watch;
    int        out_watch;
    sort_gen_t g;
    desc_t     desc;
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0, 4, 1'b0);
    sort_open(1);
    u_mem.set_latency(100, 400);
    scratch_watch = u_mem.add_watch(SCRATCH_REGION, SCRATCH_REGION + sort_usable_pages() * 4096 - 1);
    for (int k = 0; k < 2; k++) begin
      tuple_t rows[$];
      bit     valid[$][4];
      int     count;
      count = k == 0 ? RUN_RECORDS * SORT_WAYS * 6 : RUN_RECORDS * SORT_WAYS - 5;
      g = sort_gen_default(random_sort_plan(), count);
      sort_rows(jobs, g, rows, valid);
      desc = lay_sort(jobs, 0, g, rows, valid, u64_t'(REC_BYTES * count));
      out_watch = u_mem.add_watch(desc.out_addr, desc.out_addr + desc.out_size - 1);
      sort_submit(0, desc);
      if (k == 0) begin
        while (u_mem.watch_reads(scratch_watch) < 8 || u_mem.rd_outstanding == 0) @(posedge clk);
      end else begin
        while (u_mem.watch_writes(out_watch) == 0) @(posedge clk);
      end
      $display("[%0d] %s: abort with %0d reads outstanding, %0d output writes", cycle, test_name,
               u_mem.rd_outstanding, u_mem.watch_writes(out_watch));
      reg_write(creg(0, CTX_CTRL), CTRL_ENABLE | CTRL_ABORT);
      sort_q[0][0].status = ST_ABORTED;
      sort_q[0][0].rows_exact = 1'b0;
      sort_q[0][0].allow_ok = k == 1;
      sort_wait_all();
      u_host.read_expect(creg(0, CTX_CTRL), 0);
      poll_until(creg(0, CTX_STATUS), STATUS_BUSY, 0);
      sort_check_pages($sformatf("after abort %0d", k));
      while (!u_mem.idle()) @(posedge clk);
      sort_check_pages($sformatf("after abort %0d, memory idle", k));
      reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
      sort_random_job(0, sort_gen_default(random_sort_plan(), count / 2));
      sort_random_job(1, sort_gen_default(random_sort_plan(), 300));
      sort_wait_all();
    end
    sort_finish();
  endtask

  // A sort beside joins: the sort matches its run alone, the joins their model
  task automatic test_sort_mixed();
    /* verilator no_inline_task */
    int        rows;
    sort_gen_t g;
    tuple_t    keys[$];
    bit        valid[$][4];
    int        ctxs;
    ctxs = CTXS < 4 ? CTXS : 4;
    rows = RUN_RECORDS * SORT_WAYS * 2 + 333;
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0);
    for (int c = 1; c < ctxs; c++) begin
      ctx_open(c, 4, $urandom_range(4, 1));
      sort_set_quota(c, 16'hFFFF);
    end
    g = sort_gen_default(random_sort_plan(), rows);
    g.pool = rows / 4;
    sort_rows(jobs, g, keys, valid);
    sort_job(0, g, keys, valid);
    sort_wait_all();
    for (int c = 1; c < ctxs; c++) begin
      automatic int ctx = c;
      fork
        stream(ctx, 5);
      join_none
    end
    wait_cycles(200);
    sort_job(0, g, keys, valid);
    sort_random_job(0, sort_gen_default(random_sort_plan(), 900));
    sort_job(0, g, keys, valid);
    while (streams_running != 0) @(posedge clk);
    sort_finish();
  endtask

  // Records a cycle of the final pass over 64 runs of 1024, from output writes
  task automatic test_sort_rate(int pattern);
    /* verilator no_inline_task */
    int        rows = 65536;
    real       min_rate = 0.0;
    real       rate;
    sort_gen_t g;
    plan_t     plan;
    tuple_t    keys[$];
    bit        valid[$][4];
    desc_t     desc;
    u64_t      constant;
    u64_t      constant_low;
    void'($value$plusargs("sort_rows=%d", rows));
    void'($value$plusargs("min_rate=%f", min_rate));
    sort_scratch(SORT_MAX_PAGES);
    sort_open(0);

    // fixed latency, every ready high, nothing reordered or interleaved
    u_mem.set_latency(200, 200);
    u_mem.set_ready(100);
    u_mem.interleave_pct = 0;
    u_mem.in_order = 1'b1;

    // 12-byte key of an 8-byte and a 4-byte unsigned column
    plan = sort_plan(CT_UNSIGNED, 8, 1'b0, 1'b0);
    plan.keys = 2;
    plan.col_type[1] = CT_UNSIGNED;
    plan.col_width[1] = 8'd4;
    plan.col_flags[1] = '0;
    g = sort_gen_default(plan, rows);
    g.unaligned = 1'b0;
    g.bitmap_pct = 0;
    constant = rand64();
    constant_low = u64_t'($urandom);
    for (int r = 0; r < rows; r++) begin
      u64_t key;
      u64_t key_low;
      case (pattern)
        0: begin
          key = rand64();
          key_low = u64_t'($urandom);
        end
        1: begin
          key = constant;
          key_low = constant_low;
        end
        default: begin
          key = u64_t'(r) * 64'd977 + 64'd12345;
          key_low = u64_t'(r);
        end
      endcase
      keys.push_back('{key, key_low, 0, 0});
      valid.push_back('{1, 1, 1, 1});
    end
    desc = lay_sort(jobs, 0, g, keys, valid, u64_t'(REC_BYTES * rows));
    meter_start(desc.out_addr, desc.out_addr + desc.out_size);
    sort_submit(0, desc);
    if (sort_q[0][0].status != ST_OK) $fatal(1, "%s: model rejects the job", test_name);
    sort_wait_all();
    meter_on = 1'b0;
    if (meter_beats == 0) $fatal(1, "%s: no output write seen", test_name);
    rate = real'(rows) / real'(meter_last - meter_first + 1);
    $display("%s: %0d rows, %0d passes, final pass output from cycle %0d to %0d, %0d beats",
             test_name, rows, sort_passes(u64_t'(rows)), meter_first, meter_last, meter_beats);
    $display("%s: writes outstanding over the final pass avg %0.1f peak %0d", test_name,
             meter_cycles_at_last != 0 ? real'(meter_sum_at_last) / real'(meter_cycles_at_last) : 0.0,
             meter_wr_peak);
    $display("%s: read channel %0.3f beats/cycle, write channel %0.3f beats/cycle", test_name,
             real'(meter_r_at_last) / real'(meter_last - meter_first + 1),
             real'(meter_w_at_last) / real'(meter_last - meter_first + 1));
    $display("sort rate: %0.3f records/cycle", rate);
    if (rate < min_rate)
      miss_target($sformatf("%s: sort rate %0.3f below %0.2f", test_name, rate, min_rate));
    sort_finish();
  endtask
