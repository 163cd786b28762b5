// =============================================================================
// tb_mhj_top.sv : top-level testbench of the engine
// =============================================================================

module tb_mhj_top;

  import mhj_ref_pkg::*;
  import mhj_tb_pkg::*;

  // ===========================================================================
  // Build parameters
  // ===========================================================================

`ifdef MHJ_SMALL
  localparam int CTXS = 4;
  localparam int SLOTS = 2;
  localparam int BANKS = 4;
  localparam int PARTS = 64;
  localparam int DW = 256;
  localparam int RD_IDS = 32;
  localparam int WR_IDS = 16;
  localparam int SCRATCH_PAGES = 4096;
  localparam bit [31:0] CONFIG_VALUE = 32'h0004_1204;
`else
  localparam int CTXS = 16;
  localparam int SLOTS = 4;
  localparam int BANKS = 16;
  localparam int PARTS = 256;
  localparam int DW = 512;
  localparam int RD_IDS = 64;
  localparam int WR_IDS = 32;
  localparam int SCRATCH_PAGES = 16384;
  localparam bit [31:0] CONFIG_VALUE = 32'h0010_4410;
`endif

  localparam bit [31:0] ID_VALUE = 32'h4D48_4A01;

  // global registers
  localparam bit [15:0] REG_ID              = 16'h000;
  localparam bit [15:0] REG_CONFIG          = 16'h004;
  localparam bit [15:0] REG_SCRATCH_BASE_LO = 16'h008;
  localparam bit [15:0] REG_SCRATCH_BASE_HI = 16'h00C;
  localparam bit [15:0] REG_SCRATCH_PAGES   = 16'h010;
  localparam bit [15:0] REG_IRQ_SUMMARY     = 16'h014;
  localparam bit [15:0] REG_SLOT_STATUS     = 16'h018;
  localparam bit [15:0] REG_POOL_FREE       = 16'h01C;

  // context registers
  localparam bit [15:0] CTX_CTRL        = 16'h00;
  localparam bit [15:0] CTX_STATUS      = 16'h04;
  localparam bit [15:0] CTX_SQ_BASE_LO  = 16'h08;
  localparam bit [15:0] CTX_SQ_BASE_HI  = 16'h0C;
  localparam bit [15:0] CTX_CQ_BASE_LO  = 16'h10;
  localparam bit [15:0] CTX_CQ_BASE_HI  = 16'h14;
  localparam bit [15:0] CTX_RING_LOG2   = 16'h18;
  localparam bit [15:0] CTX_SQ_TAIL     = 16'h1C;
  localparam bit [15:0] CTX_SQ_HEAD     = 16'h20;
  localparam bit [15:0] CTX_CQ_TAIL     = 16'h24;
  localparam bit [15:0] CTX_CQ_HEAD     = 16'h28;
  localparam bit [15:0] CTX_WEIGHT      = 16'h2C;
  localparam bit [15:0] CTX_QUOTA       = 16'h30;
  localparam bit [15:0] CTX_IRQ_STATUS  = 16'h34;
  localparam bit [15:0] CTX_IRQ_ENABLE  = 16'h38;
  localparam bit [15:0] CTX_PAGES       = 16'h3C;
  localparam bit [15:0] CTX_WIN_BASE_LO = 16'h40;
  localparam bit [15:0] CTX_WIN_BASE_HI = 16'h44;
  localparam bit [15:0] CTX_WIN_SIZE_LO = 16'h48;
  localparam bit [15:0] CTX_WIN_SIZE_HI = 16'h4C;

  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_ABORT = 32'h2;
  localparam bit [31:0] STATUS_BUSY = 32'h1;
  localparam bit [31:0] STATUS_FAULT = 32'h2;
  localparam bit [31:0] STATUS_CPL_WAIT = 32'h4;
  localparam bit [31:0] IRQ_DONE = 32'h1;
  localparam bit [31:0] IRQ_ERROR = 32'h2;
  localparam bit [31:0] IRQ_FAULT = 32'h4;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;


  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles = 3_000_000;
  string  test_name = "smoke";
  bit     tests_go = 1'b0;
  int     tests_started = 0;
  string  missed_target = "";

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) $fatal(1, "%s: watchdog expired after %0d cycles", test_name, cycle);
  end

  // ===========================================================================
  // Design and bus models
  // ===========================================================================

  logic            axil_awvalid;
  logic            axil_awready;
  logic [    15:0] axil_awaddr;
  logic [     2:0] axil_awprot;
  logic            axil_wvalid;
  logic            axil_wready;
  logic [    31:0] axil_wdata;
  logic [     3:0] axil_wstrb;
  logic            axil_bvalid;
  logic            axil_bready;
  logic [     1:0] axil_bresp;
  logic            axil_arvalid;
  logic            axil_arready;
  logic [    15:0] axil_araddr;
  logic [     2:0] axil_arprot;
  logic            axil_rvalid;
  logic            axil_rready;
  logic [    31:0] axil_rdata;
  logic [     1:0] axil_rresp;

  logic            axi_awvalid;
  logic            axi_awready;
  logic [     5:0] axi_awid;
  logic [    63:0] axi_awaddr;
  logic [     7:0] axi_awlen;
  logic [     2:0] axi_awsize;
  logic [     1:0] axi_awburst;
  logic [     3:0] axi_awcache;
  logic [     2:0] axi_awprot;
  logic            axi_wvalid;
  logic            axi_wready;
  logic [  DW-1:0] axi_wdata;
  logic [DW/8-1:0] axi_wstrb;
  logic            axi_wlast;
  logic            axi_bvalid;
  logic            axi_bready;
  logic [     5:0] axi_bid;
  logic [     1:0] axi_bresp;
  logic            axi_arvalid;
  logic            axi_arready;
  logic [     5:0] axi_arid;
  logic [    63:0] axi_araddr;
  logic [     7:0] axi_arlen;
  logic [     2:0] axi_arsize;
  logic [     1:0] axi_arburst;
  logic [     3:0] axi_arcache;
  logic [     2:0] axi_arprot;
  logic            axi_rvalid;
  logic            axi_rready;
  logic [     5:0] axi_rid;
  logic [  DW-1:0] axi_rdata;
  logic [     1:0] axi_rresp;
  logic            axi_rlast;

  logic [CTXS-1:0] irq;

  mhj_top #(
`ifdef MHJ_SMALL
      .BUILD(mhj_pkg::BUILD_SMALL)
