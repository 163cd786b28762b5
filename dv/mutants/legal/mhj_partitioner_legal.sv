// =============================================================================
// mhj_partitioner_legal.sv : partitioner with tags limited to built slots
// =============================================================================

// Proof harness only. A tag whose slot field names a slot the build does not
// have is mapped to slot 0, which leaves every legal input unchanged.
module mhj_partitioner_legal
  import mhj_pkg::*;
  import mhj_part_pkg::*;
#(
    parameter  build_e BUILD  = BUILD_LARGE,
    localparam int     LANES  = num_lanes(BUILD),
    localparam int     SLOTS  = num_slots(BUILD),
    localparam int     AXI_DW = axi_data_w(BUILD)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  page_t                      i_scratch_base,
    input  logic                       i_cmd_valid,
    output logic                       o_cmd_ready,
    input  part_cmd_t                  i_cmd,
    input  logic                       i_beat_valid,
    output logic                       o_beat_ready,
    input  beat_hdr_t                  i_beat_hdr,
    input  norm_lane_t                 i_beat_lane    [LANES],
    output logic                       o_done_valid,
    output job_tag_t                   o_done_tag,
    input  logic                       i_info_valid,
    input  side_e                      i_info_side,
    input  logic        [         7:0] i_info_part,
    output logic                       o_info_valid,
    output part_info_t                 o_info,
    output logic                       o_draw_valid,
    input  logic                       i_draw_ready,
    output slot_t                      o_draw_slot,
    output list_t                      o_draw_list,
    input  page_idx_t                  i_draw_page,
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
    input  slot_state_t                i_slot_state   [SLOTS],
    input  logic        [   SLOTS-1:0] i_slot_clear,
    output logic        [   SLOTS-1:0] o_slot_idle
);

  part_cmd_t cmd;
  beat_hdr_t beat_hdr;

  always_comb begin
    cmd      = i_cmd;
    beat_hdr = i_beat_hdr;
    if (int'(cmd.tag.slot) >= SLOTS) cmd.tag.slot = '0;
    if (int'(beat_hdr.tag.slot) >= SLOTS) beat_hdr.tag.slot = '0;
  end

  mhj_partitioner #(
      .BUILD(BUILD)
  ) u_partitioner (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_scratch_base (i_scratch_base),
      .i_cmd_valid    (i_cmd_valid),
      .o_cmd_ready    (o_cmd_ready),
      .i_cmd          (cmd),
      .i_beat_valid   (i_beat_valid),
      .o_beat_ready   (o_beat_ready),
      .i_beat_hdr     (beat_hdr),
      .i_beat_lane    (i_beat_lane),
      .o_done_valid   (o_done_valid),
      .o_done_tag     (o_done_tag),
      .i_info_valid   (i_info_valid),
      .i_info_side    (i_info_side),
      .i_info_part    (i_info_part),
      .o_info_valid   (o_info_valid),
      .o_info         (o_info),
      .o_draw_valid   (o_draw_valid),
      .i_draw_ready   (i_draw_ready),
      .o_draw_slot    (o_draw_slot),
      .o_draw_list    (o_draw_list),
      .i_draw_page    (i_draw_page),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data),
      .o_wr_strb      (o_wr_strb),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_err  (i_wr_resp_err),
      .i_wr_resp_user (i_wr_resp_user),
      .i_slot_state   (i_slot_state),
      .i_slot_clear   (i_slot_clear),
      .o_slot_idle    (o_slot_idle)
  );

endmodule
