// =============================================================================
// mhj_col_reader_assembler.sv : group pick, slice extraction and tuple assembly
// =============================================================================

module mhj_col_reader_assembler
  import mhj_pkg::*;
#(
    parameter  build_e BUILD      = BUILD_LARGE,
    parameter  int     CHUNK_W    = 32,
    localparam int     LANES      = num_lanes(BUILD),
    localparam int     SLOTS      = num_slots(BUILD),
    localparam int     AXI_DW     = axi_data_w(BUILD),
    localparam int     SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int     DSTREAMS   = SLOTS * KEY_COLS,
    localparam int     GRANT_W    = $clog2(DSTREAMS),
    localparam int     BEAT_LOG2  = $clog2(AXI_DW / 8),
    localparam int     CHUNK_LOG2 = $clog2(CHUNK_W)
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    // stream setup
    input  logic                                                      i_load,
    input  logic         [SLOT_IDX_W-1:0]                             i_load_slot,
    input  job_tag_t                                                  i_load_tag,
    input  stream_kind_e                                              i_load_kind,
    input  row_t                                                      i_load_rows,
    input  row_t                                                      i_load_row_base,
    input  logic         [           2:0]                             i_load_num_cols,
    input  logic         [  KEY_COLS-1:0][           1:0]             i_load_width_log2,
    input  logic         [  KEY_COLS-1:0]                             i_load_bitmap,
    input  logic         [  KEY_COLS-1:0][ BEAT_LOG2-1:0]             i_load_offset,
    input  logic         [  KEY_COLS-1:0][CHUNK_LOG2-1:0]             i_load_bit_offset,
    // slot control
    input  logic         [     SLOTS-1:0]                             i_slot_live,
    input  logic         [     SLOTS-1:0]                             i_slot_reset,
    output logic         [     SLOTS-1:0]                             o_finish,
    output logic         [     SLOTS-1:0]                             o_slot_idle,
    output logic         [     SLOTS-1:0]                             o_kill_hold,
    // column pair reads
    output logic         [  DSTREAMS-1:0]                             o_two,
    input  logic         [  DSTREAMS-1:0]                             i_ready,
    output logic                                                      o_pick,
    output logic         [SLOT_IDX_W-1:0]                             o_pick_slot,
    output logic         [  KEY_COLS-1:0]                             o_pick_used,
    output logic         [  KEY_COLS-1:0]                             o_pick_pop,
    output logic                                                      o_issue_valid,
    output logic                                                      o_issue,
    input  logic                                                      i_issue_stall,
    input  logic         [  KEY_COLS-1:0][           1:0][AXI_DW-1:0] i_pair_data,
    // bitmap ring reads
    output logic         [  DSTREAMS-1:0]                             o_want,
    input  logic                                                      i_read_valid,
    input  logic         [   GRANT_W-1:0]                             i_read_stream,
    input  logic         [   CHUNK_W-1:0]                             i_read_data,
    // tuples
    output logic                                                      o_beat_valid,
    input  logic                                                      i_beat_ready,
    output beat_hdr_t                                                 o_beat_hdr,
    output tuple_lane_t                                               o_beat_lane      [LANES],
    output logic                                                      o_done_valid,
    output job_tag_t                                                  o_done_tag,
    // destination credits
    input  logic         [ NUM_DESTS-1:0][     SLOTS-1:0]             i_credit_return
);

  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int SLICE_W = LANES * COL_W;
  localparam int LANE_CNT_W = $clog2(LANES + 1);
  localparam row_t LANE_ROWS = row_t'(unsigned'(LANES));
  localparam logic [BEAT_LOG2:0] BEAT_SIZE = (BEAT_LOG2 + 1)'(BEAT_BYTES);

  function automatic int data_stream(int slot, int col);
    return slot * KEY_COLS + col;
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic         [    SLOTS-1:0]                                             run_r;
  job_tag_t     [    SLOTS-1:0]                                             tag_r;
  stream_kind_e [    SLOTS-1:0]                                             kind_r;
  row_t         [    SLOTS-1:0]                                             rows_left_r;
  row_t         [    SLOTS-1:0]                                             row_next_r;
  logic         [    SLOTS-1:0][ KEY_COLS-1:0]                              used_r;
  logic         [    SLOTS-1:0][ KEY_COLS-1:0][           1:0]              width_log2_r;
  logic         [    SLOTS-1:0][NUM_DESTS-1:0]                              dest_r;
  logic         [    SLOTS-1:0][ KEY_COLS-1:0]                              bitmap_r;
  logic         [    SLOTS-1:0][ KEY_COLS-1:0][ BEAT_LOG2-1:0]              offset_r;

  // bitmap chunks, two a column
  logic         [    SLOTS-1:0][ KEY_COLS-1:0][           1:0][CHUNK_W-1:0] chunk_r;
  logic         [    SLOTS-1:0][ KEY_COLS-1:0][           1:0]              chunk_count_r;
  logic         [    SLOTS-1:0][ KEY_COLS-1:0]                              chunk_head_r;
  logic         [    SLOTS-1:0][ KEY_COLS-1:0][CHUNK_LOG2-1:0]              bit_pos_r;

  // ===========================================================================
  // Destination credits
  // ===========================================================================

  // A pick takes a credit of its stream's destination for its slot, and the
  // destination's queue gives it back when the beat leaves.
  logic         [NUM_DESTS-1:0][    SLOTS-1:0]                              credit_ok;
  logic         [NUM_DESTS-1:0][    SLOTS-1:0]                              credit_take;

  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : g_credit
    mhj_col_reader_credit #(
        .BUILD (BUILD),
        .FLOOR (dest_floor(beat_dest_e'(dest))),
        .CAP   (DEST_CREDITS),
        .SHARED(dest_shared(beat_dest_e'(dest)))
    ) u_credit (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_take  (credit_take[dest]),
        .i_return(i_credit_return[dest]),
        .o_ok    (credit_ok[dest])
    );
  end

  // ===========================================================================
  // Readiness
  // ===========================================================================

  // A group whose slice runs past the end of its beat needs the pair.
  logic [SLOTS-1:0][LANE_CNT_W-1:0]               group_rows;
  logic [SLOTS-1:0][  KEY_COLS-1:0][ BEAT_LOG2:0] data_end;
  logic [SLOTS-1:0][  KEY_COLS-1:0][CHUNK_LOG2:0] bit_end;
  logic [SLOTS-1:0]                               slot_ready;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      group_rows[slot] = (rows_left_r[slot] >= LANE_ROWS) ? LANE_CNT_W'(LANES)
                                                             : LANE_CNT_W'(rows_left_r[slot]);
      for (int col = 0; col < KEY_COLS; col++) begin
        data_end[slot][col] = {1'b0, offset_r[slot][col]}
            + ((BEAT_LOG2 + 1)'(group_rows[slot]) << width_log2_r[slot][col]);
        bit_end[slot][col] = {1'b0, bit_pos_r[slot][col]} + (CHUNK_LOG2 + 1)'(group_rows[slot]);
        o_two[data_stream(slot, col)] = (data_end[slot][col] > BEAT_SIZE);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic need_ok;
      need_ok = 1'b1;
      for (int col = 0; col < KEY_COLS; col++) begin
        if (used_r[slot][col] && group_rows[slot] != '0) begin
          if (!i_ready[data_stream(slot, col)]) need_ok = 1'b0;
          if (bitmap_r[slot][col] && chunk_count_r[slot][col] == '0) need_ok = 1'b0;
        end
      end
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        if (dest_r[slot][dest] && !credit_ok[dest][slot]) need_ok = 1'b0;
      end
      slot_ready[slot] = run_r[slot] && i_slot_live[slot] && !i_slot_reset[slot] && need_ok;
    end
  end

  // Bitmap chunks are wanted while one of the two places is neither full nor
  // about to be filled.
  logic [SLOTS-1:0][KEY_COLS-1:0] chunk_fill;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int col = 0; col < KEY_COLS; col++) begin
        chunk_fill[slot][col] = i_read_valid && int'(i_read_stream) == data_stream(slot, col) &&
            run_r[slot];
        o_want[data_stream(slot, col)] = run_r[slot] && bitmap_r[slot][col] &&
            (chunk_count_r[slot][col] == '0 ||
             (chunk_count_r[slot][col] == 2'd1 && !chunk_fill[slot][col]));
      end
    end
  end

  // ===========================================================================
  // Group pick
  // ===========================================================================

  // A pick registers the group, its issue reads the banks, and its slice is
  // cut from the pair a cycle later. The pair stays put while the read stage
  // waits, because only issues change it. The buffer can stall an issue for
  // a cycle to let a forced write in.
  typedef struct packed {
    beat_hdr_t                          hdr;
    logic [LANE_CNT_W-1:0]              rows;
    row_t                               row;
    logic [KEY_COLS-1:0]                used;
    logic [KEY_COLS-1:0][1:0]           width_log2;
    logic [KEY_COLS-1:0]                bitmap;
    logic [KEY_COLS-1:0][BEAT_LOG2-1:0] offset;
    logic [KEY_COLS-1:0][LANES-1:0]     valid_bits;
  } pick_t;

  typedef struct packed {
    beat_hdr_t                        hdr;
    logic [LANE_CNT_W-1:0]            rows;
    row_t                             row;
    logic [KEY_COLS-1:0]              used;
    logic [KEY_COLS-1:0][1:0]         width_log2;
    logic [KEY_COLS-1:0]              bitmap;
    logic [KEY_COLS-1:0][SLICE_W-1:0] slice;
    logic [KEY_COLS-1:0][LANES-1:0]   valid_bits;
  } group_t;

  logic   [     SLOTS-1:0] pick_grant;
  logic   [SLOT_IDX_W-1:0] pick_slot;
  logic                    pick_any;
  logic                    pick;
  pick_t                   pick_next;
  pick_t                   issue_r;
  logic                    issue_valid_r;
  logic                    issue_move;
  logic   [SLOT_IDX_W-1:0] issue_slot;
  pick_t                   read_r;
  logic                    read_valid_r;
  logic                    read_move;
  group_t                  group_in;
  group_t                  group_r;
  logic                    group_valid_r;
  logic                    group_move;
  logic                    group_free;
  logic                    out_free;

  // A group of a killed job goes on, because it holds a credit that only its
  // destination's queue returns.
  assign out_free = !o_beat_valid || i_beat_ready;
  assign group_move = group_valid_r && out_free;
  assign group_free = !group_valid_r || out_free;
  assign read_move = read_valid_r && group_free;
  assign issue_slot = SLOT_IDX_W'(issue_r.hdr.tag.slot);
  assign issue_move = issue_valid_r && !i_issue_stall && (!read_valid_r || read_move);
  assign pick = pick_any && (!issue_valid_r || issue_move);

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_pick_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (slot_ready),
      .i_advance  (pick),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_slot),
      .o_valid    (pick_any)
  );

  always_comb begin
    pick_next.hdr.tag    = tag_r[pick_slot];
    pick_next.hdr.kind   = kind_r[pick_slot];
    pick_next.hdr.last   = (rows_left_r[pick_slot] <= LANE_ROWS);
    pick_next.rows       = group_rows[pick_slot];
    pick_next.row        = row_next_r[pick_slot];
    pick_next.used       = used_r[pick_slot];
    pick_next.width_log2 = width_log2_r[pick_slot];
    pick_next.bitmap     = bitmap_r[pick_slot];
    pick_next.offset     = offset_r[pick_slot];
    for (int col = 0; col < KEY_COLS; col++) begin
      logic [CHUNK_W-1:0] chunk;
      chunk = chunk_r[pick_slot][col][chunk_head_r[pick_slot][col]];
      pick_next.valid_bits[col] = chunk[bit_pos_r[pick_slot][col]+:LANES];
      o_pick_pop[col] = data_end[pick_slot][col][BEAT_LOG2];
    end
  end

  assign o_pick        = pick;
  assign o_pick_slot   = pick_slot;
  assign o_pick_used   = (group_rows[pick_slot] != '0) ? used_r[pick_slot] : '0;
  assign o_issue_valid = issue_valid_r;
  assign o_issue       = issue_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else if (pick || issue_move) begin
      issue_valid_r <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) issue_r <= pick_next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else if (issue_move || read_move) begin
      read_valid_r <= issue_move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_move) read_r <= issue_r;
  end

  // Each column slice starts at the column's byte offset in its pair.
  always_comb begin
    group_in.hdr        = read_r.hdr;
    group_in.rows       = read_r.rows;
    group_in.row        = read_r.row;
    group_in.used       = read_r.used;
    group_in.width_log2 = read_r.width_log2;
    group_in.bitmap     = read_r.bitmap;
    group_in.valid_bits = read_r.valid_bits;
    for (int col = 0; col < KEY_COLS; col++) begin
      group_in.slice[col] = SLICE_W'({i_pair_data[col][1], i_pair_data[col][0]}
                                     >> {read_r.offset[col], 3'b000});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
    end else if (group_free) begin
      group_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_move) group_r <= group_in;
  end

  // ===========================================================================
  // Slot and window updates
  // ===========================================================================

  logic [SLOTS-1:0] slot_pick;
  logic [SLOTS-1:0] slot_load;

  always_comb begin
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        credit_take[dest][slot] = pick && pick_grant[slot] && dest_r[slot][dest];
      end
    end
  end

  // A slot finishes when its last group issues, not at the pick, because the
  // buffer must keep the group's blocks until their banks are read.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_pick[slot] = pick && pick_grant[slot];
      slot_load[slot] = i_load && int'(i_load_slot) == slot;
      o_finish[slot]  = issue_move && issue_r.hdr.last && int'(issue_slot) == slot;
    end
  end

  logic [SLOTS-1:0][KEY_COLS-1:0] chunk_pop;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int col = 0; col < KEY_COLS; col++) begin
        chunk_pop[slot][col] = slot_pick[slot] && bitmap_r[slot][col]
            && bit_end[slot][col][CHUNK_LOG2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r         <= '0;
      chunk_count_r <= '0;
      chunk_head_r  <= '0;
      rows_left_r   <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_slot_reset[slot]) begin
          run_r[slot]         <= 1'b0;
          chunk_count_r[slot] <= '0;
          chunk_head_r[slot]  <= '0;
          rows_left_r[slot]   <= '0;
        end else if (slot_load[slot]) begin
          run_r[slot]         <= 1'b1;
          chunk_count_r[slot] <= '0;
          chunk_head_r[slot]  <= '0;
          rows_left_r[slot]   <= i_load_rows;
        end else begin
          if (slot_pick[slot]) begin
            rows_left_r[slot] <= rows_left_r[slot] - ROW_W'(group_rows[slot]);
            if (pick_next.hdr.last) run_r[slot] <= 1'b0;
          end
          for (int col = 0; col < KEY_COLS; col++) begin
            chunk_count_r[slot][col] <= chunk_count_r[slot][col]
                + 2'(chunk_fill[slot][col]) - 2'(chunk_pop[slot][col]);
            chunk_head_r[slot][col] <= chunk_head_r[slot][col] ^ chunk_pop[slot][col];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_load[slot]) begin
        tag_r[slot]                          <= i_load_tag;
        kind_r[slot]                         <= i_load_kind;
        dest_r[slot]                         <= '0;
        dest_r[slot][beat_dest(i_load_kind)] <= 1'b1;
        row_next_r[slot]                     <= i_load_row_base;
        width_log2_r[slot]                   <= i_load_width_log2;
        for (int col = 0; col < KEY_COLS; col++) begin
          used_r[slot][col]    <= (col < int'(i_load_num_cols));
          bitmap_r[slot][col]  <= i_load_bitmap[col] && (col < int'(i_load_num_cols));
          offset_r[slot][col]  <= i_load_offset[col];
          bit_pos_r[slot][col] <= i_load_bit_offset[col];
        end
      end else if (slot_pick[slot]) begin
        row_next_r[slot] <= row_next_r[slot] + ROW_W'(group_rows[slot]);
        for (int col = 0; col < KEY_COLS; col++) begin
          offset_r[slot][col]  <= data_end[slot][col][BEAT_LOG2-1:0];
          bit_pos_r[slot][col] <= bit_end[slot][col][CHUNK_LOG2-1:0];
        end
      end
    end
  end

  // A fill lands behind the head, or in the head place when the pair of
  // places is empty.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int col = 0; col < KEY_COLS; col++) begin
        if (chunk_fill[slot][col]) begin
          chunk_r[slot][col][chunk_head_r[slot][col]^chunk_count_r[slot][col][0]] <= i_read_data;
        end
      end
    end
  end

  // ===========================================================================
  // Lane expansion and output
  // ===========================================================================

  function automatic logic [COL_W-1:0] lane_value(logic [SLICE_W-1:0] slice, int lane,
                                                  logic [1:0] width_log2);
    case (width_log2)
      2'd0:    return COL_W'(slice[8*lane+:8]);
      2'd1:    return COL_W'(slice[16*lane+:16]);
      2'd2:    return COL_W'(slice[32*lane+:32]);
      default: return slice[64*lane+:64];
    endcase
  endfunction

  logic        out_valid_r;
  beat_hdr_t   out_hdr_r;
  tuple_lane_t out_lane_r   [LANES];
  logic        done_valid_r;
  job_tag_t    done_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= group_move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_move) begin
      out_hdr_r <= group_r.hdr;
      for (int lane = 0; lane < LANES; lane++) begin
        out_lane_r[lane].valid <= (lane < int'(group_r.rows));
        out_lane_r[lane].row   <= group_r.row + unsigned'(lane);
        for (int col = 0; col < KEY_COLS; col++) begin
          out_lane_r[lane].col[col] <= group_r.used[col] ? lane_value(
              group_r.slice[col], lane, group_r.width_log2[col]
          ) : '0;
          out_lane_r[lane].is_null[col] <= group_r.bitmap[col] && !group_r.valid_bits[col][lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= o_beat_valid && i_beat_ready && o_beat_hdr.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_beat_valid && i_beat_ready) done_tag_r <= o_beat_hdr.tag;
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat_hdr   = out_hdr_r;
  assign o_beat_lane  = out_lane_r;
  // The registered liveness of the cycle after the last beat is the slot's
  // liveness as that beat left, so a killed stream reports no end.
  assign o_done_valid = done_valid_r && i_slot_live[SLOT_IDX_W'(done_tag_r.slot)];
  assign o_done_tag   = done_tag_r;

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !run_r[slot]
          && !(issue_valid_r && int'(issue_slot) == slot)
          && !(read_valid_r && int'(SLOT_IDX_W'(read_r.hdr.tag.slot)) == slot)
          && !(group_valid_r && int'(SLOT_IDX_W'(group_r.hdr.tag.slot)) == slot)
          && !(out_valid_r && int'(SLOT_IDX_W'(out_hdr_r.tag.slot)) == slot);
    end
  end

  // ===========================================================================
  // Isolation hold
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_kill_hold[slot] = issue_valid_r && int'(issue_slot) == slot && !i_slot_live[slot]
                          && (slot_ready & ~(SLOTS'(1'b1) << slot)) != '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat_hdr
  ));

  a_issue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r && !issue_move |=> issue_valid_r && $stable(
      issue_r
  ));

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r && !read_move |=> read_valid_r && $stable(
      read_r
  ));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    for (genvar col = 0; col < KEY_COLS; col++) begin : g_col_check
      a_chunk_fill_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          chunk_fill[slot][col] |-> chunk_count_r[slot][col] < 2'd2);

      a_chunk_pop_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          chunk_pop[slot][col] |-> chunk_count_r[slot][col] != '0);

      // A group starts on a multiple of LANES bits, so it never spans two
      // chunks.
      a_group_in_chunk :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          chunk_pop[slot][col] |-> bit_end[slot][col][CHUNK_LOG2-1:0] == '0);
    end
  end
`endif

endmodule
