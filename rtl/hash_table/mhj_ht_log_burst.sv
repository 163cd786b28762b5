// =============================================================================
// mhj_ht_log_burst.sv : chain log node buffer and write bursts
// =============================================================================

module mhj_ht_log_burst
  import mhj_ht_pkg::*;
#(
    parameter  mhj_pkg::build_e BUILD      = mhj_pkg::BUILD_LARGE,
    localparam int              LANES      = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS      = mhj_pkg::num_slots(BUILD),
    localparam int              AXI_DW     = mhj_pkg::axi_data_w(BUILD),
    localparam int              SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int              ROW_IDX_W  = $clog2(LOG_BUF_ROWS),
    localparam int              SEQ_W      = $clog2(LOG_BUF_ROWS * LANES) + 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  mhj_pkg::slot_job_t                  i_slot_job     [SLOTS],
    input  logic               [     SLOTS-1:0] i_slot_clear,
    input  mhj_pkg::page_t                      i_scratch_base,
    // writer state
    input  mhj_pkg::epoch_t                     i_epoch        [SLOTS],
    input  logic               [     SLOTS-1:0] i_live,
    input  logic               [     SLOTS-1:0] i_flush,
    input  logic               [     SLOTS-1:0] i_restart,
    // node writes, one a buffer bank
    input  logic               [     LANES-1:0] i_node_valid,
    input  logic               [ ROW_IDX_W-1:0] i_node_row     [LANES],
    input  logic               [SLOT_IDX_W-1:0] i_node_slot    [LANES],
    input  log_entry_t                          i_node         [LANES],
    input  logic               [     LANES-1:0] i_node_cont,
    // buffer pointers
    input  logic               [     SEQ_W-1:0] i_head,
    input  logic               [     SEQ_W-1:0] i_tail,
    output logic                                o_step,
    output logic               [SLOT_IDX_W-1:0] o_step_slot,
    // write client
    output logic                                o_wr_req_valid,
    input  logic                                i_wr_req_ready,
    output mhj_pkg::mem_req_t                   o_wr_req,
    output logic                                o_wr_data_valid,
    input  logic                                i_wr_data_ready,
    output logic               [    AXI_DW-1:0] o_wr_data,
    output logic               [  AXI_DW/8-1:0] o_wr_strb,
    input  logic                                i_wr_resp_valid,
    input  logic                                i_wr_resp_err,
    input  logic               [          15:0] i_wr_resp_user,
    // per-slot drain state
    output logic               [     SLOTS-1:0] o_drain_hold,
    output logic               [     SLOTS-1:0] o_writes_out
);

  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int BUF_ROWS = LOG_BUF_ROWS;
  localparam int BUF_DEPTH = BUF_ROWS * LANES;
  localparam int NODE_BEATS = mhj_pkg::NODE_W / AXI_DW;
  localparam int BEAT_W = $clog2(NODE_BEATS);
  localparam int RUN_MAX = mhj_pkg::MAX_WR_BYTES / mhj_pkg::NODE_BYTES;
  localparam int RUN_W = $clog2(RUN_MAX + 1);
  localparam int OUT_W = 6;

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [LANE_W-1:0] lane_idx_t;
  typedef logic [RUN_W-1:0] run_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [mhj_pkg::MEM_LEN_W-1:0] len_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [OUT_W-1:0] out_count_t;

  logic       [    SLOTS-1:0] restart_r;
  out_count_t                 outstanding_r[    SLOTS];

  // ===========================================================================
  // Node buffer, LANES banks by buffer place
  // ===========================================================================

  logic       [    LANES-1:0] buf_we;
  logic       [    LANES-1:0] buf_re;
  log_entry_t                 buf_wdata    [    LANES];
  log_entry_t                 buf_rdata    [    LANES];
  logic       [ROW_IDX_W-1:0] read_row;
  logic       [   LANE_W-1:0] read_bank;
  logic                       read_en;

  slot_idx_t                  meta_slot_r  [BUF_DEPTH];
  logic       [BUF_DEPTH-1:0] meta_cont_r;

  assign read_bank = (LANES > 1) ? lane_idx_t'(i_head) : '0;
  assign read_row  = ROW_IDX_W'(i_head >> $clog2(LANES));

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      buf_we[lane] = i_node_valid[lane];
      buf_wdata[lane] = i_node[lane];
      buf_re[lane] = read_en && (LANES == 1 || read_bank == lane_idx_t'(lane)) && !buf_we[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_buffer
    mhj_spram #(
        .DEPTH(BUF_ROWS),
        .WIDTH($bits(log_entry_t))
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (buf_we[lane] || buf_re[lane]),
        .i_we   (buf_we[lane]),
        .i_addr (buf_we[lane] ? i_node_row[lane] : read_row),
        .i_wdata(buf_wdata[lane]),
        .o_rdata(buf_rdata[lane])
    );
  end

  logic [SEQ_W-2:0] node_place[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      node_place[lane] = (SEQ_W - 1)'(unsigned'(int'(i_node_row[lane]) * LANES + lane));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_node_valid[lane]) begin
        meta_slot_r[node_place[lane]] <= i_node_slot[lane];
        meta_cont_r[node_place[lane]] <= i_node_cont[lane];
      end
    end
  end

  // ===========================================================================
  // Drain into bursts
  // ===========================================================================

  typedef enum logic [2:0] {
    DRAIN_IDLE,
    DRAIN_READ,
    DRAIN_HOLD,
    DRAIN_REQ,
    DRAIN_NEXT,
    DRAIN_DATA
  } drain_e;

  drain_e                      drain_r;
  slot_idx_t                   drain_slot_r;
  logic           [LANE_W-1:0] drain_bank_r;
  logic                        in_burst_r;
  log_entry_t                  node_r;
  mhj_pkg::addr_t              req_addr_r;
  logic           [ RUN_W-1:0] run_left_r;
  logic           [ RUN_W-1:0] run_len_r;
  logic           [BEAT_W-1:0] beat_r;
  seq_t                        used;
  slot_idx_t                   head_slot;
  logic           [ RUN_W-1:0] run_len;
  logic                        run_closed;
  logic                        issue_ok;
  logic                        node_done;

  assign used      = i_tail - i_head;
  assign head_slot = meta_slot_r[i_head[SEQ_W-2:0]];

  // The run from the head grows while later entries continue it. It closes
  // at eight nodes, at an entry that does not continue it, when its slot's
  // build has ended, or when the buffer is half full.
  always_comb begin
    logic open;
    run_len    = run_t'(1);
    open       = 1'b1;
    run_closed = 1'b0;
    for (int step = 1; step < RUN_MAX; step++) begin
      seq_t place;
      place = i_head + seq_t'(step);
      if (open && place != i_tail && meta_cont_r[place[SEQ_W-2:0]]) run_len = run_len + 1'b1;
      else if (open && place != i_tail) begin
        open       = 1'b0;
        run_closed = 1'b1;
      end else open = 1'b0;
    end
    if (run_len == run_t'(RUN_MAX)) run_closed = 1'b1;
    if (i_flush[drain_slot_r] || used >= seq_t'(BUF_DEPTH / 2)) run_closed = 1'b1;
    issue_ok = run_closed && (!restart_r[drain_slot_r] || outstanding_r[drain_slot_r] == '0);
  end

  assign read_en = (drain_r == DRAIN_IDLE && used != '0 && i_live[head_slot]) ||
      drain_r == DRAIN_NEXT;
  assign node_done = drain_r == DRAIN_DATA && i_wr_data_ready &&
      (NODE_BEATS == 1 || beat_r == beat_t'(NODE_BEATS - 1));

  logic discard;
  logic read_taken;

  assign discard    = drain_r == DRAIN_IDLE && used != '0 && !i_live[head_slot];
  assign read_taken = read_en && buf_re[read_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r    <= DRAIN_IDLE;
      in_burst_r <= 1'b0;
      run_left_r <= '0;
      beat_r     <= '0;
    end else begin
      case (drain_r)
        DRAIN_IDLE: begin
          if (read_taken) begin
            drain_r    <= DRAIN_READ;
            in_burst_r <= 1'b0;
          end
        end
        DRAIN_READ: drain_r <= in_burst_r ? DRAIN_DATA : DRAIN_HOLD;
        DRAIN_HOLD: begin
          if (!i_live[drain_slot_r]) drain_r <= DRAIN_IDLE;
          else if (issue_ok) drain_r <= DRAIN_REQ;
        end
        DRAIN_REQ: begin
          if (i_wr_req_ready) begin
            drain_r    <= DRAIN_DATA;
            in_burst_r <= 1'b1;
            run_left_r <= run_len_r;
            beat_r     <= '0;
          end
        end
        DRAIN_NEXT: if (read_taken) drain_r <= DRAIN_READ;
        DRAIN_DATA: begin
          if (i_wr_data_ready) beat_r <= beat_r + 1'b1;
          if (node_done) begin
            run_left_r <= run_left_r - 1'b1;
            drain_r    <= (run_left_r == run_t'(1)) ? DRAIN_IDLE : DRAIN_NEXT;
          end
        end
        default:    drain_r <= DRAIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_r == DRAIN_IDLE && read_taken) begin
      drain_slot_r <= head_slot;
      drain_bank_r <= read_bank;
    end
    if (drain_r == DRAIN_NEXT && read_taken) drain_bank_r <= read_bank;
    if (drain_r == DRAIN_READ) node_r <= buf_rdata[drain_bank_r];
    if (drain_r == DRAIN_HOLD) run_len_r <= run_len;
    if (drain_r == DRAIN_HOLD) req_addr_r <= mhj_pkg::node_addr(i_scratch_base, node_r.ptr);
  end

  // A run is fixed at the request, so its length is taken from the cycle the
  // request goes out and held until then.
  logic [RUN_W-1:0] req_len;

  assign req_len = (drain_r == DRAIN_REQ) ? run_len_r : run_len;

  always_comb begin
    mhj_pkg::node_t packed_node;
    packed_node = mhj_pkg::node_pack(
      '{
          key: node_r.key,
          row: node_r.row,
          match: node_r.match,
          next: node_r.next,
          index: node_r.index
      }
    );

    o_wr_req_valid = drain_r == DRAIN_REQ;
    o_wr_req = '0;
    o_wr_req.addr = req_addr_r;
    o_wr_req.len = len_t'(int'(req_len) * NODE_BEATS - 1);
    o_wr_req.tag = '{slot: mhj_pkg::slot_t'(drain_slot_r), epoch: i_epoch[drain_slot_r]};
    o_wr_req.ctx = i_slot_job[drain_slot_r].ctx;
    o_wr_req.host = 1'b0;
    o_wr_req.scratch = 1'b1;
    o_wr_req.user = 16'(drain_slot_r);

    o_wr_data_valid = drain_r == DRAIN_DATA;
    o_wr_data = packed_node[int'(beat_r)*AXI_DW+:AXI_DW];
    o_wr_strb = '1;
  end

  // ===========================================================================
  // Buffer steps
  // ===========================================================================

  assign o_step      = discard || node_done;
  assign o_step_slot = discard ? head_slot : drain_slot_r;

  // ===========================================================================
  // Writes in flight and restarts
  // ===========================================================================

  logic      req_take;
  logic      resp_take;
  slot_idx_t resp_slot;

  assign req_take  = o_wr_req_valid && i_wr_req_ready;
  assign resp_take = i_wr_resp_valid;
  assign resp_slot = slot_idx_t'(i_wr_resp_user);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= '1;
      for (int slot = 0; slot < SLOTS; slot++) outstanding_r[slot] <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_slot_clear[slot]) begin
          restart_r[slot]     <= 1'b1;
          outstanding_r[slot] <= '0;
        end else begin
          if (req_take && drain_slot_r == slot_idx_t'(slot)) restart_r[slot] <= 1'b0;
          outstanding_r[slot] <= outstanding_r[slot] +
              out_count_t'(req_take && drain_slot_r == slot_idx_t'(slot)) -
              out_count_t'(resp_take && resp_slot == slot_idx_t'(slot) &&
                           outstanding_r[slot] != '0);

          // the next partition's first write waits for every earlier one
          if (i_restart[slot]) restart_r[slot] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_drain_hold[slot] = drain_r != DRAIN_IDLE && drain_slot_r == slot_idx_t'(slot);
      o_writes_out[slot] = outstanding_r[slot] != '0;
    end
  end

  // The memory port ends the job on an error response, so only the count
  // matters here.
  /* verilator lint_off UNUSEDSIGNAL */  // error flag and spare user bits
  logic unused_resp;
  assign unused_resp = i_wr_resp_err ^ (|i_wr_resp_user[15:SLOT_IDX_W]);
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_resp_valid |-> outstanding_r[resp_slot] != '0 || i_slot_clear[resp_slot]);

  // a new job's first log write follows every write of the previous one
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_restart_after_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_take && drain_slot_r == slot_idx_t'(slot) && restart_r[slot] |->
        outstanding_r[slot] == '0);
  end
`endif

endmodule
