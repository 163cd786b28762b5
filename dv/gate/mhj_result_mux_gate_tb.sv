// =============================================================================
// mhj_result_mux_gate_tb.sv : routed result mux netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module mhj_result_mux_gate_tb;

  // Small-build port widths of the netlist
  localparam int HDR_W     = 14;
  localparam int LANE_W    = 260;
  localparam int REC_W     = 128;
  localparam int REC_HDR_W = 16;
  localparam int CYCLES    = 400;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 ht_valid;
  logic                 ht_ready;
  logic [    HDR_W-1:0] ht_hdr;
  logic [   LANE_W-1:0] ht_lane;
  logic                 rec_valid;
  logic                 rec_ready;
  logic [REC_HDR_W-1:0] rec_hdr;
  logic [    REC_W-1:0] rec;
  logic                 res_valid;
  logic                 res_ready;
  logic [    HDR_W-1:0] res_hdr;
  logic [   LANE_W-1:0] res_lane;
  int                   errors = 0;
  int                   ht_taken = 0;
  int                   rec_taken = 0;
  int                   seed = 17;

  always #1.25 clk = !clk;

  mhj_result_mux u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ht_valid (ht_valid),
      .o_ht_ready (ht_ready),
      .i_ht_hdr   (ht_hdr),
      .i_ht_lane  (ht_lane),
      .i_rec_valid(rec_valid),
      .o_rec_ready(rec_ready),
      .i_rec_hdr  (rec_hdr),
      .i_rec      (rec),
      .o_res_valid(res_valid),
      .i_res_ready(res_ready),
      .o_res_hdr  (res_hdr),
      .o_res_lane (res_lane)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR at %0t: %s", $time, what);
  endtask

  // Control outputs and handshake rules, sampled before the clock edge
  task automatic check_outputs(input bit in_reset);
    if ((^{ht_ready, rec_ready, res_valid}) === 1'bx) begin
      fail($sformatf("control output unknown (ht_ready %b rec_ready %b res_valid %b)",
                     ht_ready, rec_ready, res_valid));
      return;
    end
    if (res_valid !== (ht_valid || rec_valid)) fail("res_valid is not the OR of the inputs");
    if (ht_ready && rec_ready) fail("both sources taken");
    if (res_valid && res_ready && !(ht_ready || rec_ready)) fail("accepted beat has no source");
    if (ht_ready && ht_valid && res_ready && (res_hdr !== ht_hdr || res_lane !== ht_lane))
      fail("hash table beat not passed through");
    if (!in_reset) begin
      if (ht_ready && ht_valid && res_ready) ht_taken++;
      if (rec_ready && rec_valid && res_ready) rec_taken++;
    end
  endtask

  task automatic drive_random();
    ht_valid  = 1'($urandom_range(0, 1));
    rec_valid = 1'($urandom_range(0, 1));
    res_ready = ($urandom_range(0, 3) != 0);
    for (int word = 0; word < (LANE_W + 31) / 32; word++) ht_lane[word*32+:32] = $urandom;
    for (int word = 0; word < REC_W / 32; word++) rec[word*32+:32] = $urandom;
    ht_hdr  = HDR_W'($urandom);
    rec_hdr = {REC_HDR_W{1'b0}} | 1'b1;
  endtask

  initial begin
    void'($urandom(seed));

    // Reset from unknown state, inputs idle
    rst_n     = 1'b0;
    ht_valid  = 1'b0;
    rec_valid = 1'b0;
    res_ready = 1'b1;
    ht_hdr    = '0;
    ht_lane   = '0;
    rec_hdr   = '0;
    rec       = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    check_outputs(1'b1);
    rst_n = 1'b1;

    // Random traffic after reset
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle > 0) drive_random();
      #0.5;
      check_outputs(1'b0);
    end

    if (ht_taken == 0 || rec_taken == 0) fail("a source never transferred");
    $display("result mux gate level: %0d hash table beats, %0d record beats, %0d errors",
             ht_taken, rec_taken, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
