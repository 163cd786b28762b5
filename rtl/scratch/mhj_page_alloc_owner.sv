// =============================================================================
// mhj_page_alloc_owner.sv : scratch page owner table and lookups
// =============================================================================

module mhj_page_alloc_owner #(
    parameter  mhj_pkg::build_e BUILD     = mhj_pkg::BUILD_LARGE,
    localparam int              SLOTS     = mhj_pkg::num_slots(BUILD),
    localparam int              LISTS     = mhj_pkg::PAGE_LISTS,
    localparam int              OWN_PORTS = mhj_scratch_pkg::OWN_PORTS
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // owner written at each draw
    input  logic                                    i_write,
    input  mhj_pkg::page_idx_t                      i_write_page,
    input  mhj_scratch_pkg::owner_t                 i_write_owner,
    // list state for the held check
    input  mhj_pkg::page_cnt_t                      i_hwm,
    input  logic                    [    SLOTS-1:0] i_held,
    input  mhj_scratch_pkg::gen_t                   i_gen           [    SLOTS][LISTS],
    // owner lookups
    input  logic                    [OWN_PORTS-1:0] i_own_valid,
    input  mhj_pkg::page_idx_t                      i_own_page      [OWN_PORTS],
    output logic                    [OWN_PORTS-1:0] o_own_resp_valid,
    output mhj_pkg::job_tag_t                       o_own_tag       [OWN_PORTS],
    output logic                    [OWN_PORTS-1:0] o_own_held
);

  localparam int PAGES = mhj_pkg::scratch_pages(BUILD);
  localparam int PAGE_IDX_W = mhj_pkg::PAGE_IDX_W;
  localparam int RAM_ADDR_W = $clog2(PAGES);
  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int OWN_IDX_W = (OWN_PORTS > 1) ? $clog2(OWN_PORTS) : 1;
  localparam int OWN_DEPTH = mhj_scratch_pkg::OWN_OUTSTANDING;
  localparam int OWN_COUNT_W = $clog2(OWN_DEPTH + 1);

  typedef mhj_pkg::page_idx_t page_idx_t;
  typedef mhj_pkg::page_cnt_t page_cnt_t;
  typedef mhj_scratch_pkg::owner_t owner_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [OWN_IDX_W-1:0] own_idx_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the small build needs fewer address bits
  function automatic ram_addr_t ram_addr(page_idx_t page);
    return page[RAM_ADDR_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Lookup queues
  // ===========================================================================

  logic      [OWN_PORTS-1:0] own_queue_valid;
  logic      [OWN_PORTS-1:0] own_queue_room;
  page_idx_t                 own_queue_page  [OWN_PORTS];
  logic      [OWN_PORTS-1:0] own_grant;
  logic      [OWN_IDX_W-1:0] own_idx;
  logic                      own_any;
  logic                      own_take;
  owner_t                    owner_rdata;

  for (genvar port = 0; port < OWN_PORTS; port++) begin : g_own_queue
    /* verilator lint_off UNUSEDSIGNAL */  // the requester bounds occupancy
    logic [OWN_COUNT_W-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    mhj_fifo #(
        .WIDTH(PAGE_IDX_W),
        .DEPTH(OWN_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(i_own_valid[port]),
        .o_ready(own_queue_room[port]),
        .i_data (i_own_page[port]),
        .o_valid(own_queue_valid[port]),
        .i_ready(own_grant[port] && own_take),
        .o_data (own_queue_page[port]),
        .o_count(count)
    );
  end

  mhj_rr_arb #(
      .N(OWN_PORTS)
  ) u_own_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (own_queue_valid),
      .i_advance  (own_take),
      .o_grant    (own_grant),
      .o_grant_idx(own_idx),
      .o_valid    (own_any)
  );

  // ===========================================================================
  // Owner RAM
  // ===========================================================================

  // A draw's write takes the port ahead of every lookup.
  assign own_take = own_any && !i_write;

  mhj_spram #(
      .DEPTH(PAGES),
      .WIDTH($bits(owner_t))
  ) u_owner_ram (
      .i_clk  (i_clk),
      .i_en   (i_write || own_take),
      .i_we   (i_write),
      .i_addr (i_write ? ram_addr(i_write_page) : ram_addr(own_queue_page[own_idx])),
      .i_wdata(i_write_owner),
      .o_rdata(owner_rdata)
  );

  // ===========================================================================
  // Responses
  // ===========================================================================

  // Held means the entry's list has not been freed since the draw, so a stale
  // entry is recognized without clearing it.
  logic                      own_read_r;
  logic      [OWN_IDX_W-1:0] own_port_r;
  page_idx_t                 own_page_r;
  logic                      own_held;
  slot_idx_t                 own_slot;

  assign own_slot = owner_rdata.tag.slot[SLOT_IDX_W-1:0];
  assign own_held = page_cnt_t'(own_page_r) < i_hwm && int'(owner_rdata.tag.slot) < SLOTS
                  && int'(owner_rdata.list) < LISTS && i_held[own_slot]
                  && i_gen[own_slot][owner_rdata.list] == owner_rdata.gen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_read_r       <= 1'b0;
      o_own_resp_valid <= '0;
    end else begin
      own_read_r <= own_take;
      for (int port = 0; port < OWN_PORTS; port++) begin
        o_own_resp_valid[port] <= own_read_r && own_port_r == own_idx_t'(port);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (own_take) begin
      own_port_r <= own_idx;
      own_page_r <= own_queue_page[own_idx];
    end
    if (own_read_r) begin
      o_own_tag[own_port_r]  <= owner_rdata.tag;
      o_own_held[own_port_r] <= own_held;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_own_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_own_valid & ~own_queue_room) == '0);
`endif

endmodule
