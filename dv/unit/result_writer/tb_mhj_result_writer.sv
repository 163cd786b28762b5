// =============================================================================
// tb_mhj_result_writer.sv : unit test of the result writer, both builds
// =============================================================================

module tb_mhj_result_writer;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic  clk = 1'b0;
  logic  start_large = 1'b0;
  logic  start_small = 1'b0;
  logic  done_large;
  logic  done_small;
  int    cycle = 0;
  string test_name;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  tb_mhj_result_writer_env #(
      .BUILD(mhj_pkg::BUILD_LARGE)
  ) u_large (
      .i_clk  (clk),
      .i_start(start_large),
      .o_done (done_large)
  );

  tb_mhj_result_writer_env #(
      .BUILD(mhj_pkg::BUILD_SMALL)
  ) u_small (
      .i_clk  (clk),
      .i_start(start_small),
      .o_done (done_small)
  );

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    repeat (2) @(negedge clk);
    if (test_name.substr(0, 5) == "small_") begin
      start_small = 1'b1;
      wait (done_small);
    end else begin
      start_large = 1'b1;
      wait (done_large);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
