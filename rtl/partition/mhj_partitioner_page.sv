// =============================================================================
// mhj_partitioner_page.sv : partition pages, page indexes and lookups
// =============================================================================

module mhj_partitioner_page
  import mhj_pkg::*;
  import mhj_part_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  page_t             i_scratch_base,
    // side
    input  logic              i_start,
    input  side_e             i_start_side,
    input  logic              i_active,
    input  logic              i_kill,
    input  side_e             i_side,
    input  slot_t             i_slot,
    // closed buffers
    input  logic              i_close_valid,
    output logic              o_close_pop,
    input  part_close_t       i_close,
    // scratch writes, in order
    output logic              o_wr_valid,
    input  logic              i_wr_ready,
    output part_wr_t          o_wr,
    // partition lookup
    input  logic              i_info_valid,
    input  side_e             i_info_side,
    input  logic        [7:0] i_info_part,
    output logic              o_info_valid,
    output part_info_t        o_info,
    // page draws
    output logic              o_draw_valid,
    input  logic              i_draw_ready,
    output slot_t             o_draw_slot,
    output list_t             o_draw_list,
    input  page_idx_t         i_draw_page,
    output logic              o_draw_busy,
    output logic              o_idle
);

  // ===========================================================================
  // Partition state, one word a side and partition
  // ===========================================================================

  localparam int PARTS = num_partitions(BUILD);
  localparam int PART_W = $clog2(PARTS);
  localparam int STATE_ADDR_W = PART_W + 1;
  localparam int BURSTS_W = 32 - PART_BUF_POS_W;
  localparam int INDEX_CNT_W = $clog2(PART_IDX_PAGES + 1);
  localparam int SLOT_OFF_W = $clog2(PART_PAGE_BUFS);
  localparam int BUF_OFF_W = $clog2(PART_BUF_BYTES);

  typedef logic [PART_W-1:0] part_t;
  typedef logic [INDEX_CNT_W-1:0] index_cnt_t;

  // Records of a partition are 8 x bursts + tail: every burst but a side's
  // last is full.
  typedef struct packed {
    logic [BURSTS_W-1:0]       bursts;
    logic [PART_BUF_POS_W-1:0] tail;
    page_idx_t                 page;
    page_idx_t                 first_index;
    page_idx_t                 index_page;
    index_cnt_t                index_count;
  } part_state_t;

  localparam int STATE_W = $bits(part_state_t);

  logic        [       PARTS-1:0] touched_r [2];

  logic                           ram_en;
  logic                           ram_we;
  logic        [STATE_ADDR_W-1:0] ram_addr;
  part_state_t                    ram_wdata;
  logic        [     STATE_W-1:0] ram_rdata;

  mhj_spram #(
      .DEPTH(2 * PARTS),
      .WIDTH(STATE_W)
  ) u_state (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Buffer sequencer
  // ===========================================================================

  // One closed buffer is handled at a time, in three cycles without draws.
  // A full buffer leaves in BURST_BEATS write beats of at least four cycles,
  // so the sequencer keeps pace with the write channel.
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOOK,
    ST_DRAW_REC,
    ST_DRAW_IDX,
    ST_LINK,
    ST_ENTRY,
    ST_BURST
  } state_e;

  state_e      state_r;
  state_e      state_nxt;
  part_close_t close_r;
  logic        touched_now_r;
  part_state_t part_r;
  logic        need_page_r;
  logic        need_index_r;
  page_idx_t   new_page_r;
  page_idx_t   new_index_r;
  logic        info_now;
  logic        dead;
  part_state_t look_state;
  part_state_t next_state;
  logic        read_take;
  logic        write_take;

  assign info_now    = i_info_valid;
  assign dead        = !i_active || i_kill;
  assign read_take   = state_r == ST_IDLE && i_close_valid && !dead && !info_now;
  assign o_close_pop = read_take;

  assign look_state  = touched_now_r ? part_state_t'(ram_rdata) : '0;

  always_comb begin
    next_state        = part_r;
    next_state.bursts = part_r.bursts + BURSTS_W'(close_r.records[PART_BUF_POS_W]);
    next_state.tail   = close_r.records[PART_BUF_POS_W-1:0];
    if (need_page_r) begin
      next_state.page        = new_page_r;
      next_state.index_count = need_index_r ? index_cnt_t'(1) : part_r.index_count + 1'b1;
    end
    if (need_index_r) next_state.index_page = new_index_r;
    if (!touched_now_r) next_state.first_index = new_index_r;
  end

  // ===========================================================================
  // Scratch writes
  // ===========================================================================

  addr_t entry_addr;
  addr_t link_addr;
  addr_t burst_addr;

  assign link_addr = page_addr(
      i_scratch_base, part_r.index_page
  ) + addr_t'(PART_IDX_PAGES * PART_IDX_BYTES);
  assign entry_addr = need_index_r ? page_addr(
      i_scratch_base, new_index_r
  ) : page_addr(
      i_scratch_base, part_r.index_page
  ) + addr_t'({part_r.index_count, 2'b00});
  assign burst_addr = page_addr(
      i_scratch_base, next_state.page
  ) + addr_t'({part_r.bursts[SLOT_OFF_W-1:0], {BUF_OFF_W{1'b0}}});

  always_comb begin
    o_wr         = '0;
    o_wr.part    = close_r.part;
    o_wr.records = close_r.records;
    o_wr_valid   = 1'b0;
    case (state_r)
      ST_LINK: begin
        o_wr_valid = !dead;
        o_wr.kind  = PART_WR_INDEX;
        o_wr.addr  = link_addr;
        o_wr.value = 32'(new_index_r) | (32'd1 << PART_IDX_VALID);
      end
      ST_ENTRY: begin
        o_wr_valid = !dead;
        o_wr.kind  = PART_WR_INDEX;
        o_wr.addr  = entry_addr;
        o_wr.value = 32'(new_page_r);
      end
      ST_BURST: begin
        o_wr_valid = !dead && !info_now;
        o_wr.kind  = PART_WR_BURST;
        o_wr.addr  = burst_addr;
      end
      ST_IDLE, ST_LOOK, ST_DRAW_REC, ST_DRAW_IDX: ;
      default: ;
    endcase
  end

  // The state word is written in the cycle the burst is queued.
  assign write_take   = state_r == ST_BURST && o_wr_valid && i_wr_ready;

  // ===========================================================================
  // Page draws
  // ===========================================================================

  assign o_draw_valid = i_rst_n && (state_r == ST_DRAW_REC || state_r == ST_DRAW_IDX);
  assign o_draw_list  = (state_r == ST_DRAW_IDX) ? list_t'(LIST_PART_IDX) : list_t'(LIST_PART_REC);
  assign o_draw_slot  = i_slot;
  assign o_draw_busy  = o_draw_valid;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: if (read_take) state_nxt = ST_LOOK;
      ST_LOOK: begin
        if (dead) state_nxt = ST_IDLE;
        else if (look_state.bursts[SLOT_OFF_W-1:0] == '0) state_nxt = ST_DRAW_REC;
        else state_nxt = ST_BURST;
      end
      ST_DRAW_REC: begin
        if (i_draw_ready) begin
          if (dead) state_nxt = ST_IDLE;
          else if (need_index_r) state_nxt = ST_DRAW_IDX;
          else state_nxt = ST_ENTRY;
        end
      end
      ST_DRAW_IDX: begin
        if (i_draw_ready) begin
          if (dead) state_nxt = ST_IDLE;
          else if (touched_now_r) state_nxt = ST_LINK;
          else state_nxt = ST_ENTRY;
        end
      end
      ST_LINK: begin
        if (dead) state_nxt = ST_IDLE;
        else if (i_wr_ready) state_nxt = ST_ENTRY;
      end
      ST_ENTRY: begin
        if (dead) state_nxt = ST_IDLE;
        else if (i_wr_ready) state_nxt = ST_BURST;
      end
      ST_BURST: begin
        if (dead || write_take) state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= ST_IDLE;
    else state_r <= state_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (read_take) close_r <= i_close;
    if (read_take) touched_now_r <= touched_r[i_side][part_t'(i_close.part)];
    if (state_r == ST_LOOK) begin
      part_r <= look_state;
      need_page_r <= look_state.bursts[SLOT_OFF_W-1:0] == '0;
      need_index_r <= look_state.bursts[SLOT_OFF_W-1:0] == '0 &&
          (!touched_now_r || look_state.index_count == index_cnt_t'(PART_IDX_PAGES));
    end
    if (state_r == ST_DRAW_REC && i_draw_ready) new_page_r <= i_draw_page;
    if (state_r == ST_DRAW_IDX && i_draw_ready) new_index_r <= i_draw_page;
  end

  always_ff @(posedge i_clk) begin
    for (int side = 0; side < 2; side++) begin
      if (!i_rst_n) touched_r[side] <= '0;
      else if (i_start && i_start_side == side_e'(side)) touched_r[side] <= '0;
      else if (write_take && i_side == side_e'(side))
        touched_r[side][part_t'(close_r.part)] <= 1'b1;
    end
  end

  // ===========================================================================
  // State RAM port: lookups first
  // ===========================================================================

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {i_side, part_t'(i_close.part)};
    ram_wdata = next_state;
    if (info_now) begin
      ram_en   = 1'b1;
      ram_addr = {i_info_side, part_t'(i_info_part)};
    end else if (read_take) begin
      ram_en = 1'b1;
    end else if (write_take) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = {i_side, part_t'(close_r.part)};
    end
  end

  // ===========================================================================
  // Lookup pipeline, two cycles
  // ===========================================================================

  logic        info_stage_r;
  logic        info_valid_r;
  logic        info_touched_r;
  /* verilator lint_off UNUSEDSIGNAL */  // a lookup needs the counts and first index page
  part_state_t info_state;
  /* verilator lint_on UNUSEDSIGNAL */

  assign info_state = part_state_t'(ram_rdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_stage_r <= 1'b0;
      info_valid_r <= 1'b0;
    end else begin
      info_stage_r <= i_info_valid;
      info_valid_r <= info_stage_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_info_valid) info_touched_r <= touched_r[i_info_side][part_t'(i_info_part)];
    if (info_stage_r) begin
      if (info_touched_r) begin
        o_info.records    <= {info_state.bursts, {PART_BUF_POS_W{1'b0}}} + 32'(info_state.tail);
        o_info.index_page <= info_state.first_index;
      end else begin
        o_info <= '0;
      end
    end
  end

  assign o_info_valid = i_rst_n && info_valid_r;
  assign o_idle       = state_r == ST_IDLE;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_draw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_draw_valid && !i_draw_ready |=> o_draw_valid && $stable(o_draw_list) && $stable(o_draw_slot));

  // A page is drawn only for a burst that starts it, an index page only
  // when the partition has none or its index page is full.
  a_draw_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_draw_valid |-> need_page_r &&
      (state_r == ST_DRAW_REC || need_index_r));

  // The count's width already keeps it within an index page.
  a_index_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_BURST |-> next_state.index_count != '0);

  a_records_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_take |-> i_close.records != '0 && int'(i_close.records) <= PART_BUF_RECS);

  a_part_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_take |-> int'(i_close.part) < PARTS);

  a_info_part_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_info_valid |-> int'(i_info_part) < PARTS);

  a_only_full_before_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_take |=> !touched_now_r || look_state.tail == '0);

  a_wr_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && o_wr.kind == PART_WR_BURST |->
      int'(o_wr.addr[11:0]) + PART_BUF_BYTES <= PAGE_BYTES);
  // verilog_format: on
`endif

endmodule
