// =============================================================================
// mhj_ht_chain_scan.sv : chain log scan node sequencer
// =============================================================================

module mhj_ht_chain_scan
  import mhj_ht_chain_pkg::*;
#(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                 [SLOTS-1:0] i_scan_start,
    input  mhj_pkg::page_idx_t               i_log_first_page [SLOTS],
    input  logic                 [     31:0] i_log_nodes      [SLOTS],
    output logic                 [SLOTS-1:0] o_scan_done,
    output logic                 [SLOTS-1:0] o_bits_clear,
    input  logic                 [SLOTS-1:0] i_slot_quiet,
    input  logic                 [SLOTS-1:0] i_emit_busy,
    input  mhj_pkg::slot_state_t             i_slot_state     [SLOTS],
    input  logic                 [SLOTS-1:0] i_slot_clear,
    // entry groups for log bursts
    output logic                             o_alloc_req,
    output mhj_pkg::node_ptr_t               o_alloc_ptr,
    output burst_nodes_t                     o_alloc_nodes,
    output mhj_pkg::job_tag_t                o_alloc_tag,
    input  logic                             i_alloc_grant,
    input  burst_nodes_t                     i_alloc_nodes,
    input  logic                             i_node_done,
    input  mhj_pkg::job_tag_t                i_node_tag,
    // next page lookups
    output logic                             o_next_valid,
    output mhj_pkg::page_idx_t               o_next_page,
    input  logic                             i_next_ready,
    input  logic                             i_next_resp_valid,
    input  mhj_pkg::page_idx_t               i_next_resp_page,
    output logic                 [SLOTS-1:0] o_busy
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int LIMIT = scan_entries_alone(BUILD);
  localparam int INFLIGHT_W = $clog2(LIMIT + 1);
  localparam int PAGE_NODES = mhj_pkg::NODES_PER_PAGE;

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;
  typedef logic [PAGE_NODE_W-1:0] page_node_t;

  localparam logic [6:0] PAGE_COUNT = 7'(PAGE_NODES);
  localparam burst_nodes_t BURST = burst_nodes_t'(SCAN_BURST_NODES);
  localparam logic [31:0] BURST_LEFT = SCAN_BURST_NODES;

  // ===========================================================================
  // Start requests
  // ===========================================================================

  logic               [SLOTS-1:0] pend_r;
  mhj_pkg::epoch_t                pend_epoch_r[SLOTS];
  mhj_pkg::page_idx_t             pend_page_r [SLOTS];
  logic               [     31:0] pend_nodes_r[SLOTS];
  logic               [SLOTS-1:0] pend_live;
  logic               [SLOTS-1:0] arb_req;
  logic               [SLOTS-1:0] arb_grant;
  slot_idx_t                      arb_idx;
  logic                           arb_valid;
  logic                           start;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      pend_live[slot] = mhj_pkg::beat_live(i_slot_state[slot], pend_epoch_r[slot]) &&
          !i_slot_clear[slot];
    end
  end

  logic              act_r;
  mhj_pkg::job_tag_t tag_r;
  logic              act_live;
  logic              look_req_r;
  logic              look_wait_r;

  assign arb_req = pend_r & pend_live & i_slot_quiet;
  assign start   = arb_valid && !act_r && !look_req_r && !look_wait_r;

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_advance  (start),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx),
      .o_valid    (arb_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_scan_start[slot]) pend_r[slot] <= 1'b1;
        else if (!pend_live[slot] || (start && arb_grant[slot])) pend_r[slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_scan_start[slot]) begin
        pend_epoch_r[slot] <= i_slot_state[slot].epoch;
        pend_page_r[slot]  <= i_log_first_page[slot];
        pend_nodes_r[slot] <= i_log_nodes[slot];
      end
    end
  end

  // ===========================================================================
  // Active scan
  // ===========================================================================

  mhj_pkg::page_idx_t        page_r;
  page_node_t                node_r;
  logic               [31:0] left_r;
  inflight_t                 inflight_r;
  logic                      next_have_r;
  mhj_pkg::page_idx_t        next_page_r;
  logic                      look_stale_r;
  mhj_pkg::page_idx_t        look_page_r;
  logic                      look_need;
  logic                      finish;
  logic                      node_back;
  logic                      kill;
  logic               [ 6:0] page_left;
  burst_nodes_t              burst;
  logic                      grant_ends_page;

  assign act_live = mhj_pkg::beat_live(
      i_slot_state[slot_idx_t'(tag_r.slot)], tag_r.epoch
  ) && !i_slot_clear[slot_idx_t'(tag_r.slot)];
  assign kill = act_r && !act_live;

  // The next page is looked up while this one is read, only if the log goes on.
  assign page_left = PAGE_COUNT - 7'(node_r);
  assign look_need = act_r && act_live && !next_have_r && !look_req_r && !look_wait_r &&
      (left_r > 32'(page_left));

  // The chain engine grants up to burst nodes, aligned to their size, so no
  // burst crosses a page. A grant that can end the page waits for the next
  // page unless the log ends in this one.
  assign burst = (left_r < BURST_LEFT) ? burst_nodes_t'(left_r) : BURST;
  assign grant_ends_page = (7'(node_r) + 7'(i_alloc_nodes)) == PAGE_COUNT;

  assign o_alloc_req = act_r && act_live && left_r != '0 &&
      (int'(inflight_r) + int'(burst) <= LIMIT) &&
      (page_left > 7'(burst) || left_r <= 32'(page_left) || next_have_r);
  assign o_alloc_ptr = {page_r, node_r};
  assign o_alloc_nodes = burst;
  assign o_alloc_tag = tag_r;
  assign node_back = act_r && i_node_done && i_node_tag == tag_r;
  assign finish = act_r && act_live && left_r == '0 && inflight_r == '0 &&
      !i_emit_busy[slot_idx_t'(tag_r.slot)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r        <= 1'b0;
      inflight_r   <= '0;
      next_have_r  <= 1'b0;
      look_req_r   <= 1'b0;
      look_wait_r  <= 1'b0;
      look_stale_r <= 1'b0;
    end else begin
      if (start) begin
        act_r       <= 1'b1;
        inflight_r  <= '0;
        next_have_r <= 1'b0;
      end else if (finish || kill) begin
        act_r <= 1'b0;
      end else begin
        inflight_r <= inflight_r + (i_alloc_grant ? inflight_t'(i_alloc_nodes) : '0) -
            inflight_t'(node_back);
        if (i_alloc_grant && grant_ends_page) next_have_r <= 1'b0;
        else if (i_next_resp_valid && look_wait_r && !look_stale_r) next_have_r <= 1'b1;
      end

      if (look_need) look_req_r <= 1'b1;
      else if (i_next_ready) look_req_r <= 1'b0;
      if (look_req_r && i_next_ready) look_wait_r <= 1'b1;
      else if (i_next_resp_valid) look_wait_r <= 1'b0;
      if (kill && (look_req_r || look_wait_r)) look_stale_r <= 1'b1;
      else if (i_next_resp_valid && look_wait_r) look_stale_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      tag_r  <= '{slot: mhj_pkg::slot_t'(arb_idx), epoch: pend_epoch_r[arb_idx]};
      page_r <= pend_page_r[arb_idx];
      node_r <= '0;
      left_r <= pend_nodes_r[arb_idx];
    end else if (i_alloc_grant) begin
      left_r <= left_r - 32'(i_alloc_nodes);
      node_r <= node_r + page_node_t'(i_alloc_nodes);
      if (grant_ends_page) page_r <= next_page_r;
    end
    if (look_need) look_page_r <= page_r;
    if (i_next_resp_valid && look_wait_r) next_page_r <= i_next_resp_page;
  end

  assign o_next_valid = look_req_r;
  assign o_next_page  = look_page_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_scan_done[slot]  = finish && tag_r.slot == mhj_pkg::slot_t'(slot);
      o_bits_clear[slot] = o_scan_done[slot];
      o_busy[slot]       = pend_r[slot] || (act_r && tag_r.slot == mhj_pkg::slot_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_grant |-> o_alloc_req);

  a_inflight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(inflight_r) <= LIMIT);

  a_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_grant |-> i_alloc_nodes != '0 && i_alloc_nodes <= burst &&
      (int'(node_r) % (1 << $clog2(int'(i_alloc_nodes)))) == 0);

  a_grant_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_grant && grant_ends_page && left_r != 32'(i_alloc_nodes) |-> next_have_r);

  a_node_back_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_back |-> inflight_r != '0);

  a_next_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_next_valid && !i_next_ready |=> o_next_valid && $stable(o_next_page));

  a_no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_next_resp_valid |-> look_wait_r);
  // verilog_format: on
`endif

endmodule
