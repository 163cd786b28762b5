// =============================================================================
// mhj_run_writer.sv : writes sorted runs and run lists to scratch
// =============================================================================

module mhj_run_writer
  import mhj_pkg::*;
  import mhj_sort_pkg::*;
#(
    parameter  build_e BUILD  = BUILD_LARGE,
    localparam int     LANES  = num_lanes(BUILD),
    localparam int     SLOTS  = num_slots(BUILD),
    localparam int     AXI_DW = axi_data_w(BUILD)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  page_t                      i_scratch_base,
    // one command a generation
    input  logic                       i_cmd_valid,
    output logic                       o_cmd_ready,
    input  run_cmd_t                   i_cmd,
    // record beats from the run generator or the merge tree
    input  logic                       i_rec_valid,
    output logic                       o_rec_ready,
    input  rec_hdr_t                   i_rec_hdr,
    input  sort_rec_t                  i_rec          [LANES],
    // page draws, allocator draw port 1
    output logic                       o_draw_valid,
    input  logic                       i_draw_ready,
    output slot_t                      o_draw_slot,
    output list_t                      o_draw_list,
    input  page_idx_t                  i_draw_page,
    // write client WR_RUN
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
    // generation done
    output logic                       o_done_valid,
    output run_done_t                  o_done,
    // slot state
    input  slot_state_t                i_slot_state   [SLOTS],
    input  logic        [   SLOTS-1:0] i_slot_clear,
    output logic        [   SLOTS-1:0] o_slot_idle
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_UNITS = AXI_DW / REC_W;
  localparam int UNITS_W = $clog2(BEAT_UNITS + 1);
  localparam int PAGE_BEAT_W = $clog2(PAGE_BYTES / BEAT_BYTES);
  localparam int PAGE_UNIT_W = $clog2(PAGE_BYTES / REC_BYTES);
  localparam int UNIT_OFF_W = $clog2(REC_BYTES);
  localparam int LANE_CNT_W = $clog2(LANES + 1);
  localparam int POS_W = 32;
  localparam int ORD_W = POS_W - PAGE_UNIT_W;
  localparam int BURSTS_W = 8;
  localparam logic STREAM_DATA = 1'b0;
  localparam logic STREAM_LIST = 1'b1;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ORD_W-1:0] ord_t;
  typedef logic [PAGE_UNIT_W:0] in_page_t;

  // ===========================================================================
  // Input buffer
  // ===========================================================================

  // Offered records enter a two-entry buffer whose ready is its registered
  // count, so the slot state and the header reach no ready outside the
  // writer. A record of a job killed while buffered is dropped at the head.
  localparam int BUFFER_DEPTH = 2;
  localparam int REC_ENTRY_W = $bits(rec_hdr_t) + LANES * REC_W;
  localparam int BUF_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam logic [BUF_COUNT_W-1:0] BUF_FULL = BUF_COUNT_W'(BUFFER_DEPTH);

  logic      [REC_ENTRY_W-1:0] in_entry;
  logic      [REC_ENTRY_W-1:0] head_entry;
  logic                        buf_ready;
  logic      [BUF_COUNT_W-1:0] buf_count;
  logic                        rec_valid;
  logic                        rec_ready;
  rec_hdr_t                    rec_hdr;
  sort_rec_t                   rec_lane   [LANES];

  // Lane 0 sits at the bottom of an entry
  always_comb begin
    in_entry[REC_ENTRY_W-1-:$bits(rec_hdr_t)] = i_rec_hdr;
    rec_hdr = head_entry[REC_ENTRY_W-1-:$bits(rec_hdr_t)];
    for (int lane = 0; lane < LANES; lane++) begin
      in_entry[lane*REC_W+:REC_W] = i_rec[lane];
      rec_lane[lane] = head_entry[lane*REC_W+:REC_W];
    end
  end

  mhj_fifo #(
      .WIDTH(REC_ENTRY_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_in_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_rec_valid),
      .o_ready(buf_ready),
      .i_data (in_entry),
      .o_valid(rec_valid),
      .i_ready(rec_ready),
      .o_data (head_entry),
      .o_count(buf_count)
  );

  assign o_rec_ready = buf_ready && i_rst_n;

  // ===========================================================================
  // Generation state
  // ===========================================================================

  logic     active_r;
  job_tag_t tag_r;
  ctx_t     ctx_r;
  list_t    list_r;
  logic     end_seen_r;
  logic     live;
  logic     kill;
  logic     cmd_take;
  logic     gen_reset;
  logic     done;

  assign live      = slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, tag_r);
  assign kill      = active_r && !live;
  assign cmd_take  = i_cmd_valid && o_cmd_ready;
  assign gen_reset = kill || cmd_take;

  // ===========================================================================
  // Page draws
  // ===========================================================================

  // One draw is raised at a time and held until the allocator answers, even
  // when the job dies meanwhile. Each stream has at most one page pending, so
  // a completed draw belongs to the one waiting page of its stream.
  logic  draw_busy_r;
  logic  draw_stream_r;
  logic  draw_live_r;
  list_t draw_list_r;
  slot_t draw_slot_r;
  logic  draw_done;
  logic  data_drawn;
  logic  list_drawn;
  logic  data_req_r;
  logic  list_req_r;
  logic  data_req_set;
  logic  list_req_set;

  assign o_draw_valid = draw_busy_r;
  assign o_draw_slot  = draw_slot_r;
  assign o_draw_list  = draw_list_r;
  assign draw_done    = draw_busy_r && i_draw_ready;
  assign data_drawn   = draw_done && draw_live_r && !kill && draw_stream_r == STREAM_DATA;
  assign list_drawn   = draw_done && draw_live_r && !kill && draw_stream_r == STREAM_LIST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draw_busy_r <= 1'b0;
      draw_live_r <= 1'b0;
      data_req_r  <= 1'b0;
      list_req_r  <= 1'b0;
    end else begin
      if (draw_done) begin
        draw_busy_r <= 1'b0;
        draw_live_r <= 1'b0;
      end else if (!draw_busy_r && data_req_r && !kill) begin
        draw_busy_r   <= 1'b1;
        draw_live_r   <= 1'b1;
        draw_stream_r <= STREAM_DATA;
        draw_list_r   <= list_r;
        draw_slot_r   <= tag_r.slot;
        data_req_r    <= 1'b0;
      end else if (!draw_busy_r && list_req_r && !kill) begin
        draw_busy_r   <= 1'b1;
        draw_live_r   <= 1'b1;
        draw_stream_r <= STREAM_LIST;
        draw_list_r   <= list_t'(LIST_RUN_LIST);
        draw_slot_r   <= tag_r.slot;
        list_req_r    <= 1'b0;
      end
      if (kill) draw_live_r <= 1'b0;
      if (data_req_set) data_req_r <= 1'b1;
      if (list_req_set) list_req_r <= 1'b1;
      if (gen_reset) begin
        data_req_r <= 1'b0;
        list_req_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Record beats
  // ===========================================================================

  logic      [LANE_CNT_W-1:0] rec_count;
  logic                       rec_drop;
  logic                       rec_store;
  logic                       rec_ends_run;
  logic                       rec_new_page;
  logic                       data_pack_ready;
  logic                       entry_valid_r;
  pos_t                       pos_r;
  logic      [          31:0] runs_r;
  logic                       run_open_r;
  pos_t                       run_start_r;
  page_idx_t                  run_page_r;
  logic                       run_page_valid_r;
  logic                       data_started_r;
  page_idx_t                  data_page_r;
  logic                       data_page_valid_r;
  page_idx_t                  data_prev_page_r;
  ord_t                       data_ord_r;
  in_page_t                   in_page_end;

  assign rec_count = LANE_CNT_W'(unsigned'($countones(rec_hdr.mask[LANES-1:0])));

  // The beat takes a new page when one of its records starts a page.
  assign in_page_end = in_page_t'(pos_r[PAGE_UNIT_W-1:0]) + in_page_t'(rec_count);
  assign rec_new_page = rec_count != '0 &&
      (pos_r[PAGE_UNIT_W-1:0] == '0 || in_page_end > in_page_t'(1 << PAGE_UNIT_W));
  assign rec_ends_run = rec_hdr.run_last || rec_hdr.last;
  assign rec_drop = !slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, rec_hdr.tag);

  always_comb begin
    if (!i_rst_n) rec_ready = 1'b0;
    else if (rec_drop) rec_ready = 1'b1;
    else
      rec_ready = active_r && !kill && !end_seen_r && rec_hdr.tag == tag_r &&
        data_pack_ready && (!rec_new_page || !data_started_r || data_page_valid_r) &&
        (!rec_ends_run || !entry_valid_r);
  end

  assign rec_store    = rec_valid && rec_ready && !rec_drop;
  assign data_req_set = rec_store && rec_new_page;

  // Page of a run that starts in this beat, or of the open run
  page_idx_t start_page;
  logic      start_page_valid;
  page_idx_t open_page;
  logic      open_page_valid;

  always_comb begin
    if (pos_r[PAGE_UNIT_W-1:0] == '0) begin
      start_page       = data_page_r;
      start_page_valid = 1'b0;
    end else if (data_page_valid_r) begin
      start_page       = data_page_r;
      start_page_valid = 1'b1;
    end else begin
      start_page       = i_draw_page;
      start_page_valid = data_drawn;
    end
    if (run_page_valid_r) begin
      open_page       = run_page_r;
      open_page_valid = 1'b1;
    end else begin
      open_page       = i_draw_page;
      open_page_valid = data_drawn;
    end
  end

  // Run list entry waiting for its start page and for the list packer
  pos_t      entry_count_r;
  pos_t      entry_offset_r;
  page_idx_t entry_page_r;
  logic      entry_page_valid_r;
  logic      entry_has_r;
  logic      entry_last_r;
  logic      entry_take;
  pos_t      rec_run_start;

  assign rec_run_start = run_open_r ? run_start_r : pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || gen_reset) begin
      pos_r             <= '0;
      runs_r            <= '0;
      run_open_r        <= 1'b0;
      run_page_valid_r  <= 1'b0;
      data_started_r    <= 1'b0;
      data_page_valid_r <= 1'b0;
      entry_valid_r     <= 1'b0;
      end_seen_r        <= 1'b0;
    end else begin
      if (data_drawn) begin
        data_page_r       <= i_draw_page;
        data_page_valid_r <= 1'b1;
      end
      if (run_open_r && !run_page_valid_r && data_drawn) begin
        run_page_r       <= i_draw_page;
        run_page_valid_r <= 1'b1;
      end
      if (entry_valid_r && !entry_page_valid_r && data_drawn) begin
        entry_page_r       <= i_draw_page;
        entry_page_valid_r <= 1'b1;
      end
      if (entry_take) entry_valid_r <= 1'b0;

      if (rec_store) begin
        pos_r <= pos_r + pos_t'(rec_count);
        if (rec_hdr.last) end_seen_r <= 1'b1;
        if (rec_new_page) begin
          data_started_r    <= 1'b1;
          data_page_valid_r <= 1'b0;
          data_prev_page_r  <= data_page_r;
          data_ord_r        <= ord_t'((pos_r + pos_t'(rec_count) - 1'b1) >> PAGE_UNIT_W);
        end
        if (!run_open_r && rec_count != '0 && !rec_ends_run) begin
          run_open_r       <= 1'b1;
          run_start_r      <= pos_r;
          run_page_r       <= start_page;
          run_page_valid_r <= start_page_valid;
        end
        if (rec_ends_run) begin
          run_open_r         <= 1'b0;
          run_page_valid_r   <= 1'b0;
          entry_valid_r      <= 1'b1;
          entry_has_r        <= rec_count != '0 || run_open_r;
          entry_last_r       <= rec_hdr.last;
          entry_count_r      <= pos_r + pos_t'(rec_count) - rec_run_start;
          entry_offset_r     <= pos_t'({rec_run_start[PAGE_UNIT_W-1:0], {UNIT_OFF_W{1'b0}}});
          entry_page_r       <= run_open_r ? open_page : start_page;
          entry_page_valid_r <= run_open_r ? open_page_valid : start_page_valid;
          if (rec_count != '0 || run_open_r) runs_r <= runs_r + 1'b1;
          else entry_page_valid_r <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Data packer
  // ===========================================================================

  sort_rec_t [     LANES-1:0] rec_units;
  logic                       data_valid;
  logic                       data_ready;
  logic      [   UNITS_W-1:0] data_count;
  sort_rec_t [BEAT_UNITS-1:0] data_units;
  logic                       data_last;
  logic                       data_idle;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) rec_units[lane] = rec_lane[lane];
  end

  mhj_run_writer_pack #(
      .IN    (LANES),
      .OUT   (BEAT_UNITS),
      .UNIT_W(REC_W)
  ) u_data_pack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(kill),
      .i_valid(rec_store),
      .o_ready(data_pack_ready),
      .i_count(rec_count),
      .i_units(rec_units),
      .i_last (rec_hdr.last),
      .o_valid(data_valid),
      .i_ready(data_ready),
      .o_count(data_count),
      .o_units(data_units),
      .o_last (data_last),
      .o_idle (data_idle)
  );

  // ===========================================================================
  // Run list packer
  // ===========================================================================

  pos_t                                   list_count_r;
  logic                                   list_started_r;
  page_idx_t                              list_page_r;
  logic                                   list_page_valid_r;
  page_idx_t                              list_prev_page_r;
  ord_t                                   list_ord_r;
  page_idx_t                              list_first_r;
  logic                                   list_first_valid_r;
  logic                                   list_pack_ready;
  logic                                   entry_ready;
  logic                                   entry_new_page;
  run_entry_t                             entry;
  logic                                   list_valid;
  logic                                   list_ready;
  logic       [   UNITS_W-1:0]            list_count;
  logic       [BEAT_UNITS-1:0][REC_W-1:0] list_units;
  logic                                   list_last;
  logic                                   list_idle;

  assign entry_new_page = entry_has_r && list_count_r[PAGE_UNIT_W-1:0] == '0;
  assign entry_ready    = entry_valid_r && (entry_page_valid_r || !entry_has_r) && !kill &&
      (!entry_new_page || !list_started_r || list_page_valid_r);
  assign entry_take = entry_ready && list_pack_ready;
  assign list_req_set = entry_take && entry_new_page;

  always_comb begin
    entry        = '0;
    entry.page   = 32'(entry_page_r);
    entry.offset = entry_offset_r;
    entry.count  = entry_count_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || gen_reset) begin
      list_count_r       <= '0;
      list_started_r     <= 1'b0;
      list_page_valid_r  <= 1'b0;
      list_first_valid_r <= 1'b0;
    end else begin
      if (list_drawn) begin
        list_page_r       <= i_draw_page;
        list_page_valid_r <= 1'b1;
        if (!list_first_valid_r) begin
          list_first_r       <= i_draw_page;
          list_first_valid_r <= 1'b1;
        end
      end
      if (entry_take && entry_has_r) begin
        list_count_r <= list_count_r + 1'b1;
        if (entry_new_page) begin
          list_started_r    <= 1'b1;
          list_page_valid_r <= 1'b0;
          list_prev_page_r  <= list_page_r;
          list_ord_r        <= ord_t'(list_count_r >> PAGE_UNIT_W);
        end
      end
    end
  end

  mhj_run_writer_pack #(
      .IN    (1),
      .OUT   (BEAT_UNITS),
      .UNIT_W(REC_W)
  ) u_list_pack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(kill),
      .i_valid(entry_take),
      .o_ready(list_pack_ready),
      .i_count(entry_has_r),
      .i_units(run_entry_pack(entry)),
      .i_last (entry_last_r),
      .o_valid(list_valid),
      .i_ready(list_ready),
      .o_count(list_count),
      .o_units(list_units),
      .o_last (list_last),
      .o_idle (list_idle)
  );

  // ===========================================================================
  // Beats into the burst buffer
  // ===========================================================================

  // Run-list beats go first. A beat's page is the current page of its stream
  // or the one before, because a packer holds less than a page.
  pos_t                        data_beat_r;
  pos_t                        list_beat_r;
  logic                        item_valid;
  logic                        item_ready;
  logic                        item_stream;
  logic      [    UNITS_W-1:0] item_units;
  logic      [     AXI_DW-1:0] item_data;
  logic                        item_last;
  logic      [PAGE_BEAT_W-1:0] item_beat;
  page_idx_t                   item_page;
  logic                        item_page_valid;
  ord_t                        item_ord;
  logic                        item_closed;

  always_comb begin
    if (list_valid) begin
      item_valid  = 1'b1;
      item_stream = STREAM_LIST;
      item_units  = list_count;
      for (int unit = 0; unit < BEAT_UNITS; unit++) item_data[unit*REC_W+:REC_W] = list_units[unit];
      item_last = list_last;
      item_beat = list_beat_r[PAGE_BEAT_W-1:0];
      item_ord  = ord_t'(list_beat_r >> PAGE_BEAT_W);
      if (item_ord == list_ord_r) begin
        item_page       = list_page_r;
        item_page_valid = list_page_valid_r;
      end else begin
        item_page       = list_prev_page_r;
        item_page_valid = 1'b1;
      end
    end else begin
      item_valid  = data_valid;
      item_stream = STREAM_DATA;
      item_units  = data_count;
      for (int unit = 0; unit < BEAT_UNITS; unit++) item_data[unit*REC_W+:REC_W] = data_units[unit];
      item_last = data_last;
      item_beat = data_beat_r[PAGE_BEAT_W-1:0];
      item_ord  = ord_t'(data_beat_r >> PAGE_BEAT_W);
      if (item_ord == data_ord_r) begin
        item_page       = data_page_r;
        item_page_valid = data_page_valid_r;
      end else begin
        item_page       = data_prev_page_r;
        item_page_valid = 1'b1;
      end
    end
  end

  assign list_ready = item_ready;
  assign data_ready = item_ready && !list_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || gen_reset) begin
      data_beat_r <= '0;
      list_beat_r <= '0;
    end else if (item_valid && item_ready && item_units != '0) begin
      if (item_stream == STREAM_LIST) list_beat_r <= list_beat_r + 1'b1;
      else data_beat_r <= data_beat_r + 1'b1;
    end
  end

  logic [SLOTS-1:0] burst_busy;

  mhj_run_writer_burst #(
      .BUILD(BUILD)
  ) u_burst (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_scratch_base   (i_scratch_base),
      .i_slot_state     (i_slot_state),
      .i_slot_clear     (i_slot_clear),
      .i_item_valid     (item_valid && active_r),
      .o_item_ready     (item_ready),
      .i_item_stream    (item_stream),
      .i_item_has_data  (item_units != '0),
      .i_item_close     (item_last),
      .i_item_beat      (item_beat),
      .i_item_units     (item_units),
      .i_item_data      (item_data),
      .i_item_page      (item_page),
      .i_item_page_valid(item_page_valid),
      .i_item_tag       (tag_r),
      .i_item_ctx       (ctx_r),
      .i_page_valid     (data_drawn || list_drawn),
      .i_page_stream    (draw_stream_r),
      .i_page           (i_draw_page),
      .o_closed         (item_closed),
      .o_wr_req_valid   (o_wr_req_valid),
      .i_wr_req_ready   (i_wr_req_ready),
      .o_wr_req         (o_wr_req),
      .o_wr_data_valid  (o_wr_data_valid),
      .i_wr_data_ready  (i_wr_data_ready),
      .o_wr_data        (o_wr_data),
      .o_wr_strb        (o_wr_strb),
      .o_slot_busy      (burst_busy)
  );

  // ===========================================================================
  // Write responses and completion
  // ===========================================================================

  // Error responses end the job through the memory port, so they count as
  // answered here.
  logic [BURSTS_W-1:0] bursts_r;
  logic                resp_match;

  assign resp_match = i_wr_resp_valid && active_r && job_tag_t'(i_wr_resp_user[$bits(
      job_tag_t
  )-1:0]) == tag_r;

  assign done = active_r && !kill && end_seen_r && data_idle && list_idle && !entry_valid_r &&
      !data_req_r && !list_req_r && !draw_busy_r && bursts_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      bursts_r     <= '0;
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= done;
      if (gen_reset) bursts_r <= '0;
      else bursts_r <= bursts_r + BURSTS_W'(item_closed) - BURSTS_W'(resp_match);
      if (cmd_take) active_r <= 1'b1;
      else if (kill || done) active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      tag_r  <= i_cmd.tag;
      ctx_r  <= i_cmd.ctx;
      list_r <= i_cmd.list;
    end
    if (done) begin
      o_done.tag       <= tag_r;
      o_done.runs      <= runs_r;
      o_done.list_page <= list_first_valid_r ? list_first_r : '0;
      o_done.records   <= pos_r;
    end
  end

  assign o_cmd_ready = i_rst_n && !active_r && !draw_busy_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !burst_busy[slot] &&
          !(active_r && tag_r.slot == slot_t'(slot)) &&
          !(draw_busy_r && draw_slot_r == slot_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_draw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_draw_valid && !i_draw_ready |=> o_draw_valid && $stable(o_draw_slot) &&
      $stable(o_draw_list));

  a_one_data_page_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_req_set |-> !data_req_r && !(draw_busy_r && draw_live_r && draw_stream_r == STREAM_DATA));

  a_one_list_page_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_req_set |-> !list_req_r && !(draw_busy_r && draw_live_r && draw_stream_r == STREAM_LIST));

  a_mask_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_store |-> (rec_hdr.mask >> rec_count) == '0);

  a_last_ends_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_store && rec_hdr.last && rec_count != '0 |-> rec_hdr.run_last);

  a_item_page_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_valid && active_r && item_units != '0 |->
      item_ord == (item_stream ? list_ord_r : data_ord_r) ||
      item_ord + 1'b1 == (item_stream ? list_ord_r : data_ord_r));

  a_bursts_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_match |-> bursts_r != '0 || item_closed);

  a_beat_of_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_valid && !rec_drop && active_r && !kill |-> rec_hdr.tag == tag_r);

  a_ready_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_ready == (buf_count != BUF_FULL));

  a_dead_head_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid && rec_drop |-> rec_ready);

  a_cmd_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_take |-> !active_r);
  // verilog_format: on
`endif

  // Error responses end the job through the memory port, which is all the
  // writer needs, so the flag is only carried for the port list.
  /* verilator lint_off UNUSEDSIGNAL */  // error flag and spare user bits
  logic unused_resp;
  assign unused_resp = i_wr_resp_err || (|i_wr_resp_user[15:$bits(job_tag_t)]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
