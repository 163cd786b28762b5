// =============================================================================
// mhj_result_writer.sv : packs result units into bounded write bursts
// =============================================================================

module mhj_result_writer
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int LANES = num_lanes(BUILD),
    localparam int SLOTS = num_slots(BUILD),
    localparam int AXI_DW = axi_data_w(BUILD)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_res_valid,
    output logic                       o_res_ready,
    input  beat_hdr_t                  i_res_hdr,
    input  res_lane_t                  i_res_lane      [LANES],
    input  slot_job_t                  i_slot_job      [SLOTS],
    input  slot_state_t                i_slot_state    [SLOTS],
    input  logic        [   SLOTS-1:0] i_slot_clear,
    output logic        [   SLOTS-1:0] o_slot_idle,
    input  logic        [   SLOTS-1:0] i_flush,
    input  logic        [   SLOTS-1:0] i_res_idle,
    output logic        [   SLOTS-1:0] o_flush_done,
    output logic        [        63:0] o_rows_written  [SLOTS],
    output logic        [   SLOTS-1:0] o_slot_room,
    output logic                       o_wr_req_valid,
    input  logic                       i_wr_req_ready,
    output mem_req_t                   o_wr_req,
    output logic                       o_wr_data_valid,
    input  logic                       i_wr_data_ready,
    output logic        [  AXI_DW-1:0] o_wr_data,
    output logic        [AXI_DW/8-1:0] o_wr_strb,
    input  logic                       i_wr_resp_valid,
    input  logic                       i_wr_resp_err,
    input  logic        [        15:0] i_wr_resp_user,
    input  logic                       i_wr_check_valid,
    input  logic                       i_wr_check_pass,
    input  logic        [        15:0] i_wr_check_user,
    output err_evt_t                   o_err,
    output hold_t                      o_hold          [SLOTS]
);

  localparam int BEAT_UNITS = AXI_DW / OUT_UNIT_W;
  localparam int SLOT_INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // Response errors are reported and counted per job by the memory port.
  logic unused_resp_err;
  assign unused_resp_err = i_wr_resp_err;

  // ===========================================================================
  // Packer
  // ===========================================================================

  logic                          beat_valid;
  logic                          beat_ready;
  slot_t                         beat_slot;
  epoch_t                        beat_epoch;
  addr_t                         beat_addr;
  logic   [BEAT_UNITS-1:0][63:0] beat_units;
  logic   [BEAT_UNITS-1:0]       beat_mask;
  logic                          beat_has_data;
  logic                          beat_close;
  logic   [     SLOTS-1:0]       flush_taken;
  logic   [     SLOTS-1:0]       overflow_taken;
  logic   [     SLOTS-1:0]       pack_busy;
  logic   [     SLOTS-1:0]       pack_held;
  logic   [     SLOTS-1:0]       flush_hold;

  mhj_result_writer_pack #(
      .BUILD(BUILD)
  ) u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_res_valid     (i_res_valid),
      .o_res_ready     (o_res_ready),
      .i_res_hdr       (i_res_hdr),
      .i_res_lane      (i_res_lane),
      .i_slot_job      (i_slot_job),
      .i_slot_state    (i_slot_state),
      .i_slot_clear    (i_slot_clear),
      .i_flush         (i_flush),
      .i_res_idle      (i_res_idle),
      .o_beat_valid    (beat_valid),
      .i_beat_ready    (beat_ready),
      .o_beat_slot     (beat_slot),
      .o_beat_epoch    (beat_epoch),
      .o_beat_addr     (beat_addr),
      .o_beat_units    (beat_units),
      .o_beat_mask     (beat_mask),
      .o_beat_has_data (beat_has_data),
      .o_beat_close    (beat_close),
      .o_flush_taken   (flush_taken),
      .o_overflow_taken(overflow_taken),
      .o_slot_busy     (pack_busy),
      .o_slot_held     (pack_held),
      .o_flush_hold    (flush_hold)
  );

  // ===========================================================================
  // Burst buffer and write client
  // ===========================================================================

  logic [SLOTS-1:0][63:0] units_written;
  logic [SLOTS-1:0]       burst_busy;

  mhj_result_writer_burst #(
      .BUILD(BUILD)
  ) u_burst (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot_job     (i_slot_job),
      .i_slot_state   (i_slot_state),
      .i_slot_clear   (i_slot_clear),
      .i_beat_valid   (beat_valid),
      .o_beat_ready   (beat_ready),
      .i_beat_slot    (beat_slot),
      .i_beat_epoch   (beat_epoch),
      .i_beat_addr    (beat_addr),
      .i_beat_units   (beat_units),
      .i_beat_mask    (beat_mask),
      .i_beat_has_data(beat_has_data),
      .i_beat_close   (beat_close),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data),
      .o_wr_strb      (o_wr_strb),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_user (i_wr_resp_user),
      .i_check_valid  (i_wr_check_valid),
      .i_check_pass   (i_wr_check_pass),
      .i_check_user   (i_wr_check_user),
      .o_units_written(units_written),
      .o_slot_busy    (burst_busy),
      .o_slot_room    (o_slot_room)
  );

  // ===========================================================================
  // Flush done, overflow error, idle and row counts
  // ===========================================================================

  logic  [       SLOTS-1:0] flush_wait_r;
  logic  [       SLOTS-1:0] overflow_wait_r;
  logic  [       SLOTS-1:0] error_pending_r;
  logic  [       SLOTS-1:0] drained;
  logic  [       SLOTS-1:0] error_live;
  logic                     error_any;
  slot_t                    error_slot;
  logic  [SLOT_INDEX_W-1:0] error_index;

  assign error_index = error_slot[SLOT_INDEX_W-1:0];

  // The overflow error is held back until every unit that fit has been
  // handed to the memory port, so rows written counts all of them.
  always_comb begin
    error_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      drained[slot] = !burst_busy[slot] && !pack_held[slot];
      error_live[slot] = error_pending_r[slot] &&
          beat_live(i_slot_state[slot], i_slot_state[slot].epoch);
      if (error_live[slot]) error_slot = slot_t'(slot);
    end
  end

  assign error_any = |error_live;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n) begin
        flush_wait_r[slot]    <= 1'b0;
        overflow_wait_r[slot] <= 1'b0;
        error_pending_r[slot] <= 1'b0;
        o_flush_done[slot]    <= 1'b0;
      end else begin
        o_flush_done[slot] <= flush_wait_r[slot] && drained[slot];
        if (flush_taken[slot]) flush_wait_r[slot] <= 1'b1;
        else if (drained[slot]) flush_wait_r[slot] <= 1'b0;

        if (overflow_taken[slot]) overflow_wait_r[slot] <= 1'b1;
        else if (drained[slot]) overflow_wait_r[slot] <= 1'b0;

        if (overflow_wait_r[slot] && drained[slot] && !overflow_taken[slot]) begin
          error_pending_r[slot] <= 1'b1;
        end else if (error_pending_r[slot] && (!error_live[slot] || error_slot == slot_t'(slot))) begin
          error_pending_r[slot] <= 1'b0;
        end

        if (i_slot_clear[slot]) begin
          flush_wait_r[slot]    <= 1'b0;
          overflow_wait_r[slot] <= 1'b0;
          error_pending_r[slot] <= 1'b0;
        end
      end
    end
  end

  // A slot stays busy until its overflow error has left, so the job end
  // that waits for idle also sees the error.
  logic [SLOTS-1:0] error_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err.valid  <= 1'b0;
      error_sent_r <= '0;
    end else begin
      o_err.valid <= error_any;
      for (int slot = 0; slot < SLOTS; slot++) begin
        error_sent_r[slot] <= error_any && (error_slot == slot_t'(slot));
      end
    end
    o_err.tag    <= '{slot: error_slot, epoch: i_slot_state[error_index].epoch};
    o_err.status <= ST_OUT_OVERFLOW;
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !pack_busy[slot] && !burst_busy[slot] && !overflow_wait_r[slot] &&
          !error_pending_r[slot] && !error_sent_r[slot];
      o_rows_written[slot] = (i_slot_job[slot].plan.op == OP_SORT) ?
                             (units_written[slot] >> 1) : units_written[slot];
    end
  end

  // ===========================================================================
  // Isolation holds
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_hold[slot]       = '0;
      o_hold[slot].flush = flush_hold[slot];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    a_clear_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_clear[slot] |-> o_slot_idle[slot]);

    a_flush_done_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_done[slot] |=> !o_flush_done[slot]);

    a_flush_done_behind_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_done[slot] |-> i_res_idle[slot]);
  end
  // verilog_format: on
`endif

endmodule