`else
      .BUILD(mhj_pkg::BUILD_LARGE)
`endif
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (axil_awprot),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (axil_arprot),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (axi_awready),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awcache (axi_awcache),
      .o_axi_awprot  (axi_awprot),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (axi_wready),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (axi_bresp),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arcache (axi_arcache),
      .o_axi_arprot  (axi_arprot),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast),
      .o_irq         (irq)
  );

  mhj_axil_host_bfm u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(axil_awvalid),
      .i_awready(axil_awready),
      .o_awaddr (axil_awaddr),
      .o_awprot (axil_awprot),
      .o_wvalid (axil_wvalid),
      .i_wready (axil_wready),
      .o_wdata  (axil_wdata),
      .o_wstrb  (axil_wstrb),
      .i_bvalid (axil_bvalid),
      .o_bready (axil_bready),
      .i_bresp  (axil_bresp),
      .o_arvalid(axil_arvalid),
      .i_arready(axil_arready),
      .o_araddr (axil_araddr),
      .o_arprot (axil_arprot),
      .i_rvalid (axil_rvalid),
      .o_rready (axil_rready),
      .i_rdata  (axil_rdata),
      .i_rresp  (axil_rresp)
  );

  mhj_axi_mem_bfm #(
      .DW    (DW),
      .RD_IDS(RD_IDS),
      .WR_IDS(WR_IDS)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awcache(axi_awcache),
      .i_awprot (axi_awprot),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .i_arcache(axi_arcache),
      .i_arprot (axi_arprot),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast)
  );

  // ===========================================================================
  // Context bookkeeping
  // ===========================================================================

  class job_expect;
    desc_t     desc;
    job_result result;
    bit [15:0] index;
    bit        check_output = 1'b1;
    bit        allow_ok = 1'b0;
  endclass

  mem_image   image;
  job_builder jobs;
  u64_t       sq_base[CTXS];
  u64_t       cq_base[CTXS];
  int         ring_log2[CTXS];
  bit [15:0]  sw_tail[CTXS];
  bit [15:0]  cq_seen[CTXS];
  bit [15:0]  head_written[CTXS];
  int         ring_resets[CTXS];
  bit         ring_resetting[CTXS];
  bit         hold_head[CTXS];
  bit         irq_mode[CTXS];
  bit         collector_on[CTXS];
  fence_t     fence[CTXS];
  int         jobs_done[CTXS];
  int         collectors_running = 0;
  int         streams_running = 0;
  bit         streams_stop = 1'b0;
  bit         collectors_stop = 1'b0;
  int         outside_watch;
  job_expect  exp_q[CTXS][$];

  // Tasks marked no_inline_task become C++ functions of their own, which keeps
  // the code of every test small enough to compile quickly. The scheduler does
  // not see the writes inside them. That is safe because no continuous logic
  // reads a variable they write, and the tasks that drive rst_n stay inlined.
  /* verilator lint_off IMPURE */

  function automatic bit [15:0] creg(int c, bit [15:0] offset);
    return 16'h1000 + 16'(c) * 16'h100 + offset;
  endfunction

  function automatic int ring_size(int c);
    return 1 << ring_log2[c];
  endfunction

  // ===========================================================================
  // Register helpers
  // ===========================================================================

  task automatic reg_write(bit [15:0] addr, bit [31:0] data);
    /* verilator no_inline_task */
    u_host.write(addr, data);
  endtask

  task automatic reg_read(bit [15:0] addr, output bit [31:0] data);
    /* verilator no_inline_task */
    u_host.read(addr, data);
  endtask

  task automatic set_window(int c, u64_t base, u64_t size);
    /* verilator no_inline_task */
    reg_write(creg(c, CTX_WIN_BASE_LO), base[31:0]);
    reg_write(creg(c, CTX_WIN_BASE_HI), base[63:32]);
    reg_write(creg(c, CTX_WIN_SIZE_LO), size[31:0]);
    reg_write(creg(c, CTX_WIN_SIZE_HI), size[63:32]);
    fence[c].win_base = base;
    fence[c].win_size = size;
  endtask

  task automatic wait_cycles(int count);
    /* verilator no_inline_task */
    repeat (count) @(posedge clk);
  endtask

  task automatic poll_until(bit [15:0] addr, bit [31:0] mask, bit [31:0] value, int gap = 20);
    /* verilator no_inline_task */
    bit [31:0] data;
    forever begin
      reg_read(addr, data);
      if ((data & mask) == value) break;
      wait_cycles(gap);
    end
  endtask

  // ===========================================================================
  // Context setup and completion checking
  // ===========================================================================

  // Every join reserves chain-log pages, so tests start with a scratch region
  // of the build's full size and contexts with the largest quota.
  task automatic scratch_default();
    /* verilator no_inline_task */
    reg_write(REG_SCRATCH_BASE_LO, SCRATCH_BASE[31:0]);
    reg_write(REG_SCRATCH_BASE_HI, SCRATCH_BASE[63:32]);
    reg_write(REG_SCRATCH_PAGES, 32'(SCRATCH_PAGES));
    for (int c = 0; c < CTXS; c++) begin
      fence[c].scratch_base  = SCRATCH_BASE;
      fence[c].scratch_bytes = u64_t'(SCRATCH_PAGES) * 4096;
    end
  endtask

  // Rings sit at the start of the region and job data from HEAP_OFFSET on.
  task automatic ctx_open(int c, int log2 = 4, int weight = 1, bit use_irq = 1'b1);
    /* verilator no_inline_task */
    ring_log2[c] = log2;
    sq_base[c] = region_of(c);
    cq_base[c] = region_of(c) + CQ_OFFSET;
    if (jobs.heap[c] < region_of(c) + HEAP_OFFSET) jobs.heap[c] = region_of(c) + HEAP_OFFSET;
    ring_resetting[c] = 1'b1;
    sw_tail[c] = 0;
    cq_seen[c] = 0;
    head_written[c] = 0;
    ring_resets[c]++;
    hold_head[c] = 1'b0;
    irq_mode[c] = use_irq;
    exp_q[c].delete();
    cpl_retire(c);
    fence[c] = '{win_base: 0, win_size: 0, scratch_base: fence[c].scratch_base,
                 scratch_bytes: fence[c].scratch_bytes};
    image.fill(cq_base[c], u64_t'(CPL_BYTES << log2), 8'h00);
    reg_write(creg(c, CTX_SQ_BASE_LO), sq_base[c][31:0]);
    reg_write(creg(c, CTX_SQ_BASE_HI), sq_base[c][63:32]);
    reg_write(creg(c, CTX_CQ_BASE_LO), cq_base[c][31:0]);
    reg_write(creg(c, CTX_CQ_BASE_HI), cq_base[c][63:32]);
    reg_write(creg(c, CTX_RING_LOG2), 32'(log2));
    ring_resets[c]++;
    ring_resetting[c] = 1'b0;
    reg_write(creg(c, CTX_WEIGHT), 32'(weight));
    reg_write(creg(c, CTX_QUOTA), 32'hFFFF);
    reg_write(creg(c, CTX_IRQ_ENABLE), use_irq ? (IRQ_DONE | IRQ_ERROR | IRQ_FAULT) : 32'h0);
    set_window(c, region_of(c), REGION_SIZE);
    reg_write(creg(c, CTX_CTRL), CTRL_ENABLE);
    if (!collector_on[c]) begin
      collector_on[c] = 1'b1;
      fork
        collector(c);
      join_none
    end
  endtask

  // Rewrite the ring size after a fault or abort so both pointers restart at 0.
  // A size given moves both rings to the offsets given in the region.
  task automatic ctx_restart(int c, int log2 = -1, u64_t sq_offset = 0,
                             u64_t cq_offset = CQ_OFFSET);
    /* verilator no_inline_task */
    bit [31:0] data;
    reg_write(creg(c, CTX_CTRL), 32'h0);
    poll_until(creg(c, CTX_STATUS), STATUS_BUSY | STATUS_CPL_WAIT, 0);
    cpl_retire(c);

    // the collector checks every completion of the old ring first
    reg_read(creg(c, CTX_CQ_TAIL), data);
    while (collector_on[c] && cq_seen[c] != data[15:0]) @(posedge clk);
    ring_resetting[c] = 1'b1;
    if (log2 >= 0) begin
      ring_log2[c] = log2;
      sq_base[c]   = region_of(c) + sq_offset;
      cq_base[c]   = region_of(c) + cq_offset;
      reg_write(creg(c, CTX_SQ_BASE_LO), sq_base[c][31:0]);
      reg_write(creg(c, CTX_SQ_BASE_HI), sq_base[c][63:32]);
      reg_write(creg(c, CTX_CQ_BASE_LO), cq_base[c][31:0]);
      reg_write(creg(c, CTX_CQ_BASE_HI), cq_base[c][63:32]);
    end
    reg_write(creg(c, CTX_RING_LOG2), 32'(ring_log2[c]));
    ring_resets[c]++;
    sw_tail[c] = 0;
    cq_seen[c] = 0;
    head_written[c] = 0;
    exp_q[c].delete();
    image.fill(cq_base[c], u64_t'(CPL_BYTES << ring_log2[c]), 8'h00);
    ring_resetting[c] = 1'b0;
    reg_write(creg(c, CTX_CTRL), CTRL_ENABLE);
  endtask

  task automatic check_completion(int c, bit [15:0] tail);
    /* verilator no_inline_task */
    u64_t      addr;
    cpl_t      cpl;
    job_expect e;
    u64_t      capacity;
    u64_t      seen[$];
    string     where;
    string     bound;
    addr = cq_base[c] + u64_t'(CPL_BYTES) * u64_t'(tail & 16'(ring_size(c) - 1));
    cpl = image.read_cpl(addr);
    where = $sformatf("%s: ctx %0d completion %0d", test_name, c, tail);
    if (exp_q[c].size() == 0)
      $fatal(1, "%s: unexpected (cookie %08h status %s rows %0d index %0d)", where, cpl.cookie,
             status_name(cpl.status), cpl.rows, cpl.index);
    e = exp_q[c].pop_front();
    bound = e.result.rows_exact ? "" : "at most ";
    $display("[%0d] %s: index %0d status %s rows %0d, expected %s rows %s%0d (%0d pairs, buffer %0d bytes)",
             cycle, where, cpl.index, status_name(cpl.status), cpl.rows,
             status_name(e.result.status), bound, e.result.rows, e.result.pairs.size(),
             e.desc.out_size);
    if (cpl.cookie != e.desc.cookie)
      $fatal(1, "%s: cookie %08h, expected %08h", where, cpl.cookie, e.desc.cookie);
    if (cpl.index != e.index) $fatal(1, "%s: index %0d, expected %0d", where, cpl.index, e.index);
    if (cpl.ctx != 8'(c)) $fatal(1, "%s: context field %0d", where, cpl.ctx);
    if (cpl.phase != cpl_phase(tail, ring_log2[c]))
      $fatal(1, "%s: phase %0d, expected %0d", where, cpl.phase, cpl_phase(tail, ring_log2[c]));
    if (image.rd(addr + 'h12, 6) != 0 || image.rd(addr + 'h18, 8) != 0)
      $fatal(1, "%s: bytes 0x12 to 0x1F not zero", where);
    // an abort that meets the job's normal end may leave it ST_OK
    if (e.allow_ok && cpl.status == ST_OK) begin
      e.result.status = ST_OK;
      e.result.rows = u64_t'(e.result.pairs.size());
      e.result.rows_exact = 1'b1;
      e.result.pairs_exact = 1'b1;
    end
    if (cpl.status != e.result.status)
      $fatal(1, "%s: status %s, expected %s", where, status_name(cpl.status),
             status_name(e.result.status));
    capacity = e.desc.out_size / PAIR_BYTES;
    if (e.result.rows_exact ? cpl.rows != e.result.rows :
        (cpl.rows > e.result.rows || cpl.rows > capacity))
      $fatal(1, "%s: rows %0d, expected %s%0d", where, cpl.rows,
             e.result.rows_exact ? "" : "at most ", e.result.rows);

    // written pairs and the untouched rest of the buffer
    if (e.check_output) begin
      for (u64_t n = 0; n < cpl.rows; n++) seen.push_back(image.rd(e.desc.out_addr + 8 * n, 8));
      if (compare_pairs(e.result.pairs, seen, e.result.pairs_exact, where) != 0)
        $fatal(1, "%s: output pairs differ from the model", where);
      // the record that did not fit may leave bytes inside the buffer
      for (u64_t a = e.desc.out_addr + 8 * cpl.rows; a < e.desc.out_addr + e.desc.out_size + 64;
           a++) begin
        if (cpl.status == ST_OUT_OVERFLOW && a < e.desc.out_addr + e.desc.out_size) continue;
        if (image.rd8(a) != POISON)
          $fatal(1, "%s: byte at %h written beyond the reported rows", where, a);
      end
    end
    jobs_done[c]++;
  endtask

  // The RING_LOG2 write takes effect some cycles before its response, so a
  // read can show either ring until the bookkeeping follows. A read that
  // overlaps the write in any way is made again once the write is counted.
  task automatic read_cq_tail(int c, output bit [15:0] tail);
    /* verilator no_inline_task */
    bit [31:0] data;
    int        resets;
    bit        overlap;
    do begin
      while (ring_resetting[c]) @(posedge clk);
      resets = ring_resets[c];
      reg_read(creg(c, CTX_CQ_TAIL), data);
      overlap = ring_resetting[c] || resets != ring_resets[c];
    end while (overlap);
    tail = data[15:0];
  endtask

  // One per open context; consumes completions as CQ_TAIL moves
  task automatic collector(int c);
    /* verilator no_inline_task */
    bit [31:0] data;
    bit [15:0] tail;
    collectors_running++;
    while (!collectors_stop) begin
      if (irq_mode[c]) begin
        while (!irq[c] && !collectors_stop) @(posedge clk);
        if (collectors_stop) break;
        reg_read(creg(c, CTX_IRQ_STATUS), data);
        if (data != 0) reg_write(creg(c, CTX_IRQ_STATUS), data);
        if (data & IRQ_FAULT) $fatal(1, "%s: unexpected ring fault on ctx %0d", test_name, c);
      end else begin
        wait_cycles(50);
      end
      read_cq_tail(c, tail);
      while (cq_seen[c] != tail) begin
        check_completion(c, cq_seen[c]);
        cq_seen[c]++;
      end
      if (!hold_head[c] && head_written[c] != cq_seen[c]) begin
        reg_write(creg(c, CTX_CQ_HEAD), 32'(cq_seen[c]));
        head_written[c] = cq_seen[c];
      end
    end
    collector_on[c] = 1'b0;
    collectors_running--;
  endtask

  task automatic stop_collectors();
    /* verilator no_inline_task */
    collectors_stop = 1'b1;
    while (collectors_running != 0) @(posedge clk);
    while (!u_host.idle()) @(posedge clk);
    collectors_stop = 1'b0;
  endtask

  // Put one descriptor on the ring; the doorbell is optional so a test can batch
  task automatic enqueue(int c, desc_t desc, bit ring = 1'b1, bit wait_space = 1'b1,
                         output job_expect e);
    /* verilator no_inline_task */
    u64_t addr;
    if (wait_space) while (16'(sw_tail[c] - cq_seen[c]) >= 16'(ring_size(c))) @(posedge clk);
    addr = sq_base[c] + u64_t'(DESC_BYTES) * u64_t'(sw_tail[c] & 16'(ring_size(c) - 1));
    image.write_desc(addr, desc);
    e = new();
    e.desc = desc;
    e.index = sw_tail[c];
    e.result = job_model::run_job(image, desc, fence[c], BANKS, PARTS);
    exp_q[c].push_back(e);
    cpl_expect(c, sw_tail[c], desc.cookie);
    sw_tail[c]++;
    if (ring) reg_write(creg(c, CTX_SQ_TAIL), 32'(sw_tail[c]));
  endtask

  task automatic submit(int c, desc_t desc);
    /* verilator no_inline_task */
    job_expect e;
    enqueue(c, desc, 1'b1, 1'b1, e);
  endtask

  task automatic wait_all_done();
    /* verilator no_inline_task */
    bit busy;
    do begin
      busy = 1'b0;
      for (int c = 0; c < CTXS; c++) busy |= exp_q[c].size() != 0;
      if (busy) wait_cycles(50);
    end while (busy);
  endtask

  // Quiet period, then no stray completion, no job left and no bus traffic
  task automatic end_checks();
    /* verilator no_inline_task */
    bit [31:0] data;
    wait_all_done();
    wait_cycles(3000);
    for (int c = 0; c < CTXS; c++) begin
      if (collector_on[c]) begin
        reg_read(creg(c, CTX_CQ_TAIL), data);
        if (data[15:0] != cq_seen[c])
          $fatal(1, "%s: ctx %0d wrote %0d completions, %0d expected", test_name, c, data[15:0],
                 cq_seen[c]);
        reg_read(creg(c, CTX_STATUS), data);
        if (data & STATUS_BUSY) $fatal(1, "%s: ctx %0d still busy", test_name, c);
      end
    end
    reg_read(REG_SLOT_STATUS, data);
    if (data != 0) $fatal(1, "%s: SLOT_STATUS %08h at the end", test_name, data);
    if (!u_mem.idle()) $fatal(1, "%s: memory transactions still outstanding", test_name);
    if (u_mem.watch_hits(outside_watch) != 0)
      $fatal(1, "%s: %0d accesses outside every window", test_name,
             u_mem.watch_hits(outside_watch));
    u_mem.report(test_name);
    $display("%s: %0d completion writes, each matched to one submitted job", test_name,
             cpl_total_writes());
  endtask

  task automatic finish_test();
    /* verilator no_inline_task */
    end_checks();
    if (missed_target != "") $fatal(1, "%s", missed_target);
    $display("TEST PASSED");
    $finish;
  endtask

  // A rate or isolation test that misses its target still runs to the end
  // checks, and the first miss is reported only after they pass.
  function automatic void miss_target(string message);
    $display("[%0d] %s", cycle, message);
    if (missed_target == "") missed_target = message;
  endfunction

  // Watches every key column and bitmap of one side of a job
  function automatic void watch_columns(desc_t desc, ref int handles[$]);
    plan_t plan;
    plan = image.read_plan(desc.plan_addr);
    for (int side = 0; side < 2; side++) begin
      u64_t chunk_table;
      u64_t rows;
      chunk_table = side == 0 ? desc.build_table : desc.probe_table;
      rows = u64_t'(side == 0 ? desc.build_rows : desc.probe_rows);
      for (int i = 0; i < int'(plan.keys) && i < 4; i++) begin
        column_ref_t entry;
        entry = image.read_column_ref(chunk_table, i);
        if (rows != 0 && entry.data < OUTSIDE_BASE) begin
          handles.push_back(u_mem.add_watch(entry.data,
                                            entry.data + rows * u64_t'(plan.col_width[i]) - 1));
          if (entry.valid != 0) handles.push_back(u_mem.add_watch(entry.valid, entry.valid + rows / 8));
        end
      end
    end
  endfunction

  function automatic int watched_hits(int handles[$]);
    int hits = 0;
    foreach (handles[i]) hits += u_mem.watch_hits(handles[i]);
    return hits;
  endfunction

  // ===========================================================================
  // Tests: joins on chip
  // ===========================================================================


  task automatic open_all(bit use_irq = 1'b1);
    /* verilator no_inline_task */
    for (int c = 0; c < CTXS; c++) ctx_open(c, 4, $urandom_range(15, 1), use_irq);
  endtask

  task automatic test_smoke();
    /* verilator no_inline_task */
    gen_t g;
    ctx_open(0);
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), 100, 200);
    g.null_pct = 0;
    submit(0, jobs.make_join(0, g));
    finish_test();
  endtask

  task automatic test_join_types();
    /* verilator no_inline_task */
    int n = 0;
    open_all();
    for (int jt = 0; jt <= 5; jt++) begin
      for (int f = 0; f < 10; f++) begin
        gen_t g;
        int   rows_b;
        int   rows_p;
        rows_b = roll(10) ? 0 : $urandom_range(250, 1);
        rows_p = roll(10) ? 0 : $urandom_range(250, 1);
        g = gen_default(join_plan(8'(jt), FORMAT_TYPE[f], FORMAT_WIDTH[f], 1'($urandom)),
                        rows_b, rows_p);
        submit(n % CTXS, jobs.make_join(n % CTXS, g));
        n++;
      end
    end
    finish_test();
  endtask

  task automatic test_multi_key();
    /* verilator no_inline_task */
    open_all();
    for (int n = 0; n < 48; n++) begin
      gen_t g;
      int   rows;
      rows = $urandom_range(400);
      g = gen_default(sized_plan(8'($urandom_range(5)), rows), rows, $urandom_range(400));
      g.special_pct = 20;
      submit(n % CTXS, jobs.make_join(n % CTXS, g));
    end
    finish_test();
  endtask

  task automatic test_dup_keys();
    /* verilator no_inline_task */
    open_all();
    for (int n = 0; n < 36; n++) begin
      gen_t g;
      int   rows;
      rows = $urandom_range(400, 8);
      g = gen_default(n < 12 ? join_plan(8'(n % 6), CT_UNSIGNED, 8, 1'b0) :
                          sized_plan(8'(n % 6), rows), rows, $urandom_range(600, 1));
      g.pool = rows / 4 + 1;
      g.match_pct = 80;
      submit(n % CTXS, jobs.make_join(n % CTXS, g));
    end
    finish_test();
  endtask

  task automatic test_random_sizes();
    /* verilator no_inline_task */
    int sizes[] = '{0, 1, 2, 3, 4, 5, 7, 8, 15, 16, 17, 63, 64, 65, 255, 256, 257, 511, 512, 513,
                    1023, 1024, 1025, 2047, 2048, 2049};
    open_all();
    for (int n = 0; n < 40; n++) begin
      gen_t g;
      int   rows_b;
      int   rows_p;
      rows_b = roll(70) ? sizes[$urandom_range(sizes.size() - 1)] : $urandom_range(3000);
      rows_p = roll(70) ? sizes[$urandom_range(sizes.size() - 1)] : $urandom_range(3000);
      if (rows_b > BANKS * ROWS_PER_BANK) rows_b = BANKS * ROWS_PER_BANK;
      g = gen_default(sized_plan(8'($urandom_range(5)), rows_b), rows_b, rows_p);
      submit(n % CTXS, jobs.make_join(n % CTXS, g));
    end
    finish_test();
  endtask

  // Integer and float keys, null, NaN and both zeros on both sides
  task automatic test_null_nan();
    /* verilator no_inline_task */
    int n = 0;
    open_all();
    for (int jt = 0; jt <= 5; jt++) begin
      for (int shape = 0; shape < 6; shape++) begin
        plan_t plan;
        gen_t  g;
        case (shape)
          0: plan = join_plan(8'(jt), CT_UNSIGNED, 4, 1'b1);
          1: plan = join_plan(8'(jt), CT_SIGNED, 8, 1'b1);
          2: plan = join_plan(8'(jt), CT_FLOAT, 4, 1'b1);
          3: plan = join_plan(8'(jt), CT_FLOAT, 8, 1'b1);
          4: begin
            plan = join_plan(8'(jt), CT_FLOAT, 8, 1'b1);
            plan.keys = 2;
            plan.col_type[1] = CT_SIGNED;
            plan.col_width[1] = 4;
            plan.col_flags[1] = CF_NULLABLE;
          end
          default: begin
            plan = join_plan(8'(jt), CT_FLOAT, 4, 1'b0);
            plan.keys = 3;
            plan.col_type[1] = CT_UNSIGNED;
            plan.col_width[1] = 2;
            plan.col_flags[1] = CF_NULLABLE;
            plan.col_type[2] = CT_FLOAT;
            plan.col_width[2] = 8;
            plan.col_flags[2] = CF_NULLABLE | CF_DESCENDING;
          end
        endcase
        g = gen_default(plan, $urandom_range(150, 40), $urandom_range(150, 40));
        g.pool = 12;
        g.special_pct = 70;
        g.null_pct = 25;
        g.match_pct = 60;
        submit(n % CTXS, jobs.make_join(n % CTXS, g));
        n++;
      end
    end
    finish_test();
  endtask

  task automatic test_null_key();
    /* verilator no_inline_task */
    gen_t g;
    ctx_open(0);
    ctx_open(1);
    for (int side = 1; side <= 2; side++) begin
      g = gen_default(join_plan(8'($urandom_range(5)), CT_SIGNED, 4, 1'b0), 300, 300);
      g.bad_null_side = side;
      submit(0, jobs.make_join(0, g));
      if (exp_q[0][$].result.status != ST_NULL_KEY) $fatal(1, "%s: model missed the null", test_name);
      g = gen_default(random_join_plan(8'($urandom_range(5))), 200, 200);
      submit(1, jobs.make_join(1, g));
    end
    g = gen_default(join_plan(JT_FULL, CT_FLOAT, 8, 1'b1), 200, 200);
    submit(0, jobs.make_join(0, g));
    finish_test();
  endtask

  typedef struct {
    int build_rows;
    int in_bucket;
    bit equal;
  } bucket_case_t;

  task automatic test_bucket_full();
    /* verilator no_inline_task */
    bucket_case_t cases[] = '{'{5, 5, 1'b1}, '{5, 5, 1'b0}, '{5, 4, 1'b0}, '{3000, 5, 1'b0},
                       '{3000, 4, 1'b0}};
    ctx_open(0);
    foreach (cases[k]) begin
      plan_t plan;
      desc_t desc;
      int    group_log2;
      int    target;
      int    fill[int];
      u64_t  keys[$];
      bit    valid[$][4];
      tuple_t build[$];
      u64_t  data_addr[4];
      u64_t  valid_addr[4];
      gen_t  g;
      plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
      g = gen_default(plan, cases[k].build_rows, 0);
      g.unaligned = 1'b0;
      g.bitmap_pct = 0;
      group_log2 = bank_group_log2(u64_t'(cases[k].build_rows), BANKS);

      // the chosen keys share one bucket, the rest stay below four a bucket
      keys.push_back(rand64());
      target = bucket_of(put_bytes('0, 0, 8, keys[0]), group_log2);
      while (keys.size() < cases[k].in_bucket) begin
        u64_t key;
        key = cases[k].equal ? keys[0] : rand64();
        if (bucket_of(put_bytes('0, 0, 8, key), group_log2) == target) keys.push_back(key);
      end
      fill[target] = BUCKET_SLOTS;
      while (keys.size() < cases[k].build_rows) begin
        u64_t key;
        int   bucket;
        key = rand64();
        bucket = bucket_of(put_bytes('0, 0, 8, key), group_log2);
        if (!fill.exists(bucket)) fill[bucket] = 0;
        if (fill[bucket] < BUCKET_SLOTS - 1) begin
          fill[bucket]++;
          keys.push_back(key);
        end
      end
      keys.shuffle();
      foreach (keys[r]) begin
        tuple_t tuple;
        bit     bits[4];
        tuple = '{keys[r], 0, 0, 0};
        bits = '{1, 1, 1, 1};
        build.push_back(tuple);
        valid.push_back(bits);
      end
      desc = '0;
      desc.plan_addr = jobs.alloc(0, PLAN_BYTES, 64);
      image.write_plan(desc.plan_addr, plan);
      desc.build_table = jobs.lay_side(0, g, build, valid, data_addr, valid_addr);
      desc.probe_table = jobs.lay_side(0, g, build, valid, data_addr, valid_addr);
      desc.build_rows = 32'(build.size());
      desc.probe_rows = 32'(build.size());
      desc.cookie = $urandom;
      desc.out_size = 8 * u64_t'(build.size()) * u64_t'(cases[k].in_bucket);
      desc.out_addr = jobs.alloc(0, desc.out_size + 64, 64);
      image.fill(desc.out_addr, desc.out_size + 64, POISON);
      submit(0, desc);
      // a fifth row of one bucket spills it to the chain log and the job runs
      if (exp_q[0][$].result.status != ST_OK)
        $fatal(1, "%s: case %0d not set up as intended, model status %s", test_name, k,
               status_name(exp_q[0][$].result.status));
    end
    finish_test();
  endtask

  // ===========================================================================
  // Tests: contexts, plans and windows
  // ===========================================================================

  task automatic test_multi_ctx();
    /* verilator no_inline_task */
    for (int c = 0; c < CTXS; c++) ctx_open(c, 3, c % 16, c % 2 == 0);
    for (int n = 0; n < 6 * CTXS; n++) begin
      gen_t g;
      int   c;
      int   rows;
      c = $urandom_range(CTXS - 1);
      rows = $urandom_range(600, 50);
      g = gen_default(sized_plan(8'($urandom_range(5)), rows), rows, $urandom_range(600, 50));
      submit(c, jobs.make_join(c, g));
    end
    finish_test();
  endtask

  task automatic test_back_to_back();
    /* verilator no_inline_task */
    ctx_open(0, 2, 1, 1'b0);
    for (int n = 0; n < 24; n++) begin
      gen_t g;
      g = gen_default(n % 2 ? random_join_plan(8'(n % 6)) :
                          join_plan(8'(n % 6), FORMAT_TYPE[n % 10], FORMAT_WIDTH[n % 10],
                                    1'($urandom)), $urandom_range(300), $urandom_range(300));
      submit(0, jobs.make_join(0, g));
    end
    finish_test();
  endtask

  // Background stream on one context until told to stop
  task automatic stream(int c, int count);
    /* verilator no_inline_task */
    streams_running++;
    for (int n = 0; n < count && !streams_stop; n++) begin
      gen_t g;
      int   rows;
      rows = $urandom_range(400, 20);
      g = gen_default(sized_plan(8'($urandom_range(5)), rows), rows, $urandom_range(400, 20));
      submit(c, jobs.make_join(c, g));
    end
    streams_running--;
  endtask

  task automatic test_commit_race();
    /* verilator no_inline_task */
    for (int c = 0; c < CTXS; c++) ctx_open(c, 3, $urandom_range(4, 1));
    fork
      for (int c = 1; c < CTXS; c++) begin
        automatic int ctx = c;
        fork
          stream(ctx, 6);
        join_none
      end
    join_none
    for (int n = 0; n < 30; n++) begin
      gen_t  g;
      desc_t desc;
      g = gen_default(random_join_plan(8'(n % 6)), $urandom_range(200, 10), $urandom_range(200, 10));
      desc = jobs.make_join(0, g);
      wait_cycles($urandom_range(n % 3 == 0 ? 40 : 700));
      submit(0, desc);
    end
    finish_test();
  endtask

  task automatic test_window_change();
    /* verilator no_inline_task */
    localparam int C = 1;
    gen_t      g;
    desc_t     desc;
    int        probe_watch;
    int        data_watch;
    u64_t      ring_window;
    u64_t      column;
    for (int c = 0; c < 4; c++) ctx_open(c);
    fork
      stream(0, 8);
      stream(2, 8);
      stream(3, 8);
    join_none
    ring_window = 64'h1_0000;

    // a long job keeps its granted window while the live one shrinks
    u_mem.set_latency(100, 400);
    g = gen_default(join_plan(JT_LEFT, CT_UNSIGNED, 8, 1'b0), 1500, 6000);
    desc = jobs.make_join(C, g);
    column = image.read_column_ref(desc.probe_table, 0).data;
    probe_watch = u_mem.add_watch(column, column + 8 * 6000 - 1);
    submit(C, desc);
    while (u_mem.watch_hits(probe_watch) == 0) @(posedge clk);
    set_window(C, region_of(C), ring_window);

    // the next job is refused before any access
    g = gen_default(join_plan(JT_INNER, CT_SIGNED, 4, 1'b0), 100, 100);
    desc = jobs.make_join(C, g);
    wait_all_done();
    data_watch = u_mem.add_watch(desc.plan_addr, jobs.heap[C]);
    submit(C, desc);
    if (exp_q[C][0].result.status != ST_WINDOW) $fatal(1, "%s: model accepted the job", test_name);
    wait_all_done();
    if (u_mem.watch_hits(data_watch) != 0) $fatal(1, "%s: refused job reached memory", test_name);

    // three staged words change nothing until WIN_SIZE_HI
    reg_write(creg(C, CTX_WIN_BASE_LO), region_of(C));
    reg_write(creg(C, CTX_WIN_BASE_HI), region_of(C) >> 32);
    reg_write(creg(C, CTX_WIN_SIZE_LO), REGION_SIZE);
    u_host.read_expect(creg(C, CTX_WIN_SIZE_LO), 32'(REGION_SIZE));
    u_host.read_expect(creg(C, CTX_WIN_BASE_HI), 32'(region_of(C) >> 32));
    desc = jobs.make_join(C, g);
    submit(C, desc);
    if (exp_q[C][0].result.status != ST_WINDOW) $fatal(1, "%s: model accepted the job", test_name);
    wait_all_done();
    reg_write(creg(C, CTX_WIN_SIZE_HI), REGION_SIZE >> 32);
    fence[C].win_size = REGION_SIZE;
    g = gen_default(random_join_plan(JT_FULL), 300, 300);
    submit(C, jobs.make_join(C, g));
    wait_all_done();

    // Alternate between two windows that both hold the context's data while
    // jobs are granted; any mix of their words leaves the data outside.
    u_mem.set_latency(50, 400);
    fork
      stream(C, 14);
    join_none
    for (int n = 0; n < 8; n++) begin
      u64_t base;
      u64_t size;
      wait_cycles($urandom_range(400, 50));
      if (n % 2 == 0) begin
        base = 64'h0000_003F_FF00_0000;
        size = region_of(C) + REGION_SIZE + REGION_SIZE - base;
      end else begin
        base = region_of(C);
        size = REGION_SIZE;
      end
      reg_write(creg(C, CTX_WIN_BASE_LO), base[31:0]);
      wait_cycles($urandom_range(60));
      reg_write(creg(C, CTX_WIN_BASE_HI), base[63:32]);
      wait_cycles($urandom_range(60));
      reg_write(creg(C, CTX_WIN_SIZE_LO), size[31:0]);
      wait_cycles($urandom_range(60));
      reg_write(creg(C, CTX_WIN_SIZE_HI), size[63:32]);
    end
    finish_test();
  endtask

  // Each case moves one piece of an inner join where no window reaches
  task automatic test_window_violation();
    /* verilator no_inline_task */
    localparam int V = CTXS - 1;
    localparam int CASES = 10;
    int          watches[CASES];
    gen_t        g;
    desc_t       desc;
    column_ref_t entry;
    u64_t        moved;
    u64_t        bytes;
    ctx_open(0);
    ctx_open(V);
    fork
      stream(0, 8);
    join_none
    for (int k = 0; k < CASES; k++) begin
      g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 2, 1'b1), 200, 200);
      g.null_pct = 5;
      g.bitmap_pct = 100;
      desc = jobs.make_join(V, g);
      case (k)
        0: begin
          moved = jobs.alloc_outside(PLAN_BYTES);
          for (int b = 0; b < PLAN_BYTES; b++) image.wr8(moved + b, image.rd8(desc.plan_addr + b));
          desc.plan_addr = moved;
          bytes = PLAN_BYTES;
        end
        1, 2: begin
          u64_t source;
          source = (k == 1) ? desc.build_table : desc.probe_table;
          moved = jobs.alloc_outside(TABLE_BYTES);
          for (int b = 0; b < TABLE_BYTES; b++) image.wr8(moved + b, image.rd8(source + b));
          if (k == 1) desc.build_table = moved;
          else desc.probe_table = moved;
          bytes = TABLE_BYTES;
        end
        3, 4, 5, 6: begin
          u64_t table_addr;
          table_addr = (k < 5) ? desc.build_table : desc.probe_table;
          entry = image.read_column_ref(table_addr, 0);
          if (k % 2 == 1) begin
            bytes = 400;
            moved = jobs.alloc_outside(bytes) + (entry.data & 63);
            for (int b = 0; b < bytes; b++) image.wr8(moved + b, image.rd8(entry.data + b));
            image.write_column_ref(table_addr, 0, moved, entry.valid);
          end else begin
            bytes = 32;
            moved = jobs.alloc_outside(bytes) + (entry.valid & 7);
            for (int b = 0; b < bytes; b++) image.wr8(moved + b, image.rd8(entry.valid + b));
            image.write_column_ref(table_addr, 0, entry.data, moved);
          end
        end
        7: begin
          moved = jobs.alloc_outside(desc.out_size + 64);
          image.fill(moved, desc.out_size + 64, POISON);
          desc.out_addr = moved;
          bytes = desc.out_size + 64;
        end
        8: begin
          // starts inside the window and ends past its last byte
          entry = image.read_column_ref(desc.build_table, 0);
          bytes = 400;
          moved = region_of(V) + REGION_SIZE - bytes / 2 + 3;
          for (int b = 0; b < bytes; b++) image.wr8(moved + b, image.rd8(entry.data + b));
          image.write_column_ref(desc.build_table, 0, moved, entry.valid);
          moved = region_of(V) + REGION_SIZE;
        end
        default: begin
          // inside the window but also inside the scratch region
          wait_all_done();
          reg_write(creg(0, CTX_CTRL), 0);
          reg_write(creg(V, CTX_CTRL), 0);
          poll_until(REG_SLOT_STATUS, '1, 0);
          entry = image.read_column_ref(desc.probe_table, 0);
          moved = entry.data & ~u64_t'(4095);
          bytes = 8192;
          reg_write(REG_SCRATCH_BASE_LO, moved[31:0]);
          reg_write(REG_SCRATCH_BASE_HI, moved[63:32]);
          reg_write(REG_SCRATCH_PAGES, 2);
          u_host.read_expect(REG_SCRATCH_PAGES, 2, 32'hFFFF);
          fence[V].scratch_base = moved;
          fence[V].scratch_bytes = bytes;
          reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
          reg_write(creg(V, CTX_CTRL), CTRL_ENABLE);
        end
      endcase
      watches[k] = u_mem.add_watch(moved, moved + bytes - 1);
      submit(V, desc);
      if (exp_q[V][$].result.status != ST_WINDOW)
        $fatal(1, "%s: case %0d not outside the window in the model", test_name, k);
      if (k != 7) begin
        exp_q[V][$].result.rows = 0;
        exp_q[V][$].result.rows_exact = 1'b1;
      end else begin
        exp_q[V][$].check_output = 1'b0;
      end
    end
    wait_all_done();
    for (int k = 0; k < CASES; k++) begin
      if (u_mem.watch_hits(watches[k]) != 0)
        $fatal(1, "%s: case %0d reached memory outside the window", test_name, k);
    end
    finish_test();
  endtask

  task automatic test_plan_invalid();
    /* verilator no_inline_task */
    localparam int CASES = 16;
    int watches[$];
    ctx_open(0);
    for (int k = 0; k < CASES; k++) begin
      gen_t  g;
      plan_t plan;
      desc_t desc;
      plan = join_plan(JT_LEFT, CT_UNSIGNED, 4, 1'b0);
      case (k)
        0: plan.op = 2;
        1: plan.join_type = 6;
        2: plan.keys = 0;
        3: plan.keys = 5;
        4: plan.col_type[0] = 3;
        5: plan.col_width[0] = 3;
        6: plan.col_width[0] = 16;
        7: begin
          plan.col_type[0] = CT_FLOAT;
          plan.col_width[0] = 1;
        end
        8: plan.col_flags[0] = 8'h04;
        9: plan.col_flags[0] = 8'h80;
        10: plan.fanout = 3;
        11: plan.fanout = 16'(2 * PARTS);
        12: begin
          plan.keys = 3;
          plan.col_width = {8'd0, 8'd8, 8'd8, 8'd1};
        end
        13: begin
          plan.op = OP_SORT;
          plan.keys = 2;
          plan.col_width = {8'd0, 8'd0, 8'd8, 8'd4};
          plan.col_flags[1] = CF_NULLABLE;
        end
        14: begin
          plan.keys = 2;
          plan.col_type[1] = CT_FLOAT;
          plan.col_width[1] = 2;
        end
        default: plan.fanout = 16'hFFFF;
      endcase

      // keys past the first need columns too, so lay out a valid twin and patch the plan
      g = gen_default(join_plan(JT_LEFT, CT_UNSIGNED, 4, 1'b0), 100, 100);
      if (plan.keys > 1 && plan.keys <= 4) begin
        g.plan = plan;
        g.plan.op = OP_JOIN;
        for (int i = 0; i < 4; i++) begin
          if (!(g.plan.col_width[i] inside {8'd1, 8'd2, 8'd4, 8'd8})) g.plan.col_width[i] = 8;
          if (g.plan.col_type[i] == CT_FLOAT && g.plan.col_width[i] < 4) g.plan.col_width[i] = 4;
        end
      end
      desc = jobs.make_join(0, g);
      watch_columns(desc, watches);
      image.write_plan(desc.plan_addr, plan);
      submit(0, desc);
      if (exp_q[0][$].result.status != ST_PLAN_INVALID)
        $fatal(1, "%s: case %0d valid in the model", test_name, k);
    end

    // plans on the edge of the rules are accepted
    for (int k = 0; k < 3; k++) begin
      gen_t  g;
      plan_t plan;
      plan = join_plan(JT_FULL, CT_FLOAT, 8, 1'b1);
      plan.col_flags[0] = CF_NULLABLE | CF_DESCENDING;
      if (k == 0) begin
        plan.keys = 4;
        plan.col_type = {CT_UNSIGNED, CT_SIGNED, CT_FLOAT, CT_FLOAT};
        plan.col_width = {8'd2, 8'd2, 8'd4, 8'd8};
      end
      if (k == 1) plan.fanout = 1;
      g = gen_default(plan, 150, 150);
      submit(0, jobs.make_join(0, g));
    end
    wait_all_done();
    if (watched_hits(watches) != 0) $fatal(1, "%s: an invalid plan read its columns", test_name);
    finish_test();
  endtask

  // ===========================================================================
  // Tests: errors, faults and aborts
  // ===========================================================================

  task automatic test_slverr_col();
    /* verilator no_inline_task */
    ctx_open(0);
    ctx_open(1);
    fork
      stream(1, 10);
    join_none
    for (int k = 0; k < 6; k++) begin
      gen_t        g;
      desc_t       desc;
      column_ref_t entry;
      g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b1), 300, 300);
      g.bitmap_pct = 100;
      desc = jobs.make_join(0, g);
      case (k)
        0: begin
          entry = image.read_column_ref(desc.build_table, 0);
          u_mem.add_error(entry.data, entry.data + 1199, 1'b1, 1'b0, 0, -1);
        end
        1: begin
          entry = image.read_column_ref(desc.probe_table, 0);
          u_mem.add_error(entry.data + 600, entry.data + 1199, 1'b1, 1'b0, 0, -1);
        end
        2: begin
          entry = image.read_column_ref(desc.build_table, 0);
          u_mem.add_error(entry.valid, entry.valid + 37, 1'b1, 1'b0, 0, -1);
        end
        3: u_mem.add_error(desc.plan_addr, desc.plan_addr + 63, 1'b1, 1'b0, 0, -1);
        4: u_mem.add_error(desc.probe_table, desc.probe_table + 63, 1'b1, 1'b0, 0, -1);
        default: u_mem.add_error(desc.out_addr, desc.out_addr + desc.out_size, 1'b0, 1'b1, 0, -1);
      endcase
      submit(0, desc);
      exp_q[0][$].result.status = ST_MEM_ERROR;
      exp_q[0][$].result.rows_exact = 1'b0;
      exp_q[0][$].result.pairs_exact = 1'b0;
      if (k == 0 || k == 2 || k == 3 || k == 4) begin
        exp_q[0][$].result.rows = 0;
        exp_q[0][$].result.rows_exact = 1'b1;
      end
      if (k == 5) exp_q[0][$].check_output = 1'b0;
      g = gen_default(random_join_plan(8'($urandom_range(5))), 100, 100);
      submit(0, jobs.make_join(0, g));
    end
    finish_test();
  endtask

  task automatic expect_fault(int c, string what);
    /* verilator no_inline_task */
    bit [31:0] data;
    poll_until(creg(c, CTX_STATUS), STATUS_FAULT, STATUS_FAULT);
    u_host.read_expect(creg(c, CTX_CTRL), 0, CTRL_ENABLE);
    u_host.read_expect(creg(c, CTX_IRQ_STATUS), IRQ_FAULT, IRQ_FAULT);
    wait_cycles(2);
    if (!irq[c]) $fatal(1, "%s: %s: interrupt low with FAULT enabled", test_name, what);
    u_host.read_expect(REG_IRQ_SUMMARY, 32'(1) << c, 32'(1) << c);
    reg_write(creg(c, CTX_IRQ_STATUS), IRQ_FAULT | IRQ_DONE | IRQ_ERROR);
    wait_cycles(3);
    if (irq[c]) $fatal(1, "%s: %s: interrupt stays high after clear", test_name, what);
    reg_read(creg(c, CTX_CQ_TAIL), data);
    if (data[15:0] != cq_seen[c]) $fatal(1, "%s: %s: completion written", test_name, what);
    $display("[%0d] %s: ring fault seen (%s)", cycle, test_name, what);
  endtask

  task automatic recover(int c);
    /* verilator no_inline_task */
    ctx_restart(c);
    u_host.read_expect(creg(c, CTX_STATUS), 0, STATUS_FAULT);
    set_window(c, region_of(c), REGION_SIZE);
  endtask

  task automatic test_ring_fault();
    /* verilator no_inline_task */
    gen_t      g;
    desc_t     desc;
    job_expect e;
    int        plan_watch;
    for (int c = 0; c < 3; c++) ctx_open(c, 4, 1, c != 0);
    reg_write(creg(0, CTX_IRQ_ENABLE), IRQ_FAULT);
    fork
      stream(1, 12);
      stream(2, 12);
    join_none

    // error response on the descriptor read
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), 100, 100);
    desc = jobs.make_join(0, g);
    plan_watch = u_mem.add_watch(desc.plan_addr, desc.plan_addr + 63);
    u_mem.add_error(sq_base[0], sq_base[0] + 63, 1'b1, 1'b0, 0, -1);
    enqueue(0, desc, 1'b1, 1'b1, e);
    expect_fault(0, "descriptor SLVERR");
    if (u_mem.watch_hits(plan_watch) != 0) $fatal(1, "%s: faulted descriptor ran", test_name);
    u_mem.clear_errors();
    recover(0);
    submit(0, jobs.make_join(0, g));
    wait_all_done();

    // descriptor outside the window
    set_window(0, region_of(0) + HEAP_OFFSET, REGION_SIZE - HEAP_OFFSET);
    desc = jobs.make_join(0, g);
    plan_watch = u_mem.add_watch(sq_base[0], sq_base[0] + 64 * 16 - 1);
    enqueue(0, desc, 1'b1, 1'b1, e);
    expect_fault(0, "descriptor outside window");
    if (u_mem.watch_hits(plan_watch) != 0) $fatal(1, "%s: refused descriptor read issued", test_name);
    recover(0);
    submit(0, jobs.make_join(0, g));
    wait_all_done();

    // error response on the completion write
    u_mem.add_error(cq_base[0] + 32 * u64_t'(cq_seen[0] & 16'(ring_size(0) - 1)),
                    cq_base[0] + 32 * u64_t'(cq_seen[0] & 16'(ring_size(0) - 1)) + 31, 1'b0,
                    1'b1, 0, -1);
    enqueue(0, jobs.make_join(0, g), 1'b1, 1'b1, e);
    expect_fault(0, "completion SLVERR");
    u_mem.clear_errors();
    recover(0);
    submit(0, jobs.make_join(0, g));
    wait_all_done();

    // completion ring outside the window
    set_window(0, region_of(0), CQ_OFFSET);
    plan_watch = u_mem.add_watch(cq_base[0], cq_base[0] + 32 * 16 - 1);
    enqueue(0, jobs.make_join(0, g), 1'b1, 1'b1, e);
    expect_fault(0, "completion outside window");
    if (u_mem.watch_hits(plan_watch) != 0) $fatal(1, "%s: refused completion write issued", test_name);
    recover(0);

    // doorbell past the ring size
    reg_write(creg(0, CTX_SQ_TAIL), 32'(ring_size(0) + 1));
    expect_fault(0, "doorbell overflow");
    recover(0);
    submit(0, jobs.make_join(0, g));
    finish_test();
  endtask

  // Rings set up again in mid-traffic on up to three contexts, each time with
  // a new size and new bases, while another context streams. Each rewrite
  // waits for STATUS.BUSY to clear, and the descriptors still in the old ring
  // are dropped with it.
  int rewrites_running = 0;

  task automatic rewrite_loop(int c, int rounds);
    /* verilator no_inline_task */
    rewrites_running++;
    for (int round = 0; round < rounds; round++) begin
      job_expect e;
      for (int n = $urandom_range(5, 1); n > 0; n--) begin
        gen_t g;
        int   rows;
        rows = $urandom_range(300, 20);
        g = gen_default(sized_plan(8'($urandom_range(5)), rows), rows, $urandom_range(300, 20));
        enqueue(c, jobs.make_join(c, g), 1'b1, 1'b1, e);
      end
      wait_cycles($urandom_range(4000, 100));
      ctx_restart(c, $urandom_range(4, 1), 64 * u64_t'($urandom_range(64)),
                  CQ_OFFSET + 32 * u64_t'($urandom_range(255)));
    end
    stream(c, 3);
    rewrites_running--;
  endtask

  task automatic test_ring_rewrite();
    /* verilator no_inline_task */
    int active;
    active = (CTXS < 4) ? CTXS : 4;
    for (int c = 0; c < active; c++) ctx_open(c, 3, $urandom_range(3, 1), c % 2 == 0);
    fork
      stream(active - 1, 20);
    join_none
    for (int c = 0; c < active - 1; c++) begin
      automatic int ctx = c;
      fork
        rewrite_loop(ctx, 4);
      join_none
    end
    wait (rewrites_running != 0);
    while (rewrites_running != 0 || streams_running != 0) wait_cycles(50);
    finish_test();
  endtask

  // Abort with an active job and a shadow job, then run the job behind them
  task automatic test_abort();
    /* verilator no_inline_task */
    ctx_open(0, 4, 1, 1'b0);
    u_mem.set_latency(200, 400);
    u_mem.set_ready(60);
    for (int round = 0; round < 2; round++) begin
      gen_t      g;
      desc_t     desc[3];
      int        shadow_watch[$];
      bit [31:0] data;
      job_expect e;
      g = gen_default(join_plan(JT_FULL, CT_UNSIGNED, 8, 1'b0), 2000, 60000);
      g.unique_build = 1'b1;
      desc[0] = jobs.make_join(0, g);
      g = gen_default(join_plan(JT_LEFT, CT_SIGNED, 4, 1'b1), 300, 2000);
      desc[1] = jobs.make_join(0, g);
      watch_columns(desc[1], shadow_watch);
      g = gen_default(random_join_plan(JT_INNER), 300, 300);
      desc[2] = jobs.make_join(0, g);
      for (int j = 0; j < 3; j++) enqueue(0, desc[j], 1'b0, 1'b1, e);
      reg_write(creg(0, CTX_SQ_TAIL), 32'(sw_tail[0]));

      // the first job also passes through a shadow before it commits
      do reg_read(REG_SLOT_STATUS, data); while (data[7:0] == 0 || data[15:8] == 0);
      if (round == 1) wait_cycles(1500);
      reg_read(creg(0, CTX_CQ_TAIL), data);
      if (data[15:0] != cq_seen[0]) $fatal(1, "%s: first job ended before the abort", test_name);
      reg_write(creg(0, CTX_CTRL), CTRL_ENABLE | CTRL_ABORT);
      for (int j = 0; j < 2; j++) begin
        exp_q[0][j].result.status = ST_ABORTED;
        exp_q[0][j].result.rows_exact = 1'b0;
        exp_q[0][j].result.pairs_exact = 1'b0;
      end
      exp_q[0][0].allow_ok = 1'b1;
      exp_q[0][1].result.rows = 0;
      exp_q[0][1].result.rows_exact = 1'b1;
      while (exp_q[0].size() > 1) @(posedge clk);
      u_host.read_expect(creg(0, CTX_CTRL), 0);
      u_host.read_expect(creg(0, CTX_SQ_HEAD), 32'(sw_tail[0] - 1));
      wait_cycles(500);
      if (watched_hits(shadow_watch) != 0)
        $fatal(1, "%s: shadow job read its columns after the abort", test_name);
      reg_write(creg(0, CTX_CTRL), CTRL_ENABLE);
      wait_all_done();
    end
    u_mem.set_ready(100);
    stream(0, 3);
    finish_test();
  endtask

  // The aborted contexts fill every slot; the last context waits in a shadow
  task automatic test_abort_dr1();
    /* verilator no_inline_task */
    localparam int B = SLOTS;
    bit [31:0] data;
    for (int c = 0; c <= B; c++) ctx_open(c);
    u_mem.set_latency(200, 400);
    for (int c = 0; c < B; c++) begin
      gen_t g;
      g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0), 1000, 20000);
      g.unique_build = 1'b1;
      submit(c, jobs.make_join(c, g));
    end
    poll_until(REG_SLOT_STATUS, 32'((1 << SLOTS) - 1), 32'((1 << SLOTS) - 1), 5);
    begin
      gen_t g;
      g = gen_default(join_plan(JT_FULL, CT_FLOAT, 8, 1'b1), 400, 400);
      submit(B, jobs.make_join(B, g));
    end
    do reg_read(REG_SLOT_STATUS, data); while (data[15:8] == 0);
    for (int c = 0; c < B; c++) begin
      reg_write(creg(c, CTX_CTRL), CTRL_ENABLE | CTRL_ABORT);
      exp_q[c][0].result.status = ST_ABORTED;
      exp_q[c][0].result.rows_exact = 1'b0;
      exp_q[c][0].result.pairs_exact = 1'b0;
      exp_q[c][0].allow_ok = 1'b1;
    end
    wait_all_done();
    u_host.read_expect(creg(B, CTX_STATUS), 0, STATUS_FAULT);
    u_host.read_expect(creg(B, CTX_CTRL), CTRL_ENABLE, CTRL_ENABLE);
    for (int c = 0; c < B; c++) reg_write(creg(c, CTX_CTRL), CTRL_ENABLE);
    stream(0, 2);
    stream(B, 2);
    finish_test();
  endtask

  task automatic test_out_overflow();
    /* verilator no_inline_task */
    ctx_open(0);
    ctx_open(1);
    u_mem.wready_pct = 30;
    for (int n = 0; n < 16; n++) begin
      gen_t g;
      g = gen_default(n < 6 ? join_plan(8'(n % 4), CT_UNSIGNED, 2, 1'b0) :
                          random_join_plan(8'($urandom_range(5))), $urandom_range(200, 20),
                      $urandom_range(800, 50));
      g.pool = 8;
      g.match_pct = 90;
      g.overflow = 1'b1;
      submit(n % 2, jobs.make_join(n % 2, g));
      if (exp_q[n%2][$].result.status != ST_OUT_OVERFLOW && exp_q[n%2][$].result.pairs.size() != 0)
        $fatal(1, "%s: job %0d does not overflow in the model", test_name, n);
    end
    finish_test();
  endtask

  task automatic test_cq_full();
    /* verilator no_inline_task */
    gen_t      g;
    bit [31:0] data;
    job_expect e;
    ctx_open(0, 2, 1, 1'b0);
    ctx_open(1);
    fork
      stream(1, 10);
    join_none
    hold_head[0] = 1'b1;
    for (int n = 0; n < 4; n++) begin
      g = gen_default(random_join_plan(8'($urandom_range(5))), 100, 100);
      enqueue(0, jobs.make_join(0, g), 1'b1, 1'b0, e);
    end
    poll_until(creg(0, CTX_CQ_TAIL), 32'hFFFF, 4);
    poll_until(creg(0, CTX_SQ_HEAD), 32'hFFFF, 4);
    for (int n = 0; n < 4; n++) begin
      g = gen_default(random_join_plan(8'($urandom_range(5))), 100, 100);
      enqueue(0, jobs.make_join(0, g), 1'b0, 1'b0, e);
    end
    reg_write(creg(0, CTX_SQ_TAIL), 32'(sw_tail[0]));
    poll_until(creg(0, CTX_STATUS), STATUS_CPL_WAIT, STATUS_CPL_WAIT);
    wait_cycles(3000);
    u_host.read_expect(creg(0, CTX_CQ_TAIL), 4, 32'hFFFF);
    u_host.read_expect(creg(0, CTX_STATUS), STATUS_CPL_WAIT, STATUS_CPL_WAIT);
    while (cq_seen[0] != 4) @(posedge clk);
    hold_head[0] = 1'b0;
    wait_all_done();
    reg_read(creg(0, CTX_STATUS), data);
    if (data & STATUS_CPL_WAIT) $fatal(1, "%s: CPL_WAIT still set", test_name);
    finish_test();
  endtask

  task automatic test_reset_mid();
    bit [31:0] data;
    bit [31:0] first_id;
    open_all();
    for (int c = 0; c < CTXS; c += 2) begin
      automatic int ctx = c;
      fork
        stream(ctx, 3);
      join_none
    end
    wait_cycles($urandom_range(6000, 2500));
    streams_stop = 1'b1;
    while (streams_running != 0) @(posedge clk);
    streams_stop = 1'b0;
    stop_collectors();

    // A running job can go quiet on the memory port while it builds from
    // buffered columns, so wait a bounded time for its next request.
    for (int n = 0; n < 2000 && u_mem.idle(); n++) @(posedge clk);
    if (u_mem.idle()) $fatal(1, "%s: no memory traffic at reset", test_name);
    u_host.flush();

    // reset in mid-traffic, then an access in the first cycle after it
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(8);
    rst_n <= 1'b1;
    fork
      u_host.read(REG_ID, first_id);
      u_host.write(creg(0, CTX_WEIGHT), 5);
    join
    if (first_id != ID_VALUE) $fatal(1, "%s: ID %08h after reset", test_name, first_id);
    u_host.read_expect(creg(0, CTX_WEIGHT), 5, 32'hF);
    if (irq != 0) $fatal(1, "%s: interrupt after reset", test_name);
    u_host.read_expect(REG_SLOT_STATUS, 0);
    u_host.read_expect(REG_IRQ_SUMMARY, 0);
    u_host.read_expect(REG_SCRATCH_PAGES, 0);
    for (int c = 0; c < CTXS; c++) begin
      u_host.read_expect(creg(c, CTX_CTRL), 0);
      u_host.read_expect(creg(c, CTX_STATUS), 0);
      u_host.read_expect(creg(c, CTX_RING_LOG2), 0);
      u_host.read_expect(creg(c, CTX_SQ_HEAD), 0);
      u_host.read_expect(creg(c, CTX_CQ_TAIL), 0);
      u_host.read_expect(creg(c, CTX_IRQ_STATUS), 0);
      u_host.read_expect(creg(c, CTX_WIN_SIZE_LO), 0);
      if (c != 0) u_host.read_expect(creg(c, CTX_WEIGHT), 1, 32'hF);
    end

    // a clean job on every second context, with the scratch region set again
    // and every page back in the pool
    for (int c = 0; c < CTXS; c++) exp_q[c].delete();
    u_host.read_expect(REG_POOL_FREE, 0);
    scratch_default();
    u_host.read_expect(REG_POOL_FREE, SCRATCH_PAGES);
    for (int c = 0; c < CTXS; c += 2) ctx_open(c);
    for (int c = 0; c < CTXS; c += 2) stream(c, 1);
    finish_test();
  endtask

  // ===========================================================================
  // Tests: registers and interrupts
  // ===========================================================================

  task automatic test_regs();
    /* verilator no_inline_task */
    bit [15:0] unmapped[$];
    bit [31:0] data;
    u_host.skew_max = 3;
    u_host.bready_pct = 60;
    u_host.rready_pct = 60;

    // identity and reset values
    u_host.read_expect(REG_ID, ID_VALUE);
    u_host.read_expect(REG_CONFIG, CONFIG_VALUE);
    for (int c = 0; c < CTXS; c++) begin
      u_host.read_expect(creg(c, CTX_WEIGHT), 1, 32'hF);
      u_host.read_expect(creg(c, CTX_QUOTA), 0);
      u_host.read_expect(creg(c, CTX_IRQ_ENABLE), 0);
      u_host.read_expect(creg(c, CTX_WIN_BASE_LO), 0);
      u_host.read_expect(creg(c, CTX_WIN_SIZE_HI), 0);
    end

    // read and write every writable field on two contexts, back to back
    for (int c = 0; c < CTXS; c += CTXS - 1) begin
      bit [31:0] values[10];
      bit [15:0] offsets[10] = '{CTX_SQ_BASE_LO, CTX_SQ_BASE_HI, CTX_CQ_BASE_LO, CTX_CQ_BASE_HI,
                                 CTX_WEIGHT, CTX_QUOTA, CTX_IRQ_ENABLE, CTX_WIN_BASE_LO,
                                 CTX_WIN_BASE_HI, CTX_WIN_SIZE_LO};
      bit [31:0] masks[10] = '{32'hFFFF_FFC0, '1, 32'hFFFF_FFE0, '1, 32'hF, 32'hFFFF, 32'h7,
                               32'hFFFF_F000, '1, 32'hFFFF_F000};
      foreach (values[i]) values[i] = $urandom;
      fork
        foreach (offsets[i]) u_host.write(creg(c, offsets[i]), values[i]);
        begin
          wait_cycles(2);
          u_host.read(REG_ID, data);
          if (data != ID_VALUE) $fatal(1, "%s: ID read alongside writes", test_name);
        end
      join
      foreach (offsets[i]) u_host.read_expect(creg(c, offsets[i]), values[i] & masks[i]);
    end

    // byte strobes
    u_host.write(creg(1, CTX_QUOTA), 32'h0000_1234);
    u_host.write(creg(1, CTX_QUOTA), 32'h0000_AB00, 4'b0010);
    u_host.read_expect(creg(1, CTX_QUOTA), 32'h0000_AB34);
    u_host.write(creg(1, CTX_QUOTA), 32'h0000_00CD, 4'b0000);
    u_host.read_expect(creg(1, CTX_QUOTA), 32'h0000_AB34);

    // ring registers hold while enabled; RING_LOG2 clears the pointers
    u_host.write(creg(2, CTX_CQ_HEAD), 3);
    u_host.read_expect(creg(2, CTX_CQ_HEAD), 3, 32'hFFFF);
    u_host.write(creg(2, CTX_RING_LOG2), 5);
    u_host.read_expect(creg(2, CTX_CQ_HEAD), 0, 32'hFFFF);
    u_host.read_expect(creg(2, CTX_RING_LOG2), 5, 32'hF);
    u_host.write(creg(2, CTX_SQ_BASE_LO), 32'h0001_0000);
    u_host.write(creg(2, CTX_CTRL), CTRL_ENABLE);
    u_host.write(creg(2, CTX_SQ_BASE_LO), 32'h0002_0000);
    u_host.write(creg(2, CTX_RING_LOG2), 3);
    u_host.read_expect(creg(2, CTX_SQ_BASE_LO), 32'h0001_0000);
    u_host.read_expect(creg(2, CTX_RING_LOG2), 5, 32'hF);
    u_host.write(creg(2, CTX_CTRL), CTRL_ABORT);
    u_host.read_expect(creg(2, CTX_CTRL), 0);

    // scratch registers only while every context is disabled
    u_host.write(REG_SCRATCH_PAGES, 16);
    u_host.read_expect(REG_SCRATCH_PAGES, 16, 32'hFFFF);
    u_host.write(REG_SCRATCH_BASE_LO, 32'h1234_5678);
    u_host.read_expect(REG_SCRATCH_BASE_LO, 32'h1234_5000);
    u_host.write(creg(3, CTX_CTRL), CTRL_ENABLE);
    u_host.write(REG_SCRATCH_PAGES, 32);
    u_host.read_expect(REG_SCRATCH_PAGES, 16, 32'hFFFF);
    u_host.write(creg(3, CTX_CTRL), 0);
    u_host.write(REG_SCRATCH_PAGES, 0);

    // read-only registers ignore writes
    u_host.write(REG_ID, 0);
    u_host.write(REG_CONFIG, 0);
    u_host.write(REG_SLOT_STATUS, '1);
    u_host.write(creg(0, CTX_STATUS), '1);
    u_host.write(creg(0, CTX_SQ_HEAD), '1);
    u_host.write(creg(0, CTX_CQ_TAIL), '1);
    u_host.read_expect(REG_ID, ID_VALUE);
    u_host.read_expect(REG_CONFIG, CONFIG_VALUE);
    u_host.read_expect(REG_SLOT_STATUS, 0);
    u_host.read_expect(creg(0, CTX_STATUS), 0);
    u_host.read_expect(creg(0, CTX_SQ_HEAD), 0);
    u_host.read_expect(creg(0, CTX_CQ_TAIL), 0);

    // unmapped addresses answer SLVERR and change nothing
    unmapped = '{16'h020, 16'h024, 16'h0FFC, 16'h1054, 16'h1050, 16'h10FC, 16'h1F00 + 16'h100,
                 creg(CTXS, CTX_CTRL), creg(CTXS, CTX_QUOTA), 16'hFFFC};
    u_host.write(creg(1, CTX_QUOTA), 32'h0000_5A5A);
    foreach (unmapped[i]) begin
      u_host.write(unmapped[i], 32'h0000_0000, 4'hF, RESP_SLVERR);
      u_host.read(unmapped[i], data, RESP_SLVERR);
    end
    u_host.read_expect(creg(1, CTX_QUOTA), 32'h0000_5A5A);
    u_host.read_expect(creg(1, CTX_WEIGHT), 1, 32'hF);
    finish_test();
  endtask

  task automatic test_irq();
    /* verilator no_inline_task */
    gen_t g;
    plan_t plan;
    ctx_open(0, 4, 1, 1'b0);
    g = gen_default(join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0), 50, 50);
    submit(0, jobs.make_join(0, g));
    wait_all_done();
    u_host.read_expect(creg(0, CTX_IRQ_STATUS), IRQ_DONE);
    wait_cycles(3);
    if (irq[0]) $fatal(1, "%s: interrupt raised while disabled", test_name);
    u_host.read_expect(REG_IRQ_SUMMARY, 0, 32'h1);
    reg_write(creg(0, CTX_IRQ_ENABLE), IRQ_DONE);
    wait_cycles(3);
    if (!irq[0]) $fatal(1, "%s: interrupt low after enable", test_name);
    u_host.read_expect(REG_IRQ_SUMMARY, 1, 32'h1);
    reg_write(creg(0, CTX_IRQ_STATUS), IRQ_DONE);
    wait_cycles(3);
    if (irq[0]) $fatal(1, "%s: interrupt high after clear", test_name);
    u_host.read_expect(creg(0, CTX_IRQ_STATUS), 0);

    // an error completion sets DONE and ERROR
    reg_write(creg(0, CTX_IRQ_ENABLE), IRQ_ERROR);
    plan = join_plan(JT_INNER, CT_UNSIGNED, 4, 1'b0);
    g = gen_default(plan, 50, 50);
    begin
      desc_t desc;
      desc = jobs.make_join(0, g);
      plan.col_width[0] = 3;
      image.write_plan(desc.plan_addr, plan);
      submit(0, desc);
    end
    wait_all_done();
    u_host.read_expect(creg(0, CTX_IRQ_STATUS), IRQ_DONE | IRQ_ERROR);
    wait_cycles(3);
    if (!irq[0]) $fatal(1, "%s: no interrupt for an error completion", test_name);
    reg_write(creg(0, CTX_IRQ_STATUS), IRQ_DONE);
    wait_cycles(3);
    if (!irq[0]) $fatal(1, "%s: ERROR cleared by a DONE write", test_name);
    reg_write(creg(0, CTX_IRQ_STATUS), IRQ_ERROR);
    wait_cycles(3);
    if (irq[0]) $fatal(1, "%s: interrupt high after clear", test_name);
    finish_test();
  endtask

  // ===========================================================================
  // Tests: throughput
  // ===========================================================================

  task automatic test_probe_rate();
    /* verilator no_inline_task */
    int         build_rows = 12288;
    int         probe_rows = 65536;
    real        min_rate = 0.0;
    plan_t      plan;
    desc_t      desc;
    u64_t       keys[$];
    u64_t       probes[$];
    bit         in_build[u64_t];
    int         fill[int];
    int         group_log2;
    tuple_t     rows[$];
    bit         valid[$][4];
    gen_t       g;
    u64_t       data_addr[4];
    u64_t       valid_addr[4];
    int         probe_watch;
    int         match_rows;
    int         build_watch;
    int         out_watch;
    longint     first;
    longint     last;
    real        rate;
    void'($value$plusargs("build_rows=%d", build_rows));
    void'($value$plusargs("probe_rows=%d", probe_rows));
    void'($value$plusargs("min_rate=%f", min_rate));
    ctx_open(0);
    u_mem.set_latency(200, 200);
    u_mem.set_ready(100);

    // unique build keys, never more than four to a bucket
    plan = join_plan(JT_INNER, CT_UNSIGNED, 8, 1'b0);
    group_log2 = bank_group_log2(u64_t'(build_rows), BANKS);
    while (keys.size() < build_rows) begin
      u64_t key;
      int   bucket;
      key = rand64();
      bucket = bucket_of(put_bytes('0, 0, 8, key), group_log2);
      if (!fill.exists(bucket)) fill[bucket] = 0;
      if (!in_build.exists(key) && fill[bucket] < BUCKET_SLOTS) begin
        fill[bucket]++;
        in_build[key] = 1'b1;
        keys.push_back(key);
      end
    end
    for (int r = 0; r < probe_rows; r++) begin
      u64_t key;
      int pick;
      pick = $urandom_range(keys.size() - 1);
      if (roll(25)) key = keys[pick];
      else do key = rand64(); while (in_build.exists(key));
      probes.push_back(key);
    end

    g = gen_default(plan, build_rows, probe_rows);
    g.unaligned = 1'b0;
    g.bitmap_pct = 0;
    desc = '0;
    desc.plan_addr = jobs.alloc(0, PLAN_BYTES, 64);
    image.write_plan(desc.plan_addr, plan);
    foreach (keys[r]) begin
      rows.push_back('{keys[r], 0, 0, 0});
      valid.push_back('{1, 1, 1, 1});
    end
    desc.build_table = jobs.lay_side(0, g, rows, valid, data_addr, valid_addr);
    build_watch = u_mem.add_watch(data_addr[0], data_addr[0] + 8 * build_rows - 1);
    rows.delete();
    valid.delete();
    foreach (probes[r]) begin
      rows.push_back('{probes[r], 0, 0, 0});
      valid.push_back('{1, 1, 1, 1});
    end
    desc.probe_table = jobs.lay_side(0, g, rows, valid, data_addr, valid_addr);
    probe_watch = u_mem.add_watch(data_addr[0], data_addr[0] + 8 * probe_rows - 1);
    desc.build_rows = 32'(build_rows);
    desc.probe_rows = 32'(probe_rows);
    desc.cookie = 32'h0BAD_CAFE;
    desc.out_size = 8 * u64_t'(probe_rows);
    desc.out_addr = jobs.alloc(0, desc.out_size + 64, 64);
    image.fill(desc.out_addr, desc.out_size + 64, POISON);
    out_watch = u_mem.add_watch(desc.out_addr, desc.out_addr + desc.out_size - 1);
    rd_util_on = 1'b1;
    submit(0, desc);
    if (exp_q[0][0].result.status != ST_OK) $fatal(1, "%s: model rejects the job", test_name);
    match_rows = int'(exp_q[0][0].result.rows);
    u_mem.clear_stats();
    wait_all_done();

    first = u_mem.watches[probe_watch].first;
    last = u_mem.watches[probe_watch].last;
    if (u_mem.watches[out_watch].last > last) last = u_mem.watches[out_watch].last;
    rate = real'(probe_rows) / real'(last - first + 1);
    $display("build phase: %0d cycles from first build read to first probe read",
             first - u_mem.watches[build_watch].first);
    $display("probe phase: %0d cycles, %0d matches", last - first + 1, match_rows);
    $display("probe rate: %0.2f probes/cycle", rate);
    $display("read channel: %0.3f beats/cycle over the probe phase", read_util(first, last));
    if (rate < min_rate)
      miss_target($sformatf("%s: probe rate %0.2f below %0.2f", test_name, rate, min_rate));
    finish_test();
  endtask

`include "tb_mhj_top_sort.svh"
`include "tb_mhj_top_cpl_check.svh"
`include "tb_mhj_top_chains.svh"
`include "tb_mhj_top_iso.svh"
`include "tb_mhj_top_part.svh"
`include "tb_mhj_top_probe_stats.svh"
`include "tb_mhj_top_sort_stats.svh"
`include "tb_mhj_top_isodiff.svh"
`include "tb_mhj_top_isodiff_abort.svh"
`include "tb_mhj_top_host.svh"
`include "tb_mhj_top_credits.svh"
`include "tb_mhj_top_pending.svh"
`include "tb_mhj_top_dest_credits.svh"
`include "tb_mhj_top_walk.svh"
`include "tb_mhj_top_kill.svh"
`include "tb_mhj_top_chaos.svh"
`include "tb_mhj_top_hang.svh"
`include "tb_mhj_top_order.svh"
`include "tb_mhj_top_stream.svh"
`include "tb_mhj_top_held.svh"
`include "tb_mhj_top_held_slots.svh"
`include "tb_mhj_top_held_clients.svh"
`include "tb_mhj_top_misc_faults.svh"
`include "tb_mhj_top_params.svh"

  /* verilator lint_on IMPURE */

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    int seed;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    @(posedge clk);
    image = u_mem.store;
    jobs = new(image, BANKS, PARTS);
    jobs.name = test_name;
    outside_watch = u_mem.add_watch(OUTSIDE_BASE, OUTSIDE_BASE + OUTSIDE_SIZE - 1);
    for (int c = 0; c < CTXS; c++) begin
      collector_on[c] = 1'b0;
      jobs_done[c] = 0;
      fence[c] = '0;
    end
    if ($test$plusargs("lat_fixed")) u_mem.set_latency(200, 200);
    begin
      int pct;
      if ($value$plusargs("ready_pct=%d", pct)) u_mem.set_ready(pct);
      else u_mem.set_ready(80);
    end
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    $display("test %s", test_name);
    if (test_name != "regs") scratch_default();
    tests_go = 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (tests_started != 1) $fatal(1, "unknown test %s", test_name);
  end

  // ===========================================================================
  // Test processes
  // ===========================================================================

  // One process a test keeps each test's inlined body in a function of its
  // own, so the simulator's C++ stays small enough to compile quickly.
`define MHJ_TEST(NAME, TASK) \
  initial begin \
    wait (tests_go); \
    if (test_name == NAME) begin \
      tests_started++; \
      TASK(); \
    end \
  end

  `MHJ_TEST("smoke", test_smoke)
  `MHJ_TEST("join_types", test_join_types)
  `MHJ_TEST("multi_key", test_multi_key)
  `MHJ_TEST("dup_keys", test_dup_keys)
  `MHJ_TEST("random_sizes", test_random_sizes)
  `MHJ_TEST("null_nan", test_null_nan)
  `MHJ_TEST("null_key", test_null_key)
  `MHJ_TEST("bucket_full", test_bucket_full)
  `MHJ_TEST("multi_ctx", test_multi_ctx)
  `MHJ_TEST("back_to_back", test_back_to_back)
  `MHJ_TEST("commit_race", test_commit_race)
  `MHJ_TEST("window_change", test_window_change)
  `MHJ_TEST("window_violation", test_window_violation)
  `MHJ_TEST("plan_invalid", test_plan_invalid)
  `MHJ_TEST("slverr_col", test_slverr_col)
  `MHJ_TEST("ring_fault", test_ring_fault)
  `MHJ_TEST("ring_rewrite", test_ring_rewrite)
  `MHJ_TEST("abort", test_abort)
  `MHJ_TEST("abort_dr1", test_abort_dr1)
  `MHJ_TEST("out_overflow", test_out_overflow)
  `MHJ_TEST("cq_full", test_cq_full)
  `MHJ_TEST("cpl_pending", test_cpl_pending)
  `MHJ_TEST("reset_mid", test_reset_mid)
  `MHJ_TEST("regs", test_regs)
  `MHJ_TEST("irq", test_irq)
  `MHJ_TEST("probe_rate", test_probe_rate)
  `MHJ_TEST("sort_sizes", test_sort_sizes)
  `MHJ_TEST("sort_two_pass", test_sort_two_pass)
  `MHJ_TEST("sort_keys", test_sort_keys)
  `MHJ_TEST("sort_skew", test_sort_skew)
  `MHJ_TEST("sort_overflow", test_sort_overflow)
  `MHJ_TEST("sort_slverr", test_sort_slverr)
  `MHJ_TEST("sort_abort", test_sort_abort)
  `MHJ_TEST("sort_mixed", test_sort_mixed)
  `MHJ_TEST("equal_keys", test_equal_keys)
  `MHJ_TEST("chain_dr2", test_chain_dr2)
  `MHJ_TEST("chain_dr4", test_chain_dr4)
  `MHJ_TEST("chain_quota", test_chain_quota)
  `MHJ_TEST("chain_pages", test_chain_pages)
  `MHJ_TEST("chain_starve", test_chain_starve)
  `MHJ_TEST("chain_filter", test_chain_filter)
  `MHJ_TEST("chain_slverr", test_chain_slverr)
  `MHJ_TEST("chain_abort", test_chain_abort)
  `MHJ_TEST("chain_match_bytes", test_chain_match_bytes)
  `MHJ_TEST("iso_sweep", test_iso_sweep)
  `MHJ_TEST("sort_last_beat", test_sort_last_beat)
  `MHJ_TEST("sq_head_reuse", test_sq_head_reuse)
  `MHJ_TEST("window_rows", test_window_rows)
  `MHJ_TEST("held_out_writes", test_held_out_writes)
  `MHJ_TEST("held_cq_writes", test_held_cq_writes)
  `MHJ_TEST("kill_held_writes", test_kill_held_writes)
  `MHJ_TEST("held_two_slots", test_held_two_slots)
  `MHJ_TEST("held_walk_pairs", test_held_walk_pairs)
  `MHJ_TEST("held_log_floors", test_held_log_floors)
  `MHJ_TEST("kill_held_log", test_kill_held_log)
  `MHJ_TEST("held_sort_out", test_held_sort_out)
  `MHJ_TEST("held_part_spill", test_held_part_spill)
  `MHJ_TEST("held_match_bytes", test_held_match_bytes)
  `MHJ_TEST("held_half_slots", test_held_half_slots)
  `MHJ_TEST("share_long_chains", test_share_long_chains)
  `MHJ_TEST("walk_beat_rate", test_walk_beat_rate)
  `MHJ_TEST("iso_diff_abort", test_iso_diff_abort)
  `MHJ_TEST("iso_diff_commit", test_iso_diff_commit)

  initial begin
    wait (tests_go);
    if (test_name inside {"sort_rate_random", "sort_rate_equal", "sort_rate_presorted"}) begin
      tests_started++;
      test_sort_rate((test_name == "sort_rate_random") ? 0 : (test_name == "sort_rate_equal") ? 1 : 2);
    end
  end

  initial begin
    wait (tests_go);
    if (test_name inside {"probe_rate_k8", "probe_rate_k12", "probe_rate_k16", "probe_rate_full"}) begin
      tests_started++;
      chain_probe_rate(8, (test_name == "probe_rate_k12") ? 4 : (test_name == "probe_rate_k16") ? 8 : 0,
                       (test_name == "probe_rate_full") ? JT_FULL : JT_INNER);
    end
  end

`undef MHJ_TEST

endmodule
