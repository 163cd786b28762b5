// =============================================================================
// mhj_mem_port_rob.sv : read reorder buffer and read delivery
// =============================================================================

module mhj_mem_port_rob #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    parameter int NRD = mhj_pkg::NUM_RD_CLIENTS,
    parameter int RD_CREDITS[NRD] = '{default: 2},
    parameter bit [NRD-1:0] RD_ARRIVAL = '0,
    // bit c set: read client c takes its blocks from the control pool
    parameter bit [NRD-1:0] RD_CONTROL = '0,
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int AXI_DW = mhj_pkg::axi_data_w(BUILD),
    localparam int RD_IDS = mhj_pkg::num_rd_ids(BUILD),
    localparam int ID_W = $clog2(RD_IDS),
    localparam int CLIENT_W = (NRD > 1) ? $clog2(NRD) : 1,
    localparam int BLOCK_BEATS = mhj_mem_port_pkg::BLOCK_BYTES / (AXI_DW / 8),
    localparam int MAX_TAKE = mhj_mem_port_pkg::RD_MAX_BYTES / mhj_mem_port_pkg::BLOCK_BYTES,
    localparam int TAKE_W = $clog2(MAX_TAKE + 1)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // allocation from the read issue stage
    input  logic                                           i_alloc_valid,
    input  logic                 [           CLIENT_W-1:0] i_alloc_client,
    input  logic                 [               ID_W-1:0] i_alloc_id,
    input  logic                                           i_alloc_refused,
    input  logic                 [ mhj_pkg::MEM_LEN_W-1:0] i_alloc_len,
    input  logic                                           i_alloc_host,
    input  mhj_pkg::job_tag_t                              i_alloc_tag,
    input  logic                 [mhj_pkg::MEM_USER_W-1:0] i_alloc_user,
    input  logic                                           i_alloc_shared,
    // blocks ready for in-order reads, and a block made ready, per pool
    output logic                 [             TAKE_W-1:0] o_blocks_avail,
    output logic                                           o_blocks_refill,
    output logic                 [             TAKE_W-1:0] o_control_blocks_avail,
    output logic                                           o_control_blocks_refill,
    // AXI4 read data
    input  logic                                           i_axi_rvalid,
    output logic                                           o_axi_rready,
    input  logic                 [  mhj_pkg::AXI_ID_W-1:0] i_axi_rid,
    input  logic                 [             AXI_DW-1:0] i_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
    input  logic                 [                    1:0] i_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mhj_pkg::slot_state_t                           i_slot_state   [SLOTS],
    // delivery
    output logic                 [                NRD-1:0] o_rd_valid,
    output logic                 [             AXI_DW-1:0] o_rd_data,
    output logic                                           o_rd_err,
    output logic                                           o_rd_last,
    output logic                 [                   15:0] o_rd_user,
    output logic                 [ mhj_pkg::RD_BEAT_W-1:0] o_rd_beat,
    // ID return, credit return and job accounting
    output logic                                           o_free_valid,
    output logic                 [               ID_W-1:0] o_free_id,
    output logic                 [                NRD-1:0] o_credit_return,
    output logic                 [                NRD-1:0] o_credit_shared,
    output logic                                           o_done_valid,
    output mhj_pkg::job_tag_t                              o_done_tag,
    // error response on a non-host read
    output logic                                           o_err_valid,
    output mhj_pkg::job_tag_t                              o_err_tag
);

  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int RD_BEATS = mhj_mem_port_pkg::RD_MAX_BYTES / BEAT_BYTES;
  localparam int BEAT_W = $clog2(RD_BEATS);
  localparam int COUNT_W = BEAT_W + 1;
  localparam int OFFSET_W = $clog2(BLOCK_BEATS);
  // Control blocks are numbered above the stream blocks, in the same RAM.
  localparam int STREAM_BLOCKS = mhj_mem_port_pkg::rob_bytes(BUILD) / mhj_mem_port_pkg::BLOCK_BYTES;
  localparam int CONTROL_BLOCKS = mhj_mem_port_pkg::rd_control_blocks(BUILD);
  localparam int BLOCKS = STREAM_BLOCKS + CONTROL_BLOCKS;
  localparam int BLOCK_W = $clog2(BLOCKS);
  localparam int STREAM_W = $clog2(STREAM_BLOCKS);
  localparam int CONTROL_W = $clog2(CONTROL_BLOCKS);
  localparam int RING_BEATS = mhj_mem_port_pkg::RING_BEATS;
  localparam int RING_W = $clog2(RING_BEATS);
  localparam int AREA_BEATS = BLOCKS * BLOCK_BEATS;
  // The ring sits above the block area. Rounding up costs no macro, because
  // each bank is a 256-deep macro that the stream blocks fill only half.
  localparam int ROB_DEPTH = 2 ** $clog2(AREA_BEATS + RING_BEATS);
  localparam int BANK_MACRO_DEPTH = 256;
  localparam int ROB_ADDR_W = $clog2(ROB_DEPTH);
  localparam int LEN_W = mhj_pkg::MEM_LEN_W;
  localparam int USER_W = mhj_pkg::MEM_USER_W;
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int PICKS = NRD + 1;
  localparam int PICK_W = $clog2(PICKS);
  localparam int RING_PICK = NRD;

  typedef logic [ID_W-1:0] id_t;
  typedef logic [CLIENT_W-1:0] client_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [STREAM_W-1:0] stream_block_t;
  typedef logic [CONTROL_W-1:0] control_block_t;
  typedef logic [RING_W-1:0] ring_ptr_t;
  typedef logic [ROB_ADDR_W-1:0] rob_addr_t;
  typedef logic [PICK_W-1:0] pick_t;
  typedef logic [TAKE_W-1:0] take_t;

  if (ROB_DEPTH != 2 * BANK_MACRO_DEPTH) begin : g_depth_check
    $error("mhj_mem_port_rob: the reorder RAM must stay one macro deep in each bank");
  end

  if ((RD_CONTROL & RD_ARRIVAL) != '0) begin : g_control_check
    $error("mhj_mem_port_rob: a control client must take its data in order");
  end

  // a beat goes out while its tag is live; host reads carry no job tag
  function automatic logic beat_live(mhj_pkg::slot_state_t state[SLOTS], logic host,
                                     mhj_pkg::job_tag_t tag);
    return host || (int'(tag.slot) < SLOTS &&
                    mhj_mem_port_pkg::tag_live(state[tag.slot[SLOT_IDX_W-1:0]], tag.epoch));
  endfunction

  typedef struct packed {
    id_t               id;
    logic [LEN_W-1:0]  len;
    logic              refused;
    logic              host;
    logic              shared;
    mhj_pkg::job_tag_t tag;
    logic [USER_W-1:0] user;
  } order_t;

  typedef struct packed {
    id_t               id;
    logic              err;
    logic [AXI_DW-1:0] data;
  } rbeat_t;

  typedef struct packed {
    id_t   id;
    beat_t beat;
    logic  err;
  } ring_meta_t;

  typedef struct packed {
    client_t           client;
    logic              show;
    logic              host;
    logic              from_ram;
    logic              ring;
    logic              release_block;
    logic              err;
    logic              last;
    logic [USER_W-1:0] user;
    logic [LEN_W-1:0]  beat;
    logic              finish;
    logic              shared;
    mhj_pkg::job_tag_t tag;
  } deliver_t;

  // Blocks of an in-order read, in beat order. The bank is the beat parity,
  // inverted by a per-ID flip bit chosen when the first beat lands, so R data
  // keeps alternating banks across bursts, single-beat reads included.
  function automatic rob_addr_t block_addr(block_t block, logic [OFFSET_W-1:0] beat, logic flip);
    logic [OFFSET_W-1:0] offset;
    offset    = beat;
    offset[0] = offset[0] ^ flip;
    return rob_addr_t'({block, offset});
  endfunction

  function automatic rob_addr_t ring_addr(ring_ptr_t slot);
    return rob_addr_t'(AREA_BEATS) + rob_addr_t'(slot);
  endfunction

  function automatic take_t blocks_of(logic [LEN_W-1:0] len);
    return take_t'(len >> OFFSET_W) + 1'b1;
  endfunction

  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  // ===========================================================================
  // R channel input
  // ===========================================================================

  rbeat_t rin_data;
  rbeat_t rbeat;
  logic rin_ready;
  logic rbeat_valid;
  logic ram_wr_ready;
  logic ram_wr_valid;
  logic rbeat_take;

  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed here
  logic [1:0] rin_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rin_data     = '{id: i_axi_rid[ID_W-1:0], err: i_axi_rresp[1], data: i_axi_rdata};
  assign o_axi_rready = run_r && rin_ready;

  mhj_fifo #(
      .WIDTH($bits(rbeat_t)),
      .DEPTH(2)
  ) u_rin (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_axi_rvalid && run_r),
      .o_ready(rin_ready),
      .i_data (rin_data),
      .o_valid(rbeat_valid),
      .i_ready(rbeat_take),
      .o_data (rbeat),
      .o_count(rin_count)
  );

  // ===========================================================================
  // Per-ID state
  // ===========================================================================

  count_t                           arrived_r        [    RD_IDS];
  logic              [RD_BEATS-1:0] beat_err_r       [    RD_IDS];
  mhj_pkg::job_tag_t                id_tag_r         [    RD_IDS];
  logic              [  RD_IDS-1:0] id_host_r;
  logic              [  RD_IDS-1:0] id_arrival_r;
  logic              [  RD_IDS-1:0] id_shared_r;
  client_t                          id_client_r      [    RD_IDS];
  logic              [  USER_W-1:0] id_user_r        [    RD_IDS];
  logic              [   LEN_W-1:0] id_len_r         [    RD_IDS];
  block_t            [MAX_TAKE-1:0] id_block_r       [    RD_IDS];
  logic              [  RD_IDS-1:0] flip_r;
  logic                             last_bank_r;

  id_t                              beat_id;
  count_t                           beat_count;
  beat_t                            beat_index;
  logic                             beat_ring;
  rob_addr_t                        beat_addr;
  logic                             alloc_id;
  logic                             first_beat;
  logic                             beat_flip;
  block_t                           beat_block;

  // Ring slots hold arrival-order beats from their write until their RAM read.
  logic              [    RING_W:0] ring_used_r;
  logic              [    RING_W:0] ring_ready_r;
  ring_ptr_t                        ring_wr_r;
  ring_ptr_t                        ring_rd_r;
  ring_meta_t                       ring_meta_r      [RING_BEATS];
  logic                             ring_room;
  logic                             ring_pick;
  logic                             ring_retire;

  stream_block_t     [MAX_TAKE-1:0] stream_blocks;
  control_block_t    [MAX_TAKE-1:0] control_blocks;
  block_t            [MAX_TAKE-1:0] pool_blocks;
  logic                             alloc_control;
  logic                             stream_take;
  logic                             control_take;
  logic                             block_free_valid;
  block_t                           block_free;
  logic                             free_control;

  assign beat_id = rbeat.id;
  assign beat_count = arrived_r[beat_id];
  assign beat_index = beat_count[BEAT_W-1:0];
  assign beat_ring = id_arrival_r[beat_id];
  assign first_beat = (beat_count == '0);
  assign beat_flip = first_beat ? !last_bank_r : flip_r[beat_id];
  assign beat_block = id_block_r[beat_id][beat_index>>OFFSET_W];
  assign beat_addr = beat_ring ? ring_addr(
      ring_wr_r
  ) : block_addr(
      beat_block, beat_index[OFFSET_W-1:0], beat_flip
  );
  assign ring_room = int'(ring_used_r) < RING_BEATS;
  assign ram_wr_valid = rbeat_valid && (!beat_ring || ring_room);
  assign rbeat_take = ram_wr_valid && ram_wr_ready;
  assign alloc_id = i_alloc_valid && !i_alloc_refused;
  assign alloc_control = RD_CONTROL[i_alloc_client];
  assign stream_take = alloc_id && !RD_ARRIVAL[i_alloc_client] && !alloc_control;
  assign control_take = alloc_id && alloc_control;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < RD_IDS; id++) arrived_r[id] <= '0;
      last_bank_r  <= 1'b0;
      ring_used_r  <= '0;
      ring_ready_r <= '0;
      ring_wr_r    <= '0;
    end else begin
      if (rbeat_take) last_bank_r <= beat_addr[0];
      if (alloc_id) arrived_r[i_alloc_id] <= '0;
      if (rbeat_take) arrived_r[beat_id] <= beat_count + 1'b1;
      if (rbeat_take && beat_ring) ring_wr_r <= ring_wr_r + 1'b1;
      ring_used_r  <= ring_used_r + (RING_W + 1)'(rbeat_take && beat_ring)
                    - (RING_W + 1)'(ring_retire);
      ring_ready_r <= ring_ready_r + (RING_W + 1)'(rbeat_take && beat_ring)
                    - (RING_W + 1)'(ring_pick);
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_id) begin
      beat_err_r[i_alloc_id]   <= '0;
      id_tag_r[i_alloc_id]     <= i_alloc_tag;
      id_host_r[i_alloc_id]    <= i_alloc_host;
      id_arrival_r[i_alloc_id] <= RD_ARRIVAL[i_alloc_client];
      id_shared_r[i_alloc_id]  <= i_alloc_shared;
      id_client_r[i_alloc_id]  <= i_alloc_client;
      id_user_r[i_alloc_id]    <= i_alloc_user;
      id_len_r[i_alloc_id]     <= i_alloc_len;
      id_block_r[i_alloc_id]   <= pool_blocks;
    end
    if (rbeat_take) beat_err_r[beat_id][beat_index] <= rbeat.err;
    if (rbeat_take && first_beat) flip_r[beat_id] <= beat_flip;
    if (rbeat_take && beat_ring) begin
      ring_meta_r[ring_wr_r] <= '{id: beat_id, beat: beat_index, err: rbeat.err};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_err_valid <= 1'b0;
    else o_err_valid <= rbeat_take && rbeat.err && !id_host_r[beat_id];
  end

  always_ff @(posedge i_clk) begin
    o_err_tag <= id_tag_r[beat_id];
  end

  // ===========================================================================
  // Block pools
  // ===========================================================================

  mhj_mem_port_blocks #(
      .BLOCKS  (STREAM_BLOCKS),
      .MAX_TAKE(MAX_TAKE)
  ) u_blocks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_avail     (o_blocks_avail),
      .o_blocks    (stream_blocks),
      .o_refill    (o_blocks_refill),
      .i_take_valid(stream_take),
      .i_take_count(blocks_of(i_alloc_len)),
      .i_free_valid(block_free_valid && !free_control),
      .i_free_block(stream_block_t'(block_free))
  );

  mhj_mem_port_blocks #(
      .BLOCKS  (CONTROL_BLOCKS),
      .MAX_TAKE(MAX_TAKE)
  ) u_control_blocks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_avail     (o_control_blocks_avail),
      .o_blocks    (control_blocks),
      .o_refill    (o_control_blocks_refill),
      .i_take_valid(control_take),
      .i_take_count(blocks_of(i_alloc_len)),
      .i_free_valid(block_free_valid && free_control),
      .i_free_block(control_block_t'(block_free - block_t'(STREAM_BLOCKS)))
  );

  always_comb begin
    for (int index = 0; index < MAX_TAKE; index++) begin
      pool_blocks[index] = alloc_control ?
          block_t'(STREAM_BLOCKS) + block_t'(control_blocks[index]) : block_t'(stream_blocks[index]);
    end
  end

  assign free_control = int'(block_free) >= STREAM_BLOCKS;

  // ===========================================================================
  // Reorder RAM
  // ===========================================================================

  logic                   s_valid_r;
  deliver_t               s_r;
  rob_addr_t              s_addr_r;
  block_t                 s_block_r;
  logic      [AXI_DW-1:0] ram_rd_data;

  mhj_banked_ram #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(AXI_DW)
  ) u_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(ram_wr_valid),
      .o_wr_ready(ram_wr_ready),
      .i_wr_addr (beat_addr),
      .i_wr_data (rbeat.data),
      .i_rd_en   (s_valid_r && s_r.from_ram),
      .i_rd_addr (s_addr_r),
      .o_rd_data (ram_rd_data)
  );

  // ===========================================================================
  // Per-client order queues
  // ===========================================================================

  // Arrival-order clients queue only their refused reads, which have no data
  // to wait for. Their other reads are delivered from the ring.
  order_t             alloc_entry;
  order_t             queue_data   [NRD];
  logic   [  NRD-1:0] queue_valid;
  logic   [  NRD-1:0] queue_room;
  logic   [  NRD-1:0] head_load;
  order_t             head_r       [NRD];
  logic   [  NRD-1:0] head_valid_r;
  logic   [LEN_W-1:0] beat_r       [NRD];

  assign alloc_entry = '{
          id: i_alloc_id,
          len: i_alloc_len,
          refused: i_alloc_refused,
          host: i_alloc_host,
          shared: i_alloc_shared,
          tag: i_alloc_tag,
          user: i_alloc_user
      };

  for (genvar client = 0; client < NRD; client++) begin : g_queue
    localparam int QUEUE_COUNT_W = $clog2(RD_CREDITS[client] + 1);

    logic queue_push;

    /* verilator lint_off UNUSEDSIGNAL */  // the credit limit bounds occupancy
    logic [QUEUE_COUNT_W-1:0] queue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign queue_push = i_alloc_valid && i_alloc_client == client_t'(client)
                      && (!RD_ARRIVAL[client] || i_alloc_refused);

    mhj_fifo #(
        .WIDTH($bits(order_t)),
        .DEPTH(RD_CREDITS[client])
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(queue_push),
        .o_ready(queue_room[client]),
        .i_data (alloc_entry),
        .o_valid(queue_valid[client]),
        .i_ready(head_load[client]),
        .o_data (queue_data[client]),
        .o_count(queue_count)
    );
  end

  // ===========================================================================
  // Delivery pick
  // ===========================================================================

  // A head steps one beat a pick whether its tag is live or not, so every
  // block it holds is returned in order. Only live beats are shown.
  logic       [  NRD-1:0] live;
  logic       [PICKS-1:0] eligible;
  logic       [PICKS-1:0] pick_grant;
  pick_t                  pick_idx;
  logic                   pick_valid;
  client_t                pick_client;
  ring_meta_t             ring_head;
  id_t                    ring_id;
  logic                   ring_live;
  /* verilator lint_off UNUSEDSIGNAL */  // the host bit is already folded into live
  order_t                 pick_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [LEN_W-1:0] pick_beat;
  logic                   pick_live;
  logic                   pick_last;
  deliver_t               pick_deliver;
  id_t                    pick_id;

  always_comb begin
    for (int client = 0; client < NRD; client++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // the user field plays no part in the pick
      order_t               entry;
      /* verilator lint_on UNUSEDSIGNAL */
      count_t               arrived;
      entry = head_r[client];
      arrived = arrived_r[entry.id];
      live[client] = beat_live(i_slot_state, entry.host, entry.tag);
      eligible[client] = head_valid_r[client]
                       && (entry.refused || beat_r[client] < LEN_W'(arrived));
    end
    eligible[RING_PICK] = ring_ready_r != '0;
  end

  assign ring_head = ring_meta_r[ring_rd_r];
  assign ring_id = ring_head.id;
  assign ring_live = beat_live(i_slot_state, id_host_r[ring_id], id_tag_r[ring_id]);

  mhj_rr_arb #(
      .N(PICKS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_advance  (pick_valid),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_idx),
      .o_valid    (pick_valid)
  );

  assign ring_pick   = pick_valid && pick_idx == pick_t'(RING_PICK);
  assign pick_client = ring_pick ? '0 : client_t'(pick_idx);
  assign pick_entry  = head_r[pick_client];
  assign pick_beat   = beat_r[pick_client];
  assign pick_live   = live[pick_client];
  assign pick_last   = (pick_beat == pick_entry.len);

  always_comb begin
    if (ring_pick) begin
      pick_id = ring_id;
      pick_deliver = '{
          client: id_client_r[ring_id],
          show: ring_live,
          host: id_host_r[ring_id],
          from_ram: ring_live,
          ring: 1'b1,
          release_block: 1'b0,
          err: ring_head.err,
          last: LEN_W'(ring_head.beat) == id_len_r[ring_id],
          user: id_user_r[ring_id],
          beat: LEN_W'(ring_head.beat),
          finish: LEN_W'(ring_head.beat) == id_len_r[ring_id],
          shared: id_shared_r[ring_id],
          tag: id_tag_r[ring_id]
      };
    end else begin
      pick_id = pick_entry.id;
      pick_deliver = '{
          client: pick_client,
          show: pick_live,
          host: pick_entry.host,
          from_ram: pick_live && !pick_entry.refused,
          ring: 1'b0,
          release_block: !pick_entry.refused && (pick_last || &pick_beat[OFFSET_W-1:0]),
          err: pick_entry.refused,
          last: pick_last,
          user: pick_entry.user,
          beat: pick_beat,
          finish: pick_last,
          shared: pick_entry.shared,
          tag: pick_entry.tag
      };
    end
  end

  always_comb begin
    for (int client = 0; client < NRD; client++) begin
      head_load[client] = !head_valid_r[client] || (pick_grant[client] && pick_last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      ring_rd_r    <= '0;
      for (int client = 0; client < NRD; client++) beat_r[client] <= '0;
    end else begin
      if (ring_pick) ring_rd_r <= ring_rd_r + 1'b1;
      for (int client = 0; client < NRD; client++) begin
        if (head_load[client]) head_valid_r[client] <= queue_valid[client];
        if (pick_grant[client]) beat_r[client] <= pick_last ? '0 : pick_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int client = 0; client < NRD; client++) begin
      if (head_load[client] && queue_valid[client]) head_r[client] <= queue_data[client];
    end
  end

  // ===========================================================================
  // Delivery pipeline: pick, hold, RAM read, output
  // ===========================================================================

  // The hold stage puts the read of a fresh beat three cycles after its write.
  // With alternating banks an odd distance keeps the two off the same bank,
  // which an even one would not. The beat error, the flip and the block are
  // looked up in the hold stage, which is safe because a freed ID is not
  // allocated again that soon. A block and a ring slot are returned after
  // their RAM read.
  logic      p_valid_r;
  deliver_t  p_r;
  id_t       p_id_r;
  ring_ptr_t p_slot_r;
  beat_t     p_beat;
  logic      q_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */  // ring and block flags end at the RAM read
  deliver_t  q_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r    <= 1'b0;
      s_valid_r    <= 1'b0;
      q_valid_r    <= 1'b0;
      o_free_valid <= 1'b0;
    end else begin
      p_valid_r    <= pick_valid;
      s_valid_r    <= p_valid_r;
      q_valid_r    <= s_valid_r;
      o_free_valid <= pick_valid && pick_deliver.finish && (ring_pick || !pick_entry.refused);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      p_r      <= pick_deliver;
      p_id_r   <= pick_id;
      p_slot_r <= ring_rd_r;
    end
    o_free_id <= pick_id;
    if (p_valid_r) begin
      s_r <= p_r;
      s_r.err <= p_r.err || (p_r.from_ram && !p_r.ring && beat_err_r[p_id_r][p_beat]);
      s_addr_r <= p_r.ring ? ring_addr(
          p_slot_r
      ) : block_addr(
          id_block_r[p_id_r][p_beat>>OFFSET_W], p_beat[OFFSET_W-1:0], flip_r[p_id_r]
      );
      s_block_r <= id_block_r[p_id_r][p_beat>>OFFSET_W];
    end
    if (s_valid_r) q_r <= s_r;
  end

  assign p_beat           = p_r.beat[BEAT_W-1:0];
  assign ring_retire      = s_valid_r && s_r.ring;
  assign block_free_valid = s_valid_r && s_r.release_block;
  assign block_free       = s_block_r;

  // Liveness is checked again in the last stage because a kill seen after the
  // pick would otherwise reach a client that has already freed the beat's entry.
  logic q_live;

  assign q_live = beat_live(i_slot_state, q_r.host, q_r.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_valid      <= '0;
      o_credit_return <= '0;
      o_credit_shared <= '0;
      o_done_valid    <= 1'b0;
    end else begin
      for (int client = 0; client < NRD; client++) begin
        o_rd_valid[client] <= q_valid_r && q_r.show && q_live && q_r.client == client_t'(client);
        o_credit_return[client] <= q_valid_r && q_r.finish && q_r.client == client_t'(client);
        o_credit_shared[client] <= q_valid_r && q_r.finish && q_r.shared
                                 && q_r.client == client_t'(client);
      end
      o_done_valid <= q_valid_r && q_r.finish;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_valid_r) begin
      o_rd_data  <= q_r.from_ram ? ram_rd_data : '0;
      o_rd_err   <= q_r.err;
      o_rd_last  <= q_r.last;
      o_rd_user  <= q_r.user;
      o_rd_beat  <= mhj_pkg::RD_BEAT_W'(q_r.beat);
      o_done_tag <= q_r.tag;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Once any instance overrides an array parameter with an assignment
  // pattern, the simulator (Verilator 5.052) gives the parameter the size of
  // its default in every instance. The sizes are therefore checked from the
  // first clock, in reset as well.
  a_param_size :
  assert property (@(posedge i_clk) $size(RD_CREDITS) == NRD);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> queue_room[i_alloc_client]);

  logic alloc_blocks_in_pool;

  always_comb begin
    alloc_blocks_in_pool = 1'b1;
    for (int index = 0; index < MAX_TAKE; index++) begin
      if (index < int'(blocks_of(i_alloc_len)) && (int'(pool_blocks[index]) >= BLOCKS ||
          (int'(pool_blocks[index]) >= STREAM_BLOCKS) != alloc_control)) begin
        alloc_blocks_in_pool = 1'b0;
      end
    end
  end

  a_blocks_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_take |-> blocks_of(i_alloc_len) <= o_blocks_avail);

  a_control_blocks_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      control_take |-> blocks_of(i_alloc_len) <= o_control_blocks_avail);

  // Every block of a read lies in its client's pool.
  a_alloc_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_take || control_take |-> alloc_blocks_in_pool);

  // A freed block goes back to the pool of the read that held it.
  a_free_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_free_valid |-> int'(block_free) < BLOCKS && free_control == RD_CONTROL[s_r.client]);

  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rbeat_take |-> int'(beat_count) < RD_BEATS && LEN_W'(beat_count) <= id_len_r[beat_id]);

  a_rid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> int'(i_axi_rid) < RD_IDS);

  a_read_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_id |-> int'(i_alloc_len) < RD_BEATS);

  a_ring_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(ring_used_r) <= RING_BEATS && ring_ready_r <= ring_used_r);

  a_deliver_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_valid));
`endif

endmodule
