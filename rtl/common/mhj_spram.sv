// =============================================================================
// mhj_spram.sv : single-port RAM, flops or ASAP7 macro tiles
// =============================================================================

module mhj_spram #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Arrays of up to 4096 bits stay in flops. Larger ones are tiled from one
  // macro type, picked in this order:
  //   WIDTH > 64, DEPTH <= 64   fakeram7_64x256
  //   WIDTH > 64                fakeram7_256x256
  //   DEPTH > 1024              fakeram7_2048x39
  //   WIDTH > 32                fakeram7_128x64
  //   otherwise                 fakeram7_256x32
  typedef enum int {
    MACRO_FLOPS,
    MACRO_64X256,
    MACRO_256X256,
    MACRO_2048X39,
    MACRO_128X64,
    MACRO_256X32
  } macro_e;

  localparam macro_e MACRO = (DEPTH * WIDTH <= 4096) ? MACRO_FLOPS :
                             (WIDTH > 64 && DEPTH <= 64) ? MACRO_64X256 :
                             (WIDTH > 64) ? MACRO_256X256 :
                             (DEPTH > 1024) ? MACRO_2048X39 :
                             (WIDTH > 32) ? MACRO_128X64 : MACRO_256X32;

  localparam int MACRO_DEPTH = (MACRO == MACRO_64X256) ? 64 :
                               (MACRO == MACRO_256X256) ? 256 :
                               (MACRO == MACRO_2048X39) ? 2048 :
                               (MACRO == MACRO_128X64) ? 128 : 256;

  localparam int MACRO_WIDTH = (MACRO == MACRO_64X256) ? 256 :
                               (MACRO == MACRO_256X256) ? 256 :
                               (MACRO == MACRO_2048X39) ? 39 :
                               (MACRO == MACRO_128X64) ? 64 : 32;

  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int TILE_W = COLS * MACRO_WIDTH;

  if (MACRO == MACRO_FLOPS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else o_rdata <= mem_r[i_addr];
      end
    end

  end else begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    typedef logic [ROW_W-1:0] row_sel_t;

    logic [      ADDR_W-1:0]             full_addr;
    logic [MACRO_ADDR_W-1:0]             tile_addr;
    logic [       ROW_W-1:0]             row_sel;
    logic [       ROW_W-1:0]             read_row_r;
    logic [      TILE_W-1:0]             tile_wdata;
    logic [        ROWS-1:0][TILE_W-1:0] row_rdata;
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits are never read back
    logic [      TILE_W-1:0]             read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // Tile address is the low part, row select the high part of the address.
    localparam int LOW_W = (MACRO_ADDR_W < ADDR_W) ? MACRO_ADDR_W : ADDR_W;

    assign full_addr = i_addr;

    always_comb begin
      tile_addr             = '0;
      tile_addr[LOW_W-1:0]  = full_addr[LOW_W-1:0];
      tile_wdata            = '0;
      tile_wdata[WIDTH-1:0] = i_wdata;
    end

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(full_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) read_row_r <= row_sel;
    end

    assign read_data = row_rdata[read_row_r];
    assign o_rdata   = read_data[WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;

      assign row_ce = i_en && (row_sel == row_sel_t'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wd;
        logic [MACRO_WIDTH-1:0] macro_rd;

        assign macro_wd = tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;

        if (MACRO == MACRO_64X256) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end else if (MACRO == MACRO_256X256) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end else if (MACRO == MACRO_2048X39) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end else if (MACRO == MACRO_128X64) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end else begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end
      end
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  if ((1 << ADDR_W) != DEPTH) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);
  end
  // verilog_format: on
`endif

endmodule
