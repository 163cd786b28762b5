// =============================================================================
// tb_mhj_key_norm.sv : unit test of the key normalizer and hash
// =============================================================================

module tb_mhj_key_norm
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int WATCHDOG_CYCLES = 2_000_000;

  typedef logic [7:0] byte_q_t[$];

  typedef struct {
    beat_hdr_t   hdr;
    tuple_lane_t lane[LANES];
  } in_beat_t;

  typedef struct {
    beat_hdr_t  hdr;
    norm_lane_t lane[LANES];
    logic       null_error;
    logic       expect_out;
  } exp_beat_t;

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

  logic                    beat_valid = 1'b0;
  logic                    beat_ready;
  beat_hdr_t               beat_hdr = '0;
  tuple_lane_t             beat_lane         [LANES];
  slot_job_t               slot_job          [SLOTS];
  slot_state_t             slot_state        [SLOTS];
  logic        [NUM_DESTS-1:0] out_valid;
  beat_hdr_t               out_hdr;
  norm_lane_t              out_lane          [LANES];
  err_evt_t                err;
  logic        [SLOTS-1:0] slot_idle;

  mhj_key_norm #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat_hdr  (beat_hdr),
      .i_beat_lane (beat_lane),
      .i_slot_job  (slot_job),
      .i_slot_state(slot_state),
      .o_out_valid (out_valid),
      .o_out_hdr   (out_hdr),
      .o_out_lane  (out_lane),
      .o_err       (err),
      .o_slot_idle (slot_idle)
  );

  // destination queues, each drained at its own random ready
  logic        [NUM_DESTS-1:0] dest_valid;
  logic        [NUM_DESTS-1:0] dest_ready = '0;
  beat_hdr_t                   dest_hdr    [NUM_DESTS];
  norm_lane_t                  dest_lane   [NUM_DESTS][LANES];
  logic        [    SLOTS-1:0] credit_return[NUM_DESTS];
  logic        [    SLOTS-1:0] queue_idle  [NUM_DESTS];

  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : g_queue
    mhj_key_norm_queue #(
        .BUILD(BUILD)
    ) u_queue (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_valid     (out_valid[dest]),
        .i_hdr       (out_hdr),
        .i_lane      (out_lane),
        .o_valid     (dest_valid[dest]),
        .i_ready     (dest_ready[dest]),
        .o_hdr       (dest_hdr[dest]),
        .o_lane      (dest_lane[dest]),
        .o_credit    (credit_return[dest]),
        .i_slot_state(slot_state),
        .o_slot_idle (queue_idle[dest])
    );
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [31:0] crc_table[256];

  function automatic void build_crc_table();
    for (int value = 0; value < 256; value++) begin
      logic [31:0] entry = 32'(value);
      for (int step = 0; step < 8; step++) begin
        entry = entry[0] ? ((entry >> 1) ^ 32'h82F6_3B78) : (entry >> 1);
      end
      crc_table[value] = entry;
    end
  endfunction

  function automatic logic [31:0] model_hash(key_t key);
    logic [31:0] crc = 32'hFFFF_FFFF;
    logic [63:0] product;
    logic [31:0] mixed;
    for (int index = 0; index < 16; index++) begin
      logic [7:0] key_byte = key[127-8*index-:8];
      crc = crc_table[crc[7:0]^key_byte] ^ (crc >> 8);
    end
    crc     = ~crc;
    product = 64'(crc) * 64'h9E37_79B1;
    mixed   = product[31:0];
    return mixed ^ (mixed >> 16);
  endfunction

  function automatic int col_bytes(key_col_t col);
    return 1 << col.width_log2;
  endfunction

  // NaN by its IEEE 754 definition: all-ones exponent, nonzero fraction
  function automatic logic is_float_nan(logic [63:0] raw, int width);
    if (width == 4) return (raw[30:23] == 8'hFF) && (raw[22:0] != 0);
    return (raw[62:52] == 11'h7FF) && (raw[51:0] != 0);
  endfunction

  // numeric value of a non-NaN float, binary32 rebuilt by arithmetic
  function automatic real float_value(logic [63:0] raw, int width);
    real magnitude;
    int  exponent;
    if (width == 8) return $bitstoreal(raw);
    if (raw[30:23] == 8'hFF) begin
      magnitude = $bitstoreal(64'h7FF0_0000_0000_0000);
    end else begin
      magnitude = (raw[30:23] == 8'h00) ? real'(raw[22:0]) : real'({1'b1, raw[22:0]});
      exponent  = (raw[30:23] == 8'h00) ? -149 : int'(raw[30:23]) - 150;
      for (int step = 0; step < exponent; step++) magnitude = magnitude * 2.0;
      for (int step = 0; step > exponent; step--) magnitude = magnitude / 2.0;
    end
    return raw[31] ? -magnitude : magnitude;
  endfunction

  function automatic logic is_float_zero(logic [63:0] raw, int width);
    return float_value(raw, width) == 0.0;
  endfunction

  // big-endian normalized bytes of one value, before direction
  function automatic byte_q_t order_bytes(logic [63:0] raw, key_col_t col);
    byte_q_t        result;
    int             width = col_bytes(col);
    logic    [63:0] value = raw;
    if (width < 8) value = value & ((64'd1 << (8 * width)) - 1);
    if (col.ktype == KT_FLOAT && width >= 4) begin
      if (is_float_nan(value, width))
        value = (width == 4) ? 64'h7FC0_0000 : 64'h7FF8_0000_0000_0000;
      else if (is_float_zero(value, width)) value = 0;
      if (value[8*width-1]) value = ~value;
      else value[8*width-1] = 1'b1;
    end else if (col.ktype == KT_SINT) begin
      value[8*width-1] = !value[8*width-1];
    end
    for (int index = width - 1; index >= 0; index--) result.push_back(value[8*index+:8]);
    return result;
  endfunction

  function automatic exp_beat_t model_beat(in_beat_t beat, plan_t plan);
    exp_beat_t expected;
    expected.hdr        = beat.hdr;
    expected.null_error = 1'b0;
    expected.expect_out = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      byte_q_t key_bytes;
      logic    never_match = 1'b0;
      key_t    key = '0;
      for (int col = 0; col < int'(plan.num_keys); col++) begin
        key_col_t col_plan = plan.col[col];
        logic is_null = beat.lane[lane].is_null[col];
        int width = col_bytes(col_plan);
        logic nan = !is_null && col_plan.ktype == KT_FLOAT && width >= 4 && is_float_nan(
            beat.lane[lane].col[col], width
        );
        byte_q_t value_bytes = order_bytes(beat.lane[lane].col[col], col_plan);
        if (is_null || nan) never_match = 1'b1;
        if (is_null && !col_plan.nullable && beat.lane[lane].valid) expected.null_error = 1'b1;
        if (plan.op == OP_SORT) begin
          if (col_plan.nullable) key_bytes.push_back(is_null ? 8'h01 : 8'h00);
          foreach (value_bytes[index]) begin
            logic [7:0] value_byte = value_bytes[index];
            if (col_plan.descending) value_byte = ~value_byte;
            if (nan) value_byte = 8'hFF;
            if (is_null) value_byte = 8'h00;
            key_bytes.push_back(value_byte);
          end
        end else begin
          foreach (value_bytes[index]) key_bytes.push_back(is_null ? 8'h00 : value_bytes[index]);
        end
      end
      for (int index = 0; index < key_bytes.size() && index < 16; index++) begin
        key[127-8*index-:8] = key_bytes[index];
      end
      if (plan.op == OP_SORT) key[31:0] = '0;
      expected.lane[lane].valid       = beat.lane[lane].valid;
      expected.lane[lane].never_match = beat.lane[lane].valid && never_match;
      expected.lane[lane].row         = beat.lane[lane].row;
      expected.lane[lane].key         = key;
      expected.lane[lane].hash        = model_hash(key);
    end
    return expected;
  endfunction

  // ===========================================================================
  // Stimulus values
  // ===========================================================================

  logic [63:0] float32_special[$] = '{
      64'h0000_0000,
      64'h8000_0000,
      64'h7F80_0000,
      64'hFF80_0000,
      64'h7FC0_0000,
      64'h7F80_0001,
      64'hFFC0_0001,
      64'h7FFF_FFFF,
      64'hFFFF_FFFF,
      64'h0000_0001,
      64'h8000_0001,
      64'h7F7F_FFFF,
      64'hFF7F_FFFF,
      64'h3F80_0000,
      64'hBF80_0000,
      64'h0080_0000,
      64'h8080_0000
  };

  logic [63:0] float64_special[$] = '{
      64'h0000_0000_0000_0000,
      64'h8000_0000_0000_0000,
      64'h7FF0_0000_0000_0000,
      64'hFFF0_0000_0000_0000,
      64'h7FF8_0000_0000_0000,
      64'h7FF0_0000_0000_0001,
      64'hFFF8_0000_0000_0001,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h0000_0000_0000_0001,
      64'h8000_0000_0000_0001,
      64'h7FEF_FFFF_FFFF_FFFF,
      64'hFFEF_FFFF_FFFF_FFFF,
      64'h3FF0_0000_0000_0000,
      64'hBFF0_0000_0000_0000,
      64'h0010_0000_0000_0000
  };

  function automatic logic [63:0] random_raw(key_col_t col);
    int          width = col_bytes(col);
    logic [63:0] value = {$urandom, $urandom};
    int          pick = $urandom_range(9);
    if (col.ktype == KT_FLOAT && width == 4 && pick < 5) begin
      value = float32_special[$urandom_range(float32_special.size()-1)];
    end else if (col.ktype == KT_FLOAT && width == 8 && pick < 5) begin
      value = float64_special[$urandom_range(float64_special.size()-1)];
    end else if (col.ktype == KT_FLOAT && pick < 7) begin
      // small-range floats make equal and near values common
      value = $realtobits(real'($urandom_range(20)) - 10.0);
      // binary32 of a small integer: same sign, rebiased exponent, truncated fraction
      if (width == 4)
        value = {
          32'd0, value[63], value[62:52] == 0 ? 8'd0 : 8'(value[62:52] - 11'd896), value[51:29]
        };
    end else if (pick < 4) begin
      case ($urandom_range(
          5
      ))
        0: value = '0;
        1: value = 64'd1;
        2: value = '1;
        3: value = 64'd1 << (8 * width - 1);
        4: value = (64'd1 << (8 * width - 1)) - 1;
        default: value = (64'd1 << (8 * width - 1)) + 1;
      endcase
    end else if (pick < 6) begin
      value = 64'($urandom_range(6)) - 64'd3;
    end
    if (width < 8) value = value & ((64'd1 << (8 * width)) - 1);
    return value;
  endfunction

  function automatic plan_t random_plan(op_e op);
    plan_t plan;
    int    budget = (op == OP_SORT) ? SORT_KEY_BYTES : JOIN_KEY_BYTES;
    int    keys = $urandom_range(1, KEY_COLS);
    int    used = 0;
    plan           = '0;
    plan.op        = op;
    plan.join_type = join_type_e'($urandom_range(5));
    plan.num_keys  = 3'(keys);
    for (int col = 0; col < KEY_COLS; col++) begin
      key_col_t column;
      int       cost;
      for (int attempt = 0; attempt < 16; attempt++) begin
        column.ktype = key_type_e'($urandom_range(2));
        column.width_log2 = (column.ktype == KT_FLOAT) ? 2'($urandom_range(2, 3)) :
            2'($urandom_range(3));
        column.nullable = 1'($urandom_range(1));
        column.descending = (op == OP_SORT) ? 1'($urandom_range(1)) : 1'b0;
        cost = (1 << column.width_log2) + ((op == OP_SORT) ? int'(column.nullable) : 0);
        if (col >= keys || used + cost <= budget) break;
      end
      if (col < keys && used + cost > budget) begin
        plan.num_keys = 3'(col);
        keys = col;
      end
      if (col < keys) used += cost;
      plan.col[col] = column;
    end
    return plan;
  endfunction

  function automatic in_beat_t random_beat(slot_t slot, epoch_t epoch, plan_t plan, int null_pct,
                                           inout int next_row);
    in_beat_t beat;
    int       count = $urandom_range(LANES);
    int       kind_pick = $urandom_range(19);
    beat.hdr.tag.slot = slot;
    beat.hdr.tag.epoch = epoch;
    beat.hdr.kind = (kind_pick < 9) ? KIND_BUILD : (kind_pick < 18) ? KIND_PROBE
                                     : stream_kind_e'($urandom_range(2, 4));
    beat.hdr.last = 1'($urandom_range(7) == 0);
    for (int lane = 0; lane < LANES; lane++) begin
      beat.lane[lane].valid = (lane < count);
      beat.lane[lane].row   = 32'(next_row);
      if (lane < count) next_row++;
      for (int col = 0; col < KEY_COLS; col++) begin
        beat.lane[lane].col[col] = random_raw(plan.col[col]);
        beat.lane[lane].is_null[col] = ($urandom_range(99) < null_pct);
      end
    end
    return beat;
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  in_beat_t send_q             [$];
  int       input_gap_pct = 20;
  int       ready_pct = 80;
  logic     in_accepted = 1'b0;
  int       credits              [NUM_DESTS];

  // The driver stands in for the column reader's pick: a beat is sent only
  // against a credit of its destination, and the credit comes back from the
  // destination's queue.
  always @(negedge clk) begin
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      dest_ready[dest] <= ($urandom_range(99) < ready_pct);
    end
    if (!rst_n) begin
      beat_valid <= 1'b0;
      for (int dest = 0; dest < NUM_DESTS; dest++) credits[dest] = DEST_CREDITS;
    end else begin
      for (int dest = 0; dest < NUM_DESTS; dest++) credits[dest] += $countones(credit_return[dest]);
      if (send_q.size() != 0 && $urandom_range(99) >= input_gap_pct &&
          credits[beat_dest(send_q[0].hdr.kind)] != 0) begin
        in_beat_t beat;
        beat = send_q.pop_front();
        credits[beat_dest(beat.hdr.kind)]--;
        beat_valid <= 1'b1;
        beat_hdr   <= beat.hdr;
        for (int lane = 0; lane < LANES; lane++) beat_lane[lane] <= beat.lane[lane];
      end else begin
        beat_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================

  // Every beat leaves the normalizer in input order, a killed one included.
  // Each queue then passes its live beats in that order and drops the others.
  exp_beat_t exp_q                [    $];
  exp_beat_t fwd_q                [NUM_DESTS][$];
  job_tag_t  err_q                [    $];
  job_tag_t  killed_q             [    $];
  int        outputs = 0;
  int        delivered = 0;
  int        errors_seen = 0;
  int        dropped_seen = 0;
  int        stale_sent = 0;
  logic      [NUM_DESTS-1:0] shown_r = '0;
  int        never_match_seen = 0;
  int        last_accept          [SLOTS];
  logic      capture_keys = 1'b0;
  key_t      captured_key         [int];
  logic      captured_never_match [int];

  function automatic logic tag_killed(job_tag_t tag);
    foreach (killed_q[index]) if (killed_q[index] == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic tag_dead(job_tag_t tag);
    return !beat_live(slot_state[int'(tag.slot)], tag.epoch);
  endfunction

  function automatic logic lanes_match(exp_beat_t expected, norm_lane_t lanes[LANES],
                                       output string why);
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane].valid !== expected.lane[lane].valid) begin
        why = $sformatf("lane %0d valid %b expected %b", lane, lanes[lane].valid,
                        expected.lane[lane].valid);
        return 1'b0;
      end
      if (!expected.lane[lane].valid) continue;
      if (lanes[lane].row !== expected.lane[lane].row
          || lanes[lane].key !== expected.lane[lane].key
          || lanes[lane].never_match !== expected.lane[lane].never_match
          || lanes[lane].hash !== expected.lane[lane].hash) begin
        why = $sformatf(
            "lane %0d row %0d key %h nm %b hash %h, expected row %0d key %h nm %b hash %h",
            lane,
            lanes[lane].row,
            lanes[lane].key,
            lanes[lane].never_match,
            lanes[lane].hash,
            expected.lane[lane].row,
            expected.lane[lane].key,
            expected.lane[lane].never_match,
            expected.lane[lane].hash
        );
        return 1'b0;
      end
    end
    why = "";
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    in_accepted <= beat_valid && beat_ready;
    if (!rst_n) begin
      if (beat_ready) $fatal(1, "input ready while in reset");
      shown_r <= '0;
    end else begin
      if (!beat_ready) $fatal(1, "input ready low outside reset");

      // slot idle, against the state before this edge
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic busy;
        busy = 1'b0;
        foreach (exp_q[index]) if (int'(exp_q[index].hdr.tag.slot) == slot) busy = 1'b1;
        if (busy && slot_idle[slot]) $fatal(1, "slot %0d idle with beats inside", slot);
        if (exp_q.size() == 0 && cycle - last_accept[slot] > 12 && !slot_idle[slot])
          $fatal(1, "slot %0d not idle with nothing inside", slot);
      end

      // inputs
      if (beat_valid && beat_ready) begin
        in_beat_t  beat;
        exp_beat_t expected;
        int        slot;
        slot     = int'(beat_hdr.tag.slot);
        beat.hdr = beat_hdr;
        for (int lane = 0; lane < LANES; lane++) beat.lane[lane] = beat_lane[lane];
        expected = model_beat(beat, slot_job[slot].plan);
        last_accept[slot] = cycle;
        exp_q.push_back(expected);
        if (beat_live(slot_state[slot], beat_hdr.tag.epoch)) begin
          if (expected.null_error) err_q.push_back(beat_hdr.tag);
        end else begin
          stale_sent++;
        end
      end

      // normalizer output: every beat, in order, to the destination of its kind
      if (out_valid != '0) begin
        string why;
        if (!$onehot(out_valid)) $fatal(1, "beat sent to %b", out_valid);
        if (exp_q.size() == 0)
          $fatal(1, "unexpected beat slot %0d epoch %0d", out_hdr.tag.slot, out_hdr.tag.epoch);
        if (exp_q[0].hdr != out_hdr) $fatal(1, "header %p expected %p", out_hdr, exp_q[0].hdr);
        if (out_valid != NUM_DESTS'(1) << beat_dest(out_hdr.kind))
          $fatal(1, "kind %0d sent to %b", out_hdr.kind, out_valid);
        if (!lanes_match(exp_q[0], out_lane, why))
          $fatal(1, "beat of slot %0d: %s", out_hdr.tag.slot, why);
        fwd_q[beat_dest(out_hdr.kind)].push_back(exp_q.pop_front());
        outputs++;
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_lane[lane].valid && out_lane[lane].never_match) never_match_seen++;
          if (capture_keys && out_lane[lane].valid) begin
            captured_key[int'(out_lane[lane].row)] = out_lane[lane].key;
            captured_never_match[int'(out_lane[lane].row)] = out_lane[lane].never_match;
          end
        end
      end

      // queue outputs: the live beats in order, the dead ones dropped. A head
      // offered while live stays offered after its kill, and only such a head
      // may show a dead tag.
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        if (dest_valid[dest] && tag_dead(dest_hdr[dest].tag) && !shown_r[dest])
          $fatal(1, "queue %0d: beat of ended job slot %0d epoch %0d offered", dest,
                 dest_hdr[dest].tag.slot, dest_hdr[dest].tag.epoch);
        shown_r[dest] <= dest_valid[dest] && !dest_ready[dest];
        if (dest_valid[dest] && dest_ready[dest]) begin
          string why;
          while (fwd_q[dest].size() != 0 && fwd_q[dest][0].hdr != dest_hdr[dest] &&
                 tag_dead(fwd_q[dest][0].hdr.tag)) begin
            void'(fwd_q[dest].pop_front());
            dropped_seen++;
          end
          if (fwd_q[dest].size() == 0)
            $fatal(1, "queue %0d: unexpected beat slot %0d", dest, dest_hdr[dest].tag.slot);
          if (fwd_q[dest][0].hdr != dest_hdr[dest])
            $fatal(1, "queue %0d: header %p expected %p", dest, dest_hdr[dest], fwd_q[dest][0].hdr);
          if (!lanes_match(fwd_q[dest][0], dest_lane[dest], why))
            $fatal(1, "queue %0d: %s", dest, why);
          void'(fwd_q[dest].pop_front());
          delivered++;
        end
      end

      // errors
      if (err.valid) begin
        if (err.status != ST_NULL_KEY) $fatal(1, "error status %0d", err.status);
        while (err_q.size() != 0 && err_q[0] != err.tag && tag_killed(
            err_q[0]
        )) begin
          void'(err_q.pop_front());
        end
        if (err_q.size() == 0 || err_q[0] != err.tag)
          $fatal(1, "unexpected error event for slot %0d epoch %0d", err.tag.slot, err.tag.epoch);
        void'(err_q.pop_front());
        errors_seen++;
      end

    end
  end

  // ===========================================================================
  // Test tasks
  // ===========================================================================

  function automatic int live_expected();
    int count = exp_q.size();
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      foreach (fwd_q[dest][index]) if (!tag_dead(fwd_q[dest][index].hdr.tag)) count++;
    end
    return count;
  endfunction

  // Every queue must drain, dropping the beats of ended jobs, and every
  // credit must be back once it has.
  task automatic wait_drained();
    int waited = 0;
    while (send_q.size() != 0 || beat_valid || live_expected() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 200000) $fatal(1, "drain timed out, %0d beats expected", live_expected());
    end
    repeat (20) @(posedge clk);
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      dropped_seen += fwd_q[dest].size();
      fwd_q[dest] = fwd_q[dest].find(entry) with (!tag_dead(entry.hdr.tag));
      dropped_seen -= fwd_q[dest].size();
      if (fwd_q[dest].size() != 0) $fatal(1, "queue %0d: %0d beats missing", dest, fwd_q[dest].size());
      if (credits[dest] != DEST_CREDITS)
        $fatal(1, "queue %0d: %0d credits back of %0d", dest, credits[dest], DEST_CREDITS);
      if (queue_idle[dest] != '1) $fatal(1, "queue %0d not idle after the drain", dest);
    end
    err_q = err_q.find(entry) with (!tag_killed(entry));
    if (exp_q.size() != 0) $fatal(1, "%0d beats missing", exp_q.size());
    if (err_q.size() != 0) $fatal(1, "%0d error events missing", err_q.size());
  endtask

  task automatic set_plan(int slot, plan_t plan);
    slot_job[slot].plan = plan;
    slot_job[slot].ctx = ctx_t'($urandom);
    slot_job[slot].out_addr = {$urandom, $urandom};
    slot_job[slot].out_size = {$urandom, $urandom};
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic init_slots();
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot] = '0;
      slot_state[slot].active = 1'b1;
      slot_state[slot].epoch = epoch_t'($urandom);
      last_accept[slot] = 0;
      set_plan(slot, random_plan(OP_JOIN));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // every type and width, each value class in every lane position
  task automatic test_directed();
    int next_row = 0;
    for (int op_index = 0; op_index < 2; op_index++) begin
      for (int type_index = 0; type_index < 10; type_index++) begin
        for (int flags = 0; flags < 4; flags++) begin
          plan_t    plan = '0;
          key_col_t column;
          op_e      op = op_index ? OP_SORT : OP_JOIN;
          if (op == OP_JOIN && flags[1]) continue;
          column.ktype = (type_index < 4) ? KT_UINT : (type_index < 8) ? KT_SINT : KT_FLOAT;
          column.width_log2 = (type_index < 8) ? 2'(type_index % 4) : 2'(type_index - 6);
          column.nullable = flags[0];
          column.descending = flags[1];
          plan.op = op;
          plan.num_keys = 3'd1;
          for (int col = 0; col < KEY_COLS; col++) plan.col[col] = column;
          set_plan(0, plan);
          for (int repeat_index = 0; repeat_index < 12; repeat_index++) begin
            send_q.push_back(random_beat(0, slot_state[0].epoch, plan, 10, next_row));
          end
          wait_drained();
        end
      end
    end
  endtask

  task automatic test_random(int phases);
    int next_row = 0;
    for (int phase = 0; phase < phases; phase++) begin
      ready_pct = (phase % 3 == 0) ? 30 : (phase % 3 == 1) ? 70 : 100;
      input_gap_pct = (phase % 4 == 0) ? 0 : 30;
      for (int slot = 0; slot < SLOTS; slot++) begin
        set_plan(slot, random_plan($urandom_range(1) ? OP_SORT : OP_JOIN));
      end
      // A stale epoch now and then, which the queue drops.
      for (int index = 0; index < 200; index++) begin
        int     slot = $urandom_range(SLOTS - 1);
        epoch_t epoch = slot_state[slot].epoch - epoch_t'($urandom_range(19) == 0);
        send_q.push_back(random_beat(
                         slot_t'(slot),
                         epoch,
                         slot_job[slot].plan,
                         $urandom_range(
                             1
                         ) ? 3 : 20,
                         next_row
                         ));
      end
      wait_drained();
    end
  endtask

  // Keys must order like the values they encode. NaN sorts after every number
  // and null after NaN, in either direction.
  function automatic int value_compare(logic [63:0] a, logic a_null, logic [63:0] b, logic b_null,
                                       key_col_t col, op_e op);
    int   width = col_bytes(col);
    int   result;
    logic a_nan;
    logic b_nan;
    if (a_null || b_null) return int'(a_null) - int'(b_null);
    a_nan = col.ktype == KT_FLOAT && is_float_nan(a, width);
    b_nan = col.ktype == KT_FLOAT && is_float_nan(b, width);
    if (a_nan || b_nan) return int'(a_nan) - int'(b_nan);
    if (col.ktype == KT_FLOAT) begin
      real a_real = float_value(a, width);
      real b_real = float_value(b, width);
      result = (a_real < b_real) ? -1 : (a_real > b_real) ? 1 : 0;
    end else if (col.ktype == KT_SINT) begin
      longint a_int = longint'(a << (64 - 8 * width)) >>> (64 - 8 * width);
      longint b_int = longint'(b << (64 - 8 * width)) >>> (64 - 8 * width);
      result = (a_int < b_int) ? -1 : (a_int > b_int) ? 1 : 0;
    end else begin
      result = (a < b) ? -1 : (a > b) ? 1 : 0;
    end
    if (op == OP_SORT && col.descending) result = -result;
    return result;
  endfunction

  task automatic test_order();
    int checked = 0;
    for (int op_index = 0; op_index < 2; op_index++) begin
      for (int type_index = 0; type_index < 10; type_index++) begin
        for (int flags = 0; flags < 4; flags++) begin
          plan_t           plan = '0;
          key_col_t        column;
          op_e             op = op_index ? OP_SORT : OP_JOIN;
          logic     [63:0] values                            [$];
          logic            nulls                             [$];
          int              count = 0;
          if (op == OP_JOIN && flags != 0) continue;
          column.ktype = (type_index < 4) ? KT_UINT : (type_index < 8) ? KT_SINT : KT_FLOAT;
          column.width_log2 = (type_index < 8) ? 2'(type_index % 4) : 2'(type_index - 6);
          column.nullable = flags[0];
          column.descending = flags[1];
          plan.op = op;
          plan.num_keys = 3'd1;
          for (int col = 0; col < KEY_COLS; col++) plan.col[col] = column;
          set_plan(0, plan);
          captured_key.delete();
          captured_never_match.delete();
          capture_keys = 1'b1;
          for (int index = 0; index < 160 / LANES; index++) begin
            in_beat_t beat;
            beat.hdr.tag.slot = '0;
            beat.hdr.tag.epoch = slot_state[0].epoch;
            beat.hdr.kind = KIND_BUILD;
            beat.hdr.last = 1'b0;
            for (int lane = 0; lane < LANES; lane++) begin
              logic [63:0] value = random_raw(column);
              logic        is_null = column.nullable && op == OP_SORT && $urandom_range(9) == 0;
              beat.lane[lane] = '0;
              beat.lane[lane].valid = 1'b1;
              beat.lane[lane].row = 32'(count);
              beat.lane[lane].col[0] = value;
              beat.lane[lane].is_null[0] = is_null;
              values.push_back(value);
              nulls.push_back(is_null);
              count++;
            end
            send_q.push_back(beat);
          end
          wait_drained();
          capture_keys = 1'b0;
          for (int a = 0; a < count; a++) begin
            for (int b = 0; b < count; b++) begin
              int expected = value_compare(values[a], nulls[a], values[b], nulls[b], column, op);
              int   actual = (captured_key[a] < captured_key[b]) ? -1
                             : (captured_key[a] > captured_key[b]) ? 1 : 0;
              logic skip = (op == OP_JOIN) && (captured_never_match[a] || captured_never_match[b]);
              if (!captured_key.exists(a) || !captured_key.exists(b))
                $fatal(1, "order: row missing");
              if (skip) continue;
              if ((expected < 0) != (actual < 0) || (expected == 0) != (actual == 0))
                $fatal(
                    1,
                    "order: type %0d width %0d flags %0d op %0d: %h vs %h compare %0d keys %h %h",
                    column.ktype,
                    1 << column.width_log2,
                    flags,
                    op,
                    values[a],
                    values[b],
                    expected,
                    captured_key[a],
                    captured_key[b]
                );
              checked++;
            end
          end
        end
      end
    end
    $display("order: %0d pairs checked", checked);
  endtask

  task automatic test_kill(int rounds);
    int next_row = 0;
    for (int round = 0; round < rounds; round++) begin
      int victim = $urandom_range(SLOTS - 1);
      int waited = 0;
      ready_pct = 40 + 20 * (round % 3);
      for (int slot = 0; slot < SLOTS; slot++) set_plan(slot, random_plan(OP_JOIN));
      for (int index = 0; index < 150; index++) begin
        int slot = $urandom_range(SLOTS - 1);
        send_q.push_back(random_beat(
                         slot_t'(slot), slot_state[slot].epoch, slot_job[slot].plan, 5, next_row));
      end
      repeat ($urandom_range(30, 200)) @(negedge clk);

      // kill the victim's job while its beats are in flight
      killed_q.push_back({slot_t'(victim), slot_state[victim].epoch});
      slot_state[victim].kill = 1'b1;
      slot_state[victim].kill_epoch = slot_state[victim].epoch;
      while (send_q.size() != 0 || beat_valid) @(negedge clk);
      ready_pct = 100;
      while (!slot_idle[victim]) begin
        @(negedge clk);
        waited++;
        if (waited > 100) $fatal(1, "killed slot %0d never idle", victim);
      end
      wait_drained();

      // a stale epoch is dropped too
      slot_state[victim].kill  = 1'b0;
      slot_state[victim].epoch = slot_state[victim].epoch + 1'b1;
      for (int index = 0; index < 20; index++) begin
        send_q.push_back(
            random_beat(
            slot_t'(victim), slot_state[victim].epoch - 1'b1, slot_job[victim].plan, 5, next_row));
        send_q.push_back(
            random_beat(
            slot_t'(victim), slot_state[victim].epoch, slot_job[victim].plan, 5, next_row));
      end
      wait_drained();
      err_q.delete();
    end
  endtask

  task automatic test_reset(int rounds);
    int next_row = 0;
    for (int round = 0; round < rounds; round++) begin
      ready_pct = 50;
      for (int slot = 0; slot < SLOTS; slot++) set_plan(slot, random_plan(OP_SORT));
      for (int index = 0; index < 120; index++) begin
        int slot = $urandom_range(SLOTS - 1);
        send_q.push_back(random_beat(
                         slot_t'(slot), slot_state[slot].epoch, slot_job[slot].plan, 5, next_row));
      end
      repeat ($urandom_range(20, 150)) @(negedge clk);
      rst_n = 1'b0;
      send_q.delete();
      repeat ($urandom_range(1, 4)) @(negedge clk);
      exp_q.delete();
      err_q.delete();
      for (int dest = 0; dest < NUM_DESTS; dest++) fwd_q[dest].delete();
      // a beat is offered in the first cycle after reset
      for (int index = 0; index < 40; index++) begin
        int slot = $urandom_range(SLOTS - 1);
        send_q.push_back(random_beat(
                         slot_t'(slot), slot_state[slot].epoch, slot_job[slot].plan, 5, next_row));
      end
      input_gap_pct = 0;
      rst_n = 1'b1;
      wait_drained();
      input_gap_pct = 20;
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    build_crc_table();
    init_slots();
    for (int lane = 0; lane < LANES; lane++) beat_lane[lane] = '0;
    reset_dut();

    case (test_name)
      "directed": test_directed();
      "random":   test_random(30);
      "order":    test_order();
      "kill":     test_kill(12);
      "reset":    test_reset(10);
      default:    $fatal(1, "unknown test %s", test_name);
    endcase

    if (outputs == 0) $fatal(1, "no beats came out");
    if (test_name == "random" && (errors_seen == 0 || never_match_seen == 0 || dropped_seen == 0))
      $fatal(
          1,
          "random traffic too thin: %0d errors, %0d never-match, %0d dropped",
          errors_seen,
          never_match_seen,
          dropped_seen
      );
    if (delivered == 0) $fatal(1, "no beats left the queues");
    if (test_name == "kill" && dropped_seen == 0) $fatal(1, "no beat of a killed job was dropped");
    $display(
        "%s: %0d beats out, %0d delivered, %0d errors, %0d never-match lanes, %0d stale beats sent, %0d beats dropped",
        test_name, outputs, delivered, errors_seen, never_match_seen, stale_sent, dropped_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
