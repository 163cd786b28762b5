// =============================================================================
// mhj_col_reader_fetch.sv : column chunk prefetch against reserved ring space
// =============================================================================

module mhj_col_reader_fetch
  import mhj_pkg::*;
#(
    parameter  build_e BUILD       = BUILD_LARGE,
    parameter  int     STREAMS     = 8,
    parameter  int     BLOCK_BEATS = 8,
    parameter  int     COL_BLOCKS  = 16,
    parameter  int     BITMAP_RING = 4,
    localparam int     SLOTS       = num_slots(BUILD),
    localparam int     SLOT_IDX_W  = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int     ALL_STREAMS = SLOTS * STREAMS,
    localparam int     DSTREAMS    = SLOTS * KEY_COLS,
    localparam int     DSTREAM_W   = $clog2(DSTREAMS),
    localparam int     BLOCK_W     = $clog2(COL_BLOCKS),
    localparam int     HELD_W      = $clog2(COL_BLOCKS + 1),
    localparam int     BEAT_LOG2   = $clog2(axi_data_w(BUILD) / 8),
    localparam int     BEAT_ADDR_W = ADDR_W - BEAT_LOG2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // stream setup
    input  logic                                        i_load,
    input  logic     [ SLOT_IDX_W-1:0]                  i_load_slot,
    input  logic     [    STREAMS-1:0]                  i_load_active,
    input  logic     [    STREAMS-1:0][BEAT_ADDR_W-1:0] i_load_addr,
    input  logic     [    STREAMS-1:0][      ROW_W-1:0] i_load_beats,
    // slot control
    input  job_tag_t                                    i_slot_tag    [SLOTS],
    input  logic     [      SLOTS-1:0]                  i_slot_live,
    input  logic     [      SLOTS-1:0]                  i_slot_reset,
    // bitmap beats leaving their ring
    input  logic     [ALL_STREAMS-1:0]                  i_pop,
    // column blocks
    input  logic     [   DSTREAMS-1:0]                  i_take_ok,
    input  logic     [   KEY_COLS-1:0][    BLOCK_W-1:0] i_free_block,
    input  logic     [   DSTREAMS-1:0][     HELD_W-1:0] i_held,
    input  logic     [   KEY_COLS-1:0]                  i_pool_short,
    output logic                                        o_take,
    output logic     [  DSTREAM_W-1:0]                  o_take_stream,
    // read client
    output logic                                        o_rd_req_valid,
    input  logic                                        i_rd_req_ready,
    output mem_req_t                                    o_rd_req,
    output logic     [      SLOTS-1:0]                  o_slot_idle
);

  localparam int BLOCK_LOG2 = $clog2(BLOCK_BEATS);
  localparam int BURST_W = BLOCK_LOG2 + 1;
  localparam int BITMAP_READ = BITMAP_RING / 2;
  localparam int BITMAP_LOG2 = $clog2(BITMAP_READ);
  localparam int COUNT_W = $clog2(BITMAP_RING + 1);
  localparam int STREAM_LOG2 = $clog2(STREAMS);
  localparam logic [11:0] PAGE_BEATS = 12'(unsigned'(PAGE_BYTES >> BEAT_LOG2));
  localparam int GRANT_W = $clog2(ALL_STREAMS);

  function automatic logic is_data(int stream);
    return (stream % STREAMS) < KEY_COLS;
  endfunction

  function automatic int data_index(int stream);
    return (stream / STREAMS) * KEY_COLS + (stream % STREAMS);
  endfunction

  // ===========================================================================
  // Stream state
  // ===========================================================================

  logic [ALL_STREAMS-1:0]                  active_r;
  logic [ALL_STREAMS-1:0][BEAT_ADDR_W-1:0] addr_r;
  logic [ALL_STREAMS-1:0][      ROW_W-1:0] left_r;
  logic [ALL_STREAMS-1:0][    COUNT_W-1:0] reserved_r;
  logic [ALL_STREAMS-1:0][    BURST_W-1:0] burst;
  logic [ALL_STREAMS-1:0]                  eligible;
  logic [ALL_STREAMS-1:0]                  eligible_r;
  logic [ALL_STREAMS-1:0]                  stream_live;
  logic [ALL_STREAMS-1:0]                  stream_reset;
  logic [ALL_STREAMS-1:0]                  stream_load;

  // Column reads fill one block and stop at its end. Blocks are aligned in
  // memory, so no read crosses 4 KiB. Bitmap reads are short, because a
  // bitmap beat lasts many groups.
  always_comb begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      logic [BURST_W-1:0] to_boundary;
      if (is_data(stream)) begin
        to_boundary = BURST_W'(unsigned'(BLOCK_BEATS)) - {1'b0, addr_r[stream][BLOCK_LOG2-1:0]};
      end else begin
        to_boundary = BURST_W'(unsigned'(BITMAP_READ)) - BURST_W'(addr_r[stream][BITMAP_LOG2-1:0]);
      end
      burst[stream] = (left_r[stream] < ROW_W'(to_boundary)) ? BURST_W'(left_r[stream])
                                                            : to_boundary;
      if (is_data(stream)) begin
        eligible[stream] = active_r[stream] && (left_r[stream] != '0) &&
            i_take_ok[data_index(stream)];
      end else begin
        eligible[stream] = active_r[stream] && (left_r[stream] != '0)
                           && (COUNT_W'(unsigned'(BITMAP_RING)) - reserved_r[stream]
                               >= COUNT_W'(burst[stream]));
      end
      stream_live[stream]  = i_slot_live[stream/STREAMS];
      stream_reset[stream] = i_slot_reset[stream/STREAMS];
      stream_load[stream]  = i_load && (int'(i_load_slot) == stream / STREAMS);
    end
  end

  // Fewest blocks first in a short pool. Streams within their own two blocks
  // draw on their reservation and neither yield nor make others yield.
  localparam int RESERVED = 2;

  logic [ALL_STREAMS-1:0] yield_block;

  always_comb begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      yield_block[stream] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (is_data(stream) && slot != stream / STREAMS
            && i_pool_short[(stream%STREAMS)%KEY_COLS]
            && i_held[data_index(stream)] >= HELD_W'(unsigned'(RESERVED))
            && eligible[slot*STREAMS+stream%STREAMS] && stream_live[slot*STREAMS+stream%STREAMS]
            && i_held[data_index(slot*STREAMS+stream%STREAMS)] >= HELD_W'(unsigned'(RESERVED))
            && i_held[data_index(slot*STREAMS+stream%STREAMS)] < i_held[data_index(stream)]) begin
          yield_block[stream] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Pick and request register
  // ===========================================================================

  // Eligibility is registered to keep the arbiter off the counter compares.
  // A stream just granted sits out one cycle, because its registered
  // eligibility predates the grant.
  logic     [ALL_STREAMS-1:0] arb_request;
  logic     [ALL_STREAMS-1:0] arb_grant;
  logic     [    GRANT_W-1:0] arb_index;
  logic                       arb_valid;
  logic                       request_load;
  logic                       request_valid_r;
  mem_req_t                   request_r;
  logic     [ SLOT_IDX_W-1:0] request_slot_r;
  logic     [ALL_STREAMS-1:0] granted;

  logic     [ALL_STREAMS-1:0] column_taken;

  assign arb_request  = eligible_r & stream_live & ~stream_reset;
  assign request_load = arb_valid && (!request_valid_r || i_rd_req_ready);
  assign granted      = request_load ? arb_grant : '0;

  // A take changes the pool that every stream of its column checked, so the
  // whole column sits out a cycle.
  always_comb begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      column_taken[stream] = 1'b0;
      for (int other = 0; other < ALL_STREAMS; other++) begin
        if (is_data(stream) && other % STREAMS == stream % STREAMS && granted[other]) begin
          column_taken[stream] = 1'b1;
        end
      end
    end
  end

  assign o_take = request_load && is_data(int'(arb_index));
  assign o_take_stream = DSTREAM_W'(unsigned'(data_index(int'(arb_index))));

  mhj_rr_arb #(
      .N(ALL_STREAMS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_request),
      .i_advance  (request_load),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_index),
      .o_valid    (arb_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
    end else begin
      eligible_r <= eligible & ~yield_block & ~granted & ~column_taken & ~stream_reset
          & ~stream_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else if (request_load) begin
      request_valid_r <= 1'b1;
    end else if (i_rd_req_ready) begin
      request_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_load) begin
      request_r.addr    <= {addr_r[arb_index], BEAT_LOG2'(0)};
      request_r.len     <= MEM_LEN_W'(burst[arb_index] - 1'b1);
      request_r.tag     <= i_slot_tag[SLOT_IDX_W'(arb_index>>STREAM_LOG2)];
      // The command names no context. Column reads are checked against the
      // window copy of their job tag, so the field stays zero.
      request_r.ctx     <= '0;
      request_r.host    <= 1'b0;
      request_r.scratch <= 1'b0;
      request_r.user    <= MEM_USER_W'(arb_index);
      request_r.above_floor <= 1'b0;
      if (is_data(int'(arb_index))) begin
        request_r.user[GRANT_W+:BLOCK_W] <= i_free_block[arb_index[STREAM_LOG2-2:0]];
      end
      request_slot_r <= SLOT_IDX_W'(arb_index >> STREAM_LOG2);
    end
  end

  assign o_rd_req_valid = request_valid_r;
  assign o_rd_req       = request_r;

  // ===========================================================================
  // Stream counters
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= '0;
      reserved_r <= '0;
      left_r     <= '0;
    end else begin
      for (int stream = 0; stream < ALL_STREAMS; stream++) begin
        if (stream_reset[stream]) begin
          active_r[stream]   <= 1'b0;
          reserved_r[stream] <= '0;
          left_r[stream]     <= '0;
        end else if (stream_load[stream]) begin
          active_r[stream]   <= i_load_active[stream%STREAMS];
          reserved_r[stream] <= '0;
          left_r[stream]     <= i_load_active[stream%STREAMS] ? i_load_beats[stream%STREAMS] : '0;
        end else begin
          if (!is_data(stream)) begin
            reserved_r[stream] <= reserved_r[stream]
                + (granted[stream] ? COUNT_W'(burst[stream]) : '0) - COUNT_W'(i_pop[stream]);
          end
          if (granted[stream]) left_r[stream] <= left_r[stream] - ROW_W'(burst[stream]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      if (stream_load[stream]) begin
        addr_r[stream] <= i_load_addr[stream%STREAMS];
      end else if (granted[stream]) begin
        addr_r[stream] <= addr_r[stream] + BEAT_ADDR_W'(burst[stream]);
      end
    end
  end

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !(request_valid_r && int'(request_slot_r) == slot);
      for (int stream = slot * STREAMS; stream < (slot + 1) * STREAMS; stream++) begin
        if (reserved_r[stream] != '0 || left_r[stream] != '0) o_slot_idle[slot] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_request_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> (o_rd_req.addr[11:0] >> BEAT_LOG2) + 12'(o_rd_req.len) < PAGE_BEATS);

  a_request_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> int'(o_rd_req.len) < BLOCK_BEATS);

  for (genvar stream = 0; stream < ALL_STREAMS; stream++) begin : g_stream_check
    a_reserved_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        active_r[stream] |-> int'(reserved_r[stream]) <= BITMAP_RING);

    a_pop_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pop[stream] && !stream_reset[stream] |-> reserved_r[stream] != '0);
  end

  a_load_reset_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !i_slot_reset[i_load_slot]);
`endif

endmodule
