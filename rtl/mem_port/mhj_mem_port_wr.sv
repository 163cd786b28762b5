// =============================================================================
// mhj_mem_port_wr.sv : write data path and write responses
// =============================================================================

module mhj_mem_port_wr #(
    parameter  mhj_pkg::build_e BUILD           = mhj_pkg::BUILD_LARGE,
    parameter  int              NWR             = mhj_pkg::NUM_WR_CLIENTS,
    parameter  int              WR_CREDITS[NWR] = '{default: 2},
    localparam int              SLOTS           = mhj_pkg::num_slots(BUILD),
    localparam int              AXI_DW          = mhj_pkg::axi_data_w(BUILD),
    localparam int              WR_IDS          = mhj_pkg::num_wr_ids(BUILD),
    localparam int              ID_W            = $clog2(WR_IDS),
    localparam int              CLIENT_W        = (NWR > 1) ? $clog2(NWR) : 1
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // allocation from the write issue stage
    input  logic                                           i_alloc_valid,
    input  logic                 [           CLIENT_W-1:0] i_alloc_client,
    input  logic                 [               ID_W-1:0] i_alloc_id,
    input  logic                                           i_alloc_refused,
    input  logic                 [ mhj_pkg::MEM_LEN_W-1:0] i_alloc_len,
    input  logic                                           i_alloc_host,
    input  mhj_pkg::job_tag_t                              i_alloc_tag,
    input  logic                 [mhj_pkg::MEM_USER_W-1:0] i_alloc_user,
    input  logic                                           i_alloc_shared,
    // client write data
    input  logic                 [                NWR-1:0] i_wr_data_valid,
    output logic                 [                NWR-1:0] o_wr_data_ready,
    input  logic                 [             AXI_DW-1:0] i_wr_data      [  NWR],
    input  logic                 [           AXI_DW/8-1:0] i_wr_strb      [  NWR],
    // AXI4 write data and response
    output logic                                           o_axi_wvalid,
    input  logic                                           i_axi_wready,
    output logic                 [             AXI_DW-1:0] o_axi_wdata,
    output logic                 [           AXI_DW/8-1:0] o_axi_wstrb,
    output logic                                           o_axi_wlast,
    input  logic                                           i_axi_bvalid,
    output logic                                           o_axi_bready,
    input  logic                 [  mhj_pkg::AXI_ID_W-1:0] i_axi_bid,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
    input  logic                 [                    1:0] i_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mhj_pkg::slot_state_t                           i_slot_state   [SLOTS],
    // client write responses
    output logic                 [                NWR-1:0] o_wr_resp_valid,
    output logic                                           o_wr_resp_err,
    output logic                 [                   15:0] o_wr_resp_user,
    // ID return, credit return and job accounting
    output logic                                           o_free_valid,
    output logic                 [               ID_W-1:0] o_free_id,
    output logic                 [                NWR-1:0] o_credit_return,
    output logic                 [                NWR-1:0] o_credit_shared,
    output logic                                           o_done_valid,
    output mhj_pkg::job_tag_t                              o_done_tag,
    // error response on a non-host write
    output logic                                           o_err_valid,
    output mhj_pkg::job_tag_t                              o_err_tag
);

  localparam int LEN_W = mhj_pkg::MEM_LEN_W;
  localparam int USER_W = mhj_pkg::MEM_USER_W;
  localparam int STRB_W = AXI_DW / 8;
  localparam int SLOT_IDX_W = $clog2(SLOTS);

  function automatic int credit_sum();
    int sum;
    sum = 0;
    for (int client = 0; client < NWR; client++) sum += WR_CREDITS[client];
    return sum;
  endfunction

  localparam int QUEUE_DEPTH = credit_sum();
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [CLIENT_W-1:0] client_t;

  // Who gets the response and how it is accounted
  typedef struct packed {
    client_t           client;
    logic              host;
    logic              shared;
    mhj_pkg::job_tag_t tag;
    logic [USER_W-1:0] user;
  } owner_t;

  typedef struct packed {
    owner_t           owner;
    logic [LEN_W-1:0] len;
    logic             drain;
  } burst_t;

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  // ===========================================================================
  // Burst order queue
  // ===========================================================================

  // Bursts are queued in address-channel order. A refused burst is queued too,
  // because its data must still be drained from the client in its turn.
  owner_t                     alloc_owner;
  burst_t                     alloc_burst;
  burst_t                     queue_out;
  logic                       queue_valid;
  logic                       queue_room;
  logic                       head_load;
  burst_t                     head_r;
  logic                       head_valid_r;
  logic   [        LEN_W-1:0] beat_r;

  /* verilator lint_off UNUSEDSIGNAL */  // the credit limits bound occupancy
  logic   [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_owner = '{
          client: i_alloc_client,
          host: i_alloc_host,
          shared: i_alloc_shared,
          tag: i_alloc_tag,
          user: i_alloc_user
      };

  assign alloc_burst = '{owner: alloc_owner, len: i_alloc_len, drain: i_alloc_refused};

  mhj_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_bursts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_alloc_valid),
      .o_ready(queue_room),
      .i_data (alloc_burst),
      .o_valid(queue_valid),
      .i_ready(head_load),
      .o_data (queue_out),
      .o_count(queue_count)
  );

  // ===========================================================================
  // Data pull
  // ===========================================================================

  logic wfifo_ready;
  logic can_pull;
  logic pull;
  logic pull_last;
  wbeat_t wbeat_in;
  wbeat_t wbeat_out;
  logic refused_valid_r;
  owner_t refused_r;

  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed here
  logic [1:0] wfifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A drained burst waits while an earlier refusal still owes its response.
  assign can_pull = head_valid_r && (head_r.drain ? !refused_valid_r : wfifo_ready);
  assign pull = can_pull && i_wr_data_valid[head_r.owner.client];
  assign pull_last = (beat_r == head_r.len);
  assign head_load = !head_valid_r || (pull && pull_last);
  assign wbeat_in = '{
          data: i_wr_data[head_r.owner.client],
          strb: i_wr_strb[head_r.owner.client],
          last: pull_last
      };

  always_comb begin
    for (int client = 0; client < NWR; client++) begin
      o_wr_data_ready[client] = can_pull && head_r.owner.client == client_t'(client);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      beat_r       <= '0;
    end else begin
      if (head_load) head_valid_r <= queue_valid;
      if (pull) beat_r <= pull_last ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load && queue_valid) head_r <= queue_out;
  end

  mhj_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(2)
  ) u_wdata (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(pull && !head_r.drain),
      .o_ready(wfifo_ready),
      .i_data (wbeat_in),
      .o_valid(o_axi_wvalid),
      .i_ready(i_axi_wready),
      .o_data (wbeat_out),
      .o_count(wfifo_count)
  );

  assign o_axi_wdata = wbeat_out.data;
  assign o_axi_wstrb = wbeat_out.strb;
  assign o_axi_wlast = wbeat_out.last;

  // ===========================================================================
  // Write responses
  // ===========================================================================

  owner_t            id_owner_r   [WR_IDS];
  logic              b_valid_r;
  logic   [ID_W-1:0] b_id_r;
  logic              b_err_r;
  owner_t            resp_owner;
  logic              resp_valid;
  logic              resp_err;
  logic              resp_live;
  logic              refused_send;
  logic              slot_ok;

  assign o_axi_bready = run_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid && !i_alloc_refused) id_owner_r[i_alloc_id] <= alloc_owner;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else b_valid_r <= i_axi_bvalid && run_r;
  end

  always_ff @(posedge i_clk) begin
    b_id_r  <= i_axi_bid[ID_W-1:0];
    b_err_r <= i_axi_bresp[1];
  end

  // B responses from memory go first. The refusal waits in its register.
  assign refused_send = !b_valid_r && refused_valid_r;
  assign resp_valid = b_valid_r || refused_valid_r;
  assign resp_owner = b_valid_r ? id_owner_r[b_id_r] : refused_r;
  assign resp_err = b_valid_r ? b_err_r : 1'b1;
  assign slot_ok = int'(resp_owner.tag.slot) < SLOTS;
  assign resp_live = resp_owner.host || (slot_ok && mhj_mem_port_pkg::tag_live(
      i_slot_state[resp_owner.tag.slot[SLOT_IDX_W-1:0]], resp_owner.tag.epoch
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_valid_r <= 1'b0;
    end else if (pull && pull_last && head_r.drain) begin
      refused_valid_r <= 1'b1;
    end else if (refused_send) begin
      refused_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pull && pull_last && head_r.drain) refused_r <= head_r.owner;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_resp_valid <= '0;
      o_credit_return <= '0;
      o_credit_shared <= '0;
      o_done_valid    <= 1'b0;
      o_free_valid    <= 1'b0;
      o_err_valid     <= 1'b0;
    end else begin
      for (int client = 0; client < NWR; client++) begin
        o_wr_resp_valid[client] <= resp_valid && resp_live
                                 && resp_owner.client == client_t'(client);
        o_credit_return[client] <= resp_valid && resp_owner.client == client_t'(client);
        o_credit_shared[client] <= resp_valid && resp_owner.shared
                                 && resp_owner.client == client_t'(client);
      end
      o_done_valid <= resp_valid && !resp_owner.host;
      o_free_valid <= b_valid_r;
      o_err_valid  <= b_valid_r && b_err_r && !resp_owner.host;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wr_resp_err  <= resp_err;
    o_wr_resp_user <= resp_owner.user;
    o_done_tag     <= resp_owner.tag;
    o_free_id      <= b_id_r;
    o_err_tag      <= resp_owner.tag;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Once any instance overrides an array parameter with an assignment
  // pattern, the simulator (Verilator 5.052) gives the parameter the size of
  // its default in every instance. The sizes are therefore checked from the
  // first clock, in reset as well.
  a_param_size :
  assert property (@(posedge i_clk) $size(WR_CREDITS) == NWR);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> queue_room);

  // A client's burst data is buffered before its request, but a client that
  // reads it from a RAM presents each beat a few cycles late, so the head
  // waits at most DATA_WAIT_MAX cycles for a beat.
  localparam int DATA_WAIT_MAX = 16;
  int data_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !head_valid_r || i_wr_data_valid[head_r.owner.client]) data_wait_r <= 0;
    else data_wait_r <= data_wait_r + 1;
  end

  a_data_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_wait_r < DATA_WAIT_MAX);

  a_bid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> int'(i_axi_bid) < WR_IDS);

  a_write_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && !i_alloc_refused |-> int'(i_alloc_len) < mhj_pkg::MAX_WR_BYTES / STRB_W);

  a_resp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_resp_valid));
`endif

endmodule
