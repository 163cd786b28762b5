// =============================================================================
// mhj_run_writer_burst.sv : run burst buffer and scratch write client
// =============================================================================

module mhj_run_writer_burst
  import mhj_pkg::*;
#(
    parameter  build_e BUILD       = BUILD_LARGE,
    localparam int     SLOTS       = num_slots(BUILD),
    localparam int     AXI_DW      = axi_data_w(BUILD),
    localparam int     BEAT_UNITS  = AXI_DW / REC_W,
    localparam int     UNITS_W     = $clog2(BEAT_UNITS + 1),
    localparam int     PAGE_BEAT_W = $clog2(PAGE_BYTES / (AXI_DW / 8))
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  page_t                         i_scratch_base,
    input  slot_state_t                   i_slot_state     [SLOTS],
    input  logic        [      SLOTS-1:0] i_slot_clear,
    // beats of the data stream (0) and the run-list stream (1)
    input  logic                          i_item_valid,
    output logic                          o_item_ready,
    input  logic                          i_item_stream,
    input  logic                          i_item_has_data,
    input  logic                          i_item_close,
    input  logic        [PAGE_BEAT_W-1:0] i_item_beat,
    input  logic        [    UNITS_W-1:0] i_item_units,
    input  logic        [     AXI_DW-1:0] i_item_data,
    input  page_idx_t                     i_item_page,
    input  logic                          i_item_page_valid,
    input  job_tag_t                      i_item_tag,
    input  ctx_t                          i_item_ctx,
    // page draws that complete after their beats arrived
    input  logic                          i_page_valid,
    input  logic                          i_page_stream,
    input  page_idx_t                     i_page,
    output logic                          o_closed,
    // write client
    output logic                          o_wr_req_valid,
    input  logic                          i_wr_req_ready,
    output mem_req_t                      o_wr_req,
    output logic                          o_wr_data_valid,
    input  logic                          i_wr_data_ready,
    output logic        [     AXI_DW-1:0] o_wr_data,
    output logic        [   AXI_DW/8-1:0] o_wr_strb,
    output logic        [      SLOTS-1:0] o_slot_busy
);

  // ===========================================================================
  // Buffer geometry
  // ===========================================================================

  // A segment holds one aligned 1 KiB window of a page, so a burst never
  // passes 1 KiB or a page boundary.
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int SEG_BEATS = MAX_WR_BYTES / BEAT_BYTES;
  localparam int OFFSET_W = $clog2(SEG_BEATS);
  localparam int WINDOW_W = PAGE_BEAT_W - OFFSET_W;
  localparam int SEGMENTS = (BUILD == BUILD_SMALL) ? 4 : 8;
  localparam int SEG_W = $clog2(SEGMENTS);
  localparam int BUF_DEPTH = SEGMENTS * SEG_BEATS;
  localparam int BURSTS_W = $clog2(SEGMENTS + 1);
  localparam int STREAMS = 2;
  localparam int W_DEPTH = 4;
  localparam int REQ_DEPTH = 4;
  localparam int CREDIT_W = $clog2(W_DEPTH + 1);
  localparam int UNIT_BYTES = REC_W / 8;

  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [SEG_W-1:0] seg_t;
  typedef logic [UNITS_W-1:0] units_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  typedef struct packed {
    seg_t     seg;
    job_tag_t tag;
    ctx_t     ctx;
    window_t  window;
    offset_t  last;
    units_t   last_units;
  } burst_t;

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    units_t            unit_count;
    logic              last;
    slot_t             slot;
  } w_entry_t;

  // ===========================================================================
  // Open segment per stream
  // ===========================================================================

  logic      [ STREAMS-1:0] open_valid_r;
  seg_t      [ STREAMS-1:0] open_seg_r;
  job_tag_t  [ STREAMS-1:0] open_tag_r;
  ctx_t      [ STREAMS-1:0] open_ctx_r;
  window_t   [ STREAMS-1:0] open_window_r;
  offset_t   [ STREAMS-1:0] open_last_r;
  units_t    [ STREAMS-1:0] open_units_r;
  logic      [SEGMENTS-1:0] free_r;

  page_idx_t [SEGMENTS-1:0] seg_page_r;
  logic      [SEGMENTS-1:0] seg_page_valid_r;
  logic      [SEGMENTS-1:0] seg_stream_r;

  logic      [ STREAMS-1:0] open_release;
  logic                     item_live;
  logic                     item_open;
  seg_t                     free_seg;
  logic                     free_any;
  logic                     ram_wr_ready;
  logic                     item_fire;
  logic                     item_write;
  seg_t                     item_seg;
  offset_t                  item_offset;
  logic                     close_push;
  burst_t                   close_burst;
  logic                     item_page_known;
  page_idx_t                item_page_now;

  assign item_live   = slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, i_item_tag);
  assign item_open   = open_valid_r[i_item_stream] && !open_release[i_item_stream];
  assign item_offset = i_item_beat[OFFSET_W-1:0];
  assign free_any    = |free_r;

  always_comb begin
    free_seg = '0;
    for (int seg = SEGMENTS - 1; seg >= 0; seg--) begin
      if (free_r[seg]) free_seg = seg_t'(seg);
    end
  end

  // Close-only items and items of dead jobs are always taken.
  always_comb begin
    if (!i_rst_n) o_item_ready = 1'b0;
    else if (!i_item_has_data || !item_live) o_item_ready = 1'b1;
    else o_item_ready = ram_wr_ready && (item_open || free_any);
  end

  assign item_fire = i_item_valid && o_item_ready;
  assign item_write = item_fire && i_item_has_data && item_live;
  assign item_seg = item_open ? open_seg_r[i_item_stream] : free_seg;

  // A draw that lands in the cycle a segment opens is taken directly.
  assign item_page_known = i_item_page_valid || (i_page_valid && i_page_stream == i_item_stream);
  assign item_page_now = i_item_page_valid ? i_item_page : i_page;

  always_comb begin
    close_burst = '0;
    close_push  = 1'b0;
    if (item_write) begin
      close_push             = i_item_close || item_offset == offset_t'(SEG_BEATS - 1);
      close_burst.seg        = item_seg;
      close_burst.tag        = i_item_tag;
      close_burst.ctx        = item_open ? open_ctx_r[i_item_stream] : i_item_ctx;
      close_burst.window     = i_item_beat[PAGE_BEAT_W-1:OFFSET_W];
      close_burst.last       = item_offset;
      close_burst.last_units = i_item_units;
    end else if (item_fire && !i_item_has_data && item_live && item_open) begin
      close_push             = i_item_close;
      close_burst.seg        = open_seg_r[i_item_stream];
      close_burst.tag        = open_tag_r[i_item_stream];
      close_burst.ctx        = open_ctx_r[i_item_stream];
      close_burst.window     = open_window_r[i_item_stream];
      close_burst.last       = open_last_r[i_item_stream];
      close_burst.last_units = open_units_r[i_item_stream];
    end
  end

  assign o_closed = close_push;

  // ===========================================================================
  // Burst buffer
  // ===========================================================================

  logic                         ram_rd_en;
  logic [$clog2(BUF_DEPTH)-1:0] ram_rd_addr;
  logic [           AXI_DW-1:0] ram_rd_data;

  mhj_banked_ram #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DW)
  ) u_buffer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(item_write),
      .o_wr_ready(ram_wr_ready),
      .i_wr_addr ({item_seg, item_offset}),
      .i_wr_data (i_item_data),
      .i_rd_en   (ram_rd_en),
      .i_rd_addr (ram_rd_addr),
      .o_rd_data (ram_rd_data)
  );

  // ===========================================================================
  // Closed bursts, in close order
  // ===========================================================================

  burst_t                            head;
  logic                              head_valid;
  logic                              head_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // never full, one segment per entry
  logic   [$clog2(SEGMENTS + 1)-1:0] closed_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              closed_ready;

  mhj_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(SEGMENTS)
  ) u_closed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(close_push),
      .o_ready(closed_ready),
      .i_data (close_burst),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(closed_count)
  );

  // ===========================================================================
  // Read ahead into the W queue
  // ===========================================================================

  // A burst is dropped or started when its first beat would be read, and it
  // waits there for its page. Once started it goes out whole, because its
  // request may already be raised.
  offset_t   read_beat_r;
  logic      head_drop;
  logic      head_read;
  logic      head_last;
  logic      w_room;
  logic      req_room;
  logic      read_valid_r;
  logic      read_first_r;
  logic      read_last_r;
  units_t    read_units_r;
  slot_t     read_slot_r;
  mem_req_t  read_req_r;
  credit_t   w_count;
  credit_t   req_count;
  logic      head_page_valid;
  page_idx_t head_page;

  assign head_page_valid = seg_page_valid_r[head.seg];
  assign head_page = seg_page_r[head.seg];
  assign head_drop = head_valid && read_beat_r == '0 && !slot_set#(SLOTS)::tag_live(
      i_slot_state, i_slot_clear, head.tag
  );
  assign w_room = (w_count + credit_t'(read_valid_r)) < credit_t'(W_DEPTH);
  assign req_room = (req_count + credit_t'(read_valid_r && read_first_r)) < credit_t'(REQ_DEPTH);
  assign head_read = head_valid && !head_drop && w_room &&
      (read_beat_r != '0 || (req_room && head_page_valid));
  assign head_last = (read_beat_r == head.last);
  assign head_pop = head_drop || (head_read && head_last);

  assign ram_rd_en = head_read;
  assign ram_rd_addr = {head.seg, read_beat_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_beat_r  <= '0;
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= head_read;
      if (head_pop) read_beat_r <= '0;
      else if (head_read) read_beat_r <= read_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_read) begin
      read_first_r <= (read_beat_r == '0);
      read_last_r <= head_last;
      read_units_r <= head_last ? head.last_units : units_t'(BEAT_UNITS);
      read_slot_r <= head.tag.slot;
      read_req_r.addr <= page_addr(
          i_scratch_base, head_page
      ) + addr_t'({head.window, {(OFFSET_W + $clog2(
          BEAT_BYTES
      )) {1'b0}}});
      read_req_r.len <= MEM_LEN_W'(head.last);
      read_req_r.tag <= head.tag;
      read_req_r.ctx <= head.ctx;
      read_req_r.host <= 1'b0;
      read_req_r.scratch <= 1'b1;
      read_req_r.user <= MEM_USER_W'(head.tag);
      read_req_r.above_floor <= 1'b0;
    end
  end

  // ===========================================================================
  // W queue and request queue
  // ===========================================================================

  w_entry_t w_in;
  w_entry_t w_head;
  logic     w_valid;
  logic     w_ready;
  logic     w_pop;
  mem_req_t req_head;
  logic     req_valid;
  logic     req_ready;
  logic     req_fire;
  credit_t  credit_r;

  assign w_in = '{
          data: ram_rd_data,
          unit_count: read_units_r,
          last: read_last_r,
          slot: read_slot_r
      };

  mhj_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(read_valid_r),
      .o_ready(w_ready),
      .i_data (w_in),
      .o_valid(w_valid),
      .i_ready(w_pop),
      .o_data (w_head),
      .o_count(w_count)
  );

  // A request is raised together with its first beat, so W never waits on
  // the buffer once the request is taken.
  mhj_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(read_valid_r && read_first_r),
      .o_ready(req_ready),
      .i_data (read_req_r),
      .o_valid(req_valid),
      .i_ready(i_wr_req_ready && i_rst_n),
      .o_data (req_head),
      .o_count(req_count)
  );

  assign o_wr_req_valid  = req_valid && i_rst_n;
  assign o_wr_req        = req_head;
  assign req_fire        = o_wr_req_valid && i_wr_req_ready;
  assign o_wr_data_valid = w_valid && (credit_r != '0) && i_rst_n;
  assign o_wr_data       = w_head.data;
  assign w_pop           = o_wr_data_valid && i_wr_data_ready;

  always_comb begin
    for (int unit = 0; unit < BEAT_UNITS; unit++) begin
      o_wr_strb[unit*UNIT_BYTES+:UNIT_BYTES] = {UNIT_BYTES{units_t'(unit) < w_head.unit_count}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credit_r <= '0;
    else credit_r <= credit_r + credit_t'(req_fire) - credit_t'(w_pop && w_head.last);
  end

  // ===========================================================================
  // Segment and burst bookkeeping
  // ===========================================================================

  logic [   SLOTS-1:0][BURSTS_W-1:0] bursts_r;
  logic [SEGMENTS-1:0]               free_nxt;

  // An open segment of a dead job goes back to the pool.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      open_release[stream] = open_valid_r[stream] &&
          !slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, open_tag_r[stream]);
    end
  end

  always_comb begin
    free_nxt = free_r;
    if (item_write && !item_open) free_nxt[free_seg] = 1'b0;
    if (head_pop) free_nxt[head.seg] = 1'b1;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (open_release[stream]) free_nxt[open_seg_r[stream]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_r <= '1;
    else free_r <= free_nxt;
  end

  always_ff @(posedge i_clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (!i_rst_n) begin
        open_valid_r[stream] <= 1'b0;
      end else if (item_write && i_item_stream == stream[0]) begin
        open_valid_r[stream] <= !close_push;
      end else if (close_push && i_item_stream == stream[0]) begin
        open_valid_r[stream] <= 1'b0;
      end else if (open_release[stream]) begin
        open_valid_r[stream] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (item_write && i_item_stream == stream[0]) begin
        if (!item_open) begin
          open_seg_r[stream]    <= free_seg;
          open_tag_r[stream]    <= i_item_tag;
          open_ctx_r[stream]    <= i_item_ctx;
          open_window_r[stream] <= i_item_beat[PAGE_BEAT_W-1:OFFSET_W];
        end
        open_last_r[stream]  <= item_offset;
        open_units_r[stream] <= i_item_units;
      end
    end
  end

  // Page of each segment, set at open or by the draw that completes later
  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (!i_rst_n) begin
        seg_page_valid_r[seg] <= 1'b0;
      end else if (item_write && !item_open && free_seg == seg_t'(seg)) begin
        seg_page_valid_r[seg] <= item_page_known;
      end else if (i_page_valid && !free_r[seg] && !seg_page_valid_r[seg] &&
                   seg_stream_r[seg] == i_page_stream) begin
        seg_page_valid_r[seg] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (item_write && !item_open && free_seg == seg_t'(seg)) begin
        seg_page_r[seg]   <= item_page_now;
        seg_stream_r[seg] <= i_item_stream;
      end else if (i_page_valid && !free_r[seg] && !seg_page_valid_r[seg] &&
                   seg_stream_r[seg] == i_page_stream) begin
        seg_page_r[seg] <= i_page;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n) begin
        bursts_r[slot] <= '0;
      end else begin
        bursts_r[slot] <= bursts_r[slot]
            + BURSTS_W'(close_push && close_burst.tag.slot == slot_t'(slot))
            - BURSTS_W'(head_drop && head.tag.slot == slot_t'(slot))
            - BURSTS_W'(w_pop && w_head.last && w_head.slot == slot_t'(slot));
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_busy[slot] = bursts_r[slot] != '0;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (open_valid_r[stream] && open_tag_r[stream].slot == slot_t'(slot))
          o_slot_busy[slot] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_closed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_push |-> closed_ready);

  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |-> w_ready);

  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r && read_first_r |-> req_ready);

  a_w_continuous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r != '0 |-> o_wr_data_valid);

  a_seg_free_on_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_write && !item_open |-> free_r[free_seg] && item_offset == '0);

  a_beat_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_write && item_open |->
      i_item_beat[PAGE_BEAT_W-1:OFFSET_W] == open_window_r[i_item_stream] &&
      item_offset == open_last_r[i_item_stream] + 1'b1 &&
      i_item_tag == open_tag_r[i_item_stream]);

  a_full_unless_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_write && i_item_units != units_t'(BEAT_UNITS) |-> i_item_close);

  a_req_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> (int'(o_wr_req.addr[11:0]) + (int'(o_wr_req.len) + 1) * BEAT_BYTES) <= PAGE_BYTES);

  a_req_1k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> (int'(o_wr_req.len) + 1) * BEAT_BYTES <= MAX_WR_BYTES);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(o_wr_req));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(o_wr_data) &&
      $stable(o_wr_strb));
  // verilog_format: on
`endif

endmodule
