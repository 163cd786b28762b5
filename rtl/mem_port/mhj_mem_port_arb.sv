// =============================================================================
// mhj_mem_port_arb.sv : client round robin with credit floors and caps
// =============================================================================

module mhj_mem_port_arb #(
    parameter  int N           = 2,
    parameter  int IDS         = 4,
    parameter  int FLOORS  [N] = '{default: 1},
    parameter  int CAPS    [N] = '{default: 1},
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

  function automatic int floor_sum();
    int sum;
    sum = 0;
    for (int client = 0; client < N; client++) sum += FLOORS[client];
    return sum;
  endfunction

  localparam int SHARED = IDS - floor_sum();
  localparam credit_t SHARED_LIMIT = credit_t'(SHARED);

  if (SHARED < 1 || SHARED >= (1 << CREDIT_W)) begin : g_bad_shared
    $error("mhj_mem_port_arb: floors leave no shared part");
  end

  credit_t floor_limit[N];
  credit_t cap_limit  [N];

  for (genvar client = 0; client < N; client++) begin : g_limit
    if (FLOORS[client] < 1 || CAPS[client] < FLOORS[client] ||
        CAPS[client] > FLOORS[client] + SHARED || CAPS[client] >= (1 << CREDIT_W)) begin : g_bad
      $error("mhj_mem_port_arb: floor or cap out of range");
    end
    assign floor_limit[client] = credit_t'(FLOORS[client]);
    assign cap_limit[client]   = credit_t'(CAPS[client]);
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  credit_t                used_r      [N];
  credit_t                used_nxt    [N];
  credit_t                shared_r;
  credit_t                shared_nxt;
  logic    [       N-1:0] shared_up;
  logic    [       N-1:0] shared_down;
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

  // A take at or above the floor, or a return from above it, moves the shared
  // count by one. A take and a return of one client in one cycle cancel.
  always_comb begin
    for (int client = 0; client < N; client++) begin
      used_nxt[client] = used_r[client] + credit_t'(take_vec[client])
                       - credit_t'(i_credit_return[client]);
      shared_up[client] = take_vec[client] && !i_credit_return[client] &&
          used_r[client] >= floor_limit[client];
      shared_down[client] = i_credit_return[client] && !take_vec[client] &&
          used_r[client] > floor_limit[client];
    end
    shared_nxt = shared_r + credit_t'($countones(shared_up)) - credit_t'($countones(shared_down));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      // Ready stays low through reset and its first cycle after.
      for (int client = 0; client < N; client++) begin
        used_r[client]      <= '0;
        credit_ok_r[client] <= 1'b0;
      end
      shared_r <= '0;
    end else begin
      for (int client = 0; client < N; client++) begin
        used_r[client] <= used_nxt[client];
        credit_ok_r[client] <= (used_nxt[client] < floor_limit[client]) ||
            (used_nxt[client] < cap_limit[client] && shared_nxt < SHARED_LIMIT);
      end
      shared_r <= shared_nxt;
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

  // shared count recomputed from the client counts
  int shared_sum;
  int used_sum;

  always_comb begin
    shared_sum = 0;
    used_sum   = 0;
    for (int client = 0; client < N; client++) begin
      used_sum += int'(used_r[client]);
      if (used_r[client] > floor_limit[client]) begin
        shared_sum += int'(used_r[client]) - int'(floor_limit[client]);
      end
    end
  end

  a_shared_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_sum == int'(shared_r));

  a_shared_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_r <= SHARED_LIMIT);

  a_ids_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_sum <= IDS);

  // Takes granted to others while a client below its floor waits. Round robin
  // passes it over at most N-1 times.
  int passed_over_r[N];

  always_ff @(posedge i_clk) begin
    for (int client = 0; client < N; client++) begin
      if (!i_rst_n || !i_req_valid[client] || take_vec[client] ||
          used_r[client] >= floor_limit[client]) begin
        passed_over_r[client] <= 0;
      end else if (o_take) begin
        passed_over_r[client] <= passed_over_r[client] + 1;
      end
    end
  end

  for (genvar client = 0; client < N; client++) begin : g_assert
    a_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r[client] <= cap_limit[client]);

    // verilog_format: off
    a_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && used_r[client] < floor_limit[client] |-> credit_ok_r[client]);

    a_floor_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        used_r[client] < floor_limit[client] |->
        IDS - used_sum >= int'(floor_limit[client]) - int'(used_r[client]));

    a_floor_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over_r[client] < N);
    // verilog_format: on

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
