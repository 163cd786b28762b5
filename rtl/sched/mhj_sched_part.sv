// =============================================================================
// mhj_sched_part.sv : partitioned join phases of one plan slot
// =============================================================================

module mhj_sched_part #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    parameter int SLOT = 0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // loaded shadow, taken at commit
    input  logic                               i_commit,
    input  mhj_pkg::row_t                      i_ld_build_rows,
    input  mhj_pkg::row_t                      i_ld_probe_rows,
    input  mhj_pkg::join_type_e                i_ld_join_type,
    input  logic                         [3:0] i_ld_fanout_log2,
    input  mhj_pkg::ctx_t                      i_ld_ctx,
    input  mhj_pkg::epoch_t                    i_epoch,
    output logic                               o_bound_valid,
    output mhj_pkg::bound_t                    o_bound,
    output logic                         [2:0] o_bank_log2,
    // phases, run while the sequencer waits
    input  logic                               i_run,
    output logic                               o_done,
    input  logic                               i_release,
    // partition lock
    output logic                               o_lock_req,
    input  logic                               i_lock_grant,
    // column reader, through the sequencer
    output logic                               o_col_req,
    output logic                               o_col_probe,
    input  logic                               i_col_take,
    // partitioner
    output logic                               o_part_cmd_valid,
    output mhj_part_pkg::part_cmd_t            o_part_cmd,
    input  logic                               i_part_cmd_take,
    input  logic                               i_part_done,
    output logic                               o_info_req,
    output mhj_part_pkg::side_e                o_info_side,
    output logic                         [7:0] o_info_part,
    input  logic                               i_info_valid,
    input  mhj_part_pkg::part_info_t           i_info,
    // partition reader
    output logic                               o_read_cmd_valid,
    output mhj_part_pkg::part_read_cmd_t       o_read_cmd,
    input  logic                               i_read_cmd_take,
    // hash table
    input  logic                               i_probe_done,
    output logic                               o_scan_start,
    input  logic                               i_scan_done,
    output logic                               o_log_hold,
    output logic                               o_log_restart,
    input  logic                               i_log_quiet,
    // bank generation and chain log pages
    output logic                               o_bank_bump,
    input  logic                               i_bank_swept,
    output logic                               o_list_free,
    input  logic                               i_list_free_done
);

  import mhj_pkg::*;
  import mhj_part_pkg::*;

  localparam int BANKS = num_banks(BUILD);

  // page bound terms (interface specification, section 13.2)
  localparam int REC_PAGE_LOG2 = 7;
  localparam int IDX_PAGE_LOG2 = 10;
  localparam int NODE_PAGE_LOG2 = 7;

  if (SLOT >= num_slots(BUILD)) begin : g_slot_check
    $error("SLOT out of range for the build");
  end

  // partitions looked up ahead of the decision
  localparam int LOOK_DEPTH = 4;
  localparam int LOOK_PTR_W = $clog2(LOOK_DEPTH);

  typedef logic [LOOK_PTR_W-1:0] look_ptr_t;
  typedef logic [LOOK_PTR_W:0] look_cnt_t;

  typedef enum logic [3:0] {
    PART_IDLE,
    PART_LOCK,
    PART_SIDE_CMD,
    PART_SIDE,
    PART_DECIDE,
    PART_CLEAN,
    PART_CLEAN_FREE,
    PART_READ_CMD,
    PART_PROBE,
    PART_SCAN,
    PART_END
  } part_state_e;

  // ===========================================================================
  // Job registers
  // ===========================================================================

  row_t             build_rows_r;
  row_t             probe_rows_r;
  join_type_e       join_type_r;
  logic       [3:0] fanout_log2_r;
  ctx_t             ctx_r;

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      build_rows_r  <= i_ld_build_rows;
      probe_rows_r  <= i_ld_probe_rows;
      join_type_r   <= i_ld_join_type;
      fanout_log2_r <= i_ld_fanout_log2;
      ctx_r         <= i_ld_ctx;
    end
  end

  // ===========================================================================
  // Page bound and bank group
  // ===========================================================================

  // Three stages from the registered descriptor. Each stage holds at most a
  // three-input add, so the bound is ready four cycles after commit.
  logic         start_r;
  logic   [2:0] stage_valid_r;
  logic         bound_valid_r;
  bound_t       fanout;
  bound_t       build_data_r;
  bound_t       probe_data_r;
  bound_t       chain_pages_r;
  row_t         part_rows_r;
  bound_t       data_sum_r;
  bound_t       index_sum_r;
  logic   [2:0] bank_log2_r;
  bound_t       bound_r;

  assign fanout = bound_t'(1) << fanout_log2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r       <= 1'b0;
      stage_valid_r <= '0;
      bound_valid_r <= 1'b0;
    end else begin
      start_r       <= i_commit;
      stage_valid_r <= i_commit ? '0 : {stage_valid_r[1:0], start_r};
      if (i_commit) bound_valid_r <= 1'b0;
      else if (stage_valid_r[2]) bound_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_r) begin
      build_data_r  <= bound_t'(build_rows_r >> REC_PAGE_LOG2) + fanout;
      probe_data_r  <= bound_t'(probe_rows_r >> REC_PAGE_LOG2) + fanout;
      chain_pages_r <= bound_t'(build_rows_r >> NODE_PAGE_LOG2) + 1'b1;
      part_rows_r   <= row_t'(({1'b0, build_rows_r} + {1'b0, fanout} - 33'd1) >> fanout_log2_r);
    end
    if (stage_valid_r[0]) begin
      data_sum_r <= build_data_r + probe_data_r + chain_pages_r;
      index_sum_r <= (build_data_r >> IDX_PAGE_LOG2) + (probe_data_r >> IDX_PAGE_LOG2) +
          (fanout << 1);
      bank_log2_r <= bank_group_log2(part_rows_r, BANKS);
    end
    if (stage_valid_r[1]) bound_r <= data_sum_r + index_sum_r;
  end

  assign o_bound_valid = bound_valid_r;
  assign o_bound       = bound_r;
  assign o_bank_log2   = bank_log2_r;

  // ===========================================================================
  // Phase state
  // ===========================================================================

  part_state_e       state_r;
  logic              lock_r;
  side_e             side_r;
  logic              col_sent_r;
  logic              cmd_sent_r;
  logic        [7:0] part_r;
  logic              part_last_r;
  logic        [7:0] last_part;
  part_info_t        build_info_r;
  part_info_t        probe_info_r;
  logic              build_sent_r;
  logic              dirty_r;
  logic              scan_start_r;
  logic              list_free_r;
  logic              clean_r;
  logic              done_r;
  logic              outer_scan;
  logic              skip;

  assign last_part  = 8'((9'd1 << fanout_log2_r) - 9'd1);
  assign outer_scan = (join_type_r == JT_RIGHT) || (join_type_r == JT_FULL);

  // ===========================================================================
  // Partition lookups
  // ===========================================================================

  // Lookups run ahead of the decision by up to LOOK_DEPTH partitions, so the
  // lookup port stays busy and an empty partition costs its two lookups.
  logic             look_start;
  logic             look_active_r;
  logic       [7:0] look_part_r;
  side_e            look_side_r;
  look_cnt_t        pending_r;
  logic             look_issue;
  logic             look_reserve;
  logic             answer;
  logic             answer_probe_r;
  part_info_t       answer_build_r;
  part_info_t       pair_build_r      [LOOK_DEPTH];
  part_info_t       pair_probe_r      [LOOK_DEPTH];
  logic             pair_build_empty_r[LOOK_DEPTH];
  logic             pair_probe_empty_r[LOOK_DEPTH];
  look_ptr_t        pair_write_r;
  look_ptr_t        pair_read_r;
  look_cnt_t        pair_count_r;
  logic             pair_push;
  logic             pair_pop;
  logic             head_valid;

  assign look_start = i_run && (state_r == PART_SIDE) && i_part_done && (side_r == SIDE_PROBE);
  assign look_issue   = i_run && look_active_r &&
      ((look_side_r == SIDE_PROBE) || (pending_r != look_cnt_t'(LOOK_DEPTH)));
  assign look_reserve = look_issue && (look_side_r == SIDE_BUILD);
  assign answer = i_run && i_info_valid;
  assign pair_push = answer && answer_probe_r;
  assign head_valid = (pair_count_r != '0);
  assign pair_pop = i_run && (state_r == PART_DECIDE) && head_valid;

  // issue side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      look_active_r <= 1'b0;
      look_part_r   <= '0;
      look_side_r   <= SIDE_BUILD;
      pending_r     <= '0;
    end else begin
      if (look_start) begin
        look_active_r <= 1'b1;
        look_part_r   <= '0;
        look_side_r   <= SIDE_BUILD;
      end else if (look_issue) begin
        if (look_side_r == SIDE_BUILD) begin
          look_side_r <= SIDE_PROBE;
        end else begin
          look_side_r <= SIDE_BUILD;
          look_part_r <= look_part_r + 1'b1;
          if (look_part_r == last_part) look_active_r <= 1'b0;
        end
      end
      pending_r <= pending_r + look_cnt_t'(look_reserve) - look_cnt_t'(pair_pop);
    end
  end

  // answers come back in issue order, build side first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      answer_probe_r <= 1'b0;
      pair_write_r   <= '0;
      pair_read_r    <= '0;
      pair_count_r   <= '0;
    end else begin
      if (answer) answer_probe_r <= !answer_probe_r;
      if (pair_push) pair_write_r <= pair_write_r + 1'b1;
      if (pair_pop) pair_read_r <= pair_read_r + 1'b1;
      pair_count_r <= pair_count_r + look_cnt_t'(pair_push) - look_cnt_t'(pair_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (answer && !answer_probe_r) answer_build_r <= i_info;
    if (pair_push) begin
      pair_build_r[pair_write_r]       <= answer_build_r;
      pair_probe_r[pair_write_r]       <= i_info;
      pair_build_empty_r[pair_write_r] <= (answer_build_r.records == '0);
      pair_probe_empty_r[pair_write_r] <= (i_info.records == '0);
    end
  end

  // A partition is skipped when no pair can come from it: both sides empty,
  // an empty build side for a join that writes only matches or build rows, or
  // an empty probe side for a join that writes only probe rows.
  always_comb begin
    logic build_empty;
    logic probe_empty;
    build_empty = pair_build_empty_r[pair_read_r];
    probe_empty = pair_probe_empty_r[pair_read_r];
    skip = (build_empty && probe_empty) ||
        (build_empty && (join_type_r inside {JT_INNER, JT_SEMI, JT_RIGHT})) ||
        (probe_empty && (join_type_r inside {JT_INNER, JT_SEMI, JT_LEFT, JT_ANTI}));
  end

  always_ff @(posedge i_clk) begin
    if (pair_pop) begin
      build_info_r <= pair_build_r[pair_read_r];
      probe_info_r <= pair_probe_r[pair_read_r];
    end
  end

  // ===========================================================================
  // Phase sequence
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= PART_IDLE;
      lock_r       <= 1'b0;
      side_r       <= SIDE_BUILD;
      col_sent_r   <= 1'b0;
      cmd_sent_r   <= 1'b0;
      part_r       <= '0;
      part_last_r  <= 1'b0;
      build_sent_r <= 1'b0;
      dirty_r      <= 1'b0;
      scan_start_r <= 1'b0;
      list_free_r  <= 1'b0;
      clean_r      <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      scan_start_r <= 1'b0;
      list_free_r  <= 1'b0;
      clean_r      <= 1'b0;
      done_r       <= 1'b0;

      // The lock is held from the first phase to the slot release, so a
      // killed job has left both partition units before the next one starts.
      if (i_release) lock_r <= 1'b0;

      if (!i_run) begin
        state_r <= PART_IDLE;
        part_r  <= '0;
      end else begin
        case (state_r)
          PART_IDLE: begin
            state_r <= PART_LOCK;
            lock_r  <= 1'b1;
            dirty_r <= 1'b0;
          end

          PART_LOCK: begin
            if (i_lock_grant) begin
              state_r    <= PART_SIDE_CMD;
              side_r     <= SIDE_BUILD;
              col_sent_r <= 1'b0;
              cmd_sent_r <= 1'b0;
            end
          end

          // one side through the normalizer into the partitioner
          PART_SIDE_CMD: begin
            if (i_col_take) col_sent_r <= 1'b1;
            if (i_part_cmd_take) cmd_sent_r <= 1'b1;
            if ((col_sent_r || i_col_take) && (cmd_sent_r || i_part_cmd_take)) begin
              state_r <= PART_SIDE;
            end
          end

          PART_SIDE: begin
            if (i_part_done) begin
              if (side_r == SIDE_BUILD) begin
                state_r    <= PART_SIDE_CMD;
                side_r     <= SIDE_PROBE;
                col_sent_r <= 1'b0;
                cmd_sent_r <= 1'b0;
              end else begin
                state_r <= PART_DECIDE;
                part_r  <= '0;
              end
            end
          end

          // one partition a cycle from the lookup queue
          PART_DECIDE: begin
            if (head_valid) begin
              part_r       <= part_r + 1'b1;
              part_last_r  <= (part_r == last_part);
              build_sent_r <= 1'b0;
              if (skip) begin
                if (part_r == last_part) begin
                  state_r <= PART_END;
                  done_r  <= 1'b1;
                end
              end else if (dirty_r) begin
                state_r <= PART_CLEAN;
              end else begin
                state_r <= PART_READ_CMD;
              end
            end
          end

          // Empty buckets and an empty chain log for the next partition: the
          // log hands back its pages once every log write has its response.
          PART_CLEAN: begin
            if (i_log_quiet) begin
              state_r     <= PART_CLEAN_FREE;
              list_free_r <= 1'b1;
              clean_r     <= 1'b1;
            end
          end

          PART_CLEAN_FREE: begin
            if (i_list_free_done) begin
              state_r <= PART_READ_CMD;
              dirty_r <= 1'b0;
            end
          end

          PART_READ_CMD: begin
            if (i_read_cmd_take) begin
              if (!build_sent_r) build_sent_r <= 1'b1;
              else begin
                state_r <= PART_PROBE;
                dirty_r <= 1'b1;
              end
            end
          end

          PART_PROBE: begin
            if (i_probe_done) begin
              if (outer_scan) begin
                state_r      <= PART_SCAN;
                scan_start_r <= 1'b1;
              end else begin
                state_r <= part_last_r ? PART_END : PART_DECIDE;
                done_r  <= part_last_r;
              end
            end
          end

          PART_SCAN: begin
            if (i_scan_done) begin
              state_r <= part_last_r ? PART_END : PART_DECIDE;
              done_r  <= part_last_r;
            end
          end

          PART_END: ;

          default: state_r <= PART_IDLE;
        endcase
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Every request is gated with the run: the lock stays granted to the slot
  // release, so a command shown in the cycle the run drops would be taken.
  assign o_done           = done_r;
  assign o_lock_req       = lock_r;
  assign o_col_req        = i_run && (state_r == PART_SIDE_CMD) && !col_sent_r;
  assign o_col_probe      = (side_r == SIDE_PROBE);
  assign o_scan_start     = scan_start_r;
  assign o_log_hold       = i_run && ((state_r == PART_CLEAN) || (state_r == PART_CLEAN_FREE));
  assign o_log_restart    = clean_r;
  assign o_bank_bump      = clean_r;
  assign o_list_free      = list_free_r;

  assign o_part_cmd_valid = i_run && (state_r == PART_SIDE_CMD) && !cmd_sent_r;
  always_comb begin
    o_part_cmd.tag.slot    = slot_t'(SLOT);
    o_part_cmd.tag.epoch   = i_epoch;
    o_part_cmd.ctx         = ctx_r;
    o_part_cmd.side        = side_r;
    o_part_cmd.fanout_log2 = fanout_log2_r;
  end

  assign o_info_req       = look_issue;
  assign o_info_side      = look_side_r;
  assign o_info_part      = look_part_r;

  assign o_read_cmd_valid = i_run && (state_r == PART_READ_CMD) && i_bank_swept;
  always_comb begin
    o_read_cmd.tag.slot  = slot_t'(SLOT);
    o_read_cmd.tag.epoch = i_epoch;
    o_read_cmd.ctx       = ctx_r;
    o_read_cmd.kind      = build_sent_r ? KIND_PROBE : KIND_BUILD;
    o_read_cmd.info      = build_sent_r ? probe_info_r : build_info_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cmd_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_part_cmd_valid || o_read_cmd_valid || o_info_req) |-> i_lock_grant);

  a_quiet_without_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_run |-> !(o_col_req || o_part_cmd_valid || o_read_cmd_valid || o_info_req || o_log_hold));

  a_part_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_part_cmd_take |-> o_part_cmd_valid);

  a_read_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_cmd_take |-> o_read_cmd_valid);

  a_col_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_take && i_run |-> state_r == PART_SIDE_CMD && !col_sent_r);

  a_info_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_info_valid && i_run |-> pending_r != '0 || look_reserve);

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r <= look_cnt_t'(LOOK_DEPTH) && pair_count_r <= pending_r);

  a_pair_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_push |-> pair_count_r != look_cnt_t'(LOOK_DEPTH) || pair_pop);

  a_lookups_before_decide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_issue |-> state_r inside {PART_DECIDE, PART_CLEAN, PART_CLEAN_FREE, PART_READ_CMD,
                                     PART_PROBE, PART_SCAN});

  a_bound_before_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run |-> o_bound_valid);

  a_part_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && look_active_r |-> look_part_r <= last_part);
`endif

endmodule
