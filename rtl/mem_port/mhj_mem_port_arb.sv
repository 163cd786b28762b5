// =============================================================================
// mhj_mem_port_arb.sv : client round robin with credit limits
// =============================================================================

module mhj_mem_port_arb #(
    parameter  int N           = 2,
    parameter  int CREDITS [N] = '{default: 1},
    localparam int CLIENT_W    = (N > 1) ? $clog2(N) : 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // clients
    input  logic              [       N-1:0] i_req_valid,
    output logic              [       N-1:0] o_req_ready,
    input  mhj_pkg::mem_req_t                i_req          [N],
    input  logic              [       N-1:0] i_credit_return,
    // accepted request, in the cycle of the handshake
    output logic                             o_take,
    output mhj_pkg::job_tag_t                o_take_tag,
    output logic                             o_take_host,
    // registered stage towards the firewall
    output logic                             o_valid,
    input  logic                             i_ready,
    output mhj_pkg::mem_req_t                o_req,
    output logic              [CLIENT_W-1:0] o_client
);

  localparam int CREDIT_W = mhj_mem_port_pkg::CREDIT_W;

  typedef logic [CREDIT_W-1:0] credit_t;

  credit_t limit[N];

  for (genvar client = 0; client < N; client++) begin : g_limit
    if (CREDITS[client] < 1 || CREDITS[client] >= (1 << CREDIT_W)) begin : g_bad
      $error("mhj_mem_port_arb: credit limit out of range");
    end
    assign limit[client] = credit_t'(CREDITS[client]);
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  credit_t                used_r      [N];
  credit_t                used_nxt    [N];
  logic    [       N-1:0] credit_ok_r;
  logic    [       N-1:0] eligible;
  logic    [       N-1:0] grant;
  logic    [CLIENT_W-1:0] grant_idx;
  logic                   grant_valid;
  logic                   stage_ready;
  logic    [       N-1:0] take_vec;

  assign eligible = i_req_valid & credit_ok_r;

  mhj_rr_arb #(
      .N(N)
  ) u_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_advance  (o_take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign stage_ready = !o_valid || i_ready;
  assign o_take      = grant_valid && stage_ready;
  assign take_vec    = grant & {N{stage_ready}};
  assign o_req_ready = take_vec;
  assign o_take_tag  = i_req[grant_idx].tag;
  assign o_take_host = i_req[grant_idx].host;

  always_comb begin
    for (int client = 0; client < N; client++) begin
      used_nxt[client] = used_r[client] + credit_t'(take_vec[client])
                       - credit_t'(i_credit_return[client]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      // Ready stays low through reset and its first cycle after.
      for (int client = 0; client < N; client++) begin
        used_r[client]      <= '0;
        credit_ok_r[client] <= 1'b0;
      end
    end else begin
      for (int client = 0; client < N; client++) begin
        used_r[client]      <= used_nxt[client];
        credit_ok_r[client] <= (used_nxt[client] < limit[client]);
      end
    end
  end

  // ===========================================================================
  // Stage register
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else if (stage_ready) o_valid <= grant_valid;
  end

  always_ff @(posedge i_clk) begin
    if (o_take) begin
      o_req    <= i_req[grant_idx];
      o_client <= grant_idx;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Packed copy, because $stable of an unpacked array element fails in Verilator.
  mhj_pkg::mem_req_t [N-1:0] held_req;

  always_comb begin
    for (int client = 0; client < N; client++) held_req[client] = i_req[client];
  end

  for (genvar client = 0; client < N; client++) begin : g_assert
    a_credit_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r[client] <= limit[client]);

    a_return_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_credit_return[client] |-> used_r[client] != '0);

    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[client] && !o_req_ready[client] |=> i_req_valid[client] && $stable(
        held_req[client]
    ));
  end
`endif

endmodule
