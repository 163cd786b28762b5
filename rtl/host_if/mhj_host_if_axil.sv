// =============================================================================
// mhj_host_if_axil.sv : AXI4-Lite subordinate front end
// =============================================================================

module mhj_host_if_axil
  import mhj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [           31:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [           31:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // register file access
    output logic                   o_wr_valid,
    output logic [AXIL_ADDR_W-1:0] o_wr_addr,
    output logic [           31:0] o_wr_data,
    output logic [            3:0] o_wr_strb,
    input  logic                   i_wr_err,
    output logic                   o_rd_valid,
    output logic [AXIL_ADDR_W-1:0] o_rd_addr,
    input  logic [           31:0] i_rd_data,
    input  logic                   i_rd_err
);

  localparam int WBUF_W = 32 + 4;
  localparam int BUF_DEPTH = 2;
  localparam int COUNT_W = $clog2(BUF_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(BUF_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ===========================================================================
  // Channel buffers
  // ===========================================================================

  // Two entries per channel keep a transfer every cycle while the register
  // file drains one a cycle. Ready is a register of its own, set from the
  // count the buffer will hold after this cycle, and it resets low, so it is
  // also low in the first cycle after reset.
  logic               aw_ready_r;
  logic               aw_valid;
  logic               w_ready_r;
  logic               w_valid;
  logic [ WBUF_W-1:0] w_entry;
  logic               ar_ready_r;
  logic               ar_valid;
  logic               wr_fire;
  logic               rd_fire;
  logic               aw_push;
  logic               w_push;
  logic               ar_push;
  /* verilator lint_off UNUSEDSIGNAL */  // checked by assertion only
  logic               aw_room;
  logic               w_room;
  logic               ar_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] aw_count;
  logic [COUNT_W-1:0] w_count;
  logic [COUNT_W-1:0] ar_count;

  function automatic logic room_next(logic [COUNT_W-1:0] count, logic push, logic pop);
    return (count + COUNT_W'(push) - COUNT_W'(pop)) < FULL_COUNT;
  endfunction

  assign aw_push = i_axil_awvalid && aw_ready_r;
  assign w_push  = i_axil_wvalid && w_ready_r;
  assign ar_push = i_axil_arvalid && ar_ready_r;

  mhj_fifo #(
      .WIDTH(AXIL_ADDR_W),
      .DEPTH(BUF_DEPTH)
  ) u_aw_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(aw_push),
      .o_ready(aw_room),
      .i_data (i_axil_awaddr),
      .o_valid(aw_valid),
      .i_ready(wr_fire),
      .o_data (o_wr_addr),
      .o_count(aw_count)
  );

  mhj_fifo #(
      .WIDTH(WBUF_W),
      .DEPTH(BUF_DEPTH)
  ) u_w_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(w_push),
      .o_ready(w_room),
      .i_data ({i_axil_wstrb, i_axil_wdata}),
      .o_valid(w_valid),
      .i_ready(wr_fire),
      .o_data (w_entry),
      .o_count(w_count)
  );

  mhj_fifo #(
      .WIDTH(AXIL_ADDR_W),
      .DEPTH(BUF_DEPTH)
  ) u_ar_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(ar_push),
      .o_ready(ar_room),
      .i_data (i_axil_araddr),
      .o_valid(ar_valid),
      .i_ready(rd_fire),
      .o_data (o_rd_addr),
      .o_count(ar_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ready_r <= 1'b0;
      w_ready_r  <= 1'b0;
      ar_ready_r <= 1'b0;
    end else begin
      aw_ready_r <= room_next(aw_count, aw_push, wr_fire);
      w_ready_r  <= room_next(w_count, w_push, wr_fire);
      ar_ready_r <= room_next(ar_count, ar_push, rd_fire);
    end
  end

  assign o_axil_awready = aw_ready_r;
  assign o_axil_wready  = w_ready_r;
  assign o_axil_arready = ar_ready_r;

  // ===========================================================================
  // Execute
  // ===========================================================================

  logic        bvalid_r;
  logic [ 1:0] bresp_r;
  logic        rvalid_r;
  logic [31:0] rdata_r;
  logic [ 1:0] rresp_r;

  assign wr_fire    = aw_valid && w_valid && (!bvalid_r || i_axil_bready);
  assign rd_fire    = ar_valid && (!rvalid_r || i_axil_rready);

  assign o_wr_valid = wr_fire;
  assign o_wr_data  = w_entry[31:0];
  assign o_wr_strb  = w_entry[WBUF_W-1:32];
  assign o_rd_valid = rd_fire;

  // ===========================================================================
  // Responses
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
      rvalid_r <= 1'b0;
      rresp_r  <= RESP_OKAY;
    end else begin
      if (wr_fire) bvalid_r <= 1'b1;
      else if (i_axil_bready) bvalid_r <= 1'b0;
      if (rd_fire) rvalid_r <= 1'b1;
      else if (i_axil_rready) rvalid_r <= 1'b0;
      if (wr_fire) bresp_r <= i_wr_err ? RESP_SLVERR : RESP_OKAY;
      if (rd_fire) rresp_r <= i_rd_err ? RESP_SLVERR : RESP_OKAY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) rdata_r <= i_rd_err ? '0 : i_rd_data;
  end

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp  = bresp_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata  = rdata_r;
  assign o_axil_rresp  = rresp_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_aw_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_ready_r |-> aw_room);

  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_ready_r |-> w_room);

  a_ar_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_ready_r |-> ar_room);

  // low in reset and in the first cycle after it; the antecedent samples the
  // reset itself because $past has no defined value before the first edge
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=>
      !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid);

  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));

  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));

  a_awvalid_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ));

  a_wvalid_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      i_axil_wdata
  ) && $stable(
      i_axil_wstrb
  ));

  a_arvalid_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ));
`endif

endmodule
