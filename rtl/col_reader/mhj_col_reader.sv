// =============================================================================
// mhj_col_reader.sv : column reader, chunk prefetch to tuple streams
// =============================================================================

module mhj_col_reader
  import mhj_pkg::*;
#(
    parameter  build_e BUILD  = BUILD_LARGE,
    localparam int     LANES  = num_lanes(BUILD),
    localparam int     SLOTS  = num_slots(BUILD),
    localparam int     AXI_DW = axi_data_w(BUILD)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // stream commands
    input  logic                                   i_cmd_valid,
    output logic                                   o_cmd_ready,
    input  col_cmd_t                               i_cmd,
    output logic                                   o_done_valid,
    output job_tag_t                               o_done_tag,
    // read client RD_COL
    output logic                                   o_rd_req_valid,
    input  logic                                   i_rd_req_ready,
    output mem_req_t                               o_rd_req,
    input  logic                                   i_rd_valid,
    input  logic        [   AXI_DW-1:0]            i_rd_data,
    input  logic                                   i_rd_err,
    input  logic                                   i_rd_last,
    input  logic        [         15:0]            i_rd_user,
    // tuples toward the key normalizer
    output logic                                   o_beat_valid,
    input  logic                                   i_beat_ready,
    output beat_hdr_t                              o_beat_hdr,
    output tuple_lane_t                            o_beat_lane    [LANES],
    // credits returned by the destination queues
    input  logic        [NUM_DESTS-1:0][SLOTS-1:0] i_credit_return,
    // slot control
    input  slot_state_t                            i_slot_state   [SLOTS],
    input  logic        [    SLOTS-1:0]            i_slot_clear,
    output logic        [    SLOTS-1:0]            o_slot_idle,
    output hold_t                                  o_hold         [SLOTS]
);

  // ===========================================================================
  // Buffer layout
  // ===========================================================================

  // Key columns read in 512 B blocks into a pool of COL_BEATS beats per
  // column, shared by the slots. Streams 0 to 3 are the key columns and 4 to
  // 7 their validity bitmaps. The fetch reserves up to BITMAP_RING beats of a
  // bitmap, and its RAM ring holds one more, for the beat whose chunks are
  // being read.
  localparam int STREAMS = 2 * KEY_COLS;
  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int DSTREAMS = SLOTS * KEY_COLS;
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int BEAT_ADDR_W = ADDR_W - BEAT_LOG2;
  localparam int BIT_POS_W = BEAT_LOG2 + 3;
  localparam int READ_BYTES = 512;
  localparam int BLOCK_BEATS = READ_BYTES / BEAT_BYTES;
  localparam int BLOCK_LOG2 = $clog2(BLOCK_BEATS);
  localparam int COL_BEATS = 256;
  localparam int COL_BLOCKS = COL_BEATS / BLOCK_BEATS;
  localparam int BLOCK_W = $clog2(COL_BLOCKS);
  localparam int BITMAP_RING = 4;
  localparam int BITMAP_SLOT_BEATS = KEY_COLS * 2 * BITMAP_RING;
  localparam int CHUNK_W = 32;
  localparam int CHUNK_LOG2 = $clog2(CHUNK_W);
  localparam int CHUNK_IDX_W = $clog2(AXI_DW / CHUNK_W);
  localparam int BITMAP_RING_W = $clog2(BITMAP_SLOT_BEATS);
  localparam int BITMAP_COUNT_W = $clog2(BITMAP_SLOT_BEATS + 1);
  localparam int GRANT_W = $clog2(SLOTS * STREAMS);
  localparam int STREAM_LOG2 = $clog2(STREAMS);
  localparam int COL_IDX_W = $clog2(KEY_COLS);
  localparam int DSTREAM_W = $clog2(DSTREAMS);
  localparam logic [ROW_W+3:0] BEAT_ROUND = (ROW_W + 4)'(unsigned'(BEAT_BYTES - 1));
  localparam logic [ROW_W+3:0] BIT_ROUND = (ROW_W + 4)'(unsigned'(8 * BEAT_BYTES - 1));

  // ===========================================================================
  // Command intake
  // ===========================================================================

  logic                      cmd_valid_r;
  col_cmd_t                  cmd_r;
  logic                      cmd_take;
  logic     [SLOT_IDX_W-1:0] cmd_slot;
  logic     [     SLOTS-1:0] unit_idle;

  assign o_cmd_ready = i_rst_n && !cmd_valid_r && (int'(i_cmd.tag.slot) < SLOTS)
                       && unit_idle[SLOT_IDX_W'(i_cmd.tag.slot)];
  assign cmd_take = i_cmd_valid && o_cmd_ready;
  assign cmd_slot = SLOT_IDX_W'(cmd_r.tag.slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else begin
      cmd_valid_r <= cmd_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) cmd_r <= i_cmd;
  end

  // ===========================================================================
  // Stream setup
  // ===========================================================================

  logic [ STREAMS-1:0]                     load_active;
  logic [ STREAMS-1:0][   BEAT_ADDR_W-1:0] load_addr;
  logic [ STREAMS-1:0][         ROW_W-1:0] load_beats;
  logic [KEY_COLS-1:0]                     load_bitmap;
  logic [KEY_COLS-1:0][     BEAT_LOG2-1:0] load_offset;
  logic [KEY_COLS-1:0][     BIT_POS_W-1:0] load_bit_offset;
  logic [KEY_COLS-1:0][    BLOCK_LOG2-1:0] load_start;
  logic [KEY_COLS-1:0][ BITMAP_RING_W-1:0] bitmap_base;
  logic [KEY_COLS-1:0][BITMAP_COUNT_W-1:0] bitmap_size;
  logic [KEY_COLS-1:0][   CHUNK_IDX_W-1:0] bitmap_chunk;
  logic [KEY_COLS-1:0][    CHUNK_LOG2-1:0] chunk_bit_offset;

  // Beat counts cover the first beat's offset and round up to whole beats.
  // A bitmap's bit count is 8 * offset + rows, so it needs one add too.
  always_comb begin
    logic [ROW_W+3:0] data_bytes;
    logic [ROW_W+3:0] bitmap_bits;
    for (int col = 0; col < KEY_COLS; col++) begin
      load_bitmap[col] = (col < int'(cmd_r.num_cols)) && (cmd_r.cols[col].valid_addr != '0);
      load_offset[col] = cmd_r.cols[col].data_addr[BEAT_LOG2-1:0];
      load_start[col] = cmd_r.cols[col].data_addr[BEAT_LOG2+:BLOCK_LOG2];
      data_bytes = ((ROW_W + 4)'(cmd_r.rows) << cmd_r.width_log2[col])
                   + (ROW_W + 4)'(load_offset[col]) + BEAT_ROUND;
      load_active[col] = (col < int'(cmd_r.num_cols)) && (cmd_r.rows != '0);
      load_addr[col] = cmd_r.cols[col].data_addr[ADDR_W-1:BEAT_LOG2];
      load_beats[col] = ROW_W'(data_bytes >> BEAT_LOG2);

      load_bit_offset[col] = {cmd_r.cols[col].valid_addr[BEAT_LOG2-1:0], 3'b000};
      bitmap_bits = (ROW_W + 4)'(cmd_r.rows) + (ROW_W + 4)'(load_bit_offset[col]) + BIT_ROUND;
      load_active[KEY_COLS+col] = load_bitmap[col] && (cmd_r.rows != '0);
      load_addr[KEY_COLS+col] = cmd_r.cols[col].valid_addr[ADDR_W-1:BEAT_LOG2];
      load_beats[KEY_COLS+col] = ROW_W'(bitmap_bits >> BIT_POS_W);
      bitmap_base[col] = BITMAP_RING_W'(unsigned'(col * 2 * BITMAP_RING));
      bitmap_size[col] = BITMAP_COUNT_W'(BITMAP_RING + 1);
      bitmap_chunk[col] = load_bit_offset[col][BIT_POS_W-1:CHUNK_LOG2];
      chunk_bit_offset[col] = load_bit_offset[col][CHUNK_LOG2-1:0];
    end
  end

  // ===========================================================================
  // Slot liveness
  // ===========================================================================

  // A slot whose job died releases its streams, one cycle after the kill is
  // seen. The memory port drops responses to a dead tag, so no ring space
  // waits for them.
  logic     [SLOTS-1:0] busy_r;
  job_tag_t [SLOTS-1:0] slot_tag_r;
  logic     [SLOTS-1:0] slot_load;
  logic     [SLOTS-1:0] live_now;
  logic     [SLOTS-1:0] live_r;
  logic     [SLOTS-1:0] reset_r;
  logic     [SLOTS-1:0] slot_reset;
  logic     [SLOTS-1:0] finish;
  logic     [SLOTS-1:0] fetch_idle;
  logic     [SLOTS-1:0] buffer_idle;
  logic     [SLOTS-1:0] bitmap_idle;
  logic     [SLOTS-1:0] assembler_idle;
  job_tag_t             slot_tag       [SLOTS];

  // Liveness and the slot reset are registered, so the slot state inputs
  // reach no pick or bank path. The fetch still sees the kill at once
  // through live_now, because a killed job must not issue another read. A
  // load masks a registered clear, because that clear belongs to the job
  // before it.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      epoch_t epoch;
      slot_load[slot] = cmd_valid_r && int'(cmd_slot) == slot;
      epoch = slot_load[slot] ? cmd_r.tag.epoch : slot_tag_r[slot].epoch;
      live_now[slot] = beat_live(i_slot_state[slot], epoch);
      slot_reset[slot] = reset_r[slot] && !slot_load[slot];
      slot_tag[slot] = slot_tag_r[slot];
      unit_idle[slot]  = !busy_r[slot] && !slot_load[slot]
                         && fetch_idle[slot] && buffer_idle[slot] && bitmap_idle[slot]
                         && assembler_idle[slot];
    end
  end

  assign o_slot_idle = unit_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      reset_r <= '0;
    end else begin
      live_r  <= live_now;
      reset_r <= i_slot_clear | (busy_r & ~slot_reset & ~live_now);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_reset[slot] || finish[slot]) busy_r[slot] <= 1'b0;
        else if (slot_load[slot]) busy_r[slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_load[slot]) slot_tag_r[slot] <= cmd_r.tag;
    end
  end

  // ===========================================================================
  // Submodules
  // ===========================================================================

  logic [SLOTS*STREAMS-1:0]                          pop;
  logic [     DSTREAMS-1:0]                          bitmap_pop;
  logic [     DSTREAMS-1:0]                          want;
  logic                                              bitmap_valid;
  logic [    DSTREAM_W-1:0]                          bitmap_stream;
  logic [      CHUNK_W-1:0]                          bitmap_data;
  logic [     DSTREAMS-1:0]                          take_ok;
  logic [     KEY_COLS-1:0][BLOCK_W-1:0]             free_block;
  logic [     DSTREAMS-1:0][$clog2(COL_BLOCKS+1)-1:0] pool_held;
  logic [     KEY_COLS-1:0]                          pool_short;
  logic                                              take;
  logic [    DSTREAM_W-1:0]                          take_stream;
  logic [     DSTREAMS-1:0]                          two;
  logic [     DSTREAMS-1:0]                          pair_ready;
  logic                                              pick;
  logic [   SLOT_IDX_W-1:0]                          pick_slot;
  logic [     KEY_COLS-1:0]                          pick_used;
  logic [     KEY_COLS-1:0]                          pick_pop;
  logic                                              issue_valid;
  logic [        SLOTS-1:0]                          kill_hold;
  logic                                              issue;
  logic                                              issue_stall;
  logic [     KEY_COLS-1:0][        1:0][AXI_DW-1:0] pair_data;

  // ===========================================================================
  // Arrival routing
  // ===========================================================================

  // The user field holds the fetch stream and, for a column read, its block.
  logic [      GRANT_W-1:0]                          arrive_fetch;
  logic [   SLOT_IDX_W-1:0]                          arrive_slot;
  logic [    COL_IDX_W-1:0]                          arrive_col;
  logic                                              arrive_bitmap;
  logic                                              data_arrive;
  logic                                              bitmap_arrive;
  logic [   MEM_USER_W-1:0]                          bitmap_user;

  assign arrive_fetch  = i_rd_user[GRANT_W-1:0];
  assign arrive_slot   = SLOT_IDX_W'(arrive_fetch >> STREAM_LOG2);
  assign arrive_col    = arrive_fetch[COL_IDX_W-1:0];
  assign arrive_bitmap = arrive_fetch[COL_IDX_W];
  assign data_arrive   = i_rd_valid && !arrive_bitmap;
  assign bitmap_arrive = i_rd_valid && arrive_bitmap
                         && (i_rd_user[MEM_USER_W-1:GRANT_W] == '0);
  assign bitmap_user   = MEM_USER_W'({arrive_slot, arrive_col});

  always_comb begin
    pop = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int col = 0; col < KEY_COLS; col++) begin
        pop[slot*STREAMS+KEY_COLS+col] = bitmap_pop[slot*KEY_COLS+col];
      end
    end
  end

  // ===========================================================================
  // Submodules
  // ===========================================================================

  mhj_col_reader_fetch #(
      .BUILD      (BUILD),
      .STREAMS    (STREAMS),
      .BLOCK_BEATS(BLOCK_BEATS),
      .COL_BLOCKS (COL_BLOCKS),
      .BITMAP_RING(BITMAP_RING)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (cmd_valid_r),
      .i_load_slot   (cmd_slot),
      .i_load_active (load_active),
      .i_load_addr   (load_addr),
      .i_load_beats  (load_beats),
      .i_slot_tag    (slot_tag),
      .i_slot_live   (live_now),
      .i_slot_reset  (slot_reset),
      .i_pop         (pop),
      .i_take_ok     (take_ok),
      .i_free_block  (free_block),
      .i_held        (pool_held),
      .i_pool_short  (pool_short),
      .o_take        (take),
      .o_take_stream (take_stream),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .o_slot_idle   (fetch_idle)
  );

  mhj_col_reader_buffer #(
      .BUILD      (BUILD),
      .BLOCK_BEATS(BLOCK_BEATS),
      .COL_BLOCKS (COL_BLOCKS)
  ) u_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (cmd_valid_r),
      .i_load_slot    (cmd_slot),
      .i_load_active  (load_active[KEY_COLS-1:0]),
      .i_load_start   (load_start),
      .i_slot_reset   (slot_reset),
      .i_slot_finish  (finish),
      .o_take_ok      (take_ok),
      .o_free_block   (free_block),
      .o_held         (pool_held),
      .o_pool_short   (pool_short),
      .i_take         (take),
      .i_take_stream  (take_stream),
      .i_arrive       (data_arrive),
      .i_arrive_stream({arrive_slot, arrive_col}),
      .i_arrive_block (i_rd_user[GRANT_W+:BLOCK_W]),
      .i_arrive_data  (i_rd_data),
      .i_two          (two),
      .o_ready        (pair_ready),
      .i_pick         (pick),
      .i_pick_slot    (pick_slot),
      .i_pick_used    (pick_used),
      .i_pick_pop     (pick_pop),
      .i_issue_valid  (issue_valid),
      .i_issue        (issue),
      .o_issue_stall  (issue_stall),
      .o_pair_data    (pair_data),
      .o_slot_idle    (buffer_idle)
  );

  mhj_col_reader_bitmap #(
      .BUILD     (BUILD),
      .STREAMS   (KEY_COLS),
      .SLOT_BEATS(BITMAP_SLOT_BEATS),
      .CHUNK_W   (CHUNK_W)
  ) u_bitmap (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (cmd_valid_r),
      .i_load_slot  (cmd_slot),
      .i_load_active(load_active[STREAMS-1:KEY_COLS]),
      .i_load_base  (bitmap_base),
      .i_load_size  (bitmap_size),
      .i_load_chunk (bitmap_chunk),
      .i_slot_reset (slot_reset),
      .i_rd_valid   (bitmap_arrive),
      .i_rd_data    (i_rd_data),
      .i_rd_user    (bitmap_user),
      .i_want       (want),
      .o_pop        (bitmap_pop),
      .o_read_valid (bitmap_valid),
      .o_read_stream(bitmap_stream),
      .o_read_data  (bitmap_data),
      .o_slot_idle  (bitmap_idle)
  );

  mhj_col_reader_assembler #(
      .BUILD  (BUILD),
      .CHUNK_W(CHUNK_W)
  ) u_assembler (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load           (cmd_valid_r),
      .i_load_slot      (cmd_slot),
      .i_load_tag       (cmd_r.tag),
      .i_load_kind      (cmd_r.kind),
      .i_load_rows      (cmd_r.rows),
      .i_load_row_base  (cmd_r.row_base),
      .i_load_num_cols  (cmd_r.num_cols),
      .i_load_width_log2(cmd_r.width_log2),
      .i_load_bitmap    (load_bitmap),
      .i_load_offset    (load_offset),
      .i_load_bit_offset(chunk_bit_offset),
      .i_slot_live      (live_r),
      .i_slot_reset     (slot_reset),
      .o_finish         (finish),
      .o_slot_idle      (assembler_idle),
      .o_kill_hold      (kill_hold),
      .o_two            (two),
      .i_ready          (pair_ready),
      .o_pick           (pick),
      .o_pick_slot      (pick_slot),
      .o_pick_used      (pick_used),
      .o_pick_pop       (pick_pop),
      .o_issue_valid    (issue_valid),
      .o_issue          (issue),
      .i_issue_stall    (issue_stall),
      .i_pair_data      (pair_data),
      .o_want           (want),
      .i_read_valid     (bitmap_valid),
      .i_read_stream    (bitmap_stream),
      .i_read_data      (bitmap_data),
      .o_beat_valid     (o_beat_valid),
      .i_beat_ready     (i_beat_ready),
      .o_beat_hdr       (o_beat_hdr),
      .o_beat_lane      (o_beat_lane),
      .o_done_valid     (o_done_valid),
      .o_done_tag       (o_done_tag),
      .i_credit_return  (i_credit_return)
  );

  // Error beats are stored like data, because the memory port reports the
  // error and the job ends by its kill. The last flag is not needed, because
  // every beat names its stream.
  /* verilator lint_off UNUSEDSIGNAL */  // error and last flags
  logic unused_status;
  assign unused_status = i_rd_err ^ i_rd_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Isolation holds
  // ===========================================================================

  // The command in the load register keeps the next slot's command out.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_hold[slot] = '0;
      o_hold[slot].cmd  = cmd_valid_r && int'(cmd_slot) == slot && i_cmd_valid
                          && int'(i_cmd.tag.slot) != slot;
      o_hold[slot].kill = kill_hold[slot];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cmd_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> int'(i_cmd.tag.slot) < SLOTS);

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));

  a_cmd_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.num_cols != '0 && int'(i_cmd.num_cols) <= KEY_COLS);

  a_cmd_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.kind inside {KIND_BUILD, KIND_PROBE, KIND_SORT, KIND_PART_BUILD,
                                          KIND_PART_PROBE});

  a_setup_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_valid_r |-> !busy_r[cmd_slot]);
`endif

endmodule
