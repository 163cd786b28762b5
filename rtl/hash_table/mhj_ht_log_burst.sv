// =============================================================================
// mhj_ht_log_burst.sv : chain log node buffer and write bursts
// =============================================================================

module mhj_ht_log_burst
  import mhj_ht_pkg::*;
#(
    parameter  mhj_pkg::build_e BUILD      = mhj_pkg::BUILD_LARGE,
    localparam int              LANES      = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS      = mhj_pkg::num_slots(BUILD),
    localparam int              AXI_DW     = mhj_pkg::axi_data_w(BUILD),
    localparam int              SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int              LANE_W     = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int              ROW_IDX_W  = $clog2(LOG_BUF_ROWS),
    localparam int              SLOT_ROW_W = $clog2(LOG_BUF_ROWS / SLOTS),
    localparam int              PLACE_W    = SLOT_ROW_W + $clog2(LANES) + 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  mhj_pkg::slot_job_t                  i_slot_job     [SLOTS],
    input  logic               [     SLOTS-1:0] i_slot_clear,
    input  mhj_pkg::page_t                      i_scratch_base,
    // writer state
    input  mhj_pkg::epoch_t                     i_epoch        [SLOTS],
    input  logic               [     SLOTS-1:0] i_live,
    input  logic               [     SLOTS-1:0] i_flush,
    input  logic               [     SLOTS-1:0] i_restart,
    // node writes, one a buffer bank
    input  logic               [     LANES-1:0] i_node_valid,
    input  logic               [ ROW_IDX_W-1:0] i_node_row     [LANES],
    input  logic               [SLOT_IDX_W-1:0] i_node_slot    [LANES],
    input  logic               [   PLACE_W-1:0] i_node_place   [LANES],
    input  log_entry_t                          i_node         [LANES],
    // queue pointers and region read rows of each slot
    input  logic               [   PLACE_W-1:0] i_head         [SLOTS],
    input  logic               [   PLACE_W-1:0] i_tail         [SLOTS],
    input  logic               [SLOT_ROW_W-1:0] i_read_row     [SLOTS][LANES],
    output logic                                o_step,
    output logic               [SLOT_IDX_W-1:0] o_step_slot,
    output logic               [    LANE_W-1:0] o_step_lane,
    // write client
    output logic                                o_wr_req_valid,
    input  logic                                i_wr_req_ready,
    output mhj_pkg::mem_req_t                   o_wr_req,
    output logic                                o_wr_data_valid,
    input  logic                                i_wr_data_ready,
    output logic               [    AXI_DW-1:0] o_wr_data,
    output logic               [  AXI_DW/8-1:0] o_wr_strb,
    input  logic                                i_wr_resp_valid,
    input  logic                                i_wr_resp_err,
    input  logic               [          15:0] i_wr_resp_user,
    // per-slot drain state
    output logic               [     SLOTS-1:0] o_drain_hold,
    output logic               [     SLOTS-1:0] o_writes_out
);

  localparam int BUF_ROWS = LOG_BUF_ROWS;
  localparam int SLOT_DEPTH = (BUF_ROWS / SLOTS) * LANES;
  localparam int NODE_BEATS = mhj_pkg::NODE_W / AXI_DW;
  localparam int BEAT_W = $clog2(NODE_BEATS);
  localparam int RUN_MAX = mhj_pkg::MAX_WR_BYTES / mhj_pkg::NODE_BYTES;
  localparam int RUN_W = $clog2(RUN_MAX + 1);
  localparam int SEG_LOW_W = $clog2(RUN_MAX);
  localparam int OUT_W = 6;

  // Write IDs of the client, shared among the slots as the port shares its
  // IDs among the clients
  localparam int CLIENT_CAP = mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_CHAIN);
  localparam int WITHDRAW_WAIT = 8;
  localparam int WAIT_W = $clog2(WITHDRAW_WAIT + 1);
  localparam int USER_ABOVE = mhj_pkg::MEM_USER_W - 1;

  if (SLOT_DEPTH * SLOTS != BUF_ROWS * LANES || SLOT_IDX_W >= USER_ABOVE)
  begin : g_bad_share
    $error("mhj_ht_log_burst: write share or queue size out of range");
  end

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [LANE_W-1:0] lane_idx_t;
  typedef logic [RUN_W-1:0] run_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [mhj_pkg::MEM_LEN_W-1:0] len_t;
  typedef logic [PLACE_W-1:0] place_t;
  typedef logic [SEG_LOW_W-1:0] seg_low_t;
  typedef logic [OUT_W-1:0] out_count_t;
  typedef logic [WAIT_W-1:0] wait_t;

  logic       [    SLOTS-1:0] restart_r;
  logic       [    SLOTS-1:0] floor_held;
  out_count_t                 held         [SLOTS];
  logic       [    SLOTS-1:0] id_ok;

  // ===========================================================================
  // Node buffer, LANES banks by buffer place
  // ===========================================================================

  logic       [    LANES-1:0] buf_we;
  logic       [    LANES-1:0] buf_re;
  log_entry_t                 buf_wdata    [LANES];
  log_entry_t                 buf_rdata    [LANES];
  logic       [ROW_IDX_W-1:0] read_row;
  lane_idx_t                  read_bank;
  slot_idx_t                  read_slot;
  logic                       read_en;
  logic                       fetch_req;
  lane_idx_t                  fetch_bank;
  logic       [ROW_IDX_W-1:0] fetch_row;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      buf_we[lane] = i_node_valid[lane];
      buf_wdata[lane] = i_node[lane];
      buf_re[lane] = ((read_en && (LANES == 1 || read_bank == lane_idx_t'(lane))) ||
                      (fetch_req && (LANES == 1 || fetch_bank == lane_idx_t'(lane)))) &&
          !buf_we[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_buffer
    mhj_spram #(
        .DEPTH(BUF_ROWS),
        .WIDTH($bits(log_entry_t))
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (buf_we[lane] || buf_re[lane]),
        .i_we   (buf_we[lane]),
        .i_addr (buf_we[lane] ? i_node_row[lane] : (fetch_req ? fetch_row : read_row)),
        .i_wdata(buf_wdata[lane]),
        .o_rdata(buf_rdata[lane])
    );
  end

  // ===========================================================================
  // Bank of each queued node, in log order a slot
  // ===========================================================================

  lane_idx_t head_lane[SLOTS];
  lane_idx_t next_lane[SLOTS];

  if (LANES > 1) begin : g_order
    lane_idx_t order_r[SLOTS][SLOT_DEPTH];

    always_ff @(posedge i_clk) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_node_valid[lane]) begin
          order_r[i_node_slot[lane]][i_node_place[lane][PLACE_W-2:0]] <= lane_idx_t'(lane);
        end
      end
    end

    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [PLACE_W-2:0] next_place;
        next_place = i_head[slot][PLACE_W-2:0] + 1'b1;
        head_lane[slot] = order_r[slot][i_head[slot][PLACE_W-2:0]];
        next_lane[slot] = order_r[slot][next_place];
      end
    end
  end else begin : g_one_bank
    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        head_lane[slot] = '0;
        next_lane[slot] = '0;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */  // one bank keeps no order
    logic unused_order;
    assign unused_order = (^i_node_place[0]) ^ (^i_node_slot[0]);
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ===========================================================================
  // Runs at the head of each slot's queue
  // ===========================================================================

  // A run from a slot's head ends at its eight-node segment of the log. It
  // is closed when it reaches the segment end, when the slot's build has
  // ended, or when the slot's queue is half full.
  place_t               used       [SLOTS];
  run_t                 run_avail  [SLOTS];
  seg_low_t             head_low_r [SLOTS];
  logic     [SLOTS-1:0] run_closed;
  logic     [SLOTS-1:0] ready_live;
  logic     [SLOTS-1:0] ready_dead;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      run_t seg_left;
      used[slot] = i_tail[slot] - i_head[slot];
      seg_left = run_t'(RUN_MAX) - run_t'(head_low_r[slot]);
      run_avail[slot] = (used[slot] < place_t'(seg_left)) ? run_t'(used[slot]) : seg_left;
      run_closed[slot] = used[slot] != '0 && (run_avail[slot] == seg_left || i_flush[slot] ||
                                              used[slot] >= place_t'(SLOT_DEPTH / 2));
      ready_live[slot] = i_live[slot] && run_closed[slot] && id_ok[slot] &&
          (!restart_r[slot] || held[slot] == '0);
      ready_dead[slot] = !i_live[slot] && used[slot] != '0;
    end
  end

  // ===========================================================================
  // Drain into bursts
  // ===========================================================================

  typedef enum logic [2:0] {
    DRAIN_IDLE,
    DRAIN_READ,
    DRAIN_HOLD,
    DRAIN_REQ,
    DRAIN_NEXT,
    DRAIN_DATA
  } drain_e;

  drain_e                      drain_r;
  slot_idx_t                   drain_slot_r;
  logic                        req_above_r;
  wait_t                       req_wait_r;
  logic                        floor_waits;
  logic                        withdraw;
  lane_idx_t                   drain_bank_r;
  logic                        in_burst_r;
  log_entry_t                  node_r;
  mhj_pkg::addr_t              req_addr_r;
  logic           [ RUN_W-1:0] run_left_r;
  logic           [ RUN_W-1:0] run_len_r;
  logic           [BEAT_W-1:0] beat_r;
  logic                        node_done;
  logic           [ SLOTS-1:0] pick_req;
  logic           [ SLOTS-1:0] pick_grant;
  slot_idx_t                   pick_idx;
  logic                        pick_any;
  logic                        pick_done;
  logic                        discard;
  logic                        read_taken;
  logic                        fetch_taken;
  logic                        fetch_read_r;
  logic                        fetch_valid_r;
  lane_idx_t                   fetch_bank_r;
  log_entry_t                  fetch_r;
  logic                        fetch_use;
  log_entry_t                  fetch_node;

  // One slot is picked while the drain is idle, round robin over the slots
  // whose head run may leave now, and over ended slots, whose nodes are
  // dropped.
  assign pick_req = (drain_r == DRAIN_IDLE) ? (ready_live | ready_dead) : '0;

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pick_req),
      .i_advance  (pick_done),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_idx),
      .o_valid    (pick_any)
  );

  assign discard = pick_any && !i_live[pick_idx];
  assign read_slot = (drain_r == DRAIN_IDLE) ? pick_idx : drain_slot_r;
  assign read_bank = head_lane[read_slot];
  assign read_row = {read_slot, i_read_row[read_slot][read_bank]};
  assign read_en = (pick_any && i_live[pick_idx]) || drain_r == DRAIN_NEXT;
  assign read_taken = read_en && buf_re[read_bank];
  assign pick_done = discard || (drain_r == DRAIN_IDLE && read_taken);
  assign node_done  = drain_r == DRAIN_DATA && i_wr_data_ready &&
      (NODE_BEATS == 1 || beat_r == beat_t'(NODE_BEATS - 1));

  // While a node of a run is sent, the run's next node is read ahead, so the
  // run streams a beat a cycle. Until the head steps, the node being sent
  // still holds its row, so a next node in the same bank is one row further.
  // The read is not made on a node's last beat, so it is always in hand when
  // that beat leaves, and a node whose read met buffer writes until then is
  // read in DRAIN_NEXT instead.
  assign fetch_req = drain_r == DRAIN_DATA && run_left_r > run_t'(1) && !fetch_read_r &&
      !fetch_valid_r && (NODE_BEATS > 1 && beat_r != beat_t'(NODE_BEATS - 1));
  assign fetch_bank = next_lane[drain_slot_r];
  assign fetch_row = {
    drain_slot_r, i_read_row[drain_slot_r][fetch_bank] + SLOT_ROW_W'(fetch_bank == drain_bank_r)
  };
  assign fetch_taken = fetch_req && buf_re[fetch_bank];
  assign fetch_use = node_done && run_left_r > run_t'(1) && (fetch_valid_r || fetch_read_r);
  assign fetch_node = fetch_valid_r ? fetch_r : buf_rdata[fetch_bank_r];

  // A write above its slot's floor can wait at the port for the shared IDs
  // of every client. It is withdrawn after WITHDRAW_WAIT cycles while a run
  // of another slot would go below its floor, and its nodes stay at the head
  // of its queue while the floor write goes ahead.
  always_comb begin
    floor_waits = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_idx_t'(slot) != drain_slot_r && ready_live[slot] && !floor_held[slot]) begin
        floor_waits = 1'b1;
      end
    end
  end

  assign withdraw = drain_r == DRAIN_REQ && !i_wr_req_ready && req_above_r &&
      req_wait_r == wait_t'(WITHDRAW_WAIT) && floor_waits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_read_r  <= 1'b0;
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_read_r <= fetch_taken;
      if (fetch_use) fetch_valid_r <= 1'b0;
      else if (fetch_read_r) fetch_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_taken) fetch_bank_r <= fetch_bank;
    if (fetch_read_r && !fetch_use) fetch_r <= buf_rdata[fetch_bank_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r    <= DRAIN_IDLE;
      in_burst_r <= 1'b0;
      run_left_r <= '0;
      beat_r     <= '0;
    end else begin
      case (drain_r)
        DRAIN_IDLE: begin
          if (read_taken) begin
            drain_r    <= DRAIN_READ;
            in_burst_r <= 1'b0;
          end
        end
        DRAIN_READ: drain_r <= in_burst_r ? DRAIN_DATA : DRAIN_HOLD;
        DRAIN_HOLD: drain_r <= i_live[drain_slot_r] ? DRAIN_REQ : DRAIN_IDLE;
        DRAIN_REQ: begin
          if (i_wr_req_ready) begin
            drain_r    <= DRAIN_DATA;
            in_burst_r <= 1'b1;
            run_left_r <= run_len_r;
            beat_r     <= '0;
          end else if (withdraw) begin
            drain_r <= DRAIN_IDLE;
          end
        end
        DRAIN_NEXT: if (read_taken) drain_r <= DRAIN_READ;
        DRAIN_DATA: begin
          if (i_wr_data_ready) beat_r <= beat_r + 1'b1;
          if (node_done) begin
            run_left_r <= run_left_r - 1'b1;
            if (run_left_r == run_t'(1)) drain_r <= DRAIN_IDLE;
            else if (!fetch_use) drain_r <= DRAIN_NEXT;
          end
        end
        default:    drain_r <= DRAIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_r == DRAIN_IDLE && read_taken) drain_slot_r <= pick_idx;
    if (read_taken) drain_bank_r <= read_bank;
    if (fetch_use) drain_bank_r <= fetch_bank_r;
    if (drain_r == DRAIN_READ) node_r <= buf_rdata[drain_bank_r];
    if (fetch_use) node_r <= fetch_node;
    if (drain_r == DRAIN_HOLD) run_len_r <= run_avail[drain_slot_r];
    if (drain_r == DRAIN_HOLD) req_addr_r <= mhj_pkg::node_addr(i_scratch_base, node_r.ptr);
    if (drain_r == DRAIN_HOLD) req_above_r <= floor_held[drain_slot_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drain_r != DRAIN_REQ) req_wait_r <= '0;
    else if (req_wait_r != wait_t'(WITHDRAW_WAIT)) req_wait_r <= req_wait_r + 1'b1;
  end

  always_comb begin
    mhj_pkg::node_t packed_node;
    packed_node = mhj_pkg::node_pack(
      '{
          key: node_r.key,
          row: node_r.row,
          match: node_r.match,
          next: node_r.next,
          index: node_r.index
      }
    );

    o_wr_req_valid = drain_r == DRAIN_REQ;
    o_wr_req = '0;
    o_wr_req.addr = req_addr_r;
    o_wr_req.len = len_t'(int'(run_len_r) * NODE_BEATS - 1);
    o_wr_req.tag = '{slot: mhj_pkg::slot_t'(drain_slot_r), epoch: i_epoch[drain_slot_r]};
    o_wr_req.ctx = i_slot_job[drain_slot_r].ctx;
    o_wr_req.host = 1'b0;
    o_wr_req.scratch = 1'b1;
    o_wr_req.user = mhj_pkg::MEM_USER_W'(drain_slot_r);
    o_wr_req.user[USER_ABOVE] = req_above_r;
    o_wr_req.above_floor = req_above_r;

    o_wr_data_valid = drain_r == DRAIN_DATA;
    o_wr_data = packed_node[int'(beat_r)*AXI_DW+:AXI_DW];
    o_wr_strb = '1;
  end

  // ===========================================================================
  // Queue steps
  // ===========================================================================

  assign o_step      = discard || node_done;
  assign o_step_slot = discard ? pick_idx : drain_slot_r;
  assign o_step_lane = discard ? head_lane[pick_idx] : drain_bank_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || i_slot_clear[slot] || i_restart[slot]) begin
        head_low_r[slot] <= '0;
      end else if (o_step && o_step_slot == slot_idx_t'(slot)) begin
        head_low_r[slot] <= head_low_r[slot] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Write share of each slot, and restarts
  // ===========================================================================

  logic      req_take;
  slot_idx_t resp_slot;
  logic      resp_above;

  assign req_take   = o_wr_req_valid && i_wr_req_ready;
  assign resp_slot  = slot_idx_t'(i_wr_resp_user);
  assign resp_above = i_wr_resp_user[USER_ABOVE];

  mhj_ht_write_share #(
      .SLOTS     (SLOTS),
      .CLIENT_CAP(CLIENT_CAP),
      .COUNT_W   (OUT_W)
  ) u_share (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot_clear(i_slot_clear),
      .i_take      (req_take),
      .i_take_slot (drain_slot_r),
      .i_take_above(req_above_r),
      .i_resp      (i_wr_resp_valid),
      .i_resp_slot (resp_slot),
      .i_resp_above(resp_above),
      .o_floor_held(floor_held),
      .o_held      (held),
      .o_id_ok     (id_ok)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= '1;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_slot_clear[slot]) begin
          restart_r[slot] <= 1'b1;
        end else begin
          if (req_take && drain_slot_r == slot_idx_t'(slot)) restart_r[slot] <= 1'b0;

          // the next partition's first write waits for every earlier one
          if (i_restart[slot]) restart_r[slot] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_drain_hold[slot] = drain_r != DRAIN_IDLE && drain_slot_r == slot_idx_t'(slot);
      o_writes_out[slot] = held[slot] != '0;
    end
  end

  // The memory port ends the job on an error response, so only the count
  // matters here.
  /* verilator lint_off UNUSEDSIGNAL */  // error flag, spare user bits, grant vector
  logic unused_resp;
  assign unused_resp = i_wr_resp_err ^ (|i_wr_resp_user[USER_ABOVE-1:SLOT_IDX_W]) ^ (|pick_grant);
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready && !withdraw |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_withdraw_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      withdraw |-> o_wr_req.above_floor && !i_wr_req_ready);

  a_pick_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_any |-> drain_r == DRAIN_IDLE && (ready_live[pick_idx] || ready_dead[pick_idx]));

  a_req_in_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req_valid |-> id_ok[drain_slot_r]);

  a_fetch_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_read_r || fetch_valid_r |-> drain_r == DRAIN_DATA && run_left_r > run_t'(1));

  a_fetch_next_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_use |=> node_r.index == $past(
      node_r.index
  ) + 1'b1);

  a_run_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> run_len_r != '0 && int'(run_len_r) <= RUN_MAX);

  // Picks of other slots while a slot's run may leave. Round robin passes it
  // over at most SLOTS - 1 times.
  int passed_over_r[SLOTS];

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || !(ready_live[slot] || ready_dead[slot]) ||
          (pick_done && pick_idx == slot_idx_t'(slot))) begin
        passed_over_r[slot] <= 0;
      end else if (pick_done) begin
        passed_over_r[slot] <= passed_over_r[slot] + 1;
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    // a new job's first log write follows every write of the previous one
    a_restart_after_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_take && drain_slot_r == slot_idx_t'(slot) && restart_r[slot] |->
        held[slot] == '0);

    a_pick_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over_r[slot] < SLOTS);
  end
`endif

endmodule
