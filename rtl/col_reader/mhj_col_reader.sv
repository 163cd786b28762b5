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
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // stream commands
    input  logic                     i_cmd_valid,
    output logic                     o_cmd_ready,
    input  col_cmd_t                 i_cmd,
    output logic                     o_done_valid,
    output job_tag_t                 o_done_tag,
    // read client RD_COL
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output mem_req_t                 o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [AXI_DW-1:0] i_rd_data,
    input  logic                     i_rd_err,
    input  logic                     i_rd_last,
    input  logic        [      15:0] i_rd_user,
    // tuples toward the key normalizer
    output logic                     o_beat_valid,
    input  logic                     i_beat_ready,
    output beat_hdr_t                o_beat_hdr,
    output tuple_lane_t              o_beat_lane   [LANES],
    // slot control
    input  slot_state_t              i_slot_state  [SLOTS],
    input  logic        [ SLOTS-1:0] i_slot_clear,
    output logic        [ SLOTS-1:0] o_slot_idle
);

  // ===========================================================================
  // Buffer layout
  // ===========================================================================

  // Each slot owns SLOT_BEATS beats of ring space (8 KiB on the large build),
  // enough to keep about 200 cycles of one 8-byte column in flight. Streams 0
  // to 3 are the key columns and 4 to 7 their validity bitmaps. A bitmap ring
  // holds two reads and sits at the top of the slot region; the key columns
  // share what is left below the highest bitmap in use.
  localparam int STREAMS = 2 * KEY_COLS;
  localparam int SLOT_BEATS = 128;
  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int BEAT_ADDR_W = ADDR_W - BEAT_LOG2;
  localparam int BIT_POS_W = BEAT_LOG2 + 3;
  localparam int READ_BEATS = MAX_RD_BYTES / BEAT_BYTES;
  localparam int BITMAP_BEATS = 2 * READ_BEATS;
  localparam int RING_W = $clog2(SLOT_BEATS);
  localparam int COUNT_W = $clog2(SLOT_BEATS + 1);
  localparam int SPAN_W = $clog2(KEY_COLS + 1);
  localparam logic [2:0] MAX_COLS = 3'(KEY_COLS);
  localparam logic [ROW_W+3:0] BEAT_ROUND = (ROW_W + 4)'(BEAT_BYTES - 1);
  localparam logic [ROW_W+3:0] BIT_ROUND = (ROW_W + 4)'(8 * BEAT_BYTES - 1);
  localparam logic [COUNT_W-1:0] BITMAP_SIZE = COUNT_W'(BITMAP_BEATS);

  typedef struct packed {
    logic [KEY_COLS-1:0][RING_W-1:0] base;
    logic [COUNT_W-1:0]              size;
  } data_layout_t;

  typedef data_layout_t [KEY_COLS:0][KEY_COLS:0] layout_table_t;

  // indexed by column count, then by bitmap span
  function automatic layout_table_t layout_table();
    layout_table_t table_out;
    for (int cols = 0; cols <= KEY_COLS; cols++) begin
      for (int span = 0; span <= KEY_COLS; span++) begin
        int area;
        int size;
        area = SLOT_BEATS - span * BITMAP_BEATS;
        size = (cols == 0) ? area : area / cols;
        table_out[cols][span].size = COUNT_W'(unsigned'(size));
        for (int col = 0; col < KEY_COLS; col++) begin
          table_out[cols][span].base[col] = RING_W'(unsigned'(col * size));
        end
      end
    end
    return table_out;
  endfunction

  localparam layout_table_t LAYOUT = layout_table();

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

  logic         [ STREAMS-1:0]                  load_active;
  logic         [ STREAMS-1:0][BEAT_ADDR_W-1:0] load_addr;
  logic         [ STREAMS-1:0][      ROW_W-1:0] load_beats;
  logic         [ STREAMS-1:0][     RING_W-1:0] load_base;
  logic         [ STREAMS-1:0][    COUNT_W-1:0] load_size;
  logic         [KEY_COLS-1:0]                  load_bitmap;
  logic         [KEY_COLS-1:0][  BEAT_LOG2-1:0] load_offset;
  logic         [KEY_COLS-1:0][  BIT_POS_W-1:0] load_bit_offset;
  logic         [  SPAN_W-1:0]                  bitmap_span;
  data_layout_t                                 layout;

  // Beat counts cover the first beat's offset and round up to whole beats.
  // A bitmap's bit count is 8 * offset + rows, so it needs one add too.
  always_comb begin
    logic [ROW_W+3:0] data_bytes;
    logic [ROW_W+3:0] bitmap_bits;
    bitmap_span = '0;
    for (int col = 0; col < KEY_COLS; col++) begin
      load_bitmap[col] = (col < int'(cmd_r.num_cols)) && (cmd_r.cols[col].valid_addr != '0);
      if (load_bitmap[col]) bitmap_span = SPAN_W'(unsigned'(col + 1));
    end
    layout = LAYOUT[(cmd_r.num_cols>MAX_COLS)?KEY_COLS : int'(cmd_r.num_cols)][bitmap_span];

    for (int col = 0; col < KEY_COLS; col++) begin
      load_offset[col] = cmd_r.cols[col].data_addr[BEAT_LOG2-1:0];
      data_bytes = ((ROW_W + 4)'(cmd_r.rows) << cmd_r.width_log2[col])
                   + (ROW_W + 4)'(load_offset[col]) + BEAT_ROUND;
      load_active[col] = (col < int'(cmd_r.num_cols)) && (cmd_r.rows != '0);
      load_addr[col] = cmd_r.cols[col].data_addr[ADDR_W-1:BEAT_LOG2];
      load_beats[col] = ROW_W'(data_bytes >> BEAT_LOG2);
      load_base[col] = layout.base[col];
      load_size[col] = layout.size;

      load_bit_offset[col] = {cmd_r.cols[col].valid_addr[BEAT_LOG2-1:0], 3'b000};
      bitmap_bits = (ROW_W + 4)'(cmd_r.rows) + (ROW_W + 4)'(load_bit_offset[col]) + BIT_ROUND;
      load_active[KEY_COLS+col] = load_bitmap[col] && (cmd_r.rows != '0);
      load_addr[KEY_COLS+col] = cmd_r.cols[col].valid_addr[ADDR_W-1:BEAT_LOG2];
      load_beats[KEY_COLS+col] = ROW_W'(bitmap_bits >> BIT_POS_W);
      load_base[KEY_COLS+col] = RING_W'(unsigned'(SLOT_BEATS - (col + 1) * BITMAP_BEATS));
      load_size[KEY_COLS+col] = BITMAP_SIZE;
    end
  end

  // ===========================================================================
  // Slot liveness
  // ===========================================================================

  // A slot whose job died releases its streams at once. The memory port drops
  // responses to a dead tag, so no ring space waits for them.
  logic     [SLOTS-1:0] busy_r;
  job_tag_t [SLOTS-1:0] slot_tag_r;
  logic     [SLOTS-1:0] slot_live;
  logic     [SLOTS-1:0] slot_reset;
  logic     [SLOTS-1:0] finish;
  logic     [SLOTS-1:0] fetch_idle;
  logic     [SLOTS-1:0] buffer_idle;
  logic     [SLOTS-1:0] assembler_idle;
  job_tag_t             slot_tag       [SLOTS];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_live[slot] = beat_live(i_slot_state[slot], slot_tag_r[slot].epoch);
      slot_reset[slot] = i_slot_clear[slot] || (busy_r[slot] && !slot_live[slot]);
      slot_tag[slot] = slot_tag_r[slot];
      unit_idle[slot]  = !busy_r[slot] && !(cmd_valid_r && int'(cmd_slot) == slot)
                         && fetch_idle[slot] && buffer_idle[slot] && assembler_idle[slot];
    end
  end

  assign o_slot_idle = unit_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_reset[slot] || finish[slot]) busy_r[slot] <= 1'b0;
        else if (cmd_valid_r && int'(cmd_slot) == slot) busy_r[slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (cmd_valid_r && int'(cmd_slot) == slot) slot_tag_r[slot] <= cmd_r.tag;
    end
  end

  // ===========================================================================
  // Submodules
  // ===========================================================================

  logic [        SLOTS*STREAMS-1:0] pop;
  logic [        SLOTS*STREAMS-1:0] want;
  logic                             read_valid;
  logic [$clog2(SLOTS*STREAMS)-1:0] read_stream;
  logic [               AXI_DW-1:0] read_data;

  mhj_col_reader_fetch #(
      .BUILD     (BUILD),
      .STREAMS   (STREAMS),
      .SLOT_BEATS(SLOT_BEATS)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (cmd_valid_r),
      .i_load_slot   (cmd_slot),
      .i_load_active (load_active),
      .i_load_addr   (load_addr),
      .i_load_beats  (load_beats),
      .i_load_size   (load_size),
      .i_slot_tag    (slot_tag),
      .i_slot_live   (slot_live),
      .i_slot_reset  (slot_reset),
      .i_pop         (pop),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .o_slot_idle   (fetch_idle)
  );

  mhj_col_reader_buffer #(
      .BUILD     (BUILD),
      .STREAMS   (STREAMS),
      .SLOT_BEATS(SLOT_BEATS)
  ) u_buffer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (cmd_valid_r),
      .i_load_slot  (cmd_slot),
      .i_load_active(load_active),
      .i_load_base  (load_base),
      .i_load_size  (load_size),
      .i_slot_reset (slot_reset),
      .i_rd_valid   (i_rd_valid),
      .i_rd_data    (i_rd_data),
      .i_rd_user    (i_rd_user),
      .i_want       (want),
      .o_pop        (pop),
      .o_read_valid (read_valid),
      .o_read_stream(read_stream),
      .o_read_data  (read_data),
      .o_slot_idle  (buffer_idle)
  );

  mhj_col_reader_assembler #(
      .BUILD  (BUILD),
      .STREAMS(STREAMS)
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
      .i_load_bit_offset(load_bit_offset),
      .i_slot_state     (i_slot_state),
      .i_slot_live      (slot_live),
      .i_slot_reset     (slot_reset),
      .o_finish         (finish),
      .o_slot_idle      (assembler_idle),
      .o_want           (want),
      .i_read_valid     (read_valid),
      .i_read_stream    (read_stream),
      .i_read_data      (read_data),
      .o_beat_valid     (o_beat_valid),
      .i_beat_ready     (i_beat_ready),
      .o_beat_hdr       (o_beat_hdr),
      .o_beat_lane      (o_beat_lane),
      .o_done_valid     (o_done_valid),
      .o_done_tag       (o_done_tag)
  );

  // Error beats are stored like data, because the memory port reports the
  // error and the job ends by its kill. The last flag is not needed, because
  // every beat names its stream.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_status;
  assign unused_status = i_rd_err ^ i_rd_last;
  /* verilator lint_on UNUSEDSIGNAL */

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

  a_setup_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_valid_r |-> !busy_r[cmd_slot]);
`endif

endmodule
