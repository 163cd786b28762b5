// =============================================================================
// mhj_sched_loader.sv : shadow job load for one plan slot
// =============================================================================

module mhj_sched_loader #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int AXI_DW = mhj_pkg::axi_data_w(BUILD),
    localparam int BANKS = mhj_pkg::num_banks(BUILD),
    localparam int PARTITIONS = mhj_pkg::num_partitions(BUILD),
    localparam int TABLE_BYTES = 64,
    localparam int BEATS = 8 * TABLE_BYTES / AXI_DW,
    localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // grant and abort
    input  logic                               i_grant,
    input  mhj_pkg::ctx_t                      i_grant_ctx,
    input  logic                               i_cancel,
    output logic                               o_shadow_valid,
    output mhj_pkg::ctx_t                      o_shadow_ctx,
    // descriptor fetch
    output logic                               o_fetch_req,
    input  logic                               i_fetch_take,
    input  logic                               i_desc_valid,
    input  logic                  [     511:0] i_desc_data,
    input  mhj_pkg::ring_idx_t                 i_desc_index,
    input  logic                               i_desc_err,
    // plan and chunk table reads
    output logic                               o_rd_req,
    output mhj_pkg::addr_t                     o_rd_addr,
    output logic                  [       1:0] o_rd_table,
    input  logic                               i_rd_take,
    input  logic                               i_rd_valid,
    input  logic                  [       1:0] i_rd_table,
    input  logic                  [BEAT_W-1:0] i_rd_beat,
    input  logic                  [AXI_DW-1:0] i_rd_data,
    input  logic                               i_rd_err,
    input  logic                               i_rd_last,
    // error events under the shadow tag
    input  logic                               i_err_valid,
    input  mhj_pkg::status_e                   i_err_status,
    // commit
    output logic                               o_loaded,
    input  logic                               i_commit,
    output mhj_pkg::job_desc_t                 o_desc,
    output mhj_pkg::ring_idx_t                 o_index,
    output mhj_pkg::plan_t                     o_plan,
    output logic                               o_plan_ok,
    output logic                               o_on_chip,
    output logic                  [       2:0] o_bank_log2,
    output mhj_pkg::chunk_table_t              o_build_cols,
    output mhj_pkg::chunk_table_t              o_probe_cols,
    output mhj_pkg::status_e                   o_status,
    output logic                               o_cancelled
);

  import mhj_pkg::*;

  localparam logic [1:0] TABLE_PLAN = 2'd0;
  localparam logic [1:0] TABLE_BUILD = 2'd1;
  localparam logic [1:0] TABLE_PROBE = 2'd2;
  localparam int DROP_CYCLES = 2;
  localparam logic [ADDR_W-1:0] TABLE_ALIGN = ~ADDR_W'(TABLE_BYTES - 1);

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_FETCH,
    LD_DESC,
    LD_READ,
    LD_CHECK,
    LD_READY,
    LD_DROP
  } load_state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  load_state_e         state_r;
  ctx_t                ctx_r;
  logic                cancel_r;
  logic        [  1:0] drop_count_r;

  job_desc_t           desc_r;
  ring_idx_t           index_r;
  plan_raw_t           plan_raw_r;
  logic        [511:0] build_raw_r;
  logic        [511:0] probe_raw_r;

  logic                plan_sent_r;
  logic                build_sent_r;
  logic                probe_sent_r;
  logic                plan_back_r;
  logic        [  1:0] outstanding_r;
  logic                beat_err_r;
  logic                event_seen_r;
  status_e             event_status_r;

  logic                plan_ok_r;
  logic                on_chip_r;
  logic        [  2:0] bank_log2_r;

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic                need_probe;
  logic                stop_reads;
  logic                reads_done;
  logic                rd_last_beat;
  logic        [511:0] plan_beat;
  int                  beat_index;

  assign need_probe   = plan_back_r && (plan_raw_r.op == 8'd0);
  assign stop_reads   = cancel_r || beat_err_r || event_seen_r;
  assign rd_last_beat = i_rd_valid && i_rd_last;

  always_comb begin
    o_rd_req   = 1'b0;
    o_rd_table = TABLE_PLAN;
    o_rd_addr  = desc_r.plan_addr & TABLE_ALIGN;
    if (state_r == LD_READ && !stop_reads) begin
      if (!plan_sent_r) begin
        o_rd_req = 1'b1;
      end else if (!build_sent_r) begin
        o_rd_req   = 1'b1;
        o_rd_table = TABLE_BUILD;
        o_rd_addr  = desc_r.build_table & TABLE_ALIGN;
      end else if (need_probe && !probe_sent_r) begin
        o_rd_req   = 1'b1;
        o_rd_table = TABLE_PROBE;
        o_rd_addr  = desc_r.probe_table & TABLE_ALIGN;
      end
    end
  end

  assign reads_done = (outstanding_r == '0) && !i_rd_take &&
      (stop_reads || (plan_sent_r && build_sent_r && plan_back_r &&
                      (probe_sent_r || !need_probe)));

  assign beat_index = (BEATS > 1) ? int'(i_rd_beat) : 0;

  always_comb begin
    plan_beat = '0;
    plan_beat[AXI_DW-1:0] = i_rd_data;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= LD_IDLE;
      ctx_r        <= '0;
      cancel_r     <= 1'b0;
      drop_count_r <= '0;
    end else begin
      if (state_r != LD_IDLE && i_cancel) cancel_r <= 1'b1;

      case (state_r)
        LD_IDLE: begin
          if (i_grant) begin
            state_r  <= LD_FETCH;
            ctx_r    <= i_grant_ctx;
            cancel_r <= i_cancel;
          end
        end

        LD_FETCH: begin
          if (i_fetch_take) state_r <= LD_DESC;
        end

        LD_DESC: begin
          if (i_desc_valid) begin
            if (i_desc_err) begin
              state_r      <= LD_DROP;
              drop_count_r <= 2'(DROP_CYCLES - 1);
            end else begin
              state_r <= LD_READ;
            end
          end
        end

        LD_READ: begin
          if (reads_done) state_r <= LD_CHECK;
        end

        LD_CHECK: begin
          state_r <= LD_READY;
        end

        LD_READY: begin
          if (i_commit) state_r <= LD_IDLE;
        end

        LD_DROP: begin
          // The host interface faults the context with the failed fetch; the
          // shadow is held two more cycles so the context cannot be granted
          // again before its ready drops.
          if (drop_count_r == '0) state_r <= LD_IDLE;
          drop_count_r <= drop_count_r - 1'b1;
        end

        default: state_r <= LD_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Read bookkeeping
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == LD_IDLE) begin
      plan_sent_r    <= 1'b0;
      build_sent_r   <= 1'b0;
      probe_sent_r   <= 1'b0;
      plan_back_r    <= 1'b0;
      outstanding_r  <= '0;
      beat_err_r     <= 1'b0;
      event_seen_r   <= 1'b0;
      event_status_r <= ST_OK;
    end else begin
      if (i_rd_take) begin
        case (o_rd_table)
          TABLE_PLAN:  plan_sent_r <= 1'b1;
          TABLE_BUILD: build_sent_r <= 1'b1;
          default:     probe_sent_r <= 1'b1;
        endcase
      end
      outstanding_r <= outstanding_r + 2'(i_rd_take) - 2'(rd_last_beat);

      if (rd_last_beat && i_rd_table == TABLE_PLAN) plan_back_r <= 1'b1;
      if (i_rd_valid && i_rd_err) beat_err_r <= 1'b1;
      if (i_err_valid && !event_seen_r) begin
        event_seen_r   <= 1'b1;
        event_status_r <= i_err_status;
      end
    end
  end

  // ===========================================================================
  // Shadow registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (state_r == LD_DESC && i_desc_valid) begin
      desc_r  <= decode_desc(i_desc_data);
      index_r <= i_desc_index;
    end

    if (i_rd_valid) begin
      if (i_rd_table == TABLE_PLAN && i_rd_beat == '0) plan_raw_r <= decode_plan_raw(plan_beat);
      if (i_rd_table == TABLE_BUILD) build_raw_r[beat_index*AXI_DW+:AXI_DW] <= i_rd_data;
      if (i_rd_table == TABLE_PROBE) probe_raw_r[beat_index*AXI_DW+:AXI_DW] <= i_rd_data;
    end

    if (state_r == LD_CHECK) begin
      plan_ok_r   <= plan_valid(plan_raw_r, PARTITIONS);
      on_chip_r   <= (plan_raw_r.op == 8'd0) && (plan_raw_r.fanout <= 16'd1);
      bank_log2_r <= bank_group_log2(desc_r.build_rows, BANKS);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_shadow_valid = (state_r != LD_IDLE);
  assign o_shadow_ctx   = ctx_r;
  assign o_fetch_req    = (state_r == LD_FETCH);
  assign o_loaded       = (state_r == LD_READY);
  assign o_desc         = desc_r;
  assign o_index        = index_r;
  assign o_plan         = plan_decode(plan_raw_r);
  assign o_plan_ok      = plan_ok_r;
  assign o_on_chip      = on_chip_r;
  assign o_bank_log2    = bank_log2_r;
  assign o_build_cols   = decode_chunks(build_raw_r);
  assign o_probe_cols   = decode_chunks(probe_raw_r);
  assign o_cancelled    = cancel_r || i_cancel;

  always_comb begin
    o_status = ST_OK;
    if (event_seen_r) o_status = event_status_r;
    else if (beat_err_r) o_status = ST_MEM_ERROR;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> state_r == LD_IDLE);

  a_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> o_rd_req);

  a_fetch_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_take |-> o_fetch_req);

  a_read_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> state_r == LD_READ && (outstanding_r != '0));

  a_outstanding_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r != 2'd3 || !i_rd_take);

  a_commit_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> state_r == LD_READY);

  a_desc_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> state_r == LD_DESC);
`endif

endmodule
