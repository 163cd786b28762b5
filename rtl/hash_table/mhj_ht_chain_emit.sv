// =============================================================================
// mhj_ht_chain_emit.sv : chain result serializer, one pair a beat
// =============================================================================

module mhj_ht_chain_emit
  import mhj_ht_chain_pkg::*;
  import mhj_pkg::slot_set;
#(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    parameter  int              DEPTH = 4,
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_emit_valid,
    output logic                             o_emit_ready,
    input  node_emit_t                       i_emit,
    output logic                             o_res_valid,
    input  logic                             i_res_ready,
    output mhj_ht_pkg::result_t              o_res,
    input  mhj_pkg::slot_state_t             i_slot_state[SLOTS],
    input  logic                 [SLOTS-1:0] i_slot_clear,
    output logic                 [SLOTS-1:0] o_busy
);

  localparam int COUNT_W = $clog2(DEPTH + 2);
  localparam int ROWS = mhj_pkg::NODE_ROWS;
  localparam int ROW_IDX_W = $clog2(ROWS);

  typedef logic [COUNT_W-1:0] count_t;

  // ===========================================================================
  // Node queue
  // ===========================================================================

  logic                             head_valid;
  logic                             head_pop;
  node_emit_t                       head;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
  logic       [$clog2(DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mhj_fifo #(
      .WIDTH($bits(node_emit_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_emit_valid),
      .o_ready(o_emit_ready),
      .i_data (i_emit),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(queue_count)
  );

  // ===========================================================================
  // Serializer
  // ===========================================================================

  logic                                cur_valid_r;
  node_emit_t                          cur_r;
  logic                                cur_live;
  logic                                cur_step;
  logic                                cur_last;
  logic                                cur_finish;
  logic                [ROW_IDX_W-1:0] cur_pick;
  logic                                out_valid_r;
  logic                                out_free;
  mhj_ht_pkg::result_t                 out_r;
  mhj_pkg::row_t                       build_row;
  mhj_pkg::row_t                       probe_row;

  assign cur_live = slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, cur_r.tag);

  always_comb begin
    cur_pick = '0;
    for (int row = ROWS - 1; row >= 0; row--) begin
      if (cur_r.mask[row]) cur_pick = ROW_IDX_W'(unsigned'(row));
    end
  end

  // The last pair of a node is its only mask bit left, or its unmatched pair.
  assign cur_last = (cur_r.mask == '0) || (!cur_r.none && (cur_r.mask & (cur_r.mask - 1'b1)) == '0);
  assign out_free = !out_valid_r || i_res_ready;
  assign cur_step = cur_valid_r && cur_live && out_free;
  assign cur_finish = cur_valid_r && (!cur_live || (cur_step && cur_last));
  assign head_pop = head_valid && (!cur_valid_r || cur_finish);

  always_comb begin
    if (cur_r.mask != '0) begin
      build_row = cur_r.rows[cur_pick];
      probe_row = cur_r.scan ? mhj_pkg::ROW_NONE : cur_r.probe;
    end else begin
      build_row = mhj_pkg::ROW_NONE;
      probe_row = cur_r.probe;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (head_pop) cur_valid_r <= 1'b1;
      else if (cur_finish) cur_valid_r <= 1'b0;
      if (cur_step) out_valid_r <= 1'b1;
      else if (i_res_ready) out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      cur_r <= head;
    end else if (cur_step) begin
      if (cur_r.mask != '0) cur_r.mask[cur_pick] <= 1'b0;
      else cur_r.none <= 1'b0;
    end
    if (cur_step) begin
      out_r.tag          <= cur_r.tag;
      out_r.kind         <= cur_r.kind;
      out_r.lane         <= '0;
      out_r.lane.mask[0] <= 1'b1;
      out_r.lane.unit[0] <= mhj_ht_pkg::pair(build_row, probe_row);
    end
  end

  assign o_res_valid = out_valid_r;
  assign o_res = out_r;

  // ===========================================================================
  // Slot occupancy
  // ===========================================================================

  count_t held_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) held_r[slot] <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic add;
        logic sub;
        add = i_emit_valid && o_emit_ready && i_emit.tag.slot == mhj_pkg::slot_t'(slot);
        sub = cur_finish && cur_r.tag.slot == mhj_pkg::slot_t'(slot);
        if (add && !sub) held_r[slot] <= held_r[slot] + 1'b1;
        else if (sub && !add) held_r[slot] <= held_r[slot] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_busy[slot] = (held_r[slot] != '0) ||
          (out_valid_r && out_r.tag.slot == mhj_pkg::slot_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic int held_total();
    int total;
    total = 0;
    for (int slot = 0; slot < SLOTS; slot++) total += int'(held_r[slot]);
    return total;
  endfunction

  // verilog_format: off
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(o_res));

  a_cur_has_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> cur_r.mask != '0 || cur_r.none);

  a_emit_has_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_emit_valid |-> i_emit.mask != '0 || i_emit.none);

  a_held_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_total() == int'(queue_count) + int'(cur_valid_r));
  // verilog_format: on
`endif

endmodule
