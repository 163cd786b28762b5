// =============================================================================
// mhj_ht_bank.sv : one hash bank with generation and sweep
// =============================================================================

module mhj_ht_bank
  import mhj_ht_pkg::*;
#(
    parameter  mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE,
    localparam int              SLOTS = mhj_pkg::num_slots(BUILD),
    localparam int              WAYS  = mhj_pkg::BUCKET_SLOTS
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_req_valid,
    input  lookup_t                        i_req,
    input  port_t                          i_req_port,
    input  logic                           i_gen_bump,
    output logic                           o_hold,
    output logic                           o_ready,
    output logic                           o_insert_valid,
    output mhj_pkg::job_tag_t              o_insert_tag,
    output logic                           o_spill_valid,
    output spill_t                         o_spill,
    input  mhj_pkg::node_ptr_t             i_spill_node,
    output bank_out_t                      o_out,
    output port_t                          o_out_port,
    output logic                           o_walk_valid,
    output chain_walk_t                    o_walk,
    output mark_t                          o_marks,
    output logic               [SLOTS-1:0] o_slot_busy
);

  // ===========================================================================
  // Generation and sweep
  // ===========================================================================

  gen_t    gen_r;
  logic    sweeping_r;
  logic    sweeping_nxt;
  bucket_t sweep_addr_r;

  assign sweeping_nxt = sweeping_r ? (sweep_addr_r != bucket_t'(BUCKETS - 1)) :
                                     (i_gen_bump && gen_r == GEN_MAX);

  // A bump at the last generation restarts at the first one, which can still
  // be in the macros from an earlier job, so every way is rewritten first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r        <= GEN_FIRST;
      sweeping_r   <= 1'b1;
      sweep_addr_r <= '0;
    end else begin
      sweeping_r <= sweeping_nxt;
      if (sweeping_r) begin
        sweep_addr_r <= sweep_addr_r + 1'b1;
      end else if (i_gen_bump) begin
        sweep_addr_r <= '0;
        gen_r        <= (gen_r == GEN_MAX) ? GEN_FIRST : gen_r + 1'b1;
      end
    end
  end

  assign o_hold  = sweeping_nxt;
  assign o_ready = !sweeping_r;

  // ===========================================================================
  // Slot macros
  // ===========================================================================

  logic    [WAYS-1:0] write_en;
  bucket_t            write_addr;
  slot_t              write_data [WAYS];
  slot_t              read_data  [WAYS];

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic    mem_en;
    logic    mem_we;
    bucket_t mem_addr;
    slot_t   mem_wdata;

    assign mem_en    = sweeping_r || i_req_valid || write_en[way];
    assign mem_we    = sweeping_r || write_en[way];
    assign mem_addr  = sweeping_r ? sweep_addr_r : write_en[way] ? write_addr : i_req.bucket;
    assign mem_wdata = sweeping_r ? '0 : write_data[way];

    mhj_spram #(
        .DEPTH(BUCKETS),
        .WIDTH(SLOT_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (mem_en),
        .i_we   (mem_we),
        .i_addr (mem_addr),
        .i_wdata(mem_wdata),
        .o_rdata(read_data[way])
    );
  end

  // ===========================================================================
  // Read data stage
  // ===========================================================================

  logic    s1_valid_r;
  lookup_t s1_req_r;
  port_t   s1_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_req_valid;
  end

  always_ff @(posedge i_clk) begin
    s1_req_r  <= i_req;
    s1_port_r <= i_req_port;
  end

  logic [SLOTS-1:0] compare_busy;

  mhj_ht_compare #(
      .BUILD(BUILD)
  ) u_compare (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (s1_valid_r),
      .i_req         (s1_req_r),
      .i_port        (s1_port_r),
      .i_slot        (read_data),
      .i_gen         (gen_r),
      .o_write_en    (write_en),
      .o_write_addr  (write_addr),
      .o_write_data  (write_data),
      .o_insert_valid(o_insert_valid),
      .o_spill_valid (o_spill_valid),
      .o_spill       (o_spill),
      .i_spill_node  (i_spill_node),
      .o_out         (o_out),
      .o_out_port    (o_out_port),
      .o_walk_valid  (o_walk_valid),
      .o_walk        (o_walk),
      .o_slot_busy   (compare_busy)
  );

  assign o_insert_tag = o_spill.tag;

  // ===========================================================================
  // Bucket marks for the outer scan
  // ===========================================================================

  // A mark covers 1 << MARK_SHIFT buckets and is set by every insert into them,
  // live or not. The bump that clears the bank clears the marks, so a scan
  // reads only the buckets its own job can have filled.
  mark_t marks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marks_r <= '0;
    end else if (i_gen_bump) begin
      marks_r <= '0;
    end else if (o_insert_valid) begin
      marks_r[write_addr[mhj_pkg::BUCKET_W-1:MARK_SHIFT]] <= 1'b1;
    end
  end

  assign o_marks = marks_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_busy[slot] = compare_busy[slot] ||
          (s1_valid_r && s1_req_r.tag.slot == mhj_pkg::slot_t'(slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_req_valid && write_en != '0));

  a_no_access_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweeping_r |-> !i_req_valid && write_en == '0);

  a_bump_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gen_bump |-> !i_req_valid && !s1_valid_r && write_en == '0);

  a_gen_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_r != '0);
`endif

endmodule
