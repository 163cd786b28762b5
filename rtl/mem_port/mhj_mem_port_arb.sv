// =============================================================================
// mhj_mem_port_arb.sv : client round robin with credit floors and caps
// =============================================================================

module mhj_mem_port_arb #(
    parameter  int           N           = 2,
    parameter  int           IDS         = 4,
    parameter  int           FLOORS  [N] = '{default: 1},
    parameter  int           CAPS    [N] = '{default: 1},
    // shared IDs that only client c's requests may take while it holds fewer
    parameter  int           RESERVES[N] = '{default: 0},
    // bit c set: client c reserves reorder blocks for each request
    parameter  bit   [N-1:0] ORDERED     = '0,
    // bit c set: client c reserves from the control pool, not the stream pool
    parameter  bit   [N-1:0] CONTROL     = '0,
    // bit c set: client c gives its slots floors and marks requests above them
    parameter  bit   [N-1:0] SLOT_FLOORS = '0,
    parameter  int           BLOCK_LOG2  = 1,
    localparam int           CLIENT_W    = (N > 1) ? $clog2(N) : 1,
    localparam int           BUDGET_W    = mhj_mem_port_pkg::BUDGET_W
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // clients
    input  logic              [       N-1:0] i_req_valid,
    output logic              [       N-1:0] o_req_ready,
    input  mhj_pkg::mem_req_t                i_req          [N],
    input  logic              [       N-1:0] i_credit_return,
    // set with a return of a request held in the shared part
    input  logic              [       N-1:0] i_credit_shared,
    // reorder blocks made ready or given back by refused requests, per pool
    input  logic              [BUDGET_W-1:0] i_blocks_back,
    input  logic              [BUDGET_W-1:0] i_control_blocks_back,
    // accepted request, in the cycle of the handshake
    output logic                             o_take,
    output mhj_pkg::job_tag_t                o_take_tag,
    output logic                             o_take_host,
    // registered stage towards the firewall, above_floor set for a request
    // taken into the shared part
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

  function automatic int reserve_sum();
    int sum;
    sum = 0;
    for (int client = 0; client < N; client++) sum += RESERVES[client];
    return sum;
  endfunction

  localparam int SHARED = IDS - floor_sum();
  localparam credit_t SHARED_LIMIT = credit_t'(SHARED);

  if (SHARED < 1 || SHARED >= (1 << CREDIT_W)) begin : g_bad_shared
    $error("mhj_mem_port_arb: floors leave no shared part");
  end

  if (reserve_sum() >= SHARED) begin : g_bad_reserve
    $error("mhj_mem_port_arb: reserves leave no open shared part");
  end

  if ((CONTROL & ~ORDERED) != '0) begin : g_bad_control
    $error("mhj_mem_port_arb: a control client must be ordered");
  end

  credit_t floor_limit[N];
  credit_t above_limit[N];
  credit_t reserve_limit[N];

  for (genvar client = 0; client < N; client++) begin : g_limit
    if (FLOORS[client] < 1 || CAPS[client] < FLOORS[client] ||
        CAPS[client] > FLOORS[client] + SHARED || CAPS[client] >= (1 << CREDIT_W)) begin : g_bad
      $error("mhj_mem_port_arb: floor or cap out of range");
    end
    assign floor_limit[client] = credit_t'(FLOORS[client]);
    assign above_limit[client] = credit_t'(CAPS[client] - FLOORS[client]);
    assign reserve_limit[client] = credit_t'(RESERVES[client]);
  end

  // ===========================================================================
  // Reorder block budget
  // ===========================================================================

  localparam int MAX_BLOCKS = mhj_mem_port_pkg::RD_MAX_BLOCKS;
  localparam int PATIENCE = mhj_mem_port_pkg::BLOCK_PATIENCE;
  localparam int PASSED_W = $clog2(PATIENCE + 1);

  typedef logic [BUDGET_W-1:0] budget_t;
  typedef logic [PASSED_W-1:0] passed_t;

  budget_t                need                [N];
  budget_t                take_blocks;
  budget_t                control_take_blocks;
  budget_t                budget_r;
  budget_t                control_budget_r;
  logic    [       N-1:0] stream;
  logic    [       N-1:0] fits;
  logic    [       N-1:0] short_blocks;
  logic    [       N-1:0] block_ok;
  logic    [       N-1:0] ordered_take;
  passed_t                passed_r            [N];
  logic    [       N-1:0] want_turn;
  logic    [       N-1:0] turn_grant;
  /* verilator lint_off UNUSEDSIGNAL */  // the grant vector names the owner
  logic    [CLIENT_W-1:0] turn_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   turn_any;
  logic                   turn_r;
  logic    [       N-1:0] turn_owner_r;
  logic                   turn_end;

  // ===========================================================================
  // Credits
  // ===========================================================================

  credit_t                floor_count_r   [N];
  credit_t                floor_count_nxt [N];
  credit_t                shared_count_r  [N];
  credit_t                shared_count_nxt[N];
  credit_t                shared_r;
  credit_t                shared_nxt;
  credit_t                unused_reserve  [N];
  credit_t                unused_sum;
  credit_t                shared_seen_nxt [N];
  credit_t                used            [N];
  logic    [       N-1:0] floor_room_r;
  logic    [       N-1:0] shared_room_r;
  logic    [       N-1:0] id_room;
  logic    [       N-1:0] above;
  logic    [       N-1:0] to_floor;
  logic    [       N-1:0] credit_ok;
  logic    [       N-1:0] take_floor;
  logic    [       N-1:0] take_shared;
  logic    [       N-1:0] return_floor;
  logic    [       N-1:0] return_shared;
  logic    [       N-1:0] eligible;
  logic    [       N-1:0] grant;
  logic    [CLIENT_W-1:0] grant_idx;
  logic                   grant_valid;
  logic                   stage_ready;
  logic    [       N-1:0] take_vec;

  // A request goes into the floor when it may, and into the shared part
  // otherwise. The room flags are registers, so the request's own bit adds
  // one multiplexer in front of the round robin.
  // a client may take an ID in one count or the other
  assign id_room = floor_room_r | shared_room_r;

  always_comb begin
    for (int client = 0; client < N; client++) begin
      above[client]     = SLOT_FLOORS[client] && i_req[client].above_floor;
      to_floor[client]  = !above[client] && floor_room_r[client];
      credit_ok[client] = shared_room_r[client] || (!above[client] && floor_room_r[client]);
    end
  end

  assign eligible = i_req_valid & credit_ok & block_ok;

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

  assign take_floor    = take_vec & to_floor;
  assign take_shared   = take_vec & ~to_floor;
  assign return_floor  = i_credit_return & ~i_credit_shared;
  assign return_shared = i_credit_return & i_credit_shared;

  always_comb begin
    for (int client = 0; client < N; client++) begin
      floor_count_nxt[client] = floor_count_r[client] + credit_t'(take_floor[client])
                              - credit_t'(return_floor[client]);
      shared_count_nxt[client] = shared_count_r[client] + credit_t'(take_shared[client])
                               - credit_t'(return_shared[client]);
    end
    shared_nxt = shared_r + credit_t'($countones(take_shared))
               - credit_t'($countones(return_shared));
  end

  // Unused reserves of the other clients
  always_comb begin
    unused_sum = '0;
    for (int client = 0; client < N; client++) begin
      unused_reserve[client] = (shared_count_nxt[client] < reserve_limit[client]) ?
          reserve_limit[client] - shared_count_nxt[client] : '0;
      unused_sum = unused_sum + unused_reserve[client];
    end
    for (int client = 0; client < N; client++) begin
      shared_seen_nxt[client] = shared_nxt + unused_sum - unused_reserve[client];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      // Ready stays low through reset and its first cycle after.
      for (int client = 0; client < N; client++) begin
        floor_count_r[client]  <= '0;
        shared_count_r[client] <= '0;
      end
      floor_room_r  <= '0;
      shared_room_r <= '0;
      shared_r      <= '0;
    end else begin
      for (int client = 0; client < N; client++) begin
        floor_count_r[client]  <= floor_count_nxt[client];
        shared_count_r[client] <= shared_count_nxt[client];
        floor_room_r[client]   <= floor_count_nxt[client] < floor_limit[client];
        shared_room_r[client]  <= shared_count_nxt[client] < above_limit[client]
                                  && shared_seen_nxt[client] < SHARED_LIMIT;
      end
      shared_r <= shared_nxt;
    end
  end

  // Requests held by each client in both counts, read by the engine's idle
  // checks
  always_comb begin
    for (int client = 0; client < N; client++) begin
      used[client] = floor_count_r[client] + shared_count_r[client];
    end
  end

  // ===========================================================================
  // Block reservation and turn
  // ===========================================================================

  // The block count is taken from the request's own length in the cycle it
  // is offered, not from a register, because registering it would add a
  // cycle to every wait below a floor. Each client compares against the
  // budget of its own pool, which is fixed by parameter.
  assign stream = ORDERED & ~CONTROL;

  always_comb begin
    for (int client = 0; client < N; client++) begin
      need[client] = ORDERED[client] ?
          budget_t'(mhj_mem_port_pkg::read_blocks(i_req[client].len, BLOCK_LOG2)) : '0;
      fits[client] = need[client] <= (CONTROL[client] ? control_budget_r : budget_r);
      short_blocks[client] = stream[client] && i_req_valid[client] && !fits[client];
    end
  end

  // A request that asks for the turn stops every other stream reservation at
  // once, so exactly PATIENCE reservations pass it. Control requests have
  // a pool of their own and never see the turn.
  always_comb begin
    take_blocks         = '0;
    control_take_blocks = '0;
    for (int client = 0; client < N; client++) begin
      block_ok[client] = !ORDERED[client] || (fits[client] && (CONTROL[client] ||
          (turn_r ? turn_owner_r[client] : want_turn == '0)));
      if (take_vec[client] && stream[client]) take_blocks = take_blocks | need[client];
      if (take_vec[client] && CONTROL[client]) begin
        control_take_blocks = control_take_blocks | need[client];
      end
    end
  end

  assign ordered_take = take_vec & stream;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_r         <= '0;
      control_budget_r <= '0;
    end else begin
      budget_r         <= budget_r + i_blocks_back - take_blocks;
      control_budget_r <= control_budget_r + i_control_blocks_back - control_take_blocks;
    end
  end

  // Stream reservations of other clients that pass a waiting stream request
  always_ff @(posedge i_clk) begin
    for (int client = 0; client < N; client++) begin
      if (!i_rst_n || !stream[client] || !i_req_valid[client] || take_vec[client]) begin
        passed_r[client] <= '0;
      end else if ((ordered_take & ~(N'(1'b1) << client)) != '0 &&
                   passed_r[client] != passed_t'(PATIENCE)) begin
        passed_r[client] <= passed_r[client] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int client = 0; client < N; client++) begin
      want_turn[client] = short_blocks[client] && id_room[client] &&
          passed_r[client] == passed_t'(PATIENCE);
    end
  end

  mhj_rr_arb #(
      .N(N)
  ) u_turn (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (want_turn),
      .i_advance  (!turn_r && turn_any),
      .o_grant    (turn_grant),
      .o_grant_idx(turn_idx),
      .o_valid    (turn_any)
  );

  // The turn ends with its request's take, or when its client can take no
  // more IDs, because blocks held for a request waiting on a credit would
  // stop every other in-order client for as long as a memory round trip.
  // Requests are held until taken, so a dropped request ends it only in
  // error.
  assign turn_end = ((take_vec | ~i_req_valid | ~id_room) & turn_owner_r) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r       <= 1'b0;
      turn_owner_r <= '0;
    end else if (turn_r) begin
      if (turn_end) begin
        turn_r       <= 1'b0;
        turn_owner_r <= '0;
      end
    end else if (turn_any) begin
      turn_r       <= 1'b1;
      turn_owner_r <= turn_grant;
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
      o_req             <= i_req[grant_idx];
      o_req.above_floor <= !to_floor[grant_idx];
      o_client          <= grant_idx;
    end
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
  assert property (@(posedge i_clk)
      $size(FLOORS) == N && $size(CAPS) == N && $size(RESERVES) == N);

  // Packed copy, because $stable of an unpacked array element fails in Verilator.
  mhj_pkg::mem_req_t [N-1:0] held_req;

  always_comb begin
    for (int client = 0; client < N; client++) held_req[client] = i_req[client];
  end

  // shared total recomputed from the client counts
  int shared_sum;
  int used_sum;

  always_comb begin
    shared_sum = 0;
    used_sum   = 0;
    for (int client = 0; client < N; client++) begin
      shared_sum += int'(shared_count_r[client]);
      used_sum += int'(used[client]);
    end
  end

  a_shared_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_sum == int'(shared_r));

  a_shared_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_r <= SHARED_LIMIT);

  // Clients without a reserve never hold the reserves between them.
  int open_sum;

  always_comb begin
    open_sum = 0;
    for (int client = 0; client < N; client++) begin
      if (RESERVES[client] == 0) open_sum += int'(shared_count_r[client]);
    end
  end

  a_reserve_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_sum <= SHARED - reserve_sum());

  a_ids_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_sum <= IDS);

  // Each budget counts ready blocks less reservations, so it never goes
  // below zero and never passes the ready set of its pool.
  a_budget_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(budget_r) <= MAX_BLOCKS && int'(control_budget_r) <= MAX_BLOCKS);

  a_budget_under :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(budget_r) + int'(i_blocks_back) >= int'(take_blocks) &&
      int'(control_budget_r) + int'(i_control_blocks_back) >= int'(control_take_blocks));

  a_take_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take && ORDERED[grant_idx] |->
      need[grant_idx] <= (CONTROL[grant_idx] ? control_budget_r : budget_r));

  // A control take leaves the stream budget, pass counts and turn alone.
  a_control_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take && CONTROL[grant_idx] |-> take_blocks == '0 && ordered_take == '0);

  a_control_no_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (want_turn & CONTROL) == '0 && (turn_owner_r & CONTROL) == '0);

  a_turn_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      turn_r |-> $onehot(turn_owner_r) && (ordered_take & ~turn_owner_r) == '0);

  a_turn_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !turn_r |-> turn_owner_r == '0);

  // Takes granted to others, and cycles of an open stage, while a request
  // that goes into its client's floor waits with its blocks free. Round robin
  // passes it over at most N-1 times.
  localparam int FLOOR_WAIT = 8;

  int passed_over_r[N];
  int floor_wait_r [N];

  always_ff @(posedge i_clk) begin
    for (int client = 0; client < N; client++) begin
      if (!i_rst_n || !i_req_valid[client] || take_vec[client] || !block_ok[client] ||
          above[client] || floor_count_r[client] >= floor_limit[client]) begin
        passed_over_r[client] <= 0;
        floor_wait_r[client]  <= 0;
      end else begin
        if (o_take) passed_over_r[client] <= passed_over_r[client] + 1;
        if (stage_ready) floor_wait_r[client] <= floor_wait_r[client] + 1;
      end
    end
  end

  for (genvar client = 0; client < N; client++) begin : g_assert
    a_floor_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        floor_count_r[client] <= floor_limit[client]);

    a_shared_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shared_count_r[client] <= above_limit[client]);

    a_used_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(used[client]) <= CAPS[client]);

    // verilog_format: off
    a_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && floor_count_r[client] < floor_limit[client] |-> floor_room_r[client]);

    a_floor_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        floor_count_r[client] < floor_limit[client] |->
        IDS - used_sum >= int'(floor_limit[client]) - int'(floor_count_r[client]));

    a_floor_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over_r[client] < N);

    a_floor_soon :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) floor_wait_r[client] < FLOOR_WAIT);
    // verilog_format: on

    a_passed_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        want_turn[client] && !turn_r |-> (ordered_take & ~(N'(1'b1) << client)) == '0);

    // Turns taken by others while a client asks for one
    int turns_passed_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !want_turn[client] || (turn_r && turn_owner_r[client])) turns_passed_r <= 0;
      else if (!turn_r && turn_any) turns_passed_r <= turns_passed_r + 1;
    end

    a_turn_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) turns_passed_r < N);

    a_return_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_credit_return[client] |->
        (i_credit_shared[client] ? shared_count_r[client] : floor_count_r[client]) != '0);

    a_shared_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_credit_shared[client] |-> i_credit_return[client]);

    // A client with slot floors may withdraw a request above a slot's floor
    // that waits for the shared part.
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[client] && !o_req_ready[client] && !above[client] |=>
        i_req_valid[client] && $stable(
        held_req[client]
    ));
  end
`endif

endmodule
