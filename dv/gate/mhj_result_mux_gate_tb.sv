// =============================================================================
// mhj_result_mux_gate_tb.sv : routed result mux netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module mhj_result_mux_gate_tb;

  // Small-build port widths of the netlist
  localparam int HDR_W = 14;
  localparam int LANE_W = 260;
  localparam int REC_W = 128;
  localparam int REC_HDR_W = 16;
  localparam int SLOTS = 2;
  localparam int CYCLES = 400;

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
  logic [    SLOTS-1:0] slot_idle;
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
      .o_res_lane (res_lane),
      .o_slot_idle(slot_idle)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR at %0t: %s", $time, what);
  endtask

  // Beats accepted and not yet passed on, each source in order
  logic [HDR_W+LANE_W-1:0] ht_queue [$];
  logic [HDR_W+LANE_W-1:0] rec_queue[$];

  // A record beat as the writer sees it: halves in units 0 and 1, kind merge
  function automatic logic [HDR_W+LANE_W-1:0] rec_as_result(logic [REC_HDR_W-1:0] header,
                                                            logic [REC_W-1:0] record);
    logic [ HDR_W-1:0] result_hdr;
    logic [LANE_W-1:0] lane;
    result_hdr = {header[REC_HDR_W-1:6], 3'd7, header[0]};
    lane = '0;
    lane[127:0] = record;
    lane[LANE_W-4+:4] = {2'b00, header[2], header[2]};
    return {result_hdr, lane};
  endfunction

  // Control outputs and handshake rules, sampled before the clock edge
  task automatic check_outputs(input bit in_reset);
    logic [HDR_W+LANE_W-1:0] out_beat;
    logic [SLOTS-1:0] slot_held;
    if ((^{ht_ready, rec_ready, res_valid, slot_idle}) === 1'bx) begin
      fail($sformatf(
           "control output unknown (ht_ready %b rec_ready %b res_valid %b slot_idle %b)",
           ht_ready,
           rec_ready,
           res_valid,
           slot_idle
           ));
      return;
    end
    if (in_reset) return;

    // a slot is idle exactly when neither buffer holds a beat of it
    slot_held = '0;
    foreach (ht_queue[index]) slot_held[ht_queue[index][HDR_W+LANE_W-1-:2]] = 1'b1;
    foreach (rec_queue[index]) slot_held[rec_queue[index][HDR_W+LANE_W-1-:2]] = 1'b1;
    if (slot_idle !== ~slot_held) fail("slot_idle does not show the buffered beats");
    if (res_valid !== (ht_queue.size() != 0 || rec_queue.size() != 0))
      fail("res_valid does not show the buffered beats");
    if (ht_ready !== (ht_queue.size() < 2)) fail("ht_ready is not the buffer room");
    if (rec_ready !== (rec_queue.size() < 2)) fail("rec_ready is not the buffer room");
    if (res_valid && res_ready) begin
      out_beat = {res_hdr, res_lane};
      if (ht_queue.size() != 0 && out_beat === ht_queue[0]) begin
        void'(ht_queue.pop_front());
        ht_taken++;
      end else if (rec_queue.size() != 0 && out_beat === rec_queue[0]) begin
        void'(rec_queue.pop_front());
        rec_taken++;
      end else begin
        fail("result beat is neither buffer head");
      end
    end
    if (ht_valid && ht_ready) ht_queue.push_back({ht_hdr, ht_lane});
    if (rec_valid && rec_ready) rec_queue.push_back(rec_as_result(rec_hdr, rec));
  endtask

  task automatic drive_random();
    ht_valid  = 1'($urandom_range(0, 1));
    rec_valid = 1'($urandom_range(0, 1));
    res_ready = ($urandom_range(0, 3) != 0);
    for (int word = 0; word < (LANE_W + 31) / 32; word++) ht_lane[word*32+:32] = $urandom;
    for (int word = 0; word < REC_W / 32; word++) rec[word*32+:32] = $urandom;
    ht_hdr  = {1'b0, 13'($urandom)};
    rec_hdr = {1'b0, 9'($urandom), 4'b0001, 1'b1, 1'($urandom)};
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
    if (ht_queue.size() > 2 || rec_queue.size() > 2) fail("a buffer holds more than two beats");
    $display("result mux gate level: %0d hash table beats, %0d record beats, %0d errors", ht_taken,
             rec_taken, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
