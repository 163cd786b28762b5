// =============================================================================
// tb_mhj_merge_net.sv : unit testbench of the merge network
// =============================================================================

module tb_mhj_merge_net #(
    parameter bit SMALL = 1'b0
);

  import mhj_pkg::*;

  localparam build_e BUILD = SMALL ? BUILD_SMALL : BUILD_LARGE;
  localparam int LANES = num_lanes(BUILD);
  localparam int WAYS = merge_ways(BUILD);
  localparam int LEVELS = $clog2(WAYS);
  // a cell: lane queue, then compare and merger into the output beat
  localparam int LATENCY = LEVELS * 2;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_LIMIT = 200_000;

  typedef logic [SORT_KEY_W-1:0] sort_key_t;

  typedef enum int {
    MODE_RANDOM,
    MODE_EQUAL,
    MODE_PRESORTED,
    MODE_REVERSE,
    MODE_ONE_LEAF,
    MODE_SINGLES,
    MODE_EMPTY
  } mode_e;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   max_cycles = WATCHDOG_CYCLES;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                  clear;
  logic       [WAYS-1:0] leaf_valid;
  logic       [WAYS-1:0] leaf_ready;
  logic       [WAYS-1:0] leaf_room;
  logic                  clearing;
  merge_rec_t            leaf_rec   [ WAYS] [LANES];
  logic                  out_valid;
  logic                  out_ready;
  merge_rec_t            out_rec    [LANES];

  mhj_merge_net #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_leaf_valid(leaf_valid),
      .o_leaf_ready(leaf_ready),
      .o_leaf_room (leaf_room),
      .i_leaf_rec  (leaf_rec),
      .o_out_valid (out_valid),
      .i_out_ready (out_ready),
      .o_out_rec   (out_rec),
      .o_clearing  (clearing)
  );

  // ===========================================================================
  // Leaf sources
  // ===========================================================================

  // Each leaf offers its run in full beats, then sentinels for ever. A beat
  // stays on the port until it is taken.
  merge_rec_t leaf_q          [WAYS] [$];
  int         leaf_pos        [WAYS];
  logic       active = 1'b0;
  int         valid_pct = 100;
  int         ready_pct = 100;

  function automatic merge_rec_t leaf_entry(int leaf, int index);
    if (index < leaf_q[leaf].size()) return leaf_q[leaf][index];
    return MERGE_SENTINEL;
  endfunction

  int first_in_cycle = -1;
  int clear_age = 0;

  always @(posedge clk) begin
    if (rst_n && first_in_cycle < 0 && |(leaf_valid & leaf_ready)) first_in_cycle <= cycle;
    // The root closes in the cycle after the clear, the leaves LEVELS - 1
    // cycles later, and every port stays closed while the net is clearing.
    clear_age <= clear ? 1 : (clear_age > 0 && clear_age <= LEVELS) ? clear_age + 1 : 0;
    if ((!rst_n || clearing) && out_valid) begin
      errors++;
      $display("ERROR cycle %0d: the root offers a beat during reset or clear", cycle);
    end
    if ((!rst_n || clear_age == LEVELS) && leaf_ready != '0) begin
      errors++;
      $display("ERROR cycle %0d: a leaf is ready during reset or its clear", cycle);
    end
    if (clear_age >= 1 && clear_age <= LEVELS && !clearing) begin
      errors++;
      $display("ERROR cycle %0d: the net stopped clearing early", cycle);
    end
    if (rst_n && !clearing && (leaf_room & ~leaf_ready) != '0) begin
      errors++;
      $display("ERROR cycle %0d: a leaf shows room but is not ready", cycle);
    end
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      if (clear || !active) begin
        leaf_valid[leaf] <= 1'b0;
        leaf_pos[leaf]   <= 0;
      end else begin
        int pos;
        pos = leaf_pos[leaf];
        if (leaf_valid[leaf] && leaf_ready[leaf]) pos = pos + LANES;
        leaf_pos[leaf] <= pos;
        if (!leaf_valid[leaf] || leaf_ready[leaf]) begin
          leaf_valid[leaf] <= ($urandom_range(99) < valid_pct);
          for (int lane = 0; lane < LANES; lane++)
          leaf_rec[leaf][lane] <= leaf_entry(leaf, pos + lane);
        end
      end
    end
  end

  // ===========================================================================
  // Output monitor
  // ===========================================================================

  merge_rec_t expect_q             [$];
  int         got = 0;
  int         errors = 0;
  int         first_cycle = 0;
  int         last_cycle = 0;
  int         sentinel_beats = 0;
  int         first_out_valid = -1;
  logic       seen_sentinel = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= ($urandom_range(99) < ready_pct);
      if (out_valid && first_out_valid < 0) first_out_valid = cycle;
      if (out_valid && out_ready) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_rec[lane] == MERGE_SENTINEL) begin
            seen_sentinel = 1'b1;
          end else if (seen_sentinel) begin
            errors = errors + 1;
            if (errors < 10)
              $display("ERROR cycle %0d: record %h after a sentinel", cycle, out_rec[lane]);
          end else if (got >= expect_q.size()) begin
            errors = errors + 1;
            if (errors < 10) $display("ERROR cycle %0d: extra record %h", cycle, out_rec[lane]);
          end else begin
            if (out_rec[lane] != expect_q[got]) begin
              errors = errors + 1;
              if (errors < 10)
                $display(
                    "ERROR cycle %0d: record %0d is %h, expected %h",
                    cycle,
                    got,
                    out_rec[lane],
                    expect_q[got]
                );
            end
            if (got == 0) first_cycle = cycle;
            got = got + 1;
            last_cycle = cycle;
          end
        end
        if (out_rec[LANES-1] == MERGE_SENTINEL) sentinel_beats = sentinel_beats + 1;
      end
    end
  end

  // ===========================================================================
  // Group generation
  // ===========================================================================

  int row_next = 0;

  function automatic merge_rec_t make_rec(sort_key_t key, row_t row);
    merge_rec_t rec;
    rec.sentinel = 1'b0;
    rec.rec      = {key, row};
    return rec;
  endfunction

  function automatic sort_key_t random_key(int narrow);
    sort_key_t key;
    if (narrow != 0) return sort_key_t'($urandom_range(narrow - 1));
    key = {$urandom, $urandom, $urandom};
    return key;
  endfunction

  // rows are unique a group and come in a shuffled order
  function automatic row_t next_row();
    row_next = row_next + 1;
    return row_t'(row_next) * 32'h9E37_79B1;
  endfunction

  // The leaf count is read from a variable so the tool keeps this loop rolled
  // at every call site.
  int leaf_count = WAYS;

  task automatic build_group(mode_e mode, int max_run, int narrow);
    int one_leaf;
    one_leaf = $urandom_range(WAYS - 1);
    expect_q.delete();
    for (int leaf = 0; leaf < leaf_count; leaf++) begin
      int count;
      int pick;
      leaf_q[leaf].delete();
      pick = $urandom_range(99);
      case (mode)
        MODE_RANDOM:   count = (pick < 15) ? 0 : (pick < 30) ? 1 : $urandom_range(max_run);
        MODE_SINGLES:  count = (pick < 20) ? 0 : 1;
        MODE_ONE_LEAF: count = (leaf == one_leaf) ? max_run : 0;
        MODE_EMPTY:    count = 0;
        default:       count = $urandom_range(max_run);
      endcase
      for (int index = 0; index < count; index++) begin
        sort_key_t key;
        case (mode)
          MODE_EQUAL:     key = sort_key_t'(96'h5A5A);
          MODE_PRESORTED: key = sort_key_t'(leaf * 100_000 + $urandom_range(99_999));
          MODE_REVERSE:   key = sort_key_t'((WAYS - 1 - leaf) * 100_000 + $urandom_range(99_999));
          default:        key = random_key(narrow);
        endcase
        leaf_q[leaf].push_back(make_rec(key, next_row()));
      end
      leaf_q[leaf].sort();
      foreach (leaf_q[leaf][index]) expect_q.push_back(leaf_q[leaf][index]);
    end
    expect_q.sort();
  endtask

  // ===========================================================================
  // Group runs
  // ===========================================================================

  // The clear moves down a level a cycle, and the next group starts only
  // when the leaf level has cleared.
  task automatic pulse_clear();
    int waited;
    @(posedge clk);
    active <= 1'b0;
    clear  <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (clearing);
    if (waited != LEVELS + 1) begin
      errors++;
      $display("ERROR cycle %0d: clear took %0d cycles, expected %0d", cycle, waited, LEVELS + 1);
    end
  endtask

  task automatic start_group();
    first_in_cycle  = -1;
    first_out_valid = -1;
    got             = 0;
    seen_sentinel   = 1'b0;
    sentinel_beats  = 0;
    @(posedge clk);
    active <= 1'b1;
  endtask

  // Every record must leave, then sentinel beats only; a record that
  // follows is caught by the monitor.
  task automatic finish_group(string name);
    int waited;
    waited = 0;
    while ((got < expect_q.size() || sentinel_beats < 4) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (4 * LEVELS) @(posedge clk);
    $display("GROUP %s: %0d of %0d records out, cycle %0d", name, got, expect_q.size(), cycle);
    if (got != expect_q.size()) begin
      errors++;
      $display("ERROR %s: %0d of %0d records left the network", name, got, expect_q.size());
    end
    if (sentinel_beats < 4) begin
      errors++;
      $display("ERROR %s: no sentinels followed the records", name);
    end
    pulse_clear();
  endtask

  task automatic run_group(string name, mode_e mode, int max_run, int narrow);
    build_group(mode, max_run, narrow);
    start_group();
    finish_group(name);
  endtask

  task automatic set_rates(int valid, int ready);
    valid_pct = valid;
    ready_pct = ready;
  endtask

  task automatic random_rates();
    int pick;
    pick = $urandom_range(3);
    case (pick)
      0: set_rates(100, 100);
      1: set_rates(30 + $urandom_range(70), 100);
      2: set_rates(100, 20 + $urandom_range(80));
      default: set_rates(10 + $urandom_range(90), 10 + $urandom_range(90));
    endcase
  endtask

  // rate over the records of one group, first to last record out
  task automatic measure(string name, mode_e mode, int max_run, int narrow);
    real rate;
    set_rates(100, 100);
    run_group(name, mode, max_run, narrow);
    rate = (last_cycle > first_cycle) ? real'(expect_q.size()) / real'(last_cycle - first_cycle + 1) : 0.0;
    $display("RATE %s: %0d records in %0d cycles, %0.3f records a cycle (target %0d)", name,
             expect_q.size(), last_cycle - first_cycle + 1, rate, LANES);
    $display(
        "LATENCY %s: first leaf beat taken to first root beat valid, %0d cycles (expected %0d)",
        name, first_out_valid - first_in_cycle, LATENCY);
    if (first_out_valid - first_in_cycle != LATENCY) begin
      errors++;
      $display("ERROR %s: latency differs", name);
    end
    if (rate < 0.95 * LANES) begin
      errors++;
      $display("ERROR %s: rate %0.3f is below %0.2f", name, rate, 0.95 * LANES);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  string test_name;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    clear = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "random": begin
        for (int group = 0; group < 30; group++) begin
          random_rates();
          run_group($sformatf("random group %0d", group), MODE_RANDOM, 1 + $urandom_range(40),
                    (group % 3 == 0) ? 4 : 0);
        end
      end
      "edges": begin
        mode_e modes[6] = '{
            MODE_EMPTY,
            MODE_SINGLES,
            MODE_EQUAL,
            MODE_ONE_LEAF,
            MODE_SINGLES,
            MODE_EMPTY
        };
        for (int round = 0; round < 3; round++) begin
          foreach (modes[index]) begin
            random_rates();
            run_group($sformatf("%s round %0d", modes[index].name(), round), modes[index],
                      1 + $urandom_range(60), 0);
          end
        end
        set_rates(50, 50);
        run_group("one leaf, one record", MODE_ONE_LEAF, 1, 0);
        run_group("equal keys, long runs", MODE_EQUAL, 100, 0);
      end
      "orders": begin
        for (int round = 0; round < 4; round++) begin
          random_rates();
          run_group($sformatf("presorted %0d", round), MODE_PRESORTED, 1 + $urandom_range(50), 0);
          random_rates();
          run_group($sformatf("reverse %0d", round), MODE_REVERSE, 1 + $urandom_range(50), 0);
        end
      end
      "clear_mid": begin
        for (int round = 0; round < 12; round++) begin
          random_rates();
          build_group(MODE_RANDOM, 40, 0);
          start_group();
          repeat ($urandom_range(4 * LEVELS * 3)) @(posedge clk);
          pulse_clear();
          random_rates();
          run_group($sformatf("after clear %0d", round), MODE_RANDOM, 1 + $urandom_range(30), 0);
        end
      end
      "reset_mid": begin
        // The next group is offered while reset is still asserted, so its
        // first beats are taken in the first cycle after reset.
        for (int round = 0; round < 6; round++) begin
          random_rates();
          build_group(MODE_RANDOM, 40, 0);
          start_group();
          repeat ($urandom_range(60)) @(posedge clk);
          rst_n  <= 1'b0;
          active <= 1'b0;
          repeat (2) @(posedge clk);
          set_rates(100, 100);
          build_group(MODE_RANDOM, 1 + $urandom_range(30), 0);
          start_group();
          @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          @(negedge clk);
          if (first_in_cycle != cycle - 1) begin
            errors++;
            $display("ERROR no leaf beat was taken in the first cycle after reset");
          end
          finish_group($sformatf("after reset %0d", round));
        end
      end
      "rate_single": begin
        measure("one leaf path", MODE_ONE_LEAF, 2048, 0);
        measure("equal keys, runs drain in turn", MODE_EQUAL, 128, 0);
        measure("presorted leaves", MODE_PRESORTED, 128, 0);
      end
      "rate_all": begin
        measure("all leaves, random keys", MODE_RANDOM, 256, 0);
        measure("all leaves, reverse order", MODE_REVERSE, 128, 0);
      end
      default: begin
        errors++;
        $display("ERROR unknown test %s", test_name);
      end
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
