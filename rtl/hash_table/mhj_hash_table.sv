// =============================================================================
// mhj_hash_table.sv : hash build and probe unit
// =============================================================================

module mhj_hash_table
  import mhj_ht_pkg::*;
#(
    parameter  mhj_pkg::build_e BUILD  = mhj_pkg::BUILD_LARGE,
    localparam int              LANES  = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS  = mhj_pkg::num_slots(BUILD),
    localparam int              BANKS  = mhj_pkg::num_banks(BUILD),
    localparam int              AXI_DW = mhj_pkg::axi_data_w(BUILD)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_beat_valid,
    output logic                                           o_beat_ready,
    output logic                  [             SLOTS-1:0] o_slot_open,
    input  logic                  [             SLOTS-1:0] i_out_room,
    input  mhj_pkg::beat_hdr_t                             i_beat_hdr,
    input  mhj_pkg::norm_lane_t                            i_beat_lane          [LANES],
    input  mhj_pkg::slot_job_t                             i_slot_job           [SLOTS],
    input  mhj_pkg::slot_state_t                           i_slot_state         [SLOTS],
    input  logic                  [             SLOTS-1:0] i_slot_clear,
    output logic                  [             SLOTS-1:0] o_slot_idle,
    input  logic                  [                   3:0] i_bank_base          [SLOTS],
    input  logic                  [                   2:0] i_bank_group_log2    [SLOTS],
    input  logic                                           i_gen_bump_valid,
    input  logic                  [mhj_pkg::MAX_BANKS-1:0] i_gen_bump_mask,
    output logic                  [mhj_pkg::MAX_BANKS-1:0] o_bank_ready,
    input  logic                  [             SLOTS-1:0] i_scan_start,
    // chain log restart between partitions
    input  logic                  [             SLOTS-1:0] i_log_hold,
    input  logic                  [             SLOTS-1:0] i_log_restart,
    output logic                  [             SLOTS-1:0] o_log_quiet,
    output logic                                           o_done_valid,
    output mhj_pkg::job_tag_t                              o_done_tag,
    output mhj_pkg::stream_kind_e                          o_done_kind,
    output logic                                           o_res_valid,
    input  logic                                           i_res_ready,
    output mhj_pkg::beat_hdr_t                             o_res_hdr,
    output mhj_pkg::res_lane_t                             o_res_lane           [LANES],
    input  mhj_pkg::page_t                                 i_scratch_base,
    // chain reads
    output logic                                           o_chain_rd_req_valid,
    input  logic                                           i_chain_rd_req_ready,
    output mhj_pkg::mem_req_t                              o_chain_rd_req,
    input  logic                                           i_chain_rd_valid,
    input  logic                  [            AXI_DW-1:0] i_chain_rd_data,
    input  logic                                           i_chain_rd_err,
    input  logic                                           i_chain_rd_last,
    input  logic                  [                  15:0] i_chain_rd_user,
    input  logic                  [mhj_pkg::RD_BEAT_W-1:0] i_chain_rd_beat,
    // chain log writes
    output logic                                           o_log_wr_req_valid,
    input  logic                                           i_log_wr_req_ready,
    output mhj_pkg::mem_req_t                              o_log_wr_req,
    output logic                                           o_log_wr_data_valid,
    input  logic                                           i_log_wr_data_ready,
    output logic                  [            AXI_DW-1:0] o_log_wr_data,
    output logic                  [          AXI_DW/8-1:0] o_log_wr_strb,
    input  logic                                           i_log_wr_resp_valid,
    input  logic                                           i_log_wr_resp_err,
    input  logic                  [                  15:0] i_log_wr_resp_user,
    // chain match byte writes
    output logic                                           o_match_wr_req_valid,
    input  logic                                           i_match_wr_req_ready,
    output mhj_pkg::mem_req_t                              o_match_wr_req,
    output logic                                           o_match_wr_data_valid,
    input  logic                                           i_match_wr_data_ready,
    output logic                  [            AXI_DW-1:0] o_match_wr_data,
    output logic                  [          AXI_DW/8-1:0] o_match_wr_strb,
    input  logic                                           i_match_wr_resp_valid,
    input  logic                                           i_match_wr_resp_err,
    input  logic                  [                  15:0] i_match_wr_resp_user,
    // chain log page draws, allocator draw port 0
    input  logic                  [             SLOTS-1:0] i_resv_held,
    output logic                                           o_draw_valid,
    output mhj_pkg::slot_t                                 o_draw_slot,
    output mhj_pkg::list_t                                 o_draw_list,
    input  logic                                           i_draw_ready,
    input  mhj_pkg::page_idx_t                             i_draw_page,
    // next page lookups of the log scan, allocator next port 0
    output logic                                           o_next_valid,
    output mhj_pkg::page_idx_t                             o_next_page,
    input  logic                                           i_next_ready,
    input  logic                                           i_next_resp_valid,
    input  mhj_pkg::page_idx_t                             i_next_resp_page,
    // isolation holds
    output mhj_pkg::hold_t                                 o_hold               [SLOTS]
);

  // ===========================================================================
  // Beat job lookup
  // ===========================================================================

  mhj_pkg::join_type_e             beat_join_type;
  bank_t                           beat_base;
  bank_t                           beat_group_mask;
  logic                            beat_live;
  logic                            beat_places;
  logic                [SLOTS-1:0] take_ok;

  always_comb begin
    beat_join_type  = mhj_pkg::JT_INNER;
    beat_base       = '0;
    beat_group_mask = '0;
    beat_live       = 1'b0;
    beat_places     = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_beat_hdr.tag.slot == mhj_pkg::slot_t'(slot)) begin
        beat_places = take_ok[slot];
        beat_join_type = i_slot_job[slot].plan.join_type;
        beat_base = i_bank_base[slot];
        beat_group_mask = bank_t'((5'd1 << i_bank_group_log2[slot]) - 5'd1);
        beat_live = mhj_pkg::beat_live(i_slot_state[slot], i_beat_hdr.tag.epoch) &&
            !i_slot_clear[slot];
      end
    end
  end

  // ===========================================================================
  // Lane classification
  // ===========================================================================

  logic    [LANES-1:0] beat_enter;
  lookup_t             beat_lookup[LANES];

  always_comb begin
    logic is_build;
    logic is_probe;
    is_build = (i_beat_hdr.kind == mhj_pkg::KIND_BUILD);
    is_probe = (i_beat_hdr.kind == mhj_pkg::KIND_PROBE);

    for (int lane = 0; lane < LANES; lane++) begin
      mhj_pkg::norm_lane_t row;
      row = i_beat_lane[lane];
      beat_lookup[lane] = '0;
      beat_lookup[lane].tag = i_beat_hdr.tag;
      beat_lookup[lane].kind = i_beat_hdr.kind;
      beat_lookup[lane].join_type = beat_join_type;
      beat_lookup[lane].bank        = beat_base +
          (row.hash[mhj_pkg::HASH_BANK_LSB+:mhj_pkg::BANK_W] & beat_group_mask);
      beat_lookup[lane].bucket = row.hash[mhj_pkg::HASH_BUCKET_LSB+:mhj_pkg::BUCKET_W];
      beat_lookup[lane].filter_index = row.hash[HASH_FILTER_LSB+:FILTER_INDEX_W];
      beat_lookup[lane].row = row.row;
      beat_lookup[lane].key = row.key;

      // Never-match rows bypass the banks, and only outer sides keep them.
      if (row.never_match) begin
        beat_lookup[lane].op = OP_EMIT;
        beat_enter[lane] = beat_live && row.valid &&
            ((is_build && writes_match(beat_join_type)) ||
             (is_probe && emits_unmatched_probe(beat_join_type)));
      end else begin
        beat_lookup[lane].op     = is_build ? OP_INSERT : OP_PROBE;
        beat_lookup[lane].writer = is_build || writes_match(beat_join_type);
        beat_enter[lane]         = beat_live && row.valid && (is_build || is_probe);
      end
    end
  end

  // ===========================================================================
  // Window write port, shared by beats and the scan
  // ===========================================================================

  logic                room;
  logic                scan_claim_r;
  logic                beat_take;
  logic                scan_take;
  logic    [LANES-1:0] scan_valid;
  lookup_t             scan_lookup  [LANES];
  logic    [LANES-1:0] alloc_valid;
  lookup_t             alloc        [LANES];

  // The scan gets every other cycle of the write port while it has entries
  // and its slot has output room, so a busy input stream cannot starve it. A
  // live beat also needs walk places of its slot for every lane, and a dead
  // one is taken and dropped.
  logic scan_want;

  always_comb begin
    scan_want = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (scan_lookup[0].tag.slot == mhj_pkg::slot_t'(slot)) scan_want = scan_valid[0] && i_out_room[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scan_claim_r <= 1'b0;
    else scan_claim_r <= scan_want && !scan_claim_r;
  end

  assign o_beat_ready = i_rst_n && room && !scan_claim_r && (beat_places || !beat_live);
  assign beat_take    = i_beat_valid && o_beat_ready;
  assign scan_take    = scan_want && room && !beat_take;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      alloc_valid[lane] = beat_take ? beat_enter[lane] : (scan_take && scan_valid[lane]);
      alloc[lane]       = beat_take ? beat_lookup[lane] : scan_lookup[lane];
    end
  end

  // ===========================================================================
  // Dispatch window
  // ===========================================================================

  logic    [LANES-1:0] grant_lane;
  logic    [LANES-1:0] port_valid;
  lookup_t             port         [LANES];
  logic    [BANKS-1:0] bank_valid;
  port_t               bank_port    [BANKS];
  logic    [BANKS-1:0] bank_hold;
  logic                credit_ok;
  logic    [SLOTS-1:0] window_busy;
  logic    [SLOTS-1:0] dead_held;
  logic    [SLOTS-1:0] sweep_held;
  logic    [SLOTS-1:0] spill_ok;
  logic    [SLOTS-1:0] spill_ok_new;
  logic    [SLOTS-1:0] walks_open;
  logic    [SLOTS-1:0] log_open;
  logic    [SLOTS-1:0] chain_open;
  logic    [SLOTS-1:0] chain_close;
  logic    [SLOTS-1:0] window_open;

  // A slot is open to its upstream while it has walk places for two beats,
  // chain log room for every insert it can still have in flight, room in the
  // result writer, and few enough lookups waiting on older writes of their
  // buckets. A slot whose log or output writes wait therefore keeps its beats
  // upstream, and the results it has inside the table still fit the writer's
  // room. A slot near its bound of chained lookups is also closed in the
  // cycle its beat is written with a chained lookup, so that the upstream's
  // next pick of it cannot follow before the window counts that beat.
  assign window_open = chain_open & ~chain_close;
  assign o_slot_open = walks_open & log_open & window_open & i_out_room;
  drop_count_t probe_drop[SLOTS];

  mhj_ht_window #(
      .BUILD(BUILD)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (alloc_valid),
      .i_alloc       (alloc),
      .o_room        (room),
      .i_slot_state  (i_slot_state),
      .i_slot_clear  (i_slot_clear),
      .i_bank_hold   (bank_hold),
      .i_spill_ok    (spill_ok),
      .i_spill_ok_new(spill_ok_new),
      .i_credit_ok   (credit_ok),
      .o_grant_lane  (grant_lane),
      .o_port_valid  (port_valid),
      .o_port        (port),
      .o_bank_valid  (bank_valid),
      .o_bank_port   (bank_port),
      .o_slot_busy   (window_busy),
      .o_chain_open  (chain_open),
      .o_chain_close (chain_close),
      .o_dead_held   (dead_held),
      .o_sweep_held  (sweep_held),
      .o_probe_drop  (probe_drop)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================

  bank_out_t                      bank_out        [BANKS];
  port_t                          bank_out_port   [BANKS];
  logic               [SLOTS-1:0] bank_busy       [BANKS];
  logic               [BANKS-1:0] bank_ready;
  logic               [BANKS-1:0] insert_valid;
  mhj_pkg::job_tag_t              insert_tag      [BANKS];
  logic               [BANKS-1:0] spill_valid;
  spill_t                         spill           [BANKS];
  mhj_pkg::node_ptr_t             spill_node      [BANKS];
  logic               [BANKS-1:0] bank_walk_valid;
  chain_walk_t                    bank_walk       [BANKS];
  mark_t                          bank_marks      [BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    lookup_t request;

    always_comb begin
      request = port[0];
      for (int lane = 0; lane < LANES; lane++) begin
        if (bank_port[bank] == port_t'(lane)) request = port[lane];
      end
    end

    mhj_ht_bank #(
        .BUILD(BUILD)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_req_valid   (bank_valid[bank]),
        .i_req         (request),
        .i_req_port    (bank_port[bank]),
        .i_gen_bump    (i_gen_bump_valid && i_gen_bump_mask[bank]),
        .o_hold        (bank_hold[bank]),
        .o_ready       (bank_ready[bank]),
        .o_insert_valid(insert_valid[bank]),
        .o_insert_tag  (insert_tag[bank]),
        .o_spill_valid (spill_valid[bank]),
        .o_spill       (spill[bank]),
        .i_spill_node  (spill_node[bank]),
        .o_out         (bank_out[bank]),
        .o_out_port    (bank_out_port[bank]),
        .o_walk_valid  (bank_walk_valid[bank]),
        .o_walk        (bank_walk[bank]),
        .o_marks       (bank_marks[bank]),
        .o_slot_busy   (bank_busy[bank])
    );
  end

  // Banks the build lacks are never ready and ignore bumps.
  always_comb begin
    o_bank_ready            = '0;
    o_bank_ready[BANKS-1:0] = bank_ready;
  end

  if (BANKS < mhj_pkg::MAX_BANKS) begin : g_absent_banks
    /* verilator lint_off UNUSEDSIGNAL */  // banks above the build's count never exist
    logic unused_bump;
    assign unused_bump = ^i_gen_bump_mask[mhj_pkg::MAX_BANKS-1:BANKS];
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  logic              [SLOTS-1:0] out_busy;
  logic                          res_valid;
  logic              [LANES-1:0] probe_valid;
  mhj_pkg::job_tag_t             probe_tag       [LANES];
  logic              [LANES-1:0] lane_walk_valid;
  chain_walk_t                   lane_walk       [LANES];
  logic                          walk_valid;
  logic                          walk_ready;
  chain_walk_t                   walk;
  logic              [SLOTS-1:0] walk_accept;
  logic              [SLOTS-1:0] walks_busy;
  logic                          chain_res_valid;
  logic                          chain_res_ready;
  result_t                       chain_res;

  mhj_ht_out #(
      .BUILD(BUILD)
  ) u_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bank_out       (bank_out),
      .i_bank_port      (bank_out_port),
      .i_bank_walk_valid(bank_walk_valid),
      .i_bank_walk      (bank_walk),
      .i_port_valid     (port_valid),
      .i_port           (port),
      .i_grant_lane     (grant_lane),
      .o_credit_ok      (credit_ok),
      .i_slot_state     (i_slot_state),
      .i_slot_clear     (i_slot_clear),
      .o_res_valid      (res_valid),
      .i_res_ready      (i_res_ready),
      .o_res_hdr        (o_res_hdr),
      .o_res_lane       (o_res_lane),
      .o_probe_valid    (probe_valid),
      .o_probe_tag      (probe_tag),
      .o_walk_valid     (lane_walk_valid),
      .o_walk           (lane_walk),
      .i_chain_valid    (chain_res_valid),
      .o_chain_ready    (chain_res_ready),
      .i_chain          (chain_res),
      .o_slot_busy      (out_busy)
  );

  // ===========================================================================
  // Walk places and walk store
  // ===========================================================================

  logic [LANES-1:0] enter_probe;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      enter_probe[lane] = beat_enter[lane] && beat_lookup[lane].op == OP_PROBE;
    end
  end

  mhj_ht_walks #(
      .BUILD(BUILD)
  ) u_walks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enter_valid  (beat_take && beat_live),
      .i_enter_slot   (i_beat_hdr.tag.slot),
      .i_enter_probe  (enter_probe),
      .i_drop         (probe_drop),
      .i_probe_valid  (probe_valid),
      .i_probe_tag    (probe_tag),
      .i_walk_valid   (lane_walk_valid),
      .i_walk         (lane_walk),
      .i_slot_state   (i_slot_state),
      .i_slot_clear   (i_slot_clear),
      .i_engine_accept(walk_accept),
      .o_walk_valid   (walk_valid),
      .i_walk_ready   (walk_ready),
      .o_walk         (walk),
      .o_take_ok      (take_ok),
      .o_slot_open    (walks_open),
      .o_slot_busy    (walks_busy)
  );

  // ===========================================================================
  // Chain log
  // ===========================================================================

  localparam int ROWS_W = $clog2(LANES + 1);

  logic               [ROWS_W-1:0] build_rows;
  logic               [ SLOTS-1:0] log_acked;
  mhj_pkg::page_idx_t              log_first_page[SLOTS];
  node_count_t                     log_nodes     [SLOTS];
  logic               [ SLOTS-1:0] log_busy;

  always_comb begin
    build_rows = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_enter[lane] && beat_lookup[lane].op == OP_INSERT) build_rows = build_rows + 1'b1;
    end
  end

  mhj_ht_log #(
      .BUILD(BUILD)
  ) u_log (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot_job      (i_slot_job),
      .i_slot_state    (i_slot_state),
      .i_slot_clear    (i_slot_clear),
      .i_scratch_base  (i_scratch_base),
      .i_build_valid   (beat_take && beat_live && i_beat_hdr.kind == mhj_pkg::KIND_BUILD),
      .i_build_tag     (i_beat_hdr.tag),
      .i_build_rows    (build_rows),
      .i_build_last    (i_beat_hdr.last),
      .i_insert_valid  (insert_valid),
      .i_insert_tag    (insert_tag),
      .i_spill_valid   (spill_valid),
      .i_spill         (spill),
      .o_spill_node    (spill_node),
      .o_spill_ok      (spill_ok),
      .o_spill_ok_new  (spill_ok_new),
      .o_log_open      (log_open),
      .i_resv_held     (i_resv_held),
      .o_draw_valid    (o_draw_valid),
      .o_draw_slot     (o_draw_slot),
      .o_draw_list     (o_draw_list),
      .i_draw_ready    (i_draw_ready),
      .i_draw_page     (i_draw_page),
      .o_wr_req_valid  (o_log_wr_req_valid),
      .i_wr_req_ready  (i_log_wr_req_ready),
      .o_wr_req        (o_log_wr_req),
      .o_wr_data_valid (o_log_wr_data_valid),
      .i_wr_data_ready (i_log_wr_data_ready),
      .o_wr_data       (o_log_wr_data),
      .o_wr_strb       (o_log_wr_strb),
      .i_wr_resp_valid (i_log_wr_resp_valid),
      .i_wr_resp_err   (i_log_wr_resp_err),
      .i_wr_resp_user  (i_log_wr_resp_user),
      .i_hold          (i_log_hold),
      .i_restart       (i_log_restart),
      .o_quiet         (o_log_quiet),
      .o_log_acked     (log_acked),
      .o_log_first_page(log_first_page),
      .o_log_nodes     (log_nodes),
      .o_slot_busy     (log_busy)
  );

  // ===========================================================================
  // Rows held per slot
  // ===========================================================================

  // Set by every build beat that inserts a row and cleared with the table, at
  // the slot clear and at each partition restart. An outer scan of a slot
  // without it would find no row, so the scan skips its buckets.
  logic [SLOTS-1:0] filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (beat_take && build_rows != '0 && i_beat_hdr.tag.slot == mhj_pkg::slot_t'(slot)) begin
          filled_r[slot] <= 1'b1;
        end else if (i_slot_clear[slot] || i_log_restart[slot]) begin
          filled_r[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Chain engine
  // ===========================================================================

  logic [SLOTS-1:0] chain_scan_start;
  logic [SLOTS-1:0] chain_scan_done;
  logic [SLOTS-1:0] chain_busy;

  mhj_ht_chain #(
      .BUILD(BUILD)
  ) u_chain (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_walk_valid     (walk_valid),
      .o_walk_ready     (walk_ready),
      .i_walk           (walk),
      .o_walk_accept    (walk_accept),
      .o_res_valid      (chain_res_valid),
      .i_res_ready      (chain_res_ready),
      .o_res            (chain_res),
      .i_log_acked      (log_acked),
      .i_log_first_page (log_first_page),
      .i_log_nodes      (log_nodes),
      .i_scan_start     (chain_scan_start),
      .o_scan_done      (chain_scan_done),
      .o_busy           (chain_busy),
      .i_slot_state     (i_slot_state),
      .i_slot_job       (i_slot_job),
      .i_slot_clear     (i_slot_clear),
      .i_out_room       (i_out_room),
      .i_scratch_base   (i_scratch_base),
      .o_rd_req_valid   (o_chain_rd_req_valid),
      .i_rd_req_ready   (i_chain_rd_req_ready),
      .o_rd_req         (o_chain_rd_req),
      .i_rd_valid       (i_chain_rd_valid),
      .i_rd_data        (i_chain_rd_data),
      .i_rd_err         (i_chain_rd_err),
      .i_rd_last        (i_chain_rd_last),
      .i_rd_user        (i_chain_rd_user),
      .i_rd_beat        (i_chain_rd_beat),
      .o_wr_req_valid   (o_match_wr_req_valid),
      .i_wr_req_ready   (i_match_wr_req_ready),
      .o_wr_req         (o_match_wr_req),
      .o_wr_data_valid  (o_match_wr_data_valid),
      .i_wr_data_ready  (i_match_wr_data_ready),
      .o_wr_data        (o_match_wr_data),
      .o_wr_strb        (o_match_wr_strb),
      .i_wr_resp_valid  (i_match_wr_resp_valid),
      .i_wr_resp_err    (i_match_wr_resp_err),
      .i_wr_resp_user   (i_match_wr_resp_user),
      .o_next_valid     (o_next_valid),
      .o_next_page      (o_next_page),
      .i_next_ready     (i_next_ready),
      .i_next_resp_valid(i_next_resp_valid),
      .i_next_resp_page (i_next_resp_page)
  );

  // ===========================================================================
  // Scan
  // ===========================================================================

  logic              [SLOTS-1:0] held;
  logic              [SLOTS-1:0] scan_busy;
  logic                          scan_started;
  mhj_pkg::job_tag_t             scan_start_tag;
  logic                          scan_finish;
  mhj_pkg::job_tag_t             scan_finish_tag;

  // Chain walks and log writes keep a slot busy as much as the bank pipeline.
  always_comb begin
    held = window_busy | out_busy | walks_busy | chain_busy | log_busy;
    for (int bank = 0; bank < BANKS; bank++) held = held | bank_busy[bank];
  end

  mhj_ht_scan #(
      .BUILD(BUILD)
  ) u_scan (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_scan_start     (i_scan_start),
      .i_slot_job       (i_slot_job),
      .i_slot_state     (i_slot_state),
      .i_slot_clear     (i_slot_clear),
      .i_bank_base      (i_bank_base),
      .i_bank_group_log2(i_bank_group_log2),
      .i_slot_quiet     (~held),
      .i_slot_filled    (filled_r),
      .i_marks          (bank_marks),
      .o_alloc_valid    (scan_valid),
      .o_alloc          (scan_lookup),
      .i_take           (scan_take),
      .o_busy           (scan_busy),
      .o_start_valid    (scan_started),
      .o_start_tag      (scan_start_tag),
      .o_finish_valid   (scan_finish),
      .o_finish_tag     (scan_finish_tag)
  );

  // ===========================================================================
  // Stream ends
  // ===========================================================================

  // The chain engine's log scan starts with the bucket scan and runs beside
  // it. The scan ends when both are done and the slot is quiet.
  logic            [SLOTS-1:0] probe_wait_r;
  logic            [SLOTS-1:0] log_scan_r;
  logic            [SLOTS-1:0] bucket_scan_r;
  logic            [SLOTS-1:0] scan_start_here;
  logic            [SLOTS-1:0] bucket_end;
  logic            [SLOTS-1:0] log_end;
  logic            [SLOTS-1:0] scan_wait_r;
  logic            [SLOTS-1:0] chain_scan_start_r;
  mhj_pkg::epoch_t             probe_epoch_r      [SLOTS];
  mhj_pkg::epoch_t             scan_epoch_r       [SLOTS];
  logic            [SLOTS-1:0] probe_live;
  logic            [SLOTS-1:0] scan_live;
  logic            [SLOTS-1:0] probe_end;
  logic            [SLOTS-1:0] scan_end;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      probe_live[slot] = mhj_pkg::beat_live(i_slot_state[slot], probe_epoch_r[slot]) &&
          !i_slot_clear[slot];
      scan_live[slot] = mhj_pkg::beat_live(i_slot_state[slot], scan_epoch_r[slot]) &&
          !i_slot_clear[slot];
      probe_end[slot] = probe_wait_r[slot] && probe_live[slot] && !held[slot];
      scan_end[slot] = scan_wait_r[slot] && scan_live[slot] && !held[slot];
      scan_start_here[slot] = scan_started && scan_start_tag.slot == mhj_pkg::slot_t'(slot);
      bucket_end[slot] = scan_finish && scan_finish_tag.slot == mhj_pkg::slot_t'(slot);
      log_end[slot] = log_scan_r[slot] && chain_scan_done[slot];
    end
  end

  assign chain_scan_start = chain_scan_start_r;
  assign o_slot_idle      = ~(held | scan_busy | log_scan_r | bucket_scan_r | chain_scan_start_r);

  logic                              done_nxt;
  logic                              done_valid_r;
  mhj_pkg::job_tag_t                 done_tag_nxt;
  mhj_pkg::stream_kind_e             done_kind_nxt;
  logic                  [SLOTS-1:0] probe_sent;
  logic                  [SLOTS-1:0] scan_sent;

  always_comb begin
    done_nxt      = 1'b0;
    done_tag_nxt  = '0;
    done_kind_nxt = mhj_pkg::KIND_PROBE;
    probe_sent    = '0;
    scan_sent     = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (scan_end[slot]) begin
        done_nxt        = 1'b1;
        done_tag_nxt    = '{slot: mhj_pkg::slot_t'(slot), epoch: scan_epoch_r[slot]};
        done_kind_nxt   = mhj_pkg::KIND_SCAN;
        probe_sent      = '0;
        scan_sent       = '0;
        scan_sent[slot] = 1'b1;
      end
      if (probe_end[slot]) begin
        done_nxt         = 1'b1;
        done_tag_nxt     = '{slot: mhj_pkg::slot_t'(slot), epoch: probe_epoch_r[slot]};
        done_kind_nxt    = mhj_pkg::KIND_PROBE;
        probe_sent       = '0;
        scan_sent        = '0;
        probe_sent[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_wait_r       <= '0;
      log_scan_r         <= '0;
      bucket_scan_r      <= '0;
      scan_wait_r        <= '0;
      chain_scan_start_r <= '0;
      done_valid_r       <= 1'b0;
    end else begin
      chain_scan_start_r <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_slot_clear[slot] || probe_sent[slot] || (probe_wait_r[slot] && !probe_live[slot])) begin
          probe_wait_r[slot] <= 1'b0;
        end else if (beat_take && beat_live && i_beat_hdr.last &&
                     i_beat_hdr.kind == mhj_pkg::KIND_PROBE &&
                     i_beat_hdr.tag.slot == mhj_pkg::slot_t'(slot)) begin
          probe_wait_r[slot] <= 1'b1;
        end

        if (i_slot_clear[slot] || (log_scan_r[slot] && !scan_live[slot])) begin
          log_scan_r[slot] <= 1'b0;
        end else if (scan_start_here[slot]) begin
          log_scan_r[slot]         <= 1'b1;
          chain_scan_start_r[slot] <= 1'b1;
        end else if (chain_scan_done[slot]) begin
          log_scan_r[slot] <= 1'b0;
        end

        // A join with no outer build side finishes its bucket scan as it starts.
        if (i_slot_clear[slot] || (bucket_scan_r[slot] && !scan_live[slot])) begin
          bucket_scan_r[slot] <= 1'b0;
        end else if (scan_start_here[slot]) begin
          bucket_scan_r[slot] <= !bucket_end[slot];
        end else if (bucket_end[slot]) begin
          bucket_scan_r[slot] <= 1'b0;
        end

        if (i_slot_clear[slot] || scan_sent[slot] || (scan_wait_r[slot] && !scan_live[slot])) begin
          scan_wait_r[slot] <= 1'b0;
        end else if ((log_end[slot] && (!bucket_scan_r[slot] || bucket_end[slot])) ||
                     (bucket_scan_r[slot] && bucket_end[slot] && !log_scan_r[slot])) begin
          scan_wait_r[slot] <= 1'b1;
        end
      end
      done_valid_r <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (beat_take && beat_live && i_beat_hdr.last && i_beat_hdr.kind == mhj_pkg::KIND_PROBE &&
          i_beat_hdr.tag.slot == mhj_pkg::slot_t'(slot)) begin
        probe_epoch_r[slot] <= i_beat_hdr.tag.epoch;
      end
      if (scan_start_here[slot]) scan_epoch_r[slot] <= scan_start_tag.epoch;
    end
    o_done_tag  <= done_tag_nxt;
    o_done_kind <= done_kind_nxt;
  end

  // ===========================================================================
  // Outputs held low in reset
  // ===========================================================================

  // The registers clear only at the first edge of reset, so the valids are
  // also gated with the reset input itself.
  assign o_res_valid  = i_rst_n && res_valid;
  assign o_done_valid = i_rst_n && done_valid_r;

  // ===========================================================================
  // Isolation holds
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic other_waits;
      other_waits        = i_beat_valid && !room && int'(i_beat_hdr.tag.slot) != slot;
      o_hold[slot]       = '0;
      o_hold[slot].kill  = other_waits && dead_held[slot];
      o_hold[slot].sweep = other_waits && sweep_held[slot];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat_hdr
  ));

  // only probes hold walk places, and a bank result names a probe by its kind
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_probe_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        alloc_valid[lane] && alloc[lane].op != OP_EMIT |->
        (alloc[lane].op == OP_PROBE) == (alloc[lane].kind == mhj_pkg::KIND_PROBE));
  end

  a_scan_take_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(scan_take && beat_take));

  // the chain engine's log scan answers only a started scan
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_log_scan_done_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chain_scan_done[slot] |-> log_scan_r[slot] || !scan_live[slot]);

    a_bucket_end_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bucket_end[slot] |-> bucket_scan_r[slot] || scan_start_here[slot] || !scan_live[slot]);

    // every insert belongs to a table marked as holding rows
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_insert_check
      a_insert_marked :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          insert_valid[bank] && insert_tag[bank].slot == mhj_pkg::slot_t'(slot) |->
          filled_r[slot]);
    end

    a_bucket_end_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bucket_end[slot] && !scan_start_here[slot] |-> scan_finish_tag.epoch == scan_epoch_r[slot]);
  end

`endif

endmodule
