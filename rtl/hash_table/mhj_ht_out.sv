// =============================================================================
// mhj_ht_out.sv : result merge, per-lane result queues and beats
// =============================================================================

module mhj_ht_out
  import mhj_ht_pkg::*;
  import mhj_pkg::slot_set;
#(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              LANES = mhj_pkg::num_lanes(BUILD),
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int              BANKS = mhj_pkg::num_banks(BUILD)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  bank_out_t                        i_bank_out       [BANKS],
    input  port_t                            i_bank_port      [BANKS],
    input  logic                 [BANKS-1:0] i_bank_walk_valid,
    input  chain_walk_t                      i_bank_walk      [BANKS],
    input  logic                 [LANES-1:0] i_port_valid,
    input  lookup_t                          i_port           [LANES],
    input  logic                 [LANES-1:0] i_grant_lane,
    output logic                             o_credit_ok,
    input  mhj_pkg::slot_state_t             i_slot_state     [SLOTS],
    input  logic                 [SLOTS-1:0] i_slot_clear,
    output logic                             o_res_valid,
    input  logic                             i_res_ready,
    output mhj_pkg::beat_hdr_t               o_res_hdr,
    output mhj_pkg::res_lane_t               o_res_lane       [LANES],
    output logic                 [LANES-1:0] o_probe_valid,
    output mhj_pkg::job_tag_t                o_probe_tag      [LANES],
    output logic                 [LANES-1:0] o_walk_valid,
    output chain_walk_t                      o_walk           [LANES],
    input  logic                             i_chain_valid,
    output logic                             o_chain_ready,
    input  result_t                          i_chain,
    output logic                 [SLOTS-1:0] o_slot_busy
);

  localparam int EMIT_STAGES = 3;
  localparam int CHAIN_DEPTH = 2 * mhj_pkg::OUT_UNITS;
  localparam int CHAIN_PTR_W = $clog2(CHAIN_DEPTH);
  localparam int COUNT_W = $clog2(LANES * QUEUE_DEPTH + CHAIN_DEPTH + 1);
  localparam int FIFO_W = $bits(result_t);
  localparam int CHAIN_COUNT_W = $clog2(CHAIN_DEPTH + 1);
  localparam int TABLE_ROWS_MAX = LANES * mhj_pkg::OUT_UNITS;
  localparam int CHAIN_ROWS_MAX = mhj_pkg::OUT_UNITS;
  localparam int ROWS_W = $clog2(TABLE_ROWS_MAX + 1);
  localparam int SHARE_W = ROWS_W + 1;
  localparam int SUM_W = SHARE_W + 2;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef logic [CHAIN_COUNT_W-1:0] chain_count_t;
  typedef logic [CHAIN_PTR_W-1:0] chain_ptr_t;
  typedef logic [ROWS_W-1:0] rows_t;
  typedef logic signed [SHARE_W-1:0] share_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam share_t SHARE_HIGH = share_t'(TABLE_ROWS_MAX);
  localparam share_t SHARE_LOW = -share_t'(CHAIN_ROWS_MAX);

  // ===========================================================================
  // Emit path
  // ===========================================================================

  // Never-match rows skip the banks but take as many stages, so a port never
  // receives two results in one cycle.
  typedef struct packed {
    mhj_pkg::job_tag_t     tag;
    mhj_pkg::stream_kind_e kind;
    mhj_pkg::row_t         row;
  } emit_t;

  logic  [LANES-1:0] emit_valid_r[EMIT_STAGES];
  emit_t             emit_r      [EMIT_STAGES] [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < EMIT_STAGES; stage++) emit_valid_r[stage] <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        emit_valid_r[0][lane] <= i_port_valid[lane] && i_port[lane].op == OP_EMIT;
      end
      for (int stage = 1; stage < EMIT_STAGES; stage++)
      emit_valid_r[stage] <= emit_valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      emit_r[0][lane] <= '{
          tag: i_port[lane].tag,
          kind: i_port[lane].kind,
          row: i_port[lane].row
      };
      for (int stage = 1; stage < EMIT_STAGES; stage++)
      emit_r[stage][lane] <= emit_r[stage-1][lane];
    end
  end

  // ===========================================================================
  // Merge by port
  // ===========================================================================

  bank_out_t merged[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      emit_t emit;
      logic  emit_valid;
      emit = emit_r[EMIT_STAGES-1][lane];
      emit_valid = emit_valid_r[EMIT_STAGES-1][lane];
      merged[lane] = '0;
      merged[lane].valid = emit_valid;
      merged[lane].result.tag = emit.tag;
      merged[lane].result.kind = emit.kind;
      merged[lane].result.lane.mask[0] = emit_valid;
      merged[lane].result.lane.unit[0] = (emit.kind == mhj_pkg::KIND_BUILD) ?
          pair(emit.row, mhj_pkg::ROW_NONE) : pair(mhj_pkg::ROW_NONE, emit.row);
      if (!emit_valid) merged[lane] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_bank_out[bank].valid && i_bank_port[bank] == port_t'(lane)) begin
          merged[lane] = merged[lane] | i_bank_out[bank];
        end
      end
    end
  end

  // A probe's result and its walk, if any, leave a bank together, so the walk
  // store learns at once whether the probe keeps its walk place.
  logic        [LANES-1:0] merged_walk_valid;
  chain_walk_t             merged_walk       [LANES];
  logic        [LANES-1:0] from_bank;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      merged_walk_valid[lane] = 1'b0;
      merged_walk[lane]       = '0;
      from_bank[lane]         = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_bank_out[bank].valid && i_bank_port[bank] == port_t'(lane)) begin
          from_bank[lane] = 1'b1;
        end
        if (i_bank_walk_valid[bank] && i_bank_port[bank] == port_t'(lane)) begin
          merged_walk_valid[lane] = 1'b1;
          merged_walk[lane]       = merged_walk[lane] | i_bank_walk[bank];
        end
      end
      o_probe_valid[lane] = from_bank[lane] && merged[lane].result.kind == mhj_pkg::KIND_PROBE;
      o_probe_tag[lane]   = merged[lane].result.tag;
    end
  end

  assign o_walk_valid = merged_walk_valid;
  assign o_walk       = merged_walk;

  // ===========================================================================
  // Result queues
  // ===========================================================================

  logic    [LANES-1:0] push;
  logic    [LANES-1:0] pop;
  logic    [LANES-1:0] head_valid;
  logic    [LANES-1:0] queue_ready;
  result_t             head        [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_queue
    logic [$clog2(QUEUE_DEPTH+1)-1:0] count;

    assign push[lane] = merged[lane].valid && merged[lane].result.lane.mask != '0 &&
        slot_set#(SLOTS)::tag_live(
        i_slot_state, i_slot_clear, merged[lane].result.tag
    );

    mhj_fifo #(
        .WIDTH(FIFO_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(push[lane]),
        .o_ready(queue_ready[lane]),
        .i_data (merged[lane].result),
        .o_valid(head_valid[lane]),
        .i_ready(pop[lane]),
        .o_data (head[lane]),
        .o_count(count)
    );

    /* verilator lint_off UNUSEDSIGNAL */  // the credit count bounds the queue
    logic unused_count;
    assign unused_count = ^count;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  // A credit is taken at grant and returned when the result leaves its queue or
  // turns out to carry no pair. The issue enable lags one cycle behind the
  // count, so it asks for two credits where one would do.
  credit_t credit_r   [LANES];
  logic    credit_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_ok_r <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) credit_r[lane] <= credit_t'(QUEUE_DEPTH);
    end else begin
      credit_ok_r <= 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        credit_r[lane] <= credit_r[lane] - credit_t'(i_grant_lane[lane]) +
            credit_t'(merged[lane].valid && !push[lane]) + credit_t'(pop[lane]);
        if (credit_r[lane] < credit_t'(2)) credit_ok_r <= 1'b0;
      end
    end
  end

  assign o_credit_ok = credit_ok_r;

  // ===========================================================================
  // Chain engine pairs
  // ===========================================================================

  // Pairs wait here while the table leads, so that a chain beat can carry a
  // run of up to OUT_UNITS pairs of one tag in one lane.
  typedef struct packed {
    mhj_pkg::job_tag_t              tag;
    mhj_pkg::stream_kind_e          kind;
    logic [mhj_pkg::OUT_UNIT_W-1:0] pair;
  } chain_pair_t;

  chain_pair_t                           chain_in;
  chain_pair_t                           chain_mem_r      [       CHAIN_DEPTH];
  chain_pair_t                           chain_r          [mhj_pkg::OUT_UNITS];
  chain_ptr_t                            chain_rd_r;
  chain_ptr_t                            chain_wr_r;
  chain_count_t                          chain_count_r;
  chain_count_t                          chain_pop_count;
  logic                                  chain_push;
  logic                                  chain_head_valid;
  logic                                  chain_head_live;
  logic         [mhj_pkg::OUT_UNITS-1:0] chain_run;
  rows_t                                 chain_run_count;

  assign chain_in = '{tag: i_chain.tag, kind: i_chain.kind, pair: i_chain.lane.unit[0]};
  assign o_chain_ready = (chain_count_r != chain_count_t'(CHAIN_DEPTH)) && i_rst_n;
  assign chain_push = i_chain_valid && o_chain_ready;
  assign chain_head_valid = chain_count_r != '0;
  assign chain_head_live = chain_head_valid && slot_set#(SLOTS)::tag_live(
      i_slot_state, i_slot_clear, chain_r[0].tag
  );

  // Pairs behind a live head with its tag are live as well
  always_comb begin
    logic run;
    run = chain_head_live;
    chain_run[0] = run;
    for (int entry = 1; entry < mhj_pkg::OUT_UNITS; entry++) begin
      run = run && chain_count_r > chain_count_t'(entry) &&
          chain_r[entry].tag == chain_r[0].tag && chain_r[entry].kind == chain_r[0].kind;
      chain_run[entry] = run;
    end
    chain_run_count = '0;
    for (int entry = 0; entry < mhj_pkg::OUT_UNITS; entry++) begin
      chain_run_count = chain_run_count + rows_t'(chain_run[entry]);
    end
  end

  // The front pairs are read from the registered pointer, and a pop moves only
  // the pointer, so the beat's decision never reaches the stored pairs.
  always_comb begin
    for (int entry = 0; entry < mhj_pkg::OUT_UNITS; entry++) begin
      chain_r[entry] = chain_mem_r[chain_rd_r+chain_ptr_t'(entry)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_count_r <= '0;
      chain_rd_r    <= '0;
      chain_wr_r    <= '0;
    end else begin
      chain_count_r <= chain_count_r - chain_pop_count + chain_count_t'(chain_push);
      chain_rd_r    <= chain_rd_r + chain_ptr_t'(chain_pop_count);
      if (chain_push) chain_wr_r <= chain_wr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chain_push) chain_mem_r[chain_wr_r] <= chain_in;
  end

  // ===========================================================================
  // Beat forming
  // ===========================================================================

  logic                  [LANES-1:0] head_live;
  logic                  [LANES-1:0] in_beat;
  logic                              load;
  mhj_pkg::job_tag_t                 lead_tag;
  mhj_pkg::stream_kind_e             lead_kind;
  logic                              lead_valid;
  logic                              table_lead;
  logic                              chain_lead;
  logic                              chain_in_beat;
  logic                  [LANES-1:0] chain_lane;
  rows_t                             head_rows     [LANES];
  rows_t                             table_rows;
  rows_t                             chain_rows;

  // ===========================================================================
  // Sharing by rows
  // ===========================================================================

  // The balance counts table pairs less chain pairs. The source that has sent
  // fewer leads, and a tie goes to the source that did not lead last.
  share_t                            share_r;
  share_t                            share_nxt;
  sum_t                              share_sum;
  logic                              chain_turn_r;
  logic                              favour_chain;

  assign favour_chain = (share_r > 0) || (share_r == 0 && chain_turn_r);

  // A lead that the balance does not favour means the favoured source had
  // nothing live, so the balance is cleared rather than charged. A beat with
  // pairs of both streams is of one slot and is clamped to the range.
  always_comb begin
    share_sum = sum_t'(share_r) + sum_t'(table_rows) - sum_t'(chain_rows);
    share_nxt = share_r;
    if (load) begin
      if (chain_lead != favour_chain) share_nxt = '0;
      else if (share_sum > sum_t'(SHARE_HIGH)) share_nxt = SHARE_HIGH;
      else if (share_sum < sum_t'(SHARE_LOW)) share_nxt = SHARE_LOW;
      else share_nxt = share_t'(share_sum);
    end
  end

  // The lead is the lowest live queue head unless the chain leads. The chain's
  // run takes the lowest lane left empty.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      head_live[lane] = head_valid[lane] &&
          slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear, head[lane].tag);
      head_rows[lane] = '0;
      for (int unit = 0; unit < mhj_pkg::OUT_UNITS; unit++) begin
        head_rows[lane] = head_rows[lane] + rows_t'(head[lane].lane.mask[unit]);
      end
    end

    lead_valid = 1'b0;
    lead_tag   = head[0].tag;
    lead_kind  = head[0].kind;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (head_live[lane]) begin
        lead_valid = 1'b1;
        lead_tag   = head[lane].tag;
        lead_kind  = head[lane].kind;
      end
    end
    table_lead = lead_valid;
    chain_lead = chain_head_live && (favour_chain || !table_lead);
    if (chain_lead) begin
      lead_valid = 1'b1;
      lead_tag   = chain_r[0].tag;
      lead_kind  = chain_r[0].kind;
    end

    table_rows = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      in_beat[lane] = head_live[lane] && head[lane].tag == lead_tag && head[lane].kind == lead_kind;
      if (in_beat[lane]) table_rows = table_rows + head_rows[lane];
    end

    chain_lane    = '0;
    chain_in_beat = 1'b0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (!in_beat[lane]) chain_lane = lane_mask_t'(1) << lane;
    end
    if (chain_head_live && chain_r[0].tag == lead_tag && chain_r[0].kind == lead_kind &&
        chain_lane != '0) begin
      chain_in_beat = 1'b1;
    end
    chain_rows = chain_in_beat ? chain_run_count : '0;
  end

  logic               out_valid_r;
  mhj_pkg::beat_hdr_t out_hdr_r;
  mhj_pkg::res_lane_t out_lane_r  [LANES];

  assign load = lead_valid && (!out_valid_r || i_res_ready);

  // Dead heads leave at once, whatever the output does.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pop[lane] = (head_valid[lane] && !head_live[lane]) || (load && in_beat[lane]);
    end
    chain_pop_count = '0;
    if (chain_head_valid && !chain_head_live) chain_pop_count = chain_count_t'(1);
    else if (load && chain_in_beat) chain_pop_count = chain_count_t'(chain_run_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      if (load) out_valid_r <= 1'b1;
      else if (i_res_ready) out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r      <= '0;
      chain_turn_r <= 1'b0;
    end else begin
      share_r <= share_nxt;
      if (load) chain_turn_r <= !chain_lead;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_hdr_r.tag  <= lead_tag;
      out_hdr_r.kind <= lead_kind;
      out_hdr_r.last <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        out_lane_r[lane] <= head[lane].lane;
        if (!in_beat[lane]) out_lane_r[lane].mask <= '0;
        if (chain_in_beat && chain_lane[lane]) begin
          out_lane_r[lane].mask <= chain_run;
          for (int unit = 0; unit < mhj_pkg::OUT_UNITS; unit++) begin
            out_lane_r[lane].unit[unit] <= chain_r[unit].pair;
          end
        end
      end
    end
  end

  assign o_res_valid = out_valid_r;
  assign o_res_hdr   = out_hdr_r;
  assign o_res_lane  = out_lane_r;

  // ===========================================================================
  // Slot occupancy
  // ===========================================================================

  count_t queued_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) queued_r[slot] <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        count_t count;
        count = queued_r[slot];
        for (int lane = 0; lane < LANES; lane++) begin
          if (push[lane] && merged[lane].result.tag.slot == mhj_pkg::slot_t'(slot)) begin
            count = count + 1'b1;
          end
          if (pop[lane] && head[lane].tag.slot == mhj_pkg::slot_t'(slot)) count = count - 1'b1;
        end
        if (chain_push && i_chain.tag.slot == mhj_pkg::slot_t'(slot)) count = count + 1'b1;
        if (chain_r[0].tag.slot == mhj_pkg::slot_t'(slot))
          count = count - count_t'(chain_pop_count);
        queued_r[slot] <= count;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_busy[slot] = (queued_r[slot] != '0) ||
          (out_valid_r && out_hdr_r.tag.slot == mhj_pkg::slot_t'(slot));
      for (int stage = 0; stage < EMIT_STAGES; stage++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (emit_valid_r[stage][lane] && emit_r[stage][lane].tag.slot == mhj_pkg::slot_t'(slot)) begin
            o_slot_busy[slot] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    logic [BANKS:0] sources;

    always_comb begin
      sources[BANKS] = emit_valid_r[EMIT_STAGES-1][lane];
      for (int bank = 0; bank < BANKS; bank++) begin
        sources[bank] = i_bank_out[bank].valid && i_bank_port[bank] == port_t'(lane);
      end
    end

    a_walk_from_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merged_walk_valid[lane] |-> merged[lane].valid);

    a_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sources));

    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[lane] |-> queue_ready[lane]);

    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_r[lane] <= credit_t'(QUEUE_DEPTH));

    a_probe_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merged_walk_valid[lane] |-> o_probe_valid[lane]);

    a_grant_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_grant_lane[lane] |-> credit_r[lane] != '0);
  end

  logic [LANES-1:0][$bits(mhj_pkg::res_lane_t)-1:0] out_lane_bits;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) out_lane_bits[lane] = out_lane_r[lane];
  end

  a_share_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      share_r >= SHARE_LOW && share_r <= SHARE_HIGH);

  a_chain_one_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chain_valid |-> i_chain.lane.mask == {{(mhj_pkg::OUT_UNITS - 1) {1'b0}}, 1'b1});

  a_chain_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_count_r <= chain_count_t'(CHAIN_DEPTH));

  a_chain_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_pop_count <= chain_count_r);

  a_favoured_leads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && table_lead && chain_head_live |-> chain_lead == favour_chain);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && !i_res_ready |=> out_valid_r && $stable(
      out_hdr_r
  ) && $stable(
      out_lane_bits
  ));
`endif

endmodule
