// =============================================================================
// mhj_part_reader.sv : partition read-back through index pages
// =============================================================================

module mhj_part_reader
  import mhj_pkg::*;
  import mhj_part_pkg::*;
#(
    parameter  build_e BUILD  = BUILD_LARGE,
    localparam int     SLOTS  = num_slots(BUILD),
    localparam int     LANES  = num_lanes(BUILD),
    localparam int     AXI_DW = axi_data_w(BUILD)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // command
    input  logic                            i_cmd_valid,
    output logic                            o_cmd_ready,
    input  part_read_cmd_t                  i_cmd,
    input  page_t                           i_scratch_base,
    // read client RD_PART
    output logic                            o_rd_req_valid,
    input  logic                            i_rd_req_ready,
    output mem_req_t                        o_rd_req,
    input  logic                            i_rd_valid,
    input  logic           [    AXI_DW-1:0] i_rd_data,
    input  logic                            i_rd_err,
    input  logic                            i_rd_last,
    input  logic           [MEM_USER_W-1:0] i_rd_user,
    input  logic           [ RD_BEAT_W-1:0] i_rd_beat,
    // record beats
    output logic                            o_beat_valid,
    input  logic                            i_beat_ready,
    output beat_hdr_t                       o_beat_hdr,
    output norm_lane_t                      o_beat_lane   [LANES],
    // slots
    input  slot_state_t                     i_slot_state  [SLOTS],
    input  logic           [     SLOTS-1:0] i_slot_clear,
    output logic           [     SLOTS-1:0] o_slot_idle
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int BEAT_RECS = BEAT_BYTES / PART_REC_BYTES;
  localparam int REC_LOG2 = $clog2(BEAT_RECS);
  localparam int OUT_BEATS = LANES / BEAT_RECS;
  localparam int READ_W = $clog2(OUT_BEATS + 1);
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int POS_W = $clog2(PAGE_BEATS);
  localparam int READ_BEATS = mhj_mem_port_pkg::RD_MAX_BYTES / BEAT_BYTES;
  localparam int READ_RECS = READ_BEATS * BEAT_RECS;
  localparam int LEN_W = $clog2(READ_BEATS + 1);
  localparam int CREDITS = mhj_mem_port_pkg::rd_credit(BUILD, RD_PART);
  localparam int BUF_BEATS = CREDITS * READ_BEATS;
  localparam int BUF_CNT_W = $clog2(BUF_BEATS + 1);
  localparam int OUTSTANDING_W = $clog2(CREDITS + 1);
  localparam int IDX_ENTRIES = BEAT_BYTES / PART_IDX_BYTES;
  localparam int IDX_SLOTS = 4;
  localparam int IDX_PTR_W = $clog2(IDX_SLOTS);
  localparam int IDX_POS_W = $clog2(IDX_ENTRIES);
  localparam int TAKE_W = $clog2(IDX_ENTRIES + 1);
  localparam int PAGES_W = ROW_W - $clog2(PART_PAGE_RECS) + 1;
  localparam int GEN_W = 3;

  typedef logic [PAGES_W-1:0] pages_t;
  typedef logic [IDX_PTR_W-1:0] idx_ptr_t;
  typedef logic [IDX_PTR_W:0] idx_cnt_t;
  typedef logic [BUF_CNT_W-1:0] buf_cnt_t;

  // The generation drops beats of a command that ended, which the port can
  // still deliver for a few cycles after a kill.
  typedef struct packed {
    logic [GEN_W-1:0]                   gen;
    logic                               index;
    logic                               link;
    logic [MEM_USER_W-GEN_W-TAKE_W-3:0] spare;
    logic [TAKE_W-1:0]                  take;
  } user_t;

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_DROP,
    S_FLUSH
  } state_e;

  // ===========================================================================
  // Command and slot state
  // ===========================================================================

  state_e                    state_r;
  job_tag_t                  tag_r;
  ctx_t                      ctx_r;
  logic     [     GEN_W-1:0] gen_r;
  logic     [SLOT_IDX_W-1:0] job_slot;
  logic                      live;
  logic                      busy;
  logic                      out_busy;
  logic                      out_done;
  logic     [    READ_W-1:0] out_read_beats;
  logic                      cmd_take;
  logic                      run;
  logic                      flush;

  assign job_slot    = SLOT_IDX_W'(tag_r.slot);
  assign live        = beat_live(i_slot_state[job_slot], tag_r.epoch) && !i_slot_clear[job_slot];
  assign busy        = state_r != S_IDLE || out_busy;
  assign o_cmd_ready = !busy && i_rst_n;
  assign cmd_take    = i_cmd_valid && o_cmd_ready;
  assign run         = state_r == S_RUN && live;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !busy || job_slot != SLOT_IDX_W'(unsigned'(slot));
    end
  end

  // ===========================================================================
  // Arriving beats
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // spare user bits are never read back
  user_t                     rd_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      beat_ours;
  logic                      beat_error;
  logic                      index_arrive;
  logic                      record_arrive;
  logic                      request_done;
  logic                      request_take;
  logic  [OUTSTANDING_W-1:0] outstanding_r;

  assign rd_user = user_t'(i_rd_user);
  assign beat_ours = i_rd_valid && rd_user.gen == gen_r && (state_r == S_RUN || state_r == S_DROP);
  assign beat_error = beat_ours && i_rd_err && state_r == S_RUN;
  assign index_arrive = beat_ours && run && !i_rd_err && rd_user.index;
  assign record_arrive = beat_ours && run && !i_rd_err && !rd_user.index;
  assign request_done = beat_ours && i_rd_last;
  assign request_take = o_rd_req_valid && i_rd_req_ready;

  // A read error ends the job through the memory port, so the reader only
  // stops and lets the rest of the command's beats pass unused.
  assign flush = state_r == S_RUN && (!live || beat_error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_take || state_r == S_FLUSH) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(request_take) - OUTSTANDING_W'(request_done);
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      gen_r   <= '0;
      tag_r   <= '0;
      ctx_r   <= '0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (cmd_take) begin
            state_r <= S_RUN;
            tag_r   <= i_cmd.tag;
            ctx_r   <= i_cmd.ctx;
            gen_r   <= gen_r + 1'b1;
          end
        end

        S_RUN: begin
          if (!live) state_r <= S_FLUSH;
          else if (beat_error) state_r <= S_DROP;
          else if (out_done) state_r <= S_IDLE;
        end

        S_DROP: begin
          if (!live) state_r <= S_FLUSH;
          else if (outstanding_r == '0 && !o_rd_req_valid) state_r <= S_IDLE;
        end

        // A request already offered stays until the port takes it, because
        // the handshake does not allow it to be withdrawn.
        S_FLUSH: begin
          if (!o_rd_req_valid) state_r <= S_IDLE;
        end

        default: state_r <= S_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Index pages
  // ===========================================================================

  // Index reads are one beat each, which covers IDX_ENTRIES record pages. Its
  // entries wait in a small ring of beat slots, reserved at issue.
  pages_t                                     idx_left_r;
  page_t                                      idx_base_r;
  logic      [    POS_W-1:0]                  idx_beat_r;
  logic                                       link_wait_r;
  page_idx_t [IDX_SLOTS-1:0][IDX_ENTRIES-1:0] idx_entry_r;
  logic      [IDX_SLOTS-1:0][     TAKE_W-1:0] idx_count_r;
  idx_ptr_t                                   idx_wr_r;
  idx_ptr_t                                   idx_rd_r;
  logic      [IDX_POS_W-1:0]                  idx_pos_r;
  idx_cnt_t                                   idx_used_r;
  idx_cnt_t                                   idx_filled_r;

  logic                                       idx_last_beat;
  pages_t                                     idx_cap;
  pages_t                                     idx_take;
  logic                                       idx_link;
  logic                                       idx_want;
  logic                                       idx_issue;
  logic                                       idx_pop;
  logic                                       next_load;

  always_comb begin
    idx_last_beat = idx_beat_r == POS_W'(unsigned'(PAGE_BEATS - 1));
    idx_cap       = idx_last_beat ? pages_t'(IDX_ENTRIES - 1) : pages_t'(IDX_ENTRIES);
    idx_take      = (idx_left_r < idx_cap) ? idx_left_r : idx_cap;
    idx_link      = idx_last_beat && idx_left_r > idx_cap;
    idx_want      = run && idx_left_r != '0 && !link_wait_r && int'(idx_used_r) < IDX_SLOTS;
  end

  assign idx_pop = next_load && 32'(idx_pos_r) + 1 == 32'(idx_count_r[idx_rd_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      idx_left_r   <= '0;
      idx_beat_r   <= '0;
      link_wait_r  <= 1'b0;
      idx_wr_r     <= '0;
      idx_rd_r     <= '0;
      idx_pos_r    <= '0;
      idx_used_r   <= '0;
      idx_filled_r <= '0;
    end else if (cmd_take) begin
      idx_left_r   <= pages_t'((33'(i_cmd.info.records) + 33'(unsigned'(PART_PAGE_RECS - 1)))
                               >> $clog2(
          PART_PAGE_RECS
      ));
      idx_beat_r <= '0;
      link_wait_r <= 1'b0;
      idx_wr_r <= '0;
      idx_rd_r <= '0;
      idx_pos_r <= '0;
      idx_used_r <= '0;
      idx_filled_r <= '0;
    end else begin
      if (idx_issue) begin
        idx_left_r <= idx_left_r - idx_take;
        idx_beat_r <= idx_beat_r + 1'b1;
        if (idx_link) link_wait_r <= 1'b1;
      end
      if (index_arrive && rd_user.link) link_wait_r <= 1'b0;

      if (index_arrive) idx_wr_r <= idx_wr_r + 1'b1;
      if (next_load) begin
        if (idx_pop) begin
          idx_rd_r  <= idx_rd_r + 1'b1;
          idx_pos_r <= '0;
        end else begin
          idx_pos_r <= idx_pos_r + 1'b1;
        end
      end
      idx_used_r   <= idx_used_r + idx_cnt_t'(idx_issue) - idx_cnt_t'(idx_pop);
      idx_filled_r <= idx_filled_r + idx_cnt_t'(index_arrive) - idx_cnt_t'(idx_pop);
    end
  end

  // The last entry of an index page links the next index page of the
  // partition. Its valid bit is not needed, since the page count says when
  // a link follows.
  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      idx_base_r <= i_scratch_base + page_t'(i_cmd.info.index_page);
    end else if (index_arrive && rd_user.link) begin
      idx_base_r <= i_scratch_base + page_t'(i_rd_data[AXI_DW-8*PART_IDX_BYTES+:PAGE_IDX_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (index_arrive) begin
      for (int entry = 0; entry < IDX_ENTRIES; entry++) begin
        idx_entry_r[idx_wr_r][entry] <= i_rd_data[entry*8*PART_IDX_BYTES+:PAGE_IDX_W];
      end
      idx_count_r[idx_wr_r] <= rd_user.take;
    end
  end

  // ===========================================================================
  // Record pages
  // ===========================================================================

  // A page number moves from the index ring to the next-page register, and
  // from there to the current page with its base address added.
  logic                  next_valid_r;
  page_idx_t             next_page_r;
  logic                  cur_valid_r;
  page_t                 cur_base_r;
  logic      [POS_W-1:0] cur_pos_r;
  row_t                  rec_left_r;
  buf_cnt_t              buf_used_r;

  logic                  cur_load;
  logic      [     32:0] rec_beats_left;
  logic      [LEN_W-1:0] rec_read_beats;
  row_t                  rec_read_recs;
  logic                  rec_want;
  logic                  rec_issue;
  logic                  cur_finish;

  assign next_load = run && (!next_valid_r || cur_load) && idx_filled_r != '0;
  assign cur_load  = run && next_valid_r && !cur_valid_r;

  always_comb begin
    rec_beats_left = (33'(rec_left_r) + 33'(unsigned'(BEAT_RECS - 1))) >> REC_LOG2;
    rec_read_beats = (rec_beats_left < 33'(unsigned'(READ_BEATS))) ? LEN_W'(rec_beats_left)
                                                        : LEN_W'(READ_BEATS);
    rec_read_recs = (rec_left_r < row_t'(READ_RECS)) ? rec_left_r : row_t'(READ_RECS);
    rec_want = run && cur_valid_r && int'(buf_used_r) <= BUF_BEATS - READ_BEATS;
    cur_finish     = cur_pos_r == POS_W'(unsigned'(PAGE_BEATS - READ_BEATS)) || rec_read_recs == rec_left_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      next_valid_r <= 1'b0;
      cur_valid_r  <= 1'b0;
      cur_pos_r    <= '0;
      rec_left_r   <= '0;
      buf_used_r   <= '0;
    end else if (cmd_take) begin
      next_valid_r <= 1'b0;
      cur_valid_r  <= 1'b0;
      cur_pos_r    <= '0;
      rec_left_r   <= i_cmd.info.records;
      buf_used_r   <= '0;
    end else begin
      if (next_load) next_valid_r <= 1'b1;
      else if (cur_load) next_valid_r <= 1'b0;

      if (cur_load) cur_valid_r <= 1'b1;
      else if (rec_issue && cur_finish) cur_valid_r <= 1'b0;

      if (cur_load) cur_pos_r <= '0;
      else if (rec_issue) cur_pos_r <= cur_pos_r + POS_W'(unsigned'(READ_BEATS));

      if (rec_issue) rec_left_r <= rec_left_r - rec_read_recs;

      buf_used_r <= buf_used_r + (rec_issue ? buf_cnt_t'(rec_read_beats) : '0)
                    - buf_cnt_t'(out_read_beats);
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_load) next_page_r <= idx_entry_r[idx_rd_r][idx_pos_r];
    if (cur_load) cur_base_r <= i_scratch_base + page_t'(next_page_r);
  end

  // ===========================================================================
  // Read requests
  // ===========================================================================

  // Index reads go first. They are rare and every record read waits on them.
  logic     req_free;
  mem_req_t req_r;
  logic     req_valid_r;

  assign req_free  = !req_valid_r || i_rd_req_ready;
  assign idx_issue = idx_want && req_free;
  assign rec_issue = rec_want && req_free && !idx_want;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (idx_issue || rec_issue) begin
      req_valid_r <= 1'b1;
    end else if (i_rd_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (idx_issue || rec_issue) begin
      user_t user;
      user = '{
          gen: gen_r,
          index: idx_issue,
          link: idx_issue && idx_link,
          spare: '0,
          take: TAKE_W'(idx_take)
      };
      if (idx_issue) begin
        req_r.addr <= {idx_base_r, idx_beat_r, BEAT_LOG2'(0)};
        req_r.len  <= '0;
      end else begin
        req_r.addr <= {cur_base_r, cur_pos_r, BEAT_LOG2'(0)};
        req_r.len  <= MEM_LEN_W'(rec_read_beats - 1'b1);
      end
      req_r.tag     <= tag_r;
      req_r.ctx     <= ctx_r;
      req_r.host    <= 1'b0;
      req_r.scratch <= 1'b1;
      req_r.user    <= MEM_USER_W'(user);
      req_r.above_floor <= 1'b0;
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req       = req_r;

  // ===========================================================================
  // Record buffer and output
  // ===========================================================================

  mhj_part_reader_out #(
      .BUILD    (BUILD),
      .BUF_BEATS(BUF_BEATS)
  ) u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (cmd_take),
      .i_start_tag    (i_cmd.tag),
      .i_start_kind   (i_cmd.kind),
      .i_start_records(i_cmd.info.records),
      .i_flush        (flush),
      .i_wr_valid     (record_arrive),
      .i_wr_data      (i_rd_data),
      .o_read_beats   (out_read_beats),
      .o_done         (out_done),
      .o_busy         (out_busy),
      .o_beat_valid   (o_beat_valid),
      .i_beat_ready   (i_beat_ready),
      .o_beat_hdr     (o_beat_hdr),
      .o_beat_lane    (o_beat_lane)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(i_cmd));

  a_cmd_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> int'(i_cmd.tag.slot) < SLOTS);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(o_rd_req));

  a_req_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> 32'(o_rd_req.addr[11:BEAT_LOG2]) + 32'(o_rd_req.len) < unsigned'(PAGE_BEATS));

  a_req_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> int'(o_rd_req.len) < READ_BEATS);

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(buf_used_r) <= BUF_BEATS);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(outstanding_r) <= CREDITS);

  a_done_has_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_done && state_r != S_FLUSH |-> outstanding_r != '0);

  a_index_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      index_arrive |-> idx_filled_r < idx_used_r);

  a_index_beat_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      index_arrive |-> i_rd_last && i_rd_beat == '0);

  a_link_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      index_arrive && rd_user.link |-> i_rd_data[AXI_DW-32+PART_IDX_VALID]);

  a_pop_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_load |-> idx_count_r[idx_rd_r] != '0);

  a_done_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_RUN && out_done |-> outstanding_r == '0 && !o_rd_req_valid
                                      && idx_left_r == '0 && rec_left_r == '0);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_IDLE |-> !o_rd_req_valid && outstanding_r == '0);
  // verilog_format: on
`endif

endmodule
