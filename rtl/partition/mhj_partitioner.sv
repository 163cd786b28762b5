// =============================================================================
// mhj_partitioner.sv : radix partitioner into scratch pages
// =============================================================================

module mhj_partitioner
  import mhj_pkg::*;
  import mhj_part_pkg::*;
#(
    parameter  build_e BUILD  = BUILD_LARGE,
    localparam int     LANES  = num_lanes(BUILD),
    localparam int     SLOTS  = num_slots(BUILD),
    localparam int     AXI_DW = axi_data_w(BUILD)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  page_t                      i_scratch_base,
    // one command a side
    input  logic                       i_cmd_valid,
    output logic                       o_cmd_ready,
    input  part_cmd_t                  i_cmd,
    // rows from the key normalizer
    input  logic                       i_beat_valid,
    output logic                       o_beat_ready,
    input  beat_hdr_t                  i_beat_hdr,
    input  norm_lane_t                 i_beat_lane    [LANES],
    // side done
    output logic                       o_done_valid,
    output job_tag_t                   o_done_tag,
    // partition lookup
    input  logic                       i_info_valid,
    input  side_e                      i_info_side,
    input  logic        [         7:0] i_info_part,
    output logic                       o_info_valid,
    output part_info_t                 o_info,
    // page draws, allocator draw port 2
    output logic                       o_draw_valid,
    input  logic                       i_draw_ready,
    output slot_t                      o_draw_slot,
    output list_t                      o_draw_list,
    input  page_idx_t                  i_draw_page,
    // write client WR_PART
    output logic                       o_wr_req_valid,
    input  logic                       i_wr_req_ready,
    output mem_req_t                   o_wr_req,
    output logic                       o_wr_data_valid,
    input  logic                       i_wr_data_ready,
    output logic        [  AXI_DW-1:0] o_wr_data,
    output logic        [AXI_DW/8-1:0] o_wr_strb,
    input  logic                       i_wr_resp_valid,
    input  logic                       i_wr_resp_err,
    input  logic        [        15:0] i_wr_resp_user,
    // slot state
    input  slot_state_t                i_slot_state   [SLOTS],
    input  logic        [   SLOTS-1:0] i_slot_clear,
    output logic        [   SLOTS-1:0] o_slot_idle
);

  // ===========================================================================
  // Geometry and types
  // ===========================================================================

  localparam int PARTS = num_partitions(BUILD);
  localparam int PART_W = $clog2(PARTS);
  localparam int FILL_W = PART_BUF_POS_W + 1;
  localparam int RANK_W = $clog2(LANES + 1);
  localparam int POS_SUM_W = FILL_W + 1;
  localparam int CLOSE_DEPTH = 16;
  localparam int CLOSE_PTR_W = $clog2(CLOSE_DEPTH);
  localparam int CLOSE_CNT_W = CLOSE_PTR_W + 1;
  localparam int IN_DEPTH = 2;
  localparam int WR_FIFO_DEPTH = 4;

  typedef logic [PART_W-1:0] part_t;
  typedef logic [PART_BUF_POS_W-1:0] pos_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [POS_SUM_W-1:0] pos_sum_t;
  typedef logic [CLOSE_PTR_W-1:0] close_ptr_t;
  typedef logic [CLOSE_CNT_W-1:0] close_cnt_t;

  typedef struct packed {
    part_t      part;
    norm_lane_t lane;
  } in_lane_t;

  typedef struct packed {
    logic                 last;
    in_lane_t [LANES-1:0] lanes;
  } in_beat_t;

  // ===========================================================================
  // Side state
  // ===========================================================================

  logic           active_r;
  job_tag_t       tag_r;
  ctx_t           ctx_r;
  side_e          side_r;
  logic     [3:0] fanout_log2_r;
  logic           in_end_r;
  logic           sweep_active_r;
  part_t          sweep_part_r;
  logic           sweep_done_r;
  logic           live;
  logic           kill;
  logic           cmd_take;
  logic           done;
  logic           done_valid_r;
  logic           page_idle;
  logic           buf_idle;
  logic           wr_quiet;

  assign live        = slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, tag_r);
  assign kill        = active_r && !live;
  assign cmd_take    = i_cmd_valid && o_cmd_ready;

  assign o_cmd_ready = i_rst_n && !active_r && page_idle && buf_idle;

  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      tag_r         <= i_cmd.tag;
      ctx_r         <= i_cmd.ctx;
      side_r        <= i_cmd.side;
      fanout_log2_r <= i_cmd.fanout_log2;
    end
  end

  // ===========================================================================
  // Input queue
  // ===========================================================================

  logic                                   beat_drop;
  logic                                   beat_ours;
  logic                                   in_ready;
  logic                                   in_push;
  in_beat_t                               in_beat;
  logic                                   head_valid;
  logic                                   head_pop;
  in_beat_t                               head;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy shows in o_ready
  logic        [$clog2(IN_DEPTH + 1)-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The input side takes liveness from a copy of the slot state one cycle old,
  // so the scheduler and the abort controller do not reach the beat ready. A
  // beat of a job killed in this cycle can still be pushed, and the queue's
  // flush on the kill discards it in the same edge. A new epoch's first beat
  // arrives long after its commit, so the late copy never drops it.
  slot_state_t                            state_r    [SLOTS];
  logic        [               SLOTS-1:0] clear_r;
  logic                                   live_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) state_r[slot] <= '0;
      clear_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) state_r[slot] <= i_slot_state[slot];
      clear_r <= i_slot_clear;
    end
  end

  assign live_late = slot_set#(SLOTS)::tag_live(state_r, clear_r, tag_r);
  assign beat_drop = !slot_set#(SLOTS)::tag_live(state_r, clear_r, i_beat_hdr.tag);
  assign beat_ours = active_r && live_late && !in_end_r && i_beat_hdr.tag == tag_r;
  assign o_beat_ready = i_rst_n && (beat_drop || (beat_ours && in_ready));
  assign in_push = i_beat_valid && o_beat_ready && !beat_drop;

  always_comb begin
    in_beat.last = i_beat_hdr.last;
    for (int lane = 0; lane < LANES; lane++) begin
      in_beat.lanes[lane].lane = i_beat_lane[lane];
      in_beat.lanes[lane].part = part_t'(part_of(i_beat_lane[lane].hash, fanout_log2_r));
    end
  end

  mhj_fifo #(
      .WIDTH($bits(in_beat_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(kill || cmd_take),
      .i_valid(in_push),
      .o_ready(in_ready),
      .i_data (in_beat),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(in_count)
  );

  // ===========================================================================
  // Buffer places for the head beat
  // ===========================================================================

  // Rows of one partition in a beat take consecutive places. A row whose
  // partition is closed, or that would pass the eighth place, waits in the
  // head beat until the buffer has been read out.
  fill_t      [ PARTS-1:0] fill_r;
  logic       [ PARTS-1:0] closed_r;
  logic       [ LANES-1:0] done_mask_r;
  logic       [ LANES-1:0] lane_live;
  part_t      [ LANES-1:0] lane_part;
  logic       [RANK_W-1:0] lane_rank     [LANES];
  pos_sum_t   [ LANES-1:0] lane_pos;
  logic       [ LANES-1:0] lane_can;
  logic       [ LANES-1:0] lane_closes;
  logic       [ LANES-1:0] lane_final;
  logic       [ LANES-1:0] lane_assign;
  logic                    step_ok;
  logic                    group_ready;
  close_cnt_t              close_count_r;
  logic                    close_room;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_live[lane] = head_valid && head.lanes[lane].lane.valid && !done_mask_r[lane];
      lane_part[lane] = head.lanes[lane].part;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_rank[lane] = '0;
      for (int other = 0; other < lane; other++) begin
        if (lane_live[other] && lane_part[other] == lane_part[lane]) begin
          lane_rank[lane] = lane_rank[lane] + 1'b1;
        end
      end
      lane_pos[lane] = pos_sum_t'(fill_r[lane_part[lane]]) + pos_sum_t'(lane_rank[lane]);
      lane_can[lane] = lane_live[lane] && !closed_r[lane_part[lane]] &&
          lane_pos[lane] < pos_sum_t'(PART_BUF_RECS);
      lane_closes[lane] = lane_can[lane] && lane_pos[lane] == pos_sum_t'(PART_BUF_RECS - 1);
    end
  end

  // the last placed row of each partition in the beat carries its fill update
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_final[lane] = lane_can[lane];
      for (int other = lane + 1; other < LANES; other++) begin
        if (lane_can[other] && lane_part[other] == lane_part[lane]) lane_final[lane] = 1'b0;
      end
    end
  end

  assign close_room  = close_count_r <= close_cnt_t'(CLOSE_DEPTH - LANES);
  assign step_ok     = head_valid && active_r && !kill && group_ready && close_room;
  assign lane_assign = step_ok ? lane_can : '0;
  assign head_pop    = step_ok && ((lane_live & ~lane_can) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill || cmd_take) done_mask_r <= '0;
    else if (head_pop) done_mask_r <= '0;
    else done_mask_r <= done_mask_r | lane_assign;
  end

  // ===========================================================================
  // Flush sweep at the side's end
  // ===========================================================================

  logic  sweep_step;
  logic  sweep_push;
  fill_t sweep_fill;
  part_t sweep_last;

  assign sweep_last = part_t'((1 << fanout_log2_r) - 1);
  assign sweep_fill = fill_r[sweep_part_r];
  assign sweep_step = sweep_active_r && !kill && close_count_r != close_cnt_t'(CLOSE_DEPTH);
  assign sweep_push = sweep_step && sweep_fill != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill || cmd_take) begin
      in_end_r       <= 1'b0;
      sweep_active_r <= 1'b0;
      sweep_part_r   <= '0;
      sweep_done_r   <= 1'b0;
    end else begin
      if (in_push && i_beat_hdr.last) in_end_r <= 1'b1;
      if (head_pop && head.last) begin
        sweep_active_r <= 1'b1;
      end
      if (sweep_step) begin
        sweep_part_r <= sweep_part_r + 1'b1;
        if (sweep_part_r == sweep_last) begin
          sweep_active_r <= 1'b0;
          sweep_done_r   <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Fill and closed tables
  // ===========================================================================

  logic  open_valid;
  part_t open_part;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill || cmd_take) begin
      fill_r   <= '0;
      closed_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_assign[lane] && lane_final[lane]) begin
          fill_r[lane_part[lane]] <= lane_closes[lane] ? '0 : fill_t'(lane_pos[lane] + 1'b1);
          if (lane_closes[lane]) closed_r[lane_part[lane]] <= 1'b1;
        end
      end
      if (sweep_push) begin
        fill_r[sweep_part_r]   <= '0;
        closed_r[sweep_part_r] <= 1'b1;
      end
      if (open_valid) closed_r[open_part] <= 1'b0;
    end
  end

  // ===========================================================================
  // Closed buffers, up to LANES a cycle
  // ===========================================================================

  part_close_t [CLOSE_DEPTH-1:0] close_q_r;
  close_ptr_t                    close_wr_r;
  close_ptr_t                    close_rd_r;
  logic        [     RANK_W-1:0] close_push_count;
  close_ptr_t                    close_slot       [LANES];
  logic                          close_pop;
  part_close_t                   close_head;

  always_comb begin
    close_push_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      close_slot[lane] = close_wr_r + close_ptr_t'(close_push_count);
      if (lane_assign[lane] && lane_closes[lane]) close_push_count = close_push_count + 1'b1;
    end
    if (sweep_push) close_push_count = RANK_W'(1);
  end

  assign close_head = close_q_r[close_rd_r];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_assign[lane] && lane_closes[lane]) begin
        close_q_r[close_slot[lane]] <= '{
            part: 8'(lane_part[lane]),
            records: (PART_BUF_POS_W + 1)'(PART_BUF_RECS)
        };
      end
    end
    if (sweep_push) begin
      close_q_r[close_wr_r] <= '{part: 8'(sweep_part_r), records: sweep_fill};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill || cmd_take) begin
      close_wr_r    <= '0;
      close_rd_r    <= '0;
      close_count_r <= '0;
    end else begin
      close_wr_r <= close_wr_r + close_ptr_t'(close_push_count);
      if (close_pop) close_rd_r <= close_rd_r + 1'b1;
      close_count_r <= close_count_r + close_cnt_t'(close_push_count) - close_cnt_t'(close_pop);
    end
  end

  // ===========================================================================
  // Page state, draws and index entries
  // ===========================================================================

  logic     wr_valid;
  logic     wr_ready;
  part_wr_t wr_item;
  logic     page_draw_busy;

  mhj_partitioner_page #(
      .BUILD(BUILD)
  ) u_page (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_scratch_base(i_scratch_base),
      .i_start       (cmd_take),
      .i_start_side  (i_cmd.side),
      .i_active      (active_r),
      .i_kill        (kill),
      .i_side        (side_r),
      .i_slot        (tag_r.slot),
      .i_close_valid (close_count_r != '0),
      .o_close_pop   (close_pop),
      .i_close       (close_head),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (wr_ready),
      .o_wr          (wr_item),
      .i_info_valid  (i_info_valid),
      .i_info_side   (i_info_side),
      .i_info_part   (i_info_part),
      .o_info_valid  (o_info_valid),
      .o_info        (o_info),
      .o_draw_valid  (o_draw_valid),
      .i_draw_ready  (i_draw_ready),
      .o_draw_slot   (o_draw_slot),
      .o_draw_list   (o_draw_list),
      .i_draw_page   (i_draw_page),
      .o_draw_busy   (page_draw_busy),
      .o_idle        (page_idle)
  );

  logic                                     queue_valid;
  logic                                     queue_pop;
  part_wr_t                                 queue_head;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy shows in o_ready
  logic     [$clog2(WR_FIFO_DEPTH + 1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mhj_fifo #(
      .WIDTH($bits(part_wr_t)),
      .DEPTH(WR_FIFO_DEPTH)
  ) u_wr_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(kill || cmd_take),
      .i_valid(wr_valid),
      .o_ready(wr_ready),
      .i_data (wr_item),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  // ===========================================================================
  // Buffers, read-out and scratch writes
  // ===========================================================================

  logic      [LANES-1:0] group_valid;
  pos_t      [LANES-1:0] group_bank;
  part_t     [LANES-1:0] group_part;
  part_rec_t             group_rec   [LANES];

  // Each partition starts its buffer on its own bank, so rows of different
  // partitions collide less often in the first places.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      group_valid[lane] = lane_assign[lane];
      group_bank[lane]  = pos_t'(lane_pos[lane]) + pos_t'(lane_part[lane]);
      group_part[lane]  = lane_part[lane];
      group_rec[lane]   = part_rec_pack(head.lanes[lane].lane);
    end
  end

  mhj_partitioner_buf #(
      .BUILD(BUILD)
  ) u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (kill || cmd_take),
      .i_count_en     (active_r && !kill),
      .i_tag          (tag_r),
      .i_ctx          (ctx_r),
      .i_group_valid  (group_valid),
      .o_group_ready  (group_ready),
      .i_group_bank   (group_bank),
      .i_group_part   (group_part),
      .i_group_rec    (group_rec),
      .i_wr_valid     (queue_valid),
      .o_wr_pop       (queue_pop),
      .i_wr           (queue_head),
      .o_open_valid   (open_valid),
      .o_open_part    (open_part),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data),
      .o_wr_strb      (o_wr_strb),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_user (i_wr_resp_user),
      .o_quiet        (wr_quiet),
      .o_idle         (buf_idle)
  );

  // ===========================================================================
  // Completion and slot idle
  // ===========================================================================

  assign done = active_r && !kill && sweep_done_r && close_count_r == '0 && !queue_valid &&
      page_idle && buf_idle && wr_quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= done;
      if (cmd_take) active_r <= 1'b1;
      else if (kill || done) active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done) o_done_tag <= tag_r;
  end

  assign o_done_valid = i_rst_n && done_valid_r;

  // The job's buffers, draws and issued bursts all belong to tag_r.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !(tag_r.slot == slot_t'(slot) &&
                            (active_r || !page_idle || !buf_idle || page_draw_busy));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  logic [31:0] rows_in_r;
  logic [31:0] rows_placed_r;
  logic [31:0] rows_closed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_take || kill) begin
      rows_in_r     <= '0;
      rows_placed_r <= '0;
      rows_closed_r <= '0;
    end else begin
      if (in_push) rows_in_r <= rows_in_r + unsigned'($countones(valid_mask(i_beat_lane)));
      rows_placed_r <= rows_placed_r + unsigned'($countones(lane_assign));
      rows_closed_r <= rows_closed_r + (unsigned'($countones(lane_assign & lane_closes)) << 3) +
          (sweep_push ? 32'(sweep_fill) : 32'd0);
    end
  end

  function automatic logic [LANES-1:0] valid_mask(norm_lane_t lanes[LANES]);
    logic [LANES-1:0] mask;
    for (int lane = 0; lane < LANES; lane++) mask[lane] = lanes[lane].valid;
    return mask;
  endfunction

  a_part_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_push |-> int'(fanout_log2_r) <= $clog2(PARTS));

  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_ok |-> (lane_assign & ~lane_live) == '0);

  a_close_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(close_count_r) + int'(close_push_count) <= CLOSE_DEPTH);

  a_close_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_pop |-> close_count_r != '0);

  a_one_close_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_push |-> lane_assign == '0);

  a_open_was_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_valid |-> closed_r[open_part]);

  // every row placed is in exactly one open buffer or one closed buffer
  a_rows_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && !kill |-> rows_placed_r <= rows_in_r && rows_closed_r <= rows_placed_r);

  // A slot cleared in the previous cycle may still show its old job as
  // active, and that job's beats are dropped.
  a_late_state_keeps_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear | clear_r, i_beat_hdr.tag)
      |-> !beat_drop);

  a_dead_push_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_push && kill |=> !head_valid);

  a_rows_all_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done |-> rows_closed_r == rows_in_r && rows_placed_r == rows_in_r);

  a_cmd_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_take |-> !active_r);

  a_beat_of_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_push |-> i_beat_hdr.kind == (side_r == SIDE_BUILD ? KIND_PART_BUILD : KIND_PART_PROBE));

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&o_slot_idle) |-> wr_quiet);
  // verilog_format: on
`endif

  /* verilator lint_off UNUSEDSIGNAL */  // errors end the job at the memory port
  logic unused_resp;
  assign unused_resp = i_wr_resp_err;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
