// =============================================================================
// mhj_merge_tree_fetch.sv : leaf block reads, lending and forecasting
// =============================================================================

module mhj_merge_tree_fetch
  import mhj_pkg::*;
#(
    parameter  build_e BUILD      = BUILD_LARGE,
    localparam int     WAYS       = merge_ways(BUILD),
    localparam int     LEAF_W     = $clog2(WAYS),
    localparam int     BLOCKS     = (BUILD == BUILD_SMALL) ? 64 : 256,
    localparam int     BLOCK_W    = $clog2(BLOCKS),
    localparam int     BEAT_BYTES = axi_data_w(BUILD) / 8,
    localparam int     BEAT_RECS  = BEAT_BYTES / REC_BYTES,
    localparam int     ENTRY_BEAT = BEAT_BYTES / RUN_ENTRY_BYTES,
    localparam int     HELD_W     = 8
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // group control
    input  logic                                     i_reset,
    input  logic                                     i_run,
    input  logic       [ENTRY_BEAT-1:0]              i_init_valid,
    input  logic       [ENTRY_BEAT-1:0][ LEAF_W-1:0] i_init_leaf,
    input  run_entry_t [ENTRY_BEAT-1:0]              i_init_entry,
    input  job_tag_t                                 i_tag,
    input  ctx_t                                     i_ctx,
    input  logic       [           2:0]              i_gen,
    input  page_t                                    i_scratch_base,
    // block reads into the tree's request register
    output logic                                     o_req_valid,
    input  logic                                     i_req_free,
    output mem_req_t                                 o_req,
    // next-page lookups
    output logic                                     o_next_valid,
    output page_idx_t                                o_next_page,
    input  logic                                     i_next_ready,
    input  logic                                     i_next_resp_valid,
    input  page_idx_t                                i_next_resp_page,
    // block events
    output logic                                     o_issue_valid,
    output logic       [    LEAF_W-1:0]              o_issue_leaf,
    output logic       [   BLOCK_W-1:0]              o_issue_block,
    output logic       [           3:0]              o_issue_last_pos,
    output logic       [           3:0]              o_issue_beats,
    input  logic       [           1:0]              i_free_valid,
    input  logic       [           1:0][BLOCK_W-1:0] i_free_block,
    input  logic       [    LEAF_W-1:0]              i_free_leaf,
    input  logic                                     i_key_valid,
    input  logic       [    LEAF_W-1:0]              i_key_leaf,
    input  sort_rec_t                                i_key_rec,
    output logic                                     o_idle,
    output logic       [     BLOCK_W:0]              o_free_count
);

  localparam int SHARED = BLOCKS - 2 * WAYS;
  localparam int BEAT_LOG2 = $clog2(BEAT_RECS);
  localparam int STAGES = LEAF_W;

  typedef logic [LEAF_W-1:0] leaf_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [HELD_W-1:0] held_t;

  // ===========================================================================
  // Leaf fetch state
  // ===========================================================================

  logic      [  WAYS-1:0][31:0] left_r;
  page_idx_t [  WAYS-1:0]       page_r;
  logic      [  WAYS-1:0][ 7:0] pos_r;
  page_idx_t [  WAYS-1:0]       next_page_r;
  logic      [  WAYS-1:0]       next_known_r;
  logic      [  WAYS-1:0]       lookup_wait_r;
  held_t     [  WAYS-1:0]       held_r;
  sort_rec_t [  WAYS-1:0]       key_r;
  logic      [  WAYS-1:0]       key_known_r;
  logic      [HELD_W-1:0]       shared_used_r;

  logic      [  WAYS-1:0]       has_more;
  logic      [  WAYS-1:0]       page_blocked;
  logic      [  WAYS-1:0]       needs_next;
  logic      [  WAYS-1:0]       needs_own;
  logic      [  WAYS-1:0]       lend_ok;
  logic      [  WAYS-1:0][ 4:0] block_take;
  logic                         shared_free;
  logic      [  WAYS-1:0]       pick_hit_r;
  logic                         pick_lend_r;

  // A lend picked in the last cycle is not yet in the shared count.
  assign shared_free = shared_used_r + HELD_W'(pick_lend_r) < HELD_W'(unsigned'(SHARED));

  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      logic [4:0] to_window_end;
      to_window_end = 5'd16 - {1'b0, pos_r[leaf][3:0]};
      block_take[leaf] = (left_r[leaf] < 32'(to_window_end)) ? left_r[leaf][4:0] : to_window_end;
      has_more[leaf] = left_r[leaf] != '0;
      page_blocked[leaf]  = (pos_r[leaf][7:4] == 4'hF) && (left_r[leaf] > 32'(to_window_end))
                            && !next_known_r[leaf];
      needs_next[leaf]    = has_more[leaf] && !next_known_r[leaf] && !lookup_wait_r[leaf]
                            && (left_r[leaf] > 32'(9'd256 - {1'b0, pos_r[leaf]}));
      needs_own[leaf]     = has_more[leaf] && !page_blocked[leaf] && !pick_hit_r[leaf]
                            && (held_r[leaf] < HELD_W'(unsigned'(2)));
      lend_ok[leaf]       = has_more[leaf] && !page_blocked[leaf] && !pick_hit_r[leaf]
                            && key_known_r[leaf] && (held_r[leaf] >= HELD_W'(unsigned'(2)));
    end
  end

  // ===========================================================================
  // Forecast tournament
  // ===========================================================================

  // One tree level a stage. The winner is a few cycles old, so the lend is
  // checked again against the current state before it is issued.
  typedef struct packed {
    logic      valid;
    sort_rec_t key;
    leaf_t     leaf;
  } contender_t;

  contender_t [WAYS-1:0] level_in;

  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      level_in[leaf] = '{valid: lend_ok[leaf], key: key_r[leaf], leaf: leaf_t'(leaf)};
    end
  end

  function automatic contender_t pick(contender_t a, contender_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    return (b.key < a.key) ? b : a;
  endfunction

  contender_t winner;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int WIDTH = WAYS >> (stage + 1);
    contender_t [  WIDTH-1:0] level_r;
    contender_t [2*WIDTH-1:0] level_src;

    if (stage == 0) begin : g_first
      assign level_src = level_in;
    end else begin : g_next
      assign level_src = g_stage[stage-1].level_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_reset) begin
        level_r <= '0;
      end else begin
        for (int node = 0; node < WIDTH; node++) begin
          level_r[node] <= pick(level_src[2*node], level_src[2*node+1]);
        end
      end
    end
  end

  assign winner = g_stage[STAGES-1].level_r[0];

  // ===========================================================================
  // Block pick
  // ===========================================================================

  // Leaves short of their two own blocks go first, in turn; a shared block
  // goes to the forecast winner. A pick waits in the pick register until the
  // tree's request register is empty, and the next pick may be made in the
  // cycle the register moves on. The leaf's fetch state follows a cycle
  // later from its own bit of the pick, and the leaf is not picked again in
  // that cycle.
  logic                 own_any;
  leaf_t                own_leaf;
  logic                 own_take;
  logic                 lend_take;
  logic                 issue;
  leaf_t                issue_leaf;
  logic                 pick_ok;
  logic                 pick_valid_r;
  logic                 pick_move;
  logic      [WAYS-1:0] issue_hit;
  /* verilator lint_off UNUSEDSIGNAL */  // the key is not needed past the tournament
  logic      [WAYS-1:0] lookup_grant;
  sort_rec_t            winner_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [WAYS-1:0] own_grant;
  logic      [     4:0] pick_take_r;
  logic      [     8:0] pick_pos_after_r;
  page_idx_t            pick_page_r;
  logic      [     3:0] pick_window_r;
  logic      [     2:0] pick_first_beat_r;
  logic      [     2:0] pick_last_beat_r;
  block_t               pick_block_r;

  assign winner_key = winner.key;

  mhj_rr_arb #(
      .N(WAYS)
  ) u_own_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (needs_own),
      .i_advance  (own_take),
      .o_grant    (own_grant),
      .o_grant_idx(own_leaf),
      .o_valid    (own_any)
  );

  assign pick_move  = pick_valid_r && i_run && i_req_free;
  assign pick_ok    = i_run && (!pick_valid_r || i_req_free);
  assign own_take   = pick_ok && own_any;
  assign lend_take  = pick_ok && !own_any && winner.valid && shared_free && lend_ok[winner.leaf];
  assign issue      = own_take || lend_take;
  assign issue_leaf = own_take ? own_leaf : winner.leaf;

  always_comb begin
    issue_hit = '0;
    if (own_take) issue_hit = own_grant;
    else if (lend_take) issue_hit[winner.leaf] = 1'b1;
  end

  // block extent of the chosen leaf
  logic [3:0] first_pos;
  logic [4:0] take;
  logic [3:0] last_pos;
  logic [8:0] pos_after;
  logic [2:0] first_beat;
  logic [2:0] last_beat;

  always_comb begin
    first_pos  = pos_r[issue_leaf][3:0];
    take       = block_take[issue_leaf];
    last_pos   = 4'(5'(first_pos) + take - 5'd1);
    pos_after  = {1'b0, pos_r[issue_leaf]} + 9'(take);
    first_beat = 3'(first_pos >> BEAT_LOG2);
    last_beat  = 3'(last_pos >> BEAT_LOG2);
  end

  // ===========================================================================
  // Free blocks
  // ===========================================================================

  // Blocks not yet handed out since the reset come from a counter, returned
  // ones from a ring, so a reset frees the whole pool in one cycle.
  logic   [ BLOCKS-1:0][BLOCK_W-1:0] ring_r;
  logic   [BLOCK_W-1:0]              ring_rd_r;
  logic   [BLOCK_W-1:0]              ring_wr_r;
  logic   [  BLOCK_W:0]              ring_count_r;
  logic   [  BLOCK_W:0]              fresh_r;
  logic                              from_fresh;
  block_t                            alloc_block;
  logic   [        1:0]              push_count;

  assign from_fresh   = fresh_r != (BLOCK_W + 1)'(unsigned'(BLOCKS));
  assign alloc_block  = from_fresh ? fresh_r[BLOCK_W-1:0] : ring_r[ring_rd_r];
  assign push_count   = 2'(i_free_valid[0]) + 2'(i_free_valid[1]);
  assign o_free_count = (BLOCK_W + 1)'(unsigned'(BLOCKS)) - fresh_r + ring_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      ring_rd_r    <= '0;
      ring_wr_r    <= '0;
      ring_count_r <= '0;
      fresh_r      <= '0;
    end else begin
      if (issue && from_fresh) fresh_r <= fresh_r + 1'b1;
      if (issue && !from_fresh) ring_rd_r <= ring_rd_r + 1'b1;
      ring_wr_r <= ring_wr_r + BLOCK_W'(push_count);
      ring_count_r <= ring_count_r + (BLOCK_W + 1)'(push_count)
                      - (BLOCK_W + 1)'(issue && !from_fresh);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_free_valid[0]) ring_r[ring_wr_r] <= i_free_block[0];
    if (i_free_valid[1]) ring_r[ring_wr_r+BLOCK_W'(i_free_valid[0])] <= i_free_block[1];
  end

  // ===========================================================================
  // Held blocks and shared use
  // ===========================================================================

  function automatic held_t over_two(held_t held);
    return (held > HELD_W'(unsigned'(2))) ? held - HELD_W'(unsigned'(2)) : '0;
  endfunction

  // A pick is counted in the cycle after it, with the frees of that cycle.
  logic  pick_update_r;
  leaf_t pick_leaf_r;
  held_t issue_old;
  held_t issue_new;
  held_t free_old;
  held_t free_new;
  held_t shared_nxt;

  always_comb begin
    issue_old = held_r[pick_leaf_r];
    free_old  = held_r[i_free_leaf];
    issue_new = issue_old + HELD_W'(pick_update_r);
    free_new  = free_old - HELD_W'(push_count);
    if (pick_update_r && push_count != '0 && pick_leaf_r == i_free_leaf) begin
      issue_new = issue_old + 1'b1 - HELD_W'(push_count);
      free_new  = issue_new;
    end
    shared_nxt = shared_used_r;
    if (pick_update_r && push_count != '0 && pick_leaf_r == i_free_leaf) begin
      shared_nxt = shared_used_r + over_two(issue_new) - over_two(issue_old);
    end else begin
      if (pick_update_r) shared_nxt = shared_nxt + over_two(issue_new) - over_two(issue_old);
      if (push_count != '0) shared_nxt = shared_nxt + over_two(free_new) - over_two(free_old);
    end
  end

  // ===========================================================================
  // Next-page lookups, one at a time
  // ===========================================================================

  logic  lookup_any;
  leaf_t lookup_leaf;
  logic  lookup_take;
  logic  lookup_busy_r;
  leaf_t lookup_leaf_r;
  logic  lookup_sent_r;
  logic  lookup_stale_r;

  mhj_rr_arb #(
      .N(WAYS)
  ) u_lookup_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (needs_next),
      .i_advance  (lookup_take),
      .o_grant    (lookup_grant),
      .o_grant_idx(lookup_leaf),
      .o_valid    (lookup_any)
  );

  assign lookup_take  = i_run && !lookup_busy_r && lookup_any;
  assign o_next_valid = lookup_busy_r && !lookup_sent_r && !lookup_stale_r;
  assign o_next_page  = page_r[lookup_leaf_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_busy_r  <= 1'b0;
      lookup_sent_r  <= 1'b0;
      lookup_stale_r <= 1'b0;
      lookup_leaf_r  <= '0;
    end else if (lookup_busy_r) begin
      if (o_next_valid && i_next_ready) lookup_sent_r <= 1'b1;
      // A reset drops the leaf, but an answer already asked for still comes.
      if (i_reset && (lookup_sent_r || i_next_ready)) lookup_stale_r <= 1'b1;
      if (lookup_sent_r && i_next_resp_valid) begin
        lookup_busy_r  <= 1'b0;
        lookup_sent_r  <= 1'b0;
        lookup_stale_r <= 1'b0;
      end else if (i_reset && !lookup_sent_r && !(o_next_valid && i_next_ready)) begin
        lookup_busy_r <= 1'b0;
      end
    end else if (lookup_take) begin
      lookup_busy_r <= 1'b1;
      lookup_leaf_r <= lookup_leaf;
    end
  end

  // ===========================================================================
  // Leaf state update
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      left_r        <= '0;
      next_known_r  <= '0;
      lookup_wait_r <= '0;
      held_r        <= '0;
      key_known_r   <= '0;
      shared_used_r <= '0;
    end else begin
      for (int entry = 0; entry < ENTRY_BEAT; entry++) begin
        if (i_init_valid[entry]) begin
          left_r[i_init_leaf[entry]]       <= i_init_entry[entry].count;
          page_r[i_init_leaf[entry]]       <= page_idx_t'(i_init_entry[entry].page);
          pos_r[i_init_leaf[entry]]        <= i_init_entry[entry].offset[11:4];
          next_known_r[i_init_leaf[entry]] <= 1'b0;
        end
      end

      if (lookup_take) lookup_wait_r[lookup_leaf] <= 1'b1;
      if (lookup_busy_r && lookup_sent_r && !lookup_stale_r && i_next_resp_valid) begin
        lookup_wait_r[lookup_leaf_r] <= 1'b0;
        next_known_r[lookup_leaf_r]  <= 1'b1;
        next_page_r[lookup_leaf_r]   <= i_next_resp_page;
      end

      for (int leaf = 0; leaf < WAYS; leaf++) begin
        if (pick_hit_r[leaf]) begin
          left_r[leaf] <= left_r[leaf] - 32'(pick_take_r);
          if (pick_pos_after_r[8]) begin
            page_r[leaf]       <= next_page_r[leaf];
            pos_r[leaf]        <= '0;
            next_known_r[leaf] <= 1'b0;
          end else begin
            pos_r[leaf] <= pick_pos_after_r[7:0];
          end
        end
      end

      if (pick_update_r) held_r[pick_leaf_r] <= issue_new;
      if (push_count != '0) held_r[i_free_leaf] <= free_new;
      shared_used_r <= shared_nxt;

      if (i_key_valid && (!key_known_r[i_key_leaf] || i_key_rec > key_r[i_key_leaf])) begin
        key_known_r[i_key_leaf] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_key_valid && (!key_known_r[i_key_leaf] || i_key_rec > key_r[i_key_leaf])) begin
      key_r[i_key_leaf] <= i_key_rec;
    end
  end

  // ===========================================================================
  // Pick register, request and block event
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      pick_valid_r  <= 1'b0;
      pick_update_r <= 1'b0;
      pick_hit_r    <= '0;
      pick_lend_r   <= 1'b0;
    end else begin
      if (issue) pick_valid_r <= 1'b1;
      else if (pick_move) pick_valid_r <= 1'b0;
      pick_update_r <= issue;
      pick_hit_r    <= issue_hit;
      pick_lend_r   <= lend_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      pick_leaf_r       <= issue_leaf;
      pick_take_r       <= take;
      pick_pos_after_r  <= pos_after;
      pick_page_r       <= page_r[issue_leaf];
      pick_window_r     <= pos_r[issue_leaf][7:4];
      pick_first_beat_r <= first_beat;
      pick_last_beat_r  <= last_beat;
      pick_block_r      <= alloc_block;
    end
  end

  // The request is built from the pick register as the tree's request
  // register takes it.
  assign o_req_valid = pick_valid_r && i_run;

  always_comb begin
    o_req.addr = page_addr(i_scratch_base, pick_page_r) + addr_t'({pick_window_r, 8'd0})
                 + addr_t'(32'(pick_first_beat_r) * unsigned'(BEAT_BYTES));
    o_req.len = MEM_LEN_W'(pick_last_beat_r - pick_first_beat_r);
    o_req.tag = i_tag;
    o_req.ctx = i_ctx;
    o_req.host = 1'b0;
    o_req.scratch = 1'b1;
    o_req.user = {i_gen, 1'b0, 1'b0, 8'(pick_block_r), pick_first_beat_r};
    o_req.above_floor = 1'b0;
  end

  // The block event leaves in the cycle after the pick, so the feed's list
  // update starts from flops. Its data comes back later still.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) o_issue_valid <= 1'b0;
    else o_issue_valid <= issue;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_issue_leaf     <= issue_leaf;
      o_issue_block    <= alloc_block;
      o_issue_last_pos <= last_pos;
      o_issue_beats    <= 4'(last_beat - first_beat) + 4'd1;
    end
  end

  assign o_idle = !lookup_busy_r && !pick_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_alloc_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> o_free_count != '0);

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(pick_hit_r) && (pick_update_r == (pick_hit_r != '0))
      && (!pick_update_r || pick_hit_r[pick_leaf_r]));

  a_pick_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !pick_hit_r[issue_leaf]);

  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_used_r <= HELD_W'(unsigned'(SHARED)));

  a_issue_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> left_r[issue_leaf] != '0 && !page_blocked[issue_leaf]);

  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_count != '0 |-> held_r[i_free_leaf] + HELD_W'(pick_update_r && pick_leaf_r == i_free_leaf)
                            >= HELD_W'(push_count));

  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_count <= (BLOCK_W + 1)'(unsigned'(BLOCKS)));

  a_pick_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_reset)
      pick_valid_r && !pick_move |=> pick_valid_r && $stable(pick_page_r) && $stable(pick_block_r));
  // verilog_format: on
`endif

endmodule
