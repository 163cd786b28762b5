// =============================================================================
// mhj_ht_window.sv : dispatch window with age matrix and hazards
// =============================================================================

module mhj_ht_window
  import mhj_ht_pkg::*;
#(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              LANES = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int              BANKS = mhj_pkg::num_banks(BUILD)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                 [LANES-1:0] i_alloc_valid,
    input  lookup_t                          i_alloc       [LANES],
    output logic                             o_room,
    input  mhj_pkg::slot_state_t             i_slot_state  [SLOTS],
    input  logic                 [SLOTS-1:0] i_slot_clear,
    input  logic                 [BANKS-1:0] i_bank_hold,
    input  logic                 [SLOTS-1:0] i_spill_ok,
    input  logic                 [SLOTS-1:0] i_spill_ok_new,
    input  logic                             i_credit_ok,
    output logic                 [LANES-1:0] o_grant_lane,
    output logic                 [LANES-1:0] o_port_valid,
    output lookup_t                          o_port        [LANES],
    output logic                 [BANKS-1:0] o_bank_valid,
    output port_t                            o_bank_port   [BANKS],
    output logic                 [SLOTS-1:0] o_slot_busy,
    output logic                 [SLOTS-1:0] o_chain_open,
    output logic                 [SLOTS-1:0] o_chain_close,
    output logic                 [SLOTS-1:0] o_dead_held,
    output logic                 [SLOTS-1:0] o_sweep_held,
    output drop_count_t                      o_probe_drop  [SLOTS]
);

  localparam int N = WINDOW_ENTRIES;
  localparam int RANK_W = $clog2(N + 1);
  localparam int CHAIN_CAP = 4;
  localparam int CHAIN_W = $clog2(N + LANES + 1);

  typedef logic [N-1:0] entry_mask_t;
  typedef logic [BANKS-1:0] bank_mask_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [CHAIN_W-1:0] chain_count_t;

  function automatic bank_mask_t bank_decode(op_e op, bank_t bank_index);
    bank_mask_t mask;
    mask = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      mask[bank] = (op != OP_EMIT) && (bank_index == bank_t'(bank));
    end
    return mask;
  endfunction

  function automatic logic spill_ok(logic [SLOTS-1:0] ok, mhj_pkg::slot_t slot);
    logic result;
    result = 1'b0;
    for (int index = 0; index < SLOTS; index++) begin
      if (slot == mhj_pkg::slot_t'(index)) result = ok[index];
    end
    return result;
  endfunction

  function automatic logic same_bucket(bank_t first_bank, bucket_t first_bucket, bank_t second_bank,
                                       bucket_t second_bucket);
    return first_bank == second_bank && first_bucket == second_bucket;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  entry_mask_t             valid_r;
  lookup_t                 entry_r      [    N];
  bank_mask_t              bank_oh_r    [    N];
  entry_mask_t             older_r      [    N];
  entry_mask_t             same_bank_r  [    N];
  entry_mask_t             dep_r        [    N];
  logic        [      1:0] wait_r       [    N];
  entry_mask_t             live_r;
  entry_mask_t             blocked_r;
  entry_mask_t             chained_r;
  logic                    room_r;

  logic        [LANES-1:0] port_valid_r;
  lookup_t                 port_r       [LANES];
  bank_mask_t              bank_valid_r;
  port_t                   bank_port_r  [BANKS];

  // ===========================================================================
  // Liveness
  // ===========================================================================

  entry_mask_t             live;

  always_comb begin
    for (int entry = 0; entry < N; entry++) begin
      live[entry] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (entry_r[entry].tag.slot == mhj_pkg::slot_t'(slot)) begin
          live[entry] = mhj_pkg::beat_live(i_slot_state[slot], entry_r[entry].tag.epoch) &&
              !i_slot_clear[slot];
        end
      end
    end
  end

  // ===========================================================================
  // Issue pick
  // ===========================================================================

  // This pick is the only logic on the loop from the entry state back to itself.
  entry_mask_t eligible;
  entry_mask_t bank_lost;
  entry_mask_t winner;
  entry_mask_t grant;
  rank_t       rank         [N];
  rank_t       winner_count;

  always_comb begin
    for (int entry = 0; entry < N; entry++) begin
      eligible[entry] = valid_r[entry] && live_r[entry] && !blocked_r[entry] && i_credit_ok;
    end

    for (int entry = 0; entry < N; entry++) begin
      bank_lost[entry] = |(eligible & same_bank_r[entry] & older_r[entry]);
    end
    winner = eligible & ~bank_lost;

    for (int entry = 0; entry < N; entry++) begin
      rank[entry]  = rank_t'($countones(winner & older_r[entry]));
      grant[entry] = winner[entry] && (rank[entry] < rank_t'(LANES));
    end

    winner_count = rank_t'($countones(winner));
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_grant_lane[lane] = 1'b0;
      for (int entry = 0; entry < N; entry++) begin
        if (grant[entry] && rank[entry] == rank_t'(lane)) o_grant_lane[lane] = 1'b1;
      end
    end
  end

  // Entries leave when granted or found dead.
  entry_mask_t leave;

  assign leave = grant | (valid_r & ~live);

  // Dead probes that leave without a grant give back their walk places, one
  // cycle later to keep the issue pick off the place counts. A granted one
  // gives its place back with its bank result.
  drop_count_t drop_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) drop_r[slot] <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        drop_count_t count;
        count = '0;
        for (int entry = 0; entry < N; entry++) begin
          if (valid_r[entry] && !live[entry] && !grant[entry] && entry_r[entry].op == OP_PROBE &&
              entry_r[entry].tag.slot == mhj_pkg::slot_t'(slot)) begin
            count = count + 1'b1;
          end
        end
        drop_r[slot] <= count;
      end
    end
  end

  assign o_probe_drop = drop_r;

  // ===========================================================================
  // Places for new entries
  // ===========================================================================

  // Lane k takes the k-th free place, found from the free places below each
  // entry rather than by a chain of priority encoders.
  int    place     [LANES];
  rank_t free_below[    N];

  always_comb begin
    for (int entry = 0; entry < N; entry++) begin
      free_below[entry] = rank_t'($countones(~valid_r & ((entry_mask_t'(1) << entry) - 1'b1)));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      place[lane] = 0;
      for (int entry = 0; entry < N; entry++) begin
        if (!valid_r[entry] && free_below[entry] == rank_t'(lane)) place[lane] = entry;
      end
    end
  end

  // ===========================================================================
  // Matches of new entries, computed once at entry write
  // ===========================================================================

  bank_mask_t        new_bank_oh  [LANES];
  entry_mask_t       new_same_bank[LANES];
  entry_mask_t       new_dep_all  [LANES];
  entry_mask_t       new_dep      [LANES];
  logic        [1:0] new_wait     [LANES];
  entry_mask_t       in_flight_dep[LANES];
  bank_mask_t        bank_block;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      new_bank_oh[lane] = bank_decode(i_alloc[lane].op, i_alloc[lane].bank);
    end

    for (int lane = 0; lane < LANES; lane++) begin
      new_same_bank[lane] = '0;
      in_flight_dep[lane] = '0;
      for (int entry = 0; entry < N; entry++) begin
        new_same_bank[lane][entry] = valid_r[entry] && |(new_bank_oh[lane] & bank_oh_r[entry]);
        in_flight_dep[lane][entry] = valid_r[entry] && entry_r[entry].writer &&
            entry_r[entry].op != OP_EMIT && i_alloc[lane].op != OP_EMIT &&
            same_bucket(i_alloc[lane].bank, i_alloc[lane].bucket, entry_r[entry].bank,
                        entry_r[entry].bucket);
      end
      for (int older = 0; older < lane; older++) begin
        if (i_alloc_valid[older] && |(new_bank_oh[lane] & new_bank_oh[older])) begin
          new_same_bank[lane][place[older]] = 1'b1;
        end
      end
    end

    // A writer granted this cycle writes three cycles on, so a new entry on its
    // bucket waits two cycles. One granted last cycle needs no wait here,
    // because the bank block below already holds its whole bank for a cycle.
    for (int lane = 0; lane < LANES; lane++) begin
      new_dep_all[lane] = in_flight_dep[lane];
      new_wait[lane]    = (|(in_flight_dep[lane] & grant)) ? 2'd2 : 2'd0;
      for (int older = 0; older < lane; older++) begin
        if (i_alloc_valid[older] && i_alloc[older].writer && i_alloc[lane].op != OP_EMIT &&
            i_alloc[older].op != OP_EMIT && same_bucket(
                i_alloc[lane].bank, i_alloc[lane].bucket, i_alloc[older].bank, i_alloc[older].bucket
            )) begin
          new_dep_all[lane][place[older]] = 1'b1;
        end
      end
      new_dep[lane] = new_dep_all[lane] & ~leave;
    end

    // A writer in the port stage writes its bank in two cycles, the slot a read
    // granted next cycle would need.
    bank_block = i_bank_hold;
    for (int port = 0; port < LANES; port++) begin
      if (port_valid_r[port] && port_r[port].writer) begin
        bank_block = bank_block | bank_decode(port_r[port].op, port_r[port].bank);
      end
    end
  end

  // ===========================================================================
  // Next entry state
  // ===========================================================================

  entry_mask_t       valid_nxt;
  lookup_t           entry_nxt    [N];
  bank_mask_t        bank_oh_nxt  [N];
  entry_mask_t       older_nxt    [N];
  entry_mask_t       same_bank_nxt[N];
  entry_mask_t       dep_nxt      [N];
  logic        [1:0] wait_nxt     [N];
  entry_mask_t       live_nxt;
  entry_mask_t       blocked_nxt;
  entry_mask_t       chained_nxt;
  rank_t             held_count;

  always_comb begin
    // surviving entries
    for (int entry = 0; entry < N; entry++) begin
      valid_nxt[entry]     = valid_r[entry] && !leave[entry];
      entry_nxt[entry]     = entry_r[entry];
      bank_oh_nxt[entry]   = bank_oh_r[entry];
      older_nxt[entry]     = older_r[entry];
      same_bank_nxt[entry] = same_bank_r[entry];
      dep_nxt[entry]       = dep_r[entry] & ~leave;
      live_nxt[entry]      = live_r[entry] && live[entry];
      chained_nxt[entry]   = chained_r[entry] && !leave[entry];
      if (|(dep_r[entry] & grant)) wait_nxt[entry] = 2'd2;
      else if (wait_r[entry] != 2'd0) wait_nxt[entry] = wait_r[entry] - 2'd1;
      else wait_nxt[entry] = 2'd0;
    end

    // columns of new places, for the entries already held
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_alloc_valid[lane]) begin
        for (int entry = 0; entry < N; entry++) begin
          older_nxt[entry][place[lane]]     = 1'b0;
          dep_nxt[entry][place[lane]]       = 1'b0;
          same_bank_nxt[entry][place[lane]] = new_same_bank[lane][entry];
        end
      end
    end

    // rows of new places, in lane age order
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_alloc_valid[lane]) begin
        valid_nxt[place[lane]]     = 1'b1;
        entry_nxt[place[lane]]     = i_alloc[lane];
        bank_oh_nxt[place[lane]]   = new_bank_oh[lane];
        older_nxt[place[lane]]     = valid_r;
        same_bank_nxt[place[lane]] = new_same_bank[lane];
        dep_nxt[place[lane]]       = new_dep[lane];
        live_nxt[place[lane]]      = 1'b1;
        chained_nxt[place[lane]]   = |new_dep_all[lane];
        wait_nxt[place[lane]]      = new_wait[lane];
        for (int other = 0; other < LANES; other++) begin
          if (other < lane && i_alloc_valid[other]) older_nxt[place[lane]][place[other]] = 1'b1;
          if (other > lane && i_alloc_valid[other] &&
              |(new_bank_oh[lane] & new_bank_oh[other])) begin
            same_bank_nxt[place[lane]][place[other]] = 1'b1;
          end
        end
      end
    end

    // Blocking ignores this cycle's grants. A granted writer turns each
    // dependency on it into a two-cycle wait, so its dependents stay blocked
    // either way. A dependency on a dead entry holds one cycle longer.
    // An insert also waits while its slot's chain log could not take the
    // spills already in flight.
    for (int entry = 0; entry < N; entry++) begin
      blocked_nxt[entry] = |dep_r[entry] || wait_r[entry] == 2'd2 ||
          |(bank_oh_r[entry] & bank_block) ||
          (entry_r[entry].op == OP_INSERT && !spill_ok(i_spill_ok, entry_r[entry].tag.slot));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_alloc_valid[lane]) begin
        blocked_nxt[place[lane]] = |new_dep_all[lane] || |(new_bank_oh[lane] & bank_block) ||
            (i_alloc[lane].op == OP_INSERT && !spill_ok(i_spill_ok_new, i_alloc[lane].tag.slot));
      end
    end

    // Dead entries still count, which only makes the room estimate cautious.
    held_count = rank_t'($countones(valid_r));
    for (int lane = 0; lane < LANES; lane++) held_count = held_count + rank_t'(i_alloc_valid[lane]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      live_r    <= '0;
      blocked_r <= '0;
      chained_r <= '0;
      room_r    <= 1'b0;
      for (int entry = 0; entry < N; entry++) begin
        bank_oh_r[entry]   <= '0;
        older_r[entry]     <= '0;
        same_bank_r[entry] <= '0;
        dep_r[entry]       <= '0;
        wait_r[entry]      <= 2'd0;
      end
    end else begin
      valid_r   <= valid_nxt;
      live_r    <= live_nxt;
      blocked_r <= blocked_nxt;
      chained_r <= chained_nxt;
      room_r    <= held_count <= rank_t'(N - LANES) + winner_count;
      for (int entry = 0; entry < N; entry++) begin
        bank_oh_r[entry]   <= bank_oh_nxt[entry];
        older_r[entry]     <= older_nxt[entry];
        same_bank_r[entry] <= same_bank_nxt[entry];
        dep_r[entry]       <= dep_nxt[entry];
        wait_r[entry]      <= wait_nxt[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < N; entry++) entry_r[entry] <= entry_nxt[entry];
  end

  assign o_room = room_r;

  // ===========================================================================
  // Chained entries a slot
  // ===========================================================================

  // A chained entry waits on an older write of its bucket, so a run of equal
  // keys takes its bucket's writes one at a time. A slot is open while its
  // chained entries, counted as the room is, leave room for a beat within
  // CHAIN_CAP. Only granted entries are taken as leaving, because a winner
  // past the grant count stays and the bound must hold. The count is
  // registered, so the grant reaches only a flop here.
  entry_mask_t              in_slot        [SLOTS];
  chain_count_t             chained_held   [SLOTS];
  chain_count_t             chained_left   [SLOTS];
  chain_count_t             chained_new    [SLOTS];
  chain_count_t             chained_next   [SLOTS];
  logic         [SLOTS-1:0] chain_open_nxt;
  logic         [SLOTS-1:0] chain_open_r;
  logic         [SLOTS-1:0] chain_near_nxt;
  logic         [SLOTS-1:0] chain_near_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int entry = 0; entry < N; entry++) begin
        in_slot[slot][entry] = entry_r[entry].tag.slot == mhj_pkg::slot_t'(slot);
      end
      chained_held[slot] = chain_count_t'($countones(valid_r & chained_r & in_slot[slot]));
      chained_left[slot] = chain_count_t'($countones(grant & chained_r & in_slot[slot]));

      chained_new[slot]  = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_alloc_valid[lane] && i_alloc[lane].tag.slot == mhj_pkg::slot_t'(slot) &&
            |new_dep_all[lane]) begin
          chained_new[slot] = chained_new[slot] + 1'b1;
        end
      end

      chained_next[slot] = chained_held[slot] - chained_left[slot] + chained_new[slot];
      chain_open_nxt[slot] = chained_next[slot] + chain_count_t'(LANES) <= chain_count_t'(CHAIN_CAP);
      chain_near_nxt[slot] = chained_next[slot] + chain_count_t'(2 * LANES) > chain_count_t'(CHAIN_CAP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_open_r <= '1;
      chain_near_r <= '0;
    end else begin
      chain_open_r <= chain_open_nxt;
      chain_near_r <= chain_near_nxt;
    end
  end

  // The upstream picks its next beat in the cycle it hands this one over,
  // before the flag counts this one. A beat written with a chained lookup
  // therefore closes its slot in that cycle while the count is within two
  // beats of CHAIN_CAP, where the flag alone would let a beat past the bound.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_chain_close[slot] = chained_new[slot] != '0 && chain_near_r[slot];
    end
  end

  assign o_chain_open = chain_open_r;

  // ===========================================================================
  // Issue ports
  // ===========================================================================

  logic       [LANES-1:0] port_valid_nxt;
  lookup_t                port_nxt       [LANES];
  bank_mask_t             bank_valid_nxt;
  port_t                  bank_port_nxt  [BANKS];

  always_comb begin
    for (int port = 0; port < LANES; port++) begin
      port_valid_nxt[port] = 1'b0;
      port_nxt[port]       = '0;
      for (int entry = 0; entry < N; entry++) begin
        if (grant[entry] && rank[entry] == rank_t'(port)) begin
          port_valid_nxt[port] = 1'b1;
          port_nxt[port]       = port_nxt[port] | entry_r[entry];
        end
      end
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      bank_valid_nxt[bank] = 1'b0;
      bank_port_nxt[bank]  = '0;
      for (int entry = 0; entry < N; entry++) begin
        if (grant[entry] && bank_oh_r[entry][bank]) begin
          bank_valid_nxt[bank] = 1'b1;
          bank_port_nxt[bank]  = bank_port_nxt[bank] | port_t'(rank[entry]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= '0;
      bank_valid_r <= '0;
    end else begin
      port_valid_r <= port_valid_nxt;
      bank_valid_r <= bank_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    port_r      <= port_nxt;
    bank_port_r <= bank_port_nxt;
  end

  assign o_port_valid = port_valid_r;
  assign o_port       = port_r;
  assign o_bank_valid = bank_valid_r;
  assign o_bank_port  = bank_port_r;

  // ===========================================================================
  // Slot occupancy
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_busy[slot] = drop_r[slot] != '0;
      for (int entry = 0; entry < N; entry++) begin
        if (valid_r[entry] && entry_r[entry].tag.slot == mhj_pkg::slot_t'(slot)) begin
          o_slot_busy[slot] = 1'b1;
        end
      end
      for (int port = 0; port < LANES; port++) begin
        if (port_valid_r[port] && port_r[port].tag.slot == mhj_pkg::slot_t'(slot)) begin
          o_slot_busy[slot] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Entries counted in the room for isolation holds
  // ===========================================================================

  // Dead entries leave at once but stay in the room count for two cycles.
  logic [SLOTS-1:0] dead_left;
  logic [SLOTS-1:0] dead_left_r[2];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      dead_left[slot]    = 1'b0;
      o_sweep_held[slot] = 1'b0;
      for (int entry = 0; entry < N; entry++) begin
        if (valid_r[entry] && entry_r[entry].tag.slot == mhj_pkg::slot_t'(slot)) begin
          if (!live[entry]) dead_left[slot] = 1'b1;
          if (|(bank_oh_r[entry] & i_bank_hold)) o_sweep_held[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_left_r[0] <= '0;
      dead_left_r[1] <= '0;
    end else begin
      dead_left_r[0] <= dead_left;
      dead_left_r[1] <= dead_left_r[0];
    end
  end

  assign o_dead_held = dead_left_r[0] | dead_left_r[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  entry_mask_t grant_in_bank[BANKS];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int entry = 0; entry < N; entry++) begin
        grant_in_bank[bank][entry] = grant[entry] && bank_oh_r[entry][bank];
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    a_one_grant_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_in_bank[bank]));
  end

  a_alloc_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid != '0 |-> room_r);

  a_grant_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(grant) <= LANES);

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~eligible) == '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_bank_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[lane] && i_alloc[lane].op != OP_EMIT |-> int'(i_alloc[lane].bank) < BANKS);

    a_place_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[lane] |-> !valid_r[place[lane]]);
  end

  // One beat past the flag at most
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_chain_check
    a_chained_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(chained_held[slot]) <= CHAIN_CAP);
  end

  for (genvar entry = 0; entry < N; entry++) begin : g_entry_check
    a_dep_on_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (dep_r[entry] & ~older_r[entry] & valid_r) == '0);

    a_no_self_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[entry] |-> !older_r[entry][entry]);
  end
`endif

endmodule
