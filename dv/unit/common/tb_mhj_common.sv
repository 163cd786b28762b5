// =============================================================================
// tb_mhj_common.sv : unit test of the common wrappers
// =============================================================================

module tb_mhj_common;

  localparam int WATCHDOG_CYCLES = 400000;

  localparam int FIFO_WIDTH = 16;
  localparam int FIFO_DEPTH = 5;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int ARB_N = 5;
  localparam int ARB_IDX_W = $clog2(ARB_N);

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test_name;
  int    cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // FIFO
  // ===========================================================================

  logic                    fifo_flush = 1'b0;
  logic                    fifo_in_valid = 1'b0;
  logic                    fifo_in_ready;
  logic [  FIFO_WIDTH-1:0] fifo_in_data = '0;
  logic                    fifo_out_valid;
  logic                    fifo_out_ready = 1'b0;
  logic [  FIFO_WIDTH-1:0] fifo_out_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  mhj_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(fifo_flush),
      .i_valid(fifo_in_valid),
      .o_ready(fifo_in_ready),
      .i_data (fifo_in_data),
      .o_valid(fifo_out_valid),
      .i_ready(fifo_out_ready),
      .o_data (fifo_out_data),
      .o_count(fifo_count)
  );

  task automatic run_fifo(int cycles);
    logic [FIFO_WIDTH-1:0] model[$];
    int pops = 0;
    int fulls = 0;
    int flushes = 0;
    logic held = 1'b0;
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);

      // reset in mid-traffic
      if (step % 3000 == 1500) begin
        rst_n = 1'b0;
        fifo_in_valid = 1'b0;
        held = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        model.delete();
      end

      // phases of fill and drain pressure
      fifo_flush = ($urandom_range(299) == 0);
      if (!held) begin
        fifo_in_valid = ($urandom_range(9) < (((step / 500) % 2 != 0) ? 8 : 3));
        fifo_in_data  = FIFO_WIDTH'($urandom);
      end
      fifo_out_ready = ($urandom_range(9) < (((step / 500) % 2 != 0) ? 3 : 8));
      #1;

      if (fifo_count != FIFO_COUNT_W'(model.size()))
        $fatal(1, "fifo count %0d expected %0d", fifo_count, model.size());
      if (fifo_out_valid != (model.size() != 0)) $fatal(1, "fifo valid wrong");
      if (fifo_in_ready != (model.size() < FIFO_DEPTH)) $fatal(1, "fifo ready wrong");
      if (!fifo_in_ready) fulls++;

      if (fifo_flush) begin
        model.delete();
        flushes++;
        fifo_in_valid = 1'b0;
      end else begin
        if (fifo_out_valid && fifo_out_ready) begin
          if (fifo_out_data != model[0])
            $fatal(1, "fifo data %h expected %h", fifo_out_data, model[0]);
          void'(model.pop_front());
          pops++;
        end
        if (fifo_in_valid && fifo_in_ready) model.push_back(fifo_in_data);
      end
      held = fifo_in_valid && !fifo_in_ready && !fifo_flush;
    end
    @(negedge clk);
    fifo_in_valid  = 1'b0;
    fifo_out_ready = 1'b0;
    fifo_flush     = 1'b0;
    if (pops < cycles / 4 || fulls == 0 || flushes == 0)
      $fatal(1, "fifo traffic too thin: pops %0d fulls %0d flushes %0d", pops, fulls, flushes);
    $display("fifo: %0d pops, %0d full cycles, %0d flushes", pops, fulls, flushes);
  endtask

  // ===========================================================================
  // Round-robin arbiter
  // ===========================================================================

  logic [    ARB_N-1:0] arb_req = '0;
  logic                 arb_advance = 1'b0;
  logic [    ARB_N-1:0] arb_grant;
  logic [ARB_IDX_W-1:0] arb_grant_idx;
  logic                 arb_valid;

  mhj_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req      (arb_req),
      .i_advance  (arb_advance),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_grant_idx),
      .o_valid    (arb_valid)
  );

  task automatic run_arb(int cycles);
    int pointer = 0;
    int expected;
    int grants[ARB_N];
    for (int index = 0; index < ARB_N; index++) grants[index] = 0;
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);

      if (step % 2000 == 1000) begin
        rst_n = 1'b0;
        arb_req = '0;
        arb_advance = 1'b0;
        repeat (2) @(negedge clk);
        rst_n   = 1'b1;
        pointer = 0;
      end

      arb_req = (step % 400 < 100) ? '1 : ARB_N'($urandom);
      #1;

      expected = -1;
      for (int offset = 0; offset < ARB_N; offset++) begin
        if (expected < 0 && arb_req[(pointer+offset)%ARB_N]) expected = (pointer + offset) % ARB_N;
      end
      if (arb_valid != (expected >= 0)) $fatal(1, "arb valid wrong");
      if (expected >= 0) begin
        if (arb_grant != ARB_N'(1 << expected) || int'(arb_grant_idx) != expected)
          $fatal(
              1,
              "arb grant %b idx %0d expected %0d (pointer %0d req %b)",
              arb_grant,
              arb_grant_idx,
              expected,
              pointer,
              arb_req
          );
        arb_advance = ($urandom_range(3) != 0);
        if (arb_advance) begin
          pointer = (expected + 1) % ARB_N;
          grants[expected]++;
        end
      end else begin
        arb_advance = 1'b0;
        if (arb_grant != '0) $fatal(1, "arb grant without request");
      end
    end
    @(negedge clk);
    arb_req     = '0;
    arb_advance = 1'b0;
    for (int index = 0; index < ARB_N; index++) begin
      if (grants[index] < cycles / (4 * ARB_N)) $fatal(1, "arb requester %0d starved", index);
    end
    $display("arb: grants %p", grants);
  endtask

  // ===========================================================================
  // Single-port RAMs, flops and each macro tiling
  // ===========================================================================

  localparam int SPRAMS = 6;

  logic        spram_run = 1'b0;
  int unsigned spram_checks     [SPRAMS];

  tb_mhj_common_spram_agent #(
      .DEPTH(64),
      .WIDTH(48)
  ) u_spram_flops (
      .i_clk(clk),
      .i_run(spram_run),
      .o_checks(spram_checks[0])
  );
  tb_mhj_common_spram_agent #(
      .DEPTH(600),
      .WIDTH(40)
  ) u_spram_128x64 (
      .i_clk(clk),
      .i_run(spram_run),
      .o_checks(spram_checks[1])
  );
  tb_mhj_common_spram_agent #(
      .DEPTH(4096),
      .WIDTH(14)
  ) u_spram_2048x39 (
      .i_clk(clk),
      .i_run(spram_run),
      .o_checks(spram_checks[2])
  );
  tb_mhj_common_spram_agent #(
      .DEPTH(512),
      .WIDTH(300)
  ) u_spram_256x256 (
      .i_clk(clk),
      .i_run(spram_run),
      .o_checks(spram_checks[3])
  );
  tb_mhj_common_spram_agent #(
      .DEPTH(64),
      .WIDTH(512)
  ) u_spram_64x256 (
      .i_clk(clk),
      .i_run(spram_run),
      .o_checks(spram_checks[4])
  );
  tb_mhj_common_spram_agent #(
      .DEPTH(200),
      .WIDTH(20)
  ) u_spram_256x32 (
      .i_clk(clk),
      .i_run(spram_run),
      .o_checks(spram_checks[5])
  );

  task automatic run_spram(int cycles);
    @(negedge clk);
    spram_run = 1'b1;
    wait_cycles(cycles);
    @(negedge clk);
    spram_run = 1'b0;
    wait_cycles(2);
    for (int index = 0; index < SPRAMS; index++) begin
      if (spram_checks[index] < 100)
        $fatal(1, "spram %0d: only %0d reads checked", index, spram_checks[index]);
    end
    $display("spram: checks %p", spram_checks);
  endtask

  // ===========================================================================
  // Banked RAMs
  // ===========================================================================

  localparam int BANKED = 2;

  logic        banked_run = 1'b0;
  logic        banked_stream = 1'b0;
  int unsigned banked_checks        [BANKED];
  int unsigned banked_forwards      [BANKED];
  int unsigned banked_stalls        [BANKED];

  tb_mhj_common_banked_agent #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_banked_flops (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_run          (banked_run),
      .i_stream       (banked_stream),
      .o_checks       (banked_checks[0]),
      .o_forwards     (banked_forwards[0]),
      .o_stream_stalls(banked_stalls[0])
  );

  tb_mhj_common_banked_agent #(
      .DEPTH(128),
      .WIDTH(512)
  ) u_banked_macros (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_run          (banked_run),
      .i_stream       (banked_stream),
      .o_checks       (banked_checks[1]),
      .o_forwards     (banked_forwards[1]),
      .o_stream_stalls(banked_stalls[1])
  );

  task automatic run_banked(int cycles);
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      banked_run = 1'b1;
      wait_cycles(cycles / 8);

      // reset in mid-traffic
      @(negedge clk);
      rst_n = 1'b0;
      wait_cycles(2);
      @(negedge clk);
      rst_n = 1'b1;
      wait_cycles(cycles / 8);

      // Streaming at one write and one read a cycle must never stall.
      @(negedge clk);
      banked_run    = 1'b0;
      banked_stream = 1'b1;
      wait_cycles(cycles / 8);
      @(negedge clk);
      banked_stream = 1'b0;
    end
    wait_cycles(4);
    for (int index = 0; index < BANKED; index++) begin
      if (banked_checks[index] < 1000 || banked_forwards[index] < 20)
        $fatal(
            1,
            "banked %0d: %0d checks %0d forwards",
            index,
            banked_checks[index],
            banked_forwards[index]
        );
      if (banked_stalls[index] != 0)
        $fatal(1, "banked %0d: %0d write stalls while streaming", index, banked_stalls[index]);
    end
    $display("banked: checks %p forwards %p", banked_checks, banked_forwards);
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    rst_n = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "fifo":   run_fifo(20000);
      "arb":    run_arb(20000);
      "spram":  run_spram(20000);
      "banked": run_banked(40000);
      "all": begin
        run_fifo(20000);
        run_arb(20000);
        run_spram(20000);
        run_banked(40000);
      end
      default:  $fatal(1, "unknown test %s", test_name);
    endcase

    $display("TEST PASSED");
    $finish;
  end

endmodule
