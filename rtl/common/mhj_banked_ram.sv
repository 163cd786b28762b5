// =============================================================================
// mhj_banked_ram.sv : two interleaved RAM banks with write skid
// =============================================================================

module mhj_banked_ram #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 512,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_wr_valid,
    output logic              o_wr_ready,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int BANK_DEPTH = DEPTH / 2;
  localparam int BANK_ADDR_W = ADDR_W - 1;
  localparam int SKID = 2;

  if (DEPTH % 2 != 0) begin : g_depth_check
    $error("mhj_banked_ram needs an even DEPTH");
  end

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0]  data;
  } write_t;

  // ===========================================================================
  // Write skid
  // ===========================================================================

  // Entry 0 is the older one. Writes to one bank leave in order, so a write
  // never passes an older write to the same address.
  write_t [SKID-1:0] skid_r;
  logic   [SKID-1:0] skid_valid_r;
  logic              wr_take;
  logic              read_bank;
  logic   [     1:0] bank_busy;
  logic   [     1:0] bank_we;
  write_t [     1:0] bank_write;
  logic   [SKID-1:0] skid_retire;
  logic              direct_write;

  assign o_wr_ready = !(&skid_valid_r);
  assign wr_take    = i_wr_valid && o_wr_ready;
  assign read_bank  = i_rd_addr[0];

  always_comb begin
    bank_busy            = '0;
    bank_busy[read_bank] = i_rd_en;
  end

  // Per bank the oldest waiting write goes first, then the new one.
  always_comb begin
    bank_we      = '0;
    bank_write   = '0;
    skid_retire  = '0;
    direct_write = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      if (!bank_busy[bank]) begin
        if (skid_valid_r[0] && skid_r[0].addr[0] == bank[0]) begin
          bank_we[bank]    = 1'b1;
          bank_write[bank] = skid_r[0];
          skid_retire[0]   = 1'b1;
        end else if (skid_valid_r[1] && skid_r[1].addr[0] == bank[0]) begin
          bank_we[bank]    = 1'b1;
          bank_write[bank] = skid_r[1];
          skid_retire[1]   = 1'b1;
        end else if (wr_take && i_wr_addr[0] == bank[0]) begin
          bank_we[bank]    = 1'b1;
          bank_write[bank] = '{addr: i_wr_addr, data: i_wr_data};
          direct_write     = 1'b1;
        end
      end
    end
  end

  // Survivors shift down, then a new write that found its bank busy is added.
  write_t [SKID-1:0] skid_nxt;
  logic   [SKID-1:0] skid_valid_nxt;
  logic   [SKID-1:0] keep;

  always_comb begin
    keep           = skid_valid_r & ~skid_retire;
    skid_nxt       = skid_r;
    skid_valid_nxt = '0;
    if (keep[0]) begin
      skid_nxt[0]       = skid_r[0];
      skid_valid_nxt[0] = 1'b1;
      if (keep[1]) begin
        skid_nxt[1]       = skid_r[1];
        skid_valid_nxt[1] = 1'b1;
      end
    end else if (keep[1]) begin
      skid_nxt[0]       = skid_r[1];
      skid_valid_nxt[0] = 1'b1;
    end
    if (wr_take && !direct_write) begin
      if (!skid_valid_nxt[0]) begin
        skid_nxt[0]       = '{addr: i_wr_addr, data: i_wr_data};
        skid_valid_nxt[0] = 1'b1;
      end else begin
        skid_nxt[1]       = '{addr: i_wr_addr, data: i_wr_data};
        skid_valid_nxt[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) skid_valid_r <= '0;
    else skid_valid_r <= skid_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    skid_r <= skid_nxt;
  end

  // ===========================================================================
  // Read forwarding from the skid
  // ===========================================================================

  // The newer entry wins when both hold the read address.
  logic             forward_hit;
  logic [WIDTH-1:0] forward_data;
  logic             forward_hit_r;
  logic [WIDTH-1:0] forward_data_r;
  logic             read_bank_r;

  always_comb begin
    forward_hit  = 1'b0;
    forward_data = skid_r[0].data;
    for (int entry = 0; entry < SKID; entry++) begin
      if (skid_valid_r[entry] && skid_r[entry].addr == i_rd_addr) begin
        forward_hit  = 1'b1;
        forward_data = skid_r[entry].data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      forward_hit_r <= forward_hit;
      read_bank_r   <= read_bank;
    end
    if (i_rd_en && forward_hit) forward_data_r <= forward_data;
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [1:0][WIDTH-1:0] bank_rdata;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [BANK_ADDR_W-1:0] bank_addr;

    assign bank_addr = bank_busy[bank] ? i_rd_addr[ADDR_W-1:1] : bank_write[bank].addr[ADDR_W-1:1];

    mhj_spram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_busy[bank] || bank_we[bank]),
        .i_we   (!bank_busy[bank]),
        .i_addr (bank_addr),
        .i_wdata(bank_write[bank].data),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign o_rd_data = forward_hit_r ? forward_data_r : bank_rdata[read_bank_r];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_skid_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r[1] |-> skid_valid_r[0]);

  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |-> !(&skid_valid_r));

  a_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr_take && !direct_write && (&(skid_valid_r & ~skid_retire))));

  a_read_owns_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !bank_we[read_bank]);

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr_addr
  ) && $stable(
      i_wr_data
  ));
  // verilog_format: on
`endif

endmodule
