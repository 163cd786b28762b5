// =============================================================================
// mhj_merge_tree_feed.sv : leaf block lists and merge net input
// =============================================================================

module mhj_merge_tree_feed
  import mhj_pkg::*;
#(
    parameter  build_e BUILD      = BUILD_LARGE,
    localparam int     WAYS       = merge_ways(BUILD),
    localparam int     W          = num_lanes(BUILD),
    localparam int     LEAF_W     = $clog2(WAYS),
    localparam int     BLOCKS     = (BUILD == BUILD_SMALL) ? 64 : 256,
    localparam int     BLOCK_W    = $clog2(BLOCKS),
    localparam int     AXI_DW     = axi_data_w(BUILD),
    localparam int     BEAT_RECS  = AXI_DW / REC_W,
    localparam int     BLOCK_ROWS = 256 / (AXI_DW / 8),
    localparam int     POOL_ROW_W = $clog2(BLOCKS * BLOCK_ROWS),
    localparam int     ENTRY_BEAT = AXI_DW / (8 * RUN_ENTRY_BYTES),
    localparam int     FILL_W     = $clog2(6 + 1),
    localparam int     HELD_W     = 8
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_reset,
    input  logic                                        i_run,
    // leaf setup
    input  logic       [ENTRY_BEAT-1:0]                 i_init_valid,
    input  logic       [ENTRY_BEAT-1:0][    LEAF_W-1:0] i_init_leaf,
    input  run_entry_t [ENTRY_BEAT-1:0]                 i_init_entry,
    // block issued
    input  logic                                        i_issue_valid,
    input  logic       [    LEAF_W-1:0]                 i_issue_leaf,
    input  logic       [   BLOCK_W-1:0]                 i_issue_block,
    input  logic       [           3:0]                 i_issue_last_pos,
    input  logic       [           3:0]                 i_issue_beats,
    // beat written to the pool
    input  logic                                        i_write_valid,
    input  logic       [   BLOCK_W-1:0]                 i_write_block,
    input  logic       [           2:0]                 i_write_beat,
    input  sort_rec_t  [ BEAT_RECS-1:0]                 i_write_rec,
    input  logic       [    FILL_W-1:0]                 i_fill_count,
    // pool reads
    output logic                                        o_rd_en,
    output logic       [ BEAT_RECS-1:0]                 o_rd_slot_en,
    output logic       [ BEAT_RECS-1:0][POOL_ROW_W-1:0] o_rd_row,
    input  sort_rec_t  [ BEAT_RECS-1:0]                 i_rd_rec,
    // block events
    output logic       [           1:0]                 o_free_valid,
    output logic       [           1:0][   BLOCK_W-1:0] o_free_block,
    output logic       [    LEAF_W-1:0]                 o_free_leaf,
    output logic                                        o_key_valid,
    output logic       [    LEAF_W-1:0]                 o_key_leaf,
    output sort_rec_t                                   o_key_rec,
    // merge net leaves
    output logic       [      WAYS-1:0]                 o_leaf_valid,
    input  logic       [      WAYS-1:0]                 i_leaf_ready,
    input  logic       [      WAYS-1:0]                 i_leaf_room,
    output merge_rec_t [         W-1:0]                 o_leaf_rec,
    output logic                                        o_idle
);

  localparam int BEAT_LOG2 = $clog2(BEAT_RECS);
  localparam int BUF = 6;
  localparam int FILL_PAUSE = 3;
  localparam int INFLIGHT_MAX = 3;
  localparam int CNT_W = 3;
  localparam int AHEAD_W = 4;

  typedef logic [LEAF_W-1:0] leaf_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [HELD_W-1:0] held_t;

  // ===========================================================================
  // Block state
  // ===========================================================================

  block_t [BLOCKS-1:0]      next_r;
  logic   [BLOCKS-1:0][3:0] last_pos_r;
  logic   [BLOCKS-1:0]      filled_r;
  leaf_t  [BLOCKS-1:0]      owner_r;
  logic   [BLOCKS-1:0][3:0] expect_r;
  logic   [BLOCKS-1:0][3:0] arrived_r;

  logic                     complete;
  block_t                   complete_block;
  leaf_t                    complete_leaf;

  assign complete = i_write_valid && (arrived_r[i_write_block] + 4'd1 == expect_r[i_write_block]);
  assign complete_block = i_write_block;
  assign complete_leaf = owner_r[i_write_block];

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) begin
      last_pos_r[i_issue_block] <= i_issue_last_pos;
      owner_r[i_issue_block]    <= i_issue_leaf;
      expect_r[i_issue_block]   <= i_issue_beats;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      filled_r  <= '0;
      arrived_r <= '0;
    end else begin
      if (i_write_valid) arrived_r[i_write_block] <= arrived_r[i_write_block] + 4'd1;
      if (complete) filled_r[complete_block] <= 1'b1;
      if (i_issue_valid) begin
        filled_r[i_issue_block]  <= 1'b0;
        arrived_r[i_issue_block] <= '0;
      end
    end
  end

  // forecast key from the beat holding the last record of its block
  logic [BEAT_LOG2-1:0] key_slot;

  assign key_slot = BEAT_LOG2'(last_pos_r[i_write_block]);
  assign o_key_valid = i_write_valid
                       && (3'(last_pos_r[i_write_block] >> BEAT_LOG2) == i_write_beat);
  assign o_key_leaf = owner_r[i_write_block];
  assign o_key_rec = i_write_rec[key_slot];

  // ===========================================================================
  // Leaf state
  // ===========================================================================

  // Position, count and block list move when the net takes a beat, so a beat
  // still on its way can be dropped and read again later. A claim reads
  // ahead of the taken position by the records of the leaf's beats in flight.
  block_t [  WAYS-1:0]              head_r;
  block_t [  WAYS-1:0]              second_r;
  block_t [  WAYS-1:0]              tail_r;
  held_t  [  WAYS-1:0]              listed_r;
  logic   [  WAYS-1:0]              head_filled_r;
  logic   [  WAYS-1:0]              second_filled_r;
  logic   [  WAYS-1:0][        3:0] head_last_r;
  logic   [  WAYS-1:0][        3:0] pos_r;
  logic   [  WAYS-1:0][       31:0] left_r;
  logic   [  WAYS-1:0][AHEAD_W-1:0] ahead_r;
  logic   [  WAYS-1:0][       31:0] ahead_left_r;
  logic   [  WAYS-1:0][  CNT_W-1:0] inflight_r;

  // ===========================================================================
  // Leaf choice
  // ===========================================================================

  // A leaf's first beat in flight always finds a buffer place. Further beats
  // go only to a leaf the net is taking from, and leave one place free. A
  // leaf past its run end gets first beats only. The choice reads flops
  // alone: the leaf cells' registered room, never their ready, and the leaf
  // state, which every claim updates as it is made. The claim register and
  // the read data register count as buffer places.
  logic   [   BUF-1:0]              buf_valid_r;
  logic   [ CNT_W-1:0]              buf_count;
  logic                             rd_valid_r;
  logic                             s1_valid_r;
  logic   [ CNT_W-1:0]              buf_free;
  logic                             fill_pause;
  logic   [  WAYS-1:0]              can_feed;
  logic   [  WAYS-1:0]              short_of_room;
  logic   [  WAYS-1:0]              streaming;
  logic                             taken_r;
  logic   [LEAF_W-1:0]              taken_leaf_r;
  logic   [  WAYS-1:0][        2:0] need;
  logic   [  WAYS-1:0][        4:0] start;
  logic                             drop_valid;
  logic   [LEAF_W-1:0]              drop_leaf_r;

  always_comb begin
    buf_count = '0;
    for (int entry = 0; entry < BUF; entry++) buf_count = buf_count + CNT_W'(buf_valid_r[entry]);
  end

  assign buf_free   = CNT_W'(unsigned'(BUF)) - buf_count - CNT_W'(rd_valid_r) - CNT_W'(s1_valid_r);
  assign fill_pause = i_fill_count >= FILL_W'(unsigned'(FILL_PAUSE));

  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      logic       eligible;
      logic       room_ok;
      logic       data_ok;
      logic [4:0] finish;
      need[leaf] = (ahead_left_r[leaf] < unsigned'(W)) ? ahead_left_r[leaf][2:0] : 3'(unsigned'(W));
      start[leaf] = 5'(pos_r[leaf]) + 5'(ahead_r[leaf]);
      finish = start[leaf] + 5'(need[leaf]) - 5'd1;
      eligible = (inflight_r[leaf] == '0)
                 || (ahead_left_r[leaf] != '0 && streaming[leaf]
                     && inflight_r[leaf] < CNT_W'(unsigned'(INFLIGHT_MAX)));
      room_ok = (inflight_r[leaf] == '0) ? (buf_free != '0) : (buf_free >= CNT_W'(unsigned'(2)));
      data_ok = (ahead_left_r[leaf] == '0)
                || (!fill_pause && listed_r[leaf] != '0 && head_filled_r[leaf]
                    && (finish <= 5'(head_last_r[leaf]) || second_filled_r[leaf]));
      can_feed[leaf] = i_run && i_leaf_room[leaf] && eligible && room_ok && data_ok;
      short_of_room[leaf] = i_run && i_leaf_room[leaf] && eligible && !room_ok && data_ok;
    end
  end

  logic            claim;
  leaf_t           claim_leaf;
  logic [WAYS-1:0] claim_grant;

  mhj_rr_arb #(
      .N(WAYS)
  ) u_feed_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (can_feed),
      .i_advance  (claim),
      .o_grant    (claim_grant),
      .o_grant_idx(claim_leaf),
      .o_valid    (claim)
  );

  // ===========================================================================
  // Claim of the chosen leaf
  // ===========================================================================

  // The claimed leaf's fields are picked with the one-hot grant, an AND-OR a
  // field bit, because the grant index would drive every bit of a 64-way mux.
  logic         sentinel_beat;
  logic   [2:0] take;
  logic   [4:0] first_pos;
  block_t       claim_head;
  block_t       claim_second;

  always_comb begin
    first_pos     = '0;
    sentinel_beat = 1'b0;
    take          = '0;
    claim_head    = '0;
    claim_second  = '0;
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      first_pos     = first_pos | (start[leaf] & {5{claim_grant[leaf]}});
      sentinel_beat = sentinel_beat | (ahead_left_r[leaf] == '0 && claim_grant[leaf]);
      take          = take | (need[leaf] & {3{claim_grant[leaf]}});
      claim_head    = claim_head | (head_r[leaf] & {BLOCK_W{claim_grant[leaf]}});
      claim_second  = claim_second | (second_r[leaf] & {BLOCK_W{claim_grant[leaf]}});
    end
  end

  // The claim is registered with the blocks it reads, so the pool read of the
  // next cycle starts from flops. The blocks stay in the leaf's list until
  // the claimed records are committed, which is after the read.
  leaf_t        rd_leaf_r;
  block_t       rd_head_r;
  block_t       rd_second_r;
  logic   [4:0] rd_pos_r;
  logic   [2:0] rd_take_r;
  logic         rd_sentinel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) rd_valid_r <= 1'b0;
    else rd_valid_r <= claim;
  end

  always_ff @(posedge i_clk) begin
    if (claim) begin
      rd_leaf_r     <= claim_leaf;
      rd_head_r     <= claim_head;
      rd_second_r   <= claim_second;
      rd_pos_r      <= first_pos;
      rd_take_r     <= take;
      rd_sentinel_r <= sentinel_beat;
    end
  end

  // ===========================================================================
  // Pool read
  // ===========================================================================

  // one row a record slot, from the head block or past its end from the second
  always_comb begin
    o_rd_slot_en = '0;
    o_rd_row     = '0;
    for (int slot = 0; slot < BEAT_RECS; slot++) begin
      logic   [BEAT_LOG2:0] lane;
      logic   [        4:0] place;
      block_t               block;
      lane  = (BEAT_LOG2 + 1)'(unsigned'(slot) - 32'(rd_pos_r)) & (BEAT_LOG2 + 1)'(unsigned'(BEAT_RECS - 1));
      place = rd_pos_r + 5'(unsigned'(lane));
      block = place[4] ? rd_second_r : rd_head_r;
      if (32'(lane) < 32'(rd_take_r)) begin
        o_rd_slot_en[slot] = 1'b1;
        o_rd_row[slot] = (POOL_ROW_W'(block) << $clog2(BLOCK_ROWS)) +
            POOL_ROW_W'(place[3:0] >> BEAT_LOG2);
      end
    end
  end

  assign o_rd_en = rd_valid_r && !rd_sentinel_r;

  // ===========================================================================
  // Commit of a beat the net took
  // ===========================================================================

  // The take is registered, so the commit works from flops only.
  logic         commit_r;
  leaf_t        commit_leaf_r;
  logic   [2:0] commit_take_r;
  logic         commit;
  block_t       commit_head;
  block_t       commit_second;
  logic   [3:0] commit_pos;
  logic   [4:0] commit_avail;
  logic         pop_one;
  logic         pop_two;
  logic   [3:0] pos_after;

  assign commit = commit_r && commit_take_r != '0;

  always_comb begin
    commit_head   = head_r[commit_leaf_r];
    commit_second = second_r[commit_leaf_r];
    commit_pos    = pos_r[commit_leaf_r];
    commit_avail  = 5'(head_last_r[commit_leaf_r]) - 5'(commit_pos) + 5'd1;
    pop_one       = 1'b0;
    pop_two       = 1'b0;
    pos_after     = commit_pos + 4'(commit_take_r);
    if (commit) begin
      if (5'(commit_take_r) == commit_avail) begin
        pop_one   = 1'b1;
        pos_after = '0;
      end else if (5'(commit_take_r) > commit_avail) begin
        pop_one   = 1'b1;
        pos_after = 4'(5'(commit_take_r) - commit_avail);
        pop_two   = (5'(commit_take_r) - commit_avail) == 5'(last_pos_r[commit_second]) + 5'd1;
      end
    end
  end

  assign o_free_leaf     = commit_leaf_r;
  assign o_free_valid[0] = pop_one;
  assign o_free_block[0] = commit_head;
  assign o_free_valid[1] = pop_two;
  assign o_free_block[1] = commit_second;

  // ===========================================================================
  // Leaf state update
  // ===========================================================================

  logic  tail_append;
  logic  issue_pops;
  held_t issue_listed;

  assign tail_append = i_issue_valid && listed_r[i_issue_leaf] != '0;
  assign issue_pops = commit_leaf_r == i_issue_leaf;
  assign issue_listed = listed_r[i_issue_leaf]
                        - (issue_pops ? HELD_W'(pop_one) + HELD_W'(pop_two) : '0);

  function automatic block_t next_of(block_t block);
    return (tail_append && tail_r[i_issue_leaf] == block) ? i_issue_block : next_r[block];
  endfunction

  function automatic logic filled_of(block_t block);
    return filled_r[block] || (complete && complete_block == block);
  endfunction

  // The tail of an empty list is stale and may sit in another leaf's list.
  always_ff @(posedge i_clk) begin
    if (tail_append) begin
      next_r[tail_r[i_issue_leaf]] <= i_issue_block;
    end
  end

  // a dropped leaf reads again from its taken position
  logic [31:0] drop_left;

  assign drop_left = left_r[drop_leaf_r]
                     - ((commit && commit_leaf_r == drop_leaf_r) ? 32'(commit_take_r) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      listed_r        <= '0;
      left_r          <= '0;
      ahead_r         <= '0;
      ahead_left_r    <= '0;
      head_filled_r   <= '0;
      second_filled_r <= '0;
      pos_r           <= '0;
    end else begin
      for (int entry = 0; entry < ENTRY_BEAT; entry++) begin
        if (i_init_valid[entry]) begin
          left_r[i_init_leaf[entry]]       <= i_init_entry[entry].count;
          ahead_left_r[i_init_leaf[entry]] <= i_init_entry[entry].count;
          pos_r[i_init_leaf[entry]]        <= i_init_entry[entry].offset[7:4];
        end
      end

      for (int leaf = 0; leaf < WAYS; leaf++) begin
        if (drop_valid && drop_leaf_r == leaf_t'(leaf)) begin
          ahead_r[leaf] <= '0;
        end else begin
          ahead_r[leaf] <= ahead_r[leaf]
              + (claim_grant[leaf] ? AHEAD_W'(need[leaf]) : '0)
              - ((commit && commit_leaf_r == leaf_t'(leaf)) ? AHEAD_W'(commit_take_r) : '0);
        end
      end

      for (int leaf = 0; leaf < WAYS; leaf++) begin
        if (claim_grant[leaf]) ahead_left_r[leaf] <= ahead_left_r[leaf] - 32'(need[leaf]);
      end
      if (drop_valid) ahead_left_r[drop_leaf_r] <= drop_left;

      // commit first, then the append sees the shortened list
      if (commit) begin
        left_r[commit_leaf_r] <= left_r[commit_leaf_r] - 32'(commit_take_r);
        pos_r[commit_leaf_r]  <= pos_after;
        if (pop_two) begin
          listed_r[commit_leaf_r]        <= listed_r[commit_leaf_r] - HELD_W'(unsigned'(2));
          head_filled_r[commit_leaf_r]   <= 1'b0;
          second_filled_r[commit_leaf_r] <= 1'b0;
        end else if (pop_one) begin
          listed_r[commit_leaf_r] <= listed_r[commit_leaf_r] - HELD_W'(unsigned'(1));
          head_r[commit_leaf_r] <= commit_second;
          head_last_r[commit_leaf_r] <= last_pos_r[commit_second];
          head_filled_r[commit_leaf_r] <= (listed_r[commit_leaf_r] >= HELD_W'(unsigned'(2)))
                                          && filled_of(
              commit_second
          );
          second_r[commit_leaf_r] <= next_of(commit_second);
          second_filled_r[commit_leaf_r] <= (listed_r[commit_leaf_r] >= HELD_W'(unsigned'(3)))
                                            && filled_of(
              next_of(commit_second)
          );
        end
      end

      if (i_issue_valid) begin
        tail_r[i_issue_leaf]   <= i_issue_block;
        listed_r[i_issue_leaf] <= issue_listed + HELD_W'(unsigned'(1));
        if (issue_listed == '0) begin
          head_r[i_issue_leaf]        <= i_issue_block;
          head_last_r[i_issue_leaf]   <= i_issue_last_pos;
          head_filled_r[i_issue_leaf] <= 1'b0;
        end else if (issue_listed == HELD_W'(unsigned'(1))) begin
          second_r[i_issue_leaf]        <= i_issue_block;
          second_filled_r[i_issue_leaf] <= 1'b0;
        end
      end

      // A block finished after the commit moved it up still marks its place.
      if (complete) begin
        for (int leaf = 0; leaf < WAYS; leaf++) begin
          if (leaf_t'(leaf) == complete_leaf) begin
            if (commit_leaf_r == complete_leaf && (pop_one || pop_two)) begin
              // handled by filled_of in the commit
            end else begin
              if (listed_r[leaf] != '0 && head_r[leaf] == complete_block)
                head_filled_r[leaf] <= 1'b1;
              if (listed_r[leaf] >= HELD_W'(unsigned'(2)) && second_r[leaf] == complete_block) begin
                second_filled_r[leaf] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read stage and leaf buffer
  // ===========================================================================

  logic               s1_sentinel_r;
  leaf_t              s1_leaf_r;
  logic       [  2:0] s1_take_r;
  logic       [  3:0] s1_pos_r;
  merge_rec_t [W-1:0] s1_rec;
  logic               s1_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) s1_valid_r <= 1'b0;
    else s1_valid_r <= rd_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      s1_sentinel_r <= rd_sentinel_r;
      s1_leaf_r     <= rd_leaf_r;
      s1_take_r     <= rd_take_r;
      s1_pos_r      <= rd_pos_r[3:0];
    end
  end

  always_comb begin
    for (int lane = 0; lane < W; lane++) begin
      logic [BEAT_LOG2-1:0] slot;
      slot = BEAT_LOG2'(32'(s1_pos_r) + unsigned'(lane));
      if (!s1_sentinel_r && 3'(unsigned'(lane)) < s1_take_r) begin
        s1_rec[lane] = '{sentinel: 1'b0, rec: i_rd_rec[slot]};
      end else begin
        s1_rec[lane] = MERGE_SENTINEL;
      end
    end
  end

  // Entry 0 is the oldest. The oldest entry whose leaf is ready leaves, and
  // the read data goes straight to its leaf when no buffered beat leaves. A
  // leaf's older beat is never passed, because a ready leaf's buffered beat
  // would have left first. The bypass keeps the loop from choice to leaf
  // cell as long as it was with the pool read in the choice cycle.
  leaf_t      [BUF-1:0]        buf_leaf_r;
  logic       [BUF-1:0][  2:0] buf_take_r;
  merge_rec_t [BUF-1:0][W-1:0] buf_rec_r;
  logic                        out_valid;
  logic       [    2:0]        out_entry;
  logic                        s1_take;
  logic                        out_take;
  leaf_t                       out_leaf;
  logic       [    2:0]        out_count;

  always_comb begin
    out_valid = 1'b0;
    out_entry = '0;
    for (int entry = BUF - 1; entry >= 0; entry--) begin
      if (buf_valid_r[entry] && i_leaf_ready[buf_leaf_r[entry]]) begin
        out_valid = 1'b1;
        out_entry = 3'(unsigned'(entry));
      end
    end
  end

  assign s1_take    = !out_valid && s1_valid_r && i_leaf_ready[s1_leaf_r];
  assign out_take   = out_valid || s1_take;
  assign out_leaf   = out_valid ? buf_leaf_r[out_entry] : s1_leaf_r;
  assign out_count  = out_valid ? buf_take_r[out_entry] : (s1_sentinel_r ? 3'd0 : s1_take_r);
  assign o_leaf_rec = out_valid ? buf_rec_r[out_entry] : s1_rec;

  always_comb begin
    o_leaf_valid = '0;
    if (out_take) o_leaf_valid[out_leaf] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) commit_r <= 1'b0;
    else commit_r <= out_take;
  end

  always_ff @(posedge i_clk) begin
    if (out_take) begin
      commit_leaf_r <= out_leaf;
      commit_take_r <= out_count;
    end
  end

  // Beats of a leaf whose net input stays full would hold buffer places the
  // streaming leaf needs. When a leaf waits only for room, the leaf of the oldest
  // blocked entry is picked, and a cycle later all its beats are dropped if
  // it is still blocked. A blocked leaf has no room, so it is claimed neither
  // in the drop cycle nor in the cycle before, and the claim register never
  // holds one of its beats. The read data register can.
  logic            victim_valid;
  leaf_t           victim_leaf;
  logic            drop_pending_r;
  logic  [BUF-1:0] drop_mask;

  always_comb begin
    victim_valid = 1'b0;
    victim_leaf  = '0;
    for (int entry = BUF - 1; entry >= 0; entry--) begin
      if (buf_valid_r[entry] && !i_leaf_ready[buf_leaf_r[entry]]) begin
        victim_valid = 1'b1;
        victim_leaf  = buf_leaf_r[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) drop_pending_r <= 1'b0;
    else drop_pending_r <= victim_valid && (|short_of_room) && !drop_valid;
  end

  always_ff @(posedge i_clk) begin
    if (victim_valid) drop_leaf_r <= victim_leaf;
  end

  assign drop_valid = drop_pending_r && !i_leaf_ready[drop_leaf_r];
  assign s1_drop    = drop_valid && s1_leaf_r == drop_leaf_r;

  always_comb begin
    for (int entry = 0; entry < BUF; entry++) begin
      drop_mask[entry] = drop_valid && buf_leaf_r[entry] == drop_leaf_r;
    end
  end

  // compaction, then the read stage joins at the end
  logic       [BUF-1:0]        keep;
  logic       [BUF-1:0]        valid_nxt;
  leaf_t      [BUF-1:0]        leaf_nxt;
  logic       [BUF-1:0][  2:0] take_nxt;
  merge_rec_t [BUF-1:0][W-1:0] rec_nxt;

  always_comb begin
    logic [2:0] fill;
    keep = buf_valid_r & ~drop_mask;
    if (out_valid) keep[out_entry] = 1'b0;
    valid_nxt = '0;
    leaf_nxt  = buf_leaf_r;
    take_nxt  = buf_take_r;
    rec_nxt   = buf_rec_r;
    fill      = '0;
    for (int entry = 0; entry < BUF; entry++) begin
      if (keep[entry]) begin
        valid_nxt[fill] = 1'b1;
        leaf_nxt[fill]  = buf_leaf_r[entry];
        take_nxt[fill]  = buf_take_r[entry];
        rec_nxt[fill]   = buf_rec_r[entry];
        fill            = fill + 3'd1;
      end
    end
    if (s1_valid_r && !s1_drop && !s1_take) begin
      valid_nxt[fill] = 1'b1;
      leaf_nxt[fill]  = s1_leaf_r;
      take_nxt[fill]  = s1_sentinel_r ? 3'd0 : s1_take_r;
      rec_nxt[fill]   = s1_rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) buf_valid_r <= '0;
    else buf_valid_r <= valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    buf_leaf_r <= leaf_nxt;
    buf_take_r <= take_nxt;
    buf_rec_r  <= rec_nxt;
  end

  // leaf the net took from this cycle or the last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) taken_r <= 1'b0;
    else taken_r <= out_take;
  end

  always_ff @(posedge i_clk) begin
    if (out_take) taken_leaf_r <= out_leaf;
  end

  // The oldest entry whose leaf has room stands in for this cycle's take.
  logic       room_valid;
  logic [2:0] room_entry;

  always_comb begin
    room_valid = 1'b0;
    room_entry = '0;
    for (int entry = BUF - 1; entry >= 0; entry--) begin
      if (buf_valid_r[entry] && i_leaf_room[buf_leaf_r[entry]]) begin
        room_valid = 1'b1;
        room_entry = 3'(unsigned'(entry));
      end
    end
  end

  // Read data whose leaf has room stands in as well, because it may go
  // straight to the leaf without a buffer place.
  always_comb begin
    streaming = '0;
    if (taken_r) streaming[taken_leaf_r] = 1'b1;
    if (room_valid) streaming[buf_leaf_r[room_entry]] = 1'b1;
    if (s1_valid_r && i_leaf_room[s1_leaf_r]) streaming[s1_leaf_r] = 1'b1;
  end

  // beats of a leaf between claim and net
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      inflight_r <= '0;
    end else begin
      for (int leaf = 0; leaf < WAYS; leaf++) begin
        if (drop_valid && drop_leaf_r == leaf_t'(leaf)) begin
          inflight_r[leaf] <= '0;
        end else begin
          inflight_r[leaf] <= inflight_r[leaf]
                              + CNT_W'(claim_grant[leaf])
                              - CNT_W'(out_take && out_leaf == leaf_t'(leaf));
        end
      end
    end
  end

  assign o_idle = !rd_valid_r && !s1_valid_r && buf_valid_r == '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Blocks held as the fetch and the commits see them, and the last record
  // each leaf handed to the net. Records of a run are unique and sorted, so
  // a record handed twice shows up as one that does not increase.
  logic      [BLOCKS-1:0] held_blocks_r;
  sort_rec_t [  WAYS-1:0] handed_rec_r;
  logic      [  WAYS-1:0] handed_any_r;
  logic      [  WAYS-1:0] handed_end_r;
  logic                   read_owned;
  logic                   handout_ok;
  merge_rec_t [W-1:0]     out_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      held_blocks_r <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (o_free_valid[port]) held_blocks_r[o_free_block[port]] <= 1'b0;
      end
      if (i_issue_valid) held_blocks_r[i_issue_block] <= 1'b1;
    end
  end

  always_comb begin
    read_owned = 1'b1;
    for (int slot = 0; slot < BEAT_RECS; slot++) begin
      block_t block;
      block = block_t'(o_rd_row[slot] >> $clog2(BLOCK_ROWS));
      if (o_rd_slot_en[slot] && !(held_blocks_r[block] && owner_r[block] == rd_leaf_r
                                  && filled_r[block])) begin
        read_owned = 1'b0;
      end
    end
  end

  assign out_beat = o_leaf_rec;

  always_comb begin
    logic      seen_any;
    logic      seen_end;
    sort_rec_t last;
    handout_ok = 1'b1;
    seen_any   = handed_any_r[out_leaf];
    seen_end   = handed_end_r[out_leaf];
    last       = handed_rec_r[out_leaf];
    for (int lane = 0; lane < W; lane++) begin
      if (out_beat[lane].sentinel) begin
        seen_end = 1'b1;
      end else begin
        if (seen_end || (seen_any && out_beat[lane].rec <= last)) handout_ok = 1'b0;
        seen_any = 1'b1;
        last     = out_beat[lane].rec;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      handed_any_r <= '0;
      handed_end_r <= '0;
    end else if (out_take) begin
      for (int lane = 0; lane < W; lane++) begin
        if (out_beat[lane].sentinel) begin
          handed_end_r[out_leaf] <= 1'b1;
        end else begin
          handed_any_r[out_leaf] <= 1'b1;
          handed_rec_r[out_leaf] <= out_beat[lane].rec;
        end
      end
    end
  end

  // verilog_format: off
  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> read_owned);

  a_handout_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_take |-> handout_ok);

  a_drop_not_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_valid |-> !(rd_valid_r && rd_leaf_r == drop_leaf_r));

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim |-> buf_free != '0);

  a_claim_head_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim && !sentinel_beat |-> head_filled_r[claim_leaf] && filled_r[head_r[claim_leaf]]);

  a_claim_second_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim && !sentinel_beat && first_pos + 5'(take) > 5'(head_last_r[claim_leaf]) + 5'd1
      |-> filled_r[second_r[claim_leaf]] && head_last_r[claim_leaf] == 4'hF);

  a_claim_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim |-> 6'(first_pos) + 6'(take) <= 6'd32
                && ahead_r[claim_leaf] <= AHEAD_W'(unsigned'(W * INFLIGHT_MAX)));

  a_commit_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> ahead_r[commit_leaf_r] >= AHEAD_W'(commit_take_r));

  a_drop_not_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_valid |-> !(claim && claim_leaf == drop_leaf_r)
                     && !(out_take && out_leaf == drop_leaf_r));

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> arrived_r[i_write_block] < expect_r[i_write_block]);

  a_room_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run |-> (i_leaf_room & ~i_leaf_ready) == '0);

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim |-> inflight_r[claim_leaf] < CNT_W'(unsigned'(BUF + 1)));
  // verilog_format: on
`endif

endmodule
