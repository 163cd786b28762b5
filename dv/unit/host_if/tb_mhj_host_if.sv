// =============================================================================
// tb_mhj_host_if.sv : unit test of the host interface
// =============================================================================

module tb_mhj_host_if;

  import mhj_pkg::*;
  import tb_mhj_host_if_pkg::*;

  parameter build_e BUILD = BUILD_LARGE;

  localparam int CTXS = num_ctx(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int DESC_BEATS = 512 / AXI_DW;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  string  test_name;
  int     reset_epoch = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  reg_model                  model;
  host_memory                mem;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                      axil_awvalid = 1'b0;
  logic                      axil_awready;
  logic       [        15:0] axil_awaddr = '0;
  logic       [         2:0] axil_awprot = '0;
  logic                      axil_wvalid = 1'b0;
  logic                      axil_wready;
  logic       [        31:0] axil_wdata = '0;
  logic       [         3:0] axil_wstrb = '0;
  logic                      axil_bvalid;
  logic                      axil_bready = 1'b0;
  logic       [         1:0] axil_bresp;
  logic                      axil_arvalid = 1'b0;
  logic                      axil_arready;
  logic       [        15:0] axil_araddr = '0;
  logic       [         2:0] axil_arprot = '0;
  logic                      axil_rvalid;
  logic                      axil_rready = 1'b0;
  logic       [        31:0] axil_rdata;
  logic       [         1:0] axil_rresp;
  logic       [    CTXS-1:0] irq;

  logic       [    CTXS-1:0] ctx_ready;
  logic       [WEIGHT_W-1:0] ctx_weight           [CTXS];
  window_t                   ctx_win              [CTXS];
  logic       [ QUOTA_W-1:0] ctx_quota            [CTXS];
  logic       [    CTXS-1:0] ctx_abort;
  logic                      grant_valid = 1'b0;
  ctx_t                      grant_ctx = '0;
  logic       [   SLOTS-1:0] slot_active = '0;
  logic       [   SLOTS-1:0] slot_shadow = '0;
  page_t                     scratch_base;
  logic       [        15:0] scratch_pages;
  logic                      pool_reset;
  page_cnt_t                 pool_free;
  page_cnt_t                 ctx_resv             [CTXS];
  page_cnt_t                 ctx_drawn            [CTXS];

  logic                      fetch_valid = 1'b0;
  logic                      fetch_ready;
  ctx_t                      fetch_ctx = '0;
  job_tag_t                  fetch_tag = '0;
  logic                      desc_valid;
  ctx_t                      desc_ctx;
  job_tag_t                  desc_tag;
  logic       [       511:0] desc_data;
  ring_idx_t                 desc_index;
  logic                      desc_err;

  logic                      cpl_valid = 1'b0;
  logic                      cpl_ready;
  cpl_t                      cpl_in = '0;

  logic                      rd_req_valid;
  logic                      rd_req_ready = 1'b0;
  mem_req_t                  rd_req;
  logic                      rd_valid = 1'b0;
  logic       [  AXI_DW-1:0] rd_data = '0;
  logic                      rd_err = 1'b0;
  logic                      rd_last = 1'b0;
  logic       [        15:0] rd_user = '0;

  logic                      wr_req_valid;
  logic                      wr_req_ready = 1'b0;
  mem_req_t                  wr_req;
  logic                      wr_data_valid;
  logic                      wr_data_ready = 1'b0;
  logic       [  AXI_DW-1:0] wr_data;
  logic       [AXI_DW/8-1:0] wr_strb;
  logic                      wr_resp_valid = 1'b0;
  logic                      wr_resp_err = 1'b0;
  logic       [        15:0] wr_resp_user = '0;

  mhj_host_if #(
      .BUILD(BUILD)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axil_awvalid (axil_awvalid),
      .o_axil_awready (axil_awready),
      .i_axil_awaddr  (axil_awaddr),
      .i_axil_awprot  (axil_awprot),
      .i_axil_wvalid  (axil_wvalid),
      .o_axil_wready  (axil_wready),
      .i_axil_wdata   (axil_wdata),
      .i_axil_wstrb   (axil_wstrb),
      .o_axil_bvalid  (axil_bvalid),
      .i_axil_bready  (axil_bready),
      .o_axil_bresp   (axil_bresp),
      .i_axil_arvalid (axil_arvalid),
      .o_axil_arready (axil_arready),
      .i_axil_araddr  (axil_araddr),
      .i_axil_arprot  (axil_arprot),
      .o_axil_rvalid  (axil_rvalid),
      .i_axil_rready  (axil_rready),
      .o_axil_rdata   (axil_rdata),
      .o_axil_rresp   (axil_rresp),
      .o_irq          (irq),
      .o_ctx_ready    (ctx_ready),
      .o_ctx_weight   (ctx_weight),
      .o_ctx_win      (ctx_win),
      .o_ctx_quota    (ctx_quota),
      .o_ctx_abort    (ctx_abort),
      .i_grant_valid  (grant_valid),
      .i_grant_ctx    (grant_ctx),
      .i_slot_active  (slot_active),
      .i_slot_shadow  (slot_shadow),
      .o_scratch_base (scratch_base),
      .o_scratch_pages(scratch_pages),
      .o_pool_reset   (pool_reset),
      .i_pool_free    (pool_free),
      .i_ctx_resv     (ctx_resv),
      .i_ctx_drawn    (ctx_drawn),
      .i_fetch_valid  (fetch_valid),
      .o_fetch_ready  (fetch_ready),
      .i_fetch_ctx    (fetch_ctx),
      .i_fetch_tag    (fetch_tag),
      .o_desc_valid   (desc_valid),
      .o_desc_ctx     (desc_ctx),
      .o_desc_tag     (desc_tag),
      .o_desc_data    (desc_data),
      .o_desc_index   (desc_index),
      .o_desc_err     (desc_err),
      .i_cpl_valid    (cpl_valid),
      .o_cpl_ready    (cpl_ready),
      .i_cpl          (cpl_in),
      .o_rd_req_valid (rd_req_valid),
      .i_rd_req_ready (rd_req_ready),
      .o_rd_req       (rd_req),
      .i_rd_valid     (rd_valid),
      .i_rd_data      (rd_data),
      .i_rd_err       (rd_err),
      .i_rd_last      (rd_last),
      .i_rd_user      (rd_user),
      .o_wr_req_valid (wr_req_valid),
      .i_wr_req_ready (wr_req_ready),
      .o_wr_req       (wr_req),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(wr_data_ready),
      .o_wr_data      (wr_data),
      .o_wr_strb      (wr_strb),
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_err  (wr_resp_err),
      .i_wr_resp_user (wr_resp_user)
  );

  // ===========================================================================
  // AXI4-Lite host model
  // ===========================================================================

  typedef struct {
    logic [15:0] addr;
    int          delay;
  } addr_item_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  strb;
    int          delay;
  } data_item_t;

  addr_item_t        aw_queue         [$];
  data_item_t        w_queue          [$];
  addr_item_t        ar_queue         [$];
  logic       [ 1:0] b_resp           [int];
  longint            b_cycle          [int];
  logic       [ 1:0] r_resp           [int];
  logic       [31:0] r_data           [int];
  int                b_count = 0;
  int                r_count = 0;
  int                wr_tickets = 0;
  int                rd_tickets = 0;
  longint            aw_fire_log      [$];
  longint            w_fire_log       [$];
  longint            ar_fire_log      [$];
  int                aw_delay_max = 2;
  int                w_delay_max = 2;
  int                ar_delay_max = 2;
  int                bready_pct = 80;
  int                rready_pct = 80;
  bit                bfm_manual = 0;
  bit                aw_taken = 0;
  bit                w_taken = 0;
  bit                ar_taken = 0;
  int                aw_wait = -1;
  int                w_wait = -1;
  int                ar_wait = -1;

  // channel drivers
  always @(negedge clk) begin
    if (!bfm_manual) begin
      if (!rst_n) begin
        axil_awvalid = 1'b0;
        axil_wvalid  = 1'b0;
        axil_arvalid = 1'b0;
      end else begin
        if (!axil_awvalid || aw_taken) begin
          aw_taken     = 0;
          axil_awvalid = 1'b0;
          if (aw_queue.size() != 0) begin
            if (aw_wait < 0) aw_wait = aw_queue[0].delay;
            if (aw_wait == 0) begin
              axil_awvalid = 1'b1;
              axil_awaddr  = aw_queue[0].addr;
              axil_awprot  = 3'($urandom);
            end else aw_wait--;
          end
        end
        if (!axil_wvalid || w_taken) begin
          w_taken     = 0;
          axil_wvalid = 1'b0;
          if (w_queue.size() != 0) begin
            if (w_wait < 0) w_wait = w_queue[0].delay;
            if (w_wait == 0) begin
              axil_wvalid = 1'b1;
              axil_wdata  = w_queue[0].data;
              axil_wstrb  = w_queue[0].strb;
            end else w_wait--;
          end
        end
        if (!axil_arvalid || ar_taken) begin
          ar_taken     = 0;
          axil_arvalid = 1'b0;
          if (ar_queue.size() != 0) begin
            if (ar_wait < 0) ar_wait = ar_queue[0].delay;
            if (ar_wait == 0) begin
              axil_arvalid = 1'b1;
              axil_araddr  = ar_queue[0].addr;
              axil_arprot  = 3'($urandom);
            end else ar_wait--;
          end
        end
      end
    end
    axil_bready = ($urandom_range(99) < bready_pct);
    axil_rready = ($urandom_range(99) < rready_pct);
  end

  // handshakes and responses
  always @(posedge clk) begin
    if (rst_n) begin
      if (axil_awvalid && axil_awready) begin
        if (!bfm_manual) void'(aw_queue.pop_front());
        aw_taken = 1;
        aw_wait  = -1;
        aw_fire_log.push_back(cycle);
      end
      if (axil_wvalid && axil_wready) begin
        if (!bfm_manual) void'(w_queue.pop_front());
        w_taken = 1;
        w_wait  = -1;
        w_fire_log.push_back(cycle);
      end
      if (axil_arvalid && axil_arready) begin
        if (!bfm_manual) void'(ar_queue.pop_front());
        ar_taken = 1;
        ar_wait  = -1;
        ar_fire_log.push_back(cycle);
      end
      if (axil_bvalid && axil_bready) begin
        if (b_count >= wr_tickets) $fatal(1, "B response with no write outstanding");
        b_resp[b_count]  = axil_bresp;
        b_cycle[b_count] = cycle;
        b_count++;
      end
      if (axil_rvalid && axil_rready) begin
        if (r_count >= rd_tickets) $fatal(1, "R response with no read outstanding");
        r_resp[r_count] = axil_rresp;
        r_data[r_count] = axil_rdata;
        r_count++;
      end
    end
  end

  function automatic int rand_delay(int limit);
    return (limit == 0) ? 0 : int'($urandom_range(limit));
  endfunction

  function automatic int axil_write_nb(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    aw_queue.push_back('{addr: addr, delay: rand_delay(aw_delay_max)});
    w_queue.push_back('{data: data, strb: strb, delay: rand_delay(w_delay_max)});
    return wr_tickets++;
  endfunction

  function automatic int axil_read_nb(logic [15:0] addr);
    ar_queue.push_back('{addr: addr, delay: rand_delay(ar_delay_max)});
    return rd_tickets++;
  endfunction

  // The write executed the cycle before its response was taken, which holds
  // while bready is not throttled.
  task automatic wait_b(int ticket, int epoch, output logic [1:0] resp, output longint when);
    while (b_count <= ticket && reset_epoch == epoch) @(posedge clk);
    resp = (reset_epoch == epoch) ? b_resp[ticket] : RESP_LOST;
    when = (reset_epoch == epoch) ? b_cycle[ticket] - 1 : 0;
  endtask

  task automatic wait_r(int ticket, int epoch, output logic [31:0] data, output logic [1:0] resp);
    while (r_count <= ticket && reset_epoch == epoch) @(posedge clk);
    resp = (reset_epoch == epoch) ? r_resp[ticket] : RESP_LOST;
    data = (reset_epoch == epoch) ? r_data[ticket] : '0;
  endtask

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp, output longint when);
    int epoch;
    int ticket;
    epoch  = reset_epoch;
    ticket = axil_write_nb(addr, data, strb);
    wait_b(ticket, epoch, resp, when);
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int epoch;
    int ticket;
    epoch  = reset_epoch;
    ticket = axil_read_nb(addr);
    wait_r(ticket, epoch, data, resp);
  endtask

  // ===========================================================================
  // Checked register access
  // ===========================================================================

  int   checks = 0;
  cpl_t cpl_pending[MAX_CTXS] [$];
  bit   wr_inflight[MAX_CTXS];
  int   cpl_written[MAX_CTXS];
  int   cpl_faults [MAX_CTXS];
  int   cpl_stale  [MAX_CTXS];
  int   reserved   [MAX_CTXS];
  int   cpl_index  [MAX_CTXS];

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic   [1:0] resp;
    bit           err;
    int           epoch;
    longint       when;
    epoch = reset_epoch;
    axil_write(addr, data, strb, resp, when);
    if (epoch != reset_epoch) return;
    err = model.write(addr, data, strb, when);
    if (resp !== (err ? RESP_SLVERR : RESP_OKAY))
      $fatal(1, "write %h: response %b, expected %b", addr, resp, err ? RESP_SLVERR : RESP_OKAY);
    checks++;
  endtask

  // Entries are reserved by grants and freed by write responses or by a
  // failed fetch.
  function automatic int entries_held(int c);
    return reserved[c] + cpl_pending[c].size();
  endfunction

  function automatic void update_cpl_wait();
    for (int c = 0; c < CTXS; c++) begin
      model.cpl_wait[c] = (cpl_pending[c].size() != 0) && !model.cq_has_space(c);
      model.busy[c]     = (entries_held(c) != 0);
    end
  endfunction

  task automatic reg_check(logic [15:0] addr);
    logic [31:0] data;
    logic [31:0] expected;
    logic [ 1:0] resp;
    bit          err;
    int          epoch;
    epoch = reset_epoch;
    axil_read(addr, data, resp);
    if (epoch != reset_epoch) return;
    update_cpl_wait();
    err = model.read(addr, expected);
    if (resp !== (err ? RESP_SLVERR : RESP_OKAY))
      $fatal(1, "read %h: response %b, expected %b", addr, resp, err ? RESP_SLVERR : RESP_OKAY);
    if (!err && data !== expected) $fatal(1, "read %h: %h, expected %h", addr, data, expected);
    if (err && data !== '0) $fatal(1, "read %h: SLVERR with data %h", addr, data);
    checks++;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
  endtask

  task automatic check_all_regs();
    for (int offset = 0; offset < 4 * NUM_GLOBAL_REGS; offset += 4) reg_check(16'(offset));
    for (int c = 0; c < CTXS; c++) begin
      for (int index = 0; index < NUM_CTX_REGS; index++) reg_check(ctx_addr(c, CTX_OFFSETS[index]));
    end
  endtask

  task automatic settle(int cycles = 4);
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Output monitors
  // ===========================================================================

  int abort_seen[MAX_CTXS];
  int reset_cycles = 0;
  int pool_resets_seen = 0;

  // pool counts are inputs here; they change now and then and are read back
  always @(negedge clk) begin
    if ($urandom_range(199) == 0) model.pool_free = 15'($urandom);
    if ($urandom_range(99) == 0) begin
      int c = $urandom_range(CTXS - 1);
      model.ctx_resv[c]  = 15'($urandom);
      model.ctx_drawn[c] = 15'($urandom);
    end
    pool_free = model.pool_free;
    for (int c = 0; c < CTXS; c++) begin
      ctx_resv[c]  = model.ctx_resv[c];
      ctx_drawn[c] = model.ctx_drawn[c];
    end
  end

  // Ready and valid are registers, so they may still be high at the first
  // edge of reset, and they must be low at every later one and at the first
  // edge after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && (axil_awready || axil_wready || axil_arready || axil_bvalid ||
                               axil_rvalid))
        $fatal(1, "AXI4-Lite ready or valid high in reset");
      if (reset_cycles > 1 && (rd_req_valid || wr_req_valid || wr_data_valid || desc_valid))
        $fatal(1, "memory or descriptor valid high in reset");
    end else begin
      if (reset_cycles > 0) begin
        if (axil_awready || axil_wready || axil_arready || axil_bvalid || axil_rvalid)
          $fatal(1, "AXI4-Lite ready or valid high in the first cycle after reset");
      end
      reset_cycles = 0;
      for (int c = 0; c < CTXS; c++) if (ctx_abort[c]) abort_seen[c]++;
      if (pool_reset) pool_resets_seen++;
    end
  end

  task automatic check_outputs();
    update_cpl_wait();
    for (int c = 0; c < CTXS; c++) begin
      logic [3:0] weight;
      bit         ready;
      weight = (model.weight[c] == 0) ? 4'd1 : model.weight[c];
      ready  = model.enable[c] && !model.fault[c] &&
          (model.sq_tail[c] != model.sq_head[c] + 16'(rd_outstanding(c))) && (entries_held(c) < 2);
      if (ctx_win[c].base !== model.win_base[c][63:12] || ctx_win[c].size !== model.win_size[c][63:12])
        $fatal(
            1,
            "context %0d: live window %h/%h, expected %h/%h",
            c,
            ctx_win[c].base,
            ctx_win[c].size,
            model.win_base[c][63:12],
            model.win_size[c][63:12]
        );
      if (ctx_weight[c] !== weight)
        $fatal(1, "context %0d: weight %0d, expected %0d", c, ctx_weight[c], weight);
      if (ctx_quota[c] !== model.quota[c]) $fatal(1, "context %0d: quota %h", c, ctx_quota[c]);
      if (irq[c] !== model.irq_line(c))
        $fatal(1, "context %0d: irq %b, expected %b", c, irq[c], model.irq_line(c));
      if (ctx_ready[c] !== ready)
        $fatal(1, "context %0d: ready %b, expected %b", c, ctx_ready[c], ready);
      if (abort_seen[c] != model.abort_count[c])
        $fatal(
            1, "context %0d: %0d abort pulses, expected %0d", c, abort_seen[c], model.abort_count[c]
        );
    end
    if (scratch_base !== model.scratch_base[63:12] || scratch_pages !== model.scratch_pages)
      $fatal(1, "scratch outputs %h %h", scratch_base, scratch_pages);
    if (pool_resets_seen != model.pool_resets)
      $fatal(1, "%0d pool resets, expected %0d", pool_resets_seen, model.pool_resets);
    checks++;
  endtask

  // a job tag of one of the build's plan slots
  function automatic job_tag_t random_tag();
    job_tag_t tag;
    tag      = job_tag_t'($urandom);
    tag.slot = slot_t'($urandom_range(SLOTS - 1));
    return tag;
  endfunction

  // ===========================================================================
  // Memory port model
  // ===========================================================================

  typedef struct {
    mem_req_t     req;
    longint       due;
    logic         err;
    bit           err_first;
    logic [511:0] data;
    bit           advance;
    int           ring_gen;
  } rd_job_t;

  typedef struct {
    mem_req_t            req;
    logic [AXI_DW-1:0]   data;
    logic [AXI_DW/8-1:0] strb;
    longint              due;
    logic                err;
  } wr_job_t;

  typedef struct {
    ring_idx_t    index;
    logic [511:0] data;
    logic         err;
    int           ctx;
  } desc_expect_t;

  rd_job_t      rd_jobs           [       $];
  mem_req_t     rd_log            [       $];
  desc_expect_t desc_expect       [       $];
  int           rd_beat = 0;
  int           rd_ready_pct = 70;
  int           wr_ready_pct = 70;
  int           lat_min = 2;
  int           lat_max = 30;
  int           rd_err_inject = 0;
  int           rd_err_first_inject = 0;
  bit           rd_last_hold = 0;
  int           wr_err_inject     [MAX_CTXS];
  bit           firewall = 0;
  bit           wr_req_hold = 0;
  bit           wr_resp_hold = 0;
  bit           wr_stale          [MAX_CTXS];
  bit           rd_stale          [MAX_CTXS];
  logic [63:0]  rd_stale_addr;
  job_tag_t     fetch_expect_tag  [MAX_CTXS];

  mem_req_t     wr_reqs           [       $];
  wr_job_t      wr_jobs           [       $];
  wr_job_t      wr_resp_job;
  int           wr_log_count = 0;

  function automatic bit refused(logic [63:0] addr, int bytes, int c);
    if (!firewall) return 0;
    return !(addr >= model.win_base[c] && addr + 64'(bytes) <= model.win_base[c] + model.win_size[c]);
  endfunction

  // Descriptor reads, checked against the ring state of the model. Returns 1
  // for a read that advances SQ_HEAD when its last beat returns.
  function automatic bit on_read_request(mem_req_t req);
    desc_expect_t        expect_entry;
    int                  c;
    logic         [63:0] addr;
    c = int'(req.ctx);
    if (c >= CTXS) $fatal(1, "read for context %0d", c);

    // a read checked before its ring was set up again goes to the old ring
    if (rd_stale[c]) begin
      if (req.addr !== rd_stale_addr)
        $fatal(1, "stale descriptor read at %h, expected %h", req.addr, rd_stale_addr);
      expect_entry.index = '0;
      expect_entry.data  = '0;
      expect_entry.ctx   = c;
      desc_expect.push_back(expect_entry);
      rd_stale[c] = 0;
      return 0;
    end
    if (model.fault[c]) $fatal(1, "descriptor read for faulted context %0d", c);
    if (model.sq_head[c] == model.sq_tail[c]) $fatal(1, "descriptor read of empty ring %0d", c);
    addr = model.sq_base[c] + 64'(64 * (int'(model.sq_head[c]) & ((1 << model.ring_log2[c]) - 1)));
    if (req.addr !== addr) $fatal(1, "descriptor read at %h, expected %h", req.addr, addr);
    if (req.len !== 8'(DESC_BEATS - 1)) $fatal(1, "descriptor read len %0d", req.len);
    if (!req.host || req.scratch) $fatal(1, "descriptor read flags");
    if (req.tag !== fetch_expect_tag[c]) $fatal(1, "descriptor read tag %h", req.tag);
    expect_entry.index = model.sq_head[c];
    expect_entry.data  = mem.read_block(addr);
    expect_entry.ctx   = c;
    desc_expect.push_back(expect_entry);
    return 1;
  endfunction

  // a read whose SQ_HEAD advance is still to come
  function automatic bit rd_outstanding(int c);
    foreach (rd_jobs[index]) begin
      if (int'(rd_jobs[index].req.ctx) == c && rd_jobs[index].advance &&
          rd_jobs[index].ring_gen == model.ring_gen[c])
        return 1;
    end
    return 0;
  endfunction

  always @(negedge clk) rd_req_ready = rst_n && ($urandom_range(99) < rd_ready_pct);

  // ring faults raised by the descriptor fetch
  int fetch_faults[MAX_CTXS];

  always @(posedge clk) begin
    for (int c = 0; c < CTXS; c++) if (rst_n && dut.fetch_fault[c]) fetch_faults[c]++;
  end

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      rd_job_t job;
      job.advance  = on_read_request(rd_req);
      job.ring_gen = model.ring_gen[int'(rd_req.ctx)];
      job.req      = rd_req;
      job.due      = cycle + longint'($urandom_range(lat_max, lat_min));
      job.err      = refused(rd_req.addr, 64, int'(rd_req.ctx));
      if (!job.err && rd_err_inject > 0) begin
        job.err = 1'b1;
        rd_err_inject--;
      end
      job.err_first = 1'b0;
      if (!job.err && rd_err_first_inject > 0) begin
        job.err_first = 1'b1;
        rd_err_first_inject--;
      end
      job.data = mem.read_block(rd_req.addr);
      desc_expect[$].err = job.err || job.err_first;
      rd_log.push_back(rd_req);
      rd_jobs.push_back(job);
    end
    if (rst_n && rd_valid) begin
      if (rd_last) begin
        rd_job_t job;
        int      c;
        job = rd_jobs.pop_front();
        c   = int'(job.req.ctx);
        if (job.advance && job.ring_gen == model.ring_gen[c]) model.sq_advance(c);
        rd_beat = 0;
      end else rd_beat++;
    end
  end

  // the head read has a beat due that is not held
  function automatic bit beat_due();
    if (rd_jobs.size() == 0 || rd_jobs[0].due > cycle) return 0;
    return !(rd_last_hold && rd_beat == int'(rd_jobs[0].req.len));
  endfunction

  // read beats come back in order, with random gaps
  always @(negedge clk) begin
    rd_valid = 1'b0;
    rd_last  = 1'b0;
    rd_err   = 1'b0;
    if (rst_n && beat_due() && $urandom_range(3) != 0) begin
      rd_valid = 1'b1;
      rd_err   = rd_jobs[0].err || (rd_jobs[0].err_first && rd_beat == 0);
      rd_data  = rd_err ? '0 : rd_jobs[0].data[rd_beat*AXI_DW+:AXI_DW];
      rd_last  = (rd_beat == int'(rd_jobs[0].req.len));
      rd_user  = rd_jobs[0].req.user;
    end
  end

  // completion writes, checked against the completion ring state of the model
  function automatic void on_write_data(wr_job_t job);
    int           c;
    int           slot;
    int           lane;
    logic [ 63:0] entry_addr;
    logic [255:0] entry;
    logic         phase;
    c = int'(job.req.ctx);
    if (c >= CTXS) $fatal(1, "write for context %0d", c);
    if (!job.req.host || job.req.scratch || job.req.len != 0) $fatal(1, "completion write flags");
    if (job.req.user[3:0] !== 4'(c)) $fatal(1, "completion write user %h", job.req.user);
    if (cpl_pending[c].size() == 0)
      $fatal(1, "completion write with nothing queued, context %0d", c);
    if (model.fault[c]) $fatal(1, "completion write for faulted context %0d", c);
    if (!model.cq_has_space(c)) $fatal(1, "completion write into a full ring, context %0d", c);
    if (wr_inflight[c]) $fatal(1, "second completion write in flight, context %0d", c);
    slot       = int'(model.cq_tail[c]) & ((1 << model.ring_log2[c]) - 1);
    entry_addr = model.cq_base[c] + 64'(32 * slot);
    phase      = !model.cq_tail[c][model.ring_log2[c]];
    entry      = cpl_entry(cpl_pending[c][0], phase, c);
    if (job.req.addr !== (entry_addr & ~64'(BEAT_BYTES - 1)))
      $fatal(1, "completion write at %h, expected entry at %h", job.req.addr, entry_addr);
    lane = int'(entry_addr[5:0]) / 32;
    if (BEAT_BYTES == 32) lane = 0;
    for (int part = 0; part < BEAT_BYTES / 32; part++) begin
      if (job.strb[32*part+:32] !== ((part == lane) ? 32'hFFFF_FFFF : 32'h0))
        $fatal(1, "completion write strobes %h", job.strb);
    end
    if (job.data[256*lane+:256] !== entry)
      $fatal(1, "completion entry %h, expected %h", job.data[256*lane+:256], entry);
    wr_inflight[c] = 1;
  endfunction

  function automatic void on_write_resp(wr_job_t job);
    int c;
    c = int'(job.req.ctx);
    wr_inflight[c] = 0;
    if (wr_stale[c]) begin
      wr_stale[c] = 0;
      void'(cpl_pending[c].pop_front());
      cpl_stale[c]++;
    end else if (job.err) begin
      model.raise_fault(c, cycle);
      cpl_faults[c]++;
      void'(cpl_pending[c].pop_front());
    end else begin
      model.cpl_done(c, cpl_pending[c][0].status != ST_OK, cycle);
      void'(cpl_pending[c].pop_front());
      cpl_written[c]++;
    end
  endfunction

  always @(negedge clk) begin
    int due[$];
    due.delete();
    wr_req_ready  = rst_n && !wr_req_hold && ($urandom_range(99) < wr_ready_pct);
    wr_data_ready = rst_n && ($urandom_range(99) < wr_ready_pct);
    wr_resp_valid = 1'b0;
    wr_resp_err   = 1'b0;
    if (rst_n && !wr_resp_hold && wr_jobs.size() != 0 && $urandom_range(2) != 0) begin
      foreach (wr_jobs[index]) if (wr_jobs[index].due <= cycle) due.push_back(index);
      if (due.size() != 0) begin
        int pick;
        pick        = due[$urandom_range(due.size()-1)];
        wr_resp_job = wr_jobs[pick];
        wr_jobs.delete(pick);
        wr_resp_valid = 1'b1;
        wr_resp_err   = wr_resp_job.err;
        wr_resp_user  = wr_resp_job.req.user;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready) wr_reqs.push_back(wr_req);
    if (rst_n && wr_data_valid && wr_data_ready) begin
      wr_job_t job;
      int      c;
      if (wr_reqs.size() == 0) $fatal(1, "write data before its request");
      job.req  = wr_reqs.pop_front();
      job.data = wr_data;
      job.strb = wr_strb;
      job.due  = cycle + longint'($urandom_range(lat_max, lat_min));
      c        = int'(job.req.ctx);
      on_write_data(job);
      job.err = refused(job.req.addr, BEAT_BYTES, c);
      if (!job.err && wr_err_inject[c] > 0) begin
        job.err = 1'b1;
        wr_err_inject[c]--;
      end
      if (!job.err) begin
        for (int index = 0; index < BEAT_BYTES; index++)
        if (job.strb[index]) mem.write_byte(job.req.addr + 64'(index), job.data[8*index+:8]);
      end
      wr_log_count++;
      wr_jobs.push_back(job);
    end
    if (rst_n && wr_resp_valid) on_write_resp(wr_resp_job);
  end

  // ===========================================================================
  // Scheduler and job end models
  // ===========================================================================

  typedef struct {
    ctx_t         ctx;
    job_tag_t     tag;
    logic [511:0] data;
    ring_idx_t    index;
    logic         err;
  } desc_rec_t;

  desc_rec_t desc_queue[$];

  always @(posedge clk) begin
    if (rst_n && desc_valid) begin
      desc_queue.push_back('{ctx: desc_ctx, tag: desc_tag, data: desc_data, index: desc_index,
                           err: desc_err});
    end
  end

  // a scheduler grant, which reserves a completion entry of the context
  task automatic grant(int c);
    if (entries_held(c) >= 2) $fatal(1, "context %0d: grant with both entries held", c);
    @(negedge clk);
    grant_valid = 1'b1;
    grant_ctx   = ctx_t'(c);
    @(posedge clk);
    if (rst_n) reserved[c]++;
    @(negedge clk);
    grant_valid = 1'b0;
    grant_ctx   = ctx_t'($urandom);
  endtask

  task automatic fetch(input int c, input job_tag_t tag, output desc_rec_t rec, output bit lost);
    int epoch;
    epoch = reset_epoch;
    lost  = 1;
    @(negedge clk);
    fetch_valid         = 1'b1;
    fetch_ctx           = ctx_t'(c);
    fetch_tag           = tag;
    fetch_expect_tag[c] = tag;
    @(posedge clk);
    while (!fetch_ready && reset_epoch == epoch) @(posedge clk);
    @(negedge clk);
    fetch_valid = 1'b0;
    fetch_ctx   = ctx_t'($urandom);
    while (desc_queue.size() == 0 && reset_epoch == epoch) @(posedge clk);
    if (reset_epoch != epoch) return;
    rec  = desc_queue.pop_front();
    lost = 0;
  endtask

  int fetches = 0;

  // A fetch that is to fail is granted first, so the entry it gives back was
  // reserved. Fetches that succeed run without a grant unless asked.
  task automatic fetch_check(int c, bit expect_read, bit expect_err, bit granted = 0);
    desc_rec_t    rec;
    desc_expect_t expect_entry;
    job_tag_t     tag;
    int           reads;
    bit           lost;
    reads = rd_log.size();
    tag   = random_tag();
    if (expect_err && !granted) grant(c);
    fetch(c, tag, rec, lost);
    if (lost) return;
    if (rec.err) reserved[c]--;
    if (int'(rec.ctx) != c || rec.tag !== tag)
      $fatal(1, "descriptor of %0d/%h for %0d/%h", rec.ctx, rec.tag, c, tag);
    if (expect_read) begin
      if (rd_log.size() != reads + 1 || desc_expect.size() == 0)
        $fatal(1, "context %0d: descriptor not read", c);
      expect_entry = desc_expect.pop_front();
      if (rec.index !== expect_entry.index)
        $fatal(1, "descriptor index %0d, expected %0d", rec.index, expect_entry.index);
      if (rec.err !== expect_entry.err)
        $fatal(1, "descriptor error %b, expected %b", rec.err, expect_entry.err);
      if (!rec.err && rec.data !== expect_entry.data)
        $fatal(1, "context %0d: descriptor data differs", c);
      if (rec.err) model.raise_fault(c, cycle - 1);
    end else begin
      if (rd_log.size() != reads)
        $fatal(1, "context %0d: descriptor read for an empty or faulted ring", c);
      if (!rec.err) $fatal(1, "context %0d: descriptor without a read", c);
    end
    if (rec.err !== expect_err) $fatal(1, "context %0d: descriptor error %b", c, rec.err);
    fetches++;
  endtask

  // One completion into an entry the job's grant reserved. The entry is
  // reserved here first unless the test granted the job itself.
  task automatic push_cpl(cpl_t cpl, bit granted = 0);
    int epoch;
    int c;
    epoch = reset_epoch;
    c     = int'(cpl.ctx);
    if (!granted) grant(c);
    @(negedge clk);
    cpl_valid = 1'b1;
    cpl_in    = cpl;
    @(posedge clk);
    if (!cpl_ready && rst_n) $fatal(1, "context %0d: completion refused in a reserved entry", c);
    if (reset_epoch == epoch) begin
      reserved[c]--;
      cpl_pending[c].push_back(cpl);
    end
    @(negedge clk);
    cpl_valid = 1'b0;
    cpl_in    = cpl_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  function automatic cpl_t random_cpl(int c, bit allow_error);
    cpl_t cpl;
    cpl.ctx = ctx_t'(c);
    cpl.cookie = $urandom;
    cpl.status = (allow_error && $urandom_range(3) == 0) ? status_e'($urandom_range(10, 1)) : ST_OK;
    cpl.rows = {$urandom, $urandom};
    cpl.index = ring_idx_t'(cpl_index[c]);
    cpl_index[c]++;
    return cpl;
  endfunction

  task automatic wait_cpl_drained(int c, int limit = 5000);
    int waited;
    waited = 0;
    while ((cpl_pending[c].size() != 0 || wr_inflight[c]) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) $fatal(1, "context %0d: completions not written", c);
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The memory behind the port is reset with the unit, so every pending
  // request and response is dropped here too.
  task automatic reset_begin();
    rst_n = 1'b0;
    reset_epoch++;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    aw_wait = -1;
    w_wait = -1;
    ar_wait = -1;
    aw_taken = 0;
    w_taken = 0;
    ar_taken = 0;
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    axil_arvalid = 1'b0;
    b_count = 0;
    r_count = 0;
    wr_tickets = 0;
    rd_tickets = 0;
    b_resp.delete();
    r_resp.delete();
    r_data.delete();
    rd_jobs.delete();
    rd_beat = 0;
    rd_last_hold = 0;
    desc_expect.delete();
    wr_reqs.delete();
    wr_jobs.delete();
    rd_valid = 1'b0;
    wr_resp_valid = 1'b0;
    fetch_valid = 1'b0;
    cpl_valid = 1'b0;
    desc_queue.delete();
    model.reset();
    for (int c = 0; c < MAX_CTXS; c++) begin
      cpl_pending[c].delete();
      reserved[c]      = 0;
      wr_inflight[c]   = 0;
      wr_stale[c]      = 0;
      rd_stale[c]      = 0;
      abort_seen[c]    = 0;
      pool_resets_seen = 0;
      wr_err_inject[c] = 0;
    end
    rd_err_inject = 0;
    rd_err_first_inject = 0;
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    reset_begin();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Ring set-up tasks
  // ===========================================================================

  task automatic write_u64(logic [15:0] lo_addr, logic [63:0] value);
    reg_write(lo_addr, value[31:0]);
    reg_write(lo_addr + 16'd4, value[63:32]);
  endtask

  task automatic open_window(int c);
    reg_write(ctx_addr(c, CREG_WIN_BASE_LO), 32'h0);
    reg_write(ctx_addr(c, CREG_WIN_BASE_HI), 32'h0);
    reg_write(ctx_addr(c, CREG_WIN_SIZE_LO), 32'h0);
    reg_write(ctx_addr(c, CREG_WIN_SIZE_HI), 32'h8000_0000);
  endtask

  function automatic logic [63:0] sq_region(int c);
    return 64'h0000_0001_0000_0000 + 64'(c) * 64'h0010_0000;
  endfunction

  function automatic logic [63:0] cq_region(int c);
    return 64'h0000_0002_0000_0000 + 64'(c) * 64'h0010_0000;
  endfunction

  task automatic setup_ring(int c, int log2, bit enable);
    logic [63:0] sq_base;
    logic [63:0] cq_base;
    sq_base = sq_region(c) + 64'(64 * $urandom_range(255));
    cq_base = cq_region(c) + 64'(32 * $urandom_range(255));
    reg_write(ctx_addr(c, CREG_CTRL), 32'h0);
    write_u64(ctx_addr(c, CREG_SQ_BASE_LO), sq_base);
    write_u64(ctx_addr(c, CREG_CQ_BASE_LO), cq_base);
    reg_write(ctx_addr(c, CREG_RING_LOG2), 32'(log2));
    open_window(c);
    if (enable) reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
  endtask

  // descriptors the host placed in each ring, by free-running index
  logic [511:0] ring_desc[MAX_CTXS][int];

  task automatic produce(int c, int count);
    logic [15:0] tail;
    tail = model.sq_tail[c];
    for (int index = 0; index < count; index++) begin
      logic [511:0] block;
      logic [ 63:0] addr;
      for (int word = 0; word < 16; word++) block[32*word+:32] = $urandom;
      addr = model.sq_base[c] + 64'(64 * (int'(tail) & ((1 << model.ring_log2[c]) - 1)));
      mem.write_block(addr, block);
      ring_desc[c][int'(tail)] = block;
      tail++;
    end
    reg_write(ctx_addr(c, CREG_SQ_TAIL), {16'd0, tail});
  endtask

  function automatic int ring_free(int c);
    logic [15:0] used;
    used = model.sq_tail[c] - model.sq_head[c];
    return (1 << model.ring_log2[c]) - int'(used);
  endfunction

  // ===========================================================================
  // Tests: registers
  // ===========================================================================

  task automatic test_reset_values();
    check_all_regs();
    check_outputs();
    for (int c = 0; c < CTXS; c++) begin
      if (ctx_win[c] !== '0) $fatal(1, "context %0d: live window not empty after reset", c);
      if (ctx_weight[c] !== 4'd1)
        $fatal(1, "context %0d: weight %0d after reset", c, ctx_weight[c]);
    end
  endtask

  function automatic logic [31:0] random_value(int c, logic [7:0] offset);
    case (offset)
      CREG_CTRL: begin
        if ($urandom_range(6) == 0) return 32'h2 | 32'($urandom_range(1));
        return 32'($urandom_range(1)) | ($urandom & 32'hFFFF_FFFC);
      end
      CREG_SQ_TAIL:
      return {16'($urandom), model.sq_head[c] + 16'($urandom_range((1 << model.ring_log2[c]) + 1))};
      CREG_RING_LOG2: return $urandom_range(1) ? 32'($urandom_range(15)) : $urandom;
      default: return $urandom;
    endcase
  endfunction

  task automatic test_reg_access(int iterations);
    for (int iter = 0; iter < iterations; iter++) begin
      int          c;
      logic [15:0] addr;
      logic [31:0] data;
      logic [ 3:0] strb;
      c    = $urandom_range(CTXS - 1);
      strb = $urandom_range(1) ? 4'hF : 4'($urandom);
      if ($urandom_range(9) == 0) begin
        addr = 16'(4 * $urandom_range(NUM_GLOBAL_REGS - 1));
        data = $urandom;
      end else begin
        logic [7:0] offset;
        offset = CTX_OFFSETS[$urandom_range(NUM_CTX_REGS-1)];
        addr   = ctx_addr(c, offset);
        data   = random_value(c, offset);
      end
      reg_write(addr, data, strb);
      reg_check(addr);
      if ($urandom_range(3) == 0)
        reg_check(ctx_addr($urandom_range(CTXS - 1), CTX_OFFSETS[$urandom_range(NUM_CTX_REGS-1)]));

      // engine status inputs
      if (iter % 16 == 0) begin
        @(negedge clk);
        slot_active = ($urandom_range(2) == 0) ? SLOTS'($urandom) : '0;
        slot_shadow = ($urandom_range(2) == 0) ? SLOTS'($urandom) : '0;
        model.slot_active = 4'(slot_active);
        model.slot_shadow = 4'(slot_shadow);
        // disable everything now and then so the scratch registers open
        if ($urandom_range(3) == 0) begin
          for (int k = 0; k < CTXS; k++) reg_write(ctx_addr(k, CREG_CTRL), 32'h0);
        end
      end
      if (iter % 32 == 0) begin
        settle();
        check_outputs();
      end
    end
    settle();
    check_outputs();
    check_all_regs();
  endtask

  task automatic test_holes();
    logic [15:0] addr;
    // global holes
    for (int offset = 4 * NUM_GLOBAL_REGS; offset < 16'h1000; offset += 4) begin
      if (offset < 'h100 || $urandom_range(7) == 0) begin
        reg_write(16'(offset), $urandom, 4'hF);
        reg_check(16'(offset));
      end
    end
    // per-context holes
    for (int c = 0; c < CTXS; c++) begin
      reg_write(ctx_addr(c, 8'h3C), $urandom);
      reg_check(ctx_addr(c, 8'h3C));
      for (int offset = 'h50; offset < 'h100; offset += 4) begin
        if (c < 2 || $urandom_range(5) == 0) begin
          reg_write(ctx_addr(c, 8'(offset)), $urandom, 4'($urandom));
          reg_check(ctx_addr(c, 8'(offset)));
        end
      end
    end
    // contexts past the last one, and everything above the context region
    for (int iter = 0; iter < 400; iter++) begin
      if (CTXS < 16 && iter % 2 == 0)
        addr = ctx_addr($urandom_range(15, CTXS), 8'(4 * $urandom_range(63)));
      else addr = 16'($urandom_range(16'hFFFF, 16'h2000)) & 16'hFFFC;
      reg_write(addr, $urandom, 4'hF);
      reg_check(addr);
    end
    // unaligned byte addresses decode by word
    reg_write(ctx_addr(0, CREG_QUOTA) | 16'd2, 32'h0000_1234);
    reg_check(ctx_addr(0, CREG_QUOTA) | 16'd1);
    check_all_regs();
    check_outputs();
  endtask

  task automatic test_wstrb();
    logic [7:0] offsets[6] = '{
        CREG_QUOTA,
        CREG_SQ_BASE_LO,
        CREG_CQ_BASE_HI,
        CREG_WIN_BASE_HI,
        CREG_CQ_HEAD,
        CREG_IRQ_ENABLE
    };
    for (int c = 0; c < CTXS; c += (CTXS > 4 ? 5 : 1)) begin
      foreach (offsets[index]) begin
        for (int strb = 0; strb < 16; strb++) begin
          reg_write(ctx_addr(c, offsets[index]), $urandom, 4'(strb));
          reg_check(ctx_addr(c, offsets[index]));
        end
      end
      // the live window moves on a SIZE_HI write whatever its strobes
      reg_write(ctx_addr(c, CREG_WIN_SIZE_LO), $urandom);
      reg_write(ctx_addr(c, CREG_WIN_SIZE_HI), $urandom, 4'h0);
      settle(2);
      check_outputs();
    end
    for (int strb = 0; strb < 16; strb++) begin
      reg_write(REG_SCRATCH_HI, $urandom, 4'(strb));
      reg_check(REG_SCRATCH_HI);
      reg_write(REG_SCRATCH_LO, $urandom, 4'(strb));
      reg_check(REG_SCRATCH_LO);
    end
    // CTRL without byte 0 does nothing
    reg_write(ctx_addr(1, CREG_CTRL), 32'h3, 4'hE);
    reg_check(ctx_addr(1, CREG_CTRL));
    settle();
    check_outputs();
  endtask

  task automatic test_back_to_back();
    int            wr_first;
    int            rd_first;
    int            count;
    logic   [15:0] wr_addr  [$];
    logic   [31:0] wr_value [$];
    logic   [15:0] rd_addr  [$];
    logic   [31:0] expected;
    logic   [31:0] data;
    logic   [ 1:0] resp;
    int            epoch;
    longint        when;
    count = 48;
    epoch = reset_epoch;
    for (int c = 0; c < CTXS; c++) reg_write(ctx_addr(c, CREG_WEIGHT), 32'($urandom_range(15)));
    for (int round = 0; round < 4; round++) begin
      // no gaps and no backpressure on the first rounds, random stalls on the others
      aw_delay_max = (round < 2) ? 0 : 2;
      w_delay_max  = (round < 2) ? 0 : 3;
      ar_delay_max = (round < 2) ? 0 : 1;
      bready_pct   = (round < 2) ? 100 : 60;
      rready_pct   = (round < 2) ? 100 : 60;
      settle();
      wr_addr.delete();
      wr_value.delete();
      rd_addr.delete();
      aw_fire_log.delete();
      w_fire_log.delete();
      ar_fire_log.delete();
      wr_first = wr_tickets;
      rd_first = rd_tickets;
      for (int index = 0; index < count; index++) begin
        wr_addr.push_back(ctx_addr(index % CTXS, CREG_QUOTA));
        wr_value.push_back($urandom);
        rd_addr.push_back((index % 3 == 0) ? 16'(4 * (index % 4)) : ctx_addr(
                          $urandom_range(CTXS - 1), CREG_WEIGHT));
      end
      // reads and writes of disjoint registers start in the same cycle
      @(negedge clk);
      for (int index = 0; index < count; index++) begin
        void'(axil_write_nb(wr_addr[index], wr_value[index], 4'hF));
        void'(axil_read_nb(rd_addr[index]));
      end
      for (int index = 0; index < count; index++) begin
        wait_b(wr_first + index, epoch, resp, when);
        if (resp !== RESP_OKAY) $fatal(1, "back-to-back write %0d: response %b", index, resp);
        void'(model.write(wr_addr[index], wr_value[index], 4'hF));
        wait_r(rd_first + index, epoch, data, resp);
        void'(model.read(rd_addr[index], expected));
        if (resp !== RESP_OKAY || data !== expected)
          $fatal(1, "back-to-back read %0d: %h, expected %h", index, data, expected);
      end
      if (round < 2) begin
        if (aw_fire_log[count-1] - aw_fire_log[0] != longint'(count - 1))
          $fatal(
              1,
              "AW took %0d cycles for %0d writes",
              aw_fire_log[count-1] - aw_fire_log[0] + 1,
              count
          );
        if (w_fire_log[count-1] - w_fire_log[0] != longint'(count - 1))
          $fatal(
              1, "W took %0d cycles for %0d writes", w_fire_log[count-1] - w_fire_log[0] + 1, count
          );
        if (ar_fire_log[count-1] - ar_fire_log[0] != longint'(count - 1))
          $fatal(
              1,
              "AR took %0d cycles for %0d reads",
              ar_fire_log[count-1] - ar_fire_log[0] + 1,
              count
          );
      end
      for (int c = 0; c < CTXS; c++) reg_check(ctx_addr(c, CREG_QUOTA));
    end
    check_outputs();
  endtask

  // A read and a write of one register accepted together on idle channels:
  // the read returns the value from before the write.
  task automatic test_simultaneous();
    logic [7:0] offsets[4] = '{CREG_QUOTA, CREG_WEIGHT, CREG_WIN_BASE_LO, CREG_CQ_HEAD};
    bready_pct = 100;
    rready_pct = 100;
    for (int iter = 0; iter < 60; iter++) begin
      int            c;
      int            wr_ticket;
      int            rd_ticket;
      logic   [15:0] addr;
      logic   [31:0] value;
      logic   [31:0] old;
      logic   [31:0] data;
      logic   [ 1:0] resp;
      longint        when;
      c     = $urandom_range(CTXS - 1);
      addr  = ctx_addr(c, offsets[$urandom_range(3)]);
      value = $urandom;
      void'(model.read(addr, old));
      settle(3);
      bfm_manual = 1;
      @(negedge clk);
      axil_awvalid = 1'b1;
      axil_awaddr  = addr;
      axil_wvalid  = 1'b1;
      axil_wdata   = value;
      axil_wstrb   = 4'hF;
      axil_arvalid = 1'b1;
      axil_araddr  = addr;
      wr_ticket    = wr_tickets++;
      rd_ticket    = rd_tickets++;
      @(posedge clk);
      if (!axil_awready || !axil_wready || !axil_arready) $fatal(1, "idle channels not ready");
      @(negedge clk);
      axil_awvalid = 1'b0;
      axil_wvalid  = 1'b0;
      axil_arvalid = 1'b0;
      aw_taken     = 0;
      w_taken      = 0;
      ar_taken     = 0;
      bfm_manual   = 0;
      wait_b(wr_ticket, reset_epoch, resp, when);
      if (resp !== RESP_OKAY) $fatal(1, "simultaneous write response %b", resp);
      wait_r(rd_ticket, reset_epoch, data, resp);
      if (resp !== RESP_OKAY || data !== old)
        $fatal(1, "simultaneous read %h, expected old value %h", data, old);
      void'(model.write(addr, value, 4'hF));
      reg_check(addr);
    end
    check_outputs();
  endtask

  // Every cycle stands for a grant: the live window is always one whole
  // window, the old one or the one the pending SIZE_HI write makes.
  bit          win_check_on = 0;
  bit          win_pending      [MAX_CTXS];
  logic [63:0] win_new_base     [MAX_CTXS];
  logic [63:0] win_new_size     [MAX_CTXS];
  int          win_samples = 0;

  always @(posedge clk) begin
    if (rst_n && win_check_on) begin
      for (int c = 0; c < CTXS; c++) begin
        bit is_old;
        bit is_new;
        is_old = (ctx_win[c].base == model.win_base[c][63:12]) && (ctx_win[c].size == model.win_size[c][63:12]);
        is_new = win_pending[c] && (ctx_win[c].base == win_new_base[c][63:12]) &&
            (ctx_win[c].size == win_new_size[c][63:12]);
        if (!is_old && !is_new)
          $fatal(
              1, "context %0d: grant would copy window %h/%h", c, ctx_win[c].base, ctx_win[c].size
          );
        win_samples++;
      end
    end
  end

  task automatic test_window();
    win_check_on = 1;
    for (int iter = 0; iter < 600; iter++) begin
      int          c;
      int          word;
      logic [31:0] data;
      logic [ 3:0] strb;
      c    = $urandom_range(CTXS - 1);
      word = $urandom_range(3);
      data = $urandom;
      strb = $urandom_range(1) ? 4'hF : 4'($urandom);
      if (word == 3) begin
        model.preview_window(c, data, strb, win_new_base[c], win_new_size[c]);
        win_pending[c] = 1;
      end
      reg_write(ctx_addr(c, 8'(CREG_WIN_BASE_LO + 4 * word)), data, strb);
      win_pending[c] = 0;
      if ($urandom_range(3) == 0)
        reg_check(ctx_addr(c, 8'(CREG_WIN_BASE_LO + 4 * $urandom_range(3))));
      if ($urandom_range(1) == 0) settle($urandom_range(3));
    end
    settle();
    win_check_on = 0;
    check_outputs();
    check_all_regs();
  endtask

  task automatic test_scratch();
    reg_write(REG_SCRATCH_LO, 32'hABCD_E123);
    reg_write(REG_SCRATCH_HI, 32'h0000_0012);
    reg_write(REG_SCRATCH_PAGES, 32'h0000_4000);
    check_outputs();
    if (scratch_base !== 52'h00000_0012_ABCDE) $fatal(1, "scratch base %h", scratch_base);
    // a context is enabled
    reg_write(ctx_addr(CTXS - 1, CREG_CTRL), 32'h1);
    reg_write(REG_SCRATCH_PAGES, 32'h0000_0100);
    reg_check(REG_SCRATCH_PAGES);
    reg_write(ctx_addr(CTXS - 1, CREG_CTRL), 32'h0);
    // a slot holds a job
    for (int s = 0; s < SLOTS; s++) begin
      for (int shadow = 0; shadow < 2; shadow++) begin
        @(negedge clk);
        slot_active = shadow ? '0 : SLOTS'(1 << s);
        slot_shadow = shadow ? SLOTS'(1 << s) : '0;
        model.slot_active = 4'(slot_active);
        model.slot_shadow = 4'(slot_shadow);
        reg_write(REG_SCRATCH_LO, $urandom);
        reg_check(REG_SCRATCH_LO);
        reg_check(REG_SLOT_STATUS);
      end
    end
    @(negedge clk);
    slot_active = '0;
    slot_shadow = '0;
    model.slot_active = '0;
    model.slot_shadow = '0;
    reg_write(REG_SCRATCH_PAGES, 32'h0000_0200);
    reg_check(REG_SCRATCH_PAGES);
    settle();
    check_outputs();
  endtask

  task automatic test_abort();
    for (int c = 0; c < CTXS; c++) reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    for (int iter = 0; iter < 40; iter++) begin
      int c;
      c = $urandom_range(CTXS - 1);
      case ($urandom_range(
          3
      ))
        0: reg_write(ctx_addr(c, CREG_CTRL), 32'h2);
        1: reg_write(ctx_addr(c, CREG_CTRL), 32'h3);
        2: reg_write(ctx_addr(c, CREG_CTRL), 32'h2, 4'hE);
        default: reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
      endcase
      reg_check(ctx_addr(c, CREG_CTRL));
      settle(2);
      check_outputs();
    end
  endtask

  // ===========================================================================
  // Tests: rings
  // ===========================================================================

  task automatic test_fetch();
    int active;
    int target;
    int log2[MAX_CTXS];
    active = (CTXS < 5) ? CTXS : 5;
    target = 240;
    for (int c = 0; c < active; c++) begin
      log2[c] = $urandom_range(3);
      setup_ring(c, log2[c], 1);
    end
    while (fetches < target) begin
      int ready[$];
      // host fills rings
      for (int c = 0; c < active; c++) begin
        if ($urandom_range(2) == 0 && ring_free(c) > 0) produce(c, $urandom_range(ring_free(c), 1));
      end
      settle(2);
      for (int c = 0; c < CTXS; c++) if (ctx_ready[c]) ready.push_back(c);
      if (ready.size() != 0) fetch_check(ready[$urandom_range(ready.size()-1)], 1, 0);
      if (fetches % 40 == 0) begin
        settle();
        check_outputs();
      end
    end

    // drain, then ask for an empty ring
    for (int c = 0; c < active; c++) begin
      while (model.sq_head[c] != model.sq_tail[c]) fetch_check(c, 1, 0);
    end
    settle();
    check_outputs();
    fetch_check(0, 0, 1);
    settle();
    check_outputs();
    check_all_regs();
    for (int c = 0; c < active; c++) begin
      if (model.sq_head[c] < 16'(1 << log2[c]) + 1 && c < 2)
        $fatal(1, "context %0d: ring did not wrap", c);
    end
  endtask

  task automatic test_cpl();
    int active;
    int total;
    bit stop;
    active = (CTXS < 6) ? CTXS : 6;
    total = 300;
    bready_pct = 100;
    for (int c = 0; c < active; c++) begin
      setup_ring(c, $urandom_range(3, 1), 1);
      reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'($urandom_range(7)));
    end
    stop = 0;
    fork
      begin
        for (int index = 0; index < total; index++) begin
          int c;
          c = $urandom_range(active - 1);
          while (entries_held(c) >= 2) @(posedge clk);
          push_cpl(random_cpl(c, 1));
          repeat ($urandom_range(6)) @(posedge clk);
        end
        for (int c = 0; c < active; c++) wait_cpl_drained(c, 20000);
        stop = 1;
      end
      begin
        // the host consumes entries at its own pace
        while (!stop) begin
          int c;
          c = $urandom_range(active - 1);
          if (model.cq_tail[c] != model.cq_head[c] && $urandom_range(2) == 0)
            reg_write(ctx_addr(c, CREG_CQ_HEAD), {16'd0, model.cq_tail[c] - 16'($urandom_range(1))
                      });
          else settle($urandom_range(20));
        end
      end
    join
    settle();
    check_outputs();
    check_all_regs();

    // ring full on context 0 while context 1 keeps writing
    setup_ring(0, 1, 1);
    setup_ring(1, 1, 1);
    produce(0, 1);
    push_cpl(random_cpl(0, 0));
    push_cpl(random_cpl(0, 0));
    wait_cpl_drained(0);
    push_cpl(random_cpl(0, 0));
    settle(100);
    if (cpl_pending[0].size() != 1) $fatal(1, "completion written into a full ring");
    reg_check(ctx_addr(0, CREG_STATUS));
    check_outputs();
    if (!ctx_ready[0]) $fatal(1, "context with one waiting completion and a free entry not ready");

    // the second entry fills too, and the context stops
    push_cpl(random_cpl(0, 0));
    settle(20);
    if (ctx_ready[0]) $fatal(1, "context with both entries held is ready");
    reg_check(ctx_addr(0, CREG_STATUS));
    check_outputs();
    for (int index = 0; index < 6; index++) begin
      push_cpl(random_cpl(1, 1));
      wait_cpl_drained(1);
      reg_write(ctx_addr(1, CREG_CQ_HEAD), {16'd0, model.cq_tail[1]});
    end
    if (cpl_pending[0].size() != 2) $fatal(1, "context 0 completion moved without ring space");
    reg_write(ctx_addr(0, CREG_CQ_HEAD), 32'd2);
    wait_cpl_drained(0);
    reg_check(ctx_addr(0, CREG_STATUS));
    reg_check(ctx_addr(0, CREG_CQ_TAIL));
    settle();
    check_outputs();
    for (int c = 0; c < CTXS; c++) checks += cpl_written[c];
  endtask

  // Entries are reserved at the grant, before any completion exists, and a
  // context with both held is not ready. A failed fetch gives its entry back,
  // a failed completion write frees its entry, and a completion that waits
  // for ring space keeps its entry across a fault until the host makes room.
  task automatic test_pending();
    int c;
    c          = (CTXS > 3) ? 3 : 1;
    bready_pct = 100;
    setup_ring(c, 1, 1);
    setup_ring(0, 2, 1);
    produce(c, 2);
    settle();
    check_outputs();

    // two grants hold both entries with no completion yet
    grant(c);
    settle(2);
    if (!ctx_ready[c]) $fatal(1, "context not ready with one entry free");
    reg_check(ctx_addr(c, CREG_STATUS));
    grant(c);
    settle(2);
    if (ctx_ready[c]) $fatal(1, "context ready with both entries reserved");
    reg_check(ctx_addr(c, CREG_STATUS));
    check_outputs();

    // the first job ends and is written, which frees one entry
    push_cpl(random_cpl(c, 1), 1);
    wait_cpl_drained(c);
    settle(2);
    if (!ctx_ready[c]) $fatal(1, "entry not freed by the write response");
    check_outputs();

    // the ring fills: the second job's completion is written, a third job's
    // waits for space and a fourth grant takes the last entry
    grant(c);
    push_cpl(random_cpl(c, 1), 1);
    wait_cpl_drained(c);
    push_cpl(random_cpl(c, 1), 1);
    settle(50);
    if (cpl_pending[c].size() != 1) $fatal(1, "completion written into a full ring");
    if (!ctx_ready[c]) $fatal(1, "context not ready with a waiting completion and a free entry");
    reg_check(ctx_addr(c, CREG_STATUS));
    grant(c);
    settle(2);
    if (ctx_ready[c]) $fatal(1, "context ready with both entries held");

    // the fourth job's descriptor read fails: its entry comes back, the
    // waiting completion stays put
    rd_err_inject = 1;
    fetch_check(c, 1, 1, 1);
    settle(20);
    if (entries_held(c) != 1 || cpl_pending[c].size() != 1)
      $fatal(1, "failed fetch left %0d entries", entries_held(c));
    check_outputs();
    reg_check(ctx_addr(c, CREG_STATUS));

    // faulted, the waiting completion is not written even with room
    reg_write(ctx_addr(c, CREG_CQ_HEAD), {16'd0, model.cq_tail[c]});
    settle(50);
    if (cpl_pending[c].size() != 1) $fatal(1, "completion written while faulted");
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    wait_cpl_drained(c);
    settle(4);
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_check(ctx_addr(c, CREG_CQ_TAIL));
    check_outputs();

    // an error on a completion write frees its entry with the fault
    reg_write(ctx_addr(c, CREG_CQ_HEAD), {16'd0, model.cq_tail[c]});
    wr_err_inject[c] = 1;
    push_cpl(random_cpl(c, 1));
    while (cpl_faults[c] == 0) @(posedge clk);
    settle(4);
    if (entries_held(c) != 0) $fatal(1, "failed completion write kept its entry");
    reg_check(ctx_addr(c, CREG_STATUS));
    check_outputs();

    // context 0 ran beside all of it
    for (int index = 0; index < 3; index++) begin
      while (entries_held(0) >= 2) @(posedge clk);
      push_cpl(random_cpl(0, 1));
    end
    wait_cpl_drained(0);
    settle();
    check_outputs();
    check_all_regs();
  endtask

  task automatic test_fault_desc();
    int c;
    int other;
    c     = (CTXS > 2) ? 2 : 1;
    other = 0;
    setup_ring(c, 2, 1);
    setup_ring(other, 2, 1);
    reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'h4);
    produce(c, 3);
    produce(other, 2);
    fetch_check(c, 1, 0);

    // error response on the descriptor read
    rd_err_inject = 1;
    fetch_check(c, 1, 1);
    settle();
    check_outputs();
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_check(ctx_addr(c, CREG_CTRL));
    reg_check(ctx_addr(c, CREG_IRQ_STATUS));
    reg_check(ctx_addr(c, CREG_SQ_HEAD));
    reg_check(REG_IRQ_SUMMARY);
    if (!irq[c]) $fatal(1, "fault interrupt not raised");

    // a faulted ring is not read again, other contexts go on
    fetch_check(c, 0, 1);
    fetch_check(other, 1, 0);
    reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    settle();
    check_outputs();
    reg_check(ctx_addr(c, CREG_STATUS));
    fetch_check(c, 1, 0);
    reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'h4);

    // window refusal: the ring lies outside the live window
    firewall = 1;
    reg_write(ctx_addr(c, CREG_WIN_BASE_HI), 32'h0000_0003);
    reg_write(ctx_addr(c, CREG_WIN_SIZE_HI), 32'h0000_0001);
    produce(c, 1);
    fetch_check(c, 1, 1);
    fetch_check(other, 1, 0);
    settle();
    check_outputs();
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_check(ctx_addr(c, CREG_IRQ_STATUS));
    firewall = 0;
    check_all_regs();
  endtask

  task automatic test_fault_cpl();
    int c;
    int other;
    c          = 1;
    other      = 0;
    bready_pct = 100;
    setup_ring(c, 2, 1);
    setup_ring(other, 2, 1);
    reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'h4);
    reg_write(ctx_addr(other, CREG_IRQ_ENABLE), 32'h7);
    push_cpl(random_cpl(c, 0));
    wait_cpl_drained(c);

    // SLVERR on a completion write stops the context
    wr_err_inject[c] = 1;
    push_cpl(random_cpl(c, 0));
    while (cpl_faults[c] == 0) @(posedge clk);
    settle();
    check_outputs();
    if (!irq[c]) $fatal(1, "ring fault interrupt not raised on a completion write error");
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_check(ctx_addr(c, CREG_CTRL));
    reg_check(ctx_addr(c, CREG_CQ_TAIL));
    reg_check(ctx_addr(c, CREG_IRQ_STATUS));

    // the other context is untouched and the failed entry is dropped
    push_cpl(random_cpl(other, 0));
    wait_cpl_drained(other);
    settle(200);
    if (cpl_pending[c].size() != 0 || wr_inflight[c])
      $fatal(1, "failed completion kept or written again while faulted");
    check_outputs();

    // enabling again writes nothing more, then a new entry lands
    reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    settle(200);
    if (wr_inflight[c]) $fatal(1, "dropped completion written after the context was enabled");
    reg_check(ctx_addr(c, CREG_CQ_TAIL));
    push_cpl(random_cpl(c, 0));
    wait_cpl_drained(c);
    reg_check(ctx_addr(c, CREG_CQ_TAIL));
    reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'h7);

    // window refusal on a completion write
    firewall = 1;
    reg_write(ctx_addr(c, CREG_WIN_SIZE_HI), 32'h0000_0001);
    push_cpl(random_cpl(c, 0));
    while (cpl_faults[c] < 2) @(posedge clk);
    settle();
    check_outputs();
    reg_check(ctx_addr(c, CREG_STATUS));
    open_window(c);
    reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    push_cpl(random_cpl(c, 0));
    wait_cpl_drained(c);
    firewall = 0;
    settle();
    check_outputs();
    check_all_regs();
  endtask

  // A completion selected for writing while another context's write holds the
  // issue stage is not written once its context faults. It stays in its
  // entry with BUSY set and goes to the ring as set up again when the host
  // enables the context.
  task automatic test_fault_held();
    int c;
    int other;
    c          = 1;
    other      = 0;
    bready_pct = 100;
    setup_ring(c, 2, 1);
    setup_ring(other, 2, 1);
    reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'h4);

    // the other context's write waits for the memory port
    wr_req_hold = 1;
    push_cpl(random_cpl(other, 0));
    push_cpl(random_cpl(c, 0));
    settle(4);
    if (!dut.u_cpl.req_pending_r || !dut.u_cpl.sel_valid_r || int'(dut.u_cpl.sel_idx_r) != c)
      $fatal(1, "context %0d: completion not selected behind a held write", c);

    // doorbell overrun while the selection waits
    reg_write(ctx_addr(c, CREG_SQ_TAIL), 32'(model.ring_size(c) + 1));
    if (!model.fault[c]) $fatal(1, "context %0d: doorbell overrun raised no fault", c);
    settle(2);
    wr_req_hold = 0;
    wait_cpl_drained(other);
    settle(100);
    if (cpl_pending[c].size() != 1 || wr_inflight[c])
      $fatal(1, "context %0d: completion written while faulted", c);
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_check(ctx_addr(c, CREG_CQ_TAIL));
    check_outputs();

    // a new ring, then enable: the held completion lands in its first entry
    reg_write(ctx_addr(c, CREG_CTRL), 32'h0);
    write_u64(ctx_addr(c, CREG_CQ_BASE_LO), cq_region(c) + 64'h2000);
    reg_write(ctx_addr(c, CREG_RING_LOG2), 32'd3);
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    wait_cpl_drained(c);
    settle(4);
    if (cpl_written[c] != 1) $fatal(1, "context %0d: %0d completions written", c, cpl_written[c]);
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_check(ctx_addr(c, CREG_CQ_TAIL));
    check_outputs();

    // a failed fetch gives its entry back, and BUSY falls with it
    produce(c, 1);
    rd_err_inject = 1;
    fetch_check(c, 1, 1);
    reg_check(ctx_addr(c, CREG_STATUS));
    settle();
    check_outputs();
    check_all_regs();
  endtask

  // A completion write that is in flight when the host sets the ring up again
  // went to the old ring, so its response frees the entry and moves nothing
  // in the new ring, with an OKAY and with an error response alike.
  task automatic test_ring_rewrite();
    int c;
    c          = CTXS - 1;
    bready_pct = 100;
    setup_ring(c, 3, 1);
    reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'h7);
    push_cpl(random_cpl(c, 0));
    wait_cpl_drained(c);
    reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'h7);
    for (int round = 0; round < 2; round++) begin
      int written;
      int faults;
      written          = cpl_written[c];
      faults           = cpl_faults[c];
      wr_resp_hold     = 1;
      wr_err_inject[c] = round;
      push_cpl(random_cpl(c, 0));
      while (!wr_inflight[c]) @(posedge clk);
      reg_write(ctx_addr(c, CREG_CTRL), 32'h0);
      write_u64(ctx_addr(c, CREG_CQ_BASE_LO), cq_region(c) + 64'h1000 * (round + 1));
      reg_write(ctx_addr(c, CREG_RING_LOG2), 32'd2);
      wr_stale[c] = 1;
      settle();
      reg_check(ctx_addr(c, CREG_STATUS));
      wr_resp_hold = 0;
      wait_cpl_drained(c);
      settle(4);
      if (cpl_written[c] != written || cpl_faults[c] != faults || wr_stale[c])
        $fatal(1, "context %0d: response of a write to the old ring counted in the new ring", c);
      if (irq[c]) $fatal(1, "context %0d: interrupt from a write to the old ring", c);
      reg_check(ctx_addr(c, CREG_CQ_TAIL));
      reg_check(ctx_addr(c, CREG_STATUS));
      reg_check(ctx_addr(c, CREG_IRQ_STATUS));
      check_outputs();

      // the new ring takes the next completion in its first entry
      reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
      push_cpl(random_cpl(c, 0));
      wait_cpl_drained(c);
      settle(4);
      reg_check(ctx_addr(c, CREG_CQ_TAIL));
      reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'h7);
    end
    if (cpl_stale[c] != 2) $fatal(1, "context %0d: %0d stale responses, 2 expected", c, cpl_stale[c]);
    wr_err_inject[c] = 0;
    settle();
    check_outputs();
    check_all_regs();
  endtask

  // SQ_HEAD counts a descriptor only when the last beat of its read returns.
  // A one-entry ring is read with the request held at the memory port and
  // then with its last beat held, while the host polls SQ_HEAD. The host then
  // writes the next descriptor into the freed slot, which must be the one
  // read next. The last round holds an error response the same way.
  task automatic test_fetch_hold();
    int c;
    c          = CTXS - 1;
    bready_pct = 100;
    setup_ring(c, 0, 1);
    for (int round = 0; round < 3; round++) begin
      desc_rec_t    rec;
      desc_expect_t expect_entry;
      job_tag_t     tag;
      bit           lost;
      bit           fails;
      int           reads;
      int           head;
      fails = (round == 2);
      head  = int'(model.sq_head[c]);
      produce(c, 1);
      if (ring_free(c) != 0) $fatal(1, "context %0d: ring not full", c);
      if (fails) begin
        rd_err_inject = 1;
        grant(c);
      end
      rd_ready_pct = 0;
      rd_last_hold = 1;
      tag          = random_tag();
      reads        = rd_log.size();
      fork
        fetch(c, tag, rec, lost);
        begin
          // request held at the memory port
          while (!rd_req_valid) @(posedge clk);
          for (int poll = 0; poll < 8; poll++) begin
            reg_check(ctx_addr(c, CREG_SQ_HEAD));
            reg_check(ctx_addr(c, CREG_STATUS));
            settle(10);
          end
          if (!rd_req_valid || rd_log.size() != reads)
            $fatal(1, "context %0d: held request left the fetch", c);

          // request taken, last beat held
          rd_ready_pct = 100;
          while (rd_log.size() == reads) @(posedge clk);
          rd_ready_pct = 70;
          for (int poll = 0; poll < 8; poll++) begin
            if (int'(model.sq_head[c]) != head)
              $fatal(1, "context %0d: model advanced before the data", c);
            reg_check(ctx_addr(c, CREG_SQ_HEAD));
            reg_check(ctx_addr(c, CREG_STATUS));
            check_outputs();
            if (ctx_ready[c]) $fatal(1, "context %0d: ready with its only descriptor in flight", c);
            settle(10);
          end
          if (desc_queue.size() != 0 || rd_jobs.size() != 1)
            $fatal(1, "context %0d: descriptor ended while its last beat was held", c);
          rd_last_hold = 0;
        end
      join
      if (lost) $fatal(1, "context %0d: fetch lost", c);
      if (int'(model.sq_head[c]) != head + 1)
        $fatal(1, "context %0d: model SQ_HEAD %0d after the data", c, model.sq_head[c]);
      expect_entry = desc_expect.pop_front();
      if (int'(rec.ctx) != c || rec.tag !== tag)
        $fatal(1, "descriptor of %0d/%h for %0d/%h", rec.ctx, rec.tag, c, tag);
      if (rec.index !== 16'(head)) $fatal(1, "descriptor index %0d, expected %0d", rec.index, head);
      if (rec.err !== fails) $fatal(1, "context %0d: descriptor error %b", c, rec.err);
      if (!fails && rec.data !== ring_desc[c][head])
        $fatal(1, "context %0d: descriptor %0d data differs from the one written", c, head);
      if (fails) begin
        reserved[c]--;
        model.raise_fault(c, cycle - 1);
      end
      fetches++;
      settle();
      reg_check(ctx_addr(c, CREG_SQ_HEAD));
      reg_check(ctx_addr(c, CREG_STATUS));
      reg_check(ctx_addr(c, CREG_IRQ_STATUS));
      check_outputs();
    end
    check_all_regs();
  endtask

  // Fetches of different plan slots overlap. Context 1 is fetched first, and
  // context 0 asks while that read is in flight at a memory latency of 200
  // cycles. Its read must reach the port within 32 cycles, so both reads are
  // out at once. On builds with more than two slots, a fetch from an empty
  // ring meanwhile returns its error descriptor before either read is back.
  // Both descriptors then arrive in request order with their own tags.
  task automatic test_fetch_overlap();
    localparam int REQUEST_LIMIT = 32;
    int        order   [2];
    job_tag_t  tags    [2];
    int        heads   [2];
    int        reads;
    int        waited;
    int        empty;
    desc_rec_t rec;
    order        = '{1, 0};
    bready_pct   = 100;
    rd_ready_pct = 100;
    lat_min      = 200;
    lat_max      = 200;
    empty        = (SLOTS > 2) ? 2 : -1;
    for (int index = 0; index < 2; index++) begin
      setup_ring(order[index], 2, 1);
      produce(order[index], 1);
      heads[index]     = int'(model.sq_head[order[index]]);
      tags[index]      = random_tag();
      tags[index].slot = slot_t'(index);
    end
    if (empty >= 0) begin
      setup_ring(empty, 2, 1);
      grant(empty);
    end
    settle();
    reads = rd_log.size();

    for (int index = 0; index < 2; index++) begin
      int c;
      c      = order[index];
      waited = 0;
      @(negedge clk);
      fetch_valid         = 1'b1;
      fetch_ctx           = ctx_t'(c);
      fetch_tag           = tags[index];
      fetch_expect_tag[c] = tags[index];
      @(posedge clk);
      while (!fetch_ready && waited < REQUEST_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      @(negedge clk);
      fetch_valid = 1'b0;
      fetch_ctx   = ctx_t'($urandom);
      while (rd_log.size() != reads + index + 1 && waited < REQUEST_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (rd_log.size() != reads + index + 1)
        $fatal(1, "context %0d: descriptor read not issued within %0d cycles, %0d reads in flight",
               c, REQUEST_LIMIT, rd_jobs.size());
      settle(10);
    end
    if (rd_jobs.size() != 2 || desc_queue.size() != 0)
      $fatal(1, "%0d descriptor reads in flight, %0d descriptors back", rd_jobs.size(),
             desc_queue.size());
    check_outputs();

    // an empty ring answers at once beside the reads in flight
    if (empty >= 0) begin
      job_tag_t tag;
      bit       lost;
      tag      = random_tag();
      tag.slot = slot_t'(2);
      fetch(empty, tag, rec, lost);
      if (lost || int'(rec.ctx) != empty || rec.tag !== tag || !rec.err)
        $fatal(1, "context %0d: empty ring fetch gave %0d/%h error %b", empty, rec.ctx, rec.tag,
               rec.err);
      if (rd_jobs.size() != 2) $fatal(1, "empty ring fetch waited for the reads in flight");
      reserved[empty]--;
      fetches++;
    end

    for (int index = 0; index < 2; index++) begin
      desc_expect_t expect_entry;
      int           c;
      c = order[index];
      while (desc_queue.size() == 0) @(posedge clk);
      rec          = desc_queue.pop_front();
      expect_entry = desc_expect.pop_front();
      if (int'(rec.ctx) != c || rec.tag !== tags[index])
        $fatal(1, "descriptor of %0d/%h, expected %0d/%h", rec.ctx, rec.tag, c, tags[index]);
      if (rec.err || rec.index !== 16'(heads[index]) || expect_entry.ctx != c)
        $fatal(1, "context %0d: descriptor index %0d error %b", c, rec.index, rec.err);
      if (rec.data !== ring_desc[c][heads[index]])
        $fatal(1, "context %0d: descriptor %0d data differs from the one written", c, heads[index]);
      fetches++;
    end
    settle();
    for (int index = 0; index < 2; index++) reg_check(ctx_addr(order[index], CREG_SQ_HEAD));
    check_outputs();
    check_all_regs();
  endtask

  // Every plan slot fetches at once from the rings of six contexts, at most
  // one fetch a context, while the host refills the rings. Each descriptor
  // must come back to the slot that asked, with the index SQ_HEAD held at the
  // request and the data written there. Latency of 20 to 120 cycles keeps
  // several reads in flight, and the test fails if no two ever overlap.
  bit fetch_port_busy = 0;
  int reads_in_flight_peak = 0;

  always @(posedge clk) if (rd_jobs.size() > reads_in_flight_peak) reads_in_flight_peak = rd_jobs.size();

  task automatic test_fetch_parallel();
    int active;
    int target;
    bit claimed[MAX_CTXS];
    bit producing;
    active    = (CTXS < 6) ? CTXS : 6;
    target    = 300;
    lat_min   = 20;
    lat_max   = 120;
    producing = 1;
    claimed   = '{default: 1'b0};
    for (int c = 0; c < active; c++) begin
      setup_ring(c, $urandom_range(3), 1);
      produce(c, 1);
    end
    settle();
    reads_in_flight_peak = 0;
    fork
      // host refills the rings
      begin
        while (producing) begin
          int c;
          c = $urandom_range(active - 1);
          if (ring_free(c) > 0) produce(c, $urandom_range(ring_free(c), 1));
          settle($urandom_range(40, 5));
        end
      end
      begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          fork
            automatic int own_slot = slot;
            begin
              while (fetches < target) begin
                int           c;
                int           head;
                job_tag_t     tag;
                desc_rec_t    rec;
                int           found;
                c = -1;
                while (c < 0 && fetches < target) begin
                  int ready[$];
                  for (int index = 0; index < active; index++) begin
                    if (ctx_ready[index] && !claimed[index] && !fetch_port_busy) ready.push_back(index);
                  end
                  if (ready.size() != 0) c = ready[$urandom_range(ready.size()-1)];
                  else @(posedge clk);
                end
                if (c < 0) break;
                claimed[c]      = 1;
                fetch_port_busy = 1;
                head            = int'(model.sq_head[c]);
                tag             = random_tag();
                tag.slot        = slot_t'(own_slot);
                @(negedge clk);
                fetch_valid         = 1'b1;
                fetch_ctx           = ctx_t'(c);
                fetch_tag           = tag;
                fetch_expect_tag[c] = tag;
                @(posedge clk);
                while (!fetch_ready) @(posedge clk);
                @(negedge clk);
                fetch_valid     = 1'b0;
                fetch_ctx       = ctx_t'($urandom);
                fetch_port_busy = 0;
                found           = -1;
                while (found < 0) begin
                  foreach (desc_queue[index]) begin
                    if (found < 0 && desc_queue[index].tag.slot == slot_t'(own_slot)) found = index;
                  end
                  if (found < 0) @(posedge clk);
                end
                rec = desc_queue[found];
                desc_queue.delete(found);
                if (int'(rec.ctx) != c || rec.tag !== tag || rec.err)
                  $fatal(1, "slot %0d: descriptor of %0d/%h error %b, expected %0d/%h", own_slot,
                         rec.ctx, rec.tag, rec.err, c, tag);
                if (rec.index !== 16'(head))
                  $fatal(1, "context %0d: descriptor index %0d, expected %0d", c, rec.index, head);
                if (rec.data !== ring_desc[c][head])
                  $fatal(1, "context %0d: descriptor %0d data differs from the one written", c, head);
                claimed[c] = 0;
                fetches++;
              end
            end
          join_none
        end
        wait fork;
        producing = 0;
      end
    join
    settle(200);
    desc_expect.delete();
    $display("fetch_parallel: up to %0d descriptor reads in flight", reads_in_flight_peak);
    if (reads_in_flight_peak < 2) $fatal(1, "descriptor reads never overlapped");
    check_outputs();
    check_all_regs();
  endtask

  // A descriptor read answered with an error on its first beat and OKAY on the
  // rest keeps the error to its last beat, where the fault is raised and SQ_HEAD
  // advances, once. Round 1 repeats it for a read that the window check
  // refuses, which the port answers with an error on every beat. After each the
  // context is enabled again and the next descriptor runs.
  task automatic test_fetch_err_beat();
    int c;
    c          = (CTXS > 2) ? 2 : 1;
    bready_pct = 100;
    setup_ring(c, 2, 1);
    produce(c, 1);
    fetch_check(c, 1, 0);
    for (int round = 0; round < 2; round++) begin
      desc_rec_t    rec;
      desc_expect_t expect_entry;
      job_tag_t     tag;
      bit           lost;
      int           reads;
      int           head;
      int           faults;
      produce(c, 2);
      head = int'(model.sq_head[c]);
      if (round == 0) begin
        rd_err_first_inject = 1;
      end else begin
        firewall = 1;
        reg_write(ctx_addr(c, CREG_WIN_BASE_HI), 32'h0000_0003);
        reg_write(ctx_addr(c, CREG_WIN_SIZE_HI), 32'h0000_0001);
      end
      grant(c);
      rd_last_hold = 1;
      faults       = fetch_faults[c];
      tag          = random_tag();
      reads        = rd_log.size();
      fork
        fetch(c, tag, rec, lost);
        begin
          // every beat but the last delivered
          while (rd_log.size() == reads || rd_beat != DESC_BEATS - 1) @(posedge clk);
          for (int poll = 0; poll < 4; poll++) begin
            reg_check(ctx_addr(c, CREG_SQ_HEAD));
            reg_check(ctx_addr(c, CREG_STATUS));
            check_outputs();
            settle(10);
          end
          if (fetch_faults[c] != faults || desc_queue.size() != 0)
            $fatal(1, "context %0d: fetch ended or faulted before its last beat", c);
          rd_last_hold = 0;
        end
      join
      if (lost) $fatal(1, "context %0d: fetch lost", c);
      expect_entry = desc_expect.pop_front();
      if (rec.index !== 16'(head)) $fatal(1, "descriptor index %0d, expected %0d", rec.index, head);
      if (!rec.err || !expect_entry.err) $fatal(1, "context %0d: failed read gave no error", c);
      reserved[c]--;
      model.raise_fault(c, cycle - 1);
      fetches++;
      settle();
      if (fetch_faults[c] != faults + 1)
        $fatal(1, "context %0d: %0d faults for one read", c, fetch_faults[c] - faults);
      if (int'(model.sq_head[c]) != head + 1)
        $fatal(1, "context %0d: model SQ_HEAD %0d, expected %0d", c, model.sq_head[c], head + 1);
      reg_check(ctx_addr(c, CREG_SQ_HEAD));
      reg_check(ctx_addr(c, CREG_STATUS));
      reg_check(ctx_addr(c, CREG_IRQ_STATUS));
      check_outputs();

      // enabled again, the next descriptor runs
      if (round == 1) begin
        firewall = 0;
        open_window(c);
      end
      reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'h4);
      reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
      settle();
      fetch_check(c, 1, 0);
      if (int'(model.sq_head[c]) != head + 2)
        $fatal(1, "context %0d: SQ_HEAD %0d after the next descriptor", c, model.sq_head[c]);
      reg_check(ctx_addr(c, CREG_SQ_HEAD));
      checks++;
    end
    check_all_regs();
  endtask

  // A descriptor fetch that has passed its check when the host sets the ring
  // up again belongs to the old ring. The read still goes out, SQ_HEAD of the
  // new ring stays 0, no fault is raised, and the fetch ends as failed and
  // gives its entry back. Round 0 holds the read at the memory port, round 1
  // holds its data, and round 2 also answers it with an error.
  task automatic test_fetch_rewrite();
    int c;
    c          = (CTXS > 2) ? 2 : 1;
    bready_pct = 100;
    for (int round = 0; round < 3; round++) begin
      desc_rec_t    rec;
      desc_expect_t expect_entry;
      job_tag_t     tag;
      bit           lost;
      int           reads;
      setup_ring(c, 2, 1);
      reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'h7);
      produce(c, 2);
      fetch_check(c, 1, 0);
      rd_stale_addr = model.sq_base[c] + 64'(64 * (int'(model.sq_head[c]) & 3));
      if (round == 0) begin
        rd_ready_pct = 0;
      end else begin
        lat_min = 300;
        lat_max = 400;
      end
      if (round == 2) rd_err_inject = 1;
      grant(c);
      tag   = random_tag();
      reads = rd_log.size();
      fork
        fetch(c, tag, rec, lost);
        begin
          if (round == 0) begin
            while (!rd_req_valid) @(posedge clk);
            rd_stale[c] = 1;
          end else begin
            while (rd_log.size() == reads) @(posedge clk);
          end
          reg_write(ctx_addr(c, CREG_CTRL), 32'h0);
          write_u64(ctx_addr(c, CREG_SQ_BASE_LO), sq_region(c) + 64'h4000 * 64'(round + 1));
          reg_write(ctx_addr(c, CREG_RING_LOG2), 32'd3);
          reg_check(ctx_addr(c, CREG_SQ_HEAD));
          rd_ready_pct = 70;
        end
      join
      if (lost) $fatal(1, "context %0d: fetch lost", c);
      lat_min = 2;
      lat_max = 30;
      if (rd_log.size() != reads + 1 || desc_expect.size() != 1)
        $fatal(1, "context %0d: old ring read %0d times", c, rd_log.size() - reads);
      expect_entry = desc_expect.pop_front();
      if (int'(rec.ctx) != c || rec.tag !== tag)
        $fatal(1, "descriptor of %0d/%h for %0d/%h", rec.ctx, rec.tag, c, tag);
      if (!rec.err) $fatal(1, "context %0d: descriptor of the old ring started a job", c);
      reserved[c]--;
      settle();
      reg_check(ctx_addr(c, CREG_SQ_HEAD));
      reg_check(ctx_addr(c, CREG_STATUS));
      reg_check(ctx_addr(c, CREG_IRQ_STATUS));
      check_outputs();
      if (irq[c]) $fatal(1, "context %0d: interrupt from a read of the old ring", c);

      // the new ring starts with its own first descriptor
      produce(c, 1);
      reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
      fetch_check(c, 1, 0);
      reg_check(ctx_addr(c, CREG_SQ_HEAD));
    end

    // a job granted before the rewrite and checked after it reads the new ring
    setup_ring(c, 2, 1);
    produce(c, 1);
    grant(c);
    reg_write(ctx_addr(c, CREG_CTRL), 32'h0);
    write_u64(ctx_addr(c, CREG_SQ_BASE_LO), sq_region(c) + 64'h8000);
    reg_write(ctx_addr(c, CREG_RING_LOG2), 32'd1);
    produce(c, 1);
    reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    fetch_check(c, 1, 0);
    reg_check(ctx_addr(c, CREG_SQ_HEAD));
    begin
      cpl_t cpl;
      cpl       = random_cpl(c, 0);
      cpl.index = '0;
      push_cpl(cpl, 1);
    end
    wait_cpl_drained(c);
    settle();
    check_outputs();
    check_all_regs();
  endtask

  // Both entries of a context are held across a fault and a ring rewrite:
  // one by a completion whose write is in flight, one by a job whose
  // descriptor read is in flight. Neither reaches the new ring, both entries
  // are freed, and the new ring's first completion lands in its first entry.
  task automatic test_rewrite_held();
    int           c;
    desc_rec_t    rec;
    job_tag_t     tag;
    bit           lost;
    int           reads;
    int           writes;
    c          = 1;
    bready_pct = 100;
    setup_ring(c, 2, 1);
    reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'h7);
    produce(c, 2);
    fetch_check(c, 1, 0);

    // completion write held at its response, then a fetch held at its data
    wr_resp_hold = 1;
    push_cpl(random_cpl(c, 0));
    while (!wr_inflight[c]) @(posedge clk);
    lat_min = 300;
    lat_max = 400;
    grant(c);
    tag   = random_tag();
    reads = rd_log.size();
    fork
      fetch(c, tag, rec, lost);
      begin
        while (rd_log.size() == reads) @(posedge clk);
        if (ctx_ready[c]) $fatal(1, "context %0d: ready with both entries held", c);

        // doorbell overrun, then the host sets the ring up again
        reg_write(ctx_addr(c, CREG_SQ_TAIL), 32'(model.sq_head[c] + 16'(model.ring_size(c)) + 16'd1));
        if (!model.fault[c]) $fatal(1, "context %0d: doorbell overrun raised no fault", c);
        reg_write(ctx_addr(c, CREG_CTRL), 32'h0);
        write_u64(ctx_addr(c, CREG_CQ_BASE_LO), cq_region(c) + 64'h3000);
        write_u64(ctx_addr(c, CREG_SQ_BASE_LO), sq_region(c) + 64'h3000);
        reg_write(ctx_addr(c, CREG_RING_LOG2), 32'd3);
        wr_stale[c] = 1;
        reg_check(ctx_addr(c, CREG_STATUS));
        wr_resp_hold = 0;
      end
    join
    lat_min = 2;
    lat_max = 30;
    if (lost || !rec.err) $fatal(1, "context %0d: descriptor of the old ring started a job", c);
    void'(desc_expect.pop_front());
    reserved[c]--;
    wait_cpl_drained(c);
    settle(4);
    if (cpl_stale[c] != 1 || cpl_written[c] != 0)
      $fatal(1, "context %0d: %0d stale and %0d counted writes", c, cpl_stale[c], cpl_written[c]);
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_check(ctx_addr(c, CREG_SQ_HEAD));
    reg_check(ctx_addr(c, CREG_CQ_TAIL));
    reg_check(ctx_addr(c, CREG_IRQ_STATUS));
    check_outputs();

    // enabling writes nothing, then the new ring runs from its first entries
    writes = wr_log_count;
    reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'h7);
    reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    settle(100);
    if (wr_log_count != writes) $fatal(1, "context %0d: completion written with no job", c);
    produce(c, 1);
    fetch_check(c, 1, 0);
    push_cpl(random_cpl(c, 0));
    wait_cpl_drained(c);
    settle(4);
    reg_check(ctx_addr(c, CREG_CQ_TAIL));
    reg_check(ctx_addr(c, CREG_SQ_HEAD));
    check_outputs();
    check_all_regs();
  endtask

  task automatic test_irq();
    int c;
    c = CTXS - 1;
    bready_pct = 100;
    setup_ring(c, 2, 1);
    push_cpl(random_cpl(c, 0));
    wait_cpl_drained(c);
    for (int enable = 0; enable < 8; enable++) begin
      reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'(enable));
      settle(2);
      check_outputs();
      reg_check(REG_IRQ_SUMMARY);
    end

    // error status
    begin
      cpl_t cpl;
      cpl = random_cpl(c, 0);
      cpl.status = ST_MEM_ERROR;
      push_cpl(cpl);
      wait_cpl_drained(c);
    end
    reg_check(ctx_addr(c, CREG_IRQ_STATUS));

    // doorbell past the ring size
    reg_write(ctx_addr(c, CREG_SQ_TAIL), 32'd6);
    reg_check(ctx_addr(c, CREG_STATUS));
    reg_check(ctx_addr(c, CREG_IRQ_STATUS));

    // write-one-to-clear, bit by bit and with strobes
    for (int enable = 0; enable < 8; enable++) begin
      reg_write(ctx_addr(c, CREG_IRQ_ENABLE), 32'(enable));
      settle(2);
      check_outputs();
      reg_check(REG_IRQ_SUMMARY);
    end
    reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'h7, 4'h0);
    reg_check(ctx_addr(c, CREG_IRQ_STATUS));
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'(1 << bit_index));
      reg_check(ctx_addr(c, CREG_IRQ_STATUS));
      settle(2);
      check_outputs();
    end
    reg_check(REG_IRQ_SUMMARY);

    // a clear in the cycle a completion lands keeps the new event
    reg_write(ctx_addr(c, CREG_CTRL), 32'h1);
    for (int iter = 0; iter < 20; iter++) begin
      fork
        push_cpl(random_cpl(c, 1));
        begin
          repeat ($urandom_range(40)) @(posedge clk);
          reg_write(ctx_addr(c, CREG_IRQ_STATUS), 32'h3);
        end
      join
      wait_cpl_drained(c);
      reg_write(ctx_addr(c, CREG_CQ_HEAD), {16'd0, model.cq_tail[c]});
      settle();
      reg_check(ctx_addr(c, CREG_IRQ_STATUS));
      check_outputs();
    end
  endtask

  // ===========================================================================
  // Tests: reset in mid-traffic
  // ===========================================================================

  bit traffic_stop;
  int traffic_threads;

  // registers that no ring event changes, safe to read while traffic runs
  localparam logic [7:0] stable_offsets[8] = '{
      CREG_SQ_BASE_LO,
      CREG_SQ_BASE_HI,
      CREG_CQ_BASE_LO,
      CREG_RING_LOG2,
      CREG_WEIGHT,
      CREG_QUOTA,
      CREG_IRQ_ENABLE,
      CREG_WIN_SIZE_HI
  };

  task automatic traffic_host(int active);
    traffic_threads++;
    while (!traffic_stop) begin
      int c;
      c = $urandom_range(active - 1);
      case ($urandom_range(
          4
      ))
        0: if (ring_free(c) > 0) produce(c, 1);
        1: reg_write(ctx_addr(c, CREG_CQ_HEAD), {16'd0, model.cq_tail[c]});
        2: reg_check(ctx_addr($urandom_range(CTXS - 1), stable_offsets[$urandom_range(7)]));
        3: reg_write(ctx_addr(CTXS - 1, CREG_QUOTA), $urandom);
        default: settle($urandom_range(5));
      endcase
    end
    traffic_threads--;
  endtask

  task automatic traffic_sched();
    traffic_threads++;
    while (!traffic_stop) begin
      int ready[$];
      @(posedge clk);
      for (int c = 0; c < CTXS; c++) if (ctx_ready[c]) ready.push_back(c);
      if (ready.size() != 0 && !traffic_stop)
        fetch_check(ready[$urandom_range(ready.size()-1)], 1, 0);
    end
    traffic_threads--;
  endtask

  task automatic traffic_cpl(int active);
    traffic_threads++;
    while (!traffic_stop) begin
      int c;
      c = $urandom_range(active - 1);
      if (entries_held(c) < 2) push_cpl(random_cpl(c, 1));
      repeat ($urandom_range(10)) @(posedge clk);
    end
    traffic_threads--;
  endtask

  // Holds the manual access presented in the first cycle after reset until
  // each channel has taken it, which must be in the second cycle.
  task automatic first_access_wait();
    bit aw_done;
    bit w_done;
    bit ar_done;
    int waited;
    aw_done = !axil_awvalid;
    w_done  = !axil_wvalid;
    ar_done = !axil_arvalid;
    waited  = 0;
    @(posedge clk);
    if (axil_awready || axil_wready || axil_arready)
      $fatal(1, "access taken in the first cycle after reset");
    while (!(aw_done && w_done && ar_done)) begin
      @(negedge clk);
      if (aw_done) axil_awvalid = 1'b0;
      if (w_done) axil_wvalid = 1'b0;
      if (ar_done) axil_arvalid = 1'b0;
      @(posedge clk);
      waited++;
      if (axil_awvalid && axil_awready) aw_done = 1;
      if (axil_wvalid && axil_wready) w_done = 1;
      if (axil_arvalid && axil_arready) ar_done = 1;
      if (waited > 1 && !(aw_done && w_done && ar_done))
        $fatal(1, "access after reset not taken in the second cycle");
    end
    @(negedge clk);
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    axil_arvalid = 1'b0;
    aw_taken     = 0;
    w_taken      = 0;
    ar_taken     = 0;
    bfm_manual   = 0;
  endtask

  // A reset that falls between a write's address and its data, and between
  // a read's address and its data, leaves nothing behind, and the accesses
  // after it are clean.
  task automatic test_reset_mid();
    for (int round = 0; round < 12; round++) begin
      logic   [31:0] value;
      logic   [31:0] data;
      logic   [ 1:0] resp;
      int            epoch;
      int            taken;
      longint        when;
      logic   [15:0] addr;
      addr = ctx_addr($urandom_range(CTXS - 1), CREG_QUOTA);
      reg_write(addr, $urandom);
      reg_check(addr);

      // address only, held until the port takes it
      bfm_manual = 1;
      rready_pct = 0;
      bready_pct = 100;
      @(negedge clk);
      axil_awvalid = 1'b1;
      axil_awaddr  = addr;
      axil_arvalid = 1'b1;
      axil_araddr  = addr;
      taken        = 0;
      while (taken != 3) begin
        @(posedge clk);
        if (axil_awvalid && axil_awready) taken |= 1;
        if (axil_arvalid && axil_arready) taken |= 2;
        @(negedge clk);
        if (taken[0]) axil_awvalid = 1'b0;
        if (taken[1]) axil_arvalid = 1'b0;
      end

      // the read response is offered and held back, the write has no data
      repeat ($urandom_range(6, 1)) @(negedge clk);
      if (!axil_rvalid) $fatal(1, "read of an accepted address not offered");
      if (axil_bvalid) $fatal(1, "write response with no data");
      reset_begin();
      rready_pct = 80;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      if (axil_rvalid || axil_bvalid) $fatal(1, "response kept across reset");

      // write data alone after reset finds no address, and the first access
      // is presented in the first cycle
      value        = $urandom;
      rst_n        = 1'b1;
      epoch        = reset_epoch;
      bfm_manual   = 1;
      axil_awvalid = 1'b1;
      axil_awaddr  = addr;
      axil_wvalid  = 1'b1;
      axil_wdata   = value;
      axil_wstrb   = 4'hF;
      axil_arvalid = 1'b1;
      axil_araddr  = addr;
      wr_tickets++;
      rd_tickets++;
      first_access_wait();
      wait_b(0, epoch, resp, when);
      if (resp !== RESP_OKAY) $fatal(1, "write after reset: response %b", resp);
      wait_r(0, epoch, data, resp);
      // the read and the write are taken in one cycle, so the read returns
      // the reset value
      if (resp !== RESP_OKAY || data !== '0) $fatal(1, "read after reset: %h, expected 0", data);
      void'(model.write(addr, value, 4'hF, when));
      reg_check(addr);
      settle($urandom_range(8));
      check_outputs();
      checks++;
    end
    check_all_regs();
  endtask

  task automatic test_reset_traffic();
    int active;
    active = (CTXS < 4) ? CTXS : 4;
    bready_pct = 100;
    for (int round = 0; round < 8; round++) begin
      logic   [31:0] value;
      logic   [31:0] data;
      logic   [ 1:0] resp;
      int            wr_ticket;
      int            rd_ticket;
      int            epoch;
      longint        when;
      for (int c = 0; c < active; c++) setup_ring(c, $urandom_range(3, 1), 1);
      traffic_stop = 0;
      fork
        traffic_host(active);
        traffic_sched();
        traffic_cpl(active);
      join_none
      repeat ($urandom_range(1500, 300)) @(posedge clk);

      // reset lands wherever the traffic is
      @(negedge clk);
      traffic_stop = 1;
      reset_begin();
      @(negedge clk);
      while (traffic_threads != 0) @(negedge clk);
      repeat ($urandom_range(3)) @(negedge clk);

      // an access presented in the first cycle after reset
      value        = $urandom;
      bfm_manual   = 1;
      rst_n        = 1'b1;
      epoch        = reset_epoch;
      axil_awvalid = 1'b1;
      axil_awaddr  = ctx_addr(1, CREG_QUOTA);
      axil_wvalid  = 1'b1;
      axil_wdata   = value;
      axil_wstrb   = 4'hF;
      axil_arvalid = 1'b1;
      axil_araddr  = REG_ID;
      wr_ticket    = wr_tickets++;
      rd_ticket    = rd_tickets++;
      first_access_wait();
      wait_b(wr_ticket, epoch, resp, when);
      if (resp !== RESP_OKAY) $fatal(1, "first write after reset: response %b", resp);
      void'(model.write(ctx_addr(1, CREG_QUOTA), value, 4'hF));
      wait_r(rd_ticket, epoch, data, resp);
      if (resp !== RESP_OKAY || data !== REG_ID_VALUE)
        $fatal(1, "first read after reset: %h", data);
      settle();
      check_outputs();
      check_all_regs();
    end
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    int seed;
    model = new(CTXS, SLOTS, num_lanes(BUILD), num_banks(BUILD));
    mem   = new();
    for (int c = 0; c < MAX_CTXS; c++) begin
      abort_seen[c]    = 0;
      pool_resets_seen = 0;
      wr_err_inject[c] = 0;
      wr_inflight[c]   = 0;
      win_pending[c]   = 0;
      cpl_written[c]   = 0;
      cpl_faults[c]    = 0;
      cpl_stale[c]     = 0;
      wr_stale[c]      = 0;
      rd_stale[c]      = 0;
      reserved[c]      = 0;
      cpl_index[c]     = 0;
    end
    traffic_threads = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";

    // reset, then run from the first cycle after it
    reset_dut(4);
    case (test_name)
      "reset_values":  test_reset_values();
      "reg_access":    test_reg_access(1500);
      "holes":         test_holes();
      "wstrb":         test_wstrb();
      "back_to_back":  test_back_to_back();
      "simultaneous":  test_simultaneous();
      "window":        test_window();
      "scratch":       test_scratch();
      "abort":         test_abort();
      "fetch":         test_fetch();
      "cpl":           test_cpl();
      "fault_desc":    test_fault_desc();
      "pending":       test_pending();
      "fault_cpl":     test_fault_cpl();
      "fault_held":    test_fault_held();
      "ring_rewrite":  test_ring_rewrite();
      "fetch_rewrite": test_fetch_rewrite();
      "fetch_hold":    test_fetch_hold();
      "fetch_err_beat": test_fetch_err_beat();
      "fetch_overlap": test_fetch_overlap();
      "fetch_parallel": test_fetch_parallel();
      "rewrite_held":  test_rewrite_held();
      "irq":           test_irq();
      "reset_traffic": test_reset_traffic();
      "reset_mid":     test_reset_mid();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase
    if (checks == 0) $fatal(1, "test %s checked nothing", test_name);
    $display("%s: %0d checks, %0d fetches, %0d completion writes, %0d cycles", test_name, checks,
             fetches, wr_log_count, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
