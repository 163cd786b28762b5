// =============================================================================
// tb_mhj_sched.sv : unit test of the job scheduler
// =============================================================================

module tb_mhj_sched
  import mhj_pkg::*;
  import tb_mhj_sched_job_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int CTXS = num_ctx(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BANKS = num_banks(BUILD);
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_WEIGHT = 15;
  localparam int BEATS = 512 / AXI_DW;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test_name;
  int    cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic         [  CTXS-1:0] ctx_ready;
  logic         [       3:0] ctx_weight     [ CTXS];
  window_t                   ctx_win        [ CTXS];
  logic         [      15:0] ctx_quota      [ CTXS];
  logic         [  CTXS-1:0] ctx_abort;
  logic         [  CTXS-1:0] ctx_busy;
  logic         [ SLOTS-1:0] slot_active;
  logic         [ SLOTS-1:0] slot_shadow;
  logic                      fetch_valid;
  logic                      fetch_ready;
  ctx_t                      fetch_ctx;
  job_tag_t                  fetch_tag;
  logic                      desc_valid;
  ctx_t                      desc_ctx;
  job_tag_t                  desc_tag;
  logic         [     511:0] desc_data;
  ring_idx_t                 desc_index;
  logic                      desc_err;
  logic                      rd_req_valid;
  logic                      rd_req_ready;
  mem_req_t                  rd_req;
  logic                      rd_valid;
  logic         [AXI_DW-1:0] rd_data;
  logic                      rd_err;
  logic                      rd_last;
  logic         [      15:0] rd_user;
  logic                      win_wr_valid;
  slot_t                     win_wr_slot;
  logic                      win_wr_parity;
  ctx_t                      win_wr_ctx;
  window_t                   win_wr_win;
  slot_state_t               slot_state     [SLOTS];
  slot_job_t                 slot_job       [SLOTS];
  logic                      col_cmd_valid;
  logic                      col_cmd_ready;
  col_cmd_t                  col_cmd;
  logic                      col_done_valid;
  job_tag_t                  col_done_tag;
  logic         [ SLOTS-1:0] scan_start;
  logic                      ht_done_valid;
  job_tag_t                  ht_done_tag;
  stream_kind_e              ht_done_kind;
  logic         [ SLOTS-1:0] flush;
  logic         [ SLOTS-1:0] flush_done;
  logic         [      63:0] rows_written   [SLOTS];
  err_evt_t                  errors         [    4];
  logic         [ SLOTS-1:0] bank_req;
  logic         [       2:0] bank_log2      [SLOTS];
  logic         [ SLOTS-1:0] bank_grant;
  logic         [ SLOTS-1:0] end_valid;
  cpl_t                      end_cpl        [SLOTS];
  logic         [ SLOTS-1:0] end_ready;
  logic         [ SLOTS-1:0] slot_release;
  logic         [ SLOTS-1:0] slot_quiet;
  page_cnt_t                 scratch_usable;
  logic         [ SLOTS-1:0] resv_req;
  bound_t                    resv_pages     [SLOTS];
  logic         [ SLOTS-1:0] resv_grant;
  logic         [ SLOTS-1:0] list_free;
  list_t                     list_free_id   [SLOTS];
  logic         [ SLOTS-1:0] list_free_done;
  logic                      run_cmd_valid;
  mhj_sort_pkg::run_cmd_t    run_cmd;
  mhj_sort_pkg::run_done_t   run_done;
  logic                      merge_cmd_valid;
  mhj_sort_pkg::merge_cmd_t  merge_cmd;
  int                        resv_wait      [SLOTS];
  logic                      part_cmd_valid;
  mhj_part_pkg::part_cmd_t   part_cmd;
  logic                      part_info_req;
  mhj_part_pkg::side_e       part_info_side;
  logic         [       7:0] part_info_part;
  logic                      read_cmd_valid;
  mhj_part_pkg::part_read_cmd_t read_cmd;
  logic         [ SLOTS-1:0] log_hold;
  logic         [ SLOTS-1:0] log_restart;
  logic         [ SLOTS-1:0] bank_bump;
  logic         [ SLOTS-1:0] bank_swept;

  mhj_sched #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ctx_ready     (ctx_ready),
      .i_ctx_weight    (ctx_weight),
      .i_ctx_win       (ctx_win),
      .i_ctx_quota     (ctx_quota),
      .i_scratch_pages (scratch_usable),
      .i_ctx_abort     (ctx_abort),
      .o_ctx_busy      (ctx_busy),
      .o_slot_active   (slot_active),
      .o_slot_shadow   (slot_shadow),
      .o_fetch_valid   (fetch_valid),
      .i_fetch_ready   (fetch_ready),
      .o_fetch_ctx     (fetch_ctx),
      .o_fetch_tag     (fetch_tag),
      .i_desc_valid    (desc_valid),
      .i_desc_ctx      (desc_ctx),
      .i_desc_tag      (desc_tag),
      .i_desc_data     (desc_data),
      .i_desc_index    (desc_index),
      .i_desc_err      (desc_err),
      .o_rd_req_valid  (rd_req_valid),
      .i_rd_req_ready  (rd_req_ready),
      .o_rd_req        (rd_req),
      .i_rd_valid      (rd_valid),
      .i_rd_data       (rd_data),
      .i_rd_err        (rd_err),
      .i_rd_last       (rd_last),
      .i_rd_user       (rd_user),
      .o_win_wr_valid  (win_wr_valid),
      .o_win_wr_slot   (win_wr_slot),
      .o_win_wr_parity (win_wr_parity),
      .o_win_wr_ctx    (win_wr_ctx),
      .o_win_wr_win    (win_wr_win),
      .o_slot_state    (slot_state),
      .o_slot_job      (slot_job),
      .o_col_cmd_valid (col_cmd_valid),
      .i_col_cmd_ready (col_cmd_ready),
      .o_col_cmd       (col_cmd),
      .i_col_done_valid(col_done_valid),
      .i_col_done_tag  (col_done_tag),
      .o_scan_start    (scan_start),
      .i_ht_done_valid (ht_done_valid),
      .i_ht_done_tag   (ht_done_tag),
      .i_ht_done_kind  (ht_done_kind),
      .o_flush         (flush),
      .i_flush_done    (flush_done),
      .i_rows_written  (rows_written),
      .i_err           (errors),
      .o_resv_req      (resv_req),
      .o_resv_pages    (resv_pages),
      .i_resv_grant    (resv_grant),
      .o_list_free     (list_free),
      .o_list_free_id  (list_free_id),
      .i_list_free_done(list_free_done),
      .o_run_cmd_valid (run_cmd_valid),
      .i_run_cmd_ready (1'b0),
      .o_run_cmd       (run_cmd),
      .i_run_done_valid(1'b0),
      .i_run_done      (run_done),
      .o_merge_cmd_valid(merge_cmd_valid),
      .i_merge_cmd_ready(1'b0),
      .o_merge_cmd     (merge_cmd),
      .i_merge_done_valid(1'b0),
      .i_merge_done_tag('0),
      .o_part_cmd_valid(part_cmd_valid),
      .i_part_cmd_ready(1'b0),
      .o_part_cmd      (part_cmd),
      .i_part_done_valid(1'b0),
      .i_part_done_tag ('0),
      .o_part_info_valid(part_info_req),
      .o_part_info_side(part_info_side),
      .o_part_info_part(part_info_part),
      .i_part_info_valid(1'b0),
      .i_part_info     ('0),
      .o_read_cmd_valid(read_cmd_valid),
      .i_read_cmd_ready(1'b0),
      .o_read_cmd      (read_cmd),
      .o_log_hold      (log_hold),
      .o_log_restart   (log_restart),
      .i_log_quiet     ('1),
      .o_bank_bump     (bank_bump),
      .i_bank_swept    (bank_swept),
      .o_bank_req      (bank_req),
      .o_bank_log2     (bank_log2),
      .i_bank_grant    (bank_grant),
      .o_end_valid     (end_valid),
      .o_end_cpl       (end_cpl),
      .i_end_ready     (end_ready),
      .i_slot_quiet    (slot_quiet),
      .i_slot_release  (slot_release)
  );

  // ===========================================================================
  // Host interface model: rings, windows, weights
  // ===========================================================================

  tb_job   ring          [CTXS] [$];
  int      ring_head     [CTXS];
  int      ring_pending  [CTXS];
  bit      enabled       [CTXS];
  tb_job   expect_q      [CTXS] [$];
  int      abort_cycle   [CTXS];
  int      win_hist_cycle[CTXS] [$];
  window_t win_hist_value[CTXS] [$];
  int      next_job_id;
  int      next_cookie;
  int      jobs_in_ctx   [CTXS];

  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) ctx_ready[ctx] = enabled[ctx] && (ring_pending[ctx] > 0);
  end

  function automatic window_t home_window(int ctx);
    window_t win;
    win.base = page_t'((ctx + 1) << 20);
    win.size = page_t'(256);
    return win;
  endfunction

  function automatic addr_t job_block(int ctx, int slot_in_ctx);
    return (addr_t'(ctx + 1) << 32) + addr_t'((slot_in_ctx % 1024) * 256);
  endfunction

  task automatic set_window(int ctx, window_t win);
    ctx_win[ctx] = win;
    win_hist_cycle[ctx].push_back(cycle);
    win_hist_value[ctx].push_back(win);
  endtask

  // live window as the DUT sampled it at the edge that began cycle now
  function automatic window_t window_at(int ctx, int now);
    window_t win = home_window(ctx);
    for (int entry = 0; entry < win_hist_cycle[ctx].size(); entry++) begin
      if (win_hist_cycle[ctx][entry] <= now - 1) win = win_hist_value[ctx][entry];
    end
    return win;
  endfunction

  tb_job addr_job  [longint];
  tb_job job_by_tag[int];

  function automatic int tag_key(job_tag_t tag);
    return int'(tag.slot) * 256 + int'(tag.epoch);
  endfunction

  // ---------------------------------------------------------------------------
  // job construction
  // ---------------------------------------------------------------------------

  function automatic void random_join_plan(tb_job job, int join_type);
    int types[4];
    int flags[4];
    int total = 0;
    job.op        = 0;
    job.join_type = join_type;
    job.num_keys  = 1 + $urandom_range(3);
    for (int col = 0; col < 4; col++) begin
      types[col]      = 0;
      flags[col]      = 0;
      job.widths[col] = 0;
    end
    for (int col = 0; col < job.num_keys; col++) begin
      int width;
      if (total == 16) begin
        job.num_keys = col;
        break;
      end
      do width = 1 << $urandom_range(3); while (total + width > 16);
      total += width;
      job.widths[col] = width;
      types[col] = (width >= 4) ? $urandom_range(2) : $urandom_range(1);
      flags[col] = $urandom_range(1);
    end
    job.plan_raw =
        plan_bytes(0, join_type, job.num_keys, $urandom_range(1), types, job.widths, flags);
  endfunction

  // one rule of the plan validation broken at a time
  function automatic void invalid_plan(tb_job job, int rule);
    int types[4] = '{0, 0, 0, 0};
    int widths[4] = '{4, 0, 0, 0};
    int flags[4] = '{0, 0, 0, 0};
    int op = 0;
    int join_type = 0;
    int num_keys = 1;
    int fanout = 0;
    case (rule % 11)
      0: op = 2;
      1: join_type = 6;
      2: num_keys = 0;
      3: begin
        num_keys = 5;
        widths   = '{1, 1, 1, 1};
      end
      4: widths[0] = 3;
      5: begin
        types[0]  = 2;
        widths[0] = 2;
      end
      6: flags[0] = 4;
      7: begin
        num_keys = 3;
        widths   = '{8, 8, 1, 0};
      end
      8: fanout = 3;
      9: fanout = 512;
      default: begin
        op = 1;
        num_keys = 2;
        widths = '{8, 4, 0, 0};
        flags = '{1, 0, 0, 0};
      end
    endcase
    job.op        = op;
    job.join_type = join_type;
    job.num_keys  = num_keys;
    job.widths    = widths;
    job.plan_raw  = plan_bytes(op, join_type, num_keys, fanout, types, widths, flags);
  endfunction

  // A partitioned join whose probe side alone needs more pages than the
  // scratch region holds, so it ends at commit (D(P) >= 0xF0000000 / 128).
  function automatic void oversize_part_plan(tb_job job);
    int types [4] = '{1, 0, 0, 0};
    int widths[4] = '{4, 4, 0, 0};
    job.num_keys   = 2;
    job.widths     = widths;
    job.op         = 0;
    job.join_type  = 0;
    job.probe_rows = 32'hF000_0000 | row_t'($urandom_range(32'h0FFF_FFFF));
    job.plan_raw   = plan_bytes(
        0,
        0,
        2,
        2 << $urandom_range(
            $clog2(num_partitions(BUILD)) - 1
        ),
        types,
        widths,
        '{0, 0, 0, 0}
    );
  endfunction

  function automatic tb_job make_job(int ctx, job_kind_e kind, int join_type = -1);
    tb_job job = new(next_job_id);
    next_job_id++;
    job.ctx    = ctx;
    job.kind   = kind;
    job.cookie = next_cookie;
    next_cookie++;
    job.base = job_block(ctx, jobs_in_ctx[ctx]);
    jobs_in_ctx[ctx]++;
    job.build_rows = row_t'($urandom_range(9000));
    job.probe_rows = row_t'($urandom);
    job.build_base = row_t'($urandom);
    job.probe_base = row_t'($urandom);
    job.out_addr   = {$urandom, $urandom} & ~64'h3f;
    job.out_size   = {32'd0, $urandom};
    job.build_raw  = {16{$urandom}};
    job.probe_raw  = {16{$urandom}};

    if (join_type < 0) join_type = $urandom_range(5);
    case (kind)
      JOB_INVALID: begin
        invalid_plan(job, $urandom_range(10));
        job.exp_status = ST_PLAN_INVALID;
      end
      JOB_PART_OVERSIZE: begin
        oversize_part_plan(job);
        job.exp_status = ST_SCRATCH_SIZE;
      end
      default: random_join_plan(job, join_type);
    endcase
    job.runs = (kind == JOB_NORMAL || kind == JOB_RUN_ERR);

    // an on-chip join reserves its chain log, B / 128 + 1 pages, at commit
    if (job.runs && (job.build_rows / 128 + 1) > int'(ctx_quota[ctx])) begin
      job.runs       = 1'b0;
      job.exp_status = ST_QUOTA;
    end

    if (kind == JOB_DESC_ERR) job.expect_cpl = 1'b0;
    if (kind == JOB_RD_ERR) begin
      job.rd_err_table  = (job.op == 0) ? $urandom_range(2) : $urandom_range(1);
      job.rd_err_status = $urandom_range(1) ? ST_WINDOW : ST_MEM_ERROR;
      job.exp_status    = job.rd_err_status;
      job.runs          = 1'b0;
    end
    if (kind == JOB_RUN_ERR) begin
      job.err_phase = $urandom_range(job.outer() ? 4 : 3);
      if (job.err_phase == PHASE_SCAN && !job.outer()) job.err_phase = PHASE_FLUSH;
      job.err_source = $urandom_range(3);
      job.late_error = $urandom_range(1);
      case (job.err_source)
        0: job.err_status = $urandom_range(1) ? ST_WINDOW : ST_MEM_ERROR;
        1: job.err_status = ST_NULL_KEY;
        2: job.err_status = ST_BUCKET_FULL;
        default: job.err_status = ST_OUT_OVERFLOW;
      endcase
    end

    job.desc_raw = '0;
    put_u64(job.desc_raw, 'h00, job.base);
    put_u64(job.desc_raw, 'h08, job.base + 64);
    put_u64(job.desc_raw, 'h10, job.base + 128);
    put_u64(job.desc_raw, 'h18, job.out_addr);
    put_u64(job.desc_raw, 'h20, job.out_size);
    put_u32(job.desc_raw, 'h28, job.build_rows);
    put_u32(job.desc_raw, 'h2C, job.probe_rows);
    put_u32(job.desc_raw, 'h30, job.build_base);
    put_u32(job.desc_raw, 'h34, job.probe_base);
    put_u32(job.desc_raw, 'h38, 32'(job.cookie));
    addr_job[longint'(job.base>>8)] = job;
    return job;
  endfunction

  task automatic submit(tb_job job);
    job.index = ring[job.ctx].size();
    ring[job.ctx].push_back(job);
    ring_pending[job.ctx]++;
    if (job.expect_cpl) expect_q[job.ctx].push_back(job);
  endtask

  task automatic submit_new(int ctx, job_kind_e kind, int count = 1);
    repeat (count) submit(make_job(ctx, kind));
  endtask

  // ===========================================================================
  // Unit models, stepped at each falling edge
  // ===========================================================================

  typedef struct {
    int    due;
    tb_job job;
  } desc_event_t;

  typedef struct {
    int          due;
    tb_job       job;
    int          table_id;
    int          beat;
    logic [15:0] user;
  } read_event_t;

  typedef struct {
    int           due;
    job_tag_t     tag;
    bit           to_ht;
    stream_kind_e kind;
    tb_job        job;
  } done_event_t;

  typedef struct {
    int       due;
    job_tag_t tag;
    status_e  status;
    tb_job    job;
  } err_event_t;

  desc_event_t        desc_q           [    $];
  read_event_t        read_q           [    $];
  done_event_t        done_q           [    $];
  err_event_t         err_q            [    4] [$];
  tb_job              active_job       [SLOTS];
  int                 bank_due         [SLOTS];
  int                 swept_due        [SLOTS];
  int                 flush_due        [SLOTS];
  int                 release_due      [SLOTS];
  logic        [63:0] rows_cnt         [SLOTS];
  logic               prev_active      [SLOTS];
  epoch_t             prev_epoch       [SLOTS];
  bit                 epoch_known      [SLOTS];
  int                 copy_ctx         [SLOTS] [2];
  window_t            copy_win         [SLOTS] [2];
  int                 copy_cycle       [SLOTS] [2];
  int                 grant_log        [    $];
  int                 grants_by_ctx    [ CTXS];
  int                 ready_pct;
  int                 read_latency_max;
  bit                 end_block;
  bit                 models_on;
  int                 completions;
  int                 col_cmds;
  int                 kills_seen;
  int                 dead_errors;
  int                 rd_present_since;
  int                 reset_cycles = 0;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  task automatic models_reset();
    desc_q.delete();
    read_q.delete();
    done_q.delete();
    for (int source = 0; source < 4; source++) err_q[source].delete();
    for (int slot = 0; slot < SLOTS; slot++) begin
      active_job[slot]  = null;
      bank_due[slot]    = -1;
      swept_due[slot]   = 0;
      flush_due[slot]   = -1;
      release_due[slot] = -1;
      rows_cnt[slot]    = '0;
      prev_active[slot] = 1'b0;
      epoch_known[slot] = 1'b0;
      for (int parity = 0; parity < 2; parity++) copy_ctx[slot][parity] = -1;
    end
    rd_present_since = -1;
    fetch_ready      = 1'b0;
    desc_valid       = 1'b0;
    desc_ctx         = '0;
    desc_tag         = '0;
    desc_data        = '0;
    desc_index       = '0;
    desc_err         = 1'b0;
    rd_req_ready     = 1'b0;
    rd_valid         = 1'b0;
    rd_data          = '0;
    rd_err           = 1'b0;
    rd_last          = 1'b0;
    rd_user          = '0;
    col_cmd_ready    = 1'b0;
    col_done_valid   = 1'b0;
    col_done_tag     = '0;
    ht_done_valid    = 1'b0;
    ht_done_tag      = '0;
    ht_done_kind     = KIND_BUILD;
    flush_done       = '0;
    bank_grant       = '0;
    bank_swept       = '0;
    resv_grant       = '0;
    list_free_done   = '0;
    scratch_usable   = page_cnt_t'(scratch_pages(BUILD));
    for (int slot = 0; slot < SLOTS; slot++) resv_wait[slot] = 0;
    end_ready        = '0;
    slot_release     = '0;
    slot_quiet       = '1;
    for (int slot = 0; slot < SLOTS; slot++) rows_written[slot] = '0;
    for (int source = 0; source < 4; source++) errors[source] = '0;
  endtask

  // ---------------------------------------------------------------------------
  // grants and window copies
  // ---------------------------------------------------------------------------

  task automatic observe_grant();
    int      slot;
    window_t expected;
    if (!win_wr_valid) return;
    slot = int'(win_wr_slot);
    if (slot >= SLOTS) $fatal(1, "grant into slot %0d", slot);
    expected = window_at(int'(win_wr_ctx), cycle);
    if (win_wr_win != expected)
      $fatal(
          1, "ctx %0d window copy %h, live window at grant %h", win_wr_ctx, win_wr_win, expected
      );
    copy_ctx[slot][win_wr_parity]   = int'(win_wr_ctx);
    copy_win[slot][win_wr_parity]   = win_wr_win;
    copy_cycle[slot][win_wr_parity] = cycle;
    grant_log.push_back(int'(win_wr_ctx));
    grants_by_ctx[win_wr_ctx]++;
  endtask

  // ---------------------------------------------------------------------------
  // commit
  // ---------------------------------------------------------------------------

  task automatic observe_commit(int slot);
    if (slot_state[slot].active &&
        (!prev_active[slot] || slot_state[slot].epoch != prev_epoch[slot])) begin
      tb_job job;
      job_tag_t tag;
      tag.slot  = slot_t'(slot);
      tag.epoch = slot_state[slot].epoch;
      if (!job_by_tag.exists(tag_key(tag)))
        $fatal(1, "commit of unknown tag %0d/%0d", slot, tag.epoch);
      job = job_by_tag[tag_key(tag)];
      if (active_job[slot] != null) $fatal(1, "slot %0d commit before release", slot);
      if (epoch_known[slot] && tag.epoch != prev_epoch[slot] + 1'b1)
        $fatal(1, "slot %0d epoch %0d after %0d", slot, tag.epoch, prev_epoch[slot]);
      if (job.reads_done != job.reads_accepted)
        $fatal(
            1,
            "job %0d committed with %0d reads outstanding",
            job.id,
            job.reads_accepted - job.reads_done
        );
      if (job.kind == JOB_DESC_ERR) $fatal(1, "job %0d with a failed fetch committed", job.id);
      if (slot_job[slot].ctx != ctx_t'(job.ctx) || slot_job[slot].out_addr != job.out_addr ||
          slot_job[slot].out_size != job.out_size)
        $fatal(1, "slot %0d job broadcast does not match job %0d", slot, job.id);
      if (job.runs && (int'(slot_job[slot].plan.num_keys) != job.num_keys ||
                       int'(slot_job[slot].plan.join_type) != job.join_type))
        $fatal(1, "slot %0d plan broadcast does not match job %0d", slot, job.id);
      job.committed    = 1'b1;
      active_job[slot] = job;
    end
    prev_active[slot] = slot_state[slot].active;
    if (slot_state[slot].active) begin
      prev_epoch[slot]  = slot_state[slot].epoch;
      epoch_known[slot] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // descriptor fetch
  // ---------------------------------------------------------------------------

  task automatic step_fetch();
    desc_valid = 1'b0;
    desc_err   = 1'b0;

    if (desc_q.size() != 0 && desc_q[0].due <= cycle) begin
      tb_job job = desc_q[0].job;
      void'(desc_q.pop_front());
      desc_valid = 1'b1;
      desc_ctx   = ctx_t'(job.ctx);
      desc_tag   = job.tag;
      desc_data  = job.desc_raw;
      desc_index = ring_idx_t'(job.index);
      desc_err   = (job.kind == JOB_DESC_ERR);
      // a failed fetch faults the context
      if (desc_err) enabled[job.ctx] = 1'b0;
    end

    fetch_ready = chance(ready_pct);
    if (fetch_valid && fetch_ready) begin
      int    ctx = int'(fetch_ctx);
      tb_job job;
      if (ring_pending[ctx] == 0) $fatal(1, "fetch for ctx %0d with an empty ring", ctx);
      if (copy_ctx[fetch_tag.slot][fetch_tag.epoch[0]] != ctx)
        $fatal(
            1, "fetch tag %0d/%0d does not belong to ctx %0d", fetch_tag.slot, fetch_tag.epoch, ctx
        );
      job = ring[ctx][ring_head[ctx]];
      ring_head[ctx]++;
      ring_pending[ctx]--;
      job.fetched                    = 1'b1;
      job.tag                        = fetch_tag;
      job.grant_cycle                = copy_cycle[fetch_tag.slot][fetch_tag.epoch[0]];
      job_by_tag[tag_key(fetch_tag)] = job;
      if (abort_cycle[ctx] >= job.grant_cycle) begin
        job.shadow_aborted = 1'b1;
        job.abort_cycle    = abort_cycle[ctx];
        job.exp_status     = ST_ABORTED;
        job.runs           = 1'b0;
      end
      desc_q.push_back('{due: cycle + 2 + $urandom_range(12), job: job});
    end
  endtask

  // ---------------------------------------------------------------------------
  // plan and chunk table reads
  // ---------------------------------------------------------------------------

  task automatic step_reads();
    rd_valid = 1'b0;
    rd_err   = 1'b0;
    rd_last  = 1'b0;

    if (read_q.size() != 0 && read_q[0].due <= cycle) begin
      tb_job job = read_q[0].job;
      int beat = read_q[0].beat;
      int table_id = read_q[0].table_id;
      bit failed = (job.rd_err_table == table_id);
      rd_valid = 1'b1;
      rd_last  = (beat == BEATS - 1);
      rd_user  = read_q[0].user;
      rd_err   = failed;
      case (table_id)
        TABLE_PLAN:  rd_data = job.plan_raw[beat*AXI_DW+:AXI_DW];
        TABLE_BUILD: rd_data = job.build_raw[beat*AXI_DW+:AXI_DW];
        default:     rd_data = job.probe_raw[beat*AXI_DW+:AXI_DW];
      endcase
      if (failed) rd_data = '0;
      if (rd_last) begin
        void'(read_q.pop_front());
        job.reads_done++;
        if (failed && job.rd_err_status == ST_MEM_ERROR)
          err_q[0].push_back('{due: cycle + $urandom_range(2), tag: job.tag,
                             status: ST_MEM_ERROR, job: null});
      end else begin
        read_q[0].beat++;
      end
    end

    rd_req_ready = chance(ready_pct);
    if (rd_req_valid && rd_req_ready) begin
      longint  block = longint'(rd_req.addr >> 8);
      int      table_id = int'(rd_req.addr[7:6]);
      tb_job   job;
      window_t copy;
      if (!addr_job.exists(block)) $fatal(1, "read of unknown address %h", rd_req.addr);
      job = addr_job[block];
      if (rd_req.addr[5:0] != '0 || int'(rd_req.len) != BEATS - 1 || rd_req.host || rd_req.scratch)
        $fatal(
            1, "read request shape: addr %h len %0d host %b", rd_req.addr, rd_req.len, rd_req.host
        );
      if (rd_req.tag != job.tag || int'(rd_req.ctx) != job.ctx)
        $fatal(
            1,
            "job %0d read carries tag %0d/%0d ctx %0d, job tag %0d/%0d ctx %0d",
            job.id,
            rd_req.tag.slot,
            rd_req.tag.epoch,
            rd_req.ctx,
            job.tag.slot,
            job.tag.epoch,
            job.ctx
        );
      if (copy_ctx[rd_req.tag.slot][rd_req.tag.epoch[0]] != job.ctx)
        $fatal(
            1,
            "job %0d read under a window copy of ctx %0d",
            job.id,
            copy_ctx[rd_req.tag.slot][rd_req.tag.epoch[0]]
        );
      copy = copy_win[rd_req.tag.slot][rd_req.tag.epoch[0]];
      if ((rd_req.addr >> 12) < addr_t'(copy.base) ||
          ((rd_req.addr + 64) >> 12) > addr_t'(copy.base + copy.size))
        $fatal(1, "job %0d read %h outside its window copy", job.id, rd_req.addr);
      if (table_id == TABLE_PROBE && job.op != 0) $fatal(1, "probe table read for a sort");
      if (table_id > TABLE_PROBE) $fatal(1, "read of table %0d", table_id);
      // a request latched before the abort is still issued
      if (job.shadow_aborted && rd_present_since > job.abort_cycle + 1)
        $fatal(
            1,
            "job %0d issued a read after its abort (abort %0d grant %0d ctx %0d tag %0d/%0d)",
            job.id,
            job.abort_cycle,
            job.grant_cycle,
            job.ctx,
            job.tag.slot,
            job.tag.epoch
        );
      job.reads_accepted++;
      if (job.rd_err_table == table_id && job.rd_err_status == ST_WINDOW)
        err_q[0].push_back('{due: cycle + 1, tag: job.tag, status: ST_WINDOW, job: null});
      rd_present_since = -1;
      read_q.push_back('{due: cycle + 3 + $urandom_range(read_latency_max) + job.read_latency,
                       job: job, table_id: table_id, beat: 0, user: rd_req.user});
    end
  endtask

  // ---------------------------------------------------------------------------
  // column reader and hash table
  // ---------------------------------------------------------------------------

  function automatic logic [511:0] chunk_raw_of(col_cmd_t cmd);
    logic [511:0] raw;
    for (int col = 0; col < 4; col++) begin
      raw[128*col+:64]    = cmd.cols[col].data_addr;
      raw[128*col+64+:64] = cmd.cols[col].valid_addr;
    end
    return raw;
  endfunction

  task automatic schedule_error(tb_job job, int delay);
    err_q[job.err_source].push_back('{due: cycle + delay, tag: job.tag, status: job.err_status,
                                    job: job});
  endtask

  task automatic step_columns();
    col_done_valid = 1'b0;
    ht_done_valid  = 1'b0;

    // one event a port a cycle
    for (int port = 0; port < 2; port++) begin
      for (int entry = 0; entry < done_q.size(); entry++) begin
        if (done_q[entry].due <= cycle && done_q[entry].to_ht == (port == 1)) begin
          done_event_t event_now = done_q[entry];
          done_q.delete(entry);
          if (port == 0) begin
            col_done_valid = 1'b1;
            col_done_tag   = event_now.tag;
            if (event_now.kind == KIND_BUILD) event_now.job.build_done_sent = 1'b1;
          end else begin
            ht_done_valid = 1'b1;
            ht_done_tag   = event_now.tag;
            ht_done_kind  = event_now.kind;
            if (event_now.kind == KIND_PROBE) event_now.job.probe_done_sent = 1'b1;
            if (event_now.kind == KIND_SCAN) event_now.job.scan_done_sent = 1'b1;
          end
          break;
        end
      end
    end

    // held build streams
    for (int slot = 0; slot < SLOTS; slot++) begin
      tb_job job = active_job[slot];
      if (job != null && job.cmd_build && !job.build_done_scheduled && job.err_phase != PHASE_BUILD &&
          (!job.hold_build || job.hold_release)) begin
        job.build_done_scheduled = 1'b1;
        done_q.push_back('{due: cycle + 3 + $urandom_range(30), tag: job.tag, to_ht: 1'b0,
                         kind: KIND_BUILD, job: job});
      end
    end

    col_cmd_ready = chance(ready_pct);
    if (col_cmd_valid && col_cmd_ready) begin
      tb_job job;
      if (!job_by_tag.exists(tag_key(col_cmd.tag))) $fatal(1, "column command for an unknown tag");
      job = job_by_tag[tag_key(col_cmd.tag)];
      col_cmds++;
      if (job.shadow_aborted) $fatal(1, "aborted shadow job %0d sent a column command", job.id);
      if (!job.committed || !job.runs)
        $fatal(1, "column command for job %0d that must not run", job.id);
      if (int'(col_cmd.num_cols) != job.num_keys) $fatal(1, "column count %0d", col_cmd.num_cols);
      for (int col = 0; col < 4; col++) begin
        if (int'(col_cmd.width_log2[col]) != width_log2(job.widths[col]))
          $fatal(1, "job %0d column %0d width code %0d", job.id, col, col_cmd.width_log2[col]);
      end
      if (col_cmd.kind == KIND_BUILD) begin
        if (job.cmd_build || !job.bank_granted)
          $fatal(1, "job %0d build command out of order", job.id);
        if (!bank_swept[col_cmd.tag.slot])
          $fatal(1, "job %0d build command before its banks were swept", job.id);
        if (col_cmd.rows != job.build_rows || col_cmd.row_base != job.build_base || chunk_raw_of(
                col_cmd
            ) != job.build_raw)
          $fatal(1, "job %0d build command fields", job.id);
        job.cmd_build = 1'b1;
        if (job.err_phase == PHASE_BUILD) schedule_error(job, 1 + $urandom_range(10));
      end else if (col_cmd.kind == KIND_PROBE) begin
        int delay = 3 + $urandom_range(30);
        if (job.cmd_probe || !job.build_done_sent)
          $fatal(1, "job %0d probe command before the build stream was done", job.id);
        if (col_cmd.rows != job.probe_rows || col_cmd.row_base != job.probe_base || chunk_raw_of(
                col_cmd
            ) != job.probe_raw)
          $fatal(1, "job %0d probe command fields", job.id);
        job.cmd_probe = 1'b1;
        done_q.push_back('{due: cycle + delay, tag: job.tag, to_ht: 1'b0, kind: KIND_PROBE,
                         job: job});
        if (job.err_phase == PHASE_PROBE) schedule_error(job, 1 + $urandom_range(10));
        else
          done_q.push_back('{due: cycle + delay + 1 + $urandom_range(20), tag: job.tag,
                           to_ht: 1'b1, kind: KIND_PROBE, job: job});
      end else begin
        $fatal(1, "column command kind %0d", col_cmd.kind);
      end
    end

    for (int slot = 0; slot < SLOTS; slot++) begin
      tb_job job = active_job[slot];
      if (scan_start[slot]) begin
        if (job == null || !job.outer() || !job.probe_done_sent || job.scan_started)
          $fatal(1, "slot %0d scan start out of place", slot);
        job.scan_started = 1'b1;
        if (job.err_phase == PHASE_SCAN) schedule_error(job, 1 + $urandom_range(10));
        else
          done_q.push_back('{due: cycle + 2 + $urandom_range(30), tag: job.tag, to_ht: 1'b1,
                           kind: KIND_SCAN, job: job});
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // result writer
  // ---------------------------------------------------------------------------

  task automatic step_result_writer();
    flush_done = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      tb_job job = active_job[slot];
      if (flush[slot]) begin
        if (job == null || !job.outputs_done() || job.flush_seen)
          $fatal(1, "slot %0d flush out of place", slot);
        job.flush_seen = 1'b1;
        if (job.err_phase == PHASE_FLUSH && !job.late_error) begin
          schedule_error(job, 1 + $urandom_range(10));
        end else begin
          flush_due[slot] = cycle + 1 + $urandom_range(20);
          // an overflow error may trail the flush done by up to three cycles
          if (job.err_phase == PHASE_FLUSH)
            schedule_error(job, flush_due[slot] - cycle + 1 + $urandom_range(2));
        end
      end
      // the flush writes the last partial beats, so rows move with its done
      if (flush_due[slot] >= 0 && flush_due[slot] <= cycle) begin
        flush_due[slot]  = -1;
        flush_done[slot] = 1'b1;
        if (job != null) job.flush_done_seen = 1'b1;
        if (job != null && !job.killed) rows_cnt[slot] = rows_cnt[slot] + 64'($urandom_range(7));
      end
      if (job != null && job.cmd_build && !job.outputs_done() && !job.killed && chance(30))
        rows_cnt[slot] = rows_cnt[slot] + 64'($urandom_range(4));
      rows_written[slot] = rows_cnt[slot];
    end
  endtask

  // ---------------------------------------------------------------------------
  // error sources
  // ---------------------------------------------------------------------------

  task automatic step_errors();
    for (int source = 0; source < 4; source++) begin
      int pick = -1;
      errors[source] = '0;
      foreach (err_q[source][entry]) begin
        if (err_q[source][entry].due <= cycle &&
            (pick < 0 || err_q[source][entry].due < err_q[source][pick].due))
          pick = entry;
      end
      if (pick >= 0) begin
        err_event_t event_now = err_q[source][pick];
        tb_job job = event_now.job;
        err_q[source].delete(pick);
        // An abort already decided the job, so the error is not raised.
        if (job == null || (!job.aborted && !job.ended && !job.killed)) begin
          errors[source].valid  = 1'b1;
          errors[source].tag    = event_now.tag;
          errors[source].status = event_now.status;
          if (job != null && !job.err_injected) begin
            job.err_injected = 1'b1;
            job.exp_status   = event_now.status;
            // a later error from another source and one for a dead epoch change nothing
            err_q[(source+1)%4].push_back('{due: cycle + 1 + $urandom_range(4), tag: job.tag,
                                          status: ST_OUT_OVERFLOW, job: null});
            err_q[(source+2)%4].push_back(
                '{due: cycle + $urandom_range(4),
                tag: '{slot: job.tag.slot, epoch: job.tag.epoch - 1'b1}, status: ST_NULL_KEY,
                job: null});
            dead_errors++;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // job end controller
  // ---------------------------------------------------------------------------

  // Page reservations are granted after a short random wait; the allocator's
  // own ordering is tested in its unit suite.
  task automatic step_pages();
    resv_grant = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!resv_req[slot]) begin
        resv_wait[slot] = 0;
      end else if (resv_wait[slot] == 0) begin
        resv_wait[slot] = 1 + $urandom_range(6);
      end else if (--resv_wait[slot] == 0) begin
        resv_grant[slot] = 1'b1;
      end
      if (list_free[slot] || run_cmd_valid || merge_cmd_valid)
        $fatal(1, "slot %0d sort step for a join-only model", slot);
      if (part_cmd_valid || read_cmd_valid || part_info_req || log_hold[slot] || bank_bump[slot])
        $fatal(1, "slot %0d partition step for an on-chip join model", slot);
    end
  endtask

  task automatic step_end_controller();
    bank_grant   = '0;
    slot_release = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      tb_job job = active_job[slot];

      if (slot_state[slot].kill) begin
        if (!slot_state[slot].active || slot_state[slot].kill_epoch != slot_state[slot].epoch)
          $fatal(
              1,
              "slot %0d kill for epoch %0d while active %b epoch %0d",
              slot,
              slot_state[slot].kill_epoch,
              slot_state[slot].active,
              slot_state[slot].epoch
          );
        if (job != null && !job.killed) begin
          job.killed = 1'b1;
          kills_seen++;
        end
      end

      // banks
      if (bank_req[slot]) begin
        if (job == null || !job.runs)
          $fatal(1, "slot %0d bank request without a running job", slot);
        if (!job.bank_seen) begin
          job.bank_seen = 1'b1;
          if (int'(bank_log2[slot]) != expected_group_log2(job.build_rows, BANKS))
            $fatal(
                1,
                "job %0d bank group log2 %0d for %0d rows",
                job.id,
                bank_log2[slot],
                job.build_rows
            );
          if (job.err_phase == PHASE_BANKS) schedule_error(job, 1 + $urandom_range(10));
          else bank_due[slot] = cycle + 1 + $urandom_range(12);
        end
        if (bank_due[slot] >= 0 && bank_due[slot] <= cycle) begin
          bank_due[slot]   = -1;
          bank_grant[slot] = 1'b1;
          job.bank_granted = 1'b1;
          // a group reads swept two cycles after its grant, or after a
          // whole sweep when the bump wraps it
          swept_due[slot]  = cycle + (chance(20) ? 258 : 2);
        end
      end
      bank_swept[slot] = job != null && job.bank_granted && cycle >= swept_due[slot];

      // end handshake at the coming edge
      end_ready[slot] = !end_block && chance(ready_pct);
      if (end_valid[slot] && end_ready[slot]) check_end(slot);

      if (release_due[slot] >= 0 && release_due[slot] <= cycle) begin
        release_due[slot]  = -1;
        slot_release[slot] = 1'b1;
        rows_cnt[slot]     = '0;
        flush_due[slot]    = -1;
        bank_due[slot]     = -1;
        active_job[slot]   = null;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // slot quiet
  // ---------------------------------------------------------------------------

  // The slot reports quiet once the job has flushed or been killed, its
  // memory traffic has drained and every error of its tag has been raised in
  // an earlier cycle. Bursts started before a kill may still add rows until
  // then. Before its end a running job sees quiet at random.
  function automatic bit error_owed(job_tag_t tag);
    for (int source = 0; source < 4; source++) begin
      foreach (err_q[source][entry]) if (err_q[source][entry].tag == tag) return 1'b1;
      if (errors[source].valid && errors[source].tag == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic step_quiet();
    for (int slot = 0; slot < SLOTS; slot++) begin
      tb_job job = active_job[slot];
      if (job == null || job.ended) begin
        slot_quiet[slot] = 1'b1;
      end else if (!job.killed && !job.flush_done_seen) begin
        slot_quiet[slot] = chance(30);
      end else begin
        if (!job.quiet_started) begin
          job.quiet_started = 1'b1;
          job.quiet_hold    = $urandom_range(12);
          job.tail_bursts   = (job.killed && job.cmd_build) ? $urandom_range(3) : 0;
        end
        if (job.tail_bursts > 0 && chance(40)) begin
          rows_cnt[slot]     = rows_cnt[slot] + 64'(1 + $urandom_range(7));
          rows_written[slot] = rows_cnt[slot];
          job.tail_bursts--;
        end
        if (job.quiet_hold > 0) job.quiet_hold--;
        slot_quiet[slot] = job.quiet_hold == 0 && job.tail_bursts == 0 && !error_owed(job.tag);
        if (slot_quiet[slot]) job.quiet_seen = 1'b1;
      end
    end
  endtask

  task automatic check_end(int slot);
    tb_job  job = active_job[slot];
    cpl_t   entry = end_cpl[slot];
    longint rows_expected;
    if (job == null) $fatal(1, "slot %0d end with no committed job", slot);
    if (job.ended || release_due[slot] >= 0) $fatal(1, "slot %0d ended twice", slot);
    if (int'(entry.ctx) != job.ctx || entry.cookie != 32'(job.cookie) ||
        entry.index != ring_idx_t'(job.index))
      $fatal(
          1,
          "slot %0d completion names ctx %0d cookie %0d, job %0d has ctx %0d cookie %0d",
          slot,
          entry.ctx,
          entry.cookie,
          job.id,
          job.ctx,
          job.cookie
      );
    if (entry.status != job.exp_status)
      $fatal(
          1,
          "job %0d (kind %0d) ended with status %0d, expected %0d",
          job.id,
          job.kind,
          entry.status,
          job.exp_status
      );
    rows_expected = job.cmd_build ? rows_cnt[slot] : 0;
    if (!job.quiet_seen) $fatal(1, "job %0d ended before its slot was quiet", job.id);
    if (entry.rows != rows_expected)
      $fatal(1, "job %0d reported %0d rows, expected %0d", job.id, entry.rows, rows_expected);
    if (slot_state[slot].kill != (entry.status != ST_OK))
      $fatal(
          1,
          "job %0d ended with status %0d and kill %b",
          job.id,
          entry.status,
          slot_state[slot].kill
      );
    if (expect_q[job.ctx].size() == 0 || expect_q[job.ctx][0] != job)
      $fatal(1, "job %0d of ctx %0d completed out of ring order", job.id, job.ctx);
    void'(expect_q[job.ctx].pop_front());
    job.ended = 1'b1;
    completions++;
    release_due[slot] = cycle + 2 + $urandom_range(10);
  endtask

  // ---------------------------------------------------------------------------
  // cycle loop
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (!rst_n) begin
      // outputs are registers, so they drop after the first edge in reset
      if (reset_cycles > 1 && (fetch_valid || rd_req_valid || col_cmd_valid || end_valid != '0 ||
                        win_wr_valid || bank_req != '0 || scan_start != '0 || flush != '0))
        $fatal(1, "valid output during reset");
    end else if (models_on) begin
      observe_grant();
      for (int slot = 0; slot < SLOTS; slot++) observe_commit(slot);
      step_fetch();
      step_reads();
      step_columns();
      step_result_writer();
      step_errors();
      step_pages();
      step_end_controller();
      step_quiet();
    end
  end

  // ===========================================================================
  // Weighted round robin on its own
  // ===========================================================================

  logic [        CTXS-1:0] wrr_eligible;
  logic [             3:0] wrr_weight   [CTXS];
  logic                    wrr_take;
  logic                    wrr_valid;
  logic [$clog2(CTXS)-1:0] wrr_idx;

  mhj_sched_wrr #(
      .BUILD(BUILD)
  ) u_wrr (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_eligible(wrr_eligible),
      .i_weight  (wrr_weight),
      .i_take    (wrr_take),
      .o_valid   (wrr_valid),
      .o_idx     (wrr_idx)
  );

  // reference: a turn lasts up to the weight latched at its first grant
  task automatic test_wrr_unit();
    int holder = -1;
    int used = 0;
    int limit = 0;
    int pointer = 0;
    int grants[CTXS];
    int waited[CTXS];
    int worst = 0;
    int bound;
    foreach (grants[ctx]) begin
      grants[ctx] = 0;
      waited[ctx] = 0;
    end
    bound = 0;
    for (int phase = 0; phase < 2; phase++) begin
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        wrr_weight[ctx] = (phase == 0) ? 4'(1 << (ctx % 4)) : 4'($urandom_range(15));
        grants[ctx] = 0;
      end
      for (int step = 0; step < 30000; step++) begin
        int pick;
        bit keep;
        @(negedge clk);
        wrr_eligible = (phase == 0) ? '1 : CTXS'({$urandom, $urandom} & {$urandom, $urandom});
        if (phase == 1 && step % 5000 == 2500)
          for (int ctx = 0; ctx < CTXS; ctx++) wrr_weight[ctx] = 4'($urandom_range(15));
        wrr_take = (phase == 0) || chance(70);
        keep = holder >= 0 && wrr_eligible[holder] && used < limit;
        pick = -1;
        if (keep) pick = holder;
        else begin
          for (int offset = 0; offset < CTXS; offset++) begin
            int ctx = (pointer + offset) % CTXS;
            if (pick < 0 && wrr_eligible[ctx]) pick = ctx;
          end
        end
        wrr_take = wrr_take && (pick >= 0);
        #1;
        if (wrr_valid != (pick >= 0) || (pick >= 0 && int'(wrr_idx) != pick))
          $fatal(1, "wrr picked %0d (valid %b), reference %0d", wrr_idx, wrr_valid, pick);
        if (wrr_take) begin
          grants[pick]++;
          for (int ctx = 0; ctx < CTXS; ctx++) begin
            if (ctx == pick || !wrr_eligible[ctx]) waited[ctx] = 0;
            else waited[ctx]++;
            if (waited[ctx] > worst) worst = waited[ctx];
          end
          if (keep) used++;
          else begin
            holder  = pick;
            used    = 1;
            limit   = (wrr_weight[pick] == 0) ? 1 : int'(wrr_weight[pick]);
            pointer = (pick + 1) % CTXS;
          end
        end
      end
      if (phase == 0) begin
        // every context always eligible: shares follow the weights exactly
        int total_weight = 0;
        int total_grants = 0;
        for (int ctx = 0; ctx < CTXS; ctx++) begin
          total_weight += int'(wrr_weight[ctx]);
          total_grants += grants[ctx];
        end
        for (int ctx = 0; ctx < CTXS; ctx++) begin
          int expected = total_grants * int'(wrr_weight[ctx]) / total_weight;
          if (grants[ctx] < expected - 8 || grants[ctx] > expected + 8)
            $fatal(
                1,
                "ctx %0d weight %0d got %0d of %0d grants, expected %0d",
                ctx,
                wrr_weight[ctx],
                grants[ctx],
                total_grants,
                expected
            );
        end
        $display("wrr shares: weights 1,2,4,8 repeated, grants %0d %0d %0d %0d of %0d", grants[0],
                 grants[1], grants[2], grants[3], total_grants);
      end
    end
    bound = (CTXS - 1) * MAX_WEIGHT;
    if (worst > bound) $fatal(1, "a context waited %0d grants, bound %0d", worst, bound);
    $display("wrr grant bound: worst wait %0d grants, bound %0d", worst, bound);
    wrr_take = 1'b0;
  endtask

  // A weight written during a turn neither cuts the turn short nor lengthens
  // it, and it applies from the context's next turn. Context 0 shares with
  // context 1 at weight 1. The weight input stands for the WEIGHT register, so
  // a change made before a grant's edge is a write accepted in an earlier
  // cycle, and one made after the edge is a write accepted in the grant's own
  // cycle. Turn 0 starts at weight 5 and drops to 1 after two grants. Turn 2
  // starts at 3 and rises to 9 right after its first grant. Turn 4 gets
  // weight 2 just before its first grant.
  task automatic test_wrr_weight_turn();
    int expected[5] = '{5, 1, 3, 9, 2};
    int runs    [$];
    int current;
    int length;
    current = -1;
    length  = 0;
    for (int ctx = 0; ctx < CTXS; ctx++) wrr_weight[ctx] = 4'd1;
    wrr_weight[0] = 4'd5;
    wrr_eligible  = '0;
    wrr_eligible[0] = 1'b1;
    wrr_eligible[1] = 1'b1;
    for (int step = 0; step < 200 && runs.size() < 5; step++) begin
      int pick;
      @(negedge clk);
      #1;
      if (!wrr_valid) $fatal(1, "wrr offers no grant with two contexts eligible");
      pick = int'(wrr_idx);
      if (pick > 1) $fatal(1, "wrr picked context %0d, which is not eligible", pick);
      if (pick == current) begin
        length++;
      end else begin
        if (current == 0) runs.push_back(length);
        current = pick;
        length  = 1;
      end

      // The grant seen here is taken at the next edge, after "length - 1"
      // grants of the turn.
      if (pick == 0 && runs.size() == 0 && length == 3) wrr_weight[0] = 4'd1;
      if (pick == 1 && runs.size() == 2) wrr_weight[0] = 4'd3;
      if (pick == 0 && runs.size() == 2 && length == 2) wrr_weight[0] = 4'd9;
      if (pick == 0 && runs.size() == 4 && length == 1) wrr_weight[0] = 4'd2;
      wrr_take = 1'b1;
    end
    @(negedge clk);
    wrr_take = 1'b0;
    if (runs.size() != 5) $fatal(1, "only %0d turns of context 0 seen", runs.size());
    foreach (runs[turn]) begin
      if (runs[turn] != expected[turn])
        $fatal(1, "turn %0d of context 0 had %0d grants, expected %0d", turn, runs[turn],
               expected[turn]);
    end
    $display("wrr_weight_turn: context 0 turns of %0d %0d %0d %0d %0d grants", runs[0], runs[1],
             runs[2], runs[3], runs[4]);
  endtask

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================

  task automatic start(int pct);
    ready_pct = pct;
    models_on = 1'b1;
  endtask

  function automatic bit all_done();
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      foreach (expect_q[ctx][entry]) if (expect_q[ctx][entry].fetched || enabled[ctx]) return 1'b0;
    end
    for (int slot = 0; slot < SLOTS; slot++)
    if (slot_active[slot] || slot_shadow[slot]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_all_done(int limit);
    int start_cycle = cycle;
    while (!all_done()) begin
      tick();
      if (cycle - start_cycle > limit) begin
        for (int ctx = 0; ctx < CTXS; ctx++)
        if (expect_q[ctx].size() != 0)
          $display(
              "ctx %0d: %0d completions outstanding, first job %0d fetched %b",
              ctx,
              expect_q[ctx].size(),
              expect_q[ctx][0].id,
              expect_q[ctx][0].fetched
          );
        $fatal(1, "jobs did not finish within %0d cycles", limit);
      end
    end
  endtask

  task automatic wait_active(tb_job job, int limit = 5000);
    int start_cycle = cycle;
    while (!job.committed) begin
      tick();
      if (cycle - start_cycle > limit) $fatal(1, "job %0d never committed", job.id);
    end
  endtask

  task automatic wait_fetched(tb_job job, int limit = 5000);
    int start_cycle = cycle;
    while (!job.fetched) begin
      tick();
      if (cycle - start_cycle > limit) $fatal(1, "job %0d never fetched", job.id);
    end
  endtask

  // Abort as the host interface raises it. The active job keeps its end if
  // it has already presented it or is ending with an error.
  task automatic abort_ctx(int ctx);
    ctx_abort[ctx]   = 1'b1;
    enabled[ctx]     = 1'b0;
    abort_cycle[ctx] = cycle;
    for (int slot = 0; slot < SLOTS; slot++) begin
      job_tag_t tag;
      tag.slot  = slot_t'(slot);
      tag.epoch = slot_state[slot].epoch;
      if (slot_state[slot].active && job_by_tag.exists(tag_key(tag))) begin
        tb_job job = job_by_tag[tag_key(tag)];
        if (job.ctx == ctx && !job.ended && !end_valid[slot] && !slot_state[slot].kill) begin
          job.aborted     = 1'b1;
          job.abort_cycle = cycle;
          job.exp_status  = ST_ABORTED;
        end
      end
    end
    for (int entry = 0; entry < ring_head[ctx]; entry++) begin
      tb_job job = ring[ctx][entry];
      if (job.fetched && !job.committed && !job.ended && job.kind != JOB_DESC_ERR &&
          !job.aborted) begin
        job.shadow_aborted = 1'b1;
        job.abort_cycle    = cycle;
        job.exp_status     = ST_ABORTED;
        job.runs           = 1'b0;
      end
    end
    tick();
    ctx_abort[ctx] = 1'b0;
  endtask

  task automatic enable_ctx(int ctx);
    enabled[ctx] = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Three slots are filled by held jobs, so contexts 0 to 3 meet only in the
  // last slot, where each turn is a run of grants as long as the weight.
  task automatic test_wrr_shares();
    tb_job held[$];
    int    weights[4] = '{1, 2, 4, 8};
    int    first;
    int    runs_checked = 0;
    int    counts[4] = '{0, 0, 0, 0};
    start(100);
    for (int ctx = 4; ctx < 11; ctx++) begin
      tb_job job = make_job(ctx, JOB_NORMAL);
      job.hold_build = 1'b1;
      enable_ctx(ctx);
      submit(job);
      if (ctx < 8) wait_active(job);
      else wait_fetched(job);
      held.push_back(job);
    end
    // the job in the fourth slot ends
    held[3].hold_release = 1'b1;
    while (!held[3].ended) tick();
    tick(20);
    for (int ctx = 0; ctx < 4; ctx++) begin
      ctx_weight[ctx] = 4'(weights[ctx]);
      enable_ctx(ctx);
    end
    first = grant_log.size();
    for (int ctx = 0; ctx < 4; ctx++) submit_new(ctx, JOB_NORMAL, 14 * weights[ctx]);
    while (grant_log.size() - first < 181) tick();

    // runs between the first and the last are exactly one weight long
    begin
      int run_ctx = grant_log[first];
      int run_len = 0;
      bit first_run = 1'b1;
      for (int entry = first; entry < first + 181; entry++) begin
        int ctx = grant_log[entry];
        if (ctx > 3) $fatal(1, "held context %0d granted again", ctx);
        if (entry >= first + 1) counts[ctx]++;
        if (ctx == run_ctx) run_len++;
        else begin
          if (!first_run) begin
            if (run_len != weights[run_ctx])
              $fatal(
                  1,
                  "ctx %0d weight %0d had a run of %0d grants",
                  run_ctx,
                  weights[run_ctx],
                  run_len
              );
            if (ctx != (run_ctx + 1) % 4) $fatal(1, "turn passed from %0d to %0d", run_ctx, ctx);
            runs_checked++;
          end
          first_run = 1'b0;
          run_ctx   = ctx;
          run_len   = 1;
        end
      end
    end
    $display("wrr_shares: grants %0d %0d %0d %0d for weights 1 2 4 8, %0d runs checked", counts[0],
             counts[1], counts[2], counts[3], runs_checked);
    for (int ctx = 0; ctx < 4; ctx++) begin
      if (counts[ctx] < 12 * weights[ctx] - 8 || counts[ctx] > 12 * weights[ctx] + 8)
        $fatal(1, "ctx %0d share %0d of 180 for weight %0d", ctx, counts[ctx], weights[ctx]);
    end
    for (int index = 0; index < held.size(); index++) held[index].hold_release = 1'b1;
    wait_all_done(60000);
  endtask

  // One context streams jobs back to back, each shadow committing at the
  // previous job's end, while its window moves between grants.
  task automatic test_back_to_back();
    int ctx = 5 % CTXS;
    start(70);
    enable_ctx(ctx);
    for (int job_index = 0; job_index < 40; job_index++)
      submit(make_job(ctx, JOB_NORMAL, job_index % 6));
    for (int step = 0; step < 20; step++) begin
      window_t win = home_window(ctx);
      tick(50 + $urandom_range(100));
      win.size = page_t'(256 + $urandom_range(256));
      set_window(ctx, win);
    end
    wait_all_done(60000);
    if (grants_by_ctx[ctx] != 40) $fatal(1, "%0d grants for 40 jobs", grants_by_ctx[ctx]);
    $display("back_to_back: 40 jobs of one context completed in order");
  endtask

  // Context 7's next job loads into the shadow of the slot where context 3
  // runs, then context 3 is aborted while context 7's reads are outstanding.
  task automatic test_shadow_tag();
    tb_job runner[4];
    tb_job waiter[2];
    tb_job guest;
    int    slot;
    window_t moved;
    start(80);
    for (int index = 0; index < 4; index++) begin
      int ctx = (index == 2) ? 3 : index + 8;
      runner[index] = make_job(ctx, JOB_NORMAL);
      runner[index].hold_build = 1'b1;
      enable_ctx(ctx);
      submit(runner[index]);
      wait_active(runner[index]);
    end
    for (int index = 0; index < 2; index++) begin
      waiter[index] = make_job(12 + index, JOB_NORMAL);
      waiter[index].hold_build = 1'b1;
      enable_ctx(12 + index);
      submit(waiter[index]);
      wait_fetched(waiter[index]);
    end
    slot = int'(runner[2].tag.slot);
    guest = make_job(7, JOB_NORMAL);
    guest.read_latency = 300;
    enable_ctx(7);
    submit(guest);
    wait_fetched(guest);
    if (int'(guest.tag.slot) != slot)
      $fatal(1, "ctx 7 went to slot %0d, expected %0d", guest.tag.slot, slot);
    if (guest.tag.epoch != runner[2].tag.epoch + 1'b1)
      $fatal(1, "shadow epoch %0d behind active epoch %0d", guest.tag.epoch, runner[2].tag.epoch);
    if (copy_ctx[slot][guest.tag.epoch[0]] != 7 || copy_ctx[slot][runner[2].tag.epoch[0]] != 3)
      $fatal(1, "window copies of slot %0d are not ctx 3 and ctx 7", slot);

    // a live window change after the grant leaves the copy alone
    moved = home_window(7);
    moved.base = moved.base + 64;
    set_window(7, moved);
    while (guest.reads_accepted == 0) tick();
    abort_ctx(3);
    while (!runner[2].ended) tick();
    if (guest.reads_done == guest.reads_accepted) $fatal(1, "no read of ctx 7 was outstanding");
    wait_active(guest);
    for (int index = 0; index < 4; index++) runner[index].hold_release = 1'b1;
    for (int index = 0; index < 2; index++) waiter[index].hold_release = 1'b1;
    wait_all_done(20000);
    if (runner[2].exp_status != ST_ABORTED || guest.exp_status != ST_OK)
      $fatal(1, "statuses %0d and %0d", runner[2].exp_status, guest.exp_status);
    $display("shadow_tag: ctx 7 loaded under tag %0d/%0d beside ctx 3 at %0d/%0d", slot,
             guest.tag.epoch, slot, runner[2].tag.epoch);
  endtask

  // Doorbells land at every offset from the previous job's grant and commit.
  task automatic test_doorbell_race();
    start(100);
    ctx_weight[2] = 4'd3;
    enable_ctx(2);
    enable_ctx(9 % CTXS);
    submit_new(9 % CTXS, JOB_NORMAL, 30);
    for (int offset = 0; offset < 48; offset++) begin
      tb_job job = make_job(2, JOB_NORMAL);
      int grants = grants_by_ctx[2];
      submit(job);
      if (offset % 2 == 0) begin
        while (grants_by_ctx[2] == grants) tick();
        tick(offset / 2);
      end else begin
        wait_active(job);
        tick(offset / 2);
      end
      submit(make_job(2, JOB_NORMAL));
    end
    wait_all_done(60000);
    $display("doorbell_race: %0d jobs of ctx 2 completed, no doorbell lost", grants_by_ctx[2]);
  endtask

  // Quotas around the chain-log bound B / 128 + 1: a job one page over ends
  // ST_QUOTA at commit, a job exactly at its quota runs.
  task automatic test_quota();
    start(70);
    for (int ctx = 0; ctx < 4; ctx++) enable_ctx(ctx);
    for (int round = 0; round < 24; round++) begin
      int ctx = round % 4;
      int rows = 128 * $urandom_range(60) + $urandom_range(127);
      tb_job job;
      ctx_quota[ctx] = 16'(rows / 128 + 1 - (round % 3 == 0 ? 1 : 0));
      job = make_job(ctx, JOB_NORMAL);
      job.build_rows = row_t'(rows);
      put_u32(job.desc_raw, 'h28, job.build_rows);
      if (round % 3 == 0) begin
        job.runs       = 1'b0;
        job.exp_status = ST_QUOTA;
      end else begin
        job.runs       = 1'b1;
        job.exp_status = ST_OK;
      end
      submit(job);
      wait_all_done(60000);
    end
    $display("quota: %0d completions", completions);
  endtask

  task automatic test_plan_invalid();
    start(70);
    for (int ctx = 0; ctx < 4; ctx++) enable_ctx(ctx);
    for (int rule = 0; rule < 22; rule++) begin
      tb_job job = make_job(rule % 4, JOB_INVALID);
      invalid_plan(job, rule);
      submit(job);
      submit(make_job(rule % 4, JOB_PART_OVERSIZE));
      submit(make_job(rule % 4, JOB_NORMAL));
    end
    wait_all_done(60000);
    $display("plan_invalid: %0d completions, %0d column commands", completions, col_cmds);
  endtask

  task automatic test_errors();
    int faults = 0;
    start(70);
    for (int ctx = 0; ctx < 8 && ctx < CTXS; ctx++) begin
      enable_ctx(ctx);
      for (int job_index = 0; job_index < 12; job_index++) begin
        case ($urandom_range(
            5
        ))
          0, 1, 2: submit_new(ctx, JOB_RUN_ERR);
          3:       submit_new(ctx, JOB_RD_ERR);
          4:       submit_new(ctx, JOB_DESC_ERR);
          default: submit_new(ctx, JOB_NORMAL);
        endcase
      end
    end
    // faulted contexts are enabled again, as the host would after a ring fault
    for (int step = 0; step < 400; step++) begin
      tick(50);
      for (int ctx = 0; ctx < 8 && ctx < CTXS; ctx++) begin
        if (!enabled[ctx] && ring_pending[ctx] > 0 && !ctx_busy[ctx]) begin
          enable_ctx(ctx);
          faults++;
        end
      end
      if (all_done()) break;
    end
    wait_all_done(60000);
    if (kills_seen == 0 || faults == 0) $fatal(1, "%0d kills, %0d faults", kills_seen, faults);
    $display("errors: %0d completions, %0d kills, %0d ring faults, %0d ignored errors",
             completions, kills_seen, faults, dead_errors);
  endtask

  task automatic test_abort();
    start(70);
    for (int round = 0; round < 12; round++) begin
      tb_job first_job;
      tb_job second_job;
      tb_job behind;
      int    ctx = round % 4;

      // active and shadow of one context
      first_job = make_job(ctx, JOB_NORMAL);
      second_job = make_job(ctx, JOB_NORMAL);
      first_job.hold_build = 1'b1;
      second_job.read_latency = (round % 2 == 0) ? 200 : 0;
      enable_ctx(ctx);
      submit(first_job);
      submit(second_job);
      wait_active(first_job);
      wait_fetched(second_job);
      tick($urandom_range(40));
      abort_ctx(ctx);
      wait_all_done(20000);
      if (first_job.exp_status != ST_ABORTED || second_job.exp_status != ST_ABORTED)
        $fatal(1, "round %0d statuses %0d %0d", round, first_job.exp_status, second_job.exp_status);

      // a shadow waiting behind another context's job
      for (int fill = 0; fill < SLOTS; fill++) begin
        tb_job filler = make_job(8 + fill, JOB_NORMAL);
        filler.hold_build = 1'b1;
        enable_ctx(8 + fill);
        submit(filler);
        wait_active(filler);
      end
      behind = make_job(12 + ctx, JOB_NORMAL);
      behind.read_latency = (round % 3 == 0) ? 100 : 0;
      enable_ctx(12 + ctx);
      submit(behind);
      wait_fetched(behind);
      tick($urandom_range(30));
      abort_ctx(12 + ctx);
      tick(100);
      if (behind.ended) $fatal(1, "shadow ended before the job it waits behind");
      for (int slot = 0; slot < SLOTS; slot++)
      if (active_job[slot] != null) active_job[slot].hold_release = 1'b1;
      wait_all_done(20000);
      if (behind.exp_status != ST_ABORTED) $fatal(1, "job behind another context not aborted");

      // abort against a presented end: the end wins
      first_job = make_job(ctx, JOB_NORMAL);
      enable_ctx(ctx);
      submit(first_job);
      end_block = 1'b1;
      while (!end_valid[int'(first_job.tag.slot)] || !first_job.committed) tick();
      abort_ctx(ctx);
      tick(5);
      end_block = 1'b0;
      wait_all_done(20000);
      if (first_job.exp_status != ST_OK) $fatal(1, "abort overrode a presented end");
    end
    $display("abort: %0d completions, %0d kills", completions, kills_seen);
  endtask

  task automatic random_traffic(int cycles, bit with_reset);
    int start_cycle = cycle;
    start(60);
    read_latency_max = 20;
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      ctx_weight[ctx] = 4'($urandom_range(15));
      enable_ctx(ctx);
    end
    while (cycle - start_cycle < cycles) begin
      int ctx = $urandom_range(CTXS - 1);
      tick(1 + $urandom_range(20));
      if (ring_pending[ctx] < 3) begin
        case ($urandom_range(
            9
        ))
          0:       submit_new(ctx, JOB_RUN_ERR);
          1:       submit_new(ctx, JOB_RD_ERR);
          2:       submit_new(ctx, JOB_INVALID);
          3:       submit_new(ctx, JOB_PART_OVERSIZE);
          4:       if (chance(30)) submit_new(ctx, JOB_DESC_ERR);
          default: submit_new(ctx, JOB_NORMAL);
        endcase
      end
      if (chance(3)) abort_ctx($urandom_range(CTXS - 1));
      if (chance(5)) begin
        window_t win = home_window(ctx);
        win.size = page_t'(256 + $urandom_range(100));
        set_window(ctx, win);
      end
      if (chance(5)) ctx_weight[ctx] = 4'($urandom_range(15));
      for (int other = 0; other < CTXS; other++)
      if (!enabled[other] && !ctx_busy[other] && chance(20)) enable_ctx(other);
      ready_pct = 30 + 10 * ((cycle / 2000) % 8);

      if (with_reset && cycle - start_cycle > cycles / 2 && !reset_done) begin
        reset_done = 1'b1;
        apply_reset();
      end
    end
    for (int ctx = 0; ctx < CTXS; ctx++) if (!ctx_busy[ctx]) enable_ctx(ctx);
    ready_pct = 80;
    begin
      int drain_start = cycle;
      while (!all_done()) begin
        tick(10);
        for (int ctx = 0; ctx < CTXS; ctx++) if (!enabled[ctx] && !ctx_busy[ctx]) enable_ctx(ctx);
        if (cycle - drain_start > 60000) wait_all_done(0);
      end
    end
    if (completions < 100 || kills_seen == 0)
      $fatal(1, "%0d completions, %0d kills", completions, kills_seen);
    $display("random: %0d completions, %0d kills, %0d column commands", completions, kills_seen,
             col_cmds);
  endtask

  // lone sequencer for the pass-order test
  logic seq_start = 1'b0;
  logic seq_done;

  tb_mhj_sched_seq_pass #(
      .BUILD(BUILD)
  ) u_seq_pass (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(seq_start),
      .o_done (seq_done)
  );

  bit reset_done = 1'b0;

  // Everything in flight is lost with the reset, as the host interface's
  // rings are reset with the engine.
  task automatic apply_reset();
    rst_n = 1'b0;
    tick(6);
    models_reset();
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      expect_q[ctx].delete();
      ring_head[ctx]    = ring[ctx].size();
      ring_pending[ctx] = 0;
    end
    grant_log.delete();
    rst_n = 1'b1;
    // a doorbell in the first cycle after the reset
    submit_new(0, JOB_NORMAL, 2);
    enable_ctx(0);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    next_job_id      = 0;
    next_cookie      = 1;
    completions      = 0;
    col_cmds         = 0;
    kills_seen       = 0;
    dead_errors      = 0;
    end_block        = 1'b0;
    models_on        = 1'b0;
    read_latency_max = 12;
    ready_pct        = 100;
    wrr_eligible     = '0;
    wrr_take         = 1'b0;
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      ring_head[ctx]     = 0;
      ring_pending[ctx]  = 0;
      enabled[ctx]       = 1'b0;
      abort_cycle[ctx]   = -1;
      jobs_in_ctx[ctx]   = 0;
      grants_by_ctx[ctx] = 0;
      ctx_weight[ctx]    = 4'd1;
      ctx_quota[ctx]     = 16'(100 * ctx + 72);
      ctx_win[ctx]       = home_window(ctx);
      wrr_weight[ctx]    = 4'd1;
    end
    ctx_abort = '0;
    models_reset();
    tick(4);
    rst_n = 1'b1;
    tick(2);

    case (test_name)
      "wrr_unit":      test_wrr_unit();
      "wrr_shares":    test_wrr_shares();
      "wrr_weight_turn": test_wrr_weight_turn();
      "back_to_back":  test_back_to_back();
      "shadow_tag":    test_shadow_tag();
      "doorbell_race": test_doorbell_race();
      "plan_invalid":  test_plan_invalid();
      "quota":         test_quota();
      "errors":        test_errors();
      "abort":         test_abort();
      "seq_merge_first": begin
        seq_start = 1'b1;
        wait (seq_done);
      end
      "random":        random_traffic(60000, 1'b0);
      "reset":         random_traffic(30000, 1'b1);
      default:         $fatal(1, "unknown test %s", test_name);
    endcase

    $display("TEST PASSED");
    $finish;
  end

endmodule
