// =============================================================================
// mhj_axil_host_bfm.sv : AXI4-Lite host with pipelined register tasks
// =============================================================================

// Outputs change on the falling edge and inputs are sampled on the rising
// edge. Every output is written once per half cycle because Verilator loses
// the second of two nonblocking writes made in one time step by one process.
module mhj_axil_host_bfm (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // write address and data
    output logic        o_awvalid,
    input  logic        i_awready,
    output logic [15:0] o_awaddr,
    output logic [ 2:0] o_awprot,
    output logic        o_wvalid,
    input  logic        i_wready,
    output logic [31:0] o_wdata,
    output logic [ 3:0] o_wstrb,
    // write response
    input  logic        i_bvalid,
    output logic        o_bready,
    input  logic [ 1:0] i_bresp,
    // read address
    output logic        o_arvalid,
    input  logic        i_arready,
    output logic [15:0] o_araddr,
    output logic [ 2:0] o_arprot,
    // read data
    input  logic        i_rvalid,
    output logic        o_rready,
    input  logic [31:0] i_rdata,
    input  logic [ 1:0] i_rresp
);

  localparam bit [1:0] RESP_OKAY = 2'b00;

  // ===========================================================================
  // Settings and state
  // ===========================================================================

  int bready_pct = 100;
  int rready_pct = 100;
  int skew_max = 0;
  bit w_hold = 1'b0;
  bit reset_strict = 1'b0;

  typedef struct {
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } request_t;

  request_t    wr_queue[$];
  request_t    rd_queue[$];
  int unsigned wr_issued = 0;
  int unsigned wr_done = 0;
  int unsigned wr_queued = 0;
  int unsigned rd_issued = 0;
  int unsigned rd_done = 0;
  int unsigned rd_queued = 0;
  bit [1:0]    bresp_log[int unsigned];
  bit [1:0]    rresp_log[int unsigned];
  bit [31:0]   rdata_log[int unsigned];
  bit          reset_seen = 1'b0;
  bit          in_reset = 1'b0;
  int unsigned epoch = 0;
  longint      sample = 0;
  longint      reset_end = -1;
  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned ar_count = 0;
  int unsigned b_count = 0;
  int unsigned r_count = 0;
  longint      first_accept = -1;

  // channel state sampled on the rising edge
  bit          aw_busy = 1'b0;
  bit          w_busy = 1'b0;
  bit          aw_taken = 1'b0;
  bit          w_taken = 1'b0;
  bit          ar_taken = 1'b0;
  int          aw_wait = 0;
  int          w_wait = 0;
  request_t    wr_current;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_awprot  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_arprot  = '0;
    o_bready  = 1'b0;
    o_rready  = 1'b0;
  end

  function automatic bit idle();
    return wr_queued == wr_done && rd_queued == rd_done;
  endfunction

  // Drop every queued request and forget outstanding ones across a reset.
  // Tasks still waiting return with response 2'b11.
  function automatic void flush();
    epoch++;
    wr_queue.delete();
    rd_queue.delete();
    wr_queued = 0;
    wr_issued = 0;
    wr_done = 0;
    rd_queued = 0;
    rd_issued = 0;
    rd_done = 0;
    aw_busy = 1'b0;
    w_busy = 1'b0;
  endfunction

  // ===========================================================================
  // Register tasks
  // ===========================================================================

  // The register tasks are not inlined into the callers' code. Only this
  // model's clocked blocks read the queues and counters they write.
  /* verilator lint_off IMPURE */

  task automatic write_resp(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp);
    /* verilator no_inline_task */
    int unsigned ticket;
    int unsigned my_epoch;
    request_t request;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    my_epoch = epoch;
    ticket = wr_queued++;
    wr_queue.push_back(request);
    while (wr_done <= ticket && epoch == my_epoch) @(posedge i_clk);
    if (epoch != my_epoch) begin
      resp = 2'b11;
      return;
    end
    resp = bresp_log[ticket];
    bresp_log.delete(ticket);
  endtask

  task automatic read_resp(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    /* verilator no_inline_task */
    int unsigned ticket;
    int unsigned my_epoch;
    request_t request;
    request.addr = addr;
    request.data = '0;
    request.strb = '0;
    my_epoch = epoch;
    ticket = rd_queued++;
    rd_queue.push_back(request);
    while (rd_done <= ticket && epoch == my_epoch) @(posedge i_clk);
    if (epoch != my_epoch) begin
      data = '0;
      resp = 2'b11;
      return;
    end
    resp = rresp_log[ticket];
    data = rdata_log[ticket];
    rresp_log.delete(ticket);
    rdata_log.delete(ticket);
  endtask

  task automatic write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                       input bit [1:0] expect_resp = RESP_OKAY);
    /* verilator no_inline_task */
    bit [1:0] resp;
    write_resp(addr, data, strb, resp);
    if (resp != expect_resp)
      $fatal(1, "axil: write %04h=%08h got resp %0d, expected %0d", addr, data, resp, expect_resp);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data,
                      input bit [1:0] expect_resp = RESP_OKAY);
    /* verilator no_inline_task */
    bit [1:0] resp;
    read_resp(addr, data, resp);
    if (resp != expect_resp)
      $fatal(1, "axil: read %04h got resp %0d, expected %0d", addr, resp, expect_resp);
  endtask

  task automatic read_expect(input bit [15:0] addr, input bit [31:0] expect_data,
                             input bit [31:0] mask = '1, input bit [1:0] expect_resp = RESP_OKAY);
    /* verilator no_inline_task */
    bit [31:0] data;
    read(addr, data, expect_resp);
    if ((data & mask) != (expect_data & mask))
      $fatal(1, "axil: read %04h = %08h, expected %08h (mask %08h)", addr, data, expect_data,
             mask);
  endtask

  /* verilator lint_on IMPURE */

  // ===========================================================================
  // Sampling on the rising edge
  // ===========================================================================

  always @(posedge i_clk) begin
    sample++;
    if (!i_rst_n) begin
      if (reset_seen && (i_awready || i_wready || i_arready || i_bvalid || i_rvalid))
        $fatal(1, "axil: subordinate ready or valid high during reset");
      reset_seen <= 1'b1;
      in_reset = 1'b1;
    end else begin
      // With reset_strict the subordinate's registered ready and valid
      // outputs must still be low in the first cycle after reset.
      if (in_reset) begin
        reset_end = sample;
        first_accept = -1;
        if (reset_strict && (i_awready || i_wready || i_arready || i_bvalid || i_rvalid))
          $fatal(1, "axil: subordinate ready or valid high in the first cycle after reset");
      end
      in_reset = 1'b0;
      reset_seen <= 1'b0;
      aw_taken = o_awvalid && i_awready;
      w_taken  = o_wvalid && i_wready;
      ar_taken = o_arvalid && i_arready;
      if ((aw_taken || ar_taken) && first_accept < 0) first_accept = sample - reset_end;
      aw_count += int'(aw_taken);
      w_count += int'(w_taken);
      ar_count += int'(ar_taken);
      b_count += int'(i_bvalid && o_bready);
      r_count += int'(i_rvalid && o_rready);
      if (i_bvalid && o_bready) begin
        if (wr_done == wr_issued) $fatal(1, "axil: write response with no write outstanding");
        bresp_log[wr_done] = i_bresp;
        wr_done++;
      end
      if (i_rvalid && o_rready) begin
        if (rd_done == rd_issued) $fatal(1, "axil: read response with no read outstanding");
        rresp_log[rd_done] = i_rresp;
        rdata_log[rd_done] = i_rdata;
        rd_done++;
      end
    end
  end

  // ===========================================================================
  // Driving on the falling edge
  // ===========================================================================

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      o_awvalid = 1'b0;
      o_wvalid  = 1'b0;
      o_arvalid = 1'b0;
      o_bready  = 1'b0;
      o_rready  = 1'b0;
      aw_taken  = 1'b0;
      w_taken   = 1'b0;
      ar_taken  = 1'b0;
    end else begin
      // write channels
      if (aw_taken) begin
        o_awvalid = 1'b0;
        aw_busy = 1'b0;
      end
      if (w_taken) begin
        o_wvalid = 1'b0;
        w_busy = 1'b0;
      end
      aw_taken = 1'b0;
      w_taken = 1'b0;
      if (!aw_busy && !w_busy && !o_awvalid && !o_wvalid && wr_queue.size() != 0) begin
        wr_current = wr_queue.pop_front();
        aw_busy = 1'b1;
        w_busy = 1'b1;
        aw_wait = 0;
        w_wait = 0;
        if (skew_max > 0) begin
          if ($urandom_range(1) != 0) aw_wait = $urandom_range(skew_max);
          else w_wait = $urandom_range(skew_max);
        end
        wr_issued++;
      end
      if (aw_busy && !o_awvalid) begin
        if (aw_wait == 0) begin
          o_awvalid = 1'b1;
          o_awaddr  = wr_current.addr;
          o_awprot  = 3'b000;
        end else begin
          aw_wait--;
        end
      end
      if (w_busy && !o_wvalid && !w_hold) begin
        if (w_wait == 0) begin
          o_wvalid = 1'b1;
          o_wdata  = wr_current.data;
          o_wstrb  = wr_current.strb;
        end else begin
          w_wait--;
        end
      end

      // read channel
      if (ar_taken) o_arvalid = 1'b0;
      ar_taken = 1'b0;
      if (!o_arvalid && rd_queue.size() != 0) begin
        request_t request;
        request = rd_queue.pop_front();
        o_arvalid = 1'b1;
        o_araddr  = request.addr;
        o_arprot  = 3'b000;
        rd_issued++;
      end

      o_bready = $urandom_range(99) < bready_pct;
      o_rready = $urandom_range(99) < rready_pct;
    end
  end

  // ===========================================================================
  // Subordinate handshake rules
  // ===========================================================================

  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !o_bready |=> i_bvalid && $stable(i_bresp))
  else $fatal(1, "axil: B dropped or changed before bready");

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !o_rready |=> i_rvalid && $stable({i_rdata, i_rresp}))
  else $fatal(1, "axil: R dropped or changed before rready");

endmodule
