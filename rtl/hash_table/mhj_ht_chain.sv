// =============================================================================
// mhj_ht_chain.sv : overflow chain walks and chain log scan
// =============================================================================

module mhj_ht_chain
  import mhj_ht_chain_pkg::*;
  import mhj_pkg::slot_set;
#(
    parameter  mhj_pkg::build_e BUILD   = mhj_pkg::BUILD_LARGE,
    localparam int              SLOTS   = mhj_pkg::num_slots(BUILD),
    localparam int              AXI_DW  = mhj_pkg::axi_data_w(BUILD),
    localparam int              ENTRIES = chain_entries(BUILD)
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // walks from the banks
    input  logic                                             i_walk_valid,
    output logic                                             o_walk_ready,
    input  mhj_ht_pkg::chain_walk_t                          i_walk,
    output logic                    [             SLOTS-1:0] o_walk_accept,
    // results
    output logic                                             o_res_valid,
    input  logic                                             i_res_ready,
    output mhj_ht_pkg::result_t                              o_res,
    // chain log and outer scan
    input  logic                    [             SLOTS-1:0] i_log_acked,
    input  mhj_pkg::page_idx_t                               i_log_first_page [SLOTS],
    input  logic                    [                  31:0] i_log_nodes      [SLOTS],
    input  logic                    [             SLOTS-1:0] i_scan_start,
    output logic                    [             SLOTS-1:0] o_scan_done,
    output logic                    [             SLOTS-1:0] o_busy,
    // slots
    input  mhj_pkg::slot_state_t                             i_slot_state     [SLOTS],
    input  mhj_pkg::slot_job_t                               i_slot_job       [SLOTS],
    input  logic                    [             SLOTS-1:0] i_slot_clear,
    input  logic                    [             SLOTS-1:0] i_out_room,
    input  mhj_pkg::page_t                                   i_scratch_base,
    // read client RD_CHAIN
    output logic                                             o_rd_req_valid,
    input  logic                                             i_rd_req_ready,
    output mhj_pkg::mem_req_t                                o_rd_req,
    input  logic                                             i_rd_valid,
    input  logic                    [            AXI_DW-1:0] i_rd_data,
    input  logic                                             i_rd_err,
    input  logic                                             i_rd_last,
    input  logic                    [                  15:0] i_rd_user,
    input  logic                    [mhj_pkg::RD_BEAT_W-1:0] i_rd_beat,
    // write client WR_MATCH
    output logic                                             o_wr_req_valid,
    input  logic                                             i_wr_req_ready,
    output mhj_pkg::mem_req_t                                o_wr_req,
    output logic                                             o_wr_data_valid,
    input  logic                                             i_wr_data_ready,
    output logic                    [            AXI_DW-1:0] o_wr_data,
    output logic                    [          AXI_DW/8-1:0] o_wr_strb,
    input  logic                                             i_wr_resp_valid,
    input  logic                                             i_wr_resp_err,
    input  logic                    [                  15:0] i_wr_resp_user,
    // next page lookups
    output logic                                             o_next_valid,
    output mhj_pkg::page_idx_t                               o_next_page,
    input  logic                                             i_next_ready,
    input  logic                                             i_next_resp_valid,
    input  mhj_pkg::page_idx_t                               i_next_resp_page
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int BEATS = mhj_pkg::NODE_BYTES / (AXI_DW / 8);
  localparam int BEAT_W = $clog2(BEATS);
  localparam int GROUPS = ENTRIES / SCAN_BURST_NODES;
  localparam int BURST_BIT = ENTRY_W + GEN_W;
  localparam int SCAN_GROUPS = scan_entries(BUILD) / SCAN_BURST_NODES;
  localparam int SCAN_GROUP_W = $clog2(SCAN_GROUPS + 2);

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [SCAN_BURST_W-1:0] member_t;
  typedef logic [$clog2(SCAN_SIZES)-1:0] size_t;

  function automatic logic [mhj_pkg::MEM_LEN_W-1:0] burst_len(burst_nodes_t nodes);
    return mhj_pkg::MEM_LEN_W'({nodes - 1'b1, {BEAT_W{1'b1}}});
  endfunction

  typedef enum logic [1:0] {
    E_FREE   = 2'd0,
    E_WAIT   = 2'd1,
    E_ISSUED = 2'd2,
    E_DONE   = 2'd3
  } entry_state_e;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  entry_state_e                     state_r      [ENTRIES];
  slot_idx_t                        slot_r       [ENTRIES];
  mhj_pkg::epoch_t                  epoch_r      [ENTRIES];
  mhj_pkg::node_ptr_t               ptr_r        [ENTRIES];
  gen_t                             gen_r        [ENTRIES];
  beat_t                            beats_r      [ENTRIES];
  logic               [ENTRIES-1:0] matched_r;
  logic               [ENTRIES-1:0] scan_r;
  logic               [ENTRIES-1:0] killed_r;
  logic               [ENTRIES-1:0] err_r;
  logic               [ENTRIES-1:0] entry_live;
  logic               [ENTRIES-1:0] parked_r;
  logic               [ENTRIES-1:0] room_park_r;
  logic               [ENTRIES-1:0] waking_r;
  gen_t                             burst_gen_r  [ENTRIES];
  burst_nodes_t                     burst_nodes_r[ENTRIES];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_live[entry] = mhj_pkg::beat_live(i_slot_state[slot_r[entry]], epoch_r[entry]) &&
          !i_slot_clear[slot_r[entry]];
    end
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================

  logic                                  alloc_avail_r;
  entry_t                                alloc_idx_r;
  logic                                  scan_turn_r;
  logic                                  scan_alloc_req;
  mhj_pkg::node_ptr_t                    scan_alloc_ptr;
  burst_nodes_t                          scan_alloc_nodes;
  mhj_pkg::job_tag_t                     scan_alloc_tag;
  logic                                  scan_alloc_grant;
  logic                                  walk_take;
  logic                                  walk_live;
  logic                                  walk_keep;
  logic               [     ENTRIES-1:0] group_take;
  logic               [     ENTRIES-1:0] free_vec;
  logic                                  free_any;
  entry_t                                free_idx;
  logic               [  SCAN_SIZES-1:0] span_free;
  entry_t                                span_base        [SCAN_SIZES];
  logic               [  SCAN_SIZES-1:0] span_avail_r;
  entry_t                                span_base_r      [SCAN_SIZES];
  gen_t                                  scan_gen_r;
  logic               [SCAN_GROUP_W-1:0] scan_held;
  logic                                  scan_room_r;
  logic                                  scan_ask;
  logic                                  scan_fit;
  size_t                                 scan_size;
  entry_t                                scan_base;
  burst_nodes_t                          scan_grant_nodes;
  logic               [       SLOTS-1:0] walk_fits;
  logic               [       SLOTS-1:0] scan_fits        [SCAN_SIZES];

  function automatic logic slot_flag(logic [SLOTS-1:0] flags, mhj_pkg::slot_t slot);
    logic result;
    result = 1'b0;
    for (int index = 0; index < SLOTS; index++) begin
      if (slot == mhj_pkg::slot_t'(index)) result = flags[index];
    end
    return result;
  endfunction

  assign walk_live = slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, i_walk.tag);

  // Burst size: the largest of 8, 4, 2 and 1 nodes that the slot may take,
  // that a free aligned group of entries holds and to which the burst's
  // place in the log is aligned.
  logic [SCAN_SIZES-1:0] size_ok;

  always_comb begin
    scan_fit  = 1'b0;
    scan_size = '0;
    for (int size = 0; size < SCAN_SIZES; size++) begin
      size_ok[size] = (scan_alloc_ptr & mhj_pkg::node_ptr_t'((1 << size) - 1)) == '0 &&
          span_avail_r[size] && slot_flag(scan_fits[size], scan_alloc_tag.slot);
      if (size_ok[size]) begin
        scan_fit  = 1'b1;
        scan_size = size_t'(size);
      end
    end
    scan_base = span_base_r[scan_size];
    scan_grant_nodes = (int'(scan_alloc_nodes) < (1 << scan_size)) ? scan_alloc_nodes :
        burst_nodes_t'(1 << scan_size);
  end

  assign scan_ask = scan_alloc_req && scan_fit && slot_flag(i_out_room, scan_alloc_tag.slot);

  // Semi and anti walks are only needed when the bucket gave no match.
  // Walks wait for the scan's turn only while it may take a group.
  assign o_walk_ready = i_rst_n && alloc_avail_r && slot_flag(
      walk_fits, i_walk.tag.slot
  ) && !(scan_ask && scan_room_r && scan_turn_r);
  assign walk_take = i_walk_valid && o_walk_ready;
  assign walk_keep = walk_take && walk_live &&
      !(i_walk.matched && i_walk.join_type inside {mhj_pkg::JT_SEMI, mhj_pkg::JT_ANTI});
  assign scan_alloc_grant = scan_ask && scan_room_r && !walk_take;

  // A burst takes the first entries of its group, one a node.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      group_take[entry] = scan_alloc_grant && entry >= int'(scan_base) &&
          entry < int'(scan_base) + int'(scan_grant_nodes);
      free_vec[entry] = (state_r[entry] == E_FREE) &&
          !(walk_keep && alloc_idx_r == entry_t'(entry)) && !group_take[entry];
    end
    free_any = |free_vec;
    free_idx = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (free_vec[entry]) free_idx = entry_t'(entry);
    end
  end

  // Walks take the lowest free entry and the scan the highest free aligned
  // group of its size. Groups of two, four and eight entries are formed
  // from the free groups of half their size.
  logic [ENTRIES-1:0] free_span[SCAN_SIZES];

  always_comb begin
    free_span[0] = free_vec;
    for (int size = 1; size < SCAN_SIZES; size++) begin
      free_span[size] = '0;
      for (int group = 0; group < (ENTRIES >> size); group++) begin
        free_span[size][group] = free_span[size-1][2*group] && free_span[size-1][2*group+1];
      end
    end
    for (int size = 0; size < SCAN_SIZES; size++) begin
      span_free[size] = 1'b0;
      span_base[size] = '0;
      for (int group = 0; group < (ENTRIES >> size); group++) begin
        if (free_span[size][group]) begin
          span_free[size] = 1'b1;
          span_base[size] = entry_t'(group << size);
        end
      end
    end
  end

  // A group of eight counts against the scan until the last of its scan
  // nodes is processed.
  always_comb begin
    scan_held = '0;
    for (int group = 0; group < GROUPS; group++) begin
      logic held;
      held = 1'b0;
      for (int member = 0; member < SCAN_BURST_NODES; member++) begin
        if (scan_r[group*SCAN_BURST_NODES+member] &&
            state_r[group*SCAN_BURST_NODES+member] != E_FREE)
          held = 1'b1;
      end
      scan_held = scan_held + SCAN_GROUP_W'(held);
    end
  end

  // Every entry is free after reset, so entry 0 is offered in the first cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_avail_r <= 1'b1;
      alloc_idx_r   <= '0;
      span_avail_r  <= '1;
      for (int size = 0; size < SCAN_SIZES; size++) begin
        span_base_r[size] <= entry_t'(ENTRIES - (1 << size));
      end
      scan_room_r <= 1'b1;
      scan_turn_r <= 1'b0;
      scan_gen_r  <= '0;
    end else begin
      alloc_avail_r <= free_any;
      alloc_idx_r   <= free_idx;
      span_avail_r  <= span_free;
      span_base_r   <= span_base;
      scan_room_r   <= int'(scan_held) + int'(scan_alloc_grant) < SCAN_GROUPS;
      if (walk_take) scan_turn_r <= 1'b1;
      else if (scan_alloc_grant) scan_turn_r <= 1'b0;
      if (scan_alloc_grant) scan_gen_r <= scan_gen_r + 1'b1;
    end
  end

  // A burst's generation is kept by every entry of it and its size by its
  // first entry.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (group_take[entry]) begin
        burst_gen_r[entry]   <= scan_gen_r;
        burst_nodes_r[entry] <= scan_grant_nodes;
      end
    end
  end

  // ===========================================================================
  // Issue pick and read request
  // ===========================================================================

  logic              [ENTRIES-1:0] eligible;
  logic              [ENTRIES-1:0] arb_grant;
  entry_t                          arb_idx;
  logic                            arb_valid;
  logic                            pick_valid_r;
  entry_t                          pick_idx_r;
  logic                            pick_take;
  logic                            pick_move;
  logic                            req_valid_r;
  entry_t                          req_entry_r;
  mhj_pkg::mem_req_t               req_r;
  logic                            req_live;
  logic                            req_fire;
  logic                            req_drop;
  logic                            req_offered_r;

  // A walk parked for match byte room is read again once its slot's queue
  // has room, one parked walk of a slot at a time, so that the room a write
  // response frees costs one node read and not one for every parked walk.
  // Nodes parked for output room are all read again once the room is back.
  logic              [  SLOTS-1:0] byte_room;
  logic              [  SLOTS-1:0] byte_room_r;
  logic              [  SLOTS-1:0] out_room_r;
  logic              [  SLOTS-1:0] waking_slot;
  logic              [ENTRIES-1:0] wake_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      byte_room_r <= '0;
      out_room_r  <= '0;
    end else begin
      byte_room_r <= byte_room;
      out_room_r  <= i_out_room;
    end
  end

  always_comb begin
    waking_slot = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (waking_r[entry]) waking_slot[slot_r[entry]] = 1'b1;
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      wake_ok[entry] = room_park_r[entry] ? out_room_r[slot_r[entry]] :
          byte_room_r[slot_r[entry]] && !waking_slot[slot_r[entry]];
      eligible[entry] = (state_r[entry] == E_WAIT) && i_log_acked[slot_r[entry]] &&
          !killed_r[entry] && (!parked_r[entry] || wake_ok[entry]);
    end
  end

  mhj_rr_arb #(
      .N(ENTRIES)
  ) u_issue_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_advance  (pick_take),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx),
      .o_valid    (arb_valid)
  );

  // A request the port has seen stays offered until taken, even after a
  // kill, because the port's handshake does not allow it to be withdrawn.
  // The port then drops the dead tag's data, and the entry is freed.
  assign req_live = slot_set#(SLOTS)::tag_live(
      i_slot_state, i_slot_clear, req_r.tag
  ) && !killed_r[req_entry_r];
  assign o_rd_req_valid = req_valid_r && (req_live || req_offered_r);
  assign o_rd_req = req_r;
  assign req_fire = o_rd_req_valid && i_rd_req_ready;
  assign req_drop = req_valid_r && !req_live && !req_offered_r;
  assign pick_move = pick_valid_r && (!req_valid_r || req_fire || req_drop);
  assign pick_take = arb_valid && (!pick_valid_r || pick_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r  <= 1'b0;
      pick_idx_r    <= '0;
      req_valid_r   <= 1'b0;
      req_offered_r <= 1'b0;
    end else begin
      req_offered_r <= o_rd_req_valid && !i_rd_req_ready;
      if (pick_take) begin
        pick_valid_r <= 1'b1;
        pick_idx_r   <= arb_idx;
      end else if (pick_move) begin
        pick_valid_r <= 1'b0;
      end
      if (pick_move) req_valid_r <= 1'b1;
      else if (req_fire || req_drop) req_valid_r <= 1'b0;
    end
  end

  // A scan entry waiting for issue leads its burst, and its request reads
  // the whole burst. A parked scan node is read again alone.
  logic pick_burst;

  assign pick_burst = scan_r[pick_idx_r] && !parked_r[pick_idx_r];

  always_ff @(posedge i_clk) begin
    if (pick_move) begin
      req_entry_r <= pick_idx_r;
      req_r.addr <= mhj_pkg::node_addr(i_scratch_base, ptr_r[pick_idx_r]);
      req_r.len <= pick_burst ? burst_len(
          burst_nodes_r[pick_idx_r]
      ) : mhj_pkg::MEM_LEN_W'(BEATS - 1);
      req_r.tag.slot <= mhj_pkg::slot_t'(slot_r[pick_idx_r]);
      req_r.tag.epoch <= epoch_r[pick_idx_r];
      req_r.ctx <= i_slot_job[slot_r[pick_idx_r]].ctx;
      req_r.host <= 1'b0;
      req_r.scratch <= 1'b1;
      req_r.user <= pick_burst ? mhj_pkg::MEM_USER_W'({
        1'b1, burst_gen_r[pick_idx_r], pick_idx_r
      }) : mhj_pkg::MEM_USER_W'({
        1'b0, gen_r[pick_idx_r], pick_idx_r
      });
      req_r.above_floor <= 1'b0;
    end
  end

  // ===========================================================================
  // Read beats
  // ===========================================================================

  entry_t  beat_entry;
  gen_t    beat_gen;
  logic    beat_burst;
  entry_t  beat_lead;
  member_t beat_member;
  logic    beat_gen_ok;
  logic    beat_ok;
  logic    beat_last;

  // A burst beat goes to the entry of its node. The burst's first entry is
  // aligned to its size, so the node's place in the burst is ORed into it.
  assign beat_burst = i_rd_user[BURST_BIT];
  assign beat_lead = i_rd_user[ENTRY_W-1:0];
  assign beat_member = i_rd_beat[BEAT_W+:SCAN_BURST_W];
  assign beat_entry = beat_burst ? beat_lead | entry_t'(beat_member) : beat_lead;
  assign beat_gen = i_rd_user[ENTRY_W+:GEN_W];
  assign beat_gen_ok = beat_burst ?
      scan_r[beat_entry] && !parked_r[beat_entry] && burst_gen_r[beat_entry] == beat_gen :
      (!scan_r[beat_entry] || parked_r[beat_entry]) && gen_r[beat_entry] == beat_gen;
  assign beat_ok = i_rd_valid && state_r[beat_entry] == E_ISSUED && beat_gen_ok &&
      !killed_r[beat_entry];
  assign beat_last = (beats_r[beat_entry] == beat_t'(BEATS - 1));

  // ===========================================================================
  // Node pipeline
  // ===========================================================================

  logic                             upd_valid;
  entry_t                           upd_entry;
  logic                             upd_continue;
  mhj_pkg::node_ptr_t               upd_ptr;
  logic                             upd_matched;
  logic                             upd_park;
  logic                             upd_park_room;
  logic                             scan_node_done;
  mhj_pkg::job_tag_t                scan_node_tag;
  logic                             emit_valid;
  logic                             emit_ready;
  node_emit_t                       emit;
  logic                             bits_valid;
  logic                             bits_ready;
  bits_set_t                        bits;
  logic                             byte_valid;
  byte_write_t                      byte_write;
  logic                             bits_read_valid;
  bits_set_t                        bits_read;
  logic                             bits_read_grant;
  row_mask_t                        bits_read_data;
  logic               [ENTRIES-1:0] done_vec;
  logic               [        2:0] pipe_count;
  logic               [  ENTRY_W:0] queue_count;
  walk_fields_t                     walk_fields;

  assign walk_fields = '{
          kind: i_walk.kind,
          join_type: i_walk.join_type,
          row: i_walk.row,
          key: i_walk.key
      };

  mhj_ht_chain_node #(
      .BUILD  (BUILD),
      .ENTRIES(ENTRIES)
  ) u_node (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_fields_we      (walk_keep),
      .i_fields_entry   (alloc_idx_r),
      .i_fields         (walk_fields),
      .i_beat_valid     (beat_ok),
      .i_beat_entry     (beat_entry),
      .i_beat_index     (i_rd_beat[BEAT_W-1:0]),
      .i_beat_last      (beat_last),
      .i_beat_data      (i_rd_data),
      .i_entry_slot     (slot_r),
      .i_entry_epoch    (epoch_r),
      .i_entry_ptr      (ptr_r),
      .i_entry_scan     (scan_r),
      .i_entry_matched  (matched_r),
      .i_entry_killed   (killed_r),
      .i_entry_err      (err_r),
      .i_slot_state     (i_slot_state),
      .i_slot_job       (i_slot_job),
      .i_slot_clear     (i_slot_clear),
      .i_scratch_base   (i_scratch_base),
      .o_upd_valid      (upd_valid),
      .o_upd_entry      (upd_entry),
      .o_upd_continue   (upd_continue),
      .o_upd_ptr        (upd_ptr),
      .o_upd_matched    (upd_matched),
      .o_upd_park       (upd_park),
      .o_upd_park_room  (upd_park_room),
      .o_scan_node_done (scan_node_done),
      .o_scan_node_tag  (scan_node_tag),
      .o_emit_valid     (emit_valid),
      .i_emit_ready     (emit_ready),
      .o_emit           (emit),
      .o_bits_valid     (bits_valid),
      .i_bits_ready     (bits_ready),
      .o_bits           (bits),
      .o_byte_valid     (byte_valid),
      .i_byte_room      (byte_room),
      .o_byte           (byte_write),
      .i_out_room       (i_out_room),
      .o_bits_read_valid(bits_read_valid),
      .o_bits_read      (bits_read),
      .i_bits_read_grant(bits_read_grant),
      .i_bits_read_data (bits_read_data),
      .o_pipe_count     (pipe_count),
      .o_queue_count    (queue_count)
  );

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic [ENTRIES-1:0] kill_free;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      // A picked or requested entry stays until its request has left or been
      // dropped, so a stale request never carries a reused entry.
      kill_free[entry] = killed_r[entry] &&
          (state_r[entry] == E_WAIT ||
           (state_r[entry] == E_ISSUED && !(pick_valid_r && pick_idx_r == entry_t'(entry)) &&
            !(req_valid_r && req_entry_r == entry_t'(entry))));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        state_r[entry] <= E_FREE;
        gen_r[entry]   <= '0;
        beats_r[entry] <= '0;
      end
      killed_r <= '0;
      err_r    <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        killed_r[entry] <= (state_r[entry] != E_FREE) && (killed_r[entry] || !entry_live[entry]);

        // one transition source applies to each state
        if (state_r[entry] == E_FREE) begin
          if (walk_keep && alloc_idx_r == entry_t'(entry)) begin
            state_r[entry]  <= E_WAIT;
            killed_r[entry] <= 1'b0;
          end else if (group_take[entry]) begin
            // the other nodes of a burst are issued with its first
            state_r[entry]  <= (entry_t'(entry) == scan_base) ? E_WAIT : E_ISSUED;
            killed_r[entry] <= 1'b0;
            beats_r[entry]  <= '0;
            err_r[entry]    <= 1'b0;
          end
        end else if (kill_free[entry]) begin
          state_r[entry] <= E_FREE;
          gen_r[entry]   <= gen_r[entry] + 1'b1;
        end else if (state_r[entry] == E_WAIT) begin
          if (pick_take && arb_idx == entry_t'(entry)) begin
            state_r[entry] <= E_ISSUED;
            beats_r[entry] <= '0;
            err_r[entry]   <= 1'b0;
          end
        end else if (state_r[entry] == E_ISSUED) begin
          if (beat_ok && beat_entry == entry_t'(entry)) begin
            beats_r[entry] <= beats_r[entry] + 1'b1;
            if (i_rd_err) err_r[entry] <= 1'b1;
            if (beat_last) state_r[entry] <= E_DONE;
          end
        end else if (upd_valid && upd_entry == entry_t'(entry)) begin
          if (upd_continue) begin
            state_r[entry] <= E_WAIT;
          end else begin
            state_r[entry] <= E_FREE;
            gen_r[entry]   <= gen_r[entry] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (state_r[entry] == E_FREE && walk_keep && alloc_idx_r == entry_t'(entry)) begin
        slot_r[entry]    <= slot_idx_t'(i_walk.tag.slot);
        epoch_r[entry]   <= i_walk.tag.epoch;
        ptr_r[entry]     <= i_walk.head;
        matched_r[entry] <= i_walk.matched;
        scan_r[entry]    <= 1'b0;
      end else if (state_r[entry] == E_FREE && group_take[entry]) begin
        slot_r[entry]    <= slot_idx_t'(scan_alloc_tag.slot);
        epoch_r[entry]   <= scan_alloc_tag.epoch;
        ptr_r[entry]     <= scan_alloc_ptr + mhj_pkg::node_ptr_t'(entry - int'(scan_base));
        matched_r[entry] <= 1'b0;
        scan_r[entry]    <= 1'b1;
      end else if (state_r[entry] == E_DONE && upd_valid && upd_entry == entry_t'(entry) &&
                   upd_continue) begin
        ptr_r[entry]     <= upd_ptr;
        matched_r[entry] <= upd_matched;
      end
    end
  end

  // parked walks and the one of each slot read again
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!i_rst_n || state_r[entry] == E_FREE) begin
        parked_r[entry]    <= 1'b0;
        room_park_r[entry] <= 1'b0;
        waking_r[entry]    <= 1'b0;
      end else if (upd_valid && upd_entry == entry_t'(entry)) begin
        parked_r[entry]    <= upd_continue && upd_park;
        room_park_r[entry] <= upd_continue && upd_park_room;
        waking_r[entry]    <= 1'b0;
      end else if (pick_take && arb_idx == entry_t'(entry) && parked_r[entry] &&
                   !room_park_r[entry]) begin
        waking_r[entry] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  logic [SLOTS-1:0] emit_busy;

  mhj_ht_chain_emit #(
      .BUILD(BUILD),
      .DEPTH(EMIT_NODES)
  ) u_emit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_emit_valid(emit_valid),
      .o_emit_ready(emit_ready),
      .i_emit      (emit),
      .o_res_valid (o_res_valid),
      .i_res_ready (i_res_ready),
      .o_res       (o_res),
      .i_slot_state(i_slot_state),
      .i_slot_clear(i_slot_clear),
      .o_busy      (emit_busy)
  );

  // ===========================================================================
  // Match records
  // ===========================================================================

  logic [SLOTS-1:0] match_busy;
  logic [SLOTS-1:0] bits_clear;

  mhj_ht_chain_match #(
      .BUILD(BUILD)
  ) u_match (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bits_valid     (bits_valid),
      .o_bits_ready     (bits_ready),
      .i_bits           (bits),
      .i_bits_read_valid(bits_read_valid),
      .i_bits_read      (bits_read),
      .o_bits_read_grant(bits_read_grant),
      .o_bits_read_data (bits_read_data),
      .i_bits_clear     (bits_clear | i_slot_clear),
      .i_byte_valid     (byte_valid),
      .o_byte_room      (byte_room),
      .i_byte           (byte_write),
      .o_wr_req_valid   (o_wr_req_valid),
      .i_wr_req_ready   (i_wr_req_ready),
      .o_wr_req         (o_wr_req),
      .o_wr_data_valid  (o_wr_data_valid),
      .i_wr_data_ready  (i_wr_data_ready),
      .o_wr_data        (o_wr_data),
      .o_wr_strb        (o_wr_strb),
      .i_wr_resp_valid  (i_wr_resp_valid),
      .i_wr_resp_err    (i_wr_resp_err),
      .i_wr_resp_user   (i_wr_resp_user),
      .i_slot_state     (i_slot_state),
      .i_slot_clear     (i_slot_clear),
      .o_busy           (match_busy)
  );

  // ===========================================================================
  // Log scan
  // ===========================================================================

  logic [SLOTS-1:0] walk_busy_r;
  logic [SLOTS-1:0] entry_busy_r;
  logic [SLOTS-1:0] scan_busy;
  logic [SLOTS-1:0] slot_quiet;

  // ===========================================================================
  // Entries held a slot
  // ===========================================================================

  // A walk takes one entry and a scan burst one for each of its nodes. An
  // entry is returned when it goes back to free, by a kill or at its last
  // node, and several may return in one cycle after a kill. The kills are
  // counted from registers, and the one update of the cycle, which comes
  // late through the node's liveness check, is added after the count.
  localparam int HELD_W = ENTRY_W + 1;

  logic           [HELD_W-1:0] slot_frees [SLOTS];
  logic                        upd_free;
  logic           [HELD_W-1:0] slot_held  [SLOTS];
  logic                        take_valid;
  mhj_pkg::slot_t              take_slot;
  burst_nodes_t                take_count;

  assign upd_free = upd_valid && !upd_continue && state_r[upd_entry] == E_DONE;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [ENTRIES-1:0] in_slot;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        in_slot[entry] = slot_r[entry] == slot_idx_t'(slot);
      end
      slot_frees[slot] = HELD_W'(unsigned'($countones(kill_free & in_slot)));
      if (upd_free && slot_r[upd_entry] == slot_idx_t'(slot)) begin
        slot_frees[slot] = slot_frees[slot] + 1'b1;
      end
    end
  end

  assign take_valid = walk_keep || scan_alloc_grant;
  assign take_slot  = walk_keep ? i_walk.tag.slot : scan_alloc_tag.slot;
  assign take_count = walk_keep ? burst_nodes_t'(1) : scan_grant_nodes;

  // One flag for each burst size, from one node to SCAN_BURST_NODES
  if (SCAN_BURST_NODES != 1 << (SCAN_SIZES - 1)) begin : g_bad_sizes
    $error("mhj_ht_chain: burst sizes do not double up to SCAN_BURST_NODES");
  end

  mhj_ht_share #(
      .TOTAL     (ENTRIES),
      .SLOTS     (SLOTS),
      .FLOOR     (entry_floor(BUILD)),
      .CAP       (entry_cap(BUILD)),
      .TAKE_W    ($bits(burst_nodes_t)),
      .NEEDS     (SCAN_SIZES),
      .FIRST_NEED(1)
  ) u_share (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take_valid(take_valid),
      .i_take_slot (take_slot),
      .i_take_count(take_count),
      .i_return    (slot_frees),
      .o_held      (slot_held),
      .o_fits      (scan_fits)
  );

  assign walk_fits     = scan_fits[0];
  assign o_walk_accept = walk_fits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r  <= '0;
      entry_busy_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic walks;
        logic any;
        walks = 1'b0;
        any   = 1'b0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (state_r[entry] != E_FREE && slot_r[entry] == slot_idx_t'(slot)) begin
            any = 1'b1;
            if (!scan_r[entry]) walks = 1'b1;
          end
        end

        // An entry taken this cycle shows in its state only next cycle, when
        // the walk queue has already counted it out, so it is added here.
        if (walk_keep && i_walk.tag.slot == mhj_pkg::slot_t'(slot)) begin
          walks = 1'b1;
          any   = 1'b1;
        end
        if (scan_alloc_grant && scan_alloc_tag.slot == mhj_pkg::slot_t'(slot)) any = 1'b1;
        walk_busy_r[slot]  <= walks;
        entry_busy_r[slot] <= any;
      end
    end
  end

  assign slot_quiet = ~walk_busy_r & ~match_busy;

  mhj_ht_chain_scan #(
      .BUILD(BUILD)
  ) u_scan (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_scan_start     (i_scan_start),
      .i_log_first_page (i_log_first_page),
      .i_log_nodes      (i_log_nodes),
      .o_scan_done      (o_scan_done),
      .o_bits_clear     (bits_clear),
      .i_slot_quiet     (slot_quiet),
      .i_emit_busy      (emit_busy),
      .i_slot_state     (i_slot_state),
      .i_slot_clear     (i_slot_clear),
      .o_alloc_req      (scan_alloc_req),
      .o_alloc_ptr      (scan_alloc_ptr),
      .o_alloc_nodes    (scan_alloc_nodes),
      .o_alloc_tag      (scan_alloc_tag),
      .i_alloc_grant    (scan_alloc_grant),
      .i_alloc_nodes    (scan_grant_nodes),
      .i_node_done      (scan_node_done),
      .i_node_tag       (scan_node_tag),
      .o_next_valid     (o_next_valid),
      .o_next_page      (o_next_page),
      .i_next_ready     (i_next_ready),
      .i_next_resp_valid(i_next_resp_valid),
      .i_next_resp_page (i_next_resp_page),
      .o_busy           (scan_busy)
  );

  assign o_busy = entry_busy_r | match_busy | emit_busy | scan_busy;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // beats are counted per entry
  logic unused_inputs;
  assign unused_inputs = i_rd_last ^ (|i_rd_user[15:BURST_BIT+1]) ^
      (|({1'b0, i_rd_beat} >> (BEAT_W + SCAN_BURST_W))) ^ (|arb_grant);
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] free_now;
  int                 held_count[SLOTS];

  always_comb begin
    done_vec = '0;
    for (int slot = 0; slot < SLOTS; slot++) held_count[slot] = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      done_vec[entry] = (state_r[entry] == E_DONE);
      free_now[entry] = (state_r[entry] == E_FREE);
      if (state_r[entry] != E_FREE) begin
        held_count[slot_r[entry]] = held_count[slot_r[entry]] + 1;
      end
    end
  end

  // verilog_format: off
  a_read_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> i_log_acked[slot_idx_t'(o_rd_req.tag.slot)]);

  // The first error beat of a read ends its walk, so the read's later error
  // beats may find the entry gone.
  a_beat_for_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && !i_rd_err |-> state_r[beat_entry] == E_ISSUED && beat_gen_ok);

  a_done_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones(done_vec) == int'(queue_count) + int'(pipe_count));

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_keep |-> state_r[alloc_idx_r] == E_FREE);

  a_group_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (group_take & ~free_now) == '0);

  a_burst_read_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> int'(o_rd_req.len) < SCAN_BURST_NODES * BEATS);

  a_update_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid |-> state_r[upd_entry] == E_DONE);

  a_pick_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> state_r[pick_idx_r] == E_ISSUED || killed_r[pick_idx_r]);

  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> req_valid_r && $stable(o_rd_req));

  a_walk_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_walk_ready);

  a_park_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (((parked_r & ~room_park_r) | waking_r) & scan_r) == '0);

  a_scan_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_alloc_grant |-> slot_flag(i_out_room, scan_alloc_tag.slot));

  a_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_alloc_grant |-> (int'(scan_base) % (1 << scan_size)) == 0 &&
      int'(scan_grant_nodes) <= (1 << scan_size) && scan_grant_nodes != '0);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_held_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(slot_held[slot]) == held_count[slot]);

    logic [ENTRIES-1:0] slot_waking;

    always_comb begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        slot_waking[entry] = waking_r[entry] && slot_r[entry] == slot_idx_t'(slot);
      end
    end

    a_one_waking :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_waking));
  end

  a_busy_walks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_busy_r != '0 |-> o_busy != '0);
  // verilog_format: on
`else
  assign done_vec = '0;
`endif

endmodule
