// =============================================================================
// tb_mhj_sched_seq_pass.sv : sort passes through one job sequencer
// =============================================================================

module tb_mhj_sched_seq_pass
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    output logic o_done
);

  localparam int WAYS = merge_ways(BUILD);
  localparam int RUN_RECS = 16;
  localparam int FIRST_RUNS = 3 * WAYS;
  localparam int SECOND_RUNS = 3;
  localparam int ROWS = FIRST_RUNS * RUN_RECS;
  localparam int ROWS_WRITTEN = 4321;
  localparam int STEP_LIMIT = 2000;
  localparam int RUN_DELAY = 5;

  localparam page_idx_t FIRST_LIST = page_idx_t'(17);
  localparam page_idx_t SECOND_LIST = page_idx_t'(42);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic                           loaded;
  job_desc_t                      desc;
  plan_t                          plan;
  logic                           resv_grant;
  logic                           list_free_done;
  logic                           col_take;
  logic                           sort_grant;
  logic                           run_cmd_take;
  logic                           run_done;
  mhj_sort_pkg::run_done_t        run_done_info;
  logic                           merge_cmd_take;
  logic                           merge_done;
  logic                           flush_done;
  logic                           quiet;
  logic                           end_ready;
  logic                           release_slot;

  logic                           commit;
  logic                           active;
  ctx_t                           ctx;
  logic                           kill;
  slot_job_t                      job;
  logic                           resv_req;
  bound_t                         resv_pages;
  logic                           list_free;
  list_t                          list_free_id;
  logic                           bank_req;
  logic                     [2:0] bank_log2;
  logic                           col_req;
  col_cmd_t                       col_cmd;
  logic                           scan_start;
  logic                           sort_req;
  logic                           run_cmd_valid;
  mhj_sort_pkg::run_cmd_t         run_cmd;
  logic                           merge_cmd_valid;
  mhj_sort_pkg::merge_cmd_t       merge_cmd;
  logic                           part_run;
  logic                           flush;
  logic                           end_valid;
  cpl_t                           end_cpl;

  mhj_sched_seq #(
      .BUILD(BUILD),
      .SLOT (0)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_loaded          (loaded),
      .i_ld_ctx          (ctx_t'(1)),
      .i_ld_desc         (desc),
      .i_ld_index        (ring_idx_t'(3)),
      .i_ld_plan         (plan),
      .i_ld_plan_ok      (1'b1),
      .i_ld_on_chip      (1'b0),
      .i_ld_bank_log2    (3'd0),
      .i_ld_build_cols   ('0),
      .i_ld_probe_cols   ('0),
      .i_ld_status       (ST_OK),
      .i_ld_cancelled    (1'b0),
      .i_ld_quota        ('1),
      .i_scratch_pages   (page_cnt_t'(scratch_pages(BUILD))),
      .o_commit          (commit),
      .i_epoch           (epoch_t'(9)),
      .o_active          (active),
      .o_ctx             (ctx),
      .o_kill            (kill),
      .o_job             (job),
      .i_abort           (1'b0),
      .i_err_valid       (1'b0),
      .i_err_status      (ST_OK),
      .o_resv_req        (resv_req),
      .o_resv_pages      (resv_pages),
      .i_resv_grant      (resv_grant),
      .o_list_free       (list_free),
      .o_list_free_id    (list_free_id),
      .i_list_free_done  (list_free_done),
      .o_bank_req        (bank_req),
      .o_bank_log2       (bank_log2),
      .i_bank_grant      (1'b0),
      .i_bank_swept      (1'b0),
      .o_col_req         (col_req),
      .o_col_cmd         (col_cmd),
      .i_col_take        (col_take),
      .i_col_done        (1'b0),
      .o_scan_start      (scan_start),
      .i_probe_done      (1'b0),
      .i_scan_done       (1'b0),
      .o_sort_req        (sort_req),
      .i_sort_grant      (sort_grant),
      .o_run_cmd_valid   (run_cmd_valid),
      .o_run_cmd         (run_cmd),
      .i_run_cmd_take    (run_cmd_take),
      .i_run_done        (run_done),
      .i_run_done_info   (run_done_info),
      .o_merge_cmd_valid (merge_cmd_valid),
      .o_merge_cmd       (merge_cmd),
      .i_merge_cmd_take  (merge_cmd_take),
      .i_merge_done      (merge_done),
      .i_part_bound_valid(1'b0),
      .i_part_bound      ('0),
      .i_part_bank_log2  (3'd0),
      .o_part_run        (part_run),
      .i_part_done       (1'b0),
      .i_part_col_req    (1'b0),
      .i_part_col_probe  (1'b0),
      .o_flush           (flush),
      .i_flush_done      (flush_done),
      .i_rows_written    (64'(ROWS_WRITTEN)),
      .o_end_valid       (end_valid),
      .o_end_cpl         (end_cpl),
      .i_end_ready       (end_ready),
      .i_quiet           (quiet),
      .i_release         (release_slot)
  );

  // ===========================================================================
  // Command counts
  // ===========================================================================

  int merge_takes;
  int run_takes;
  int col_takes;
  int list_frees;

  // outputs hold random values before the first reset, so counting starts with the test
  always_ff @(posedge i_clk) begin
    if (!i_start) begin
      merge_takes <= 0;
      run_takes   <= 0;
      col_takes   <= 0;
      list_frees  <= 0;
    end else begin
      if (merge_cmd_take) merge_takes <= merge_takes + 1;
      if (run_cmd_take) run_takes <= run_takes + 1;
      if (col_take) col_takes <= col_takes + 1;
      if (list_free) list_frees <= list_frees + 1;
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic tick(int cycles = 1);
    repeat (cycles) @(posedge i_clk);
    #1;
  endtask

  // poll a level or a one-cycle pulse, once a cycle
  `define SEQ_WAIT(signal, what) \
    begin \
      int steps; \
      steps = 0; \
      while (!(signal)) begin \
        tick(); \
        steps++; \
        if (steps > STEP_LIMIT) $fatal(1, "seq_merge_first: no %s", what); \
      end \
    end

  `define SEQ_PULSE(signal) \
    begin \
      signal = 1'b1; \
      tick(); \
      signal = 1'b0; \
    end

  task automatic finish_pass(int runs, page_idx_t list_page, logic final_pass);
    if (!final_pass) begin
      run_done_info.runs      = 32'(runs);
      run_done_info.list_page = list_page;
      run_done_info.records   = 32'(ROWS);
      run_done                = 1'b1;
    end
    merge_done = 1'b1;
    tick();
    run_done   = 1'b0;
    merge_done = 1'b0;

    `SEQ_WAIT(list_free, "list free");
    if (list_free_id != list_t'(LIST_RUN_EVEN) && merge_takes == 1)
      $fatal(1, "seq_merge_first: first pass frees list %0d", list_free_id);
    if (list_free_id != list_t'(LIST_RUN_ODD) && merge_takes == 2)
      $fatal(1, "seq_merge_first: second pass frees list %0d", list_free_id);
    tick(3);
    `SEQ_PULSE(list_free_done)
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  // The merge command of the first pass is taken several cycles before its
  // run command, as a sort lock with an occupied run register would do.
  initial begin
    o_done                 = 1'b0;
    loaded                 = 1'b0;
    resv_grant             = 1'b0;
    list_free_done         = 1'b0;
    col_take               = 1'b0;
    sort_grant             = 1'b0;
    run_cmd_take           = 1'b0;
    run_done               = 1'b0;
    run_done_info          = '0;
    merge_cmd_take         = 1'b0;
    merge_done             = 1'b0;
    flush_done             = 1'b0;
    quiet                  = 1'b0;
    end_ready              = 1'b0;
    release_slot           = 1'b0;

    desc                   = '0;
    desc.build_rows        = row_t'(ROWS);
    desc.cookie            = 32'h5eed_0001;
    plan                   = '0;
    plan.op                = OP_SORT;
    plan.num_keys          = 3'd1;
    plan.col[0].width_log2 = 2'd2;

    wait (i_start);
    tick();

    // commit and pages
    loaded = 1'b1;
    tick();
    loaded = 1'b0;
    `SEQ_WAIT(resv_req, "page reservation");
    if (resv_pages == '0) $fatal(1, "seq_merge_first: zero page bound");
    tick(2);
    `SEQ_PULSE(resv_grant)

    // run generation
    `SEQ_WAIT(sort_req, "sort lock request");
    sort_grant = 1'b1;
    `SEQ_WAIT(col_req, "column command");
    `SEQ_PULSE(col_take)
    `SEQ_WAIT(run_cmd_valid, "generation 0 run command");
    if (run_cmd.list != list_t'(LIST_RUN_EVEN)) $fatal(1, "seq_merge_first: generation 0 list");
    `SEQ_PULSE(run_cmd_take)
    tick(4);
    run_done_info.runs      = 32'(FIRST_RUNS);
    run_done_info.list_page = FIRST_LIST;
    run_done_info.records   = 32'(ROWS);
    `SEQ_PULSE(run_done)

    // first pass, merge command taken first
    `SEQ_WAIT(merge_cmd_valid, "first merge command");
    if (!run_cmd_valid) $fatal(1, "seq_merge_first: first pass offers no run command");
    if (merge_cmd.runs != 32'(FIRST_RUNS) || merge_cmd.list_page != FIRST_LIST ||
        merge_cmd.final_pass)
      $fatal(1, "seq_merge_first: first merge command %p", merge_cmd);
    `SEQ_PULSE(merge_cmd_take)
    for (int cycle = 0; cycle < RUN_DELAY; cycle++) begin
      if (merge_cmd_valid) $fatal(1, "seq_merge_first: merge command offered again after its take");
      if (!run_cmd_valid) $fatal(1, "seq_merge_first: run command withdrawn before its take");
      tick();
    end
    if (run_cmd.list != list_t'(LIST_RUN_ODD)) $fatal(1, "seq_merge_first: generation 1 list");
    `SEQ_PULSE(run_cmd_take)
    tick(3);
    if (merge_cmd_valid || run_cmd_valid) $fatal(1, "seq_merge_first: command after both takes");
    finish_pass(SECOND_RUNS, SECOND_LIST, 1'b0);

    // final pass, merge command only
    `SEQ_WAIT(merge_cmd_valid, "final merge command");
    if (merge_cmd.runs != 32'(SECOND_RUNS) || merge_cmd.list_page != SECOND_LIST ||
        !merge_cmd.final_pass)
      $fatal(1, "seq_merge_first: final merge command %p", merge_cmd);
    if (run_cmd_valid) $fatal(1, "seq_merge_first: run command in the final pass");
    `SEQ_PULSE(merge_cmd_take)
    tick(3);
    if (merge_cmd_valid) $fatal(1, "seq_merge_first: final merge command offered again");
    finish_pass(0, '0, 1'b1);

    // flush, drain and end
    `SEQ_WAIT(flush, "flush");
    tick(2);
    `SEQ_PULSE(flush_done)
    tick(2);
    quiet = 1'b1;
    `SEQ_WAIT(end_valid, "job end");
    quiet = 1'b0;
    if (end_cpl.status != ST_OK || end_cpl.rows != 64'(ROWS_WRITTEN) ||
        end_cpl.cookie != desc.cookie)
      $fatal(1, "seq_merge_first: completion %p", end_cpl);
    `SEQ_PULSE(end_ready)
    sort_grant = 1'b0;
    tick();
    `SEQ_PULSE(release_slot)
    tick(2);

    if (active) $fatal(1, "seq_merge_first: slot still active after release");
    if (merge_takes != 2 || run_takes != 2 || col_takes != 1 || list_frees != 2)
      $fatal(
          1,
          "seq_merge_first: %0d merge, %0d run, %0d column commands, %0d list frees",
          merge_takes,
          run_takes,
          col_takes,
          list_frees
      );
    $display("seq_merge_first: two passes, merge command taken %0d cycles before the run command",
             RUN_DELAY + 1);
    o_done = 1'b1;
  end

endmodule

`undef SEQ_WAIT
`undef SEQ_PULSE
