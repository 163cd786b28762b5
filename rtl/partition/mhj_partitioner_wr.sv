// =============================================================================
// mhj_partitioner_wr.sv : partition burst staging and scratch write client
// =============================================================================

module mhj_partitioner_wr
  import mhj_pkg::*;
  import mhj_part_pkg::*;
#(
    parameter  build_e BUILD       = BUILD_LARGE,
    localparam int     AXI_DW      = axi_data_w(BUILD),
    localparam int     BURST_BEATS = PART_BUF_BYTES / (AXI_DW / 8)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_flush,
    input  logic                                   i_count_en,
    input  job_tag_t                               i_tag,
    input  ctx_t                                   i_ctx,
    // segment reserve at read-out, burst data one cycle later
    output logic                                   o_seg_free,
    input  logic                                   i_reserve,
    /* verilator lint_off UNUSEDSIGNAL */  // the partition is the read-out's
    input  part_wr_t                               i_reserve_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_fill,
    input  logic     [BURST_BEATS-1:0][AXI_DW-1:0] i_fill_data,
    // write client
    output logic                                   o_wr_req_valid,
    input  logic                                   i_wr_req_ready,
    output mem_req_t                               o_wr_req,
    output logic                                   o_wr_data_valid,
    input  logic                                   i_wr_data_ready,
    output logic     [     AXI_DW-1:0]             o_wr_data,
    output logic     [   AXI_DW/8-1:0]             o_wr_strb,
    input  logic                                   i_wr_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // user carries the job tag only
    input  logic     [           15:0]             i_wr_resp_user,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   o_quiet,
    output logic                                   o_idle
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  // Two segments of one burst each stay within 4,096 bits of flops. One is
  // filled while the other drains, which keeps the W channel busy.
  localparam int SEGS = 2;
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_RECS = BEAT_BYTES / PART_REC_BYTES;
  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam int BEAT_OFF_W = $clog2(BEAT_BYTES);
  localparam int WORDS = BEAT_BYTES / PART_IDX_BYTES;
  localparam int WORD_W = $clog2(WORDS);
  localparam int OUTSTANDING_W = 8;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  typedef struct packed {
    part_wr_kind_e           kind;
    logic [PART_BUF_POS_W:0] records;
    addr_t                   addr;
    beat_t                   last;
  } seg_meta_t;

  // ===========================================================================
  // Segments
  // ===========================================================================

  logic      [  SEGS-1:0]                              seg_valid_r;
  logic      [  SEGS-1:0]                              seg_filled_r;
  logic      [  SEGS-1:0]                              seg_loaded_r;
  logic      [  SEGS-1:0]                              seg_issued_r;
  seg_meta_t [  SEGS-1:0]                              seg_meta_r;
  logic      [  SEGS-1:0][BURST_BEATS-1:0][AXI_DW-1:0] seg_data_r;
  logic                                                alloc_ptr_r;
  logic                                                load_ptr_r;
  logic                                                send_ptr_r;
  logic                                                fill_seg_r;
  seg_meta_t                                           reserve_meta;
  logic      [AXI_DW-1:0]                              index_beat;
  logic                                                load;
  logic                                                req_fire;
  logic                                                data_fire;
  logic                                                data_last;
  logic                                                req_seg_r;
  beat_t                                               beat_r;

  assign o_seg_free = !seg_valid_r[alloc_ptr_r];

  // A burst of n records takes ceil(32 n / BEAT_BYTES) beats. An index entry
  // is one beat whose strobes select its four bytes.
  always_comb begin
    reserve_meta.kind    = i_reserve_wr.kind;
    reserve_meta.records = i_reserve_wr.records;
    if (i_reserve_wr.kind == PART_WR_INDEX) begin
      reserve_meta.addr = {i_reserve_wr.addr[ADDR_W-1:BEAT_OFF_W], {BEAT_OFF_W{1'b0}}};
      reserve_meta.last = '0;
    end else begin
      reserve_meta.addr = i_reserve_wr.addr;
      reserve_meta.last = beat_t'((int'(i_reserve_wr.records) + BEAT_RECS - 1) / BEAT_RECS - 1);
    end
    for (int word = 0; word < WORDS; word++) index_beat[32*word+:32] = i_reserve_wr.value;
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < SEGS; seg++) begin
      if (!i_rst_n) begin
        seg_valid_r[seg]  <= 1'b0;
        seg_filled_r[seg] <= 1'b0;
        seg_loaded_r[seg] <= 1'b0;
        seg_issued_r[seg] <= 1'b0;
      end else if (i_flush && !seg_loaded_r[seg]) begin
        seg_valid_r[seg]  <= 1'b0;
        seg_filled_r[seg] <= 1'b0;
      end else begin
        if (i_reserve && alloc_ptr_r == seg[0]) begin
          seg_valid_r[seg]  <= 1'b1;
          seg_filled_r[seg] <= i_reserve_wr.kind == PART_WR_INDEX;
        end
        if (i_fill && fill_seg_r == seg[0]) seg_filled_r[seg] <= 1'b1;
        if (load && load_ptr_r == seg[0]) seg_loaded_r[seg] <= 1'b1;
        if (req_fire && req_seg_r == seg[0]) seg_issued_r[seg] <= 1'b1;
        if (data_fire && data_last && send_ptr_r == seg[0]) begin
          seg_valid_r[seg]  <= 1'b0;
          seg_filled_r[seg] <= 1'b0;
          seg_loaded_r[seg] <= 1'b0;
          seg_issued_r[seg] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < SEGS; seg++) begin
      if (i_reserve && alloc_ptr_r == seg[0]) begin
        seg_meta_r[seg] <= reserve_meta;
        if (i_reserve_wr.kind == PART_WR_INDEX) seg_data_r[seg][0] <= index_beat;
      end
      if (i_fill && fill_seg_r == seg[0]) seg_data_r[seg] <= i_fill_data;
    end
  end

  // The burst of a reserve is filled in the next cycle.
  always_ff @(posedge i_clk) begin
    if (i_reserve) fill_seg_r <= alloc_ptr_r;
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A raised request is held until taken, even after a kill, and its data
  // then goes out whole. Segments not yet raised are dropped.
  logic     req_valid_r;
  mem_req_t req_r;
  logic     req_idle;

  assign o_wr_req_valid = req_valid_r && i_rst_n;
  assign o_wr_req = req_r;
  assign req_fire = o_wr_req_valid && i_wr_req_ready;
  assign req_idle = !req_valid_r || req_fire;
  assign load = req_idle && !i_flush && seg_valid_r[load_ptr_r] && !seg_loaded_r[load_ptr_r] &&
      (seg_filled_r[load_ptr_r] || (i_fill && fill_seg_r == load_ptr_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      alloc_ptr_r <= 1'b0;
      load_ptr_r  <= 1'b0;
    end else begin
      if (load) req_valid_r <= 1'b1;
      else if (req_fire) req_valid_r <= 1'b0;
      if (load) load_ptr_r <= !load_ptr_r;
      if (i_flush) alloc_ptr_r <= load_ptr_r;
      else if (i_reserve) alloc_ptr_r <= !alloc_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      req_seg_r     <= load_ptr_r;
      req_r.addr    <= seg_meta_r[load_ptr_r].addr;
      req_r.len     <= MEM_LEN_W'(seg_meta_r[load_ptr_r].last);
      req_r.tag     <= i_tag;
      req_r.ctx     <= i_ctx;
      req_r.host    <= 1'b0;
      req_r.scratch <= 1'b1;
      req_r.user    <= MEM_USER_W'(i_tag);
      req_r.above_floor <= 1'b0;
    end
  end

  // ===========================================================================
  // Write data, in request order
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // the address left with the request
  seg_meta_t              send_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [WORD_W-1:0] send_word_r[SEGS];
  logic      [WORD_W-1:0] send_word;

  assign send_word       = send_word_r[send_ptr_r];
  assign send_meta       = seg_meta_r[send_ptr_r];
  assign o_wr_data_valid = i_rst_n && seg_valid_r[send_ptr_r] && seg_issued_r[send_ptr_r];
  assign o_wr_data       = seg_data_r[send_ptr_r][beat_r];
  assign data_fire       = o_wr_data_valid && i_wr_data_ready;
  assign data_last       = beat_r == send_meta.last;

  always_comb begin
    o_wr_strb = '0;
    if (send_meta.kind == PART_WR_INDEX) begin
      for (int word = 0; word < WORDS; word++) begin
        if (send_word == WORD_W'(unsigned'(word))) o_wr_strb[4*word+:4] = '1;
      end
    end else begin
      for (int rec = 0; rec < BEAT_RECS; rec++) begin
        if (int'(beat_r) * BEAT_RECS + rec < int'(send_meta.records)) begin
          o_wr_strb[rec*PART_REC_BYTES+:PART_REC_BYTES] = '1;
        end
      end
    end
  end

  // the index entry's word within its beat
  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < SEGS; seg++) begin
      if (i_reserve && alloc_ptr_r == seg[0]) begin
        send_word_r[seg] <= i_reserve_wr.addr[BEAT_OFF_W-1:2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r     <= '0;
      send_ptr_r <= 1'b0;
    end else if (data_fire) begin
      if (data_last) begin
        beat_r     <= '0;
        send_ptr_r <= !send_ptr_r;
      end else begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================

  // The memory port drops responses of a killed job, so the count starts
  // again at every flush and counts only while the side runs.
  outstanding_t outstanding_r;
  logic         resp_match;

  assign resp_match = i_wr_resp_valid && i_count_en && job_tag_t'(i_wr_resp_user[$bits(
      job_tag_t
  )-1:0]) == i_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) outstanding_r <= '0;
    else
      outstanding_r <= outstanding_r + outstanding_t'(req_fire && i_count_en) -
          outstanding_t'(resp_match);
  end

  assign o_quiet = outstanding_r == '0;
  assign o_idle  = seg_valid_r == '0 && !req_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_seg_free);

  a_fill_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill && !i_flush |-> seg_valid_r[fill_seg_r] && !seg_filled_r[fill_seg_r]);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(o_wr_req));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(o_wr_data) &&
      $stable(o_wr_strb));

  a_req_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> (int'(o_wr_req.addr[11:0]) + (int'(o_wr_req.len) + 1) * BEAT_BYTES) <= PAGE_BYTES);

  a_req_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> o_wr_req.addr[BEAT_OFF_W-1:0] == '0);

  a_strb_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_data_valid |-> o_wr_strb != '0);

  a_resp_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_match |-> outstanding_r != '0 || req_fire);

  a_send_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid |-> seg_loaded_r[send_ptr_r]);
  // verilog_format: on
`endif

endmodule
