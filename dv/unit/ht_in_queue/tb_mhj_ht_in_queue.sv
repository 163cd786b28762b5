// =============================================================================
// tb_mhj_ht_in_queue.sv : unit test of the hash table input queue
// =============================================================================

module tb_mhj_ht_in_queue
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int CREDITS = dest_credits(BUILD, DEST_TABLE);
  localparam int WATCHDOG_CYCLES = 2_000_000;
  // pick in cycle 0, queue write in cycle 11, as in the engine
  localparam int PUSH_LAG = 11;

  typedef struct {
    int         id;
    beat_hdr_t  hdr;
    norm_lane_t lane[LANES];
  } beat_t;

  typedef struct {
    int    due;
    beat_t beat;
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

  logic                    in_valid = 1'b0;
  beat_hdr_t               in_hdr = '0;
  norm_lane_t              in_lane     [LANES];
  logic                    out_valid;
  logic                    out_ready = 1'b0;
  logic                    out_take;
  beat_hdr_t               out_hdr;
  norm_lane_t              out_lane    [LANES];
  logic        [SLOTS-1:0] slot_open = '1;
  logic        [SLOTS-1:0] credit;
  slot_state_t             slot_state  [SLOTS];
  logic        [SLOTS-1:0] slot_idle;

  mhj_ht_in_queue #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (in_valid),
      .i_hdr       (in_hdr),
      .i_lane      (in_lane),
      .o_valid     (out_valid),
      .i_ready     (out_take),
      .o_hdr       (out_hdr),
      .o_lane      (out_lane),
      .i_slot_open (slot_open),
      .o_credit    (credit),
      .i_slot_state(slot_state),
      .o_slot_idle (slot_idle)
  );

  // ===========================================================================
  // Knobs and counters
  // ===========================================================================

  int     send_pct = 100;
  int     ready_pct = 100;
  int     close_pct = 0;
  int     open_pct = 100;
  int     kill_pct = 0;
  int     stale_pct = 0;
  bit     slot_on          [SLOTS];
  bit     slot_stuck       [SLOTS];
  int     to_send          [SLOTS];
  longint sent             [SLOTS];
  longint taken            [SLOTS];
  longint dropped          [SLOTS];
  longint returned         [SLOTS];
  longint first_take = -1;
  longint last_take = -1;
  longint takes_counted = 0;
  int     next_id = 0;
  beat_t  exp_q            [SLOTS][$];

  // ===========================================================================
  // Credits, as kept at the column reader's pick
  // ===========================================================================

  int held[SLOTS];

  function automatic int shared_used();
    int used = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (held[slot] > TABLE_FLOOR) used += held[slot] - TABLE_FLOOR;
    end
    return used;
  endfunction

  function automatic bit credit_ok(int slot);
    return held[slot] < TABLE_FLOOR ||
        (held[slot] < DEST_CREDITS && shared_used() < TABLE_SHARED);
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  pending_t pend_q[$];
  int       pick_next = 0;

  function automatic beat_t make_beat(int slot);
    beat_t beat;
    beat.id = next_id++;
    beat.hdr = '0;
    beat.hdr.tag.slot = slot_t'(slot);
    beat.hdr.tag.epoch = slot_state[slot].epoch;
    if ($urandom_range(99) < stale_pct) beat.hdr.tag.epoch = slot_state[slot].epoch - 8'd1;
    beat.hdr.kind = ($urandom_range(1) == 0) ? KIND_BUILD : KIND_PROBE;
    beat.hdr.last = ($urandom_range(15) == 0);
    for (int lane = 0; lane < LANES; lane++) begin
      beat.lane[lane] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
    return beat;
  endfunction

  // A credit is taken before the returns of the same cycle count, as the
  // pick counts a return only in the cycle after it arrives.
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      pend_q.delete();
      for (int slot = 0; slot < SLOTS; slot++) held[slot] = 0;
    end else begin
      if ($urandom_range(99) < send_pct) begin
        for (int step = 0; step < SLOTS; step++) begin
          int slot;
          slot = (pick_next + step) % SLOTS;
          if (slot_on[slot] && to_send[slot] != 0 && credit_ok(slot)) begin
            pending_t entry;
            held[slot]++;
            to_send[slot]--;
            entry.due = cycle + PUSH_LAG;
            entry.beat = make_beat(slot);
            pend_q.push_back(entry);
            pick_next = (slot + 1) % SLOTS;
            break;
          end
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (credit[slot]) begin
          if (held[slot] == 0) $fatal(1, "credit of slot %0d returned with none held", slot);
          held[slot]--;
          returned[slot]++;
        end
      end
      if (pend_q.size() != 0 && pend_q[0].due <= cycle) begin
        beat_t beat;
        beat = pend_q.pop_front().beat;
        in_valid <= 1'b1;
        in_hdr   <= beat.hdr;
        in_lane  <= beat.lane;
        exp_q[int'(beat.hdr.tag.slot)].push_back(beat);
        sent[int'(beat.hdr.tag.slot)]++;
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  // ready, slot open bits and kills
  always @(negedge clk) begin
    out_ready <= ($urandom_range(99) < ready_pct);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_stuck[slot]) slot_open[slot] <= 1'b0;
      else if (slot_open[slot] && $urandom_range(999) < close_pct) slot_open[slot] <= 1'b0;
      else if (!slot_open[slot] && $urandom_range(99) < open_pct) slot_open[slot] <= 1'b1;
      if (rst_n && $urandom_range(9999) < kill_pct) begin
        if (slot_state[slot].kill) begin
          slot_state[slot].kill  <= 1'b0;
          slot_state[slot].epoch <= slot_state[slot].epoch + 8'd1;
        end else begin
          slot_state[slot].kill       <= 1'b1;
          slot_state[slot].kill_epoch <= slot_state[slot].epoch;
        end
      end
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================

  bit offered = 1'b0;

  function automatic bit live(beat_hdr_t hdr);
    return beat_live(slot_state[int'(hdr.tag.slot)], hdr.tag.epoch);
  endfunction

  function automatic bit hdr_open(beat_hdr_t hdr);
    return int'(hdr.tag.slot) < SLOTS && slot_open[int'(hdr.tag.slot)];
  endfunction

  // The consumer stands in for the beat arbiter, which takes no live beat of
  // a closed slot.
  assign out_take = out_ready && (hdr_open(out_hdr) || !live(out_hdr));

  function automatic bit same_beat(beat_t beat);
    if (beat.hdr != out_hdr) return 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat.lane[lane] != out_lane[lane]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // An offered beat must be live and of an open slot. It must be the oldest
  // beat of its slot that is still live, and the beats ahead of it must all
  // be dead, dropped by the queue.
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      int slot;
      int found;
      slot  = int'(out_hdr.tag.slot);
      found = -1;
      if (slot >= SLOTS) $fatal(1, "beat of slot %0d offered", slot);
      if (!slot_open[slot]) $fatal(1, "beat of closed slot %0d offered", slot);
      if (!live(out_hdr)) $fatal(1, "dead beat of slot %0d offered", slot);
      foreach (exp_q[slot][n]) begin
        if (same_beat(exp_q[slot][n])) begin
          found = n;
          break;
        end
        if (live(exp_q[slot][n].hdr))
          $fatal(1, "slot %0d: beat %0d offered ahead of live beat %0d", slot, n,
                 exp_q[slot][n].id);
      end
      if (found < 0)
        $fatal(1, "slot %0d: offered beat (epoch %0d) was never sent or already taken, %0d waiting",
               slot, out_hdr.tag.epoch, exp_q[slot].size());
      if (out_take) begin
        dropped[slot] += found;
        for (int n = 0; n <= found; n++) void'(exp_q[slot].pop_front());
        taken[slot]++;
        if (first_take < 0) first_take = cycle;
        last_take = cycle;
        takes_counted++;
      end
    end
    offered <= rst_n && out_valid && !out_take;
  end

  // An offered beat that is not taken is offered unchanged in the next cycle,
  // unless its slot has closed or its job has ended in between.
  beat_hdr_t  last_hdr;
  norm_lane_t last_lane[LANES];
  longint     withdrawn = 0;

  always @(posedge clk) begin
    if (rst_n && offered) begin
      if (!out_valid) begin
        if (hdr_open(last_hdr) && live(last_hdr)) $fatal(1, "offered beat of an open slot withdrawn");
        withdrawn++;
      end else if (out_hdr != last_hdr || out_lane != last_lane) begin
        $fatal(1, "offered beat changed");
      end
    end
    last_hdr  <= out_hdr;
    last_lane <= out_lane;
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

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
      slot_on[slot] = 1'b1;
      slot_stuck[slot] = 1'b0;
      to_send[slot] = 0;
      sent[slot] = 0;
      taken[slot] = 0;
      dropped[slot] = 0;
      returned[slot] = 0;
      exp_q[slot].delete();
    end
  endtask

  // Every beat must leave, taken or dropped, and every credit come back.
  task automatic drain();
    int waited = 0;
    close_pct = 0;
    kill_pct = 0;
    ready_pct = 100;
    for (int slot = 0; slot < SLOTS; slot++) slot_stuck[slot] = 1'b0;
    forever begin
      bit busy;
      busy = (pend_q.size() != 0) || in_valid;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (to_send[slot] != 0 || held[slot] != 0) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk);
      waited++;
      if (waited > 200000) $fatal(1, "drain timed out");
    end
    repeat (4) @(posedge clk);
    for (int slot = 0; slot < SLOTS; slot++) begin
      foreach (exp_q[slot][n]) begin
        if (live(exp_q[slot][n].hdr)) $fatal(1, "slot %0d: live beat %0d lost", slot, exp_q[slot][n].id);
      end
      dropped[slot] += exp_q[slot].size();
      exp_q[slot].delete();
      if (taken[slot] + dropped[slot] != sent[slot])
        $fatal(1, "slot %0d: %0d sent, %0d taken, %0d dropped", slot, sent[slot], taken[slot],
               dropped[slot]);
      if (returned[slot] != sent[slot])
        $fatal(1, "slot %0d: %0d credits returned for %0d beats", slot, returned[slot], sent[slot]);
    end
    if (slot_idle != '1) $fatal(1, "queue not idle after the drain");
  endtask

  task automatic load(int beats);
    for (int slot = 0; slot < SLOTS; slot++) to_send[slot] += beats;
  endtask

  function automatic longint sum(longint values[SLOTS]);
    longint total = 0;
    for (int slot = 0; slot < SLOTS; slot++) total += values[slot];
    return total;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // random slots, ready, open bits, kills and stale beats
  task automatic test_random();
    send_pct = 80;
    ready_pct = 70;
    close_pct = 20;
    open_pct = 5;
    kill_pct = 20;
    stale_pct = 5;
    load(3000);
    drain();
  endtask

  // Slots closed for long spells while the others stream. An open slot keeps
  // at least its floor of credits whatever the closed ones hold, so it moves
  // TABLE_FLOOR beats a loop at the least.
  task automatic test_closed();
    send_pct = 100;
    ready_pct = 100;
    for (int round = 0; round < 8; round++) begin
      int waited = 0;
      int bound = 0;
      bit done;
      for (int slot = 0; slot < SLOTS; slot++) slot_stuck[slot] = ($urandom_range(1) == 0);
      slot_stuck[$urandom_range(SLOTS - 1)] = 1'b0;
      load(400);
      for (int slot = 0; slot < SLOTS; slot++) begin
        int need;
        need = (to_send[slot] + held[slot]) * DEST_CREDITS / TABLE_FLOOR + 500;
        if (!slot_stuck[slot] && need > bound) bound = need;
      end
      do begin
        @(posedge clk);
        waited++;
        done = 1'b1;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!slot_stuck[slot] && (to_send[slot] != 0 || held[slot] != 0)) done = 1'b0;
        end
      end while (!done && waited < bound);
      if (!done) $fatal(1, "round %0d: open slots did not finish in %0d cycles", round, bound);
      $display("closed: round %0d, slots closed %p, the open ones finished in %0d cycles", round,
               slot_stuck, waited);
      for (int slot = 0; slot < SLOTS; slot++) slot_stuck[slot] = 1'b0;
    end
    drain();
  endtask

  // One slot closes for good in the cycle after its beat was offered and
  // refused, while every slot has beats queued. The other slots must finish
  // within the bound of test_closed, and the closed one once it opens.
  task automatic test_shown_close();
    for (int round = 0; round < 2 * SLOTS; round++) begin
      int  target;
      int  waited;
      int  bound;
      bit  done;
      target = round % SLOTS;
      send_pct = 100;
      ready_pct = 40;
      load(300);
      waited = 0;
      do begin
        @(negedge clk);
        #1;
        waited++;
        if (waited > 20000) $fatal(1, "round %0d: no refused beat of slot %0d", round, target);
      end while (!(out_valid && !out_take && int'(out_hdr.tag.slot) == target));
      slot_stuck[target] = 1'b1;
      ready_pct = 100;
      bound = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        int need;
        need = (to_send[slot] + held[slot]) * DEST_CREDITS / TABLE_FLOOR + 500;
        if (slot != target && need > bound) bound = need;
      end
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        done = 1'b1;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot != target && (to_send[slot] != 0 || held[slot] != 0)) done = 1'b0;
        end
      end while (!done && waited < bound);
      if (!done)
        $fatal(1, "round %0d: slot %0d closed with its beat shown, the others did not finish in %0d cycles",
               round, target, bound);
      if (held[target] == 0) $fatal(1, "round %0d: closed slot %0d holds no beat", round, target);
      $display("shown_close: round %0d, slot %0d closed with %0d beats held, the others finished in %0d cycles",
               round, target, held[target], waited);
      slot_stuck[target] = 1'b0;
      drain();
    end
    if (withdrawn == 0) $fatal(1, "no offered beat was withdrawn");
    $display("shown_close: %0d offers withdrawn", withdrawn);
  endtask

  // kills with beats of the killed jobs in the queue, some of them offered
  task automatic test_kill();
    send_pct = 100;
    ready_pct = 40;
    close_pct = 50;
    open_pct = 10;
    kill_pct = 100;
    stale_pct = 10;
    load(3000);
    drain();
  endtask

  // One slot streams alone, then beside a closed slot that holds its cap,
  // and must move one beat a cycle either way.
  task automatic test_rate();
    real rate;
    for (int pass = 0; pass < 2; pass++) begin
      for (int slot = 0; slot < SLOTS; slot++) slot_on[slot] = 1'b0;
      if (pass == 1) begin
        slot_on[0] = 1'b1;
        slot_stuck[0] = 1'b1;
        to_send[0] = 4 * DEST_CREDITS;
        repeat (200) @(posedge clk);
        if (held[0] != DEST_CREDITS)
          $fatal(1, "closed slot holds %0d credits, cap %0d", held[0], DEST_CREDITS);
      end
      slot_on[SLOTS-1] = 1'b1;
      first_take = -1;
      takes_counted = 0;
      to_send[SLOTS-1] = 4000;
      while (takes_counted < 4000) @(posedge clk);
      rate = real'(takes_counted) / real'(last_take - first_take + 1);
      $display("rate: %s, %0d beats at %.3f a cycle", pass ? "beside a closed slot" : "alone",
               takes_counted, rate);
      if (rate < 0.99) $fatal(1, "rate %.3f beats a cycle", rate);
      for (int slot = 0; slot < SLOTS; slot++) slot_on[slot] = 1'b1;
      drain();
    end
  endtask

  // reset in mid-traffic, then traffic again from an empty queue
  task automatic test_reset();
    send_pct = 90;
    ready_pct = 50;
    close_pct = 20;
    open_pct = 10;
    for (int round = 0; round < 4; round++) begin
      load(300);
      repeat ($urandom_range(50, 400)) @(posedge clk);
      rst_n = 1'b0;
      @(posedge clk);
      #1;
      if (out_valid) $fatal(1, "beat offered in reset");
      repeat (2) @(posedge clk);
      @(negedge clk);
      init_slots();
      rst_n = 1'b1;
      @(posedge clk);
      #1;
      if (slot_idle != '1 || out_valid || credit != '0) $fatal(1, "queue not empty after reset");
    end
    load(500);
    drain();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    init_slots();
    reset_dut();

    case (test_name)
      "random": test_random();
      "closed": test_closed();
      "shown_close": test_shown_close();
      "kill": test_kill();
      "rate": test_rate();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (sum(taken) == 0) $fatal(1, "no beat was taken");
    if (test_name inside {"random", "kill"} && sum(dropped) == 0) $fatal(1, "no dead beat was dropped");
    $display("%s: %0d beats sent, %0d taken, %0d dropped", test_name, sum(sent), sum(taken),
             sum(dropped));
    $display("TEST PASSED");
    $finish;
  end

endmodule
