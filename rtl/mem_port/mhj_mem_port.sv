// =============================================================================
// mhj_mem_port.sv : AXI4 memory port shared by all engine clients
// =============================================================================

module mhj_mem_port #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    parameter int NRD = mhj_pkg::NUM_RD_CLIENTS,
    parameter int NWR = mhj_pkg::NUM_WR_CLIENTS,
    parameter int RD_CREDITS[NRD] = '{
        mhj_pkg::RD_HOST: mhj_mem_port_pkg::rd_credit(BUILD, mhj_pkg::RD_HOST),
        mhj_pkg::RD_SCHED: mhj_mem_port_pkg::rd_credit(BUILD, mhj_pkg::RD_SCHED),
        mhj_pkg::RD_COL: mhj_mem_port_pkg::rd_credit(BUILD, mhj_pkg::RD_COL),
        mhj_pkg::RD_CHAIN: mhj_mem_port_pkg::rd_credit(BUILD, mhj_pkg::RD_CHAIN),
        mhj_pkg::RD_MERGE: mhj_mem_port_pkg::rd_credit(BUILD, mhj_pkg::RD_MERGE),
        mhj_pkg::RD_PART: mhj_mem_port_pkg::rd_credit(BUILD, mhj_pkg::RD_PART),
        default: mhj_mem_port_pkg::CREDIT_OTHER
    },
    parameter int WR_CREDITS[NWR] = '{
        mhj_pkg::WR_HOST: mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_HOST),
        mhj_pkg::WR_RESULT: mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_RESULT),
        mhj_pkg::WR_CHAIN: mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_CHAIN),
        mhj_pkg::WR_MATCH: mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_MATCH),
        mhj_pkg::WR_RUN: mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_RUN),
        mhj_pkg::WR_PART: mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_PART),
        default: mhj_mem_port_pkg::CREDIT_OTHER
    },
    parameter int RD_FLOORS[NRD] = '{
        mhj_pkg::RD_HOST: mhj_mem_port_pkg::rd_floor(BUILD, mhj_pkg::RD_HOST),
        mhj_pkg::RD_SCHED: mhj_mem_port_pkg::rd_floor(BUILD, mhj_pkg::RD_SCHED),
        mhj_pkg::RD_COL: mhj_mem_port_pkg::rd_floor(BUILD, mhj_pkg::RD_COL),
        mhj_pkg::RD_CHAIN: mhj_mem_port_pkg::rd_floor(BUILD, mhj_pkg::RD_CHAIN),
        mhj_pkg::RD_MERGE: mhj_mem_port_pkg::rd_floor(BUILD, mhj_pkg::RD_MERGE),
        mhj_pkg::RD_PART: mhj_mem_port_pkg::rd_floor(BUILD, mhj_pkg::RD_PART),
        default: mhj_mem_port_pkg::FLOOR_OTHER
    },
    parameter int WR_FLOORS[NWR] = '{
        mhj_pkg::WR_HOST: mhj_mem_port_pkg::wr_floor(BUILD, mhj_pkg::WR_HOST),
        mhj_pkg::WR_RESULT: mhj_mem_port_pkg::wr_floor(BUILD, mhj_pkg::WR_RESULT),
        mhj_pkg::WR_CHAIN: mhj_mem_port_pkg::wr_floor(BUILD, mhj_pkg::WR_CHAIN),
        mhj_pkg::WR_MATCH: mhj_mem_port_pkg::wr_floor(BUILD, mhj_pkg::WR_MATCH),
        mhj_pkg::WR_RUN: mhj_mem_port_pkg::wr_floor(BUILD, mhj_pkg::WR_RUN),
        mhj_pkg::WR_PART: mhj_mem_port_pkg::wr_floor(BUILD, mhj_pkg::WR_PART),
        default: mhj_mem_port_pkg::FLOOR_OTHER
    },
    parameter int WR_RESERVES[NWR] = '{
        mhj_pkg::WR_RESULT: mhj_mem_port_pkg::wr_reserve(BUILD, mhj_pkg::WR_RESULT),
        default: 0
    },
    // bit c set: read client c takes its beats in arrival order
    parameter bit [NRD-1:0] RD_ARRIVAL = NRD'((1 << mhj_pkg::RD_CHAIN) | (1 << mhj_pkg::RD_MERGE)),
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int CTXS = mhj_pkg::num_ctx(BUILD),
    localparam int AXI_DW = mhj_pkg::axi_data_w(BUILD)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // read clients
    input  logic                 [               NRD-1:0] i_rd_req_valid,
    output logic                 [               NRD-1:0] o_rd_req_ready,
    input  mhj_pkg::mem_req_t                             i_rd_req        [  NRD],
    output logic                 [               NRD-1:0] o_rd_valid,
    output logic                 [            AXI_DW-1:0] o_rd_data,
    output logic                                          o_rd_err,
    output logic                                          o_rd_last,
    output logic                 [                  15:0] o_rd_user,
    output logic                 [mhj_pkg::RD_BEAT_W-1:0] o_rd_beat,
    // write clients
    input  logic                 [               NWR-1:0] i_wr_req_valid,
    output logic                 [               NWR-1:0] o_wr_req_ready,
    input  mhj_pkg::mem_req_t                             i_wr_req        [  NWR],
    input  logic                 [               NWR-1:0] i_wr_data_valid,
    output logic                 [               NWR-1:0] o_wr_data_ready,
    input  logic                 [            AXI_DW-1:0] i_wr_data       [  NWR],
    input  logic                 [          AXI_DW/8-1:0] i_wr_strb       [  NWR],
    output logic                 [               NWR-1:0] o_wr_resp_valid,
    output logic                                          o_wr_resp_err,
    output logic                 [                  15:0] o_wr_resp_user,
    output logic                 [               NWR-1:0] o_wr_check_valid,
    output logic                                          o_wr_check_pass,
    output logic                 [                  15:0] o_wr_check_user,
    // windows
    input  logic                                          i_win_wr_valid,
    input  mhj_pkg::slot_t                                i_win_wr_slot,
    input  logic                                          i_win_wr_parity,
    input  mhj_pkg::ctx_t                                 i_win_wr_ctx,
    input  mhj_pkg::window_t                              i_win_wr_win,
    input  mhj_pkg::window_t                              i_ctx_win       [ CTXS],
    input  mhj_pkg::page_t                                i_scratch_base,
    input  logic                 [                  15:0] i_scratch_pages,
    // scratch page owner lookups, 0 for reads and 1 for writes
    output logic                 [                   1:0] o_own_valid,
    output mhj_pkg::page_idx_t                            o_own_page      [    2],
    input  logic                 [                   1:0] i_own_resp_valid,
    input  mhj_pkg::job_tag_t                             i_own_tag       [    2],
    input  logic                 [                   1:0] i_own_held,
    // slot state, tracking and errors
    input  mhj_pkg::slot_state_t                          i_slot_state    [SLOTS],
    output logic                 [                   1:0] o_tag_busy      [SLOTS],
    output logic                 [                   1:0] o_err_busy      [SLOTS],
    output mhj_pkg::err_evt_t                             o_err,
    // AXI4 manager
    output logic                                          o_axi_awvalid,
    input  logic                                          i_axi_awready,
    output logic                 [ mhj_pkg::AXI_ID_W-1:0] o_axi_awid,
    output logic                 [   mhj_pkg::ADDR_W-1:0] o_axi_awaddr,
    output logic                 [                   7:0] o_axi_awlen,
    output logic                 [                   2:0] o_axi_awsize,
    output logic                 [                   1:0] o_axi_awburst,
    output logic                 [                   3:0] o_axi_awcache,
    output logic                 [                   2:0] o_axi_awprot,
    output logic                                          o_axi_wvalid,
    input  logic                                          i_axi_wready,
    output logic                 [            AXI_DW-1:0] o_axi_wdata,
    output logic                 [          AXI_DW/8-1:0] o_axi_wstrb,
    output logic                                          o_axi_wlast,
    input  logic                                          i_axi_bvalid,
    output logic                                          o_axi_bready,
    input  logic                 [ mhj_pkg::AXI_ID_W-1:0] i_axi_bid,
    input  logic                 [                   1:0] i_axi_bresp,
    output logic                                          o_axi_arvalid,
    input  logic                                          i_axi_arready,
    output logic                 [ mhj_pkg::AXI_ID_W-1:0] o_axi_arid,
    output logic                 [   mhj_pkg::ADDR_W-1:0] o_axi_araddr,
    output logic                 [                   7:0] o_axi_arlen,
    output logic                 [                   2:0] o_axi_arsize,
    output logic                 [                   1:0] o_axi_arburst,
    output logic                 [                   3:0] o_axi_arcache,
    output logic                 [                   2:0] o_axi_arprot,
    input  logic                                          i_axi_rvalid,
    output logic                                          o_axi_rready,
    input  logic                 [ mhj_pkg::AXI_ID_W-1:0] i_axi_rid,
    input  logic                 [            AXI_DW-1:0] i_axi_rdata,
    input  logic                 [                   1:0] i_axi_rresp,
    input  logic                                          i_axi_rlast,
    // isolation holds
    output mhj_pkg::hold_t                                o_hold          [SLOTS]
);

  localparam int RD_IDS = mhj_pkg::num_rd_ids(BUILD);
  localparam int WR_IDS = mhj_pkg::num_wr_ids(BUILD);
  localparam int RD_ID_W = $clog2(RD_IDS);
  localparam int WR_ID_W = $clog2(WR_IDS);
  localparam int RD_CLIENT_W = (NRD > 1) ? $clog2(NRD) : 1;
  localparam int WR_CLIENT_W = (NWR > 1) ? $clog2(NWR) : 1;
  localparam int BEAT_LOG2 = $clog2(AXI_DW / 8);
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int EVENTS = 4;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MOD = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;

  function automatic int credit_total();
    int sum;
    sum = 0;
    for (int client = 0; client < NRD; client++) sum += RD_CREDITS[client];
    for (int client = 0; client < NWR; client++) sum += WR_CREDITS[client];
    return sum;
  endfunction

  localparam int TRACK_W = $clog2(credit_total() + 2);

  // ===========================================================================
  // Window copies, one per slot and epoch parity
  // ===========================================================================

  mhj_pkg::window_t win_copy_r[SLOTS][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        win_copy_r[slot][0] <= '0;
        win_copy_r[slot][1] <= '0;
      end
    end else if (i_win_wr_valid && int'(i_win_wr_slot) < SLOTS) begin
      win_copy_r[i_win_wr_slot[SLOT_IDX_W-1:0]][i_win_wr_parity] <= i_win_wr_win;
    end
  end

  // The context of each slot's latest grant names the slot that a completion
  // write holds for.
  mhj_pkg::ctx_t slot_ctx_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) slot_ctx_r[slot] <= '0;
    end else if (i_win_wr_valid && int'(i_win_wr_slot) < SLOTS) begin
      slot_ctx_r[i_win_wr_slot[SLOT_IDX_W-1:0]] <= i_win_wr_ctx;
    end
  end

  // ===========================================================================
  // Read request path
  // ===========================================================================

  logic                                rd_take;
  mhj_pkg::job_tag_t                   rd_take_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // host reads are tracked by tag
  logic                                rd_take_host;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                rd_arb_valid;
  logic                                rd_arb_ready;
  mhj_pkg::mem_req_t                   rd_arb_req;
  logic              [RD_CLIENT_W-1:0] rd_arb_client;
  logic                                rd_fw_valid;
  logic                                rd_fw_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // context and scratch flag end at the firewall
  mhj_pkg::mem_req_t                   rd_fw_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [RD_CLIENT_W-1:0] rd_fw_client;
  logic                                rd_fw_pass;
  logic                                rd_alloc_valid;
  logic              [    RD_ID_W-1:0] rd_alloc_id;
  logic                                rd_alloc_refused;
  logic                                rd_free_valid;
  logic              [    RD_ID_W-1:0] rd_free_id;
  logic              [        NRD-1:0] rd_credit_return;
  logic              [        NRD-1:0] rd_credit_shared;
  logic                                rd_done_valid;
  mhj_pkg::job_tag_t                   rd_done_tag;
  logic                                rd_err_valid;
  mhj_pkg::job_tag_t                   rd_err_tag;

  // In-order reads reserve their reorder blocks at the arbiter, from the
  // control pool for descriptor, plan and chunk table reads and from the
  // stream pool for the others. Each budget gains a block for each one its
  // free list makes ready and the blocks of each refused read of its pool.
  localparam int BLOCK_BEATS = mhj_mem_port_pkg::BLOCK_BYTES / (AXI_DW / 8);
  localparam int BLOCK_LOG2 = $clog2(BLOCK_BEATS);
  localparam int MAX_TAKE = mhj_mem_port_pkg::RD_MAX_BLOCKS;
  localparam int TAKE_W = $clog2(MAX_TAKE + 1);
  localparam int BUDGET_W = mhj_mem_port_pkg::BUDGET_W;
  localparam bit [NRD-1:0] RD_CONTROL = NRD'(mhj_mem_port_pkg::RD_CONTROL_CLIENTS);

  logic [  TAKE_W-1:0] rob_blocks_avail;
  logic                rob_blocks_refill;
  logic [  TAKE_W-1:0] rob_control_blocks_avail;
  logic                rob_control_blocks_refill;
  logic                rd_refused_ordered;
  logic                rd_fw_control;
  logic [BUDGET_W-1:0] rd_fw_need;
  logic [BUDGET_W-1:0] rd_refused_blocks;
  logic [BUDGET_W-1:0] rd_blocks_back;
  logic [BUDGET_W-1:0] rd_control_blocks_back;

  assign rd_refused_ordered = rd_alloc_valid && rd_alloc_refused && !RD_ARRIVAL[rd_fw_client];
  assign rd_fw_control = RD_CONTROL[rd_fw_client];
  assign rd_fw_need = BUDGET_W'(mhj_mem_port_pkg::read_blocks(rd_fw_req.len, BLOCK_LOG2));
  assign rd_refused_blocks = rd_refused_ordered ? rd_fw_need : '0;
  assign rd_blocks_back = (rd_fw_control ? '0 : rd_refused_blocks)
                        + BUDGET_W'(rob_blocks_refill);
  assign rd_control_blocks_back = (rd_fw_control ? rd_refused_blocks : '0)
                                + BUDGET_W'(rob_control_blocks_refill);

  mhj_mem_port_arb #(
      .N         (NRD),
      .IDS       (RD_IDS),
      .FLOORS    (RD_FLOORS),
      .CAPS      (RD_CREDITS),
      .ORDERED   (~RD_ARRIVAL),
      .CONTROL   (RD_CONTROL),
      .BLOCK_LOG2(BLOCK_LOG2)
  ) u_rd_arb (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_req_valid          (i_rd_req_valid),
      .o_req_ready          (o_rd_req_ready),
      .i_req                (i_rd_req),
      .i_credit_return      (rd_credit_return),
      .i_credit_shared      (rd_credit_shared),
      .i_blocks_back        (rd_blocks_back),
      .i_control_blocks_back(rd_control_blocks_back),
      .o_take               (rd_take),
      .o_take_tag           (rd_take_tag),
      .o_take_host          (rd_take_host),
      .o_valid              (rd_arb_valid),
      .i_ready              (rd_arb_ready),
      .o_req                (rd_arb_req),
      .o_client             (rd_arb_client)
  );

  mhj_mem_port_fw #(
      .BUILD   (BUILD),
      .WRITE   (1'b0),
      .CLIENT_W(RD_CLIENT_W)
  ) u_rd_fw (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (rd_arb_valid),
      .o_ready         (rd_arb_ready),
      .i_req           (rd_arb_req),
      .i_client        (rd_arb_client),
      .i_win_copy      (win_copy_r),
      .i_ctx_win       (i_ctx_win),
      .i_scratch_base  (i_scratch_base),
      .i_scratch_pages (i_scratch_pages),
      .o_own_valid     (o_own_valid[0]),
      .o_own_page      (o_own_page[0]),
      .i_own_resp_valid(i_own_resp_valid[0]),
      .i_own_tag       (i_own_tag[0]),
      .i_own_held      (i_own_held[0]),
      .o_valid         (rd_fw_valid),
      .i_ready         (rd_fw_ready),
      .o_req           (rd_fw_req),
      .o_client        (rd_fw_client),
      .o_pass          (rd_fw_pass)
  );

  mhj_mem_port_issue #(
      .IDS(RD_IDS)
  ) u_rd_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (rd_fw_valid),
      .o_ready        (rd_fw_ready),
      .i_addr         (rd_fw_req.addr),
      .i_len          (rd_fw_req.len),
      .i_pass         (rd_fw_pass),
      .i_free_valid   (rd_free_valid),
      .i_free_id      (rd_free_id),
      .o_alloc_valid  (rd_alloc_valid),
      .o_alloc_id     (rd_alloc_id),
      .o_alloc_refused(rd_alloc_refused),
      .o_axi_valid    (o_axi_arvalid),
      .i_axi_ready    (i_axi_arready),
      .o_axi_id       (o_axi_arid),
      .o_axi_addr     (o_axi_araddr),
      .o_axi_len      (o_axi_arlen)
  );

  mhj_mem_port_rob #(
      .BUILD     (BUILD),
      .NRD       (NRD),
      .RD_CREDITS(RD_CREDITS),
      .RD_ARRIVAL(RD_ARRIVAL),
      .RD_CONTROL(RD_CONTROL)
  ) u_rob (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_alloc_valid          (rd_alloc_valid),
      .i_alloc_client         (rd_fw_client),
      .i_alloc_id             (rd_alloc_id),
      .i_alloc_refused        (rd_alloc_refused),
      .i_alloc_len            (rd_fw_req.len),
      .i_alloc_host           (rd_fw_req.host),
      .i_alloc_tag            (rd_fw_req.tag),
      .i_alloc_user           (rd_fw_req.user),
      .i_alloc_shared         (rd_fw_req.above_floor),
      .o_blocks_avail         (rob_blocks_avail),
      .o_blocks_refill        (rob_blocks_refill),
      .o_control_blocks_avail (rob_control_blocks_avail),
      .o_control_blocks_refill(rob_control_blocks_refill),
      .i_axi_rvalid           (i_axi_rvalid),
      .o_axi_rready           (o_axi_rready),
      .i_axi_rid              (i_axi_rid),
      .i_axi_rdata            (i_axi_rdata),
      .i_axi_rresp            (i_axi_rresp),
      .i_slot_state           (i_slot_state),
      .o_rd_valid             (o_rd_valid),
      .o_rd_data              (o_rd_data),
      .o_rd_err               (o_rd_err),
      .o_rd_last              (o_rd_last),
      .o_rd_user              (o_rd_user),
      .o_rd_beat              (o_rd_beat),
      .o_free_valid           (rd_free_valid),
      .o_free_id              (rd_free_id),
      .o_credit_return        (rd_credit_return),
      .o_credit_shared        (rd_credit_shared),
      .o_done_valid           (rd_done_valid),
      .o_done_tag             (rd_done_tag),
      .o_err_valid            (rd_err_valid),
      .o_err_tag              (rd_err_tag)
  );

  // ===========================================================================
  // Write request path
  // ===========================================================================

  logic                                wr_take;
  mhj_pkg::job_tag_t                   wr_take_tag;
  logic                                wr_take_host;
  logic                                wr_arb_valid;
  logic                                wr_arb_ready;
  mhj_pkg::mem_req_t                   wr_arb_req;
  logic              [WR_CLIENT_W-1:0] wr_arb_client;
  logic                                wr_fw_valid;
  logic                                wr_fw_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // context and scratch flag end at the firewall
  mhj_pkg::mem_req_t                   wr_fw_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [WR_CLIENT_W-1:0] wr_fw_client;
  logic                                wr_fw_pass;
  logic                                wr_alloc_valid;
  logic              [    WR_ID_W-1:0] wr_alloc_id;
  logic                                wr_alloc_refused;
  logic                                wr_free_valid;
  logic              [    WR_ID_W-1:0] wr_free_id;
  logic              [        NWR-1:0] wr_credit_return;
  logic              [        NWR-1:0] wr_credit_shared;
  logic                                wr_done_valid;
  mhj_pkg::job_tag_t                   wr_done_tag;
  logic                                wr_err_valid;
  mhj_pkg::job_tag_t                   wr_err_tag;

  localparam bit [NWR-1:0] WR_SLOT_FLOORS = NWR'((1 << mhj_pkg::WR_RESULT)
                                             | (1 << mhj_pkg::WR_CHAIN)
                                             | (1 << mhj_pkg::WR_MATCH));

  mhj_mem_port_arb #(
      .N          (NWR),
      .IDS        (WR_IDS),
      .FLOORS     (WR_FLOORS),
      .CAPS       (WR_CREDITS),
      .RESERVES   (WR_RESERVES),
      .SLOT_FLOORS(WR_SLOT_FLOORS)
  ) u_wr_arb (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_req_valid          (i_wr_req_valid),
      .o_req_ready          (o_wr_req_ready),
      .i_req                (i_wr_req),
      .i_credit_return      (wr_credit_return),
      .i_credit_shared      (wr_credit_shared),
      .i_blocks_back        ('0),
      .i_control_blocks_back('0),
      .o_take               (wr_take),
      .o_take_tag           (wr_take_tag),
      .o_take_host          (wr_take_host),
      .o_valid              (wr_arb_valid),
      .i_ready              (wr_arb_ready),
      .o_req                (wr_arb_req),
      .o_client             (wr_arb_client)
  );

  mhj_mem_port_fw #(
      .BUILD   (BUILD),
      .WRITE   (1'b1),
      .CLIENT_W(WR_CLIENT_W)
  ) u_wr_fw (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (wr_arb_valid),
      .o_ready         (wr_arb_ready),
      .i_req           (wr_arb_req),
      .i_client        (wr_arb_client),
      .i_win_copy      (win_copy_r),
      .i_ctx_win       (i_ctx_win),
      .i_scratch_base  (i_scratch_base),
      .i_scratch_pages (i_scratch_pages),
      .o_own_valid     (o_own_valid[1]),
      .o_own_page      (o_own_page[1]),
      .i_own_resp_valid(i_own_resp_valid[1]),
      .i_own_tag       (i_own_tag[1]),
      .i_own_held      (i_own_held[1]),
      .o_valid         (wr_fw_valid),
      .i_ready         (wr_fw_ready),
      .o_req           (wr_fw_req),
      .o_client        (wr_fw_client),
      .o_pass          (wr_fw_pass)
  );

  mhj_mem_port_issue #(
      .IDS(WR_IDS)
  ) u_wr_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (wr_fw_valid),
      .o_ready        (wr_fw_ready),
      .i_addr         (wr_fw_req.addr),
      .i_len          (wr_fw_req.len),
      .i_pass         (wr_fw_pass),
      .i_free_valid   (wr_free_valid),
      .i_free_id      (wr_free_id),
      .o_alloc_valid  (wr_alloc_valid),
      .o_alloc_id     (wr_alloc_id),
      .o_alloc_refused(wr_alloc_refused),
      .o_axi_valid    (o_axi_awvalid),
      .i_axi_ready    (i_axi_awready),
      .o_axi_id       (o_axi_awid),
      .o_axi_addr     (o_axi_awaddr),
      .o_axi_len      (o_axi_awlen)
  );

  mhj_mem_port_wr #(
      .BUILD     (BUILD),
      .NWR       (NWR),
      .WR_CREDITS(WR_CREDITS)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (wr_alloc_valid),
      .i_alloc_client (wr_fw_client),
      .i_alloc_id     (wr_alloc_id),
      .i_alloc_refused(wr_alloc_refused),
      .i_alloc_len    (wr_fw_req.len),
      .i_alloc_host   (wr_fw_req.host),
      .i_alloc_tag    (wr_fw_req.tag),
      .i_alloc_user   (wr_fw_req.user),
      .i_alloc_shared (wr_fw_req.above_floor),
      .i_wr_data_valid(i_wr_data_valid),
      .o_wr_data_ready(o_wr_data_ready),
      .i_wr_data      (i_wr_data),
      .i_wr_strb      (i_wr_strb),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_slot_state   (i_slot_state),
      .o_wr_resp_valid(o_wr_resp_valid),
      .o_wr_resp_err  (o_wr_resp_err),
      .o_wr_resp_user (o_wr_resp_user),
      .o_free_valid   (wr_free_valid),
      .o_free_id      (wr_free_id),
      .o_credit_return(wr_credit_return),
      .o_credit_shared(wr_credit_shared),
      .o_done_valid   (wr_done_valid),
      .o_done_tag     (wr_done_tag),
      .o_err_valid    (wr_err_valid),
      .o_err_tag      (wr_err_tag)
  );

  // ===========================================================================
  // Window check outcome to the write clients
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_check_valid <= '0;
    end else begin
      for (int client = 0; client < NWR; client++) begin
        o_wr_check_valid[client] <= wr_alloc_valid && int'(wr_fw_client) == client;
      end
    end
    o_wr_check_pass <= !wr_alloc_refused;
    o_wr_check_user <= wr_fw_req.user;
  end

  // ===========================================================================
  // Job tracking and error events
  // ===========================================================================

  mhj_pkg::err_evt_t events[EVENTS];

  always_comb begin
    events[0] = '{
        valid: rd_alloc_valid && rd_alloc_refused && !rd_fw_req.host,
        tag: rd_fw_req.tag,
        status: mhj_pkg::ST_WINDOW
    };
    events[1] = '{
        valid: wr_alloc_valid && wr_alloc_refused && !wr_fw_req.host,
        tag: wr_fw_req.tag,
        status: mhj_pkg::ST_WINDOW
    };
    events[2] = '{valid: rd_err_valid, tag: rd_err_tag, status: mhj_pkg::ST_MEM_ERROR};
    events[3] = '{valid: wr_err_valid, tag: wr_err_tag, status: mhj_pkg::ST_MEM_ERROR};
  end

  // Completion writes belong to a context, not a job, so they are left out.
  mhj_mem_port_track #(
      .BUILD  (BUILD),
      .COUNT_W(TRACK_W),
      .EVENTS (EVENTS)
  ) u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_take    (rd_take),
      .i_rd_take_tag(rd_take_tag),
      .i_wr_take    (wr_take && !wr_take_host),
      .i_wr_take_tag(wr_take_tag),
      .i_rd_done    (rd_done_valid),
      .i_rd_done_tag(rd_done_tag),
      .i_wr_done    (wr_done_valid),
      .i_wr_done_tag(wr_done_tag),
      .i_event      (events),
      .i_slot_state (i_slot_state),
      .o_tag_busy   (o_tag_busy),
      .o_err_busy   (o_err_busy),
      .o_err        (o_err)
  );

  // ===========================================================================
  // Fixed AXI4 attributes
  // ===========================================================================

  assign o_axi_awsize  = 3'(BEAT_LOG2);
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE_MOD;
  assign o_axi_awprot  = AXI_PROT_DATA;
  assign o_axi_arsize  = 3'(BEAT_LOG2);
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE_MOD;
  assign o_axi_arprot  = AXI_PROT_DATA;

  // ===========================================================================
  // Isolation holds
  // ===========================================================================

  // Descriptor, plan and chunk table reads and completion writes are charged
  // to their slot when they win the arbiter or W channel over another client.
  logic          rd_load_take;
  logic          rd_other_waits;
  logic          cpl_take;
  logic          cpl_beat;
  logic          wr_other_waits;
  mhj_pkg::ctx_t cpl_ctx_r;

  assign rd_load_take   = (i_rd_req_valid[mhj_pkg::RD_HOST] && o_rd_req_ready[mhj_pkg::RD_HOST])
                          || (i_rd_req_valid[mhj_pkg::RD_SCHED]
                              && o_rd_req_ready[mhj_pkg::RD_SCHED]);
  assign rd_other_waits = (i_rd_req_valid & ~o_rd_req_ready) != '0;
  assign cpl_take = i_wr_req_valid[mhj_pkg::WR_HOST] && o_wr_req_ready[mhj_pkg::WR_HOST];
  assign cpl_beat = i_wr_data_valid[mhj_pkg::WR_HOST] && o_wr_data_ready[mhj_pkg::WR_HOST];
  assign wr_other_waits = ((i_wr_req_valid & ~o_wr_req_ready) != '0)
                          || ((i_wr_data_valid & ~o_wr_data_ready) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cpl_ctx_r <= '0;
    else if (cpl_take) cpl_ctx_r <= i_wr_req[mhj_pkg::WR_HOST].ctx;
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      mhj_pkg::slot_t load_slot;
      load_slot = o_rd_req_ready[mhj_pkg::RD_HOST] ? i_rd_req[mhj_pkg::RD_HOST].tag.slot :
          i_rd_req[mhj_pkg::RD_SCHED].tag.slot;
      o_hold[slot] = '0;
      o_hold[slot].load = rd_load_take && rd_other_waits && int'(load_slot) == slot;
      o_hold[slot].cpl  = wr_other_waits && (
          (cpl_take && i_wr_req[mhj_pkg::WR_HOST].ctx == slot_ctx_r[slot]) ||
          (cpl_beat && cpl_ctx_r == slot_ctx_r[slot]));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Once any instance overrides an array parameter with an assignment
  // pattern, the simulator (Verilator 5.052) gives the parameter the size of
  // its default in every instance. The sizes are therefore checked from the
  // first clock, in reset as well.
  a_param_size :
  assert property (@(posedge i_clk)
      $size(RD_CREDITS) == NRD && $size(RD_FLOORS) == NRD &&
      $size(WR_CREDITS) == NWR && $size(WR_FLOORS) == NWR && $size(WR_RESERVES) == NWR);

  localparam int PAGE_BYTES = mhj_pkg::PAGE_BYTES;

  logic [RD_IDS-1:0] rd_out_r;
  logic [WR_IDS-1:0] wr_out_r;
  int                aw_len_q      [$];
  int                w_burst_q     [$];
  int                w_beats;
  logic              w_order_bad_r;
  logic              ar_fire;
  logic              aw_fire;
  logic              r_fire;
  logic              w_fire;
  logic              b_fire;

  assign ar_fire = o_axi_arvalid && i_axi_arready;
  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign r_fire  = i_axi_rvalid && o_axi_rready;
  assign w_fire  = o_axi_wvalid && i_axi_wready;
  assign b_fire  = i_axi_bvalid && o_axi_bready;

  // Outstanding IDs as seen on the bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
      wr_out_r <= '0;
    end else begin
      if (ar_fire) rd_out_r[o_axi_arid[RD_ID_W-1:0]] <= 1'b1;
      if (r_fire && i_axi_rlast) rd_out_r[i_axi_rid[RD_ID_W-1:0]] <= 1'b0;
      if (aw_fire) wr_out_r[o_axi_awid[WR_ID_W-1:0]] <= 1'b1;
      if (b_fire) wr_out_r[i_axi_bid[WR_ID_W-1:0]] <= 1'b0;
    end
  end

  // W bursts are matched against AW lengths in order. W may run ahead of AW.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_len_q.delete();
      w_burst_q.delete();
      w_beats       <= 0;
      w_order_bad_r <= 1'b0;
    end else begin
      if (aw_fire) aw_len_q.push_back(int'(o_axi_awlen) + 1);
      if (w_fire) begin
        if (o_axi_wlast) begin
          w_burst_q.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_len_q.size() > 0 && w_burst_q.size() > 0) begin
        if (aw_len_q[0] != w_burst_q[0]) w_order_bad_r <= 1'b1;
        void'(aw_len_q.pop_front());
        void'(w_burst_q.pop_front());
      end
    end
  end

  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> int'(o_axi_araddr[11:0]) + ((int'(o_axi_arlen) + 1) << BEAT_LOG2)
      <= PAGE_BYTES);

  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> int'(o_axi_awaddr[11:0]) + ((int'(o_axi_awlen) + 1) << BEAT_LOG2)
      <= PAGE_BYTES);

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ));

  a_w_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !w_order_bad_r);

  a_arid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_fire |-> !rd_out_r[o_axi_arid[RD_ID_W-1:0]]);

  a_awid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_fire |-> !wr_out_r[o_axi_awid[WR_ID_W-1:0]]);

  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_fire |-> rd_out_r[i_axi_rid[RD_ID_W-1:0]] && int'(i_axi_rid) < RD_IDS);

  a_bid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire |-> wr_out_r[i_axi_bid[WR_ID_W-1:0]] && int'(i_axi_bid) < WR_IDS);

  // Blocks reserved by reads between the arbiter and the issue stage, per
  // pool
  int rd_reserved_r;
  int rd_control_reserved_r;
  int rd_fw_blocks;

  assign rd_fw_blocks = (rd_alloc_valid && !RD_ARRIVAL[rd_fw_client]) ? int'(rd_fw_need) : 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_reserved_r         <= 0;
      rd_control_reserved_r <= 0;
    end else begin
      rd_reserved_r <= rd_reserved_r + int'(u_rd_arb.take_blocks)
          - (rd_fw_control ? 0 : rd_fw_blocks);
      rd_control_reserved_r <= rd_control_reserved_r + int'(u_rd_arb.control_take_blocks)
          - (rd_fw_control ? rd_fw_blocks : 0);
    end
  end

  a_blocks_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_reserved_r >= 0 && int'(u_rd_arb.budget_r) + rd_reserved_r == int'(rob_blocks_avail));

  a_control_blocks_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_control_reserved_r >= 0 && int'(u_rd_arb.control_budget_r) + rd_control_reserved_r
      == int'(rob_control_blocks_avail));

  a_issue_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_fw_valid && rd_fw_pass && !RD_ARRIVAL[rd_fw_client] |->
      int'(rd_fw_need) <=
      (rd_fw_control ? int'(rob_control_blocks_avail) : int'(rob_blocks_avail)));

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |=> !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid && !o_axi_rready
      && !o_axi_bready && o_rd_valid == '0 && o_wr_resp_valid == '0 && !o_err.valid
      && o_own_valid == '0);
`endif

endmodule
