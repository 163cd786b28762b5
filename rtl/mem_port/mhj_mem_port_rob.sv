// =============================================================================
// mhj_mem_port_rob.sv : read reorder buffer and in-order delivery
// =============================================================================

module mhj_mem_port_rob #(
    parameter  mhj_pkg::build_e BUILD           = mhj_pkg::BUILD_LARGE,
    parameter  int              NRD             = mhj_pkg::NUM_RD_CLIENTS,
    parameter  int              RD_CREDITS[NRD] = '{default: 2},
    localparam int              SLOTS           = mhj_pkg::num_slots(BUILD),
    localparam int              AXI_DW          = mhj_pkg::axi_data_w(BUILD),
    localparam int              RD_IDS          = mhj_pkg::num_rd_ids(BUILD),
    localparam int              ID_W            = $clog2(RD_IDS),
    localparam int              CLIENT_W        = (NRD > 1) ? $clog2(NRD) : 1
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
    // ID return, credit return and job accounting
    output logic                                           o_free_valid,
    output logic                 [               ID_W-1:0] o_free_id,
    output logic                 [                NRD-1:0] o_credit_return,
    output logic                                           o_done_valid,
    output mhj_pkg::job_tag_t                              o_done_tag,
    // error response on a non-host read
    output logic                                           o_err_valid,
    output mhj_pkg::job_tag_t                              o_err_tag
);

  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int RD_BEATS = mhj_pkg::MAX_RD_BYTES / BEAT_BYTES;
  localparam int BEAT_W = $clog2(RD_BEATS);
  localparam int COUNT_W = BEAT_W + 1;
  localparam int ROB_DEPTH = RD_IDS * RD_BEATS;
  localparam int ROB_ADDR_W = $clog2(ROB_DEPTH);
  localparam int LEN_W = mhj_pkg::MEM_LEN_W;
  localparam int USER_W = mhj_pkg::MEM_USER_W;
  localparam int SLOT_IDX_W = $clog2(SLOTS);

  typedef logic [ID_W-1:0] id_t;
  typedef logic [CLIENT_W-1:0] client_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ROB_ADDR_W-1:0] rob_addr_t;

  typedef struct packed {
    id_t               id;
    logic [LEN_W-1:0]  len;
    logic              refused;
    logic              host;
    mhj_pkg::job_tag_t tag;
    logic [USER_W-1:0] user;
  } order_t;

  typedef struct packed {
    id_t               id;
    logic              err;
    logic [AXI_DW-1:0] data;
  } rbeat_t;

  typedef struct packed {
    client_t           client;
    logic              show;
    logic              from_ram;
    logic              err;
    logic              last;
    logic [USER_W-1:0] user;
    logic              finish;
    mhj_pkg::job_tag_t tag;
  } deliver_t;

  // The bank is the beat parity, inverted by a per-ID flip bit. The flip is
  // chosen when the first beat lands, so R data keeps alternating banks across
  // bursts, single-beat reads included.
  function automatic rob_addr_t rob_addr(id_t id, logic [BEAT_W-1:0] beat, logic flip);
    logic [BEAT_W-1:0] line;
    line    = beat;
    line[0] = beat[0] ^ flip;
    return {id, line};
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
      .i_ready(ram_wr_ready),
      .o_data (rbeat),
      .o_count(rin_count)
  );

  // ===========================================================================
  // Per-ID arrival state
  // ===========================================================================

  count_t                           arrived_r   [RD_IDS];
  logic              [RD_BEATS-1:0] beat_err_r  [RD_IDS];
  mhj_pkg::job_tag_t                id_tag_r    [RD_IDS];
  logic              [  RD_IDS-1:0] id_host_r;
  id_t                              beat_id;
  count_t                           beat_count;
  rob_addr_t                        beat_addr;
  logic                             alloc_id;
  logic              [  RD_IDS-1:0] flip_r;
  logic                             last_bank_r;
  logic                             first_beat;
  logic                             beat_flip;

  assign beat_id    = rbeat.id;
  assign beat_count = arrived_r[beat_id];
  assign first_beat = (beat_count == '0);
  assign beat_flip  = first_beat ? !last_bank_r : flip_r[beat_id];
  assign beat_addr  = rob_addr(beat_id, beat_count[BEAT_W-1:0], beat_flip);
  assign rbeat_take = rbeat_valid && ram_wr_ready;
  assign alloc_id   = i_alloc_valid && !i_alloc_refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < RD_IDS; id++) arrived_r[id] <= '0;
      last_bank_r <= 1'b0;
    end else begin
      if (rbeat_take) last_bank_r <= beat_addr[0];
      if (alloc_id) arrived_r[i_alloc_id] <= '0;
      if (rbeat_take) arrived_r[beat_id] <= beat_count + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_id) begin
      beat_err_r[i_alloc_id] <= '0;
      id_tag_r[i_alloc_id]   <= i_alloc_tag;
      id_host_r[i_alloc_id]  <= i_alloc_host;
    end
    if (rbeat_take) beat_err_r[beat_id][beat_count[BEAT_W-1:0]] <= rbeat.err;
    if (rbeat_take && first_beat) flip_r[beat_id] <= beat_flip;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_err_valid <= 1'b0;
    else o_err_valid <= rbeat_take && rbeat.err && !id_host_r[beat_id];
  end

  always_ff @(posedge i_clk) begin
    o_err_tag <= id_tag_r[beat_id];
  end

  // ===========================================================================
  // Reorder RAM
  // ===========================================================================

  logic                   s_valid_r;
  deliver_t               s_r;
  rob_addr_t              s_addr_r;
  logic      [AXI_DW-1:0] ram_rd_data;

  mhj_banked_ram #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(AXI_DW)
  ) u_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(rbeat_valid),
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
          tag: i_alloc_tag,
          user: i_alloc_user
      };

  for (genvar client = 0; client < NRD; client++) begin : g_queue
    localparam int QUEUE_COUNT_W = $clog2(RD_CREDITS[client] + 1);

    /* verilator lint_off UNUSEDSIGNAL */  // the credit limit bounds occupancy
    logic [QUEUE_COUNT_W-1:0] queue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    mhj_fifo #(
        .WIDTH($bits(order_t)),
        .DEPTH(RD_CREDITS[client])
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(i_alloc_valid && i_alloc_client == client_t'(client)),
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

  logic    [  NRD-1:0] live;
  logic    [  NRD-1:0] beat_ready;
  logic    [  NRD-1:0] all_arrived;
  logic    [  NRD-1:0] eligible;
  logic    [  NRD-1:0] pick_grant;
  client_t             pick_idx;
  logic                pick_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the host bit is already folded into live
  order_t              pick_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [LEN_W-1:0] pick_beat;
  logic                pick_live;
  logic                pick_last;
  logic                pick_finish;

  // A dead head is dropped whole once all its beats are in, so its ID is
  // never freed while the memory still owes it data.
  always_comb begin
    for (int client = 0; client < NRD; client++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // the user field plays no part in the pick
      order_t               entry;
      /* verilator lint_on UNUSEDSIGNAL */
      count_t               arrived;
      mhj_pkg::slot_state_t state;
      logic                 slot_ok;
      entry = head_r[client];
      arrived = arrived_r[entry.id];
      slot_ok = int'(entry.tag.slot) < SLOTS;
      state = i_slot_state[entry.tag.slot[SLOT_IDX_W-1:0]];
      live[client] = entry.host || (slot_ok && mhj_mem_port_pkg::tag_live(state, entry.tag.epoch));
      beat_ready[client] = entry.refused || (LEN_W'(arrived) > beat_r[client]);
      all_arrived[client] = entry.refused || (LEN_W'(arrived) == entry.len + 1'b1);
      eligible[client]     = head_valid_r[client]
                           && (live[client] ? beat_ready[client] : all_arrived[client]);
    end
  end

  mhj_rr_arb #(
      .N(NRD)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_advance  (pick_valid),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_idx),
      .o_valid    (pick_valid)
  );

  assign pick_entry  = head_r[pick_idx];
  assign pick_beat   = beat_r[pick_idx];
  assign pick_live   = live[pick_idx];
  assign pick_last   = (pick_beat == pick_entry.len);
  assign pick_finish = !pick_live || pick_last;

  always_comb begin
    for (int client = 0; client < NRD; client++) begin
      head_load[client] = !head_valid_r[client] || (pick_grant[client] && pick_finish);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      for (int client = 0; client < NRD; client++) beat_r[client] <= '0;
    end else begin
      for (int client = 0; client < NRD; client++) begin
        if (head_load[client]) head_valid_r[client] <= queue_valid[client];
        if (pick_grant[client]) beat_r[client] <= pick_finish ? '0 : pick_beat + 1'b1;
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
  // which an even one would not. The beat error and the flip are looked up in
  // the hold stage, which is safe because a freed ID is not allocated again
  // that soon.
  logic                  p_valid_r;
  deliver_t              p_r;
  id_t                   p_id_r;
  logic     [BEAT_W-1:0] p_beat_r;
  logic                  q_valid_r;
  deliver_t              q_r;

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
      o_free_valid <= pick_valid && pick_finish && !pick_entry.refused;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      p_r <= '{
          client: pick_idx,
          show: pick_live,
          from_ram: pick_live && !pick_entry.refused,
          err: pick_entry.refused,
          last: pick_last,
          user: pick_entry.user,
          finish: pick_finish,
          tag: pick_entry.tag
      };
      p_id_r <= pick_entry.id;
      p_beat_r <= pick_beat[BEAT_W-1:0];
    end
    o_free_id <= pick_entry.id;
    if (p_valid_r) begin
      s_r      <= p_r;
      s_r.err  <= p_r.err || (p_r.from_ram && beat_err_r[p_id_r][p_beat_r]);
      s_addr_r <= rob_addr(p_id_r, p_beat_r, flip_r[p_id_r]);
    end
    if (s_valid_r) q_r <= s_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_valid      <= '0;
      o_credit_return <= '0;
      o_done_valid    <= 1'b0;
    end else begin
      for (int client = 0; client < NRD; client++) begin
        o_rd_valid[client]      <= q_valid_r && q_r.show && q_r.client == client_t'(client);
        o_credit_return[client] <= q_valid_r && q_r.finish && q_r.client == client_t'(client);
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
      o_done_tag <= q_r.tag;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> queue_room[i_alloc_client]);

  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rbeat_take |-> int'(beat_count) < RD_BEATS);

  a_rid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> int'(i_axi_rid) < RD_IDS);

  a_read_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_id |-> int'(i_alloc_len) < RD_BEATS);

  a_deliver_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_valid));
`endif

endmodule
