// =============================================================================
// mhj_sched_issue.sv : fetch, table read and column command ports
// =============================================================================

module mhj_sched_issue #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int AXI_DW = mhj_pkg::axi_data_w(BUILD),
    localparam int TABLE_BYTES = 64,
    localparam int BEATS = 8 * TABLE_BYTES / AXI_DW,
    localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // shadow jobs
    input  mhj_pkg::ctx_t                  i_shadow_ctx   [SLOTS],
    input  mhj_pkg::epoch_t                i_shadow_epoch [SLOTS],
    // descriptor fetch
    input  logic              [ SLOTS-1:0] i_fetch_req,
    output logic              [ SLOTS-1:0] o_fetch_take,
    output logic                           o_fetch_valid,
    input  logic                           i_fetch_ready,
    output mhj_pkg::ctx_t                  o_fetch_ctx,
    output mhj_pkg::job_tag_t              o_fetch_tag,
    // plan and chunk table reads
    input  logic              [ SLOTS-1:0] i_rd_req,
    input  mhj_pkg::addr_t                 i_rd_addr      [SLOTS],
    input  logic              [       1:0] i_rd_table     [SLOTS],
    output logic              [ SLOTS-1:0] o_rd_take,
    output logic                           o_rd_req_valid,
    input  logic                           i_rd_req_ready,
    output mhj_pkg::mem_req_t              o_rd_req,
    input  logic                           i_rd_valid,
    input  logic                           i_rd_last,
    output logic              [BEAT_W-1:0] o_rd_beat,
    // column reader commands
    input  logic              [ SLOTS-1:0] i_col_req,
    input  mhj_pkg::col_cmd_t              i_col_cmd      [SLOTS],
    output logic              [ SLOTS-1:0] o_col_take,
    output logic                           o_col_cmd_valid,
    input  logic                           i_col_cmd_ready,
    output mhj_pkg::col_cmd_t              o_col_cmd
);

  import mhj_pkg::*;

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam logic [MEM_LEN_W-1:0] TABLE_LEN = BEATS[MEM_LEN_W-1:0] - 1'b1;

  // ===========================================================================
  // Descriptor fetch port
  // ===========================================================================

  logic [     SLOTS-1:0] fetch_arb_grant;
  logic [SLOT_IDX_W-1:0] fetch_arb_idx;
  logic                  fetch_arb_valid;
  logic                  fetch_load;

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_fetch_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_fetch_req),
      .i_advance  (fetch_load),
      .o_grant    (fetch_arb_grant),
      .o_grant_idx(fetch_arb_idx),
      .o_valid    (fetch_arb_valid)
  );

  assign fetch_load   = fetch_arb_valid && (!o_fetch_valid || i_fetch_ready);
  assign o_fetch_take = fetch_arb_grant & {SLOTS{fetch_load}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fetch_valid <= 1'b0;
    end else if (fetch_load) begin
      o_fetch_valid <= 1'b1;
    end else if (i_fetch_ready) begin
      o_fetch_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_load) begin
      o_fetch_ctx       <= i_shadow_ctx[fetch_arb_idx];
      o_fetch_tag.slot  <= slot_t'(fetch_arb_idx);
      o_fetch_tag.epoch <= i_shadow_epoch[fetch_arb_idx];
    end
  end

  // ===========================================================================
  // Plan and chunk table read port
  // ===========================================================================

  logic [     SLOTS-1:0] rd_arb_grant;
  logic [SLOT_IDX_W-1:0] rd_arb_idx;
  logic                  rd_arb_valid;
  logic                  rd_load;

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_rd_req),
      .i_advance  (rd_load),
      .o_grant    (rd_arb_grant),
      .o_grant_idx(rd_arb_idx),
      .o_valid    (rd_arb_valid)
  );

  assign rd_load   = rd_arb_valid && (!o_rd_req_valid || i_rd_req_ready);
  assign o_rd_take = rd_arb_grant & {SLOTS{rd_load}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_req_valid <= 1'b0;
    end else if (rd_load) begin
      o_rd_req_valid <= 1'b1;
    end else if (i_rd_req_ready) begin
      o_rd_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_load) begin
      o_rd_req.addr      <= i_rd_addr[rd_arb_idx];
      o_rd_req.len       <= TABLE_LEN;
      o_rd_req.tag.slot  <= slot_t'(rd_arb_idx);
      o_rd_req.tag.epoch <= i_shadow_epoch[rd_arb_idx];
      o_rd_req.ctx       <= i_shadow_ctx[rd_arb_idx];
      o_rd_req.host      <= 1'b0;
      o_rd_req.scratch   <= 1'b0;
      o_rd_req.user      <= MEM_USER_W'({i_rd_table[rd_arb_idx], slot_t'(rd_arb_idx)});
      o_rd_req.above_floor <= 1'b0;
    end
  end

  // beats of one read arrive together, so one counter serves every slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_beat <= '0;
    end else if (i_rd_valid) begin
      o_rd_beat <= i_rd_last ? '0 : o_rd_beat + 1'b1;
    end
  end

  // ===========================================================================
  // Column reader command port
  // ===========================================================================

  logic [     SLOTS-1:0] col_arb_grant;
  logic [SLOT_IDX_W-1:0] col_arb_idx;
  logic                  col_arb_valid;
  logic                  col_load;

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_col_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_col_req),
      .i_advance  (col_load),
      .o_grant    (col_arb_grant),
      .o_grant_idx(col_arb_idx),
      .o_valid    (col_arb_valid)
  );

  assign col_load   = col_arb_valid && (!o_col_cmd_valid || i_col_cmd_ready);
  assign o_col_take = col_arb_grant & {SLOTS{col_load}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_cmd_valid <= 1'b0;
    end else if (col_load) begin
      o_col_cmd_valid <= 1'b1;
    end else if (i_col_cmd_ready) begin
      o_col_cmd_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_load) o_col_cmd <= i_col_cmd[col_arb_idx];
  end


  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      o_fetch_ctx
  ) && $stable(
      o_fetch_tag
  ));

  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_col_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_cmd_valid && !i_col_cmd_ready |=> o_col_cmd_valid && $stable(
      o_col_cmd
  ));
`endif

endmodule
