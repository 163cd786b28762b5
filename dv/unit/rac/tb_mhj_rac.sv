// =============================================================================
// tb_mhj_rac.sv : unit test of the job end controller and bank table
// =============================================================================

module tb_mhj_rac
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int SLOTS = num_slots(BUILD);
  localparam int BANKS = num_banks(BUILD);
  localparam int BANKS_LOG2 = $clog2(BANKS);
  localparam int WATCHDOG_CYCLES = 400000;
  // quiet is exact, so one quiet cycle closes the fence
  localparam int IDLE_HOLD = 1;
  localparam int CPL_DELAY = 2;
  localparam int RELEASE_BOUND = IDLE_HOLD + SLOTS + 4;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test_name;
  int    cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic        [    SLOTS-1:0] bank_req;
  logic        [          2:0] bank_log2      [SLOTS];
  logic        [    SLOTS-1:0] bank_grant;
  logic        [          3:0] bank_base      [SLOTS];
  logic        [          2:0] bank_group_log2[SLOTS];
  logic                        gen_bump_valid;
  logic        [MAX_BANKS-1:0] gen_bump_mask;
  logic        [MAX_BANKS-1:0] bank_ready;
  logic        [    SLOTS-1:0] end_valid;
  cpl_t                        end_cpl        [SLOTS];
  logic        [    SLOTS-1:0] end_ready;
  slot_state_t                 slot_state     [SLOTS];
  logic        [          1:0] mem_busy       [SLOTS];
  logic        [    SLOTS-1:0] col_idle;
  logic        [    SLOTS-1:0] norm_idle;
  logic        [    SLOTS-1:0] ht_idle;
  logic        [    SLOTS-1:0] rw_idle;
  logic        [    SLOTS-1:0] slot_clear;
  logic        [    SLOTS-1:0] slot_quiet;
  logic        [    SLOTS-1:0] slot_release;
  logic        [    SLOTS-1:0] page_release;
  logic        [    SLOTS-1:0] page_done;
  int                          page_due      [SLOTS];
  int                          page_done_cycle[SLOTS];
  logic                        cpl_valid;
  logic                        cpl_ready;
  cpl_t                        cpl;

  // late errors are checked at the top level
  mhj_pkg::err_evt_t no_errors[4];

  always_comb begin
    for (int source = 0; source < 4; source++) no_errors[source] = '0;
  end

  mhj_rac #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_bank_req       (bank_req),
      .i_bank_log2      (bank_log2),
      .o_bank_grant     (bank_grant),
      .o_bank_base      (bank_base),
      .o_bank_group_log2(bank_group_log2),
      .o_gen_bump_valid (gen_bump_valid),
      .o_gen_bump_mask  (gen_bump_mask),
      .i_bank_ready     (bank_ready),
      .i_bank_bump      ('0),
      .o_bank_swept     (),
      .i_end_valid      (end_valid),
      .i_end_cpl        (end_cpl),
      .o_end_ready      (end_ready),
      .i_slot_state     (slot_state),
      .i_mem_busy       (mem_busy),
      .i_col_idle       (col_idle),
      .i_norm_idle      (norm_idle),
      .i_ht_idle        (ht_idle),
      .i_rw_idle        (rw_idle),
      .i_sort_idle      (rw_idle),
      .i_err            (no_errors),
      .o_slot_quiet     (slot_quiet),
      .o_slot_clear     (slot_clear),
      .o_slot_release   (slot_release),
      .o_page_release   (page_release),
      .i_page_release_done(page_done),
      .o_cpl_valid      (cpl_valid),
      .i_cpl_ready      (cpl_ready),
      .o_cpl            (cpl)
  );

  // The sequencer ends a job on this quiet, so it must follow the memory
  // traffic of the slot's live epoch and every unit, never the other parity.
  // It is registered, so it shows the inputs of the cycle before.
  logic [SLOTS-1:0] quiet_expected;
  logic             quiet_armed = 1'b0;

  always @(posedge clk) begin
    if (rst_n && quiet_armed) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_quiet[slot] !== quiet_expected[slot])
          $fatal(1, "slot %0d quiet %b, expected %b", slot, slot_quiet[slot],
                 quiet_expected[slot]);
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      quiet_expected[slot] = !mem_busy[slot][slot_state[slot].epoch[0]] && col_idle[slot] &&
          norm_idle[slot] && ht_idle[slot] && rw_idle[slot];
    end
    quiet_armed = rst_n;
  end

  // ===========================================================================
  // Slot agents
  // ===========================================================================

  // Every DUT output comes from a register, so the agents observe the DUT and
  // drive its inputs once per cycle at the falling edge.
  typedef enum int {
    AG_IDLE,
    AG_REQ,
    AG_OWN,
    AG_END,
    AG_QUIESCE,
    AG_WAIT_RELEASE
  } agent_state_e;

  agent_state_e             agent_state      [SLOTS];
  int                       agent_timer      [SLOTS];
  int                       agent_log2       [SLOTS];
  int                       agent_busy       [SLOTS];
  int                       quiet_streak     [SLOTS];
  int                       quiet_since      [SLOTS];
  logic                     quiet_drive      [SLOTS];
  int                       clear_cycle      [SLOTS];
  epoch_t                   agent_epoch      [SLOTS];
  int                       agent_jobs       [SLOTS];
  int                       agent_hold_max;
  int                       agent_idle_max;
  int                       request_log2_max;
  bit                       agent_enable     [SLOTS];
  bit                       fixed_log2       [SLOTS];
  int                       withdraw_pct;
  int                       withdrawals;

  // bank model
  int                       owner            [BANKS];
  int                       freed_at         [BANKS];
  logic         [BANKS-1:0] ready_prev;
  int                       arrival          [SLOTS];
  int                       pending_log2     [SLOTS];
  int                       missed_fit;
  int                       grants_total;
  int                       grants_by_slot   [SLOTS];

  // completions
  cpl_t                     release_order    [    $];
  int                       release_cycle    [    $];
  int                       next_cookie;
  int                       cpl_popped;
  logic                     end_ready_prev   [SLOTS];

  function automatic logic [BANKS-1:0] free_view(int now);
    logic [BANKS-1:0] view;
    for (int bank = 0; bank < BANKS; bank++) begin
      view[bank] = (owner[bank] < 0) && (freed_at[bank] <= now - 2) && ready_prev[bank];
    end
    return view;
  endfunction

  function automatic bit group_fits(int log2, logic [BANKS-1:0] view);
    int size = 1 << log2;
    for (int base = 0; base < BANKS; base += size) begin
      bit ok = 1'b1;
      for (int member = 0; member < size; member++) if (!view[base+member]) ok = 1'b0;
      if (ok) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int oldest_slot();
    int best = -1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (arrival[slot] >= 0 && (best < 0 || arrival[slot] < arrival[best])) best = slot;
    end
    return best;
  endfunction

  task automatic reset_models();
    for (int bank = 0; bank < BANKS; bank++) begin
      owner[bank]    = -1;
      freed_at[bank] = -10;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      agent_state[slot]    = AG_IDLE;
      agent_timer[slot]    = $urandom_range(5);
      arrival[slot]        = -1;
      quiet_streak[slot]   = 0;
      quiet_drive[slot]    = 1'b1;
      bank_req[slot]       = 1'b0;
      bank_log2[slot]      = '0;
      end_valid[slot]      = 1'b0;
      end_cpl[slot]        = '0;
      mem_busy[slot]       = '0;
      slot_state[slot]     = '0;
      end_ready_prev[slot] = 1'b0;
      page_done[slot]      = 1'b0;
      page_due[slot]       = -1;
      page_done_cycle[slot] = -1;
    end
    col_idle   = '1;
    norm_idle  = '1;
    ht_idle    = '1;
    rw_idle    = '1;
    bank_ready = '1;
    ready_prev = '1;
    cpl_ready  = 1'b1;
    release_order.delete();
    release_cycle.delete();
    missed_fit = 0;
  endtask

  // ---------------------------------------------------------------------------
  // bank grants and broadcast
  // ---------------------------------------------------------------------------

  task automatic observe_banks();
    int oldest;
    logic [BANKS-1:0] view;
    view   = free_view(cycle);
    oldest = oldest_slot();

    if ($countones(bank_grant) > 1) $fatal(1, "two bank grants in one cycle");
    if (gen_bump_valid != (bank_grant != '0))
      $fatal(1, "gen bump without a grant or grant without bump");

    for (int slot = 0; slot < SLOTS; slot++) begin
      if (bank_grant[slot]) begin
        int base;
        int size;
        if (arrival[slot] < 0) $fatal(1, "grant to slot %0d without a request", slot);
        if (arrival[slot] > cycle - 2) $fatal(1, "grant to slot %0d too soon", slot);
        if (slot != oldest)
          $fatal(1, "slot %0d granted while slot %0d (older) waits", slot, oldest);
        size = 1 << pending_log2[slot];
        base = -1;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (gen_bump_mask[bank] && base < 0) base = bank;
        end
        if ($countones(gen_bump_mask) != size)
          $fatal(1, "slot %0d granted %0d banks, asked %0d", slot, $countones(gen_bump_mask), size);
        if (base % size != 0) $fatal(1, "group at bank %0d is not aligned to %0d", base, size);
        for (int bank = 0; bank < MAX_BANKS; bank++) begin
          if (gen_bump_mask[bank]) begin
            if (bank >= BANKS || bank < base || bank >= base + size)
              $fatal(1, "gen bump mask %h is not one group", gen_bump_mask);
            if (owner[bank] >= 0)
              $fatal(1, "bank %0d granted to slot %0d while owned by %0d", bank, slot, owner[bank]);
            if (!view[bank])
              $fatal(1, "bank %0d granted while busy, freshly freed or not ready", bank);
            owner[bank] = slot;
          end
        end
        arrival[slot] = -1;
        bank_req[slot] = 1'b0;
        agent_state[slot] = AG_OWN;
        agent_timer[slot] = $urandom_range(agent_hold_max);
        grants_total++;
        grants_by_slot[slot]++;
      end
    end

    // Oldest request must be served as soon as a group fits.
    if (bank_grant == '0 && oldest >= 0 && arrival[oldest] <= cycle - 2 && group_fits(
            pending_log2[oldest], view
        )) begin
      missed_fit++;
      if (missed_fit > 1) $fatal(1, "slot %0d not granted although a group fits", oldest);
    end else begin
      missed_fit = 0;
    end

    // broadcast matches the table
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [BANKS-1:0] owned;
      for (int bank = 0; bank < BANKS; bank++) owned[bank] = (owner[bank] == slot);
      if (owned != '0) begin
        int size = 1 << bank_group_log2[slot];
        logic [BANKS-1:0] shape = BANKS'(((1 << size) - 1) << bank_base[slot]);
        if (shape != owned)
          $fatal(
              1,
              "slot %0d broadcast base %0d log2 %0d, owns %h",
              slot,
              bank_base[slot],
              bank_group_log2[slot],
              owned
          );
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // end, fence, clear and release
  // ---------------------------------------------------------------------------

  task automatic observe_end(int slot);
    // handshake at the edge just passed
    if (end_valid[slot] && end_ready_prev[slot] && agent_state[slot] == AG_END) begin
      end_valid[slot]    = 1'b0;
      agent_state[slot]  = AG_QUIESCE;
      agent_busy[slot]   = $urandom_range(30);
      quiet_streak[slot] = 0;
      quiet_since[slot]  = -1;
    end

    if (slot_clear[slot]) begin
      if (agent_state[slot] != AG_QUIESCE) $fatal(1, "slot %0d cleared without an end", slot);
      if (quiet_streak[slot] < IDLE_HOLD)
        $fatal(1, "slot %0d cleared after %0d quiet cycles", slot, quiet_streak[slot]);
      if (cycle - quiet_since[slot] > RELEASE_BOUND + 4)
        $fatal(1, "slot %0d clear took %0d cycles after quiet", slot, cycle - quiet_since[slot]);
      for (int bank = 0; bank < BANKS; bank++) begin
        if (owner[bank] == slot) begin
          owner[bank]    = -1;
          freed_at[bank] = cycle;
        end
      end
      clear_cycle[slot] = cycle;
      agent_state[slot] = AG_WAIT_RELEASE;
    end

    if (slot_release[slot]) begin
      if (agent_state[slot] != AG_WAIT_RELEASE || page_done_cycle[slot] < 0 ||
          page_done_cycle[slot] >= cycle)
        $fatal(1, "slot %0d released before its pages were back", slot);
      release_order.push_back(end_cpl[slot]);
      release_cycle.push_back(cycle);
      agent_state[slot] = AG_IDLE;
      agent_timer[slot] = $urandom_range(agent_idle_max);
      agent_jobs[slot]++;
    end
  endtask

  task automatic drive_agent(int slot);
    case (agent_state[slot])
      AG_IDLE: begin
        if (agent_enable[slot]) begin
          if (agent_timer[slot] > 0) begin
            agent_timer[slot]--;
          end else begin
            agent_state[slot] = AG_REQ;
            if (!fixed_log2[slot]) agent_log2[slot] = $urandom_range(request_log2_max);
            bank_req[slot]     = 1'b1;
            bank_log2[slot]    = 3'(agent_log2[slot]);
            arrival[slot]      = cycle;
            pending_log2[slot] = (agent_log2[slot] > BANKS_LOG2) ? BANKS_LOG2 : agent_log2[slot];
          end
        end
      end

      // a request may be withdrawn, as the sequencer does on an abort
      AG_REQ: begin
        if (withdraw_pct > 0 && $urandom_range(999) < withdraw_pct) begin
          agent_state[slot] = AG_IDLE;
          agent_timer[slot] = $urandom_range(agent_idle_max);
          bank_req[slot]    = 1'b0;
          arrival[slot]     = -1;
          withdrawals++;
        end
      end

      AG_OWN: begin
        if (agent_timer[slot] > 0) begin
          agent_timer[slot]--;
        end else begin
          agent_state[slot] = AG_END;
          agent_epoch[slot] = agent_epoch[slot] + 1'b1;
          slot_state[slot].active = 1'b1;
          slot_state[slot].epoch  = agent_epoch[slot];
          end_valid[slot] = 1'b1;
          end_cpl[slot].ctx    = ctx_t'(slot);
          end_cpl[slot].cookie = next_cookie;
          end_cpl[slot].status = status_e'($urandom_range(10));
          end_cpl[slot].rows   = {$urandom, $urandom};
          end_cpl[slot].index  = ring_idx_t'(agent_jobs[slot]);
          next_cookie++;
        end
      end

      AG_QUIESCE: begin
        // Busy phase with glitches, then a quiet that holds. Once idle has held
        // long enough the fence may close, so the units stay idle from then on.
        logic quiet_now;
        if (quiet_streak[slot] >= IDLE_HOLD) agent_busy[slot] = 0;
        if (agent_busy[slot] > 0) begin
          agent_busy[slot]--;
          quiet_now = ($urandom_range(3) == 0);
        end else begin
          quiet_now = 1'b1;
        end
        col_idle[slot] = quiet_now || ($urandom_range(3) == 0);
        norm_idle[slot] = quiet_now || ($urandom_range(3) == 0);
        ht_idle[slot] = quiet_now || ($urandom_range(3) == 0);
        rw_idle[slot] = quiet_now || ($urandom_range(3) == 0);
        mem_busy[slot][agent_epoch[slot][0]] = !quiet_now && ($urandom_range(1) == 0);
        if (!quiet_now && !mem_busy[slot][agent_epoch[slot][0]]) begin
          case ($urandom_range(
              3
          ))
            0: col_idle[slot] = 1'b0;
            1: norm_idle[slot] = 1'b0;
            2: ht_idle[slot] = 1'b0;
            default: rw_idle[slot] = 1'b0;
          endcase
        end
        // the other parity belongs to the next job and must not hold the fence
        mem_busy[slot][!agent_epoch[slot][0]] = ($urandom_range(1) == 0);
        if (quiet_now) begin
          if (quiet_streak[slot] == 0) quiet_since[slot] = cycle;
          quiet_streak[slot]++;
        end else begin
          quiet_streak[slot] = 0;
        end
      end

      default: ;
    endcase

    if (agent_state[slot] != AG_QUIESCE) begin
      col_idle[slot] = 1'b1;
      norm_idle[slot] = 1'b1;
      ht_idle[slot] = (agent_state[slot] != AG_OWN) || ($urandom_range(1) == 0);
      rw_idle[slot] = 1'b1;
      mem_busy[slot][agent_epoch[slot][0]] = 1'b0;
      mem_busy[slot][!agent_epoch[slot][0]] = ($urandom_range(3) == 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // completion consumer
  // ---------------------------------------------------------------------------

  // the transfer happens at the coming edge
  task automatic observe_cpl();
    if (cpl_valid && cpl_ready) begin
      if (release_order.size() == 0) $fatal(1, "completion %0d with no release", cpl.cookie);
      if (cpl != release_order[0])
        $fatal(
            1,
            "completion cookie %0d, expected %0d in release order",
            cpl.cookie,
            release_order[0].cookie
        );
      if (cycle - release_cycle[0] > CPL_DELAY)
        $fatal(1, "completion %0d offered %0d cycles after its release", cpl.cookie,
               cycle - release_cycle[0]);
      void'(release_order.pop_front());
      void'(release_cycle.pop_front());
      cpl_popped++;
    end
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  bit models_on = 1'b0;

  // The page allocator answers a release a few cycles later, in every test.
  always @(negedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      page_done[slot] = 1'b0;
      if (!rst_n) begin
        page_due[slot] = -1;
        page_done_cycle[slot] = -1;
      end else begin
        if (page_release[slot] != slot_clear[slot])
          $fatal(1, "slot %0d page release and clear apart", slot);
        if (page_release[slot]) begin
          page_due[slot] = cycle + $urandom_range(8);
          page_done_cycle[slot] = -1;
        end
        if (page_due[slot] >= 0 && cycle >= page_due[slot]) begin
          page_done[slot] = 1'b1;
          page_done_cycle[slot] = cycle;
          page_due[slot] = -1;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (models_on && rst_n) begin
      ready_prev = bank_ready[BANKS-1:0];
      observe_banks();
      for (int slot = 0; slot < SLOTS; slot++) observe_end(slot);
      for (int slot = 0; slot < SLOTS; slot++) drive_agent(slot);

      if ($urandom_range(9) == 0) bank_ready[$urandom_range(BANKS-1)] = 1'b0;
      if ($urandom_range(3) == 0) bank_ready = '1;
      // The host interface reserved an entry for the job at its grant, so it
      // takes every completion at once.
      cpl_ready = 1'b1;
      observe_cpl();
      for (int slot = 0; slot < SLOTS; slot++) end_ready_prev[slot] = end_ready[slot];
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic start_models(int hold_max, int idle_max, int log2_max);
    agent_hold_max   = hold_max;
    agent_idle_max   = idle_max;
    request_log2_max = log2_max;
    reset_models();
    models_on = 1'b1;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    models_on = 1'b0;
    rst_n = 1'b0;
    reset_models();
    repeat (cycles) begin
      @(negedge clk);
      if (bank_grant != '0 || slot_clear != '0 || slot_release != '0 || cpl_valid ||
          gen_bump_valid || end_ready != '0)
        $fatal(1, "outputs active during reset");
    end
    rst_n = 1'b1;
    models_on = 1'b1;
  endtask

  task automatic drain(int max_cycles);
    int waited = 0;
    for (int slot = 0; slot < SLOTS; slot++) agent_enable[slot] = 1'b0;
    while (waited < max_cycles) begin
      bit busy = (release_order.size() != 0);
      for (int slot = 0; slot < SLOTS; slot++) busy |= (agent_state[slot] != AG_IDLE);
      if (!busy) break;
      @(negedge clk);
      waited++;
    end
    if (waited >= max_cycles) $fatal(1, "drain did not finish");
  endtask

  function automatic int small_grants();
    int total = 0;
    for (int slot = 1; slot < SLOTS && slot <= 2; slot++) total += grants_by_slot[slot];
    return total;
  endfunction

  // One slot asks for all banks while two others keep asking for one.
  task automatic test_oldest_first();
    int start;
    int small_before;
    start_models(20, 0, 0);
    for (int slot = 0; slot < SLOTS; slot++) begin
      agent_enable[slot] = (slot == 1 || slot == 2);  // slot 2 exists on the large build only
      fixed_log2[slot]   = 1'b1;
      agent_log2[slot]   = 0;
    end
    repeat (200) @(negedge clk);
    for (int round = 0; round < 20; round++) begin
      agent_log2[0] = BANKS_LOG2;
      agent_timer[0] = 0;
      agent_enable[0] = 1'b1;
      start = cycle;
      small_before = small_grants();
      while (agent_state[0] == AG_IDLE || agent_state[0] == AG_REQ) begin
        @(negedge clk);
        if (cycle - start > 500) $fatal(1, "large request starved");
      end
      // after its arrival, the small requests got at most what was already waiting
      if (small_grants() - small_before > 2)
        $fatal(1, "%0d small grants passed the large request", small_grants() - small_before);
      agent_enable[0] = 1'b0;
      repeat (50 + $urandom_range(50)) @(negedge clk);
    end
    drain(2000);
    $display("oldest_first: large request served in all 20 rounds, %0d grants", grants_total);
  endtask

  task automatic test_random(bit with_reset);
    start_models(40, 30, 5);
    withdraw_pct = 5;
    for (int slot = 0; slot < SLOTS; slot++) begin
      agent_enable[slot] = 1'b1;
      fixed_log2[slot]   = 1'b0;
    end
    for (int phase = 0; phase < 4; phase++) begin
      repeat (6000) @(negedge clk);
      if (with_reset && phase == 1) do_reset(4 + $urandom_range(4));
    end
    drain(4000);
    if (grants_total < 200 || withdrawals == 0)
      $fatal(1, "only %0d grants, %0d withdrawals", grants_total, withdrawals);
    $display("random: %0d grants, %0d withdrawals, %0d completions", grants_total, withdrawals,
             cpl_popped);
  endtask

  // Completions leave in release order, each within a fixed delay of its
  // release, with every slot ending back to back.
  task automatic test_cpl_queue();
    start_models(5, 2, 2);
    for (int slot = 0; slot < SLOTS; slot++) begin
      agent_enable[slot] = 1'b1;
      fixed_log2[slot]   = 1'b0;
    end
    repeat (6000) @(negedge clk);
    drain(4000);
    if (cpl_popped < 100) $fatal(1, "only %0d completions", cpl_popped);
    $display("cpl_queue: %0d completions in release order", cpl_popped);
  endtask

  // An end is taken in the cycle it is offered, in every slot at once, with
  // no completion queue in the way.
  task automatic end_now(int slot);
    end_cpl[slot]        = '0;
    end_cpl[slot].cookie = 32'(next_cookie);
    next_cookie++;
    end_valid[slot] = 1'b1;
  endtask

  task automatic test_end_room();
    for (int round = 0; round < 20; round++) begin
      for (int slot = 0; slot < SLOTS; slot++) mem_busy[slot][0] = ($urandom_range(1) == 0);
      for (int slot = 0; slot < SLOTS; slot++) end_now(slot);
      @(posedge clk);
      if (end_ready != '1) $fatal(1, "ends not taken at once: ready %b", end_ready);
      @(negedge clk);
      end_valid = '0;
      repeat ($urandom_range(20)) @(negedge clk);
      for (int slot = 0; slot < SLOTS; slot++) mem_busy[slot][0] = 1'b0;
      for (int n = 0; n < SLOTS * 20 && end_ready != '1; n++) @(negedge clk);
      if (end_ready != '1) $fatal(1, "slots not back to idle");
      repeat (4) @(negedge clk);
      if (cpl_valid) $fatal(1, "completion still offered");
    end
    $display("end_room: %0d slots ended in one cycle, 20 rounds", SLOTS);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    for (int slot = 0; slot < SLOTS; slot++) begin
      agent_epoch[slot]    = '0;
      agent_jobs[slot]     = 0;
      grants_by_slot[slot] = 0;
      agent_enable[slot]   = 1'b0;
      fixed_log2[slot]     = 1'b0;
    end
    next_cookie  = 1;
    withdraw_pct = 0;
    withdrawals  = 0;
    cpl_popped   = 0;
    grants_total = 0;
    reset_models();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "oldest_first": test_oldest_first();
      "random":       test_random(1'b0);
      "reset":        test_random(1'b1);
      "cpl_queue":    test_cpl_queue();
      "end_room":     test_end_room();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    $display("TEST PASSED");
    $finish;
  end

endmodule
