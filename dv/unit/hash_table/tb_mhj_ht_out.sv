// =============================================================================
// tb_mhj_ht_out.sv : unit test of row sharing at the hash table output
// =============================================================================

module tb_mhj_ht_out
  import mhj_pkg::*;
  import mhj_ht_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int BANKS = num_banks(BUILD);
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int MEASURE_CYCLES = 4000;
  localparam int RANDOM_CYCLES = 20000;
  // grant in cycle 0, bank result in cycle 3
  localparam int RESULT_LAG = 3;
  localparam real PAIR_SHARE_MIN = 0.45;
  // the chain's own rate where four lanes leave the output room for it
  localparam real CHAIN_RATE_MIN = 0.9;
  localparam int TABLE_SLOT = 0;
  localparam int CHAIN_SLOT = 1;

  typedef struct {
    int      due;
    int      lane;
    result_t result;
  } pending_t;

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

  bank_out_t                bank_out     [BANKS];
  port_t                    bank_port    [BANKS];
  logic        [BANKS-1:0]  bank_walk_valid = '0;
  chain_walk_t              bank_walk    [BANKS];
  logic        [LANES-1:0]  port_valid = '0;
  lookup_t                  port         [LANES];
  logic        [LANES-1:0]  grant_lane = '0;
  logic                     credit_ok;
  slot_state_t              slot_state   [SLOTS];
  logic        [SLOTS-1:0]  slot_clear = '0;
  logic                     res_valid;
  logic                     res_ready = 1'b0;
  beat_hdr_t                res_hdr;
  res_lane_t                res_lane     [LANES];
  logic        [LANES-1:0]  probe_valid;
  job_tag_t                 probe_tag    [LANES];
  logic        [LANES-1:0]  walk_valid;
  chain_walk_t              walk         [LANES];
  logic                     chain_valid = 1'b0;
  logic                     chain_ready;
  result_t                  chain = '0;
  logic        [SLOTS-1:0]  slot_busy;

  mhj_ht_out #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_bank_out       (bank_out),
      .i_bank_port      (bank_port),
      .i_bank_walk_valid(bank_walk_valid),
      .i_bank_walk      (bank_walk),
      .i_port_valid     (port_valid),
      .i_port           (port),
      .i_grant_lane     (grant_lane),
      .o_credit_ok      (credit_ok),
      .i_slot_state     (slot_state),
      .i_slot_clear     (slot_clear),
      .o_res_valid      (res_valid),
      .i_res_ready      (res_ready),
      .o_res_hdr        (res_hdr),
      .o_res_lane       (res_lane),
      .o_probe_valid    (probe_valid),
      .o_probe_tag      (probe_tag),
      .o_walk_valid     (walk_valid),
      .o_walk           (walk),
      .i_chain_valid    (chain_valid),
      .o_chain_ready    (chain_ready),
      .i_chain          (chain),
      .o_slot_busy      (slot_busy)
  );

  // ===========================================================================
  // Knobs and counters
  // ===========================================================================

  // A pair count of 0 draws one at random for every result
  int       table_pairs_set = 1;
  int       table_pct = 100;
  int       chain_pct = 100;
  int       ready_pct = 100;
  bit       table_on = 1'b0;
  bit       chain_on = 1'b0;
  bit       mixed_slots = 1'b0;
  int       next_id = 1;
  bit       sent_ids     [int];
  pending_t pend_q       [$];
  bit       chain_fire;
  longint   table_pairs_out = 0;
  longint   chain_pairs_out = 0;
  longint   beats_out = 0;
  longint   idle_ready_cycles = 0;

  // Row ids carry the stream in their top bit
  function automatic logic [OUT_UNIT_W-1:0] make_pair(bit from_chain);
    int id;
    id = next_id++;
    sent_ids[id] = from_chain;
    return pair(row_t'(id), row_t'(from_chain ? 32'h8000_0000 | id : id));
  endfunction

  function automatic job_tag_t make_tag(int slot);
    job_tag_t tag;
    tag.slot  = slot_t'(slot);
    tag.epoch = slot_state[slot].epoch;
    return tag;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  always @(posedge clk) chain_fire <= chain_valid && chain_ready;

  // A grant takes a credit, and its bank result follows RESULT_LAG cycles later
  always @(negedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) bank_out[bank] <= '0;
    grant_lane <= '0;
    if (!rst_n) begin
      pend_q.delete();
      chain_valid <= 1'b0;
    end else begin
      if (table_on && credit_ok) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if ($urandom_range(99) < table_pct) begin
            pending_t entry;
            int       pairs;
            pairs = (table_pairs_set != 0) ? table_pairs_set : $urandom_range(OUT_UNITS, 1);
            entry.due = cycle + RESULT_LAG;
            entry.lane = lane;
            entry.result = '0;
            entry.result.tag = make_tag(mixed_slots ? $urandom_range(1) : TABLE_SLOT);
            entry.result.kind = KIND_PROBE;
            for (int unit = 0; unit < pairs; unit++) begin
              entry.result.lane.mask[unit] = 1'b1;
              entry.result.lane.unit[unit] = make_pair(1'b0);
            end
            grant_lane[lane] <= 1'b1;
            pend_q.push_back(entry);
          end
        end
      end
      while (pend_q.size() != 0 && pend_q[0].due <= cycle) begin
        pending_t entry;
        entry = pend_q.pop_front();
        bank_out[entry.lane].valid  <= 1'b1;
        bank_out[entry.lane].result <= entry.result;
      end

      if (chain_fire || !chain_valid) begin
        if (chain_on && $urandom_range(99) < chain_pct) begin
          result_t result;
          result = '0;
          result.tag = make_tag(mixed_slots ? $urandom_range(1) : CHAIN_SLOT);
          result.kind = KIND_PROBE;
          result.lane.mask[0] = 1'b1;
          result.lane.unit[0] = make_pair(1'b1);
          chain_valid <= 1'b1;
          chain <= result;
        end else begin
          chain_valid <= 1'b0;
        end
      end
    end
    res_ready <= rst_n && $urandom_range(99) < ready_pct;
  end

  // ===========================================================================
  // Output checker
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      beats_out++;
      if (!(res_hdr.tag.slot inside {slot_t'(TABLE_SLOT), slot_t'(CHAIN_SLOT)})) begin
        $fatal(1, "beat of slot %0d", res_hdr.tag.slot);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        for (int unit = 0; unit < OUT_UNITS; unit++) begin
          if (res_lane[lane].mask[unit]) begin
            int id;
            bit from_chain;
            id = int'(res_lane[lane].unit[unit][63:32]);
            from_chain = res_lane[lane].unit[unit][31];
            if (!sent_ids.exists(id)) $fatal(1, "pair %0d not sent or sent twice", id);
            if (sent_ids[id] != from_chain) $fatal(1, "pair %0d changed its stream", id);
            sent_ids.delete(id);
            if (from_chain) chain_pairs_out++;
            else table_pairs_out++;
          end
        end
      end
    end
    if (rst_n && !res_valid && res_ready && (u_dut.head_live != '0 || u_dut.chain_head_live)) begin
      idle_ready_cycles++;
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
    table_on = 1'b0;
    chain_on = 1'b0;
    ready_pct = 100;
    while (sent_ids.size() != 0) begin
      @(posedge clk);
      if (++waited > 2000) $fatal(1, "%0d pairs still waiting after %0d cycles", sent_ids.size(), waited);
    end
    repeat (8) @(posedge clk);
    if (slot_busy != '0) $fatal(1, "slots busy %b after the drain", slot_busy);
  endtask

  // Both streams offered in every cycle
  task automatic measure(string what, int table_pairs, int ready, output real table_rate,
                         output real chain_rate);
    longint table0, chain0, idle0;
    longint table_count, chain_count;
    table_pairs_set = table_pairs;
    table_pct = 100;
    chain_pct = 100;
    ready_pct = ready;
    table_on = 1'b1;
    chain_on = 1'b1;
    repeat (100) @(posedge clk);
    table0 = table_pairs_out;
    chain0 = chain_pairs_out;
    idle0 = idle_ready_cycles;
    repeat (MEASURE_CYCLES) @(posedge clk);
    table_count = table_pairs_out - table0;
    chain_count = chain_pairs_out - chain0;
    table_rate = real'(table_count) / MEASURE_CYCLES;
    chain_rate = real'(chain_count) / MEASURE_CYCLES;
    $display("%s: pairs a cycle: table %0.3f, chain %0.3f", what, table_rate, chain_rate);
    if (idle_ready_cycles != idle0) begin
      $fatal(1, "%s: %0d cycles with a live result, the writer ready and no beat", what,
             idle_ready_cycles - idle0);
    end
    drain();
  endtask

  task automatic check_share(string what, real table_rate, real chain_rate);
    real total;
    total = table_rate + chain_rate;
    if (table_rate < PAIR_SHARE_MIN * total || chain_rate < PAIR_SHARE_MIN * total) begin
      $fatal(1, "%s: table %0.3f and chain %0.3f pairs a cycle, each must have %0.2f of them",
             what, table_rate, chain_rate, PAIR_SHARE_MIN);
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task automatic test_out_share();
    real table_rate;
    real chain_rate;
    measure("one pair a result, writer ready a quarter", 1, 25, table_rate, chain_rate);
    check_share("one pair a result", table_rate, chain_rate);
    measure("four pairs a result, writer ready a quarter", OUT_UNITS, 25, table_rate, chain_rate);
    check_share("four pairs a result", table_rate, chain_rate);
    measure("one pair a result, writer always ready", 1, 100, table_rate, chain_rate);
    check_share("writer always ready", table_rate, chain_rate);
    if (LANES > 1 && chain_rate < CHAIN_RATE_MIN) begin
      $fatal(1, "chain %0.3f pairs a cycle with the writer always ready, under %0.2f", chain_rate,
             CHAIN_RATE_MIN);
    end

    // both streams on both slots, so that beats carry pairs of both
    table_pairs_set = 0;
    table_pct = 50;
    chain_pct = 70;
    ready_pct = 50;
    mixed_slots = 1'b1;
    table_on = 1'b1;
    chain_on = 1'b1;
    repeat (RANDOM_CYCLES) @(posedge clk);
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "out_share";
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_out[bank]  = '0;
      bank_port[bank] = port_t'(bank % LANES);
      bank_walk[bank] = '0;
    end
    for (int lane = 0; lane < LANES; lane++) port[lane] = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot] = '0;
      slot_state[slot].active = 1'b1;
      slot_state[slot].epoch = epoch_t'(slot + 3);
    end
    reset_dut();
    case (test_name)
      "out_share": test_out_share();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (table_pairs_out == 0 || chain_pairs_out == 0) $fatal(1, "a stream sent no pair");
    $display("%s: %0d table pairs and %0d chain pairs in %0d beats", test_name, table_pairs_out,
             chain_pairs_out, beats_out);
    $display("TEST PASSED");
    $finish;
  end

endmodule
