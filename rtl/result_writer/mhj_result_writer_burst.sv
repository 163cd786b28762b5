// =============================================================================
// mhj_result_writer_burst.sv : burst staging buffer and write client
// =============================================================================

module mhj_result_writer_burst
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int SLOTS = num_slots(BUILD),
    localparam int AXI_DW = axi_data_w(BUILD),
    localparam int BEAT_UNITS = AXI_DW / OUT_UNIT_W
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  slot_job_t                          i_slot_job     [SLOTS],
    input  slot_state_t                        i_slot_state   [SLOTS],
    input  logic        [     SLOTS-1:0]       i_slot_clear,
    input  logic                               i_beat_valid,
    output logic                               o_beat_ready,
    input  slot_t                              i_beat_slot,
    input  epoch_t                             i_beat_epoch,
    input  addr_t                              i_beat_addr,
    input  logic        [BEAT_UNITS-1:0][63:0] i_beat_units,
    input  logic        [BEAT_UNITS-1:0]       i_beat_mask,
    input  logic                               i_beat_has_data,
    input  logic                               i_beat_close,
    output logic                               o_wr_req_valid,
    input  logic                               i_wr_req_ready,
    output mem_req_t                           o_wr_req,
    output logic                               o_wr_data_valid,
    input  logic                               i_wr_data_ready,
    output logic        [    AXI_DW-1:0]       o_wr_data,
    output logic        [  AXI_DW/8-1:0]       o_wr_strb,
    input  logic                               i_wr_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot of the user field is needed
    input  logic        [          15:0]       i_wr_resp_user,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               i_check_valid,
    input  logic                               i_check_pass,
    /* verilator lint_off UNUSEDSIGNAL */  // read by an assertion only
    input  logic        [          15:0]       i_check_user,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [     SLOTS-1:0][63:0] o_units_written,
    output logic        [     SLOTS-1:0]       o_slot_busy,
    output logic        [     SLOTS-1:0]       o_slot_room
);

  // ===========================================================================
  // Buffer geometry
  // ===========================================================================

  // The buffer is cut into segments of one 1 KiB aligned address window, so a
  // burst never passes 1 KiB and never crosses a 4 KiB boundary.
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_LSB = $clog2(BEAT_BYTES);
  localparam int SEG_BEATS = MAX_WR_BYTES / BEAT_BYTES;
  localparam int OFFSET_W = $clog2(SEG_BEATS);
  localparam int SEGMENTS = (BUILD == BUILD_SMALL) ? 4 : 8;
  localparam int SEG_W = $clog2(SEGMENTS);
  localparam int BUF_DEPTH = SEGMENTS * SEG_BEATS;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int UNITS_W = $clog2(SEG_BEATS * BEAT_UNITS + 1);
  localparam int BEAT_COUNT_W = $clog2(BEAT_UNITS + 1);
  localparam int BURSTS_W = $clog2(SEGMENTS + 1);
  localparam int SLOT_INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int W_DEPTH = 4;
  localparam int SENT_DEPTH = 2;
  localparam int COUNT_W = $clog2(W_DEPTH + 1);
  localparam int CREDIT_W = $clog2(W_DEPTH + SENT_DEPTH + 2);
  localparam int CHECK_DEPTH = 4;
  localparam int CHECK_W = $clog2(CHECK_DEPTH + 1);

  // Write IDs of the client, shared among the slots as the port shares its
  // IDs among the clients. A slot has a floor of one request, and its cap is
  // the client cap less the other slots' floors.
  localparam int CLIENT_CAP = mhj_mem_port_pkg::wr_credit(BUILD, WR_RESULT);
  localparam int SLOT_CAP = CLIENT_CAP - (SLOTS - 1);
  localparam int ABOVE_CAP = CLIENT_CAP - SLOTS;
  localparam int HELD_W = $clog2(SLOT_CAP + 1);

  // Result units of a slot that can still reach the buffer once its room is
  // withdrawn: two input beats ahead of the hash table, its dispatch window,
  // the lookups its result credits allow, six beats between the table's output
  // register and the packer's split register, the packer's piece, output
  // and partial beats, and the chain engine's pairs past its node step.
  localparam int ADMIT_LOOKUPS = 2 * num_lanes(BUILD) + mhj_ht_pkg::WINDOW_ENTRIES +
      num_lanes(BUILD) * mhj_ht_pkg::QUEUE_DEPTH;
  localparam int PATH_BEATS = 6;
  localparam int ROOM_UNITS = (ADMIT_LOOKUPS + PATH_BEATS * num_lanes(BUILD)) * OUT_UNITS +
      3 * BEAT_UNITS + mhj_ht_chain_pkg::ROOM_PAIRS;

  // Those units fill at most ROOM_BEATS beats, which can open one burst more
  // than they fill, and the room register adds the burst of one cycle.
  localparam int ROOM_BEATS = (ROOM_UNITS + BEAT_UNITS - 1) / BEAT_UNITS + 1;
  localparam int ROOM_BURSTS = (ROOM_BEATS + SEG_BEATS - 1) / SEG_BEATS + 2;
  localparam int ROOM_LIMIT = ABOVE_CAP - ROOM_BURSTS;

  // A sort's record beats meet the room at the result multiplexer, so fewer
  // units follow a falling room: two beats in its record buffer, two in the
  // packer's input queue, the split register, and the packer's piece, output
  // and partial beats.
  localparam int SORT_ROOM_UNITS = 5 * num_lanes(BUILD) * OUT_UNITS + 3 * BEAT_UNITS;
  localparam int SORT_ROOM_BEATS = (SORT_ROOM_UNITS + BEAT_UNITS - 1) / BEAT_UNITS + 1;
  localparam int SORT_ROOM_BURSTS = (SORT_ROOM_BEATS + SEG_BEATS - 1) / SEG_BEATS + 2;
  localparam int SORT_ROOM_LIMIT = ABOVE_CAP - SORT_ROOM_BURSTS;
  localparam int DEMAND_W = $clog2(SLOTS * (ABOVE_CAP + SEGMENTS + 1) + 1);

  // A join slot whose responses have stopped keeps below its own share, the
  // join limit divided among the slots and rounded up, so that with every
  // other slot held at it the last slot still has requests within the room.
  // A response lifts the share, because a slot at the probe rate needs more
  // writes in flight.
  localparam int JOIN_SHARE = (ROOM_LIMIT + SLOTS - 1) / SLOTS;
  localparam int ANSWER_WINDOW = 1024;
  localparam int QUIET_W = $clog2(ANSWER_WINDOW + 1);

  typedef logic [DEMAND_W-1:0] demand_t;
  typedef logic [QUIET_W-1:0] quiet_t;

  // The request's user field is {above_floor, slot, epoch}.
  localparam int USER_SLOT_LSB = EPOCH_W;
  localparam int USER_ABOVE = EPOCH_W + SLOT_W;

  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [AXI_DW-1:0] beat_data_t;
  typedef logic [SEG_W-1:0] seg_t;

  typedef struct packed {
    seg_t                  seg;
    slot_t                 slot;
    epoch_t                epoch;
    addr_t                 addr;
    offset_t               last;
    logic [UNITS_W-1:0]    unit_count;
    logic [BEAT_UNITS-1:0] first_mask;
    logic [BEAT_UNITS-1:0] last_mask;
  } burst_t;

  typedef struct packed {
    logic [AXI_DW-1:0]     data;
    logic [BEAT_UNITS-1:0] mask;
    logic                  last;
    slot_t                 slot;
  } w_entry_t;

  typedef struct packed {
    slot_t              slot;
    logic [UNITS_W-1:0] unit_count;
  } check_entry_t;

  // ===========================================================================
  // Open segment per slot
  // ===========================================================================

  logic    [       SLOTS-1:0]                 open_valid_r;
  seg_t    [       SLOTS-1:0]                 open_seg_r;
  epoch_t  [       SLOTS-1:0]                 open_epoch_r;
  addr_t   [       SLOTS-1:0]                 open_addr_r;
  offset_t [       SLOTS-1:0]                 open_last_r;
  logic    [       SLOTS-1:0][   UNITS_W-1:0] open_units_r;
  logic    [       SLOTS-1:0][BEAT_UNITS-1:0] open_first_mask_r;
  logic    [       SLOTS-1:0][BEAT_UNITS-1:0] open_last_mask_r;
  logic    [    SEGMENTS-1:0]                 free_r;

  logic                                       beat_live_now;
  logic                                       beat_open;
  seg_t                                       free_seg;
  logic                                       free_any;
  logic                                       ram_wr_ready;
  logic                                       beat_fire;
  logic                                       beat_write;
  seg_t                                       beat_seg;
  offset_t                                    beat_offset;
  logic    [BEAT_COUNT_W-1:0]                 beat_count;
  logic                                       close_push;
  burst_t                                     close_burst;

  logic    [SLOT_INDEX_W-1:0]                 beat_index;

  assign beat_index    = i_beat_slot[SLOT_INDEX_W-1:0];
  assign beat_live_now = slot_set#(SLOTS)::tag_live(i_slot_state, '0, {i_beat_slot, i_beat_epoch});
  assign beat_open     = open_valid_r[beat_index];
  assign beat_offset   = i_beat_addr[BEAT_LSB+:OFFSET_W];
  assign free_any      = |free_r;

  always_comb begin
    free_seg = '0;
    for (int seg = SEGMENTS - 1; seg >= 0; seg--) begin
      if (free_r[seg]) free_seg = seg_t'(seg);
    end
    beat_count = '0;
    for (int place = 0; place < BEAT_UNITS; place++) begin
      beat_count = beat_count + BEAT_COUNT_W'(i_beat_mask[place]);
    end
  end

  // Close-only items and beats of dead jobs are always taken.
  always_comb begin
    if (!i_beat_has_data || !beat_live_now) o_beat_ready = 1'b1;
    else o_beat_ready = ram_wr_ready && (beat_open || free_any);
  end

  assign beat_fire  = i_beat_valid && o_beat_ready;
  assign beat_write = beat_fire && i_beat_has_data && beat_live_now;
  assign beat_seg   = beat_open ? open_seg_r[beat_index] : free_seg;

  always_comb begin
    close_burst = '0;
    close_push  = 1'b0;
    if (beat_write) begin
      close_push = i_beat_close || (beat_offset == offset_t'(SEG_BEATS - 1));
      close_burst.seg = beat_seg;
      close_burst.slot = i_beat_slot;
      close_burst.epoch = i_beat_epoch;
      close_burst.addr = beat_open ? open_addr_r[beat_index] : i_beat_addr;
      close_burst.last       = beat_offset - (beat_open ?
          open_addr_r[beat_index][BEAT_LSB+:OFFSET_W] : beat_offset);
      close_burst.unit_count = (beat_open ? open_units_r[beat_index] : '0) + UNITS_W'(beat_count);
      close_burst.first_mask = beat_open ? open_first_mask_r[beat_index] : i_beat_mask;
      close_burst.last_mask = i_beat_mask;
    end else if (beat_fire && !i_beat_has_data && beat_open) begin
      close_push = 1'b1;
      close_burst.seg = open_seg_r[beat_index];
      close_burst.slot = i_beat_slot;
      close_burst.epoch = open_epoch_r[beat_index];
      close_burst.addr = open_addr_r[beat_index];
      close_burst.last = open_last_r[beat_index] - open_addr_r[beat_index][BEAT_LSB+:OFFSET_W];
      close_burst.unit_count = open_units_r[beat_index];
      close_burst.first_mask = open_first_mask_r[beat_index];
      close_burst.last_mask = open_last_mask_r[beat_index];
    end
  end

  // ===========================================================================
  // Burst buffer
  // ===========================================================================

  logic                  ram_rd_en;
  logic [BUF_ADDR_W-1:0] ram_rd_addr;
  logic [    AXI_DW-1:0] ram_rd_data;

  mhj_banked_ram #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DW)
  ) u_buffer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(beat_write),
      .o_wr_ready(ram_wr_ready),
      .i_wr_addr ({beat_seg, beat_offset}),
      .i_wr_data (beat_data_t'(i_beat_units)),
      .i_rd_en   (ram_rd_en),
      .i_rd_addr (ram_rd_addr),
      .o_rd_data (ram_rd_data)
  );

  // ===========================================================================
  // Closed bursts, one list a slot
  // ===========================================================================

  // Each closed burst holds one segment, so its descriptor is kept by segment
  // and the lists carry segment numbers only.
  burst_t                    desc_r      [SEGMENTS];
  burst_t                    list_head   [   SLOTS];
  seg_t                      list_seg    [   SLOTS];
  logic   [       SLOTS-1:0] list_valid;
  logic   [       SLOTS-1:0] list_ready;
  logic   [       SLOTS-1:0] list_pop;
  logic   [       SLOTS-1:0] list_dead;
  logic   [       SLOTS-1:0] list_drop;
  logic   [       SLOTS-1:0] list_open;
  logic   [       SLOTS-1:0] floor_ready;
  logic   [       SLOTS-1:0] above_ready;
  logic   [       SLOTS-1:0] pick_req;
  logic   [       SLOTS-1:0] close_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // the index names the pick
  logic   [       SLOTS-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [SLOT_INDEX_W-1:0] pick_index;
  logic                      pick_valid;
  logic                      floor_waits;
  logic   [       SLOTS-1:0] floor_held;
  logic   [      HELD_W-1:0] held        [   SLOTS];
  logic   [       SLOTS-1:0] id_ok;
  logic                      sent_ready;
  logic                      check_ready;

  always_ff @(posedge i_clk) begin
    if (close_push) desc_r[close_burst.seg] <= close_burst;
  end

  logic [SLOTS-1:0][$clog2(SEGMENTS + 1)-1:0] list_count;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_list
    assign close_slot[slot] = close_push && close_burst.slot == slot_t'(slot);

    mhj_fifo #(
        .WIDTH(SEG_W),
        .DEPTH(SEGMENTS)
    ) u_closed (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(close_slot[slot]),
        .o_ready(list_ready[slot]),
        .i_data (close_burst.seg),
        .o_valid(list_valid[slot]),
        .i_ready(list_pop[slot]),
        .o_data (list_seg[slot]),
        .o_count(list_count[slot])
    );
  end

  // ===========================================================================
  // Floor and share a slot
  // ===========================================================================

  logic offer_valid_r;
  logic offer_above_r;
  slot_t offer_slot_r;
  logic [SLOT_INDEX_W-1:0] offer_index;
  logic fire;
  /* verilator lint_off UNUSEDSIGNAL */  // only the slot and floor bit of the user field
  mem_req_t offer_req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic resp_above;
  slot_t resp_slot;

  assign offer_index = offer_slot_r[SLOT_INDEX_W-1:0];
  assign resp_slot   = i_wr_resp_user[USER_SLOT_LSB+:SLOT_W];
  assign resp_above  = i_wr_resp_user[USER_ABOVE];

  mhj_ht_write_share #(
      .SLOTS     (SLOTS),
      .CLIENT_CAP(CLIENT_CAP),
      .COUNT_W   (HELD_W)
  ) u_share (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot_clear(i_slot_clear),
      .i_take      (fire),
      .i_take_slot (offer_index),
      .i_take_above(offer_above_r),
      .i_resp      (i_wr_resp_valid),
      .i_resp_slot (resp_slot[SLOT_INDEX_W-1:0]),
      .i_resp_above(resp_above),
      .o_floor_held(floor_held),
      .o_held      (held),
      .o_id_ok     (id_ok)
  );

  // ===========================================================================
  // Pick
  // ===========================================================================

  // Dead heads leave at once, except the offered one, which waits for its
  // request to be accepted or withdrawn. The offered slot takes no part in
  // the pick, and floor requests go ahead of requests above the floors.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      list_head[slot] = desc_r[list_seg[slot]];
      list_dead[slot] = list_valid[slot] && !beat_live(i_slot_state[slot], list_head[slot].epoch);
      list_open[slot] = !(offer_valid_r && offer_slot_r == slot_t'(slot));
      list_drop[slot] = list_dead[slot] && list_open[slot];
      floor_ready[slot] = list_valid[slot] && !list_dead[slot] && list_open[slot] &&
          !floor_held[slot];
      above_ready[slot] = list_valid[slot] && !list_dead[slot] && list_open[slot] &&
          floor_held[slot] && id_ok[slot];
    end
  end

  assign floor_waits = |floor_ready;
  assign pick_req    = floor_waits ? floor_ready : above_ready;

  // ===========================================================================
  // Request register
  // ===========================================================================

  // A request takes its place in the W order only once the port accepts it,
  // so a request above a floor can be withdrawn while it waits for the
  // port's shared part. It is withdrawn for another slot's floor request, for
  // a dead job, and when its own slot's floor request has returned. A floor
  // request stays until accepted, and so does any request of a dead job that
  // the port may already have seen.
  burst_t offer_burst_r;
  logic   offer_dead;
  logic   withdraw;
  logic   offer_load;

  assign fire = offer_valid_r && i_wr_req_ready;
  assign offer_dead = !beat_live(i_slot_state[offer_index], offer_burst_r.epoch);
  assign withdraw = offer_valid_r && offer_above_r && !i_wr_req_ready &&
      (floor_waits || offer_dead || !floor_held[offer_index]);

  // The register is not loaded in the cycle of an acceptance, so the share's
  // counts already hold every accepted request when the next one is picked.
  assign offer_load = pick_valid && (!offer_valid_r || withdraw) && sent_ready && check_ready;
  assign list_pop = list_drop | ({SLOTS{fire}} & ~list_open);

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pick_req),
      .i_advance  (offer_load),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_index),
      .o_valid    (pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
    end else if (offer_load) begin
      offer_valid_r <= 1'b1;
    end else if (fire || withdraw) begin
      offer_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer_load) begin
      offer_slot_r <= slot_t'(pick_index);
      offer_above_r <= floor_held[pick_index];
      offer_burst_r <= list_head[pick_index];
      offer_req_r.addr <= list_head[pick_index].addr;
      offer_req_r.len <= MEM_LEN_W'(list_head[pick_index].last);
      offer_req_r.tag <= '{slot: list_head[pick_index].slot, epoch: list_head[pick_index].epoch};
      offer_req_r.ctx <= i_slot_job[pick_index].ctx;
      offer_req_r.host <= 1'b0;
      offer_req_r.scratch <= 1'b0;
      offer_req_r.above_floor <= floor_held[pick_index];
      offer_req_r.user <= MEM_USER_W'({
        floor_held[pick_index], list_head[pick_index].slot, list_head[pick_index].epoch
      });
    end
  end

  assign o_wr_req_valid = offer_valid_r && i_rst_n;
  assign o_wr_req       = offer_req_r;

  // ===========================================================================
  // Accepted bursts
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // its epoch and count went with the request
  burst_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_valid;
  logic head_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // readiness is enough
  logic [$clog2(SENT_DEPTH + 1)-1:0] sent_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mhj_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(SENT_DEPTH)
  ) u_sent (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(fire),
      .o_ready(sent_ready),
      .i_data (offer_burst_r),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(sent_count)
  );

  // ===========================================================================
  // Read ahead into the W queue
  // ===========================================================================

  offset_t                  read_beat_r;
  logic                     head_read;
  logic                     head_last;
  logic                     w_room;
  logic                     read_valid_r;
  logic                     read_last_r;
  logic    [BEAT_UNITS-1:0] read_mask_r;
  slot_t                    read_slot_r;
  logic    [   COUNT_W-1:0] w_count;

  assign w_room = (w_count + count_t'(read_valid_r)) < count_t'(W_DEPTH);
  assign head_read = head_valid && w_room;
  assign head_last = (read_beat_r == head.last);
  assign head_pop = head_read && head_last;

  assign ram_rd_en = head_read;
  assign ram_rd_addr = {head.seg, head.addr[BEAT_LSB+:OFFSET_W] + read_beat_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_beat_r  <= '0;
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= head_read;
      if (head_pop) read_beat_r <= '0;
      else if (head_read) read_beat_r <= read_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_read) begin
      read_last_r <= head_last;
      read_mask_r <= ((read_beat_r == '0) ? head.first_mask : '1) &
                     (head_last ? head.last_mask : '1);
      read_slot_r <= head.slot;
    end
  end

  // ===========================================================================
  // W queue
  // ===========================================================================

  w_entry_t                w_in;
  w_entry_t                w_head;
  logic                    w_valid;
  logic                    w_ready;
  logic                    w_pop;
  logic     [CREDIT_W-1:0] credit_r;

  assign w_in = '{data: ram_rd_data, mask: read_mask_r, last: read_last_r, slot: read_slot_r};

  mhj_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(read_valid_r),
      .o_ready(w_ready),
      .i_data (w_in),
      .o_valid(w_valid),
      .i_ready(w_pop),
      .o_data (w_head),
      .o_count(w_count)
  );

  assign o_wr_data_valid = w_valid && (credit_r != '0) && i_rst_n;
  assign o_wr_data = w_head.data;
  assign w_pop = o_wr_data_valid && i_wr_data_ready;

  always_comb begin
    for (int place = 0; place < BEAT_UNITS; place++) begin
      o_wr_strb[place*8+:8] = {8{w_head.mask[place]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credit_r <= '0;
    else credit_r <= credit_r + CREDIT_W'(fire) - CREDIT_W'(w_pop && w_head.last);
  end

  // ===========================================================================
  // Window check results, in request order
  // ===========================================================================

  check_entry_t               check_in;
  check_entry_t               check_head;
  logic                       check_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // readiness is enough
  logic         [CHECK_W-1:0] check_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign check_in = '{slot: offer_slot_r, unit_count: offer_burst_r.unit_count};

  mhj_fifo #(
      .WIDTH($bits(check_entry_t)),
      .DEPTH(CHECK_DEPTH)
  ) u_check_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(fire),
      .o_ready(check_ready),
      .i_data (check_in),
      .o_valid(check_valid),
      .i_ready(i_check_valid),
      .o_data (check_head),
      .o_count(check_count)
  );

  // ===========================================================================
  // Segment, burst and unit bookkeeping
  // ===========================================================================

  logic [   SLOTS-1:0][BURSTS_W-1:0] bursts_r;
  logic [   SLOTS-1:0][        63:0] units_written_r;
  logic [   SLOTS-1:0][ CHECK_W-1:0] checks_r;
  logic [   SLOTS-1:0]               refused_r;
  logic [SEGMENTS-1:0]               free_nxt;
  logic [   SLOTS-1:0]               open_release;

  // An open segment of a dead job or a cleared slot goes back to the pool.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      open_release[slot] = open_valid_r[slot] &&
          (i_slot_clear[slot] || (!beat_live(i_slot_state[slot], open_epoch_r[slot]) &&
                                  !(i_beat_valid && i_beat_slot == slot_t'(slot))));
    end
    free_nxt = free_r;
    if (beat_write && !beat_open) free_nxt[free_seg] = 1'b0;
    if (head_pop) free_nxt[head.seg] = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (list_drop[slot]) free_nxt[list_seg[slot]] = 1'b1;
      if (open_release[slot]) free_nxt[open_seg_r[slot]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_r <= '1;
    else free_r <= free_nxt;
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n) begin
        open_valid_r[slot]    <= 1'b0;
        bursts_r[slot]        <= '0;
        units_written_r[slot] <= '0;
        checks_r[slot]        <= '0;
        refused_r[slot]       <= 1'b0;
      end else begin
        bursts_r[slot] <= bursts_r[slot]
            + BURSTS_W'(close_push && close_burst.slot == slot_t'(slot))
            - BURSTS_W'(list_drop[slot])
            - BURSTS_W'(w_pop && w_head.last && w_head.slot == slot_t'(slot));

        checks_r[slot] <= checks_r[slot]
            + CHECK_W'(fire && offer_slot_r == slot_t'(slot))
            - CHECK_W'(i_check_valid && check_head.slot == slot_t'(slot));

        // rows stop at the first refusal
        if (i_check_valid && check_head.slot == slot_t'(slot)) begin
          if (!i_check_pass) refused_r[slot] <= 1'b1;
          else if (!refused_r[slot]) begin
            units_written_r[slot] <= units_written_r[slot] + 64'(check_head.unit_count);
          end
        end

        if (i_slot_clear[slot]) begin
          units_written_r[slot] <= '0;
          refused_r[slot]       <= 1'b0;
        end

        if (open_release[slot]) open_valid_r[slot] <= 1'b0;

        if (beat_write && i_beat_slot == slot_t'(slot)) begin
          open_valid_r[slot] <= !close_push;
        end else if (close_push && close_burst.slot == slot_t'(slot)) begin
          open_valid_r[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (beat_write && i_beat_slot == slot_t'(slot)) begin
        if (!beat_open) begin
          open_seg_r[slot]        <= free_seg;
          open_epoch_r[slot]      <= i_beat_epoch;
          open_addr_r[slot]       <= i_beat_addr;
          open_first_mask_r[slot] <= i_beat_mask;
        end
        open_units_r[slot]     <= close_burst.unit_count;
        open_last_r[slot]      <= beat_offset;
        open_last_mask_r[slot] <= i_beat_mask;
      end
    end
  end

  // ===========================================================================
  // Room by slot
  // ===========================================================================

  // Slots have room while the bursts their results can still open find
  // requests above the floors. A slot that holds nothing also has room,
  // because its results then leave through its own floor.
  demand_t [  SLOTS-1:0] pending;
  demand_t [  SLOTS-1:0] room_limit;
  demand_t [  SLOTS-1:0] above_demand;
  demand_t               demand_sum;
  logic    [  SLOTS-1:0] slot_empty;
  logic    [  SLOTS-1:0] slot_sort;
  logic    [  SLOTS-1:0] answered;
  logic    [  SLOTS-1:0] share_ok;
  logic    [  SLOTS-1:0] room_r;
  quiet_t                quiet_r      [SLOTS];

  // Cycles with requests held since the slot's last response, held at the
  // window. The count stands still while the slot holds nothing. A new job
  // starts at the window, so it keeps to the share until its first response.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || i_slot_clear[slot]) begin
        quiet_r[slot] <= quiet_t'(ANSWER_WINDOW);
      end else if (i_wr_resp_valid && resp_slot == slot_t'(slot)) begin
        quiet_r[slot] <= '0;
      end else if (held[slot] != '0 && quiet_r[slot] != quiet_t'(ANSWER_WINDOW)) begin
        quiet_r[slot] <= quiet_r[slot] + 1'b1;
      end
    end
  end

  always_comb begin
    demand_sum = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      pending[slot] = demand_t'(list_count[slot]) + demand_t'(open_valid_r[slot]);
      above_demand[slot] = demand_t'(held[slot]) - demand_t'(floor_held[slot]) + pending[slot] -
          demand_t'(!floor_held[slot] && pending[slot] != '0);
      slot_empty[slot] = held[slot] == '0 && list_count[slot] == '0;
      slot_sort[slot] = i_slot_job[slot].plan.op == OP_SORT;
      room_limit[slot] = slot_sort[slot] ? demand_t'(SORT_ROOM_LIMIT) : demand_t'(ROOM_LIMIT);
      answered[slot] = quiet_r[slot] != quiet_t'(ANSWER_WINDOW);
      share_ok[slot] = slot_sort[slot] || answered[slot] ||
          above_demand[slot] < demand_t'(JOIN_SHARE);
      demand_sum = demand_sum + above_demand[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        room_r[slot] <= (demand_sum <= room_limit[slot] && share_ok[slot]) || slot_empty[slot] ||
            !beat_live(i_slot_state[slot], i_slot_state[slot].epoch);
      end
    end
  end

  assign o_slot_room = room_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_units_written[slot] = units_written_r[slot];
      o_slot_busy[slot] = open_valid_r[slot] || (bursts_r[slot] != '0) || (checks_r[slot] != '0);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_closed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (close_slot & ~list_ready) == '0);

  a_load_in_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_load |-> id_ok[pick_index] && !list_dead[pick_index] && list_open[pick_index]);

  a_offer_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_valid_r |-> list_valid[offer_index] && list_seg[offer_index] == offer_burst_r.seg);

  a_floor_offer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_valid_r && !offer_above_r && !i_wr_req_ready |=> offer_valid_r && !offer_above_r &&
      $stable(offer_slot_r));

  a_floor_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_load && floor_held[pick_index] |-> !floor_waits);

  a_check_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check_valid |-> check_valid && i_check_user[USER_SLOT_LSB+:SLOT_W] == check_head.slot);

  localparam int LAST_SHARE = ROOM_LIMIT - (SLOTS - 1) * JOIN_SHARE;

  if (LAST_SHARE < 1 || SORT_ROOM_BURSTS > ROOM_BURSTS) begin : g_room_check
    $error("the room leaves fewer requests than the results past its gates");
  end

  a_fire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> check_ready && sent_ready);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    a_resp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_resp_valid && resp_slot == slot_t'(slot) && !i_slot_clear[slot] |->
        held[slot] != '0);

    a_clear_checked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_slot_clear[slot] |-> checks_r[slot] == '0 && !list_valid[slot]);
  end

  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |-> w_ready);

  // The first beat of an accepted burst reaches W three cycles after the
  // acceptance, ahead of the port's first data pull.
  localparam int W_WAIT_MAX = 3;
  int w_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || credit_r == '0 || o_wr_data_valid) w_wait_r <= 0;
    else w_wait_r <= w_wait_r + 1;
  end

  a_w_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_wait_r < W_WAIT_MAX);

  a_w_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid |-> credit_r != '0);

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(credit_r) <= W_DEPTH + SENT_DEPTH);

  a_seg_free_on_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_write && !beat_open |-> free_r[free_seg]);

  a_beat_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_write && beat_open |->
      i_beat_addr[ADDR_W-1:BEAT_LSB+OFFSET_W] ==
      open_addr_r[beat_index][ADDR_W-1:BEAT_LSB+OFFSET_W] &&
      beat_offset > open_last_r[beat_index]);

  a_req_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> (int'(o_wr_req.addr[11:0]) + (int'(o_wr_req.len) + 1) * BEAT_BYTES) <= PAGE_BYTES);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready && !o_wr_req.above_floor |=>
      o_wr_req_valid && $stable(o_wr_req));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(o_wr_data) &&
      $stable(o_wr_strb));
  // verilog_format: on
`endif

endmodule
