// =============================================================================
// tb_mhj_common_spram_agent.sv : random traffic and check for mhj_spram
// =============================================================================

module tb_mhj_common_spram_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic        i_clk,
    input  logic        i_run,
    output int unsigned o_checks
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [int];
  logic              expect_valid;
  logic [ WIDTH-1:0] expect_data;
  int                expect_addr;

  mhj_spram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Addresses are drawn from the ends of every macro row and a few hot ones,
  // so tile boundaries and read-after-write are both hit often.
  function automatic int random_addr();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(7);
      1: return DEPTH - 1 - $urandom_range(7);
      default: return $urandom_range(DEPTH - 1);
    endcase
  endfunction

  initial begin
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    o_checks     = 0;
    expect_valid = 1'b0;
  end

  // ===========================================================================
  // Drive on the falling edge, check on the rising edge
  // ===========================================================================

  always @(negedge i_clk) begin
    if (expect_valid) begin
      if (rdata !== expect_data) begin
        $fatal(1, "spram %0dx%0d: addr %0d read %h expected %h", DEPTH, WIDTH, expect_addr, rdata,
               expect_data);
      end
      o_checks <= o_checks + 1;
    end

    en    = i_run && ($urandom_range(9) < 8);
    we    = $urandom_range(1) == 0;
    addr  = ADDR_W'(random_addr());
    wdata = random_word();
  end

  always @(posedge i_clk) begin
    expect_valid = 1'b0;
    if (en && we) begin
      model[int'(addr)] = wdata;
    end else if (en && model.exists(int'(addr))) begin
      expect_valid = 1'b1;
      expect_data  = model[int'(addr)];
      expect_addr  = int'(addr);
    end
  end

endmodule
