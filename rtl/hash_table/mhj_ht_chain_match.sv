// =============================================================================
// mhj_ht_chain_match.sv : chain match bits on chip and match bytes
// =============================================================================

module mhj_ht_chain_match
  import mhj_ht_chain_pkg::*;
  import mhj_pkg::slot_set;
#(
    parameter  mhj_pkg::build_e BUILD  = mhj_pkg::BUILD_LARGE,
    localparam int              SLOTS  = mhj_pkg::num_slots(BUILD),
    localparam int              AXI_DW = mhj_pkg::axi_data_w(BUILD)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // on-chip bits
    input  logic                                i_bits_valid,
    output logic                                o_bits_ready,
    input  bits_set_t                           i_bits,
    input  logic                                i_bits_read_valid,
    input  bits_set_t                           i_bits_read,
    output logic                                o_bits_read_grant,
    output row_mask_t                           o_bits_read_data,
    input  logic                 [   SLOTS-1:0] i_bits_clear,
    // match bytes, a queue a slot
    input  logic                                i_byte_valid,
    output logic                 [   SLOTS-1:0] o_byte_room,
    input  byte_write_t                         i_byte,
    output logic                                o_wr_req_valid,
    input  logic                                i_wr_req_ready,
    output mhj_pkg::mem_req_t                   o_wr_req,
    output logic                                o_wr_data_valid,
    input  logic                                i_wr_data_ready,
    output logic                 [  AXI_DW-1:0] o_wr_data,
    output logic                 [AXI_DW/8-1:0] o_wr_strb,
    input  logic                                i_wr_resp_valid,
    input  logic                                i_wr_resp_err,
    input  logic                 [        15:0] i_wr_resp_user,
    // slots
    input  mhj_pkg::slot_state_t                i_slot_state     [SLOTS],
    input  logic                 [   SLOTS-1:0] i_slot_clear,
    output logic                 [   SLOTS-1:0] o_busy
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int ROWS = mhj_pkg::NODE_ROWS;
  localparam int WORDS = SLOTS * BITS_WORDS;
  localparam int WORD_ADDR_W = $clog2(WORDS);
  localparam int BEAT_BYTES = AXI_DW / 8;
  // beat holding the match bytes, and their place in it
  localparam int MATCH_BEAT_OFF = (mhj_pkg::NODE_MATCH_OFF / BEAT_BYTES) * BEAT_BYTES;
  localparam int MATCH_LANE = mhj_pkg::NODE_MATCH_OFF - MATCH_BEAT_OFF;
  localparam int DEPTH = 2;
  localparam int OUTSTANDING_W = 8;

  // Write IDs of the client, shared among the slots as the port shares its
  // IDs among the clients
  localparam int CLIENT_CAP = mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_MATCH);
  localparam int WITHDRAW_WAIT = 8;
  localparam int WAIT_W = $clog2(WITHDRAW_WAIT + 1);
  localparam int USER_ABOVE = mhj_pkg::MEM_USER_W - 1;

  if ($bits(mhj_pkg::job_tag_t) > USER_ABOVE) begin : g_bad_share
    $error("mhj_ht_chain_match: no user bit left for the floor flag");
  end

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;
  typedef logic [WAIT_W-1:0] wait_t;

  function automatic word_addr_t word_addr(slot_idx_t slot,
                                           logic [ONCHIP_INDEX_W-NODE_IN_WORD_W-1:0] word);
    return {slot, word};
  endfunction

  // ===========================================================================
  // Bit set queue
  // ===========================================================================

  logic            set_valid;
  logic      [1:0] set_count;
  logic            set_pop;
  bits_set_t       set_head;

  mhj_fifo #(
      .WIDTH($bits(bits_set_t)),
      .DEPTH(DEPTH)
  ) u_set_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_bits_valid),
      .o_ready(o_bits_ready),
      .i_data (i_bits),
      .o_valid(set_valid),
      .i_ready(set_pop),
      .o_data (set_head),
      .o_count(set_count)
  );

  // ===========================================================================
  // Bit RAM, read-modify-write over two cycles
  // ===========================================================================

  // A word whose valid flop is clear reads as zero, so a slot is cleared in
  // one cycle without touching the RAM.
  logic       [         WORDS-1:0] word_valid_r;
  logic                            rmw_write_r;
  word_addr_t                      rmw_addr_r;
  slot_idx_t                       rmw_slot_r;
  logic                            rmw_old_valid_r;
  logic       [   BITS_WORD_W-1:0] rmw_set_r;
  logic                            rmw_cancel;
  logic                            set_live;
  logic                            set_start;
  logic                            read_start;
  word_addr_t                      read_addr;
  logic       [   BITS_WORD_W-1:0] ram_rdata;
  logic       [   BITS_WORD_W-1:0] ram_wdata;
  logic                            read_valid_r;
  logic       [NODE_IN_WORD_W-1:0] read_node_r;

  assign set_live = slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, set_head.tag);
  assign o_bits_read_grant = i_bits_read_valid && !rmw_write_r;
  assign read_start = o_bits_read_grant;
  assign set_start = set_valid && set_live && !rmw_write_r && !read_start;
  assign set_pop = set_valid && (!set_live || set_start);
  assign read_addr = set_start ? word_addr(
      set_head.tag.slot[SLOT_IDX_W-1:0], set_head.index[ONCHIP_INDEX_W-1:NODE_IN_WORD_W]
  ) : word_addr(
      i_bits_read.tag.slot[SLOT_IDX_W-1:0], i_bits_read.index[ONCHIP_INDEX_W-1:NODE_IN_WORD_W]
  );
  assign rmw_cancel = i_bits_clear[rmw_slot_r];
  assign ram_wdata = (rmw_old_valid_r ? ram_rdata : '0) | rmw_set_r;

  mhj_spram #(
      .DEPTH(WORDS),
      .WIDTH(BITS_WORD_W)
  ) u_bits (
      .i_clk  (i_clk),
      .i_en   (rmw_write_r || set_start || read_start),
      .i_we   (rmw_write_r),
      .i_addr (rmw_write_r ? rmw_addr_r : read_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= '0;
      rmw_write_r  <= 1'b0;
    end else begin
      rmw_write_r <= set_start;
      if (rmw_write_r && !rmw_cancel) word_valid_r[rmw_addr_r] <= 1'b1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_bits_clear[slot]) word_valid_r[slot*BITS_WORDS+:BITS_WORDS] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (set_start) begin
      rmw_addr_r <= read_addr;
      rmw_slot_r <= slot_idx_t'(set_head.tag.slot);
      rmw_old_valid_r <= word_valid_r[read_addr] && !i_bits_clear[set_head.tag.slot[SLOT_IDX_W-1:0]];
      rmw_set_r <= BITS_WORD_W'(set_head.mask) << (ROWS * int'(set_head.index[NODE_IN_WORD_W-1:0]));
    end
    if (read_start) begin
      read_valid_r <= word_valid_r[read_addr];
      read_node_r  <= i_bits_read.index[NODE_IN_WORD_W-1:0];
    end
  end

  // A cancelled write leaves the RAM word, but its valid flop stays clear.
  assign o_bits_read_data = read_valid_r ? ram_rdata[ROWS*int'(read_node_r)+:ROWS] : '0;

  // ===========================================================================
  // Match byte queues
  // ===========================================================================

  logic        [SLOTS-1:0] byte_valid;
  logic        [SLOTS-1:0] byte_pop;
  logic        [SLOTS-1:0] byte_live;
  byte_write_t             byte_head    [SLOTS];
  logic        [SLOTS-1:0] id_ok;
  logic        [SLOTS-1:0] offer_req;
  logic        [SLOTS-1:0] offer_grant;
  slot_idx_t               offer_idx;
  logic                    offer_any;
  logic                    offer_take;
  logic                    offer_r;
  slot_idx_t               offer_slot_r;
  logic                    offer_above_r;
  wait_t                   offer_wait_r;
  logic                    floor_waits;
  logic                    withdraw;
  logic                    req_done_r;
  logic                    req_fire;
  logic        [SLOTS-1:0] floor_held;
  outstanding_t            held         [SLOTS];
  logic        [SLOTS-1:0] slot_live;
  logic                    resp_above;
  slot_idx_t               resp_slot;
  logic                    data_fire;
  byte_write_t             send_head;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_byte_queue
    /* verilator lint_off UNUSEDSIGNAL */  // the ready flag tells the room
    logic [1:0] byte_count;
    /* verilator lint_on UNUSEDSIGNAL */

    mhj_fifo #(
        .WIDTH($bits(byte_write_t)),
        .DEPTH(DEPTH)
    ) u_byte_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(i_byte_valid && i_byte.tag.slot == mhj_pkg::slot_t'(slot)),
        .o_ready(o_byte_room[slot]),
        .i_data (i_byte),
        .o_valid(byte_valid[slot]),
        .i_ready(byte_pop[slot]),
        .o_data (byte_head[slot]),
        .o_count(byte_count)
    );

    assign byte_live[slot] = slot_set#(SLOTS)::tag_live(
        i_slot_state, i_slot_clear, byte_head[slot].tag
    );
  end

  // ===========================================================================
  // Match byte writes
  // ===========================================================================

  // One write is offered at a time, picked round robin over the slots whose
  // head may take a write ID. An offered request stays until the port takes
  // it, even after a kill, and its data beat follows it. The exception is a
  // write above its slot's floor, which can wait at the port for the shared
  // IDs of every client. It is withdrawn after WITHDRAW_WAIT cycles while
  // another slot's head would go below its floor, and stays at the head of
  // its queue.
  assign offer_req  = (offer_r || req_done_r) ? '0 : (byte_valid & byte_live & id_ok);

  always_comb begin
    floor_waits = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_idx_t'(slot) != offer_slot_r && byte_valid[slot] && byte_live[slot] &&
          !floor_held[slot]) begin
        floor_waits = 1'b1;
      end
    end
  end

  assign withdraw = offer_r && !i_wr_req_ready && offer_above_r &&
      offer_wait_r == wait_t'(WITHDRAW_WAIT) && floor_waits;
  assign offer_take = offer_any && !offer_r && !req_done_r;

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_offer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (offer_req),
      .i_advance  (offer_take),
      .o_grant    (offer_grant),
      .o_grant_idx(offer_idx),
      .o_valid    (offer_any)
  );

  assign send_head       = byte_head[offer_slot_r];
  assign o_wr_req_valid  = offer_r;
  assign req_fire        = o_wr_req_valid && i_wr_req_ready;
  assign o_wr_data_valid = req_done_r;
  assign data_fire       = o_wr_data_valid && i_wr_data_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r    <= 1'b0;
      req_done_r <= 1'b0;
    end else begin
      if (offer_take) offer_r <= 1'b1;
      else if (req_fire || withdraw) offer_r <= 1'b0;
      if (req_fire) req_done_r <= 1'b1;
      else if (data_fire) req_done_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer_take) offer_slot_r <= offer_idx;
    if (offer_take) offer_above_r <= floor_held[offer_idx];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !offer_r) offer_wait_r <= '0;
    else if (offer_wait_r != wait_t'(WITHDRAW_WAIT)) offer_wait_r <= offer_wait_r + 1'b1;
  end

  // Dead heads leave at once, except the one being sent.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic sending;
      sending = (offer_r || req_done_r) && offer_slot_r == slot_idx_t'(slot);
      byte_pop[slot] = byte_valid[slot] &&
          ((!sending && !byte_live[slot]) || (data_fire && offer_slot_r == slot_idx_t'(slot)));
    end
  end

  always_comb begin
    o_wr_req         = '0;
    o_wr_req.addr    = send_head.addr + mhj_pkg::addr_t'(MATCH_BEAT_OFF);
    o_wr_req.len     = '0;
    o_wr_req.tag     = send_head.tag;
    o_wr_req.ctx     = send_head.ctx;
    o_wr_req.host    = 1'b0;
    o_wr_req.scratch = 1'b1;
    o_wr_req.user    = mhj_pkg::MEM_USER_W'(send_head.tag);
    o_wr_req.user[USER_ABOVE] = offer_above_r;
    o_wr_req.above_floor = offer_above_r;
    o_wr_data        = '0;
    o_wr_strb        = '0;
    for (int row = 0; row < ROWS; row++) begin
      o_wr_data[8*(MATCH_LANE+row)+:8] = {7'd0, send_head.mask[row]};
      o_wr_strb[MATCH_LANE+row]        = send_head.mask[row];
    end
  end

  // ===========================================================================
  // Writes held per slot
  // ===========================================================================

  // The writes of a killed job stay counted until the slot clear, but only a
  // live job's writes keep the slot busy.
  assign resp_above = i_wr_resp_user[USER_ABOVE];
  assign resp_slot  = slot_idx_t'(i_wr_resp_user[$bits(mhj_pkg::job_tag_t)-1-:mhj_pkg::SLOT_W]);

  mhj_ht_write_share #(
      .SLOTS     (SLOTS),
      .CLIENT_CAP(CLIENT_CAP),
      .COUNT_W   (OUTSTANDING_W)
  ) u_share (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot_clear(i_slot_clear),
      .i_take      (req_fire),
      .i_take_slot (offer_slot_r),
      .i_take_above(offer_above_r),
      .i_resp      (i_wr_resp_valid),
      .i_resp_slot (resp_slot),
      .i_resp_above(resp_above),
      .o_floor_held(floor_held),
      .o_held      (held),
      .o_id_ok     (id_ok)
  );

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_live[slot] = mhj_pkg::beat_live(i_slot_state[slot], i_slot_state[slot].epoch) &&
          !i_slot_clear[slot];
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_busy[slot] = (slot_live[slot] && held[slot] != '0) ||
          (set_valid && set_head.tag.slot == mhj_pkg::slot_t'(slot)) ||
          (rmw_write_r && rmw_slot_r == slot_idx_t'(slot)) ||
          byte_valid[slot] || ((offer_r || req_done_r) && offer_slot_r == slot_idx_t'(slot));
    end
  end

  // The memory port ends the job on an error response.
  /* verilator lint_off UNUSEDSIGNAL */  // error, spare user and count bits
  logic unused_inputs;
  assign unused_inputs = i_wr_resp_err ^ (|i_wr_resp_user) ^ (|i_bits_read.mask) ^
      (|set_count) ^ (|i_bits_read.tag.epoch) ^ (|offer_grant);
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({rmw_write_r, set_start, read_start}));

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready && !withdraw |=> o_wr_req_valid && $stable(o_wr_req));

  a_withdraw_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      withdraw |-> o_wr_req.above_floor && !i_wr_req_ready);

  a_send_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_r || req_done_r |-> byte_valid[offer_slot_r]);

  a_offer_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_take |-> id_ok[offer_idx] && byte_live[offer_idx]);

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(o_wr_data) &&
      $stable(o_wr_strb));

  a_strobe_match_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid |-> o_wr_strb != '0 && (o_wr_strb & ~(AXI_DW/8)'(4'hF << MATCH_LANE)) == '0);

  // verilog_format: on

  // Offers to other slots while a slot's head may take a write. Round robin
  // passes it over at most SLOTS - 1 times.
  int passed_over_r[SLOTS];

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || !(byte_valid[slot] && byte_live[slot] && id_ok[slot]) ||
          (offer_take && offer_idx == slot_idx_t'(slot))) begin
        passed_over_r[slot] <= 0;
      end else if (offer_take) begin
        passed_over_r[slot] <= passed_over_r[slot] + 1;
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_offer_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over_r[slot] < SLOTS);
  end
`endif

endmodule
