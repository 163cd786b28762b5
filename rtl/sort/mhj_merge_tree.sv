// =============================================================================
// mhj_merge_tree.sv : run-list driven multi-way merge of sorted runs
// =============================================================================

module mhj_merge_tree
  import mhj_pkg::*;
  import mhj_sort_pkg::*;
#(
    parameter  build_e BUILD      = BUILD_LARGE,
    localparam int     SLOTS      = num_slots(BUILD),
    localparam int     LANES      = num_lanes(BUILD),
    localparam int     WAYS       = merge_ways(BUILD),
    localparam int     AXI_DW     = axi_data_w(BUILD),
    localparam int     ENTRY_BEAT = AXI_DW / (8 * RUN_ENTRY_BYTES)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // command
    input  logic                         i_cmd_valid,
    output logic                         o_cmd_ready,
    input  merge_cmd_t                   i_cmd,
    input  page_t                        i_scratch_base,
    // read client RD_MERGE
    output logic                         o_rd_req_valid,
    input  logic                         i_rd_req_ready,
    output mem_req_t                     o_rd_req,
    input  logic                         i_rd_valid,
    input  logic        [    AXI_DW-1:0] i_rd_data,
    input  logic                         i_rd_err,
    input  logic                         i_rd_last,
    input  logic        [MEM_USER_W-1:0] i_rd_user,
    input  logic        [ RD_BEAT_W-1:0] i_rd_beat,
    // next-page lookup port 1
    output logic                         o_next_valid,
    output page_idx_t                    o_next_page,
    input  logic                         i_next_ready,
    input  logic                         i_next_resp_valid,
    input  page_idx_t                    i_next_resp_page,
    // record beats
    output logic                         o_rec_valid,
    input  logic                         i_rec_ready,
    output rec_hdr_t                     o_rec_hdr,
    output sort_rec_t   [     LANES-1:0] o_rec,
    output logic                         o_rec_final,
    // end of command
    output logic                         o_done_valid,
    output job_tag_t                     o_done_tag,
    // slots
    input  slot_state_t                  i_slot_state     [SLOTS],
    input  logic        [     SLOTS-1:0] i_slot_clear,
    output logic        [     SLOTS-1:0] o_slot_idle
);

  localparam int LEAF_W = $clog2(WAYS);
  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int BLOCKS = (BUILD == BUILD_SMALL) ? 64 : 256;
  localparam int BLOCK_W = $clog2(BLOCKS);
  localparam int BEAT_RECS = AXI_DW / REC_W;
  localparam int BLOCK_ROWS = 256 / (AXI_DW / 8);
  localparam int POOL_ROW_W = $clog2(BLOCKS * BLOCK_ROWS);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int CHUNK_ENTRIES = MAX_RD_BYTES / RUN_ENTRY_BYTES;
  localparam int CHUNKS = (WAYS + CHUNK_ENTRIES - 1) / CHUNK_ENTRIES;
  localparam int CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int ENTRY_LOG2 = $clog2(ENTRY_BEAT);
  localparam int FILL_W = $clog2(6 + 1);
  localparam int OUT_W = $bits(rec_hdr_t) + LANES * REC_W;

  typedef enum logic [2:0] {
    S_IDLE,
    S_LIST_NEXT,
    S_LIST,
    S_RUN,
    S_CLEAR,
    S_DRAIN,
    S_FLUSH
  } state_e;

  // ===========================================================================
  // Command and group state
  // ===========================================================================

  state_e                      state_r;
  merge_cmd_t                  cmd_r;
  logic       [           2:0] gen_r;
  logic       [          31:0] runs_left_r;
  logic       [          31:0] group_runs_r;
  logic       [          31:0] group_total_r;
  logic       [          31:0] out_count_r;
  page_idx_t                   list_page_r;
  logic       [           7:0] list_pos_r;
  logic                        last_group;
  logic                        live;
  logic       [SLOT_IDX_W-1:0] job_slot;
  logic                        busy;
  logic       [     SLOTS-1:0] slot_live_r;

  assign busy = state_r != S_IDLE;
  assign last_group = runs_left_r == group_runs_r;
  assign job_slot = SLOT_IDX_W'(cmd_r.tag.slot);
  assign live = slot_live_r[job_slot];
  assign o_cmd_ready = state_r == S_IDLE;

  // Liveness is registered a bit a slot, so the slot state reaches no leaf
  // logic. The command's own epoch is used in the cycle it is taken, and the
  // tree sees a kill one cycle after the slot state shows it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_live_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        epoch_t epoch;
        epoch = (state_r == S_IDLE) ? i_cmd.tag.epoch : cmd_r.tag.epoch;
        slot_live_r[slot] <= beat_live(i_slot_state[slot], epoch) && !i_slot_clear[slot];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !busy || (cmd_r.tag.slot != slot_t'(slot));
    end
  end

  // ===========================================================================
  // Run list reads
  // ===========================================================================

  logic     [CHUNK_W:0] chunks;
  logic     [CHUNK_W:0] chunk_r;
  logic     [      6:0] list_beats;
  logic     [      6:0] list_beats_r;
  logic                 list_next_busy_r;
  logic                 list_next_sent_r;

  assign chunks = (CHUNK_W + 1)'((group_runs_r + unsigned'(CHUNK_ENTRIES - 1)) >> $clog2(
      CHUNK_ENTRIES
  ));
  assign list_beats = 7'((group_runs_r + unsigned'(ENTRY_BEAT - 1)) >> ENTRY_LOG2);

  logic [31:0] chunk_entries;
  logic [ 7:0] chunk_pos;

  always_comb begin
    chunk_entries = group_runs_r - 32'(chunk_r) * unsigned'(CHUNK_ENTRIES);
    if (chunk_entries > unsigned'(CHUNK_ENTRIES)) chunk_entries = unsigned'(CHUNK_ENTRIES);
    chunk_pos = list_pos_r + 8'(32'(chunk_r) * unsigned'(CHUNK_ENTRIES));
  end

  // list beats arriving
  logic                                    beat_ours;
  logic                                    list_beat;
  logic                                    data_beat;
  logic       [ENTRY_BEAT-1:0]             init_valid;
  logic       [ENTRY_BEAT-1:0][LEAF_W-1:0] init_leaf;
  run_entry_t [ENTRY_BEAT-1:0]             init_entry;
  logic       [ENTRY_BEAT-1:0][      31:0] init_count;

  assign beat_ours = i_rd_valid && i_rd_user[15:13] == gen_r && busy && state_r != S_FLUSH;
  assign list_beat = beat_ours && i_rd_user[12];
  assign data_beat = beat_ours && !i_rd_user[12];

  always_comb begin
    for (int entry = 0; entry < ENTRY_BEAT; entry++) begin
      logic [31:0] index;
      index = 32'(i_rd_user[3+:CHUNK_W]) * unsigned'(CHUNK_ENTRIES) + 32'(i_rd_beat) * unsigned'(ENTRY_BEAT)
              + unsigned'(entry);
      init_leaf[entry] = LEAF_W'(index);
      init_entry[entry] = run_entry_unpack(i_rd_data[entry*8*RUN_ENTRY_BYTES+:8*RUN_ENTRY_BYTES]);
      init_valid[entry] = list_beat && state_r == S_LIST && index < group_runs_r;
      init_count[entry] = init_valid[entry] ? init_entry[entry].count : '0;
    end
  end

  // The record counts of a list beat are summed over two registered stages
  // and then added to the group total, so a memory beat reaches no adder
  // chain. The group runs only after the last sum has landed.
  logic                                  count_valid_r;
  logic [  ENTRY_BEAT-1:0][31:0]         count_r;
  logic [ENTRY_BEAT/2-1:0][31:0]         pair_sum;
  logic [            31:0]               beat_sum;
  logic                                  sum_valid_r;
  logic [            31:0]               sum_r;
  logic                                  count_busy;

  assign count_busy = count_valid_r || sum_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
      sum_valid_r   <= 1'b0;
    end else begin
      count_valid_r <= list_beat && state_r == S_LIST;
      sum_valid_r   <= count_valid_r;
    end
  end

  always_comb begin
    beat_sum = '0;
    for (int pair = 0; pair < ENTRY_BEAT / 2; pair++) begin
      pair_sum[pair] = count_r[2*pair] + count_r[2*pair+1];
      beat_sum       = beat_sum + pair_sum[pair];
    end
  end

  always_ff @(posedge i_clk) begin
    count_r <= init_count;
    sum_r   <= beat_sum;
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic           group_reset;
  logic           run;
  logic           rd_req_valid_r;
  mem_req_t       rd_req_r;
  logic           list_load;
  logic           fetch_idle;
  logic           feed_idle;
  logic           out_fifo_valid;
  logic           out_fifo_ready;
  logic           empty_push;
  logic           root_push;
  logic     [2:0] root_count;
  logic           net_clearing;

  assign group_reset = state_r == S_CLEAR || state_r == S_FLUSH;
  assign run         = state_r == S_RUN && live;
  assign empty_push  = state_r == S_RUN && group_total_r == '0 && out_fifo_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= S_IDLE;
      gen_r            <= '0;
      list_next_busy_r <= 1'b0;
      list_next_sent_r <= 1'b0;
      o_done_valid     <= 1'b0;
      runs_left_r      <= '0;
      group_runs_r     <= '0;
      group_total_r    <= '0;
      out_count_r      <= '0;
      list_beats_r     <= '0;
      chunk_r          <= '0;
      list_pos_r       <= '0;
      cmd_r            <= '0;
    end else begin
      o_done_valid <= 1'b0;
      if (list_next_busy_r && !list_next_sent_r && i_next_ready) list_next_sent_r <= 1'b1;
      if (list_next_busy_r && list_next_sent_r && i_next_resp_valid) begin
        list_next_busy_r <= 1'b0;
        list_next_sent_r <= 1'b0;
      end

      if (busy && state_r != S_FLUSH && !live) begin
        state_r <= S_FLUSH;
        gen_r   <= gen_r + 3'd1;
        if (!list_next_sent_r && !(list_next_busy_r && i_next_ready)) list_next_busy_r <= 1'b0;
      end else begin
        case (state_r)
          S_IDLE: begin
            if (i_cmd_valid) begin
              cmd_r         <= i_cmd;
              runs_left_r   <= i_cmd.runs;
              group_runs_r  <= (i_cmd.runs > unsigned'(WAYS)) ? unsigned'(WAYS) : i_cmd.runs;
              list_page_r   <= i_cmd.list_page;
              list_pos_r    <= '0;
              chunk_r       <= '0;
              list_beats_r  <= '0;
              group_total_r <= '0;
              out_count_r   <= '0;
              if (i_cmd.runs == '0) o_done_valid <= 1'b1;
              else state_r <= S_LIST;
            end
          end

          S_LIST_NEXT: begin
            if (!list_next_busy_r) begin
              list_next_busy_r <= 1'b1;
            end
            if (list_next_busy_r && list_next_sent_r && i_next_resp_valid) begin
              list_page_r <= i_next_resp_page;
              state_r     <= S_LIST;
            end
          end

          S_LIST: begin
            if (list_load) chunk_r <= chunk_r + 1'b1;
            if (list_beat) begin
              list_beats_r  <= list_beats_r + 7'd1;
            end
            if (list_beats_r == list_beats && !rd_req_valid_r && !net_clearing && !count_busy) begin
              state_r <= S_RUN;
            end
          end

          S_RUN: begin
            if (out_count_r == group_total_r && (group_total_r != '0 || empty_push)) begin
              state_r <= S_CLEAR;
            end
          end

          S_CLEAR: begin
            runs_left_r <= runs_left_r - group_runs_r;
            list_pos_r <= list_pos_r + 8'(unsigned'(WAYS));
            chunk_r <= '0;
            list_beats_r <= '0;
            group_total_r <= '0;
            out_count_r <= '0;
            group_runs_r  <= (runs_left_r - group_runs_r > unsigned'(WAYS)) ? unsigned'(WAYS)
                             : runs_left_r - group_runs_r;
            if (last_group) state_r <= S_DRAIN;
            else if (list_pos_r + 8'(unsigned'(WAYS)) == 8'd0) state_r <= S_LIST_NEXT;
            else state_r <= S_LIST;
          end

          S_DRAIN: begin
            if (!out_fifo_valid && fetch_idle && !rd_req_valid_r) begin
              o_done_valid <= 1'b1;
              state_r      <= S_IDLE;
            end
          end

          S_FLUSH: begin
            if (fetch_idle && !list_next_busy_r && !rd_req_valid_r && feed_idle) begin
              state_r <= S_IDLE;
            end
          end

          default: state_r <= S_IDLE;
        endcase
      end

      if (root_push) out_count_r <= out_count_r + 32'(root_count);
      if (sum_valid_r && state_r == S_LIST) group_total_r <= group_total_r + sum_r;
    end
  end

  assign o_done_tag = cmd_r.tag;

  // ===========================================================================
  // Fetch, pool and feed
  // ===========================================================================

  logic                                       fetch_req_valid;
  logic                                       fetch_free;
  mem_req_t                                   fetch_req;
  logic                                       fetch_next_valid;
  page_idx_t                                  fetch_next_page;
  logic                                       issue_valid;
  logic       [   LEAF_W-1:0]                 issue_leaf;
  logic       [  BLOCK_W-1:0]                 issue_block;
  logic       [          3:0]                 issue_last_pos;
  logic       [          3:0]                 issue_beats;
  logic       [          1:0]                 free_valid;
  logic       [          1:0][   BLOCK_W-1:0] free_block;
  logic       [   LEAF_W-1:0]                 free_leaf;
  logic                                       key_valid;
  logic       [   LEAF_W-1:0]                 key_leaf;
  sort_rec_t                                  key_rec;
  logic       [    BLOCK_W:0]                 free_count;
  logic       [   FILL_W-1:0]                 fill_count;
  logic                                       write_valid;
  logic       [  BLOCK_W-1:0]                 write_block;
  logic       [          2:0]                 write_beat;
  sort_rec_t  [BEAT_RECS-1:0]                 write_rec;
  logic                                       rd_en;
  logic       [BEAT_RECS-1:0]                 rd_slot_en;
  logic       [BEAT_RECS-1:0][POOL_ROW_W-1:0] rd_row;
  sort_rec_t  [BEAT_RECS-1:0]                 rd_rec;
  logic       [     WAYS-1:0]                 leaf_valid;
  logic       [     WAYS-1:0]                 leaf_ready;
  logic       [     WAYS-1:0]                 leaf_room;
  merge_rec_t [    LANES-1:0]                 leaf_rec;

  mhj_merge_tree_fetch #(
      .BUILD(BUILD)
  ) u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_reset          (group_reset),
      .i_run            (run),
      .i_init_valid     (init_valid),
      .i_init_leaf      (init_leaf),
      .i_init_entry     (init_entry),
      .i_tag            (cmd_r.tag),
      .i_ctx            (cmd_r.ctx),
      .i_gen            (gen_r),
      .i_scratch_base   (i_scratch_base),
      .o_req_valid      (fetch_req_valid),
      .i_req_free       (fetch_free),
      .o_req            (fetch_req),
      .o_next_valid     (fetch_next_valid),
      .o_next_page      (fetch_next_page),
      .i_next_ready     (i_next_ready),
      .i_next_resp_valid(i_next_resp_valid && !list_next_busy_r),
      .i_next_resp_page (i_next_resp_page),
      .o_issue_valid    (issue_valid),
      .o_issue_leaf     (issue_leaf),
      .o_issue_block    (issue_block),
      .o_issue_last_pos (issue_last_pos),
      .o_issue_beats    (issue_beats),
      .i_free_valid     (free_valid),
      .i_free_block     (free_block),
      .i_free_leaf      (free_leaf),
      .i_key_valid      (key_valid),
      .i_key_leaf       (key_leaf),
      .i_key_rec        (key_rec),
      .o_idle           (fetch_idle),
      .o_free_count     (free_count)
  );

  mhj_merge_tree_pool #(
      .BUILD(BUILD)
  ) u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (state_r == S_FLUSH),
      .i_fill_valid (data_beat),
      .i_fill_block (i_rd_user[3+:BLOCK_W]),
      .i_fill_beat  (i_rd_user[2:0] + i_rd_beat[2:0]),
      .i_fill_data  (i_rd_data),
      .o_fill_count (fill_count),
      .o_write_valid(write_valid),
      .o_write_block(write_block),
      .o_write_beat (write_beat),
      .o_write_rec  (write_rec),
      .i_rd_en      (rd_en),
      .i_rd_slot_en (rd_slot_en),
      .i_rd_row     (rd_row),
      .o_rd_rec     (rd_rec)
  );

  mhj_merge_tree_feed #(
      .BUILD(BUILD)
  ) u_feed (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reset         (group_reset),
      .i_run           (run),
      .i_init_valid    (init_valid),
      .i_init_leaf     (init_leaf),
      .i_init_entry    (init_entry),
      .i_issue_valid   (issue_valid),
      .i_issue_leaf    (issue_leaf),
      .i_issue_block   (issue_block),
      .i_issue_last_pos(issue_last_pos),
      .i_issue_beats   (issue_beats),
      .i_write_valid   (write_valid && state_r != S_FLUSH),
      .i_write_block   (write_block),
      .i_write_beat    (write_beat),
      .i_write_rec     (write_rec),
      .i_fill_count    (fill_count),
      .o_rd_en         (rd_en),
      .o_rd_slot_en    (rd_slot_en),
      .o_rd_row        (rd_row),
      .i_rd_rec        (rd_rec),
      .o_free_valid    (free_valid),
      .o_free_block    (free_block),
      .o_free_leaf     (free_leaf),
      .o_key_valid     (key_valid),
      .o_key_leaf      (key_leaf),
      .o_key_rec       (key_rec),
      .o_leaf_valid    (leaf_valid),
      .i_leaf_ready    (leaf_ready),
      .i_leaf_room     (leaf_room),
      .o_leaf_rec      (leaf_rec),
      .o_idle          (feed_idle)
  );

  // ===========================================================================
  // Merge net
  // ===========================================================================

  merge_rec_t net_leaf_rec[ WAYS] [LANES];
  logic       root_valid;
  logic       root_ready;
  merge_rec_t root_rec    [LANES];

  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      for (int lane = 0; lane < LANES; lane++) net_leaf_rec[leaf][lane] = leaf_rec[lane];
    end
  end

  mhj_merge_net #(
      .BUILD(BUILD)
  ) u_net (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (group_reset),
      .i_leaf_valid(leaf_valid),
      .o_leaf_ready(leaf_ready),
      .o_leaf_room (leaf_room),
      .i_leaf_rec  (net_leaf_rec),
      .o_out_valid (root_valid),
      .i_out_ready (root_ready),
      .o_out_rec   (root_rec),
      .o_clearing  (net_clearing)
  );

  // ===========================================================================
  // Root beats to record beats
  // ===========================================================================

  logic      [MAX_LANES-1:0] root_mask;
  rec_hdr_t                  push_hdr;
  sort_rec_t [    LANES-1:0] push_rec;
  logic                      push_last;
  logic      [    OUT_W-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */  // ready alone paces the root
  logic      [          1:0] out_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    root_mask  = '0;
    root_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      root_mask[lane] = !root_rec[lane].sentinel;
      root_count      = root_count + 3'(root_mask[lane]);
      push_rec[lane]  = root_rec[lane].rec;
    end
  end

  assign root_ready = out_fifo_ready || state_r != S_RUN;
  assign root_push  = state_r == S_RUN && root_valid && out_fifo_ready && root_count != '0;
  assign push_last  = empty_push || (out_count_r + 32'(root_count) == group_total_r);

  always_comb begin
    push_hdr.tag      = cmd_r.tag;
    push_hdr.mask     = empty_push ? '0 : root_mask;
    push_hdr.run_last = push_last;
    push_hdr.last     = push_last && last_group;
  end

  mhj_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(state_r == S_FLUSH),
      .i_valid(root_push || (empty_push && state_r == S_RUN && out_count_r == '0)),
      .o_ready(out_fifo_ready),
      .i_data ({push_hdr, push_rec}),
      .o_valid(out_fifo_valid),
      .i_ready(i_rec_ready),
      .o_data (out_data),
      .o_count(out_fifo_count)
  );

  assign o_rec_valid = out_fifo_valid;
  assign {o_rec_hdr, o_rec} = out_data;
  assign o_rec_final = cmd_r.final_pass;

  // Read errors end the job through its kill, and every beat names its block,
  // so neither the error nor the last flag is needed.
  /* verilator lint_off UNUSEDSIGNAL */  // error, last and spare user bits
  logic       unused_status;
  merge_cmd_t unused_cmd;
  assign unused_status  = i_rd_err ^ i_rd_last ^ (^i_rd_user[11:3+BLOCK_W]);
  assign unused_cmd     = cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Memory requests and lookups
  // ===========================================================================

  // Run list reads and block reads share one request register. A new
  // request is loaded only into an empty register, so the port's grant
  // clears the valid flop and reaches nothing else. Run list reads belong to
  // S_LIST and block reads to S_RUN, so the two never meet.
  mem_req_t list_req;
  logic     fetch_load;

  always_comb begin
    list_req.addr    = page_addr(i_scratch_base, list_page_r) + addr_t'({chunk_pos, 4'd0});
    list_req.len     = MEM_LEN_W'((((chunk_entries << 4) + unsigned'(BEAT_BYTES - 1))
                                   >> $clog2(BEAT_BYTES)) - 32'd1);
    list_req.tag     = cmd_r.tag;
    list_req.ctx     = cmd_r.ctx;
    list_req.host    = 1'b0;
    list_req.scratch = 1'b1;
    list_req.user    = {gen_r, 1'b1, 1'b0, 8'(chunk_r), 3'd0};
    list_req.above_floor = 1'b0;
  end

  assign list_load  = state_r == S_LIST && live && chunk_r != chunks && !rd_req_valid_r;
  assign fetch_free = !rd_req_valid_r && state_r == S_RUN;
  assign fetch_load = fetch_req_valid && fetch_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_req_valid_r <= 1'b0;
    else if (rd_req_valid_r) rd_req_valid_r <= !i_rd_req_ready;
    else rd_req_valid_r <= list_load || fetch_load;
  end

  always_ff @(posedge i_clk) begin
    if (list_load) rd_req_r <= list_req;
    else if (fetch_load) rd_req_r <= fetch_req;
  end

  assign o_rd_req_valid = rd_req_valid_r;
  assign o_rd_req       = rd_req_r;
  assign o_next_valid   = (list_next_busy_r && !list_next_sent_r) || fetch_next_valid;
  assign o_next_page    = list_next_busy_r ? list_page_r : fetch_next_page;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(list_load && fetch_req_valid));

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_req_valid_r && !i_rd_req_ready |=> rd_req_valid_r && $stable(rd_req_r));

  a_one_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(list_next_busy_r && fetch_next_valid));

  a_root_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_RUN && root_valid && root_count != '0 |-> out_count_r < group_total_r);

  a_run_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run |-> !net_clearing);

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r <= group_total_r);

  a_pool_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_CLEAR |-> free_count == (BLOCK_W + 1)'(unsigned'(BLOCKS)));

  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || state_r == S_FLUSH)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(o_rec_hdr) && $stable(o_rec));
  // verilog_format: on
`endif

endmodule
