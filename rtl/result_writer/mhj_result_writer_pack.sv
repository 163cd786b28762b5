// =============================================================================
// mhj_result_writer_pack.sv : per-slot unit compaction and beat packing
// =============================================================================

module mhj_result_writer_pack
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int LANES = num_lanes(BUILD),
    localparam int SLOTS = num_slots(BUILD),
    localparam int AXI_DW = axi_data_w(BUILD),
    localparam int BEAT_UNITS = AXI_DW / OUT_UNIT_W
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_res_valid,
    output logic                               o_res_ready,
    input  beat_hdr_t                          i_res_hdr,
    input  res_lane_t                          i_res_lane      [LANES],
    input  slot_job_t                          i_slot_job      [SLOTS],
    input  slot_state_t                        i_slot_state    [SLOTS],
    input  logic        [     SLOTS-1:0]       i_slot_clear,
    input  logic        [     SLOTS-1:0]       i_flush,
    input  logic        [     SLOTS-1:0]       i_res_idle,
    output logic                               o_beat_valid,
    input  logic                               i_beat_ready,
    output slot_t                              o_beat_slot,
    output epoch_t                             o_beat_epoch,
    output addr_t                              o_beat_addr,
    output logic        [BEAT_UNITS-1:0][63:0] o_beat_units,
    output logic        [BEAT_UNITS-1:0]       o_beat_mask,
    output logic                               o_beat_has_data,
    output logic                               o_beat_close,
    output logic        [     SLOTS-1:0]       o_flush_taken,
    output logic        [     SLOTS-1:0]       o_overflow_taken,
    output logic        [     SLOTS-1:0]       o_slot_busy,
    output logic        [     SLOTS-1:0]       o_slot_held,
    output logic        [     SLOTS-1:0]       o_flush_hold
);

  localparam int UNITS_IN = LANES * OUT_UNITS;
  localparam int PIECES = (UNITS_IN + BEAT_UNITS - 1) / BEAT_UNITS;
  localparam int PIECE_W = (PIECES > 1) ? $clog2(PIECES) : 1;
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int FILL_W = $clog2(BEAT_UNITS);
  localparam int IN_COUNT_W = $clog2(UNITS_IN + 1);
  localparam int PIECE_COUNT_W = $clog2(BEAT_UNITS + 1);
  localparam int TOTAL_W = FILL_W + 2;
  localparam int UNIT_BYTES_LOG2 = 3;
  localparam int QUEUED_W = 2;
  localparam int SLOT_INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  typedef logic [OUT_UNIT_W-1:0] unit_t;
  typedef logic [IN_COUNT_W-1:0] in_count_t;
  typedef logic [PIECE_COUNT_W-1:0] piece_count_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef unit_t [2*BEAT_UNITS-1:0] window_t;

  typedef struct packed {
    logic                 counted;
    slot_t                slot;
    epoch_t               epoch;
    logic [UNITS_IN-1:0]  mask;
    unit_t [UNITS_IN-1:0] unit_data;
  } in_entry_t;

  // ===========================================================================
  // Input queue
  // ===========================================================================

  in_entry_t       in_entry;
  in_entry_t       queue_entry;
  logic            in_push;
  logic            queue_valid;
  logic            queue_pop_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is tracked per slot instead
  logic      [1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    in_entry.counted = slot_set#(SLOTS)::tag_live(i_slot_state, '0, i_res_hdr.tag);
    in_entry.slot = i_res_hdr.tag.slot;
    in_entry.epoch = i_res_hdr.tag.epoch;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int unit = 0; unit < OUT_UNITS; unit++) begin
        in_entry.mask[lane*OUT_UNITS+unit] = i_res_lane[lane].mask[unit];
        in_entry.unit_data[lane*OUT_UNITS+unit] = i_res_lane[lane].unit[unit];
      end
    end
  end

  // Empty beats are taken and dropped here. Dead beats are dropped at the
  // packer, and only beats live on entry hold their slot busy.
  assign in_push = i_res_valid && i_rst_n && (in_entry.mask != '0);

  logic in_ready;

  mhj_fifo #(
      .WIDTH($bits(in_entry_t)),
      .DEPTH(2)
  ) u_in_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(in_push),
      .o_ready(in_ready),
      .i_data (in_entry),
      .o_valid(queue_valid),
      .i_ready(queue_pop_ready),
      .o_data (queue_entry),
      .o_count(queue_count)
  );

  // Nothing is taken while the unit is held in reset.
  assign o_res_ready = in_ready && i_rst_n;

  // ===========================================================================
  // Compaction
  // ===========================================================================

  unit_t [  UNITS_IN-1:0]                 compact_units;
  logic  [IN_COUNT_W-1:0]                 compact_count;
  logic  [  UNITS_IN-1:0][IN_COUNT_W-1:0] destination;

  always_comb begin
    compact_count = '0;
    for (int index = 0; index < UNITS_IN; index++) begin
      destination[index] = compact_count;
      compact_count      = compact_count + IN_COUNT_W'(queue_entry.mask[index]);
    end
    for (int place = 0; place < UNITS_IN; place++) begin
      compact_units[place] = '0;
      for (int index = place; index < UNITS_IN; index++) begin
        if (queue_entry.mask[index] && destination[index] == in_count_t'(place)) begin
          compact_units[place] = compact_units[place] | queue_entry.unit_data[index];
        end
      end
    end
  end

  // ===========================================================================
  // Piece split
  // ===========================================================================

  // An input beat can hold more units than an output beat, so it is passed
  // on in pieces of at most one output beat each.
  logic                       split_valid_r;
  logic                       split_counted_r;
  slot_t                      split_slot_r;
  epoch_t                     split_epoch_r;
  unit_t  [     UNITS_IN-1:0] split_units_r;
  logic   [   IN_COUNT_W-1:0] split_count_r;
  logic   [      PIECE_W-1:0] split_piece_r;
  logic                       split_move;
  logic                       split_last;
  unit_t  [   BEAT_UNITS-1:0] split_piece_units;
  logic   [PIECE_COUNT_W-1:0] split_piece_count;
  logic   [   IN_COUNT_W-1:0] split_remaining;
  logic                       piece_free;

  assign split_remaining = split_count_r - in_count_t'(int'(split_piece_r) * BEAT_UNITS);
  assign split_last = (split_remaining <= in_count_t'(BEAT_UNITS));
  assign split_piece_count = split_last ? split_remaining[PIECE_COUNT_W-1:0] : piece_count_t'(BEAT_UNITS);
  assign split_piece_units = split_units_r[int'(split_piece_r)*BEAT_UNITS+:BEAT_UNITS];
  assign split_move = split_valid_r && piece_free;
  assign queue_pop_ready = !split_valid_r || (split_move && split_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_valid_r <= 1'b0;
      split_piece_r <= '0;
    end else if (queue_pop_ready) begin
      split_valid_r <= queue_valid;
      split_piece_r <= '0;
    end else if (split_move) begin
      split_piece_r <= split_piece_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop_ready && queue_valid) begin
      split_counted_r <= queue_entry.counted;
      split_slot_r <= queue_entry.slot;
      split_epoch_r <= queue_entry.epoch;
      split_units_r <= compact_units;
      split_count_r <= compact_count;
    end
  end

  // ===========================================================================
  // Piece register
  // ===========================================================================

  logic                       piece_valid_r;
  logic                       piece_counted_r;
  slot_t                      piece_slot_r;
  epoch_t                     piece_epoch_r;
  unit_t  [   BEAT_UNITS-1:0] piece_units_r;
  logic   [PIECE_COUNT_W-1:0] piece_count_r;
  logic                       piece_take;

  assign piece_free = !piece_valid_r || piece_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) piece_valid_r <= 1'b0;
    else if (piece_free) piece_valid_r <= split_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (split_move) begin
      piece_counted_r <= split_counted_r;
      piece_slot_r <= split_slot_r;
      piece_epoch_r <= split_epoch_r;
      piece_units_r <= split_piece_units;
      piece_count_r <= split_piece_count;
    end
  end

  // ===========================================================================
  // Per-slot packer state
  // ===========================================================================

  logic   [       SLOTS-1:0]                 started_r;
  logic   [       SLOTS-1:0][    FILL_W-1:0] fill_r;
  unit_t  [       SLOTS-1:0][BEAT_UNITS-1:0] partial_r;
  logic   [       SLOTS-1:0][BEAT_UNITS-1:0] pending_r;
  logic   [       SLOTS-1:0][          63:0] room_r;
  addr_t  [       SLOTS-1:0]                 beat_addr_r;
  epoch_t [       SLOTS-1:0]                 epoch_r;
  logic   [       SLOTS-1:0]                 overflow_r;
  logic   [       SLOTS-1:0]                 flush_req_r;
  logic   [       SLOTS-1:0]                 overflow_req_r;
  logic   [       SLOTS-1:0][  QUEUED_W-1:0] queued_r;

  // ===========================================================================
  // Flush selection
  // ===========================================================================

  // A flush waits for every earlier beat of its slot, those still in the
  // result mux included. An overflow flush does not, because later beats of
  // that slot are dropped anyway.
  logic   [       SLOTS-1:0]                 flush_ready;
  logic                                      flush_any;
  slot_t                                     flush_slot;
  logic                                      out_free;
  logic                                      flush_op;
  logic   [SLOT_INDEX_W-1:0]                 flush_index;

  always_comb begin
    flush_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      flush_ready[slot] = overflow_req_r[slot] || (flush_req_r[slot] && i_res_idle[slot] &&
          queued_r[slot] == '0 && !(piece_valid_r && piece_counted_r && piece_slot_r == slot_t'(slot)));
      if (flush_ready[slot]) flush_slot = slot_t'(slot);
    end
  end

  assign flush_index = flush_slot[SLOT_INDEX_W-1:0];
  assign flush_any = |flush_ready;
  assign flush_op = flush_any && out_free;
  assign piece_take = piece_valid_r && !flush_any && out_free;

  // ===========================================================================
  // Pack one piece
  // ===========================================================================

  logic                                      piece_live;
  logic                                      piece_drop;
  logic                                      piece_started;
  logic  [             63:0]                 piece_room;
  logic                                      piece_overflow;
  logic  [PIECE_COUNT_W-1:0]                 piece_fit;
  logic  [       FILL_W-1:0]                 piece_fill;
  logic  [      TOTAL_W-1:0]                 piece_total;
  logic                                      piece_emit;
  addr_t                                     piece_addr;
  logic  [   BEAT_UNITS-1:0]                 fit_mask;
  logic  [ 2*BEAT_UNITS-1:0]                 window_mask;
  logic  [ 2*BEAT_UNITS-1:0][OUT_UNIT_W-1:0] window_units;
  logic  [ 2*BEAT_UNITS-1:0][OUT_UNIT_W-1:0] shifted_units;
  logic  [ 2*BEAT_UNITS-1:0]                 shifted_mask;
  logic  [ SLOT_INDEX_W-1:0]                 piece_index;
  addr_t                                     piece_out_addr;
  addr_t                                     piece_out_size;

  always_comb begin
    piece_out_addr = i_slot_job[0].out_addr;
    piece_out_size = i_slot_job[0].out_size;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (piece_slot_r == slot_t'(slot)) begin
        piece_out_addr = i_slot_job[slot].out_addr;
        piece_out_size = i_slot_job[slot].out_size;
      end
    end
  end

  assign piece_index = piece_slot_r[SLOT_INDEX_W-1:0];
  assign piece_live = slot_set#(SLOTS)::tag_live(i_slot_state, '0, {piece_slot_r, piece_epoch_r});
  assign piece_started = started_r[piece_index];
  assign piece_drop = !piece_live || overflow_r[piece_index];
  assign piece_room = piece_started ? room_r[piece_index] : 64'(piece_out_size >> UNIT_BYTES_LOG2);
  assign piece_fill = piece_started ? fill_r[piece_index] : '0;
  assign piece_addr = piece_started ? beat_addr_r[piece_index] : piece_out_addr;

  // Room is compared in two parts so no wide subtract sits in front of it.
  assign piece_overflow = (piece_room[63:PIECE_COUNT_W] == '0) &&
                          (piece_room[PIECE_COUNT_W-1:0] < piece_count_r);
  assign piece_fit = piece_overflow ? piece_room[PIECE_COUNT_W-1:0] : piece_count_r;

  always_comb begin
    for (int place = 0; place < BEAT_UNITS; place++) begin
      fit_mask[place] = (piece_count_t'(place) < piece_fit);
    end
  end

  assign shifted_units = window_t'({{(BEAT_UNITS * OUT_UNIT_W) {1'b0}}, piece_units_r} <<
                                  (OUT_UNIT_W * int'(piece_fill)));
  assign shifted_mask = {{BEAT_UNITS{1'b0}}, fit_mask} << piece_fill;

  always_comb begin
    for (int place = 0; place < 2 * BEAT_UNITS; place++) begin
      if (place < BEAT_UNITS && fill_t'(place) < piece_fill) begin
        window_units[place] = partial_r[piece_index][place];
        window_mask[place]  = pending_r[piece_index][place];
      end else begin
        window_units[place] = shifted_units[place];
        window_mask[place]  = shifted_mask[place];
      end
    end
  end

  assign piece_total = TOTAL_W'(piece_fill) + TOTAL_W'(piece_fit);
  assign piece_emit  = piece_take && !piece_drop && (piece_total >= total_t'(BEAT_UNITS));

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic out_valid_r;

  assign out_free     = !out_valid_r || i_beat_ready;
  assign o_beat_valid = out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else if (out_free) out_valid_r <= flush_op || piece_emit;
  end

  always_ff @(posedge i_clk) begin
    if (flush_op) begin
      o_beat_slot     <= flush_slot;
      o_beat_epoch    <= epoch_r[flush_index];
      o_beat_addr     <= beat_addr_r[flush_index];
      o_beat_units    <= partial_r[flush_index];
      o_beat_mask     <= pending_r[flush_index];
      o_beat_has_data <= started_r[flush_index] && (pending_r[flush_index] != '0);
      o_beat_close    <= 1'b1;
    end else if (piece_emit) begin
      o_beat_slot     <= piece_slot_r;
      o_beat_epoch    <= piece_epoch_r;
      o_beat_addr     <= piece_addr;
      o_beat_units    <= window_units[BEAT_UNITS-1:0];
      o_beat_mask     <= window_mask[BEAT_UNITS-1:0];
      o_beat_has_data <= 1'b1;
      o_beat_close    <= 1'b0;
    end
  end

  // ===========================================================================
  // Per-slot state update
  // ===========================================================================

  logic split_done;

  assign split_done = split_move && split_last;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n) begin
        started_r[slot]      <= 1'b0;
        fill_r[slot]         <= '0;
        pending_r[slot]      <= '0;
        overflow_r[slot]     <= 1'b0;
        flush_req_r[slot]    <= 1'b0;
        overflow_req_r[slot] <= 1'b0;
        queued_r[slot]       <= '0;
      end else begin
        queued_r[slot] <= queued_r[slot]
            + QUEUED_W'(in_push && in_ready && in_entry.counted && in_entry.slot == slot_t'(slot))
            - QUEUED_W'(split_done && split_counted_r && split_slot_r == slot_t'(slot));

        // Data of a dead job is dropped so the slot can go idle before clear.
        if (started_r[slot] && !beat_live(i_slot_state[slot], epoch_r[slot])) begin
          pending_r[slot] <= '0;
        end

        if (piece_take && !piece_drop && piece_slot_r == slot_t'(slot)) begin
          started_r[slot] <= 1'b1;
          epoch_r[slot]   <= piece_epoch_r;
          room_r[slot]    <= piece_room - 64'(piece_fit);
          if (piece_overflow) begin
            overflow_r[slot]     <= 1'b1;
            overflow_req_r[slot] <= 1'b1;
          end
          if (piece_total >= total_t'(BEAT_UNITS)) begin
            fill_r[slot]      <= FILL_W'(piece_total - total_t'(BEAT_UNITS));
            partial_r[slot]   <= window_units[2*BEAT_UNITS-1:BEAT_UNITS];
            pending_r[slot]   <= window_mask[2*BEAT_UNITS-1:BEAT_UNITS];
            beat_addr_r[slot] <= piece_addr + addr_t'(BEAT_BYTES);
          end else begin
            fill_r[slot]      <= FILL_W'(piece_total);
            partial_r[slot]   <= window_units[BEAT_UNITS-1:0];
            pending_r[slot]   <= window_mask[BEAT_UNITS-1:0];
            beat_addr_r[slot] <= piece_addr;
          end
        end

        if (flush_op && flush_slot == slot_t'(slot)) begin
          pending_r[slot]      <= '0;
          flush_req_r[slot]    <= 1'b0;
          overflow_req_r[slot] <= 1'b0;
        end

        if (i_flush[slot]) flush_req_r[slot] <= 1'b1;

        if (i_slot_clear[slot]) begin
          started_r[slot]      <= 1'b0;
          fill_r[slot]         <= '0;
          pending_r[slot]      <= '0;
          overflow_r[slot]     <= 1'b0;
          flush_req_r[slot]    <= 1'b0;
          overflow_req_r[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_flush_taken[slot] = flush_op && flush_slot == slot_t'(slot) && flush_req_r[slot];
      o_overflow_taken[slot] = flush_op && flush_slot == slot_t'(slot) && overflow_req_r[slot];
      o_flush_hold[slot] = o_flush_taken[slot] && piece_valid_r && piece_slot_r != slot_t'(slot);
      o_slot_held[slot] = (pending_r[slot] != '0) || (out_valid_r && o_beat_slot == slot_t'(slot));
      o_slot_busy[slot]      = o_slot_held[slot] || (queued_r[slot] != '0) ||
                               flush_req_r[slot] || overflow_req_r[slot] ||
                               (piece_valid_r && piece_counted_r && piece_slot_r == slot_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && !o_res_ready |=> i_res_valid && $stable(i_res_hdr));

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(o_beat_addr) &&
      $stable(o_beat_mask) && $stable(o_beat_slot));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    a_pending_below_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pending_r[slot] >> fill_r[slot]) == '0);

    a_queued_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        split_done && split_counted_r && split_slot_r == slot_t'(slot) |-> queued_r[slot] != '0);
  end

  // No live beat of a slot enters after its flush has closed the last burst,
  // until the slot is cleared.
  logic [SLOTS-1:0] flushed_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || i_slot_clear[slot]) flushed_r[slot] <= 1'b0;
      else if (o_flush_taken[slot] && !overflow_r[slot]) flushed_r[slot] <= 1'b1;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_flush_checks
    a_flush_behind_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_flush_taken[slot] && !overflow_req_r[slot] |-> i_res_idle[slot] &&
        queued_r[slot] == '0 && !(piece_valid_r && piece_counted_r && piece_slot_r == slot_t'(slot)));

    a_no_beat_after_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_push && in_ready && in_entry.counted && in_entry.slot == slot_t'(slot) |->
        !flushed_r[slot]);
  end

  a_beat_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && o_beat_has_data |-> o_beat_addr[$clog2(BEAT_BYTES)-1:0] == '0);

  a_piece_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      piece_valid_r |-> piece_count_r != '0 && piece_count_r <= piece_count_t'(BEAT_UNITS));
  // verilog_format: on
`endif

endmodule
