// =============================================================================
// tb_mhj_common_banked_agent.sv : random traffic and check for mhj_banked_ram
// =============================================================================

module tb_mhj_common_banked_agent #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 64
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_run,
    input  logic        i_stream,
    output int unsigned o_checks,
    output int unsigned o_forwards,
    output int unsigned o_stream_stalls
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              wr_valid;
  logic              wr_ready;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model         [int];
  logic              expect_valid;
  logic [ WIDTH-1:0] expect_data;
  int                expect_addr;
  int                stream_addr;
  logic              held;
  int                stream_cycles;

  mhj_banked_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .i_rd_en   (rd_en),
      .i_rd_addr (rd_addr),
      .o_rd_data (rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    wr_valid        = 1'b0;
    wr_addr         = '0;
    wr_data         = '0;
    rd_en           = 1'b0;
    rd_addr         = '0;
    o_checks        = 0;
    o_forwards      = 0;
    o_stream_stalls = 0;
    expect_valid    = 1'b0;
    stream_addr     = 0;
    held            = 1'b0;
    stream_cycles   = 0;
  end

  // ===========================================================================
  // Drive on the falling edge
  // ===========================================================================

  // A write is held until taken. Random mode uses a small address set so
  // collisions, skid hits and same-address rewrites are common. Stream mode
  // writes every cycle and reads three beats behind, as a burst buffer does.
  always @(negedge i_clk) begin
    if (expect_valid) begin
      if (rd_data !== expect_data) begin
        $fatal(1, "banked %0dx%0d: addr %0d read %h expected %h", DEPTH, WIDTH, expect_addr,
               rd_data, expect_data);
      end
      o_checks <= o_checks + 1;
    end

    if (!i_rst_n) begin
      wr_valid = 1'b0;
      rd_en    = 1'b0;
    end else if (i_stream) begin
      // skid entries left by random traffic may stall the first cycles
      stream_cycles++;
      if (held && stream_cycles > 4) o_stream_stalls <= o_stream_stalls + 1;
      if (!held) begin
        wr_valid    = 1'b1;
        wr_addr     = ADDR_W'(stream_addr);
        wr_data     = random_word();
        stream_addr = (stream_addr + 1) % DEPTH;
      end
      rd_en   = 1'b1;
      rd_addr = ADDR_W'((stream_addr + DEPTH - 3) % DEPTH);
    end else begin
      stream_cycles = 0;
      if (!held) begin
        wr_valid = i_run && ($urandom_range(9) < 7);
        wr_addr  = ADDR_W'($urandom_range(7));
        wr_data  = random_word();
      end
      rd_en   = i_run && ($urandom_range(9) < 6);
      rd_addr = ADDR_W'($urandom_range(7));
    end
  end

  // ===========================================================================
  // Model on the rising edge
  // ===========================================================================

  // A read returns every write taken in an earlier cycle.
  always @(posedge i_clk) begin
    expect_valid = 1'b0;
    held         = wr_valid && !wr_ready && i_rst_n;
    if (!i_rst_n) begin
      model.delete();
    end else begin
      if (rd_en && model.exists(int'(rd_addr))) begin
        expect_valid = 1'b1;
        expect_data  = model[int'(rd_addr)];
        expect_addr  = int'(rd_addr);
      end
      if (rd_en && u_dut.forward_hit) o_forwards <= o_forwards + 1;
      if (wr_valid && wr_ready) model[int'(wr_addr)] = wr_data;
    end
  end

endmodule
