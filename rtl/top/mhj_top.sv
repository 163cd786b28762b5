// =============================================================================
// mhj_top.sv : Morehead-JSE engine top level
// =============================================================================

module mhj_top
  import mhj_pkg::*;
#(
    parameter build_e BUILD  = BUILD_LARGE,
    localparam int    CTXS   = num_ctx(BUILD),
    localparam int    SLOTS  = num_slots(BUILD),
    localparam int    LANES  = num_lanes(BUILD),
    localparam int    AXI_DW = axi_data_w(BUILD),
    localparam int    AXI_SW = AXI_DW / 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,

    // AXI4-Lite subordinate
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [2:0]             i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [31:0]            i_axil_wdata,
    input  logic [3:0]             i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [1:0]             o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [2:0]             i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [31:0]            o_axil_rdata,
    output logic [1:0]             o_axil_rresp,

    // AXI4 manager
    output logic                   o_axi_awvalid,
    input  logic                   i_axi_awready,
    output logic [AXI_ID_W-1:0]    o_axi_awid,
    output logic [ADDR_W-1:0]      o_axi_awaddr,
    output logic [7:0]             o_axi_awlen,
    output logic [2:0]             o_axi_awsize,
    output logic [1:0]             o_axi_awburst,
    output logic [3:0]             o_axi_awcache,
    output logic [2:0]             o_axi_awprot,
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    output logic [AXI_DW-1:0]      o_axi_wdata,
    output logic [AXI_SW-1:0]      o_axi_wstrb,
    output logic                   o_axi_wlast,
    input  logic                   i_axi_bvalid,
    output logic                   o_axi_bready,
    input  logic [AXI_ID_W-1:0]    i_axi_bid,
    input  logic [1:0]             i_axi_bresp,
    output logic                   o_axi_arvalid,
    input  logic                   i_axi_arready,
    output logic [AXI_ID_W-1:0]    o_axi_arid,
    output logic [ADDR_W-1:0]      o_axi_araddr,
    output logic [7:0]             o_axi_arlen,
    output logic [2:0]             o_axi_arsize,
    output logic [1:0]             o_axi_arburst,
    output logic [3:0]             o_axi_arcache,
    output logic [2:0]             o_axi_arprot,
    input  logic                   i_axi_rvalid,
    output logic                   o_axi_rready,
    input  logic [AXI_ID_W-1:0]    i_axi_rid,
    input  logic [AXI_DW-1:0]      i_axi_rdata,
    input  logic [1:0]             i_axi_rresp,
    input  logic                   i_axi_rlast,

    // interrupts
    output logic [CTXS-1:0]        o_irq
);

  // ===========================================================================
  // Host interface and scheduler wires
  // ===========================================================================

  logic [CTXS-1:0]     ctx_ready;
  logic [3:0]          ctx_weight  [CTXS];
  window_t             ctx_win     [CTXS];
  logic [15:0]         ctx_quota   [CTXS];
  logic [CTXS-1:0]     ctx_abort;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the testbench and the coverage model
  logic [CTXS-1:0]     ctx_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                grant_valid;
  ctx_t                grant_ctx;
  logic [SLOTS-1:0]    slot_active;
  logic [SLOTS-1:0]    slot_shadow;
  page_t               scratch_base;
  logic [15:0]         scratch_count;
  page_cnt_t           scratch_usable;
  logic                pool_reset;
  page_cnt_t           pool_free;
  page_cnt_t           ctx_resv     [CTXS];
  page_cnt_t           ctx_drawn    [CTXS];

  logic [SLOTS-1:0]    resv_req;
  bound_t              resv_pages   [SLOTS];
  logic [SLOTS-1:0]    resv_grant;
  logic [SLOTS-1:0]    resv_held;
  logic [SLOTS-1:0]    list_free;
  list_t               list_free_id [SLOTS];
  logic [SLOTS-1:0]    list_free_done;
  logic [SLOTS-1:0]    page_release;
  logic [SLOTS-1:0]    page_release_done;

  logic                run_cmd_valid;
  logic                run_cmd_ready;
  mhj_sort_pkg::run_cmd_t   run_cmd;
  logic                run_done_valid;
  mhj_sort_pkg::run_done_t  run_done;
  logic                merge_cmd_valid;
  logic                merge_cmd_ready;
  mhj_sort_pkg::merge_cmd_t merge_cmd;
  logic                merge_done_valid;
  job_tag_t            merge_done_tag;
  logic [SLOTS-1:0]    sort_idle;
  logic [SLOTS-1:0]    run_gen_idle;
  logic [SLOTS-1:0]    run_writer_idle;
  logic [SLOTS-1:0]    merge_idle;

  logic                part_cmd_valid;
  logic                part_cmd_ready;
  mhj_part_pkg::part_cmd_t  part_cmd;
  logic                part_done_valid;
  job_tag_t            part_done_tag;
  logic                part_info_req;
  mhj_part_pkg::side_e part_info_side;
  logic [7:0]          part_info_part;
  logic                part_info_valid;
  mhj_part_pkg::part_info_t part_info;
  logic                read_cmd_valid;
  logic                read_cmd_ready;
  mhj_part_pkg::part_read_cmd_t read_cmd;
  logic [SLOTS-1:0]    log_hold;
  logic [SLOTS-1:0]    log_restart;
  logic [SLOTS-1:0]    log_quiet;
  logic [SLOTS-1:0]    bank_bump;
  logic [SLOTS-1:0]    bank_swept;
  logic [SLOTS-1:0]    part_idle;
  logic [SLOTS-1:0]    reader_idle;

  // allocator ports: draws 0 chain log, 1 run writer, 2 partitioner; next
  // lookups 0 chain scan, 1 merge tree
  localparam int DRAW_PORTS = 3;
  localparam int NEXT_PORTS = 2;

  logic [DRAW_PORTS-1:0] draw_valid;
  slot_t               draw_slot    [DRAW_PORTS];
  list_t               draw_list    [DRAW_PORTS];
  logic [DRAW_PORTS-1:0] draw_ready;
  page_idx_t           draw_page;
  logic [NEXT_PORTS-1:0] next_valid;
  page_idx_t           next_page    [NEXT_PORTS];
  logic [NEXT_PORTS-1:0] next_ready;
  logic [NEXT_PORTS-1:0] next_resp_valid;
  page_idx_t           next_resp_page;
  logic [1:0]          own_valid;
  page_idx_t           own_page     [2];
  logic [1:0]          own_resp_valid;
  job_tag_t            own_tag      [2];
  logic [1:0]          own_held;

  logic                fetch_valid;
  logic                fetch_ready;
  ctx_t                fetch_ctx;
  job_tag_t            fetch_tag;
  logic                desc_valid;
  ctx_t                desc_ctx;
  job_tag_t            desc_tag;
  logic [511:0]        desc_data;
  ring_idx_t           desc_index;
  logic                desc_err;

  logic                cpl_valid;
  logic                cpl_ready;
  cpl_t                cpl;

  slot_state_t         slot_state  [SLOTS];
  slot_job_t           slot_job    [SLOTS];
  logic [SLOTS-1:0]    slot_clear;
  logic [SLOTS-1:0]    slot_quiet;
  logic [SLOTS-1:0]    slot_release;

  logic                win_wr_valid;
  slot_t               win_wr_slot;
  logic                win_wr_parity;
  ctx_t                win_wr_ctx;
  window_t             win_wr_win;

  // ===========================================================================
  // Memory port client wires
  // ===========================================================================

  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  mem_req_t                  rd_req       [NUM_RD_CLIENTS];
  logic [NUM_RD_CLIENTS-1:0] rd_valid;
  logic [RD_BEAT_W-1:0]      rd_beat;
  logic [AXI_DW-1:0]         rd_data;
  logic                      rd_err;
  logic                      rd_last;
  logic [MEM_USER_W-1:0]     rd_user;

  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  mem_req_t                  wr_req       [NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_data_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_data_ready;
  logic [AXI_DW-1:0]         wr_data      [NUM_WR_CLIENTS];
  logic [AXI_SW-1:0]         wr_strb      [NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_resp_valid;
  logic                      wr_resp_err;
  logic [MEM_USER_W-1:0]     wr_resp_user;
  /* verilator lint_off UNUSEDSIGNAL */  // only the result writer counts its checks
  logic [NUM_WR_CLIENTS-1:0] wr_check_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      wr_check_pass;
  logic [MEM_USER_W-1:0]     wr_check_user;

  logic [1:0]                mem_busy     [SLOTS];
  logic [1:0]                mem_req_busy [SLOTS];
  logic [1:0]                mem_err_busy [SLOTS];

  // ===========================================================================
  // Datapath wires
  // ===========================================================================

  logic                col_cmd_valid;
  logic                col_cmd_ready;
  col_cmd_t            col_cmd;
  logic                col_done_valid;
  job_tag_t            col_done_tag;

  logic                tuple_valid;
  logic                tuple_ready;
  beat_hdr_t           tuple_hdr;
  tuple_lane_t         tuple_lane  [LANES];

  logic [NUM_DESTS-1:0] norm_valid;
  beat_hdr_t           norm_hdr;
  norm_lane_t          norm_lane   [LANES];

  logic [NUM_DESTS-1:0] dest_valid;
  logic [NUM_DESTS-1:0] dest_ready;
  beat_hdr_t           dest_hdr    [NUM_DESTS];
  norm_lane_t          dest_lane   [NUM_DESTS][LANES];
  logic [NUM_DESTS-1:0][SLOTS-1:0] credit_return;
  logic [SLOTS-1:0]    ht_slot_open;
  logic [SLOTS-1:0]    out_room;
  logic [SLOTS-1:0]    queue_idle  [NUM_DESTS];
  logic [SLOTS-1:0]    key_norm_idle;

  logic                read_valid;
  logic                read_ready;
  beat_hdr_t           read_hdr;
  norm_lane_t          read_lane   [LANES];

  logic                ht_in_valid;
  logic                ht_in_ready;
  beat_hdr_t           ht_in_hdr;
  norm_lane_t          ht_in_lane  [LANES];

  logic                ht_res_valid;
  logic                ht_res_ready;
  beat_hdr_t           ht_res_hdr;
  res_lane_t           ht_res_lane [LANES];

  logic                res_valid;
  logic                res_ready;
  beat_hdr_t           res_hdr;
  res_lane_t           res_lane    [LANES];

  logic                rg_valid;
  logic                rg_ready;
  rec_hdr_t            rg_hdr;
  sort_rec_t           rg_rec      [LANES];
  logic                mt_valid;
  logic                mt_ready;
  rec_hdr_t            mt_hdr;
  sort_rec_t [LANES-1:0] mt_rec_packed;
  sort_rec_t           mt_rec      [LANES];
  logic                mt_final;
  logic                rw_in_valid;
  logic                rw_in_ready;
  rec_hdr_t            rw_in_hdr;
  sort_rec_t           rw_in_rec   [LANES];
  logic                fin_valid;
  logic                fin_ready;

  logic [SLOTS-1:0]    scan_start;
  logic                ht_done_valid;
  job_tag_t            ht_done_tag;
  stream_kind_e        ht_done_kind;
  logic [SLOTS-1:0]    flush;
  logic [SLOTS-1:0]    flush_done;
  logic [63:0]         rows_written [SLOTS];

  logic [SLOTS-1:0]    bank_req;
  logic [2:0]          bank_log2    [SLOTS];
  logic [SLOTS-1:0]    bank_grant;
  logic [3:0]          bank_base    [SLOTS];
  logic [2:0]          group_log2   [SLOTS];
  logic                gen_bump_valid;
  logic [MAX_BANKS-1:0] gen_bump_mask;
  logic [MAX_BANKS-1:0] bank_ready;

  logic [SLOTS-1:0]    end_valid;
  cpl_t                end_cpl      [SLOTS];
  logic [SLOTS-1:0]    end_ready;

  logic [SLOTS-1:0]    col_idle;
  logic [SLOTS-1:0]    norm_idle;
  logic [SLOTS-1:0]    ht_idle;
  logic [SLOTS-1:0]    ht_arb_idle;
  logic [SLOTS-1:0]    rw_idle;
  logic [SLOTS-1:0]    mux_idle;

  err_evt_t            errors       [4];

  hold_t               hold_sched   [SLOTS];
  hold_t               hold_col     [SLOTS];
  hold_t               hold_table   [SLOTS];
  hold_t               hold_pages   [SLOTS];
  hold_t               hold_result  [SLOTS];
  hold_t               hold_mem     [SLOTS];

  // ===========================================================================
  // Host interface
  // ===========================================================================

  mhj_host_if #(
      .BUILD(BUILD)
  ) u_host_if (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awprot   (i_axil_awprot),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arprot   (i_axil_arprot),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_irq           (o_irq),
      .o_ctx_ready     (ctx_ready),
      .o_ctx_weight    (ctx_weight),
      .o_ctx_win       (ctx_win),
      .o_ctx_quota     (ctx_quota),
      .o_ctx_abort     (ctx_abort),
      .i_grant_valid   (grant_valid),
      .i_grant_ctx     (grant_ctx),
      .i_slot_active   (slot_active),
      .i_slot_shadow   (slot_shadow),
      .o_scratch_base  (scratch_base),
      .o_scratch_pages (scratch_count),
      .o_pool_reset    (pool_reset),
      .i_pool_free     (pool_free),
      .i_ctx_resv      (ctx_resv),
      .i_ctx_drawn     (ctx_drawn),
      .i_fetch_valid   (fetch_valid),
      .o_fetch_ready   (fetch_ready),
      .i_fetch_ctx     (fetch_ctx),
      .i_fetch_tag     (fetch_tag),
      .o_desc_valid    (desc_valid),
      .o_desc_ctx      (desc_ctx),
      .o_desc_tag      (desc_tag),
      .o_desc_data     (desc_data),
      .o_desc_index    (desc_index),
      .o_desc_err      (desc_err),
      .i_cpl_valid     (cpl_valid),
      .o_cpl_ready     (cpl_ready),
      .i_cpl           (cpl),
      .o_rd_req_valid  (rd_req_valid[RD_HOST]),
      .i_rd_req_ready  (rd_req_ready[RD_HOST]),
      .o_rd_req        (rd_req[RD_HOST]),
      .i_rd_valid      (rd_valid[RD_HOST]),
      .i_rd_data       (rd_data),
      .i_rd_err        (rd_err),
      .i_rd_last       (rd_last),
      .i_rd_user       (rd_user),
      .o_wr_req_valid  (wr_req_valid[WR_HOST]),
      .i_wr_req_ready  (wr_req_ready[WR_HOST]),
      .o_wr_req        (wr_req[WR_HOST]),
      .o_wr_data_valid (wr_data_valid[WR_HOST]),
      .i_wr_data_ready (wr_data_ready[WR_HOST]),
      .o_wr_data       (wr_data[WR_HOST]),
      .o_wr_strb       (wr_strb[WR_HOST]),
      .i_wr_resp_valid (wr_resp_valid[WR_HOST]),
      .i_wr_resp_err   (wr_resp_err),
      .i_wr_resp_user  (wr_resp_user)
  );

  // ===========================================================================
  // Scheduler and job sequencers
  // ===========================================================================

  mhj_sched #(
      .BUILD(BUILD)
  ) u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_ready      (ctx_ready),
      .i_ctx_weight     (ctx_weight),
      .i_ctx_win        (ctx_win),
      .i_ctx_quota      (ctx_quota),
      .i_scratch_pages  (scratch_usable),
      .i_ctx_abort      (ctx_abort),
      .o_ctx_busy       (ctx_busy),
      .o_grant_valid    (grant_valid),
      .o_grant_ctx      (grant_ctx),
      .o_slot_active    (slot_active),
      .o_slot_shadow    (slot_shadow),
      .o_fetch_valid    (fetch_valid),
      .i_fetch_ready    (fetch_ready),
      .o_fetch_ctx      (fetch_ctx),
      .o_fetch_tag      (fetch_tag),
      .i_desc_valid     (desc_valid),
      .i_desc_ctx       (desc_ctx),
      .i_desc_tag       (desc_tag),
      .i_desc_data      (desc_data),
      .i_desc_index     (desc_index),
      .i_desc_err       (desc_err),
      .o_rd_req_valid   (rd_req_valid[RD_SCHED]),
      .i_rd_req_ready   (rd_req_ready[RD_SCHED]),
      .o_rd_req         (rd_req[RD_SCHED]),
      .i_rd_valid       (rd_valid[RD_SCHED]),
      .i_rd_data        (rd_data),
      .i_rd_err         (rd_err),
      .i_rd_last        (rd_last),
      .i_rd_user        (rd_user),
      .o_win_wr_valid   (win_wr_valid),
      .o_win_wr_slot    (win_wr_slot),
      .o_win_wr_parity  (win_wr_parity),
      .o_win_wr_ctx     (win_wr_ctx),
      .o_win_wr_win     (win_wr_win),
      .o_slot_state     (slot_state),
      .o_slot_job       (slot_job),
      .o_col_cmd_valid  (col_cmd_valid),
      .i_col_cmd_ready  (col_cmd_ready),
      .o_col_cmd        (col_cmd),
      .i_col_done_valid (col_done_valid),
      .i_col_done_tag   (col_done_tag),
      .o_scan_start     (scan_start),
      .i_ht_done_valid  (ht_done_valid),
      .i_ht_done_tag    (ht_done_tag),
      .i_ht_done_kind   (ht_done_kind),
      .o_flush          (flush),
      .i_flush_done     (flush_done),
      .i_rows_written   (rows_written),
      .i_err            (errors),
      .o_resv_req       (resv_req),
      .o_resv_pages     (resv_pages),
      .i_resv_grant     (resv_grant),
      .o_list_free      (list_free),
      .o_list_free_id   (list_free_id),
      .i_list_free_done (list_free_done),
      .o_run_cmd_valid  (run_cmd_valid),
      .i_run_cmd_ready  (run_cmd_ready),
      .o_run_cmd        (run_cmd),
      .i_run_done_valid (run_done_valid),
      .i_run_done       (run_done),
      .o_merge_cmd_valid(merge_cmd_valid),
      .i_merge_cmd_ready(merge_cmd_ready),
      .o_merge_cmd      (merge_cmd),
      .i_merge_done_valid(merge_done_valid),
      .i_merge_done_tag (merge_done_tag),
      .o_part_cmd_valid (part_cmd_valid),
      .i_part_cmd_ready (part_cmd_ready),
      .o_part_cmd       (part_cmd),
      .i_part_done_valid(part_done_valid),
      .i_part_done_tag  (part_done_tag),
      .o_part_info_valid(part_info_req),
      .o_part_info_side (part_info_side),
      .o_part_info_part (part_info_part),
      .i_part_info_valid(part_info_valid),
      .i_part_info      (part_info),
      .o_read_cmd_valid (read_cmd_valid),
      .i_read_cmd_ready (read_cmd_ready),
      .o_read_cmd       (read_cmd),
      .o_log_hold       (log_hold),
      .o_log_restart    (log_restart),
      .i_log_quiet      (log_quiet),
      .o_bank_bump      (bank_bump),
      .i_bank_swept     (bank_swept),
      .o_bank_req       (bank_req),
      .o_bank_log2      (bank_log2),
      .i_bank_grant     (bank_grant),
      .o_end_valid      (end_valid),
      .o_end_cpl        (end_cpl),
      .i_end_ready      (end_ready),
      .i_slot_quiet     (slot_quiet),
      .i_slot_release   (slot_release),
      .o_hold           (hold_sched)
  );

  // ===========================================================================
  // Job end and bank ownership
  // ===========================================================================

  mhj_rac #(
      .BUILD(BUILD)
  ) u_rac (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bank_req        (bank_req),
      .i_bank_log2       (bank_log2),
      .o_bank_grant      (bank_grant),
      .o_bank_base       (bank_base),
      .o_bank_group_log2 (group_log2),
      .o_gen_bump_valid  (gen_bump_valid),
      .o_gen_bump_mask   (gen_bump_mask),
      .i_bank_ready      (bank_ready),
      .i_bank_bump       (bank_bump),
      .o_bank_swept      (bank_swept),
      .i_end_valid       (end_valid),
      .i_end_cpl         (end_cpl),
      .o_end_ready       (end_ready),
      .i_slot_state      (slot_state),
      .i_mem_busy        (mem_busy),
      .i_col_idle        (col_idle),
      .i_norm_idle       (norm_idle),
      .i_ht_idle         (ht_idle & ht_arb_idle),
      .i_rw_idle         (rw_idle & mux_idle),
      .i_sort_idle       (sort_idle),
      .i_err             (errors),
      .o_slot_quiet      (slot_quiet),
      .o_slot_clear      (slot_clear),
      .o_slot_release    (slot_release),
      .o_page_release    (page_release),
      .i_page_release_done(page_release_done),
      .o_cpl_valid       (cpl_valid),
      .i_cpl_ready       (cpl_ready),
      .o_cpl             (cpl)
  );

  // ===========================================================================
  // Memory port
  // ===========================================================================

  // a tag is quiet once its requests are done and its error events have left
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_mem_busy
    assign mem_busy[slot] = mem_req_busy[slot] | mem_err_busy[slot];
  end

  mhj_mem_port #(
      .BUILD(BUILD)
  ) u_mem_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_req_valid  (rd_req_valid),
      .o_rd_req_ready  (rd_req_ready),
      .i_rd_req        (rd_req),
      .o_rd_valid      (rd_valid),
      .o_rd_data       (rd_data),
      .o_rd_err        (rd_err),
      .o_rd_last       (rd_last),
      .o_rd_user       (rd_user),
      .o_rd_beat       (rd_beat),
      .i_wr_req_valid  (wr_req_valid),
      .o_wr_req_ready  (wr_req_ready),
      .i_wr_req        (wr_req),
      .i_wr_data_valid (wr_data_valid),
      .o_wr_data_ready (wr_data_ready),
      .i_wr_data       (wr_data),
      .i_wr_strb       (wr_strb),
      .o_wr_resp_valid (wr_resp_valid),
      .o_wr_resp_err   (wr_resp_err),
      .o_wr_resp_user  (wr_resp_user),
      .o_wr_check_valid(wr_check_valid),
      .o_wr_check_pass (wr_check_pass),
      .o_wr_check_user (wr_check_user),
      .i_win_wr_valid  (win_wr_valid),
      .i_win_wr_slot   (win_wr_slot),
      .i_win_wr_parity (win_wr_parity),
      .i_win_wr_ctx    (win_wr_ctx),
      .i_win_wr_win    (win_wr_win),
      .i_ctx_win       (ctx_win),
      .i_scratch_base  (scratch_base),
      .i_scratch_pages (scratch_count),
      .o_own_valid     (own_valid),
      .o_own_page      (own_page),
      .i_own_resp_valid(own_resp_valid),
      .i_own_tag       (own_tag),
      .i_own_held      (own_held),
      .i_slot_state    (slot_state),
      .o_tag_busy      (mem_req_busy),
      .o_err_busy      (mem_err_busy),
      .o_err           (errors[0]),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awid      (o_axi_awid),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_awsize    (o_axi_awsize),
      .o_axi_awburst   (o_axi_awburst),
      .o_axi_awcache   (o_axi_awcache),
      .o_axi_awprot    (o_axi_awprot),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (o_axi_bready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp),
      .o_axi_arvalid   (o_axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (o_axi_arid),
      .o_axi_araddr    (o_axi_araddr),
      .o_axi_arlen     (o_axi_arlen),
      .o_axi_arsize    (o_axi_arsize),
      .o_axi_arburst   (o_axi_arburst),
      .o_axi_arcache   (o_axi_arcache),
      .o_axi_arprot    (o_axi_arprot),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (o_axi_rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .o_hold          (hold_mem)
  );

  // ===========================================================================
  // Column reader
  // ===========================================================================

  mhj_col_reader #(
      .BUILD(BUILD)
  ) u_col_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd_valid    (col_cmd_valid),
      .o_cmd_ready    (col_cmd_ready),
      .i_cmd          (col_cmd),
      .o_done_valid   (col_done_valid),
      .o_done_tag     (col_done_tag),
      .o_rd_req_valid (rd_req_valid[RD_COL]),
      .i_rd_req_ready (rd_req_ready[RD_COL]),
      .o_rd_req       (rd_req[RD_COL]),
      .i_rd_valid     (rd_valid[RD_COL]),
      .i_rd_data      (rd_data),
      .i_rd_err       (rd_err),
      .i_rd_last      (rd_last),
      .i_rd_user      (rd_user),
      .o_beat_valid   (tuple_valid),
      .i_beat_ready   (tuple_ready),
      .o_beat_hdr     (tuple_hdr),
      .o_beat_lane    (tuple_lane),
      .i_credit_return(credit_return),
      .i_slot_state   (slot_state),
      .i_slot_clear   (slot_clear),
      .o_slot_idle    (col_idle),
      .o_hold         (hold_col)
  );

  // ===========================================================================
  // Key normalizer and hash
  // ===========================================================================

  mhj_key_norm #(
      .BUILD(BUILD)
  ) u_key_norm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (tuple_valid),
      .o_beat_ready (tuple_ready),
      .i_beat_hdr   (tuple_hdr),
      .i_beat_lane  (tuple_lane),
      .i_slot_job   (slot_job),
      .i_slot_state (slot_state),
      .o_out_valid  (norm_valid),
      .o_out_hdr    (norm_hdr),
      .o_out_lane   (norm_lane),
      .o_err        (errors[1]),
      .o_slot_idle  (key_norm_idle)
  );

  // Each destination takes the normalizer's beats into its own queue and
  // returns a credit of the beat's slot to the column reader as a beat
  // leaves. The table's queue keeps a list a slot, so a slot the table has
  // closed holds only its own beats.
  mhj_ht_in_queue #(
      .BUILD(BUILD)
  ) u_ht_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (norm_valid[DEST_TABLE]),
      .i_hdr       (norm_hdr),
      .i_lane      (norm_lane),
      .o_valid     (dest_valid[DEST_TABLE]),
      .i_ready     (dest_ready[DEST_TABLE]),
      .o_hdr       (dest_hdr[DEST_TABLE]),
      .o_lane      (dest_lane[DEST_TABLE]),
      .i_slot_open (ht_slot_open),
      .o_credit    (credit_return[DEST_TABLE]),
      .i_slot_state(slot_state),
      .o_slot_idle (queue_idle[DEST_TABLE])
  );

  for (genvar dest = int'(DEST_PART); dest < NUM_DESTS; dest++) begin : g_dest_queue
    mhj_key_norm_queue #(
        .BUILD(BUILD)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (norm_valid[dest]),
        .i_hdr       (norm_hdr),
        .i_lane      (norm_lane),
        .o_valid     (dest_valid[dest]),
        .i_ready     (dest_ready[dest]),
        .o_hdr       (dest_hdr[dest]),
        .o_lane      (dest_lane[dest]),
        .o_credit    (credit_return[dest]),
        .i_slot_state(slot_state),
        .o_slot_idle (queue_idle[dest])
    );
  end

  assign norm_idle = key_norm_idle & queue_idle[DEST_TABLE] & queue_idle[DEST_PART] &
      queue_idle[DEST_SORT];

  // ===========================================================================
  // Hash build and probe
  // ===========================================================================

  mhj_hash_table #(
      .BUILD(BUILD)
  ) u_hash_table (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (ht_in_valid),
      .o_beat_ready      (ht_in_ready),
      .o_slot_open       (ht_slot_open),
      .i_out_room        (out_room),
      .i_beat_hdr        (ht_in_hdr),
      .i_beat_lane       (ht_in_lane),
      .i_slot_job        (slot_job),
      .i_slot_state      (slot_state),
      .i_slot_clear      (slot_clear),
      .o_slot_idle       (ht_idle),
      .i_bank_base       (bank_base),
      .i_bank_group_log2 (group_log2),
      .i_gen_bump_valid  (gen_bump_valid),
      .i_gen_bump_mask   (gen_bump_mask),
      .o_bank_ready      (bank_ready),
      .i_scan_start      (scan_start),
      .i_log_hold        (log_hold),
      .i_log_restart     (log_restart),
      .o_log_quiet       (log_quiet),
      .o_done_valid      (ht_done_valid),
      .o_done_tag        (ht_done_tag),
      .o_done_kind       (ht_done_kind),
      .o_res_valid       (ht_res_valid),
      .i_res_ready       (ht_res_ready),
      .o_res_hdr         (ht_res_hdr),
      .o_res_lane        (ht_res_lane),
      .i_scratch_base    (scratch_base),
      .o_chain_rd_req_valid (rd_req_valid[RD_CHAIN]),
      .i_chain_rd_req_ready (rd_req_ready[RD_CHAIN]),
      .o_chain_rd_req       (rd_req[RD_CHAIN]),
      .i_chain_rd_valid     (rd_valid[RD_CHAIN]),
      .i_chain_rd_data      (rd_data),
      .i_chain_rd_err       (rd_err),
      .i_chain_rd_last      (rd_last),
      .i_chain_rd_user      (rd_user),
      .i_chain_rd_beat      (rd_beat),
      .o_log_wr_req_valid   (wr_req_valid[WR_CHAIN]),
      .i_log_wr_req_ready   (wr_req_ready[WR_CHAIN]),
      .o_log_wr_req         (wr_req[WR_CHAIN]),
      .o_log_wr_data_valid  (wr_data_valid[WR_CHAIN]),
      .i_log_wr_data_ready  (wr_data_ready[WR_CHAIN]),
      .o_log_wr_data        (wr_data[WR_CHAIN]),
      .o_log_wr_strb        (wr_strb[WR_CHAIN]),
      .i_log_wr_resp_valid  (wr_resp_valid[WR_CHAIN]),
      .i_log_wr_resp_err    (wr_resp_err),
      .i_log_wr_resp_user   (wr_resp_user),
      .o_match_wr_req_valid (wr_req_valid[WR_MATCH]),
      .i_match_wr_req_ready (wr_req_ready[WR_MATCH]),
      .o_match_wr_req       (wr_req[WR_MATCH]),
      .o_match_wr_data_valid(wr_data_valid[WR_MATCH]),
      .i_match_wr_data_ready(wr_data_ready[WR_MATCH]),
      .o_match_wr_data      (wr_data[WR_MATCH]),
      .o_match_wr_strb      (wr_strb[WR_MATCH]),
      .i_match_wr_resp_valid(wr_resp_valid[WR_MATCH]),
      .i_match_wr_resp_err  (wr_resp_err),
      .i_match_wr_resp_user (wr_resp_user),
      .i_resv_held          (resv_held),
      .o_draw_valid         (draw_valid[0]),
      .o_draw_slot          (draw_slot[0]),
      .o_draw_list          (draw_list[0]),
      .i_draw_ready         (draw_ready[0]),
      .i_draw_page          (draw_page),
      .o_next_valid         (next_valid[0]),
      .o_next_page          (next_page[0]),
      .i_next_ready         (next_ready[0]),
      .i_next_resp_valid    (next_resp_valid[0]),
      .i_next_resp_page     (next_resp_page),
      .o_hold               (hold_table)
  );

  // ===========================================================================
  // Scratch page allocator
  // ===========================================================================

  // usable scratch pages: the register, at most the build's count
  assign scratch_usable = (scratch_count > 16'(unsigned'(scratch_pages(BUILD)))) ?
      page_cnt_t'(scratch_pages(BUILD)) : page_cnt_t'(scratch_count);

  bound_t resv_bound [SLOTS];
  ctx_t   resv_ctx   [SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_resv
    assign resv_bound[slot] = resv_pages[slot];
    assign resv_ctx[slot]   = slot_job[slot].ctx;
  end

  mhj_page_alloc #(
      .BUILD     (BUILD),
      .DRAW_PORTS(DRAW_PORTS),
      .NEXT_PORTS(NEXT_PORTS)
  ) u_page_alloc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pool_reset     (pool_reset),
      .i_scratch_pages  (scratch_count),
      .i_slot_state     (slot_state),
      .i_resv_req       (resv_req),
      .i_resv_ctx       (resv_ctx),
      .i_resv_pages     (resv_bound),
      .o_resv_grant     (resv_grant),
      .o_resv_held      (resv_held),
      .i_release        (page_release),
      .o_release_done   (page_release_done),
      .i_list_free      (list_free),
      .i_list_free_id   (list_free_id),
      .o_list_free_done (list_free_done),
      .i_draw_valid     (draw_valid),
      .i_draw_slot      (draw_slot),
      .i_draw_list      (draw_list),
      .o_draw_ready     (draw_ready),
      .o_draw_page      (draw_page),
      .i_next_valid     (next_valid),
      .i_next_page      (next_page),
      .o_next_ready     (next_ready),
      .o_next_resp_valid(next_resp_valid),
      .o_next_resp_page (next_resp_page),
      .i_own_valid      (own_valid),
      .i_own_page       (own_page),
      .o_own_resp_valid (own_resp_valid),
      .o_own_tag        (own_tag),
      .o_own_held       (own_held),
      .o_pool_free      (pool_free),
      .o_ctx_resv       (ctx_resv),
      .o_ctx_drawn      (ctx_drawn),
      .o_hold           (hold_pages)
  );

  // ===========================================================================
  // Partitioner and partition reader
  // ===========================================================================

  mhj_partitioner #(
      .BUILD(BUILD)
  ) u_partitioner (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_scratch_base (scratch_base),
      .i_cmd_valid    (part_cmd_valid),
      .o_cmd_ready    (part_cmd_ready),
      .i_cmd          (part_cmd),
      .i_beat_valid   (dest_valid[DEST_PART]),
      .o_beat_ready   (dest_ready[DEST_PART]),
      .i_beat_hdr     (dest_hdr[DEST_PART]),
      .i_beat_lane    (dest_lane[DEST_PART]),
      .o_done_valid   (part_done_valid),
      .o_done_tag     (part_done_tag),
      .i_info_valid   (part_info_req),
      .i_info_side    (part_info_side),
      .i_info_part    (part_info_part),
      .o_info_valid   (part_info_valid),
      .o_info         (part_info),
      .o_wr_req_valid (wr_req_valid[WR_PART]),
      .i_wr_req_ready (wr_req_ready[WR_PART]),
      .o_wr_req       (wr_req[WR_PART]),
      .o_wr_data_valid(wr_data_valid[WR_PART]),
      .i_wr_data_ready(wr_data_ready[WR_PART]),
      .o_wr_data      (wr_data[WR_PART]),
      .o_wr_strb      (wr_strb[WR_PART]),
      .i_wr_resp_valid(wr_resp_valid[WR_PART]),
      .i_wr_resp_err  (wr_resp_err),
      .i_wr_resp_user (wr_resp_user),
      .o_draw_valid   (draw_valid[2]),
      .i_draw_ready   (draw_ready[2]),
      .o_draw_slot    (draw_slot[2]),
      .o_draw_list    (draw_list[2]),
      .i_draw_page    (draw_page),
      .i_slot_state   (slot_state),
      .i_slot_clear   (slot_clear),
      .o_slot_idle    (part_idle)
  );

  mhj_part_reader #(
      .BUILD(BUILD)
  ) u_part_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_scratch_base (scratch_base),
      .i_cmd_valid    (read_cmd_valid),
      .o_cmd_ready    (read_cmd_ready),
      .i_cmd          (read_cmd),
      .o_rd_req_valid (rd_req_valid[RD_PART]),
      .i_rd_req_ready (rd_req_ready[RD_PART]),
      .o_rd_req       (rd_req[RD_PART]),
      .i_rd_valid     (rd_valid[RD_PART]),
      .i_rd_data      (rd_data),
      .i_rd_err       (rd_err),
      .i_rd_last      (rd_last),
      .i_rd_user      (rd_user),
      .i_rd_beat      (rd_beat),
      .o_beat_valid   (read_valid),
      .i_beat_ready   (read_ready),
      .o_beat_hdr     (read_hdr),
      .o_beat_lane    (read_lane),
      .i_slot_state   (slot_state),
      .i_slot_clear   (slot_clear),
      .o_slot_idle    (reader_idle)
  );

  // Partition read-back and the normalizer share the table's input by beat,
  // so a partitioned job never stalls the joins of other slots.
  mhj_ht_beat_arb #(
      .BUILD(BUILD)
  ) u_ht_beat_arb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_norm_valid(dest_valid[DEST_TABLE]),
      .o_norm_ready(dest_ready[DEST_TABLE]),
      .i_norm_hdr  (dest_hdr[DEST_TABLE]),
      .i_norm_lane (dest_lane[DEST_TABLE]),
      .i_read_valid(read_valid),
      .o_read_ready(read_ready),
      .i_read_hdr  (read_hdr),
      .i_read_lane (read_lane),
      .o_beat_valid(ht_in_valid),
      .i_beat_ready(ht_in_ready),
      .o_beat_hdr  (ht_in_hdr),
      .o_beat_lane (ht_in_lane),
      .i_slot_open (ht_slot_open),
      .i_slot_state(slot_state),
      .i_slot_clear(slot_clear),
      .o_slot_idle (ht_arb_idle)
  );

  // ===========================================================================
  // Run generator, run writer and merge tree
  // ===========================================================================

  mhj_run_gen #(
      .BUILD(BUILD)
  ) u_run_gen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (dest_valid[DEST_SORT]),
      .o_beat_ready (dest_ready[DEST_SORT]),
      .i_beat_hdr   (dest_hdr[DEST_SORT]),
      .i_beat_lane  (dest_lane[DEST_SORT]),
      .o_rec_valid  (rg_valid),
      .i_rec_ready  (rg_ready),
      .o_rec_hdr    (rg_hdr),
      .o_rec        (rg_rec),
      .i_slot_state (slot_state),
      .i_slot_clear (slot_clear),
      .o_slot_idle  (run_gen_idle)
  );

  // Run generation and merge passes of the one sort job never overlap, so
  // the run writer takes whichever of the two is sending.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_mt_rec
    assign mt_rec[lane]    = mt_rec_packed[lane];
    assign rw_in_rec[lane] = rg_valid ? rg_rec[lane] : mt_rec[lane];
  end

  assign rw_in_valid = rg_valid || (mt_valid && !mt_final);
  assign rw_in_hdr   = rg_valid ? rg_hdr : mt_hdr;
  assign rg_ready    = rw_in_ready;
  assign fin_valid   = mt_valid && mt_final;
  assign mt_ready    = mt_final ? fin_ready : (rw_in_ready && !rg_valid);

  mhj_run_writer #(
      .BUILD(BUILD)
  ) u_run_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_scratch_base (scratch_base),
      .i_cmd_valid    (run_cmd_valid),
      .o_cmd_ready    (run_cmd_ready),
      .i_cmd          (run_cmd),
      .i_rec_valid    (rw_in_valid),
      .o_rec_ready    (rw_in_ready),
      .i_rec_hdr      (rw_in_hdr),
      .i_rec          (rw_in_rec),
      .o_draw_valid   (draw_valid[1]),
      .i_draw_ready   (draw_ready[1]),
      .o_draw_slot    (draw_slot[1]),
      .o_draw_list    (draw_list[1]),
      .i_draw_page    (draw_page),
      .o_wr_req_valid (wr_req_valid[WR_RUN]),
      .i_wr_req_ready (wr_req_ready[WR_RUN]),
      .o_wr_req       (wr_req[WR_RUN]),
      .o_wr_data_valid(wr_data_valid[WR_RUN]),
      .i_wr_data_ready(wr_data_ready[WR_RUN]),
      .o_wr_data      (wr_data[WR_RUN]),
      .o_wr_strb      (wr_strb[WR_RUN]),
      .i_wr_resp_valid(wr_resp_valid[WR_RUN]),
      .i_wr_resp_err  (wr_resp_err),
      .i_wr_resp_user (wr_resp_user),
      .o_done_valid   (run_done_valid),
      .o_done         (run_done),
      .i_slot_state   (slot_state),
      .i_slot_clear   (slot_clear),
      .o_slot_idle    (run_writer_idle)
  );

  mhj_merge_tree #(
      .BUILD(BUILD)
  ) u_merge_tree (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cmd_valid      (merge_cmd_valid),
      .o_cmd_ready      (merge_cmd_ready),
      .i_cmd            (merge_cmd),
      .i_scratch_base   (scratch_base),
      .o_rd_req_valid   (rd_req_valid[RD_MERGE]),
      .i_rd_req_ready   (rd_req_ready[RD_MERGE]),
      .o_rd_req         (rd_req[RD_MERGE]),
      .i_rd_valid       (rd_valid[RD_MERGE]),
      .i_rd_data        (rd_data),
      .i_rd_err         (rd_err),
      .i_rd_last        (rd_last),
      .i_rd_user        (rd_user),
      .i_rd_beat        (rd_beat),
      .o_next_valid     (next_valid[1]),
      .o_next_page      (next_page[1]),
      .i_next_ready     (next_ready[1]),
      .i_next_resp_valid(next_resp_valid[1]),
      .i_next_resp_page (next_resp_page),
      .o_rec_valid      (mt_valid),
      .i_rec_ready      (mt_ready),
      .o_rec_hdr        (mt_hdr),
      .o_rec            (mt_rec_packed),
      .o_rec_final      (mt_final),
      .o_done_valid     (merge_done_valid),
      .o_done_tag       (merge_done_tag),
      .i_slot_state     (slot_state),
      .i_slot_clear     (slot_clear),
      .o_slot_idle      (merge_idle)
  );

  // the partition units are quiesced with the sort units
  assign sort_idle = run_gen_idle & run_writer_idle & merge_idle & part_idle & reader_idle;

  // Chain faults (an error response to a node read or to a log or match
  // write, or a refused scratch address) reach the sequencer as memory port
  // errors of the job's tag, and the chain engine only drops the walk. A full
  // bucket spills into its chain, so the hash table has no error of its own.
  assign errors[2] = '0;

  // ===========================================================================
  // Join results and final sort records into the result writer
  // ===========================================================================

  mhj_result_mux #(
      .BUILD(BUILD)
  ) u_result_mux (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ht_valid (ht_res_valid),
      .o_ht_ready (ht_res_ready),
      .i_ht_hdr   (ht_res_hdr),
      .i_ht_lane  (ht_res_lane),
      .i_rec_valid(fin_valid),
      .o_rec_ready(fin_ready),
      .i_rec_hdr  (mt_hdr),
      .i_rec      (mt_rec),
      .i_slot_room(out_room),
      .o_res_valid(res_valid),
      .i_res_ready(res_ready),
      .o_res_hdr  (res_hdr),
      .o_res_lane (res_lane),
      .o_slot_idle(mux_idle)
  );

  // ===========================================================================
  // Result writer
  // ===========================================================================

  mhj_result_writer #(
      .BUILD(BUILD)
  ) u_result_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_res_valid     (res_valid),
      .o_res_ready     (res_ready),
      .i_res_hdr       (res_hdr),
      .i_res_lane      (res_lane),
      .i_slot_job      (slot_job),
      .i_slot_state    (slot_state),
      .i_slot_clear    (slot_clear),
      .o_slot_idle     (rw_idle),
      .i_flush         (flush),
      .i_res_idle      (mux_idle),
      .o_flush_done    (flush_done),
      .o_rows_written  (rows_written),
      .o_slot_room     (out_room),
      .o_wr_req_valid  (wr_req_valid[WR_RESULT]),
      .i_wr_req_ready  (wr_req_ready[WR_RESULT]),
      .o_wr_req        (wr_req[WR_RESULT]),
      .o_wr_data_valid (wr_data_valid[WR_RESULT]),
      .i_wr_data_ready (wr_data_ready[WR_RESULT]),
      .o_wr_data       (wr_data[WR_RESULT]),
      .o_wr_strb       (wr_strb[WR_RESULT]),
      .i_wr_resp_valid (wr_resp_valid[WR_RESULT]),
      .i_wr_resp_err   (wr_resp_err),
      .i_wr_resp_user  (wr_resp_user),
      .i_wr_check_valid(wr_check_valid[WR_RESULT]),
      .i_wr_check_pass (wr_check_pass),
      .i_wr_check_user (wr_check_user),
      .o_err           (errors[3]),
      .o_hold          (hold_result)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every pool is full whenever the engine is idle: no job active or shadow
  // in any slot, every unit idle, no request or error event of any tag in the
  // memory port and no completion write outstanding.
  localparam int ROB_BLOCKS = mhj_mem_port_pkg::rob_bytes(BUILD) / mhj_mem_port_pkg::BLOCK_BYTES;
  localparam int ROB_CONTROL_BLOCKS = mhj_mem_port_pkg::rd_control_blocks(BUILD);
  localparam int LEAF_BLOCKS = (BUILD == BUILD_SMALL) ? 64 : 256;

  logic       engine_idle;
  logic [1:0] pool_reset_r;
  logic       pool_settled;

  always_comb begin
    engine_idle = slot_active == '0 && slot_shadow == '0 && (&col_idle) && (&norm_idle) &&
        (&ht_idle) && (&rw_idle) && (&mux_idle) && (&sort_idle) && u_host_if.u_cpl.outstanding_r == '0 &&
        !u_host_if.u_cpl.issue_busy;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (mem_busy[slot] != 2'b00) engine_idle = 1'b0;
    end
  end

  // the allocator takes the new pool size two cycles after the register write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pool_reset_r <= '0;
    else pool_reset_r <= {pool_reset_r[0], pool_reset};
  end

  assign pool_settled = !pool_reset && pool_reset_r == '0;

  // scratch pages
  a_idle_pool_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle && pool_settled |-> pool_free == scratch_usable);

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_idle_ctx
    a_idle_ctx_pages :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        engine_idle |-> ctx_resv[ctx] == '0 && ctx_drawn[ctx] == '0);
  end

  // reorder blocks, AXI IDs and client credits
  a_idle_rob_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> int'(u_mem_port.u_rob.u_blocks.count_r) +
      int'(u_mem_port.u_rob.u_blocks.ret_count) + ROB_BLOCKS -
      int'(u_mem_port.u_rob.u_blocks.hwm_r) == ROB_BLOCKS);

  a_idle_rob_control_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> int'(u_mem_port.u_rob.u_control_blocks.count_r) +
      int'(u_mem_port.u_rob.u_control_blocks.ret_count) + ROB_CONTROL_BLOCKS -
      int'(u_mem_port.u_rob.u_control_blocks.hwm_r) == ROB_CONTROL_BLOCKS);

  a_idle_rd_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> $countones(u_mem_port.u_rd_issue.free_r) +
      int'(u_mem_port.u_rd_issue.spare_valid_r) == num_rd_ids(BUILD));

  a_idle_wr_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> $countones(u_mem_port.u_wr_issue.free_r) +
      int'(u_mem_port.u_wr_issue.spare_valid_r) == num_wr_ids(BUILD));

  for (genvar client = 0; client < NUM_RD_CLIENTS; client++) begin : g_idle_rd_credit
    a_idle_rd_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        engine_idle |-> u_mem_port.u_rd_arb.used[client] == '0);
  end

  for (genvar client = 0; client < NUM_WR_CLIENTS; client++) begin : g_idle_wr_credit
    a_idle_wr_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        engine_idle |-> u_mem_port.u_wr_arb.used[client] == '0);
  end

  // merge leaf blocks
  a_idle_leaf_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> int'(u_merge_tree.free_count) == LEAF_BLOCKS);

  // chain engine entries
  a_idle_chain_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> &u_hash_table.u_chain.free_vec);

  // result and run writer burst segments
  a_idle_result_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> &u_result_writer.u_burst.free_r);

  a_idle_run_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> &u_run_writer.u_burst.free_r);

  // partition buffers, closed buffers, queues and write segments
  a_idle_part_buffers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> u_partitioner.fill_r == '0 && u_partitioner.closed_r == '0);

  a_idle_part_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> u_partitioner.close_count_r == '0);

  a_idle_part_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> u_partitioner.in_count == '0 && u_partitioner.queue_count == '0);

  a_idle_part_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> u_partitioner.u_buf.u_wr.seg_valid_r == '0 &&
      u_partitioner.u_buf.u_wr.seg_loaded_r == '0 &&
      u_partitioner.u_buf.u_wr.seg_issued_r == '0 &&
      u_partitioner.u_buf.u_wr.alloc_ptr_r == u_partitioner.u_buf.u_wr.load_ptr_r &&
      u_partitioner.u_buf.u_wr.load_ptr_r == u_partitioner.u_buf.u_wr.send_ptr_r);

  // partition reader index ring and record buffer
  a_idle_reader_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> u_part_reader.idx_used_r == '0 && u_part_reader.idx_filled_r == '0);

  a_idle_reader_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> u_part_reader.buf_used_r == '0 && u_part_reader.u_out.avail_r == '0);

  // chain log buffer places
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_idle_log_places
    a_idle_log_places :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        engine_idle |-> u_hash_table.u_log.claim_r[slot] == u_hash_table.u_log.head_r[slot]);
  end

  // result queue credits
  for (genvar lane = 0; lane < LANES; lane++) begin : g_idle_lane_credit
    a_idle_result_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        engine_idle |-> int'(u_hash_table.u_out.credit_r[lane]) == mhj_ht_pkg::QUEUE_DEPTH);
  end

  // A beat the arbiter offers finds walk places of its slot, so it never
  // waits at the table input for them.
  a_table_input_places :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ht_in_valid && u_hash_table.beat_live |-> u_hash_table.beat_places);

  // walk places and walk store entries
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_idle_walk_places
    a_idle_walk_places :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        engine_idle |-> u_hash_table.u_walks.slot_held[slot] == '0);
  end

  a_idle_walk_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> u_hash_table.u_walks.valid_r == '0);

  // destination credits, a return still registered in its queue included
  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : g_idle_dest_credit
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_idle_dest_credits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          engine_idle |-> int'(u_col_reader.u_assembler.g_credit[dest].u_credit.held_r[slot]) ==
          int'(credit_return[dest][slot]));
    end
  end

  // A slot's credit of a destination is held by exactly one beat of the slot
  // between the pick and its queue's registered return.
  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : g_dest_credit_loop
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      int beats_held;
      int queued;

      if (dest == int'(DEST_TABLE)) begin : g_table
        assign queued = int'(u_ht_queue.count_r[slot]);
      end else begin : g_other
        assign queued = int'(g_dest_queue[dest].u_queue.slot_count_r[slot]);
      end

      function automatic int beat_here(logic valid, stream_kind_e kind, slot_t beat_slot);
        return int'(valid && beat_dest(kind) == beat_dest_e'(dest) && int'(beat_slot) == slot);
      endfunction

      always_comb begin
        beats_held = beat_here(u_col_reader.u_assembler.issue_valid_r,
                               u_col_reader.u_assembler.issue_r.hdr.kind,
                               u_col_reader.u_assembler.issue_r.hdr.tag.slot);
        beats_held += beat_here(u_col_reader.u_assembler.read_valid_r,
                                u_col_reader.u_assembler.read_r.hdr.kind,
                                u_col_reader.u_assembler.read_r.hdr.tag.slot);
        beats_held += beat_here(u_col_reader.u_assembler.group_valid_r,
                                u_col_reader.u_assembler.group_r.hdr.kind,
                                u_col_reader.u_assembler.group_r.hdr.tag.slot);
        beats_held += beat_here(tuple_valid, tuple_hdr.kind, tuple_hdr.tag.slot);
        for (int stage = 0; stage < $bits(u_key_norm.stage_valid_r); stage++) begin
          beats_held += beat_here(u_key_norm.stage_valid_r[stage],
                                  u_key_norm.stage_hdr_r[stage].kind,
                                  u_key_norm.stage_hdr_r[stage].tag.slot);
        end
        beats_held += int'(credit_return[dest][slot]) + queued;
      end

      a_dest_credit_loop :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          int'(u_col_reader.u_assembler.g_credit[dest].u_credit.held_r[slot]) == beats_held);
    end
  end

  // merge feed buffer places
  a_idle_feed_places :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_idle |-> u_merge_tree.u_feed.buf_valid_r == '0 && !u_merge_tree.u_feed.rd_valid_r &&
      !u_merge_tree.u_feed.s1_valid_r && u_merge_tree.u_feed.inflight_r == '0);

  // Every job the scheduler holds has an entry of its context still waiting
  // for its completion, except in the few cycles a shadow whose fetch failed
  // takes to leave after giving its entry back.
  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_entry_assert
    logic [2:0] void_recent_r;
    int         jobs_held;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) void_recent_r <= '0;
      else void_recent_r <= {void_recent_r[1:0], desc_valid && desc_err && int'(desc_ctx) == ctx};
    end

    always_comb begin
      jobs_held = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (u_sched.active[slot] && int'(u_sched.active_ctx[slot]) == ctx) jobs_held++;
        if (u_sched.shadow_valid[slot] && int'(u_sched.shadow_ctx[slot]) == ctx) jobs_held++;
      end
    end

    a_job_has_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        void_recent_r == '0 |->
        jobs_held <= int'(u_host_if.u_cpl.g_entry_assert[ctx].unfilled_count));
  end

  // Every completion answers the oldest descriptor of its context that has
  // none yet. A context has at most two such descriptors, one a granted job.
  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_cpl_assert
    logic      [1:0] open_count_r;
    ring_idx_t       open_index_r[2];
    logic            desc_take;
    logic            cpl_take;
    logic            place;

    assign place     = open_count_r[0] ^ cpl_take;
    assign desc_take = desc_valid && !desc_err && int'(desc_ctx) == ctx;
    assign cpl_take  = cpl_valid && cpl_ready && int'(cpl.ctx) == ctx;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_count_r <= '0;
      end else begin
        open_count_r <= open_count_r + 2'(desc_take) - 2'(cpl_take);
        if (cpl_take) open_index_r[0] <= open_index_r[1];
        if (desc_take) open_index_r[place] <= desc_index;
      end
    end

    a_cpl_has_desc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cpl_take |-> open_count_r != '0 && cpl.index == open_index_r[0]);

    a_open_desc_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count_r <= 2'd2);
  end

  // ===========================================================================
  // Isolation hold checker
  // ===========================================================================

  // For each event of slot s and each other slot t, iso_count_r counts the
  // cycles in which a stage raises a hold bit of s while work of t waits at
  // that stage. The count covers the event and the 16 cycles after its end,
  // and starts again at the next event of s.
  localparam int ISO_WINDOW = 16;
  localparam int ISO_LIMIT  = 32;
  localparam int ISO_STAGES = 6;
  localparam int ISO_TYPES  = 4;
  localparam int ISO_PLACES = 6;

  // event types
  localparam int EV_END     = 0;
  localparam int EV_LOAD    = 1;
  localparam int EV_RESTART = 2;
  localparam int EV_MERGE   = 3;

  // stages
  localparam int ST_SCHED  = 0;
  localparam int ST_COL    = 1;
  localparam int ST_TABLE  = 2;
  localparam int ST_PAGES  = 3;
  localparam int ST_RESULT = 4;
  localparam int ST_MEM    = 5;

  hold_t            iso_hold       [ISO_STAGES][SLOTS];
  hold_t            iso_at         [ISO_STAGES][SLOTS];
  logic [SLOTS-1:0] iso_kill;
  logic [SLOTS-1:0] iso_kill_r;
  logic [SLOTS-1:0] iso_end_r;
  logic [SLOTS-1:0] iso_shadow_r;
  logic [SLOTS-1:0] iso_restart_r;
  logic [SLOTS-1:0] iso_list_r;
  logic [SLOTS-1:0] iso_start;
  int               iso_start_type [SLOTS];
  logic [SLOTS-1:0] iso_finish;
  logic [SLOTS-1:0] iso_open_r;
  epoch_t           iso_epoch_r    [SLOTS];
  int               iso_type_r     [SLOTS];
  int               iso_tail_r     [SLOTS];
  logic [ISO_PLACES-1:0] iso_waits [SLOTS];
  logic [SLOTS-1:0] iso_ready;
  logic [SLOTS-1:0] iso_held     [SLOTS];
  int               iso_count_r    [SLOTS][SLOTS];

  // results read by the isolation tests
  int               iso_hold_max   [ISO_TYPES][CTXS];
  int               iso_events     [ISO_TYPES];
  int               iso_judged     [ISO_TYPES];
  int               iso_run_r      [ISO_STAGES][SLOTS][HOLD_BITS];
  int               iso_stage_max  [ISO_STAGES][HOLD_BITS];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      iso_hold[ST_SCHED][slot]  = hold_sched[slot];
      iso_hold[ST_COL][slot]    = hold_col[slot];
      iso_hold[ST_TABLE][slot]  = hold_table[slot];
      iso_hold[ST_PAGES][slot]  = hold_pages[slot];
      iso_hold[ST_RESULT][slot] = hold_result[slot];
      iso_hold[ST_MEM][slot]    = hold_mem[slot];
    end
  end

  // event starts and ends
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic end_start;
      logic load_start;
      logic restart_start;
      logic merge_start;
      iso_kill[slot] = slot_state[slot].active && slot_state[slot].kill &&
          slot_state[slot].kill_epoch == slot_state[slot].epoch;
      // A kill and the end request of the same job are one event, and the
      // end of the next job ends it.
      end_start = ((iso_kill[slot] && !iso_kill_r[slot]) || (end_valid[slot] && !iso_end_r[slot]))
          && !(iso_open_r[slot] && iso_type_r[slot] == EV_END &&
               iso_epoch_r[slot] == slot_state[slot].epoch);
      // List returns inside a job end or partition restart belong to it.
      load_start = slot_shadow[slot] && !iso_shadow_r[slot];
      restart_start = log_restart[slot] && !iso_restart_r[slot]
          && !(iso_open_r[slot] && iso_type_r[slot] == EV_END);
      merge_start = list_free[slot] && !iso_list_r[slot]
          && !(iso_open_r[slot] && (iso_type_r[slot] == EV_RESTART || iso_type_r[slot] == EV_END));
      iso_start[slot] = end_start || load_start || restart_start || merge_start;
      iso_start_type[slot] = end_start ? EV_END : restart_start ? EV_RESTART :
          merge_start ? EV_MERGE : EV_LOAD;
      case (iso_type_r[slot])
        EV_END:
        iso_finish[slot] = col_cmd_valid && col_cmd_ready && int'(col_cmd.tag.slot) == slot;
        EV_LOAD: iso_finish[slot] = !slot_shadow[slot] || u_sched.loaded[slot];
        EV_RESTART:
        iso_finish[slot] = read_cmd_valid && read_cmd_ready && int'(read_cmd.tag.slot) == slot;
        default: iso_finish[slot] = list_free_done[slot];
      endcase
    end
  end

  // Work of a slot waiting at each stage, under the hold bits that stage
  // drives. iso_at[stage][t] sets a bit where work of t waits on the place
  // that bit holds.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic table_in;
      logic draws;
      logic reads;
      logic writes;
      table_in = (ht_in_valid && int'(ht_in_hdr.tag.slot) == slot) ||
          (dest_valid[DEST_TABLE] && int'(dest_hdr[DEST_TABLE].tag.slot) == slot) ||
          (read_valid && int'(read_hdr.tag.slot) == slot);

      // page draws, and next-page lookups of the log scan and the merge tree
      draws = (next_valid[0] && !next_ready[0] &&
               int'(u_hash_table.u_chain.u_scan.tag_r.slot) == slot) ||
          (next_valid[1] && !next_ready[1] && int'(u_merge_tree.cmd_r.tag.slot) == slot);
      for (int port = 0; port < DRAW_PORTS; port++) begin
        if (draw_valid[port] && !draw_ready[port] && int'(draw_slot[port]) == slot) draws = 1'b1;
      end

      // stream requests at the memory port, and write data whose burst is next
      reads = 1'b0;
      for (int client = RD_COL; client < NUM_RD_CLIENTS; client++) begin
        if (rd_req_valid[client] && !rd_req_ready[client] &&
            int'(rd_req[client].tag.slot) == slot) reads = 1'b1;
      end
      writes = u_mem_port.u_wr.queue_valid && !u_mem_port.u_wr.queue_out.owner.host &&
          int'(u_mem_port.u_wr.queue_out.owner.tag.slot) == slot &&
          wr_data_valid[u_mem_port.u_wr.queue_out.owner.client];
      for (int client = WR_RESULT; client < NUM_WR_CLIENTS; client++) begin
        if (wr_req_valid[client] && !wr_req_ready[client] &&
            int'(wr_req[client].tag.slot) == slot) writes = 1'b1;
      end

      for (int stage = 0; stage < ISO_STAGES; stage++) iso_at[stage][slot] = '0;
      iso_at[ST_SCHED][slot].cmd   = u_sched.col_req[slot];
      iso_at[ST_COL][slot].cmd     = col_cmd_valid && int'(col_cmd.tag.slot) == slot;
      iso_at[ST_COL][slot].kill    = u_col_reader.u_assembler.slot_ready[slot];
      iso_at[ST_TABLE][slot].kill  = table_in;
      iso_at[ST_TABLE][slot].sweep = table_in;
      iso_at[ST_PAGES][slot].pages = draws;
      iso_at[ST_PAGES][slot].list  = draws;
      iso_at[ST_RESULT][slot].flush = u_result_writer.u_pack.piece_valid_r &&
          int'(u_result_writer.u_pack.piece_slot_r) == slot;
      iso_at[ST_MEM][slot].load    = reads;
      iso_at[ST_MEM][slot].cpl     = writes;
    end

    // iso_held[s][t]: a stage holds work of t by a cause of s
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        iso_held[slot][other] = 1'b0;
        for (int stage = 0; stage < ISO_STAGES; stage++) begin
          if (other != slot && (iso_hold[stage][slot] & iso_at[stage][other]) != '0) begin
            iso_held[slot][other] = 1'b1;
          end
        end
      end
    end
  end

  // Places where a slot's stream waits, for the count of events that met
  // another stream: the column reader's pick, the hash table input, the hash
  // table's results, the partitioner and run generator inputs and the merge
  // tree's output.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      iso_waits[slot][0] = u_col_reader.u_assembler.slot_ready[slot];
      iso_waits[slot][1] = (ht_in_valid && int'(ht_in_hdr.tag.slot) == slot) ||
          (dest_valid[DEST_TABLE] && int'(dest_hdr[DEST_TABLE].tag.slot) == slot) ||
          (read_valid && int'(read_hdr.tag.slot) == slot);
      iso_waits[slot][2] = ht_res_valid && int'(ht_res_hdr.tag.slot) == slot;
      iso_waits[slot][3] = dest_valid[DEST_PART] && int'(dest_hdr[DEST_PART].tag.slot) == slot;
      iso_waits[slot][4] = dest_valid[DEST_SORT] && int'(dest_hdr[DEST_SORT].tag.slot) == slot;
      iso_waits[slot][5] = mt_valid && int'(mt_hdr.tag.slot) == slot;
      iso_ready[slot] = iso_waits[slot] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iso_kill_r    <= '0;
      iso_end_r     <= '0;
      iso_shadow_r  <= '0;
      iso_restart_r <= '0;
      iso_list_r    <= '0;
      iso_open_r    <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        iso_type_r[slot]  <= EV_END;
        iso_tail_r[slot]  <= 0;
        for (int other = 0; other < SLOTS; other++) iso_count_r[slot][other] <= 0;
      end
      for (int kind = 0; kind < ISO_TYPES; kind++) begin
        iso_events[kind] <= 0;
        iso_judged[kind] <= 0;
        for (int ctx = 0; ctx < CTXS; ctx++) iso_hold_max[kind][ctx] <= 0;
      end
    end else begin
      iso_kill_r    <= iso_kill;
      iso_end_r     <= end_valid;
      iso_shadow_r  <= slot_shadow;
      iso_restart_r <= log_restart;
      iso_list_r    <= list_free;
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic counting;
        logic [1:0] type_now;

        // window of the current event
        if (iso_start[slot]) begin
          iso_open_r[slot]  <= 1'b1;
          iso_type_r[slot]  <= iso_start_type[slot];
          iso_tail_r[slot]  <= ISO_WINDOW;
          iso_epoch_r[slot] <= slot_state[slot].epoch;
        end else if (iso_open_r[slot] && iso_finish[slot]) begin
          iso_open_r[slot] <= 1'b0;
        end else if (!iso_open_r[slot] && iso_tail_r[slot] != 0) begin
          iso_tail_r[slot] <= iso_tail_r[slot] - 1;
        end
        counting = iso_start[slot] || iso_open_r[slot] || iso_tail_r[slot] != 0;
        type_now = 2'(unsigned'(iso_start[slot] ? iso_start_type[slot] : iso_type_r[slot]));

        for (int other = 0; other < SLOTS; other++) begin
          int count;
          count = iso_start[slot] ? 0 : iso_count_r[slot][other];
          if (counting && iso_held[slot][other]) begin
            count = count + 1;
            if (count > iso_hold_max[type_now][int'(slot_job[other].ctx)]) begin
              iso_hold_max[type_now][int'(slot_job[other].ctx)] <= count;
            end
          end
          iso_count_r[slot][other] <= count;
        end

        if (iso_start[slot]) begin
          iso_events[iso_start_type[slot]] <= iso_events[iso_start_type[slot]] + 1;
          if ((iso_ready & ~(SLOTS'(1'b1) << slot)) != '0) begin
            iso_judged[iso_start_type[slot]] <= iso_judged[iso_start_type[slot]] + 1;
          end
        end
      end
    end
  end

  // longest run of each stage's causes
  always_ff @(posedge i_clk) begin
    for (int stage = 0; stage < ISO_STAGES; stage++) begin
      if (!i_rst_n) begin
        for (int bit_index = 0; bit_index < HOLD_BITS; bit_index++) begin
          iso_stage_max[stage][bit_index] <= 0;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int bit_index = 0; bit_index < HOLD_BITS; bit_index++) begin
          if (!i_rst_n || !iso_hold[stage][slot][bit_index]) begin
            iso_run_r[stage][slot][bit_index] <= 0;
          end else begin
            iso_run_r[stage][slot][bit_index] <= iso_run_r[stage][slot][bit_index] + 1;
            if (iso_run_r[stage][slot][bit_index] + 1 > iso_stage_max[stage][bit_index]) begin
              iso_stage_max[stage][bit_index] <= iso_run_r[stage][slot][bit_index] + 1;
            end
          end
        end
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_iso_event
    for (genvar other = 0; other < SLOTS; other++) begin : g_iso_other
      if (other != slot) begin : g_pair
        a_iso_hold :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            iso_count_r[slot][other] <= ISO_LIMIT)
        else
          $error("a_iso_hold: event type %0d of slot %0d held slot %0d for %0d cycles",
                 iso_type_r[slot], slot, other, iso_count_r[slot][other]);
      end
    end

    for (genvar stage = 0; stage < ISO_STAGES; stage++) begin : g_iso_stage
      for (genvar bit_index = 0; bit_index < HOLD_BITS; bit_index++) begin : g_bit
        a_hold_bound :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            iso_run_r[stage][slot][bit_index] <= ISO_LIMIT)
        else
          $error("a_hold_bound: stage %0d bit %0d of slot %0d raised for %0d cycles",
                 stage, bit_index, slot, iso_run_r[stage][slot][bit_index]);
      end
    end
  end
`endif

endmodule
