// =============================================================================
// mhj_ht_log.sv : chain log node places, page draws and log state
// =============================================================================

module mhj_ht_log
  import mhj_ht_pkg::*;
#(
    parameter  mhj_pkg::build_e BUILD  = mhj_pkg::BUILD_LARGE,
    localparam int              LANES  = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS  = mhj_pkg::num_slots(BUILD),
    localparam int              BANKS  = mhj_pkg::num_banks(BUILD),
    localparam int              AXI_DW = mhj_pkg::axi_data_w(BUILD)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  mhj_pkg::slot_job_t                         i_slot_job      [SLOTS],
    input  mhj_pkg::slot_state_t                       i_slot_state    [SLOTS],
    input  logic                 [          SLOTS-1:0] i_slot_clear,
    input  mhj_pkg::page_t                             i_scratch_base,
    // build beats taken
    input  logic                                       i_build_valid,
    input  mhj_pkg::job_tag_t                          i_build_tag,
    input  logic                 [$clog2(LANES+1)-1:0] i_build_rows,
    input  logic                                       i_build_last,
    // bank decision stage
    input  logic                 [          BANKS-1:0] i_insert_valid,
    input  mhj_pkg::job_tag_t                          i_insert_tag    [BANKS],
    input  logic                 [          BANKS-1:0] i_spill_valid,
    input  spill_t                                     i_spill         [BANKS],
    output mhj_pkg::node_ptr_t                         o_spill_node    [BANKS],
    output logic                 [          SLOTS-1:0] o_spill_ok,
    output logic                 [          SLOTS-1:0] o_spill_ok_new,
    output logic                 [          SLOTS-1:0] o_log_open,
    // page draws, once the slot holds its reservation
    input  logic                 [          SLOTS-1:0] i_resv_held,
    output logic                                       o_draw_valid,
    output mhj_pkg::slot_t                             o_draw_slot,
    output mhj_pkg::list_t                             o_draw_list,
    input  logic                                       i_draw_ready,
    input  mhj_pkg::page_idx_t                         i_draw_page,
    // write client
    output logic                                       o_wr_req_valid,
    input  logic                                       i_wr_req_ready,
    output mhj_pkg::mem_req_t                          o_wr_req,
    output logic                                       o_wr_data_valid,
    input  logic                                       i_wr_data_ready,
    output logic                 [         AXI_DW-1:0] o_wr_data,
    output logic                 [       AXI_DW/8-1:0] o_wr_strb,
    input  logic                                       i_wr_resp_valid,
    input  logic                                       i_wr_resp_err,
    input  logic                 [               15:0] i_wr_resp_user,
    // restart between partitions: hold draws, then forget every page
    input  logic                 [          SLOTS-1:0] i_hold,
    input  logic                 [          SLOTS-1:0] i_restart,
    output logic                 [          SLOTS-1:0] o_quiet,
    // log state
    output logic                 [          SLOTS-1:0] o_log_acked,
    output mhj_pkg::page_idx_t                         o_log_first_page[SLOTS],
    output node_count_t                                o_log_nodes     [SLOTS],
    output logic                 [          SLOTS-1:0] o_slot_busy
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int BUF_ROWS = LOG_BUF_ROWS;
  localparam int ROW_IDX_W = $clog2(BUF_ROWS);
  localparam int SLOT_ROWS = BUF_ROWS / SLOTS;
  localparam int SLOT_ROW_W = $clog2(SLOT_ROWS);
  localparam int SLOT_DEPTH = SLOT_ROWS * LANES;
  localparam int PLACE_W = $clog2(SLOT_DEPTH) + 1;
  localparam int NODE_LOW_W = $clog2(mhj_pkg::NODES_PER_PAGE);
  localparam int NODE_COUNT_W = $bits(node_count_t);
  localparam int COUNT_W = $clog2(BANKS + 1);

  // Spills that can reach the decision stage before a closed gate stops them:
  // the lag of the registered gate, the window block and three pipeline stages.
  // A slot's region in one bank takes at most one of them a cycle.
  localparam int GATE_CYCLES = 6;
  localparam int MARGIN = GATE_CYCLES * LANES;

  // Inserts of one slot that can still spill once the slot closes to its
  // upstream: a full window, two beats chosen before the close, and the lag
  // of the registered flag and three pipeline stages.
  localparam int OPEN_MARGIN = WINDOW_ENTRIES + 6 * LANES;

  if (SLOT_ROWS * SLOTS != BUF_ROWS || SLOT_ROWS <= GATE_CYCLES + OPEN_MARGIN) begin : g_bad_rows
    $error("mhj_ht_log: log buffer rows do not split among the slots");
  end

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [LANE_W-1:0] lane_idx_t;
  typedef logic [PLACE_W-1:0] place_t;
  typedef logic [SLOT_ROW_W:0] region_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NODE_COUNT_W-NODE_LOW_W-1:0] node_high_t;

  // A job may hold rows / 128 + 1 chain pages. Its rows can spill at most
  // (rows - 1) / 4 nodes, because every spill needs four rows in the node and
  // one left in the bucket.
  function automatic node_count_t pages_allowed(node_count_t rows);
    return (rows >> 7) + 1'b1;
  endfunction

  function automatic node_count_t spills_possible(node_count_t rows);
    return (rows > node_count_t'(mhj_pkg::NODE_ROWS)) ? (rows - 1'b1) >> 2 : '0;
  endfunction

  // ===========================================================================
  // Per-slot job state
  // ===========================================================================

  logic               [SLOTS-1:0] started_r;
  mhj_pkg::epoch_t                epoch_r      [SLOTS];
  logic               [SLOTS-1:0] build_last_r;
  node_count_t                    rows_r       [SLOTS];
  node_count_t                    done_r       [SLOTS];
  node_count_t                    nodes_r      [SLOTS];
  node_count_t                    drained_r    [SLOTS];
  node_count_t                    pages_r      [SLOTS];
  mhj_pkg::page_idx_t             page_r       [SLOTS] [2];
  logic               [      1:0] page_valid_r [SLOTS];
  mhj_pkg::page_idx_t             first_page_r [SLOTS];
  logic               [SLOTS-1:0] live;
  logic               [SLOTS-1:0] flush;

  // A join's log starts once its epoch is active and its page reservation
  // is held, so the first page is drawn before its first build beat and
  // never for a job that ends at commit. A cleared job's epoch never
  // restarts.
  logic               [SLOTS-1:0] seen_r;
  logic               [SLOTS-1:0] job_start;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      job_start[slot] = !started_r[slot] && !i_slot_clear[slot] && i_resv_held[slot] &&
          i_slot_job[slot].plan.op == mhj_pkg::OP_JOIN &&
          mhj_pkg::beat_live(i_slot_state[slot], i_slot_state[slot].epoch) &&
          (!seen_r[slot] || i_slot_state[slot].epoch != epoch_r[slot]);
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      live[slot] = started_r[slot] && !i_slot_clear[slot] &&
          mhj_pkg::beat_live(i_slot_state[slot], epoch_r[slot]);
      flush[slot] = build_last_r[slot] && rows_r[slot] == done_r[slot];
    end
  end

  // ===========================================================================
  // Node pointers of this cycle's spills
  // ===========================================================================

  // Nodes of one slot are numbered in bank order within a cycle. The k-th
  // spill of a cycle over every slot lands in buffer bank (claim + k) mod
  // LANES, so no two share a bank, at the next row of its slot's region there.
  // Every count is a masked population count, not a running sum over the
  // banks, because the pointer goes back to the bank's slot write in the same
  // cycle.
  typedef logic [NODE_LOW_W:0] low_sum_t;

  logic      [    BANKS-1:0] same_slot    [BANKS];
  logic      [    BANKS-1:0] lower_banks  [BANKS];
  logic      [    BANKS-1:0] slot_banks   [SLOTS];
  count_t                    spill_ahead  [BANKS];
  count_t                    spill_before [BANKS];
  low_sum_t                  spill_low    [BANKS];
  lane_idx_t                 spill_lane   [BANKS];
  logic      [ROW_IDX_W-1:0] spill_row    [BANKS];
  place_t                    spill_place  [BANKS];
  count_t                    slot_spills  [SLOTS];
  count_t                    all_spills;
  lane_idx_t                 lane_claim_r;
  place_t                    claim_r      [SLOTS];
  place_t                    tail_r       [SLOTS];
  place_t                    head_r       [SLOTS];
  region_t                   write_row_r  [SLOTS] [LANES];
  region_t                   read_row_r   [SLOTS] [LANES];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int other = 0; other < BANKS; other++) begin
        same_slot[bank][other]   = i_spill[other].tag.slot == i_spill[bank].tag.slot;
        lower_banks[bank][other] = other < bank;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        slot_banks[slot][bank] = i_spill[bank].tag.slot == mhj_pkg::slot_t'(slot);
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      slot_idx_t slot;
      slot = slot_idx_t'(i_spill[bank].tag.slot);
      spill_ahead[bank] = count_t'($countones(i_spill_valid & lower_banks[bank] & same_slot[bank]));
      spill_before[bank] = count_t'($countones(i_spill_valid & lower_banks[bank]));
      spill_low[bank] = low_sum_t'(nodes_r[slot][NODE_LOW_W-1:0]) + low_sum_t'(spill_ahead[bank]);
      spill_lane[bank] = (LANES > 1) ? lane_claim_r + lane_idx_t'(spill_before[bank]) : '0;
      spill_row[bank] = {slot, write_row_r[slot][spill_lane[bank]][SLOT_ROW_W-1:0]};
      spill_place[bank] = claim_r[slot] + place_t'(spill_ahead[bank]);
      o_spill_node[bank] = {
        page_r[slot][spill_low[bank][NODE_LOW_W]], spill_low[bank][NODE_LOW_W-1:0]
      };
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_spills[slot] = count_t'($countones(i_spill_valid & slot_banks[slot]));
    end
    all_spills = count_t'($countones(i_spill_valid));
  end

  // ===========================================================================
  // Buffer write stage
  // ===========================================================================

  // The spills are packed by buffer bank and registered before the write.
  // The node index is added here, a cycle after the pointer, from the slot's
  // count as it stood at the spill.
  logic        [    LANES-1:0] stage_valid_r;
  logic        [ROW_IDX_W-1:0] stage_row_r     [LANES];
  slot_idx_t                   stage_slot_r    [LANES];
  place_t                      stage_place_r   [LANES];
  log_entry_t                  stage_entry_r   [LANES];
  node_count_t                 stage_base_r    [LANES];
  count_t                      stage_ahead_r   [LANES];

  logic        [    LANES-1:0] stage_valid_nxt;
  logic        [ROW_IDX_W-1:0] stage_row_nxt   [LANES];
  slot_idx_t                   stage_slot_nxt  [LANES];
  place_t                      stage_place_nxt [LANES];
  log_entry_t                  stage_entry_nxt [LANES];
  node_count_t                 stage_base_nxt  [LANES];
  count_t                      stage_ahead_nxt [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stage_valid_nxt[lane] = 1'b0;
      stage_row_nxt[lane]   = '0;
      stage_slot_nxt[lane]  = '0;
      stage_place_nxt[lane] = '0;
      stage_entry_nxt[lane] = '0;
      stage_base_nxt[lane]  = '0;
      stage_ahead_nxt[lane] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_spill_valid[bank] && spill_lane[bank] == lane_idx_t'(lane)) begin
          stage_valid_nxt[lane] = 1'b1;
          stage_row_nxt[lane] = spill_row[bank];
          stage_slot_nxt[lane] = slot_idx_t'(i_spill[bank].tag.slot);
          stage_place_nxt[lane] = spill_place[bank];
          stage_entry_nxt[lane] = '{
              ptr: o_spill_node[bank],
              index: '0,
              key: i_spill[bank].key,
              row: i_spill[bank].row,
              match: i_spill[bank].match,
              next: i_spill[bank].next
          };
          stage_base_nxt[lane] = nodes_r[slot_idx_t'(i_spill[bank].tag.slot)];
          stage_ahead_nxt[lane] = spill_ahead[bank];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_valid_r <= '0;
    else stage_valid_r <= stage_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      stage_row_r[lane]   <= stage_row_nxt[lane];
      stage_slot_r[lane]  <= stage_slot_nxt[lane];
      stage_place_r[lane] <= stage_place_nxt[lane];
      stage_entry_r[lane] <= stage_entry_nxt[lane];
      stage_base_r[lane]  <= stage_base_nxt[lane];
      stage_ahead_r[lane] <= stage_ahead_nxt[lane];
    end
  end

  node_count_t stage_index[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stage_index[lane] = stage_base_r[lane] + node_count_t'(stage_ahead_r[lane]);
    end
  end

  // ===========================================================================
  // Node buffer and bursts
  // ===========================================================================

  log_entry_t                  stage_node  [LANES];
  logic                        step;
  slot_idx_t                   step_slot;
  lane_idx_t                   step_lane;
  logic       [SLOT_ROW_W-1:0] read_row    [SLOTS] [LANES];
  logic       [     SLOTS-1:0] drain_holds;
  logic       [     SLOTS-1:0] writes_out;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stage_node[lane]       = stage_entry_r[lane];
      stage_node[lane].index = stage_index[lane];
    end
  end

  mhj_ht_log_burst #(
      .BUILD(BUILD)
  ) u_burst (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot_job     (i_slot_job),
      .i_slot_clear   (i_slot_clear),
      .i_scratch_base (i_scratch_base),
      .i_epoch        (epoch_r),
      .i_live         (live),
      .i_flush        (flush),
      .i_restart      (i_restart),
      .i_node_valid   (stage_valid_r),
      .i_node_row     (stage_row_r),
      .i_node_slot    (stage_slot_r),
      .i_node_place   (stage_place_r),
      .i_node         (stage_node),
      .i_head         (head_r),
      .i_tail         (tail_r),
      .i_read_row     (read_row),
      .o_step         (step),
      .o_step_slot    (step_slot),
      .o_step_lane    (step_lane),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data),
      .o_wr_strb      (o_wr_strb),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_err  (i_wr_resp_err),
      .i_wr_resp_user (i_wr_resp_user),
      .o_drain_hold   (drain_holds),
      .o_writes_out   (writes_out)
  );

  // ===========================================================================
  // Buffer pointers and per-slot counts
  // ===========================================================================

  region_t write_row_nxt[SLOTS][LANES];
  region_t read_row_nxt [SLOTS][LANES];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic written;
        written = 1'b0;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (i_spill_valid[bank] && slot_banks[slot][bank] && spill_lane[bank] == lane_idx_t'(lane)) begin
            written = 1'b1;
          end
        end
        write_row_nxt[slot][lane] = write_row_r[slot][lane] + region_t'(written);
        read_row_nxt[slot][lane] = read_row_r[slot][lane] +
            region_t'(step && step_slot == slot_idx_t'(slot) && step_lane == lane_idx_t'(lane));
        read_row[slot][lane] = read_row_r[slot][lane][SLOT_ROW_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_claim_r <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        head_r[slot]  <= '0;
        claim_r[slot] <= '0;
        tail_r[slot]  <= '0;
        for (int lane = 0; lane < LANES; lane++) begin
          write_row_r[slot][lane] <= '0;
          read_row_r[slot][lane]  <= '0;
        end
      end
    end else begin
      lane_claim_r <= lane_claim_r + lane_idx_t'(all_spills);
      for (int slot = 0; slot < SLOTS; slot++) begin
        head_r[slot]  <= head_r[slot] + place_t'(step && step_slot == slot_idx_t'(slot));
        claim_r[slot] <= claim_r[slot] + place_t'(slot_spills[slot]);
        tail_r[slot]  <= claim_r[slot];
        for (int lane = 0; lane < LANES; lane++) begin
          write_row_r[slot][lane] <= write_row_nxt[slot][lane];
          read_row_r[slot][lane]  <= read_row_nxt[slot][lane];
        end
      end
    end
  end

  // ===========================================================================
  // Page draws
  // ===========================================================================

  logic      [SLOTS-1:0] draw_req;
  logic      [SLOTS-1:0] draw_grant;
  slot_idx_t             draw_idx;
  logic                  draw_any;
  logic                  draw_active_r;
  slot_idx_t             draw_slot_r;
  logic                  draw_start;
  logic                  draw_take;

  // One page is kept ahead of the one being filled. A job draws at most one
  // page more than its rows so far can fill, which stays inside its bound of
  // rows / 128 + 1 pages.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      draw_req[slot] = live[slot] && !i_hold[slot] && !page_valid_r[slot][1] && pages_r[slot] <
          pages_allowed(rows_r[slot]) && !(draw_active_r && draw_slot_r == slot_idx_t'(slot));
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the grant index is used
  logic [SLOTS-1:0] unused_draw_grant;
  assign unused_draw_grant = draw_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_draw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (draw_req),
      .i_advance  (draw_start),
      .o_grant    (draw_grant),
      .o_grant_idx(draw_idx),
      .o_valid    (draw_any)
  );

  assign draw_start   = draw_any && !draw_active_r;
  assign draw_take    = draw_active_r && i_draw_ready;
  assign o_draw_valid = draw_active_r;
  assign o_draw_slot  = mhj_pkg::slot_t'(draw_slot_r);
  assign o_draw_list  = mhj_pkg::list_t'(mhj_pkg::LIST_CHAIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draw_active_r <= 1'b0;
      draw_slot_r   <= '0;
    end else if (draw_start) begin
      draw_active_r <= 1'b1;
      draw_slot_r   <= draw_idx;
    end else if (draw_take) begin
      draw_active_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Per-slot state update
  // ===========================================================================

  node_count_t             done_step        [SLOTS];
  logic        [SLOTS-1:0] spill_ok_nxt;
  logic        [SLOTS-1:0] spill_ok_new_nxt;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [BANKS-1:0] slot_inserts;
      for (int bank = 0; bank < BANKS; bank++) begin
        slot_inserts[bank] = i_insert_valid[bank] &&
            i_insert_tag[bank].slot == mhj_pkg::slot_t'(slot);
      end
      done_step[slot] = node_count_t'($countones(slot_inserts));
    end
  end

  // next page state, shared by the update and the spill gate
  node_count_t             rows_nxt   [SLOTS];
  node_count_t             nodes_nxt  [SLOTS];
  node_count_t             pages_nxt  [SLOTS];
  logic        [      1:0] valid_nxt  [SLOTS];
  logic        [SLOTS-1:0] slot_beat;
  logic        [SLOTS-1:0] page_shift;
  logic        [SLOTS-1:0] page_fill;
  logic        [SLOTS-1:0] rows_ok;
  logic        [SLOTS-1:0] rows_open;

  // room in every bank of the slot's region
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      rows_ok[slot]   = 1'b1;
      rows_open[slot] = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        region_t used;
        used = write_row_nxt[slot][lane] - read_row_nxt[slot][lane];
        if (used > region_t'(SLOT_ROWS - GATE_CYCLES)) rows_ok[slot] = 1'b0;
        if (used > region_t'(SLOT_ROWS - GATE_CYCLES - OPEN_MARGIN)) rows_open[slot] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      node_count_t in_hand;
      low_sum_t    low_nxt;
      slot_beat[slot] = i_build_valid && i_build_tag.slot == mhj_pkg::slot_t'(slot);
      rows_nxt[slot] = rows_r[slot] + (slot_beat[slot] ? node_count_t'(i_build_rows) : '0);
      low_nxt = low_sum_t'(nodes_r[slot][NODE_LOW_W-1:0]) + low_sum_t'(slot_spills[slot]);
      page_shift[slot] = low_nxt[NODE_LOW_W];
      nodes_nxt[slot] = {
        nodes_r[slot][NODE_COUNT_W-1:NODE_LOW_W] + node_high_t'(page_shift[slot]),
        low_nxt[NODE_LOW_W-1:0]
      };
      page_fill[slot] = draw_take && draw_slot_r == slot_idx_t'(slot);
      pages_nxt[slot] = pages_r[slot] + node_count_t'(page_fill[slot]);
      valid_nxt[slot] = page_valid_r[slot];
      if (page_shift[slot]) valid_nxt[slot] = {1'b0, valid_nxt[slot][1]};
      if (page_fill[slot]) begin
        if (!valid_nxt[slot][0]) valid_nxt[slot][0] = 1'b1;
        else valid_nxt[slot][1] = 1'b1;
      end

      in_hand = (valid_nxt[slot][0] ? node_count_t'(mhj_pkg::NODES_PER_PAGE) -
                 node_count_t'(nodes_nxt[slot][NODE_LOW_W-1:0]) : '0) +
          (valid_nxt[slot][1] ? node_count_t'(mhj_pkg::NODES_PER_PAGE) : '0);

      // An insert is granted only while every spill in flight has a node
      // place, either in pages at hand or because no page will be needed.
      spill_ok_nxt[slot] = rows_ok[slot] &&
          (in_hand >= node_count_t'(MARGIN) ||
           (pages_nxt[slot] << NODE_LOW_W) >= spills_possible(rows_nxt[slot]));
      spill_ok_new_nxt[slot] = rows_ok[slot] &&
          (in_hand >= node_count_t'(MARGIN) ||
           (pages_nxt[slot] << NODE_LOW_W) >= spills_possible(rows_nxt[slot] + node_count_t'(LANES))
          );
    end
  end

  logic [SLOTS-1:0] spill_ok_r;
  logic [SLOTS-1:0] spill_ok_new_r;
  logic [SLOTS-1:0] log_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r      <= '0;
      seen_r         <= '0;
      build_last_r   <= '0;
      spill_ok_r     <= '0;
      spill_ok_new_r <= '0;
      log_open_r     <= '1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        rows_r[slot]       <= '0;
        done_r[slot]       <= '0;
        nodes_r[slot]      <= '0;
        drained_r[slot]    <= '0;
        pages_r[slot]      <= '0;
        page_valid_r[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_slot_clear[slot]) begin
          started_r[slot]    <= 1'b0;
          build_last_r[slot] <= 1'b0;
          rows_r[slot]       <= '0;
          done_r[slot]       <= '0;
          nodes_r[slot]      <= '0;
          drained_r[slot]    <= '0;
          pages_r[slot]      <= '0;
          page_valid_r[slot] <= '0;
        end else begin
          if (job_start[slot] || (slot_beat[slot] && !started_r[slot])) begin
            started_r[slot] <= 1'b1;
            seen_r[slot]    <= 1'b1;
          end
          if (slot_beat[slot] && i_build_last) build_last_r[slot] <= 1'b1;
          rows_r[slot]       <= rows_nxt[slot];
          done_r[slot]       <= done_r[slot] + done_step[slot];
          nodes_r[slot]      <= nodes_nxt[slot];
          pages_r[slot]      <= pages_nxt[slot];
          page_valid_r[slot] <= valid_nxt[slot];
          if (step && step_slot == slot_idx_t'(slot)) drained_r[slot] <= drained_r[slot] + 1'b1;

          // The pages go back to the reservation with this pulse, and the
          // next partition's log starts on a fresh page.
          if (i_restart[slot]) begin
            build_last_r[slot] <= 1'b0;
            rows_r[slot]       <= '0;
            done_r[slot]       <= '0;
            nodes_r[slot]      <= '0;
            drained_r[slot]    <= '0;
            pages_r[slot]      <= '0;
            page_valid_r[slot] <= '0;
          end
        end
      end
      spill_ok_r     <= spill_ok_nxt;
      spill_ok_new_r <= spill_ok_new_nxt;
      log_open_r     <= rows_open;
    end
  end

  // pages and epochs, not reset
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (job_start[slot]) epoch_r[slot] <= i_slot_state[slot].epoch;
      else if (slot_beat[slot] && !started_r[slot]) epoch_r[slot] <= i_build_tag.epoch;
      if (page_shift[slot]) page_r[slot][0] <= page_r[slot][1];
      if (page_fill[slot]) begin
        if (page_shift[slot] ? !page_valid_r[slot][1] : !page_valid_r[slot][0]) begin
          page_r[slot][0] <= i_draw_page;
        end else begin
          page_r[slot][1] <= i_draw_page;
        end
        if (pages_r[slot] == '0) first_page_r[slot] <= i_draw_page;
      end
    end
  end

  assign o_spill_ok     = spill_ok_r;
  assign o_spill_ok_new = spill_ok_new_r;
  assign o_log_open     = log_open_r;

  // ===========================================================================
  // Log state outputs
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_log_acked[slot] = started_r[slot] && flush[slot] && nodes_r[slot] == drained_r[slot] &&
          !drain_holds[slot] && !writes_out[slot];
      o_log_first_page[slot] = first_page_r[slot];
      o_log_nodes[slot] = nodes_r[slot];
      o_slot_busy[slot] = nodes_r[slot] != drained_r[slot] || drain_holds[slot] ||
          (draw_active_r && draw_slot_r == slot_idx_t'(slot)) ||
          (live[slot] && writes_out[slot]);
      o_quiet[slot] = (o_log_acked[slot] || !started_r[slot]) &&
          !(draw_active_r && draw_slot_r == slot_idx_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_stage_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(all_spills) <= LANES);

  a_draw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_draw_valid && !i_draw_ready |=> o_draw_valid && $stable(
      o_draw_slot
  ));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_spill_check
    // a spill never waits for a page
    a_spill_has_page :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_spill_valid[bank] |->
        page_valid_r[slot_idx_t'(i_spill[bank].tag.slot)][spill_low[bank][NODE_LOW_W]]);
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    place_t stage_count;

    always_comb begin
      stage_count = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        stage_count += place_t'(stage_valid_r[lane] && stage_slot_r[lane] == slot_idx_t'(slot));
      end
    end

    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        claim_r[slot] - head_r[slot] <= place_t'(SLOT_DEPTH));

    a_tail_behind_claim :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        claim_r[slot] - tail_r[slot] == stage_count && tail_r[slot] - head_r[slot] <= place_t'(
        SLOT_DEPTH
    ));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_region
      a_region_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          write_row_r[slot][lane] - read_row_r[slot][lane] <= region_t'(SLOT_ROWS));
    end

    a_restart_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_restart[slot] |-> o_quiet[slot] && i_hold[slot]);

    a_draw_inside_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pages_r[slot] <= pages_allowed(
        rows_r[slot]
    ));
  end
`endif

endmodule
