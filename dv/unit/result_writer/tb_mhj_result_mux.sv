// =============================================================================
// tb_mhj_result_mux.sv : row sharing and flush order at the result mux
// =============================================================================

module tb_mhj_result_mux
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int LANES = num_lanes(BUILD);
  localparam int HT_ROWS_MAX = LANES * OUT_UNITS;
  localparam int REC_ROWS_MAX = LANES;
  localparam int UNITS_PER_REC = REC_W / OUT_UNIT_W;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int MEASURE_CYCLES = 2000;
  localparam int RANDOM_CYCLES = 20000;
  localparam real ROW_SHARE_MIN = 0.45;

  typedef struct {
    int        id;
    int        rows;
    beat_hdr_t hdr;
    res_lane_t lane[LANES];
  } ht_beat_t;

  typedef struct {
    int        id;
    int        rows;
    rec_hdr_t  hdr;
    sort_rec_t rec[LANES];
  } rec_beat_t;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    cycle = 0;
  string test_name;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic      ht_valid = 1'b0;
  logic      ht_ready;
  beat_hdr_t ht_hdr = '0;
  res_lane_t ht_lane   [LANES];
  logic      rec_valid = 1'b0;
  logic      rec_ready;
  rec_hdr_t  rec_hdr = '0;
  sort_rec_t rec       [LANES];
  logic      res_valid;
  logic      res_ready = 1'b0;
  beat_hdr_t res_hdr;
  res_lane_t res_lane  [LANES];
  logic [num_slots(BUILD)-1:0] mux_slot_idle;

  mhj_result_mux #(
      .BUILD(BUILD)
  ) u_dut (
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
      .i_slot_room('1),
      .o_res_valid(res_valid),
      .i_res_ready(res_ready),
      .o_res_hdr  (res_hdr),
      .o_res_lane (res_lane),
      .o_slot_idle(mux_slot_idle)
  );

  // Mux and writer together, for the flush order test
  logic flush_start = 1'b0;
  logic flush_done;

  tb_mhj_result_flush_env #(
      .BUILD(BUILD)
  ) u_flush (
      .i_clk  (clk),
      .i_start(flush_start),
      .o_done (flush_done)
  );

  // ===========================================================================
  // Knobs and counters
  // ===========================================================================

  // A row count of 0 draws one at random for every beat
  int        ht_rows_set = 0;
  int        rec_rows_set = 0;
  int        ht_pct = 100;
  int        rec_pct = 100;
  int        ready_pct = 100;
  bit        ht_on = 1'b0;
  bit        rec_on = 1'b0;
  int        next_id = 1;
  ht_beat_t  ht_exp_q  [$];
  rec_beat_t rec_exp_q [$];
  ht_beat_t  ht_cur;
  rec_beat_t rec_cur;
  bit        ht_fire;
  bit        rec_fire;
  longint    beats_out = 0;
  longint    ht_rows_out = 0;
  longint    rec_rows_out = 0;
  longint    ht_beats_out = 0;
  longint    rec_beats_out = 0;

  // ===========================================================================
  // Beat makers
  // ===========================================================================

  function automatic ht_beat_t make_ht();
    ht_beat_t beat;
    int       rows;
    int       units[$];
    rows = (ht_rows_set != 0) ? ht_rows_set : $urandom_range(HT_ROWS_MAX, 1);
    beat.id = next_id++;
    beat.rows = rows;
    beat.hdr = '0;
    beat.hdr.tag.slot = slot_t'($urandom_range(num_slots(BUILD) - 1));
    beat.hdr.kind = KIND_PROBE;
    for (int lane = 0; lane < LANES; lane++) begin
      beat.lane[lane] = '0;
      for (int unit = 0; unit < OUT_UNITS; unit++) begin
        beat.lane[lane].unit[unit] = {32'(beat.id), 32'(lane * OUT_UNITS + unit)};
        units.push_back(lane * OUT_UNITS + unit);
      end
    end
    units.shuffle();
    for (int pick = 0; pick < rows; pick++) begin
      beat.lane[units[pick]/OUT_UNITS].mask[units[pick]%OUT_UNITS] = 1'b1;
    end
    return beat;
  endfunction

  function automatic rec_beat_t make_rec();
    rec_beat_t beat;
    int        rows;
    rows = (rec_rows_set != 0) ? rec_rows_set : $urandom_range(REC_ROWS_MAX, 1);
    beat.id = next_id++;
    beat.rows = rows;
    beat.hdr = '0;
    beat.hdr.tag.slot = slot_t'($urandom_range(num_slots(BUILD) - 1));
    beat.hdr.mask = MAX_LANES'((1 << rows) - 1);
    for (int lane = 0; lane < LANES; lane++) begin
      beat.rec[lane] = {$urandom, $urandom, 32'(lane), 32'(beat.id)};
    end
    return beat;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  always @(posedge clk) begin
    ht_fire  <= ht_valid && ht_ready;
    rec_fire <= rec_valid && rec_ready;
  end

  // A beat stays offered until it is taken
  always @(negedge clk) begin
    if (!rst_n) begin
      ht_valid  <= 1'b0;
      rec_valid <= 1'b0;
    end else begin
      if (ht_fire || !ht_valid) begin
        if (ht_on && $urandom_range(99) < ht_pct) begin
          ht_cur = make_ht();
          ht_exp_q.push_back(ht_cur);
          ht_valid <= 1'b1;
          ht_hdr   <= ht_cur.hdr;
          ht_lane  <= ht_cur.lane;
        end else begin
          ht_valid <= 1'b0;
        end
      end
      if (rec_fire || !rec_valid) begin
        if (rec_on && $urandom_range(99) < rec_pct) begin
          rec_cur = make_rec();
          rec_exp_q.push_back(rec_cur);
          rec_valid <= 1'b1;
          rec_hdr   <= rec_cur.hdr;
          rec     <= rec_cur.rec;
        end else begin
          rec_valid <= 1'b0;
        end
      end
    end
    res_ready <= rst_n && $urandom_range(99) < ready_pct;
  end

  // ===========================================================================
  // Output checker
  // ===========================================================================

  function automatic int count_rows(res_lane_t lanes[LANES]);
    int rows = 0;
    for (int lane = 0; lane < LANES; lane++) rows += $countones(lanes[lane].mask);
    return rows;
  endfunction

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      beats_out++;
      if (res_hdr.kind == KIND_MERGE) begin
        rec_beat_t exp;
        if (rec_exp_q.size() == 0) $fatal(1, "record beat with none sent");
        exp = rec_exp_q.pop_front();
        if (res_hdr.tag != exp.hdr.tag) $fatal(1, "record beat %0d: tag differs", exp.id);
        if (count_rows(res_lane) != exp.rows * UNITS_PER_REC) begin
          $fatal(1, "record beat %0d: %0d units for %0d records", exp.id, count_rows(res_lane),
                 exp.rows);
        end
        for (int r = 0; r < exp.rows; r++) begin
          for (int half = 0; half < UNITS_PER_REC; half++) begin
            int place;
            place = r * UNITS_PER_REC + half;
            if (res_lane[place/OUT_UNITS].unit[place%OUT_UNITS] !=
                exp.rec[r][half*OUT_UNIT_W+:OUT_UNIT_W]) begin
              $fatal(1, "record beat %0d: record %0d half %0d differs: %h, sent %h", exp.id, r, half, res_lane[place/OUT_UNITS].unit[place%OUT_UNITS], exp.rec[r]);
            end
          end
        end
        rec_rows_out += exp.rows;
        rec_beats_out++;
      end else begin
        ht_beat_t exp;
        if (ht_exp_q.size() == 0) $fatal(1, "join beat with none sent");
        exp = ht_exp_q.pop_front();
        if (res_hdr != exp.hdr) $fatal(1, "join beat %0d: header differs", exp.id);
        for (int lane = 0; lane < LANES; lane++) begin
          if (res_lane[lane] != exp.lane[lane]) $fatal(1, "join beat %0d: lane %0d differs", exp.id, lane);
        end
        ht_rows_out += exp.rows;
        ht_beats_out++;
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int waited = 0;
    ht_on  = 1'b0;
    rec_on = 1'b0;
    ready_pct = 100;
    while (ht_exp_q.size() != 0 || rec_exp_q.size() != 0) begin
      @(posedge clk);
      if (++waited > 1000) $fatal(1, "beats still waiting after %0d cycles", waited);
    end
    repeat (4) @(posedge clk);
    if (!(&mux_slot_idle)) $fatal(1, "slots %b not idle with the mux empty", ~mux_slot_idle);
  endtask

  // Both sources loaded and the writer always ready
  task automatic measure(string what, int ht_rows, int rec_rows);
    longint beats0, ht0, rec0;
    longint beats, ht, rec;
    real    total;
    ht_rows_set = ht_rows;
    rec_rows_set = rec_rows;
    ht_pct = 100;
    rec_pct = 100;
    ready_pct = 100;
    ht_on = 1'b1;
    rec_on = 1'b1;
    repeat (50) @(posedge clk);
    beats0 = beats_out;
    ht0 = ht_rows_out;
    rec0 = rec_rows_out;
    repeat (MEASURE_CYCLES) @(posedge clk);
    beats = beats_out - beats0;
    ht = ht_rows_out - ht0;
    rec = rec_rows_out - rec0;
    total = real'(ht + rec);
    $display("%s: %0d beats in %0d cycles, rows a cycle: join %0.3f, sort %0.3f", what, beats,
             MEASURE_CYCLES, real'(ht) / MEASURE_CYCLES, real'(rec) / MEASURE_CYCLES);
    if (beats != MEASURE_CYCLES) $fatal(1, "%s: %0d beats in %0d cycles", what, beats, MEASURE_CYCLES);
    if (real'(ht) < ROW_SHARE_MIN * total || real'(rec) < ROW_SHARE_MIN * total) begin
      $fatal(1, "%s: join %0d rows and sort %0d rows, each must have %0.2f of them", what, ht, rec,
             ROW_SHARE_MIN);
    end
    if (ht - rec > HT_ROWS_MAX + REC_ROWS_MAX || rec - ht > HT_ROWS_MAX + REC_ROWS_MAX) begin
      $fatal(1, "%s: join %0d rows and sort %0d rows differ by more than %0d", what, ht, rec,
             HT_ROWS_MAX + REC_ROWS_MAX);
    end
    drain();
  endtask

  // A join beat picked alone stalls until a record beat waits behind it
  task automatic stall_alone(int rounds);
    for (int round = 0; round < rounds; round++) begin
      ht_rows_set = 0;
      rec_rows_set = 0;
      ready_pct = 100;
      ht_on = 1'b1;
      rec_on = 1'b1;
      repeat ($urandom_range(12, 1)) @(posedge clk);
      rec_on = 1'b0;
      repeat ($urandom_range(6, 3)) @(posedge clk);
      @(negedge clk);
      ready_pct = 0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
      rec_on = 1'b1;
      repeat ($urandom_range(6, 3)) @(posedge clk);
      ready_pct = 100;
      repeat ($urandom_range(6, 1)) @(posedge clk);
    end
    drain();
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task automatic test_mux_share();
    measure("one pair against full record beats", 1, REC_ROWS_MAX);
    measure("full join beats against one record", HT_ROWS_MAX, 1);
    measure("random counts", 0, 0);
    stall_alone(200);
    ht_rows_set = 0;
    rec_rows_set = 0;
    ht_pct = 60;
    rec_pct = 60;
    ready_pct = 60;
    ht_on = 1'b1;
    rec_on = 1'b1;
    repeat (RANDOM_CYCLES) @(posedge clk);
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mux_share";
    for (int lane = 0; lane < LANES; lane++) begin
      ht_lane[lane] = '0;
      rec[lane] = '0;
    end
    reset_dut();
    case (test_name)
      "mux_share", "mux_share_small": begin
        test_mux_share();
        if (ht_beats_out == 0 || rec_beats_out == 0) $fatal(1, "a source sent no beat");
        $display("%s: %0d join beats and %0d record beats", test_name, ht_beats_out,
                 rec_beats_out);
      end
      "mux_flush": begin
        flush_start = 1'b1;
        wait (flush_done);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
