// =============================================================================
// mhj_mem_port_issue.sv : AXI ID allocation and address channel issue
// =============================================================================

module mhj_mem_port_issue #(
    parameter  int IDS  = 64,
    localparam int ID_W = $clog2(IDS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // checked request
    input  logic                          i_valid,
    output logic                          o_ready,
    input  logic [   mhj_pkg::ADDR_W-1:0] i_addr,
    input  logic [mhj_pkg::MEM_LEN_W-1:0] i_len,
    input  logic                          i_pass,
    // ID return
    input  logic                          i_free_valid,
    input  logic [              ID_W-1:0] i_free_id,
    // allocation, in request order
    output logic                          o_alloc_valid,
    output logic [              ID_W-1:0] o_alloc_id,
    output logic                          o_alloc_refused,
    // AXI4 address channel
    output logic                          o_axi_valid,
    input  logic                          i_axi_ready,
    output logic [ mhj_pkg::AXI_ID_W-1:0] o_axi_id,
    output logic [   mhj_pkg::ADDR_W-1:0] o_axi_addr,
    output logic [mhj_pkg::MEM_LEN_W-1:0] o_axi_len
);

  localparam int ADDR_W = mhj_pkg::ADDR_W;
  localparam int LEN_W = mhj_pkg::MEM_LEN_W;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
  } address_t;

  // ===========================================================================
  // Free vector and spare ID
  // ===========================================================================

  // One ID is held ready in a register so the find-first never sits in the
  // issue path.
  logic [ IDS-1:0] free_r;
  logic [ IDS-1:0] free_nxt;
  logic            spare_valid_r;
  logic [ID_W-1:0] spare_id_r;
  logic [ID_W-1:0] first_free;
  logic            any_free;
  logic            refill;
  logic            take;

  always_comb begin
    first_free = '0;
    for (int id = IDS - 1; id >= 0; id--) begin
      if (free_r[id]) first_free = ID_W'(unsigned'(id));
    end
  end

  assign any_free = |free_r;
  assign refill   = (!spare_valid_r || take) && any_free;

  always_comb begin
    free_nxt = free_r;
    if (refill) free_nxt[first_free] = 1'b0;
    if (i_free_valid) free_nxt[i_free_id] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r        <= '1;
      spare_valid_r <= 1'b0;
    end else begin
      free_r <= free_nxt;
      if (refill) spare_valid_r <= 1'b1;
      else if (take) spare_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill) spare_id_r <= first_free;
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic     fifo_ready;
  logic     fifo_push;
  address_t fifo_in;
  address_t fifo_out;
  logic     go;

  // Refused requests take no ID and never reach the address channel.
  assign go              = i_valid && (!i_pass || (spare_valid_r && fifo_ready));
  assign take            = go && i_pass;
  assign fifo_push       = take;
  assign o_ready         = !i_valid || go;
  assign o_alloc_valid   = go;
  assign o_alloc_id      = spare_id_r;
  assign o_alloc_refused = !i_pass;
  assign fifo_in         = '{id: spare_id_r, addr: i_addr, len: i_len};

  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed here
  logic [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  mhj_fifo #(
      .WIDTH($bits(address_t)),
      .DEPTH(2)
  ) u_address (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(o_axi_valid),
      .i_ready(i_axi_ready),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  always_comb begin
    o_axi_id           = '0;
    o_axi_id[ID_W-1:0] = fifo_out.id;
  end

  assign o_axi_addr = fifo_out.addr;
  assign o_axi_len  = fifo_out.len;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> !free_r[i_free_id] && !(spare_valid_r && spare_id_r == i_free_id));

  a_spare_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> !free_r[spare_id_r]);
`endif

endmodule
