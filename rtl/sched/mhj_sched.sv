// =============================================================================
// mhj_sched.sv : job scheduler, plan slots and job sequencers
// =============================================================================

module mhj_sched #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int CTXS = mhj_pkg::num_ctx(BUILD),
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int AXI_DW = mhj_pkg::axi_data_w(BUILD),
    localparam int NUM_ERR = 4
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // host interface
    input  logic                         [  CTXS-1:0] i_ctx_ready,
    input  logic                         [       3:0] i_ctx_weight      [   CTXS],
    input  mhj_pkg::window_t                          i_ctx_win         [   CTXS],
    input  logic                         [      15:0] i_ctx_quota       [   CTXS],
    input  mhj_pkg::page_cnt_t                        i_scratch_pages,
    input  logic                         [  CTXS-1:0] i_ctx_abort,
    output logic                         [  CTXS-1:0] o_ctx_busy,
    output logic                                      o_grant_valid,
    output mhj_pkg::ctx_t                             o_grant_ctx,
    output logic                         [ SLOTS-1:0] o_slot_active,
    output logic                         [ SLOTS-1:0] o_slot_shadow,
    output logic                                      o_fetch_valid,
    input  logic                                      i_fetch_ready,
    output mhj_pkg::ctx_t                             o_fetch_ctx,
    output mhj_pkg::job_tag_t                         o_fetch_tag,
    input  logic                                      i_desc_valid,
    input  mhj_pkg::ctx_t                             i_desc_ctx,
    input  mhj_pkg::job_tag_t                         i_desc_tag,
    input  logic                         [     511:0] i_desc_data,
    input  mhj_pkg::ring_idx_t                        i_desc_index,
    input  logic                                      i_desc_err,
    // memory port, read client RD_SCHED
    output logic                                      o_rd_req_valid,
    input  logic                                      i_rd_req_ready,
    output mhj_pkg::mem_req_t                         o_rd_req,
    input  logic                                      i_rd_valid,
    input  logic                         [AXI_DW-1:0] i_rd_data,
    input  logic                                      i_rd_err,
    input  logic                                      i_rd_last,
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot and table bits are set by this client
    input  logic                         [      15:0] i_rd_user,
    /* verilator lint_on UNUSEDSIGNAL */
    // window copies
    output logic                                      o_win_wr_valid,
    output mhj_pkg::slot_t                            o_win_wr_slot,
    output logic                                      o_win_wr_parity,
    output mhj_pkg::ctx_t                             o_win_wr_ctx,
    output mhj_pkg::window_t                          o_win_wr_win,
    // broadcast
    output mhj_pkg::slot_state_t                      o_slot_state      [  SLOTS],
    output mhj_pkg::slot_job_t                        o_slot_job        [  SLOTS],
    // column reader
    output logic                                      o_col_cmd_valid,
    input  logic                                      i_col_cmd_ready,
    output mhj_pkg::col_cmd_t                         o_col_cmd,
    input  logic                                      i_col_done_valid,
    input  mhj_pkg::job_tag_t                         i_col_done_tag,
    // hash table
    output logic                         [ SLOTS-1:0] o_scan_start,
    input  logic                                      i_ht_done_valid,
    input  mhj_pkg::job_tag_t                         i_ht_done_tag,
    input  mhj_pkg::stream_kind_e                     i_ht_done_kind,
    // result writer
    output logic                         [ SLOTS-1:0] o_flush,
    input  logic                         [ SLOTS-1:0] i_flush_done,
    input  logic                         [      63:0] i_rows_written    [  SLOTS],
    // errors: memory port, key normalizer, hash table, result writer
    input  mhj_pkg::err_evt_t                         i_err             [NUM_ERR],
    // scratch pages
    output logic                         [ SLOTS-1:0] o_resv_req,
    output mhj_pkg::bound_t                           o_resv_pages      [  SLOTS],
    input  logic                         [ SLOTS-1:0] i_resv_grant,
    output logic                         [ SLOTS-1:0] o_list_free,
    output mhj_pkg::list_t                            o_list_free_id    [  SLOTS],
    input  logic                         [ SLOTS-1:0] i_list_free_done,
    // sort path
    output logic                                      o_run_cmd_valid,
    input  logic                                      i_run_cmd_ready,
    output mhj_sort_pkg::run_cmd_t                    o_run_cmd,
    input  logic                                      i_run_done_valid,
    input  mhj_sort_pkg::run_done_t                   i_run_done,
    output logic                                      o_merge_cmd_valid,
    input  logic                                      i_merge_cmd_ready,
    output mhj_sort_pkg::merge_cmd_t                  o_merge_cmd,
    input  logic                                      i_merge_done_valid,
    input  mhj_pkg::job_tag_t                         i_merge_done_tag,
    // partitioner and partition reader
    output logic                                      o_part_cmd_valid,
    input  logic                                      i_part_cmd_ready,
    output mhj_part_pkg::part_cmd_t                   o_part_cmd,
    input  logic                                      i_part_done_valid,
    input  mhj_pkg::job_tag_t                         i_part_done_tag,
    output logic                                      o_part_info_valid,
    output mhj_part_pkg::side_e                       o_part_info_side,
    output logic                         [       7:0] o_part_info_part,
    input  logic                                      i_part_info_valid,
    input  mhj_part_pkg::part_info_t                  i_part_info,
    output logic                                      o_read_cmd_valid,
    input  logic                                      i_read_cmd_ready,
    output mhj_part_pkg::part_read_cmd_t              o_read_cmd,
    // chain log and bank generation between partitions
    output logic                         [ SLOTS-1:0] o_log_hold,
    output logic                         [ SLOTS-1:0] o_log_restart,
    input  logic                         [ SLOTS-1:0] i_log_quiet,
    output logic                         [ SLOTS-1:0] o_bank_bump,
    input  logic                         [ SLOTS-1:0] i_bank_swept,
    // job end controller
    output logic                         [ SLOTS-1:0] o_bank_req,
    output logic                         [       2:0] o_bank_log2       [  SLOTS],
    input  logic                         [ SLOTS-1:0] i_bank_grant,
    output logic                         [ SLOTS-1:0] o_end_valid,
    output mhj_pkg::cpl_t                             o_end_cpl         [  SLOTS],
    input  logic                         [ SLOTS-1:0] i_end_ready,
    input  logic                         [ SLOTS-1:0] i_slot_quiet,
    input  logic                         [ SLOTS-1:0] i_slot_release,
    // isolation holds
    output mhj_pkg::hold_t                            o_hold            [  SLOTS]
);

  import mhj_pkg::*;

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int CTX_IDX_W = $clog2(CTXS);
  localparam int TABLE_BYTES = 64;
  localparam int BEATS = 8 * TABLE_BYTES / AXI_DW;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // read user field
  localparam int USER_SLOT_LSB = 0;
  localparam int USER_TABLE_LSB = SLOT_W;

  // ===========================================================================
  // Per-slot signals
  // ===========================================================================

  epoch_t                                   epoch_r          [SLOTS];
  epoch_t                                   shadow_epoch     [SLOTS];

  logic                         [SLOTS-1:0] shadow_valid;
  ctx_t                                     shadow_ctx       [SLOTS];
  logic                         [SLOTS-1:0] shadow_cancel;
  logic                         [SLOTS-1:0] grant_slot;
  logic                         [SLOTS-1:0] fetch_req;
  logic                         [SLOTS-1:0] fetch_take;
  logic                         [SLOTS-1:0] desc_hit;
  logic                         [SLOTS-1:0] rd_req;
  addr_t                                    rd_addr          [SLOTS];
  logic                         [      1:0] rd_table         [SLOTS];
  logic                         [SLOTS-1:0] rd_take;
  logic                         [SLOTS-1:0] rd_hit;
  logic                         [SLOTS-1:0] shadow_err;
  status_e                                  shadow_err_status[SLOTS];
  logic                         [SLOTS-1:0] loaded;
  logic                         [SLOTS-1:0] commit;
  job_desc_t                                ld_desc          [SLOTS];
  ring_idx_t                                ld_index         [SLOTS];
  plan_t                                    ld_plan          [SLOTS];
  logic                         [SLOTS-1:0] ld_plan_ok;
  logic                         [SLOTS-1:0] ld_on_chip;
  logic                         [      2:0] ld_bank_log2     [SLOTS];
  chunk_table_t                             ld_build_cols    [SLOTS];
  chunk_table_t                             ld_probe_cols    [SLOTS];
  status_e                                  ld_status        [SLOTS];
  logic                         [SLOTS-1:0] ld_cancelled;

  logic                         [SLOTS-1:0] active;
  ctx_t                                     active_ctx       [SLOTS];
  logic                         [SLOTS-1:0] kill;
  logic                         [SLOTS-1:0] active_abort;
  logic                         [SLOTS-1:0] active_err;
  status_e                                  active_err_status[SLOTS];
  logic                         [SLOTS-1:0] col_req;
  col_cmd_t                                 col_cmd          [SLOTS];
  logic                         [SLOTS-1:0] col_take;
  logic                         [SLOTS-1:0] col_done;
  logic                         [SLOTS-1:0] probe_done;
  logic                         [SLOTS-1:0] scan_done;
  logic                         [SLOTS-1:0] sort_req;
  logic                         [SLOTS-1:0] sort_grant;
  logic                         [SLOTS-1:0] run_cmd_valid;
  mhj_sort_pkg::run_cmd_t                   run_cmd          [SLOTS];
  logic                         [SLOTS-1:0] run_cmd_take;
  logic                         [SLOTS-1:0] run_done;
  logic                         [SLOTS-1:0] merge_cmd_valid;
  mhj_sort_pkg::merge_cmd_t                 merge_cmd        [SLOTS];
  logic                         [SLOTS-1:0] merge_cmd_take;
  logic                         [SLOTS-1:0] merge_done;
  logic                         [SLOTS-1:0] seq_list_free;
  list_t                                    seq_list_free_id [SLOTS];
  logic                         [SLOTS-1:0] seq_scan_start;
  logic                         [SLOTS-1:0] part_bound_valid;
  bound_t                                   part_bound       [SLOTS];
  logic                         [      2:0] part_bank_log2   [SLOTS];
  logic                         [SLOTS-1:0] part_run;
  logic                         [SLOTS-1:0] part_done;
  logic                         [SLOTS-1:0] part_col_req;
  logic                         [SLOTS-1:0] part_col_probe;
  logic                         [SLOTS-1:0] part_lock_req;
  logic                         [SLOTS-1:0] part_lock_grant;
  logic                         [SLOTS-1:0] part_cmd_valid;
  mhj_part_pkg::part_cmd_t                  part_cmd         [SLOTS];
  logic                         [SLOTS-1:0] part_cmd_take;
  logic                         [SLOTS-1:0] part_side_done;
  logic                         [SLOTS-1:0] part_info_req;
  mhj_part_pkg::side_e                      part_info_side   [SLOTS];
  logic                         [      7:0] part_info_part   [SLOTS];
  logic                         [SLOTS-1:0] part_info_resp;
  logic                         [SLOTS-1:0] read_cmd_valid;
  mhj_part_pkg::part_read_cmd_t             read_cmd         [SLOTS];
  logic                         [SLOTS-1:0] read_cmd_take;
  logic                         [SLOTS-1:0] part_scan_start;
  logic                         [SLOTS-1:0] part_list_free;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_epoch
    assign shadow_epoch[slot] = epoch_r[slot] + 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) epoch_r[slot] <= '0;
      else if (commit[slot]) epoch_r[slot] <= shadow_epoch[slot];
    end
  end

  // ===========================================================================
  // Eligibility and grant
  // ===========================================================================

  logic                 grant;
  logic [CTX_IDX_W-1:0] grant_ctx;

  mhj_sched_grant #(
      .BUILD(BUILD)
  ) u_grant (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_ready    (i_ctx_ready),
      .i_ctx_weight   (i_ctx_weight),
      .i_ctx_win      (i_ctx_win),
      .i_ctx_abort    (i_ctx_abort),
      .i_active       (active),
      .i_active_ctx   (active_ctx),
      .i_shadow_valid (shadow_valid),
      .i_shadow_ctx   (shadow_ctx),
      .i_shadow_epoch (shadow_epoch),
      .o_ctx_busy     (o_ctx_busy),
      .o_grant        (grant),
      .o_grant_ctx    (grant_ctx),
      .o_grant_slot   (grant_slot),
      .o_win_wr_valid (o_win_wr_valid),
      .o_win_wr_slot  (o_win_wr_slot),
      .o_win_wr_parity(o_win_wr_parity),
      .o_win_wr_ctx   (o_win_wr_ctx),
      .o_win_wr_win   (o_win_wr_win)
  );

  assign o_grant_valid = grant;
  assign o_grant_ctx   = ctx_t'(grant_ctx);

  // ===========================================================================
  // Shadow loaders and job sequencers
  // ===========================================================================

  logic  [BEAT_W-1:0] rd_beat;
  logic  [       1:0] rd_user_table;
  slot_t              rd_user_slot;

  assign rd_user_slot  = i_rd_user[USER_SLOT_LSB+:SLOT_W];
  assign rd_user_table = i_rd_user[USER_TABLE_LSB+:2];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot

    // -------------------------------------------------------------------------
    // event routing
    // -------------------------------------------------------------------------

    assign shadow_cancel[slot] = shadow_valid[slot] && i_ctx_abort[shadow_ctx[slot][CTX_IDX_W-1:0]];
    assign active_abort[slot] = active[slot] && i_ctx_abort[active_ctx[slot][CTX_IDX_W-1:0]];

    assign desc_hit[slot] = i_desc_valid && shadow_valid[slot] &&
        (i_desc_tag.slot == slot_t'(slot)) && (i_desc_tag.epoch == shadow_epoch[slot]);
    assign rd_hit[slot] = i_rd_valid && (rd_user_slot == slot_t'(slot));
    assign col_done[slot] = i_col_done_valid && active[slot] &&
        (i_col_done_tag.slot == slot_t'(slot)) && (i_col_done_tag.epoch == epoch_r[slot]);
    assign probe_done[slot] = i_ht_done_valid && active[slot] && (i_ht_done_kind == KIND_PROBE) &&
        (i_ht_done_tag.slot == slot_t'(slot)) && (i_ht_done_tag.epoch == epoch_r[slot]);
    assign scan_done[slot] = i_ht_done_valid && active[slot] && (i_ht_done_kind == KIND_SCAN) &&
        (i_ht_done_tag.slot == slot_t'(slot)) && (i_ht_done_tag.epoch == epoch_r[slot]);

    // first error by source order, active and shadow tags apart
    always_comb begin
      active_err[slot]        = 1'b0;
      active_err_status[slot] = ST_OK;
      shadow_err[slot]        = 1'b0;
      shadow_err_status[slot] = ST_OK;
      for (int source = NUM_ERR - 1; source >= 0; source--) begin
        if (i_err[source].valid && i_err[source].tag.slot == slot_t'(slot)) begin
          if (active[slot] && i_err[source].tag.epoch == epoch_r[slot]) begin
            active_err[slot]        = 1'b1;
            active_err_status[slot] = i_err[source].status;
          end
          if (shadow_valid[slot] && i_err[source].tag.epoch == shadow_epoch[slot]) begin
            shadow_err[slot]        = 1'b1;
            shadow_err_status[slot] = i_err[source].status;
          end
        end
      end
    end

    // -------------------------------------------------------------------------
    // shadow loader
    // -------------------------------------------------------------------------

    mhj_sched_loader #(
        .BUILD(BUILD)
    ) u_loader (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_grant       (grant_slot[slot]),
        .i_grant_ctx   (ctx_t'(grant_ctx)),
        .i_cancel      (shadow_cancel[slot]),
        .o_shadow_valid(shadow_valid[slot]),
        .o_shadow_ctx  (shadow_ctx[slot]),
        .o_fetch_req   (fetch_req[slot]),
        .i_fetch_take  (fetch_take[slot]),
        .i_desc_valid  (desc_hit[slot]),
        .i_desc_data   (i_desc_data),
        .i_desc_index  (i_desc_index),
        .i_desc_err    (i_desc_err),
        .o_rd_req      (rd_req[slot]),
        .o_rd_addr     (rd_addr[slot]),
        .o_rd_table    (rd_table[slot]),
        .i_rd_take     (rd_take[slot]),
        .i_rd_valid    (rd_hit[slot]),
        .i_rd_table    (rd_user_table),
        .i_rd_beat     (rd_beat),
        .i_rd_data     (i_rd_data),
        .i_rd_err      (i_rd_err),
        .i_rd_last     (i_rd_last),
        .i_err_valid   (shadow_err[slot]),
        .i_err_status  (shadow_err_status[slot]),
        .o_loaded      (loaded[slot]),
        .i_commit      (commit[slot]),
        .o_desc        (ld_desc[slot]),
        .o_index       (ld_index[slot]),
        .o_plan        (ld_plan[slot]),
        .o_plan_ok     (ld_plan_ok[slot]),
        .o_on_chip     (ld_on_chip[slot]),
        .o_bank_log2   (ld_bank_log2[slot]),
        .o_build_cols  (ld_build_cols[slot]),
        .o_probe_cols  (ld_probe_cols[slot]),
        .o_status      (ld_status[slot]),
        .o_cancelled   (ld_cancelled[slot])
    );

    // -------------------------------------------------------------------------
    // job sequencer
    // -------------------------------------------------------------------------

    mhj_sched_seq #(
        .BUILD(BUILD),
        .SLOT (slot)
    ) u_seq (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_loaded          (loaded[slot]),
        .i_ld_ctx          (shadow_ctx[slot]),
        .i_ld_desc         (ld_desc[slot]),
        .i_ld_index        (ld_index[slot]),
        .i_ld_plan         (ld_plan[slot]),
        .i_ld_plan_ok      (ld_plan_ok[slot]),
        .i_ld_on_chip      (ld_on_chip[slot]),
        .i_ld_bank_log2    (ld_bank_log2[slot]),
        .i_ld_build_cols   (ld_build_cols[slot]),
        .i_ld_probe_cols   (ld_probe_cols[slot]),
        .i_ld_status       (ld_status[slot]),
        .i_ld_cancelled    (ld_cancelled[slot]),
        .i_ld_quota        (i_ctx_quota[shadow_ctx[slot][CTX_IDX_W-1:0]]),
        .i_scratch_pages   (i_scratch_pages),
        .o_commit          (commit[slot]),
        .i_epoch           (epoch_r[slot]),
        .o_active          (active[slot]),
        .o_ctx             (active_ctx[slot]),
        .o_kill            (kill[slot]),
        .o_job             (o_slot_job[slot]),
        .i_abort           (active_abort[slot]),
        .i_err_valid       (active_err[slot]),
        .i_err_status      (active_err_status[slot]),
        .o_resv_req        (o_resv_req[slot]),
        .o_resv_pages      (o_resv_pages[slot]),
        .i_resv_grant      (i_resv_grant[slot]),
        .o_list_free       (seq_list_free[slot]),
        .o_list_free_id    (seq_list_free_id[slot]),
        .i_list_free_done  (i_list_free_done[slot]),
        .o_bank_req        (o_bank_req[slot]),
        .o_bank_log2       (o_bank_log2[slot]),
        .i_bank_grant      (i_bank_grant[slot]),
        .i_bank_swept      (i_bank_swept[slot]),
        .o_col_req         (col_req[slot]),
        .o_col_cmd         (col_cmd[slot]),
        .i_col_take        (col_take[slot]),
        .i_col_done        (col_done[slot]),
        .o_scan_start      (seq_scan_start[slot]),
        .i_probe_done      (probe_done[slot]),
        .i_scan_done       (scan_done[slot]),
        .o_sort_req        (sort_req[slot]),
        .i_sort_grant      (sort_grant[slot]),
        .o_run_cmd_valid   (run_cmd_valid[slot]),
        .o_run_cmd         (run_cmd[slot]),
        .i_run_cmd_take    (run_cmd_take[slot]),
        .i_run_done        (run_done[slot]),
        .i_run_done_info   (i_run_done),
        .o_merge_cmd_valid (merge_cmd_valid[slot]),
        .o_merge_cmd       (merge_cmd[slot]),
        .i_merge_cmd_take  (merge_cmd_take[slot]),
        .i_merge_done      (merge_done[slot]),
        .i_part_bound_valid(part_bound_valid[slot]),
        .i_part_bound      (part_bound[slot]),
        .i_part_bank_log2  (part_bank_log2[slot]),
        .o_part_run        (part_run[slot]),
        .i_part_done       (part_done[slot]),
        .i_part_col_req    (part_col_req[slot]),
        .i_part_col_probe  (part_col_probe[slot]),
        .o_flush           (o_flush[slot]),
        .i_flush_done      (i_flush_done[slot]),
        .i_rows_written    (i_rows_written[slot]),
        .o_end_valid       (o_end_valid[slot]),
        .o_end_cpl         (o_end_cpl[slot]),
        .i_end_ready       (i_end_ready[slot]),
        .i_quiet           (i_slot_quiet[slot]),
        .i_release         (i_slot_release[slot])
    );

    // -------------------------------------------------------------------------
    // partitioned join phases
    // -------------------------------------------------------------------------

    mhj_sched_part #(
        .BUILD(BUILD),
        .SLOT (slot)
    ) u_part (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_commit        (commit[slot]),
        .i_ld_build_rows (ld_desc[slot].build_rows),
        .i_ld_probe_rows (ld_desc[slot].probe_rows),
        .i_ld_join_type  (ld_plan[slot].join_type),
        .i_ld_fanout_log2(ld_plan[slot].fanout_log2),
        .i_ld_ctx        (shadow_ctx[slot]),
        .i_epoch         (epoch_r[slot]),
        .o_bound_valid   (part_bound_valid[slot]),
        .o_bound         (part_bound[slot]),
        .o_bank_log2     (part_bank_log2[slot]),
        .i_run           (part_run[slot]),
        .o_done          (part_done[slot]),
        .i_release       (i_slot_release[slot]),
        .o_lock_req      (part_lock_req[slot]),
        .i_lock_grant    (part_lock_grant[slot]),
        .o_col_req       (part_col_req[slot]),
        .o_col_probe     (part_col_probe[slot]),
        .i_col_take      (col_take[slot]),
        .o_part_cmd_valid(part_cmd_valid[slot]),
        .o_part_cmd      (part_cmd[slot]),
        .i_part_cmd_take (part_cmd_take[slot]),
        .i_part_done     (part_side_done[slot]),
        .o_info_req      (part_info_req[slot]),
        .o_info_side     (part_info_side[slot]),
        .o_info_part     (part_info_part[slot]),
        .i_info_valid    (part_info_resp[slot]),
        .i_info          (i_part_info),
        .o_read_cmd_valid(read_cmd_valid[slot]),
        .o_read_cmd      (read_cmd[slot]),
        .i_read_cmd_take (read_cmd_take[slot]),
        .i_probe_done    (probe_done[slot]),
        .o_scan_start    (part_scan_start[slot]),
        .i_scan_done     (scan_done[slot]),
        .o_log_hold      (o_log_hold[slot]),
        .o_log_restart   (o_log_restart[slot]),
        .i_log_quiet     (i_log_quiet[slot]),
        .o_bank_bump     (o_bank_bump[slot]),
        .i_bank_swept    (i_bank_swept[slot]),
        .o_list_free     (part_list_free[slot]),
        .i_list_free_done(i_list_free_done[slot])
    );

    // the sequencer and the partition phases never free a list together
    assign o_list_free[slot] = seq_list_free[slot] || part_list_free[slot];
    assign o_list_free_id[slot] = part_list_free[slot] ? list_t'(LIST_CHAIN) : seq_list_free_id[slot];
    assign o_scan_start[slot] = seq_scan_start[slot] || part_scan_start[slot];

    // -------------------------------------------------------------------------
    // slot broadcast
    // -------------------------------------------------------------------------

    always_comb begin
      o_slot_state[slot].active       = active[slot];
      o_slot_state[slot].epoch        = epoch_r[slot];
      o_slot_state[slot].shadow       = shadow_valid[slot];
      o_slot_state[slot].shadow_epoch = shadow_epoch[slot];
      o_slot_state[slot].kill         = kill[slot];
      o_slot_state[slot].kill_epoch   = epoch_r[slot];
    end
  end

  assign o_slot_active = active;
  assign o_slot_shadow = shadow_valid;

  // ===========================================================================
  // Sort path lock and commands
  // ===========================================================================

  mhj_sched_sort #(
      .BUILD(BUILD)
  ) u_sort (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sort_req        (sort_req),
      .o_sort_grant      (sort_grant),
      .i_run_cmd_valid   (run_cmd_valid),
      .i_run_cmd         (run_cmd),
      .o_run_cmd_take    (run_cmd_take),
      .o_run_cmd_valid   (o_run_cmd_valid),
      .i_run_cmd_ready   (i_run_cmd_ready),
      .o_run_cmd         (o_run_cmd),
      .i_merge_cmd_valid (merge_cmd_valid),
      .i_merge_cmd       (merge_cmd),
      .o_merge_cmd_take  (merge_cmd_take),
      .o_merge_cmd_valid (o_merge_cmd_valid),
      .i_merge_cmd_ready (i_merge_cmd_ready),
      .o_merge_cmd       (o_merge_cmd),
      .i_slot_state      (o_slot_state),
      .i_run_done_valid  (i_run_done_valid),
      .i_run_done        (i_run_done),
      .o_run_done        (run_done),
      .i_merge_done_valid(i_merge_done_valid),
      .i_merge_done_tag  (i_merge_done_tag),
      .o_merge_done      (merge_done)
  );

  // ===========================================================================
  // Partition lock and commands
  // ===========================================================================

  mhj_sched_part_lock #(
      .BUILD(BUILD)
  ) u_part_lock (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lock_req       (part_lock_req),
      .o_lock_grant     (part_lock_grant),
      .i_part_cmd_valid (part_cmd_valid),
      .i_part_cmd       (part_cmd),
      .o_part_cmd_take  (part_cmd_take),
      .o_part_cmd_valid (o_part_cmd_valid),
      .i_part_cmd_ready (i_part_cmd_ready),
      .o_part_cmd       (o_part_cmd),
      .i_info_req       (part_info_req),
      .i_info_side      (part_info_side),
      .i_info_part      (part_info_part),
      .o_info_valid     (o_part_info_valid),
      .o_info_side      (o_part_info_side),
      .o_info_part      (o_part_info_part),
      .i_info_resp_valid(i_part_info_valid),
      .o_info_resp      (part_info_resp),
      .i_read_cmd_valid (read_cmd_valid),
      .i_read_cmd       (read_cmd),
      .o_read_cmd_take  (read_cmd_take),
      .o_read_cmd_valid (o_read_cmd_valid),
      .i_read_cmd_ready (i_read_cmd_ready),
      .o_read_cmd       (o_read_cmd),
      .i_slot_state     (o_slot_state),
      .i_done_valid     (i_part_done_valid),
      .i_done_tag       (i_part_done_tag),
      .o_done           (part_side_done)
  );

  // ===========================================================================
  // Descriptor fetch, table read and column command ports
  // ===========================================================================

  mhj_sched_issue #(
      .BUILD(BUILD)
  ) u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shadow_ctx   (shadow_ctx),
      .i_shadow_epoch (shadow_epoch),
      .i_fetch_req    (fetch_req),
      .o_fetch_take   (fetch_take),
      .o_fetch_valid  (o_fetch_valid),
      .i_fetch_ready  (i_fetch_ready),
      .o_fetch_ctx    (o_fetch_ctx),
      .o_fetch_tag    (o_fetch_tag),
      .i_rd_req       (rd_req),
      .i_rd_addr      (rd_addr),
      .i_rd_table     (rd_table),
      .o_rd_take      (rd_take),
      .o_rd_req_valid (o_rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (o_rd_req),
      .i_rd_valid     (i_rd_valid),
      .i_rd_last      (i_rd_last),
      .o_rd_beat      (rd_beat),
      .i_col_req      (col_req),
      .i_col_cmd      (col_cmd),
      .o_col_take     (col_take),
      .o_col_cmd_valid(o_col_cmd_valid),
      .i_col_cmd_ready(i_col_cmd_ready),
      .o_col_cmd      (o_col_cmd)
  );

  // ===========================================================================
  // Isolation holds
  // ===========================================================================

  // A command held at the column reader's port keeps the other slots'
  // commands in the arbiter.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_hold[slot] = '0;
      o_hold[slot].cmd = o_col_cmd_valid && !i_col_cmd_ready
                         && int'(o_col_cmd.tag.slot) == slot
                         && (col_req & ~(SLOTS'(1'b1) << slot)) != '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_desc_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> $onehot(desc_hit));

  a_desc_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid |-> i_desc_ctx == shadow_ctx[i_desc_tag.slot[SLOT_IDX_W-1:0]]);

  a_rd_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> int'(rd_user_slot) < SLOTS);

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_ctx_assert
    logic [SLOTS-1:0] holds;
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_holds
      assign holds[slot] = (active[slot] && active_ctx[slot] == ctx_t'(ctx)) ||
          (shadow_valid[slot] && shadow_ctx[slot] == ctx_t'(ctx));
    end

    // every job of a context sits in one slot
    a_one_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(holds));
  end
`endif

endmodule
