// =============================================================================
// tb_mhj_result_flush_env.sv : flush order through result mux and writer
// =============================================================================

module tb_mhj_result_flush_env
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done
);

  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_UNITS = AXI_DW / OUT_UNIT_W;
  localparam int HT_ROWS_MAX = LANES * OUT_UNITS;
  localparam int UNITS_PER_REC = REC_W / OUT_UNIT_W;
  localparam int STALL_LIMIT = 5000;
  localparam int FLUSH_DELAY_MAX = 6;

  // Join beats of one row hold a record beat back longest at the mux.
  typedef enum int {
    ROWS_ONE,
    ROWS_FULL,
    ROWS_RANDOM
  } rows_e;

  typedef struct {
    bit          sort;
    beat_hdr_t   ht_hdr;
    res_lane_t   ht_lane[LANES];
    rec_hdr_t    rec_hdr;
    sort_rec_t   rec[LANES];
    logic [63:0] values[$];
  } beat_t;

  // ===========================================================================
  // Knobs and counters
  // ===========================================================================

  int                         rounds = 300;
  string                      short_kind = "any";
  rows_e                      join_rows = ROWS_FULL;
  int                         hits_sort = 0;
  int                         hits_join = 0;
  int                         flushes = 0;
  int                         units_checked = 0;

  // ===========================================================================
  // DUT: result mux in front of the result writer, as in the top level
  // ===========================================================================

  logic                       rst_n = 1'b0;
  logic                       ht_valid = 1'b0;
  logic                       ht_ready;
  beat_hdr_t                  ht_hdr = '0;
  res_lane_t                  ht_lane               [LANES];
  logic                       rec_valid = 1'b0;
  logic                       rec_ready;
  rec_hdr_t                   rec_hdr = '0;
  sort_rec_t                  rec                   [LANES];
  logic                       res_valid;
  logic                       res_ready;
  beat_hdr_t                  res_hdr;
  res_lane_t                  res_lane              [LANES];
  slot_job_t                  slot_job              [SLOTS];
  slot_state_t                slot_state            [SLOTS];
  logic        [   SLOTS-1:0] slot_clear = '0;
  logic        [   SLOTS-1:0] writer_idle;
  logic        [   SLOTS-1:0] mux_idle;
  logic        [   SLOTS-1:0] flush = '0;
  logic        [   SLOTS-1:0] flush_done;
  logic        [        63:0] rows_written          [SLOTS];
  logic                       wr_req_valid;
  logic                       wr_req_ready = 1'b0;
  mem_req_t                   wr_req;
  logic                       wr_data_valid;
  logic                       wr_data_ready = 1'b0;
  logic        [  AXI_DW-1:0] wr_data;
  logic        [AXI_DW/8-1:0] wr_strb;
  logic                       wr_resp_valid = 1'b0;
  logic        [        15:0] wr_resp_user = '0;
  logic                       wr_check_valid = 1'b0;
  logic        [        15:0] wr_check_user = '0;
  logic        [        15:0] check_users           [$];
  err_evt_t                   err;
  hold_t                      hold                  [SLOTS];
  logic        [   SLOTS-1:0] slot_room;

  mhj_result_mux #(
      .BUILD(BUILD)
  ) u_mux (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_ht_valid (ht_valid),
      .o_ht_ready (ht_ready),
      .i_ht_hdr   (ht_hdr),
      .i_ht_lane  (ht_lane),
      .i_rec_valid(rec_valid),
      .o_rec_ready(rec_ready),
      .i_rec_hdr  (rec_hdr),
      .i_rec      (rec),
      .i_slot_room(slot_room),
      .o_res_valid(res_valid),
      .i_res_ready(res_ready),
      .o_res_hdr  (res_hdr),
      .o_res_lane (res_lane),
      .o_slot_idle(mux_idle)
  );

  mhj_result_writer #(
      .BUILD(BUILD)
  ) u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_res_valid    (res_valid),
      .o_res_ready    (res_ready),
      .i_res_hdr      (res_hdr),
      .i_res_lane     (res_lane),
      .i_slot_job     (slot_job),
      .i_slot_state   (slot_state),
      .i_slot_clear   (slot_clear),
      .o_slot_idle    (writer_idle),
      .i_flush        (flush),
      .i_res_idle     (mux_idle),
      .o_flush_done   (flush_done),
      .o_rows_written (rows_written),
      .o_slot_room    (slot_room),
      .o_wr_req_valid (wr_req_valid),
      .i_wr_req_ready (wr_req_ready),
      .o_wr_req       (wr_req),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(wr_data_ready),
      .o_wr_data      (wr_data),
      .o_wr_strb      (wr_strb),
      .i_wr_check_valid(wr_check_valid),
      .i_wr_check_pass(1'b1),
      .i_wr_check_user(wr_check_user),
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_err  (1'b0),
      .i_wr_resp_user (wr_resp_user),
      .o_err          (err),
      .o_hold         (hold)
  );

  // The top level joins the two idle flags the same way.
  logic [SLOTS-1:0] slot_idle;

  assign slot_idle = writer_idle & mux_idle;

  // ===========================================================================
  // Model state
  // ===========================================================================

  int           cycle = 0;
  addr_t        next_region = 64'h0000_0040_0000_0000;
  beat_t        beat_queue                            [ SLOTS] [$];
  logic  [63:0] expected                              [ SLOTS] [$];
  int           in_mux                                [ SLOTS];
  bit           last_taken                            [ SLOTS];
  logic  [63:0] memory                                [addr_t];
  int           flush_done_seen                       [ SLOTS];
  bit           error_seen = 1'b0;

  typedef struct {
    addr_t addr;
    int    beats_left;
    logic  [15:0] user;
  } burst_t;
  burst_t bursts[$];
  int     b_due [$];
  logic   [15:0] b_user[$];

  // ===========================================================================
  // Port model and per-cycle checks, sampled at the rising edge
  // ===========================================================================

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) if (flush_done[slot]) flush_done_seen[slot]++;
      if (err.valid) error_seen = 1'b1;

      // beats of each slot between the mux input and the mux output
      if (ht_valid && ht_ready) begin
        in_mux[int'(ht_hdr.tag.slot)]++;
        if (ht_hdr.last) last_taken[int'(ht_hdr.tag.slot)] = 1'b1;
      end
      if (rec_valid && rec_ready) begin
        in_mux[int'(rec_hdr.tag.slot)]++;
        if (rec_hdr.last) last_taken[int'(rec_hdr.tag.slot)] = 1'b1;
      end
      if (res_valid && res_ready) in_mux[int'(res_hdr.tag.slot)]--;

      if (wr_req_valid && wr_req_ready) begin
        if (wr_req.addr % addr_t'(BEAT_BYTES) != 0) begin
          $fatal(1, "request address %h not aligned", wr_req.addr);
        end
        bursts.push_back('{addr: wr_req.addr, beats_left: int'(wr_req.len) + 1, user: wr_req.user});
        check_users.push_back(wr_req.user);
      end

      if (wr_data_valid && wr_data_ready) begin
        if (bursts.size() == 0) $fatal(1, "W beat with no burst taken");
        for (int place = 0; place < BEAT_UNITS; place++) begin
          addr_t unit_addr;
          unit_addr = bursts[0].addr + addr_t'(8 * place);
          if (wr_strb[place*8+:8] == 8'hFF) begin
            if (memory.exists(unit_addr)) $fatal(1, "unit at %h written twice", unit_addr);
            memory[unit_addr] = wr_data[place*64+:64];
          end else if (wr_strb[place*8+:8] != 8'h00) begin
            $fatal(1, "strobe splits a unit: %h", wr_strb[place*8+:8]);
          end
        end
        bursts[0].addr = bursts[0].addr + addr_t'(BEAT_BYTES);
        bursts[0].beats_left--;
        if (bursts[0].beats_left == 0) begin
          b_due.push_back(cycle + $urandom_range(2, 30));
          b_user.push_back(bursts[0].user);
          void'(bursts.pop_front());
        end
      end
    end
  end

  // ===========================================================================
  // Drivers, on the falling edge
  // ===========================================================================

  logic ht_taken_at_edge = 1'b0;
  logic rec_taken_at_edge = 1'b0;

  always @(posedge i_clk) begin
    ht_taken_at_edge  <= ht_valid && ht_ready;
    rec_taken_at_edge <= rec_valid && rec_ready;
  end

  always @(negedge i_clk) begin
    wr_req_ready  = rst_n && $urandom_range(99) < 80;
    wr_data_ready = rst_n && bursts.size() != 0 && $urandom_range(99) < 90;
    wr_resp_valid = 1'b0;

    // every window check passes, one a cycle in request order
    wr_check_valid = 1'b0;
    if (rst_n && check_users.size() != 0) begin
      wr_check_valid = 1'b1;
      wr_check_user  = check_users.pop_front();
    end

    if (b_due.size() != 0 && b_due[0] <= cycle) begin
      wr_resp_valid = 1'b1;
      void'(b_due.pop_front());
      wr_resp_user = b_user.pop_front();
    end

    // A beat stays offered until taken, and each source sends its slot's
    // beats back to back.
    if (!ht_valid || ht_taken_at_edge) begin
      ht_valid = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!ht_valid && beat_queue[slot].size() != 0 && !beat_queue[slot][0].sort) begin
          beat_t beat;
          beat = beat_queue[slot].pop_front();
          ht_hdr = beat.ht_hdr;
          ht_lane = beat.ht_lane;
          ht_valid = 1'b1;
        end
      end
    end
    if (!rec_valid || rec_taken_at_edge) begin
      rec_valid = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!rec_valid && beat_queue[slot].size() != 0 && beat_queue[slot][0].sort) begin
          beat_t beat;
          beat      = beat_queue[slot].pop_front();
          rec_hdr   = beat.rec_hdr;
          rec       = beat.rec;
          rec_valid = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Job stimulus
  // ===========================================================================

  // Unit values carry the round, slot and unit index, so every one is unique.
  function automatic void make_beats(int round, int slot, bit sort, int beats);
    int made;
    made = 0;
    for (int index = 0; index < beats; index++) begin
      beat_t beat;
      bit    last;
      last              = (index == beats - 1);
      beat.sort         = sort;
      beat.ht_hdr       = '0;
      beat.ht_hdr.tag   = '{slot: slot_t'(slot), epoch: slot_state[slot].epoch};
      beat.ht_hdr.kind  = KIND_PROBE;
      beat.ht_hdr.last  = last;
      beat.rec_hdr      = '0;
      beat.rec_hdr.tag  = beat.ht_hdr.tag;
      beat.rec_hdr.last = last;
      beat.values.delete();
      if (sort) begin
        int records;
        records = last ? $urandom_range(LANES, 1) : LANES;
        beat.rec_hdr.mask = MAX_LANES'((1 << records) - 1);
        for (int lane = 0; lane < LANES; lane++) begin
          beat.rec[lane] = {
            16'(round), 8'(slot), 8'hA0, 32'(made), 32'hC0DE_0000 | 32'(lane), 32'(made + 1)
          };
          if (lane < records) begin
            for (int half = 0; half < UNITS_PER_REC; half++) begin
              beat.values.push_back(beat.rec[lane][half*OUT_UNIT_W+:OUT_UNIT_W]);
            end
            made += 2;
          end
        end
      end else begin
        int rows;
        case (join_rows)
          ROWS_ONE: rows = 1;
          ROWS_FULL:
          rows = ($urandom_range(99) < 70) ? HT_ROWS_MAX : $urandom_range(HT_ROWS_MAX, 1);
          default: rows = $urandom_range(HT_ROWS_MAX, 1);
        endcase
        for (int lane = 0; lane < LANES; lane++) begin
          beat.ht_lane[lane] = '0;
          for (int unit = 0; unit < OUT_UNITS; unit++) begin
            beat.ht_lane[lane].unit[unit] = {16'(round), 8'(slot), 8'h50, 32'(made)};
            if (lane * OUT_UNITS + unit < rows) begin
              beat.ht_lane[lane].mask[unit] = 1'b1;
              beat.values.push_back(beat.ht_lane[lane].unit[unit]);
              made++;
            end
          end
        end
      end
      foreach (beat.values[place]) expected[slot].push_back(beat.values[place]);
      beat_queue[slot].push_back(beat);
    end
  endfunction

  task automatic open_job(int slot, bit sort, int units_max);
    slot_state[slot]        = '0;
    slot_state[slot].active = 1'b1;
    slot_state[slot].epoch  = slot_state[slot].epoch + 1'b1;
    slot_job[slot]          = '0;
    slot_job[slot].plan.op  = sort ? OP_SORT : OP_JOIN;
    slot_job[slot].out_addr = next_region + addr_t'(BEAT_BYTES * $urandom_range(63));
    slot_job[slot].out_size = addr_t'(8 * units_max + 8 * $urandom_range(64));
    next_region             = next_region + 64'h0010_0000;
    expected[slot].delete();
    in_mux[slot]          = 0;
    last_taken[slot]      = 1'b0;
    flush_done_seen[slot] = 0;
  endtask

  // Flush a slot a few cycles after its last beat has entered the mux, as
  // the sequencer does once its producer is done, then check every unit.
  task automatic flush_and_check(int slot, bit sort);
    int waited;
    int unit_total;
    waited = 0;
    while (!last_taken[slot]) begin
      @(negedge i_clk);
      if (++waited > STALL_LIMIT) $fatal(1, "slot %0d: last beat never taken", slot);
    end
    repeat ($urandom_range(FLUSH_DELAY_MAX)) @(negedge i_clk);
    flush[slot] = 1'b1;
    @(posedge i_clk);
    #1;
    if (in_mux[slot] != 0) begin
      if (sort) hits_sort++;
      else hits_join++;
    end
    @(negedge i_clk);
    flush[slot] = 1'b0;
    flushes++;

    waited = 0;
    while (flush_done_seen[slot] == 0) begin
      @(negedge i_clk);
      if (++waited > STALL_LIMIT) begin
        $fatal(1, "slot %0d %s: flush not done in %0d cycles", slot, sort ? "sort" : "join",
               STALL_LIMIT);
      end
    end
    unit_total = expected[slot].size();
    if (rows_written[slot] != 64'(sort ? unit_total / UNITS_PER_REC : unit_total)) begin
      $fatal(1, "slot %0d %s: rows written %0d at flush done, %0d sent", slot,
             sort ? "sort" : "join", rows_written[slot],
             sort ? unit_total / UNITS_PER_REC : unit_total);
    end

    waited = 0;
    while (!slot_idle[slot]) begin
      @(negedge i_clk);
      if (++waited > STALL_LIMIT) $fatal(1, "slot %0d: not idle after flush done", slot);
    end
    for (int index = 0; index < unit_total; index++) begin
      addr_t unit_addr;
      unit_addr = slot_job[slot].out_addr + addr_t'(8 * index);
      waited    = 0;
      while (!memory.exists(
          unit_addr
      )) begin
        @(negedge i_clk);
        if (++waited > STALL_LIMIT) begin
          $fatal(1, "slot %0d %s: unit %0d of %0d not written", slot, sort ? "sort" : "join",
                 index, unit_total);
        end
      end
      if (memory[unit_addr] != expected[slot][index]) begin
        $fatal(1, "slot %0d: unit %0d is %h, %h sent", slot, index, memory[unit_addr],
               expected[slot][index]);
      end
      memory.delete(unit_addr);
    end
    units_checked += unit_total;
  endtask

  // A write of the slot still waiting for its response, as the engine's job
  // end waits for every response before the clear
  function automatic bit writes_open(int slot);
    foreach (bursts[index]) if (int'(bursts[index].user[EPOCH_W+:SLOT_W]) == slot) return 1'b1;
    foreach (b_user[index]) if (int'(b_user[index][EPOCH_W+:SLOT_W]) == slot) return 1'b1;
    return 1'b0;
  endfunction

  task automatic close_job(int slot);
    slot_state[slot].active = 1'b0;
    @(negedge i_clk);
    while (writes_open(slot)) @(negedge i_clk);
    if (!slot_idle[slot]) $fatal(1, "slot %0d not idle before clear", slot);
    slot_clear[slot] = 1'b1;
    @(negedge i_clk);
    slot_clear[slot] = 1'b0;
    @(negedge i_clk);
  endtask

  // One round: a short stream of one kind ends while a longer stream of the
  // other kind, in another slot, keeps its source busy. The short stream's
  // last beat can then wait in its mux buffer while the other source's beats
  // go first, and its flush must still close the burst behind it.
  task automatic run_round(int round);
    int short_slot;
    int long_slot;
    bit short_sort;
    int short_beats;
    int long_beats;
    short_slot  = $urandom_range(SLOTS - 1);
    long_slot   = (short_slot + $urandom_range(SLOTS - 1, 1)) % SLOTS;
    short_sort  = (short_kind == "any") ? 1'($urandom_range(1)) : (short_kind == "sort");
    short_beats = $urandom_range(12, 1);
    long_beats  = short_beats + $urandom_range(40, 12);
    join_rows   = rows_e'($urandom_range(ROWS_RANDOM));
    open_job(short_slot, short_sort, short_beats * HT_ROWS_MAX);
    open_job(long_slot, !short_sort, long_beats * HT_ROWS_MAX);

    // the long stream starts first, so both sources are loaded
    make_beats(round, long_slot, !short_sort, long_beats);
    repeat ($urandom_range(4)) @(negedge i_clk);
    make_beats(round, short_slot, short_sort, short_beats);

    flush_and_check(short_slot, short_sort);
    flush_and_check(long_slot, !short_sort);
    close_job(short_slot);
    close_job(long_slot);
    if (memory.size() != 0) $fatal(1, "%0d units written outside the jobs", memory.size());
  endtask

  // ===========================================================================
  // Test flow
  // ===========================================================================

  initial begin
    o_done = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot] = '0;
      slot_state[slot].epoch = epoch_t'($urandom);
      slot_job[slot] = '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      ht_lane[lane] = '0;
      rec[lane]     = '0;
    end

    @(posedge i_start);
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("short_kind=%s", short_kind));
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    @(negedge i_clk);

    for (int round = 0; round < rounds; round++) run_round(round);

    $display("mux_flush: %0d rounds, %0d flushes, %0d units checked", rounds, flushes,
             units_checked);
    $display("mux_flush: flush sent with a beat of its slot in the mux: %0d sorts, %0d joins",
             hits_sort, hits_join);
    if (error_seen) $fatal(1, "output overflow raised");
    // The case under test must be reached often in both directions.
    if ((short_kind != "join" && hits_sort < rounds / 40) ||
        (short_kind != "sort" && hits_join < rounds / 40)) begin
      $fatal(1, "flush met a beat in the mux too rarely: %0d sorts, %0d joins", hits_sort,
             hits_join);
    end
    o_done = 1'b1;
  end

endmodule
