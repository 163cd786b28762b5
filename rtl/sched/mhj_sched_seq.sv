// =============================================================================
// mhj_sched_seq.sv : job sequencer of one plan slot
// =============================================================================

module mhj_sched_seq #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    parameter int SLOT = 0
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // loaded shadow
    input  logic                                         i_loaded,
    input  mhj_pkg::ctx_t                                i_ld_ctx,
    /* verilator lint_off UNUSEDSIGNAL */  // table addresses are the loader's alone
    input  mhj_pkg::job_desc_t                           i_ld_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mhj_pkg::ring_idx_t                           i_ld_index,
    input  mhj_pkg::plan_t                               i_ld_plan,
    input  logic                                         i_ld_plan_ok,
    input  logic                                         i_ld_on_chip,
    input  logic                  [                 2:0] i_ld_bank_log2,
    input  mhj_pkg::chunk_table_t                        i_ld_build_cols,
    input  mhj_pkg::chunk_table_t                        i_ld_probe_cols,
    input  mhj_pkg::status_e                             i_ld_status,
    input  logic                                         i_ld_cancelled,
    input  logic                  [mhj_pkg::QUOTA_W-1:0] i_ld_quota,
    input  mhj_pkg::page_cnt_t                           i_scratch_pages,
    output logic                                         o_commit,
    // active job
    input  mhj_pkg::epoch_t                              i_epoch,
    output logic                                         o_active,
    output mhj_pkg::ctx_t                                o_ctx,
    output logic                                         o_kill,
    output mhj_pkg::slot_job_t                           o_job,
    input  logic                                         i_abort,
    input  logic                                         i_err_valid,
    input  mhj_pkg::status_e                             i_err_status,
    // scratch pages
    output logic                                         o_resv_req,
    output mhj_pkg::bound_t                              o_resv_pages,
    input  logic                                         i_resv_grant,
    output logic                                         o_list_free,
    output mhj_pkg::list_t                               o_list_free_id,
    input  logic                                         i_list_free_done,
    // banks
    output logic                                         o_bank_req,
    output logic                  [                 2:0] o_bank_log2,
    input  logic                                         i_bank_grant,
    input  logic                                         i_bank_swept,
    // column reader
    output logic                                         o_col_req,
    output mhj_pkg::col_cmd_t                            o_col_cmd,
    input  logic                                         i_col_take,
    input  logic                                         i_col_done,
    // hash table
    output logic                                         o_scan_start,
    input  logic                                         i_probe_done,
    input  logic                                         i_scan_done,
    // sort path
    output logic                                         o_sort_req,
    input  logic                                         i_sort_grant,
    output logic                                         o_run_cmd_valid,
    output mhj_sort_pkg::run_cmd_t                       o_run_cmd,
    input  logic                                         i_run_cmd_take,
    input  logic                                         i_run_done,
    /* verilator lint_off UNUSEDSIGNAL */  // the tag was routed, the record count is the writer's
    input  mhj_sort_pkg::run_done_t                      i_run_done_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         o_merge_cmd_valid,
    output mhj_sort_pkg::merge_cmd_t                     o_merge_cmd,
    input  logic                                         i_merge_cmd_take,
    input  logic                                         i_merge_done,
    // partitioned join phases
    input  logic                                         i_part_bound_valid,
    input  mhj_pkg::bound_t                              i_part_bound,
    input  logic                  [                 2:0] i_part_bank_log2,
    output logic                                         o_part_run,
    input  logic                                         i_part_done,
    input  logic                                         i_part_col_req,
    input  logic                                         i_part_col_probe,
    // result writer
    output logic                                         o_flush,
    input  logic                                         i_flush_done,
    input  logic                  [                63:0] i_rows_written,
    // job end
    output logic                                         o_end_valid,
    output mhj_pkg::cpl_t                                o_end_cpl,
    input  logic                                         i_end_ready,
    input  logic                                         i_quiet,
    input  logic                                         i_release
);

  import mhj_pkg::*;

  localparam int WAYS = merge_ways(BUILD);

  // page bound terms (interface specification, section 13.2)
  localparam int NODE_PAGE_LOG2 = 7;
  localparam int RUN_LOG2 = 4;
  localparam int REC_PAGE_LOG2 = 8;
  localparam int ENTRY_PAGE_LOG2 = 8;

  if (SLOT >= num_slots(BUILD)) begin : g_slot_check
    $error("SLOT out of range for the build");
  end

  typedef enum logic [4:0] {
    SEQ_IDLE,
    SEQ_BOUND,
    SEQ_CHECK,
    SEQ_PAGES,
    SEQ_BANKS,
    SEQ_BUILD_CMD,
    SEQ_BUILD,
    SEQ_PROBE_CMD,
    SEQ_PROBE,
    SEQ_SCAN,
    SEQ_PART,
    SEQ_SORT_LOCK,
    SEQ_RUN_CMD,
    SEQ_RUNS,
    SEQ_MERGE_CMD,
    SEQ_MERGE,
    SEQ_LIST_FREE,
    SEQ_FLUSH,
    SEQ_DRAIN,
    SEQ_KILL,
    SEQ_END,
    SEQ_RELEASE
  } seq_state_e;

  // ===========================================================================
  // Job registers
  // ===========================================================================

  seq_state_e                 state_r;
  logic                       kill_r;
  logic                       ran_r;
  logic                       scan_start_r;
  logic                       flush_r;
  logic                       list_free_r;
  logic                       sort_lock_r;

  ctx_t                       ctx_r;
  addr_t                      out_addr_r;
  addr_t                      out_size_r;
  row_t                       build_rows_r;
  row_t                       probe_rows_r;
  row_t                       build_base_r;
  row_t                       probe_base_r;
  logic         [       31:0] cookie_r;
  ring_idx_t                  index_r;
  plan_t                      plan_r;
  logic                       plan_ok_r;
  logic                       on_chip_r;
  logic         [        2:0] bank_log2_r;
  chunk_table_t               build_cols_r;
  chunk_table_t               probe_cols_r;
  status_e                    load_status_r;
  logic                       cancelled_r;
  logic         [QUOTA_W-1:0] quota_r;
  bound_t                     bound_r;
  status_e                    status_r;
  logic         [       63:0] rows_r;

  // sort generations
  logic                       gen_r;
  logic         [       31:0] runs_r;
  page_idx_t                  run_list_r;
  logic                       final_r;
  logic                       col_sent_r;
  logic                       run_sent_r;
  logic                       merge_sent_r;
  logic                       run_done_r;
  logic                       merge_done_r;

  logic                       running;
  logic                       stop_now;
  status_e                    stop_status;
  logic                       outer_scan;
  logic                       is_sort;
  logic                       is_sort_state;

  assign o_commit = (state_r == SEQ_IDLE) && i_loaded;
  assign running = !(state_r inside {SEQ_IDLE, SEQ_KILL, SEQ_END, SEQ_RELEASE});
  assign outer_scan = (plan_r.join_type == JT_RIGHT) || (plan_r.join_type == JT_FULL);
  assign is_sort = (plan_r.op == OP_SORT);

  // first error of the job wins over an abort in the same cycle
  assign stop_now = running && (i_err_valid || i_abort);
  assign stop_status = i_err_valid ? i_err_status : ST_ABORTED;

  always_ff @(posedge i_clk) begin
    if (o_commit) begin
      ctx_r         <= i_ld_ctx;
      out_addr_r    <= i_ld_desc.out_addr;
      out_size_r    <= i_ld_desc.out_size;
      build_rows_r  <= i_ld_desc.build_rows;
      probe_rows_r  <= i_ld_desc.probe_rows;
      build_base_r  <= i_ld_desc.build_base;
      probe_base_r  <= i_ld_desc.probe_base;
      cookie_r      <= i_ld_desc.cookie;
      index_r       <= i_ld_index;
      plan_r        <= i_ld_plan;
      plan_ok_r     <= i_ld_plan_ok;
      on_chip_r     <= i_ld_on_chip;
      bank_log2_r   <= i_ld_bank_log2;
      build_cols_r  <= i_ld_build_cols;
      probe_cols_r  <= i_ld_probe_cols;
      load_status_r <= i_ld_status;
      cancelled_r   <= i_ld_cancelled;
      quota_r       <= i_ld_quota;
    end
  end

  // ===========================================================================
  // Page bound
  // ===========================================================================

  // Computed from the registered descriptor in the cycle after commit. The
  // partition controller pipelines a partitioned join's longer sum.
  logic [32:0] sort_runs;
  bound_t      rec_pages;
  bound_t      entry_pages;
  bound_t      bound_nxt;

  localparam logic [32:0] RUN_ROUND = 33'(unsigned'(RUN_RECS - 1));
  localparam logic [32:0] REC_ROUND = 33'(unsigned'((1 << REC_PAGE_LOG2) - 1));
  localparam logic [32:0] ENTRY_ROUND = 33'(unsigned'((1 << ENTRY_PAGE_LOG2) - 1));
  localparam logic [32:0] WAYS_33 = 33'(unsigned'(WAYS));
  localparam logic [31:0] WAYS_32 = unsigned'(WAYS);

  assign sort_runs   = ({1'b0, build_rows_r} + RUN_ROUND) >> RUN_LOG2;
  assign rec_pages   = bound_t'(({1'b0, build_rows_r} + REC_ROUND) >> REC_PAGE_LOG2);
  assign entry_pages = bound_t'((sort_runs + ENTRY_ROUND) >> ENTRY_PAGE_LOG2);

  always_comb begin
    if (!is_sort) bound_nxt = on_chip_r ? bound_t'(build_rows_r >> NODE_PAGE_LOG2) + 1'b1 : i_part_bound;
    else if (build_rows_r == '0) bound_nxt = '0;
    else if (sort_runs <= WAYS_33) bound_nxt = rec_pages + entry_pages;
    else bound_nxt = (rec_pages + entry_pages) << 1;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SEQ_BOUND) bound_r <= bound_nxt;
  end

  // ===========================================================================
  // Phase sequence
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= SEQ_IDLE;
      kill_r       <= 1'b0;
      ran_r        <= 1'b0;
      scan_start_r <= 1'b0;
      flush_r      <= 1'b0;
      list_free_r  <= 1'b0;
      sort_lock_r  <= 1'b0;
      status_r     <= ST_OK;
      rows_r       <= '0;
      gen_r        <= 1'b0;
      col_sent_r   <= 1'b0;
      run_sent_r   <= 1'b0;
      merge_sent_r <= 1'b0;
      run_done_r   <= 1'b0;
      merge_done_r <= 1'b0;
    end else begin
      scan_start_r <= 1'b0;
      flush_r      <= 1'b0;
      list_free_r  <= 1'b0;

      if (stop_now) begin
        state_r  <= SEQ_KILL;
        status_r <= stop_status;
        kill_r   <= 1'b1;
      end else begin
        case (state_r)
          SEQ_IDLE: begin
            if (o_commit) begin
              state_r  <= SEQ_BOUND;
              status_r <= ST_OK;
              ran_r    <= 1'b0;
            end
          end

          // a partitioned join's bound takes a few more cycles
          SEQ_BOUND: begin
            if (is_sort || on_chip_r || i_part_bound_valid) state_r <= SEQ_CHECK;
          end

          // commit-time checks, in order of precedence
          SEQ_CHECK: begin
            state_r  <= SEQ_KILL;
            kill_r   <= 1'b1;
            if (cancelled_r) status_r <= ST_ABORTED;
            else if (load_status_r != ST_OK) status_r <= load_status_r;
            else if (!plan_ok_r) status_r <= ST_PLAN_INVALID;
            else if (bound_r > bound_t'(i_scratch_pages)) status_r <= ST_SCRATCH_SIZE;
            else if (bound_r > bound_t'(quota_r)) status_r <= ST_QUOTA;
            else begin
              state_r <= SEQ_PAGES;
              kill_r  <= 1'b0;
              ran_r   <= 1'b1;
            end
          end

          // a zero bound is granted too, so waits stay in request order
          SEQ_PAGES: begin
            if (i_resv_grant) begin
              if (!is_sort) begin
                state_r <= SEQ_BANKS;
              end else if (build_rows_r == '0) begin
                state_r <= SEQ_FLUSH;
                flush_r <= 1'b1;
              end else begin
                state_r <= SEQ_SORT_LOCK;
              end
            end
          end

          SEQ_BANKS: begin
            if (i_bank_grant) state_r <= on_chip_r ? SEQ_BUILD_CMD : SEQ_PART;
          end

          SEQ_BUILD_CMD: begin
            if (i_col_take) state_r <= SEQ_BUILD;
          end

          SEQ_BUILD: begin
            if (i_col_done) state_r <= SEQ_PROBE_CMD;
          end

          SEQ_PROBE_CMD: begin
            if (i_col_take) state_r <= SEQ_PROBE;
          end

          SEQ_PROBE: begin
            if (i_probe_done) begin
              if (outer_scan) begin
                state_r      <= SEQ_SCAN;
                scan_start_r <= 1'b1;
              end else begin
                state_r <= SEQ_FLUSH;
                flush_r <= 1'b1;
              end
            end
          end

          SEQ_SCAN: begin
            if (i_scan_done) begin
              state_r <= SEQ_FLUSH;
              flush_r <= 1'b1;
            end
          end

          // run generation: column stream in, generation 0 runs out
          SEQ_SORT_LOCK: begin
            sort_lock_r <= 1'b1;
            if (i_sort_grant) begin
              state_r    <= SEQ_RUN_CMD;
              gen_r      <= 1'b0;
              col_sent_r <= 1'b0;
              run_sent_r <= 1'b0;
            end
          end

          SEQ_RUN_CMD: begin
            if (i_col_take) col_sent_r <= 1'b1;
            if (i_run_cmd_take) run_sent_r <= 1'b1;
            if ((col_sent_r || i_col_take) && (run_sent_r || i_run_cmd_take)) begin
              state_r <= SEQ_RUNS;
            end
          end

          SEQ_RUNS: begin
            if (i_run_done) begin
              state_r      <= SEQ_MERGE_CMD;
              runs_r       <= i_run_done_info.runs;
              run_list_r   <= i_run_done_info.list_page;
              final_r      <= i_run_done_info.runs <= WAYS_32;
              merge_sent_r <= 1'b0;
              run_sent_r   <= 1'b0;
            end
          end

          // one merge pass; a pass that is not the last writes the next
          // generation through the run writer
          SEQ_MERGE_CMD: begin
            if (i_merge_cmd_take) merge_sent_r <= 1'b1;
            if (i_run_cmd_take) run_sent_r <= 1'b1;
            if ((merge_sent_r || i_merge_cmd_take) &&
                (final_r || run_sent_r || i_run_cmd_take)) begin
              state_r      <= SEQ_MERGE;
              merge_done_r <= 1'b0;
              run_done_r   <= final_r;
            end
          end

          SEQ_MERGE: begin
            if (i_merge_done) merge_done_r <= 1'b1;
            if (i_run_done) begin
              run_done_r <= 1'b1;
              runs_r     <= i_run_done_info.runs;
              run_list_r <= i_run_done_info.list_page;
            end
            if ((merge_done_r || i_merge_done) && (run_done_r || i_run_done)) begin
              state_r     <= SEQ_LIST_FREE;
              list_free_r <= 1'b1;
            end
          end

          // the pass's input generation goes back to the job's reservation
          SEQ_LIST_FREE: begin
            if (i_list_free_done) begin
              if (final_r) begin
                state_r <= SEQ_FLUSH;
                flush_r <= 1'b1;
              end else begin
                state_r      <= SEQ_MERGE_CMD;
                gen_r        <= !gen_r;
                final_r      <= runs_r <= WAYS_32;
                merge_sent_r <= 1'b0;
                run_sent_r   <= 1'b0;
              end
            end
          end

          SEQ_PART: begin
            if (i_part_done) begin
              state_r <= SEQ_FLUSH;
              flush_r <= 1'b1;
            end
          end

          SEQ_FLUSH: begin
            if (i_flush_done) state_r <= SEQ_DRAIN;
          end

          // Quiet covers the tag's memory traffic and every error still on
          // its way, so an error seen here still decides the status.
          SEQ_DRAIN: begin
            if (i_quiet) begin
              state_r <= SEQ_END;
              rows_r  <= i_rows_written;
            end
          end

          // Bursts the result writer had started before the kill are still
          // written, and they count, so rows are taken once the slot is quiet.
          SEQ_KILL: begin
            if (i_quiet) begin
              state_r <= SEQ_END;
              rows_r  <= ran_r ? i_rows_written : '0;
            end
          end

          SEQ_END: begin
            if (i_end_ready) state_r <= SEQ_RELEASE;
          end

          SEQ_RELEASE: begin
            if (i_release) begin
              state_r     <= SEQ_IDLE;
              kill_r      <= 1'b0;
              sort_lock_r <= 1'b0;
            end
          end

          default: state_r <= SEQ_IDLE;
        endcase
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The sort path stays locked until the job is released, so a killed sort
  // has left every sort unit before the next one starts.
  assign is_sort_state = state_r inside {SEQ_RUN_CMD, SEQ_RUNS, SEQ_MERGE_CMD, SEQ_MERGE,
                                         SEQ_LIST_FREE};

  assign o_active          = (state_r != SEQ_IDLE);
  assign o_ctx             = ctx_r;
  assign o_kill            = kill_r;
  assign o_resv_req        = (state_r == SEQ_PAGES);
  assign o_resv_pages      = bound_r;
  assign o_list_free       = list_free_r;
  assign o_list_free_id    = gen_r ? list_t'(LIST_RUN_ODD) : list_t'(LIST_RUN_EVEN);
  assign o_bank_req        = (state_r == SEQ_BANKS);
  assign o_bank_log2       = on_chip_r ? bank_log2_r : i_part_bank_log2;
  assign o_col_req         = (state_r == SEQ_BUILD_CMD && i_bank_swept) ||
                             (state_r == SEQ_PROBE_CMD) ||
                             (state_r == SEQ_RUN_CMD && !col_sent_r) ||
                             (state_r == SEQ_PART && i_part_col_req);
  assign o_part_run        = (state_r == SEQ_PART);
  assign o_scan_start      = scan_start_r;
  assign o_flush           = flush_r;
  assign o_end_valid       = (state_r == SEQ_END);
  assign o_sort_req        = sort_lock_r || (state_r == SEQ_SORT_LOCK);
  assign o_run_cmd_valid   = ((state_r == SEQ_RUN_CMD) || (state_r == SEQ_MERGE_CMD && !final_r)) &&
                             !run_sent_r;
  assign o_merge_cmd_valid = (state_r == SEQ_MERGE_CMD) && !merge_sent_r;

  always_comb begin
    o_job.ctx      = ctx_r;
    o_job.plan     = plan_r;
    o_job.out_addr = out_addr_r;
    o_job.out_size = out_size_r;
  end

  always_comb begin
    o_col_cmd.tag.slot  = slot_t'(SLOT);
    o_col_cmd.tag.epoch = i_epoch;
    o_col_cmd.num_cols  = plan_r.num_keys;
    for (int col = 0; col < KEY_COLS; col++) begin
      o_col_cmd.width_log2[col] = plan_r.col[col].width_log2;
    end
    if (state_r == SEQ_PROBE_CMD || (state_r == SEQ_PART && i_part_col_probe)) begin
      o_col_cmd.kind     = (state_r == SEQ_PART) ? KIND_PART_PROBE : KIND_PROBE;
      o_col_cmd.rows     = probe_rows_r;
      o_col_cmd.row_base = probe_base_r;
      o_col_cmd.cols     = probe_cols_r;
    end else begin
      o_col_cmd.kind     = is_sort ? KIND_SORT : (state_r == SEQ_PART) ? KIND_PART_BUILD : KIND_BUILD;
      o_col_cmd.rows     = build_rows_r;
      o_col_cmd.row_base = build_base_r;
      o_col_cmd.cols     = build_cols_r;
    end
  end

  // generation g lives in list g mod 2; the pass writes the other one
  always_comb begin
    o_run_cmd.tag.slot  = slot_t'(SLOT);
    o_run_cmd.tag.epoch = i_epoch;
    o_run_cmd.ctx       = ctx_r;
    if (state_r == SEQ_RUN_CMD) o_run_cmd.list = list_t'(LIST_RUN_EVEN);
    else o_run_cmd.list = gen_r ? list_t'(LIST_RUN_EVEN) : list_t'(LIST_RUN_ODD);

    o_merge_cmd.tag.slot   = slot_t'(SLOT);
    o_merge_cmd.tag.epoch  = i_epoch;
    o_merge_cmd.ctx        = ctx_r;
    o_merge_cmd.list_page  = run_list_r;
    o_merge_cmd.runs       = runs_r;
    o_merge_cmd.final_pass = final_r;
  end

  always_comb begin
    o_end_cpl.ctx    = ctx_r;
    o_end_cpl.cookie = cookie_r;
    o_end_cpl.status = status_r;
    o_end_cpl.rows   = rows_r;
    o_end_cpl.index  = index_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_end_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_valid && !i_end_ready |=> o_end_valid && $stable(
      o_end_cpl
  ));

  a_kill_before_error_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_valid && (o_end_cpl.status != ST_OK) |-> kill_r);

  a_no_kill_on_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_valid && (o_end_cpl.status == ST_OK) |-> !kill_r);

  a_commit_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> !o_active);

  a_col_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_take |-> o_col_req);

  a_build_swept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_req && state_r == SEQ_BUILD_CMD |-> i_bank_swept);

  // the end waited for quiet, so no error of the job can follow it
  a_no_error_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {SEQ_END, SEQ_RELEASE} |-> !i_err_valid);

  a_end_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_END && $past(state_r != SEQ_END) |-> $past(i_quiet));

  a_release_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> state_r == SEQ_RELEASE);

  a_sort_cmd_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_run_cmd_valid || o_merge_cmd_valid) |-> i_sort_grant && is_sort_state);

  a_run_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_cmd_take |-> o_run_cmd_valid);

  a_merge_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge_cmd_take |-> o_merge_cmd_valid);
`endif

endmodule
