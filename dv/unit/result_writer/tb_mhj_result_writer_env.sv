// =============================================================================
// tb_mhj_result_writer_env.sv : result writer stimulus, memory model, checks
// =============================================================================

module tb_mhj_result_writer_env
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
  localparam int MAX_BURST_BEATS = MAX_WR_BYTES / BEAT_BYTES;
  localparam int STALL_LIMIT = 20000;

  typedef enum int {
    MODE_NORMAL,
    MODE_OVERFLOW,
    MODE_KILL,
    MODE_WINDOW
  } mode_e;

  typedef struct packed {
    beat_hdr_t             hdr;
    res_lane_t [LANES-1:0] lanes;
  } beat_t;

  typedef struct {
    int    id;
    epoch_t epoch;
    ctx_t  ctx;
    addr_t out_addr;
    addr_t out_size;
    bit    sort;
    mode_e mode;
    addr_t window_end;
  } job_t;

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  string                      test_name;
  int                         jobs_per_slot = 20;
  int                         max_units = 700;
  int                         aw_ready_pct = 70;
  int                         w_ready_pct = 75;
  int                         in_valid_pct = 80;
  int                         unit_pct = 60;
  int                         overflow_pct = 20;
  int                         kill_pct = 20;
  int                         window_pct = 10;
  bit                         held_test = 1'b0;
  bit                         room_test = 1'b0;
  bit                         slots_test = 1'b0;
  bit                         shared_test = 1'b0;
  bit                         sort_jobs = 1'b0;
  bit                         resets = 1'b0;
  bit                         throughput = 1'b0;
  int                         req_to_data = 0;
  int                         active_slots = SLOTS;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                       rst_n = 1'b0;
  logic                       res_valid = 1'b0;
  logic                       res_ready;
  beat_t                      res_beat = '0;
  res_lane_t                  res_lane             [LANES];
  slot_job_t                  slot_job             [SLOTS];
  slot_state_t                slot_state           [SLOTS];
  logic        [   SLOTS-1:0] slot_clear = '0;
  logic        [   SLOTS-1:0] slot_idle;
  logic        [   SLOTS-1:0] flush = '0;
  logic        [   SLOTS-1:0] flush_done;
  logic        [        63:0] rows_written         [SLOTS];
  logic        [   SLOTS-1:0] slot_room;
  logic                       wr_req_valid;
  logic                       wr_req_ready = 1'b0;
  mem_req_t                   wr_req;
  logic                       wr_data_valid;
  logic                       wr_data_ready = 1'b0;
  logic        [  AXI_DW-1:0] wr_data;
  logic        [AXI_DW/8-1:0] wr_strb;
  logic                       wr_resp_valid = 1'b0;
  logic                       wr_resp_err = 1'b0;
  logic        [        15:0] wr_resp_user = '0;
  logic                       wr_check_valid = 1'b0;
  logic                       wr_check_pass = 1'b0;
  logic        [        15:0] wr_check_user = '0;
  err_evt_t                   err;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) res_lane[lane] = res_beat.lanes[lane];
  end

  mhj_result_writer #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_res_valid    (res_valid),
      .o_res_ready    (res_ready),
      .i_res_hdr      (res_beat.hdr),
      .i_res_lane     (res_lane),
      .i_slot_job     (slot_job),
      .i_slot_state   (slot_state),
      .i_slot_clear   (slot_clear),
      .o_slot_idle    (slot_idle),
      .i_flush        (flush),
      .i_res_idle     ('1),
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
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_err  (wr_resp_err),
      .i_wr_resp_user (wr_resp_user),
      .i_wr_check_valid(wr_check_valid),
      .i_wr_check_pass(wr_check_pass),
      .i_wr_check_user(wr_check_user),
      .o_err          (err)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================

  int           cycle = 0;
  int           reset_gen = 0;
  int           next_job_id = 1;
  addr_t        next_region = 64'h0000_0012_3400_0000;

  job_t         jobs                                  [int];
  int           job_of_tag                            [ SLOTS] [int];
  int           current_job                           [ SLOTS];
  bit           job_live                              [ SLOTS];
  beat_t        beat_queue                            [ SLOTS] [$];
  bit           beat_held;

  // units accepted per job as a multiset, units written per job, memory by unit address
  int           expected                              [int]    [logic [63:0]];
  int           accepted_units                        [int];
  int           written_units                         [int];
  logic  [63:0] memory                                [addr_t];
  int           memory_writes                         [addr_t];
  int           errors_seen                           [int];
  int           kill_cycle                            [int];
  bit           req_waiting = 1'b0;
  bit           req_taken = 1'b0;
  int           flush_done_seen                       [ SLOTS];

  // The port model takes the writer's requests as the interface
  // specification, section 14.2, states, with a port floor of one request a
  // slot. A request is held from the take until its response is passed on or
  // discarded. A refused burst is drained and answered with an error.
  // shared_free is the part of the port's shared IDs that other clients leave
  // free.
  localparam int CLIENT_CAP = mhj_mem_port_pkg::wr_credit(BUILD, mhj_pkg::WR_RESULT);
  localparam int PORT_FLOOR = SLOTS;
  localparam int W_WAIT_LIMIT = 4;
  int shared_free = CLIENT_CAP - PORT_FLOOR;

  // write bursts taken by the port model, waiting for their W beats
  typedef struct {
    addr_t       addr;
    int          beats_left;
    int          job;
    int          data_at;
    bit          write;
    logic [15:0] user;
    bit          in_floor;
    bit          above;
  } burst_t;

  typedef struct {
    int          due;
    bit          pass;
    logic [15:0] user;
    int          job;
  } check_t;

  typedef struct {
    int          due;
    logic [15:0] user;
    int          job;
    bit          err;
    bit          in_floor;
    bit          above;
  } resp_t;

  burst_t bursts         [$];
  check_t checks         [$];
  resp_t  resps          [$];
  int     client_held = 0;
  int     floor_held = 0;
  int     shared_held = 0;
  // floor requests held by job tag, as {slot, epoch}
  int     tag_floor_held [int];
  int     above_waits = 0;
  int     w_wait = 0;
  mem_req_t waiting_req;
  int     responses_owed [int];
  int     refusals       [int];
  bit     hold_resp      [SLOTS];

  // throughput measurement
  int            w_beats = 0;
  int            w_first = -1;
  int            w_last = -1;

  function automatic int random_pct(int pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  // ===========================================================================
  // Port model and per-cycle checks, sampled at the rising edge
  // ===========================================================================

  always @(posedge i_clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      req_waiting = 1'b0;
      req_taken   = 1'b0;
      if (res_ready) $fatal(1, "result ready during reset");
      if (wr_req_valid || wr_data_valid) $fatal(1, "write valid during reset");
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (flush_done[slot]) flush_done_seen[slot]++;

        // a slot holding data that has not reached memory is never idle
        if (job_live[slot] && jobs[current_job[slot]].mode inside {MODE_NORMAL, MODE_OVERFLOW}) begin
          int job;
          int owed;
          job  = current_job[slot];
          owed = accepted_units[job];
          if (owed > int'(jobs[job].out_size >> 3)) owed = int'(jobs[job].out_size >> 3);
          if (owed > written_units[job] && slot_idle[slot]) begin
            $fatal(1, "slot %0d idle with %0d units not written", slot,
                   owed - written_units[job]);
          end
        end
      end

      // W follows every burst taken within a few cycles, ahead of the port's
      // first data pull
      if (bursts.size() != 0 && !wr_data_valid) w_wait++;
      else w_wait = 0;
      if (w_wait > W_WAIT_LIMIT) begin
        $fatal(1, "cycle %0d: W valid low for %0d cycles with %0d bursts taken", cycle, w_wait,
               bursts.size());
      end

      if (wr_data_valid && wr_data_ready) begin
        int job;
        if (bursts.size() == 0) $fatal(1, "W beat with no burst taken");
        job = bursts[0].job;
        for (int place = 0; place < BEAT_UNITS; place++) begin
          logic  [7:0] strobe;
          addr_t       unit_addr;
          strobe    = wr_strb[place*8+:8];
          unit_addr = bursts[0].addr + addr_t'(8 * place);
          if (strobe != 8'h00 && strobe != 8'hFF) $fatal(1, "strobe splits a unit: %h", strobe);
          if (strobe == 8'hFF && bursts[0].write) begin
            if (unit_addr < jobs[job].out_addr ||
                unit_addr + 8 > jobs[job].out_addr + jobs[job].out_size) begin
              $fatal(1, "job %0d: write at %h outside [%h, +%0d)", job, unit_addr,
                     jobs[job].out_addr, jobs[job].out_size);
            end
            if (memory_writes.exists(unit_addr)) $fatal(1, "unit at %h written twice", unit_addr);
            memory[unit_addr]        = wr_data[place*64+:64];
            memory_writes[unit_addr] = 1;
            written_units[job]++;
          end
        end
        bursts[0].addr = bursts[0].addr + addr_t'(BEAT_BYTES);
        bursts[0].beats_left--;
        if (bursts[0].beats_left == 0) begin
          resps.push_back('{due: cycle + $urandom_range(2, 60), user: bursts[0].user, job: job,
                            err: !bursts[0].write || random_pct(5) != 0,
                            in_floor: bursts[0].in_floor, above: bursts[0].above});
          void'(bursts.pop_front());
        end
        w_beats++;
        if (w_first < 0) w_first = cycle;
        w_last = cycle;
      end

      if (wr_req_valid && wr_req_ready) begin
        int slot;
        int job;
        slot = int'(wr_req.tag.slot);
        if (slot >= SLOTS || !job_of_tag[slot].exists(int'(wr_req.tag.epoch))) begin
          $fatal(1, "request with unknown tag %0d/%0d", slot, wr_req.tag.epoch);
        end
        job = job_of_tag[slot][int'(wr_req.tag.epoch)];
        if (wr_req.addr % addr_t'(BEAT_BYTES) != 0)
          $fatal(1, "request address %h not aligned", wr_req.addr);
        if (int'(wr_req.len) + 1 > MAX_BURST_BEATS)
          $fatal(1, "request of %0d beats", wr_req.len + 1);
        if ((wr_req.addr >> 12) != ((wr_req.addr + addr_t'((int'(wr_req.len) + 1) * BEAT_BYTES) - 1) >> 12)) begin
          $fatal(1, "request at %h len %0d crosses 4 KiB", wr_req.addr, wr_req.len);
        end
        if (wr_req.ctx != jobs[job].ctx || wr_req.host || wr_req.scratch) begin
          $fatal(1, "request context or flags wrong");
        end
        begin
          bit pass;
          int due;
          bit in_floor;
          in_floor = !wr_req.above_floor && floor_held < PORT_FLOOR;
          if (!in_floor && shared_held >= CLIENT_CAP - PORT_FLOOR) begin
            $fatal(1, "port model took a request above the shared limit");
          end
          if (wr_req.above_floor != wr_req.user[EPOCH_W+SLOT_W]) begin
            $fatal(1, "above_floor and the user field's floor bit differ");
          end
          if (in_floor) floor_held++;
          else shared_held++;
          if (!wr_req.above_floor) begin
            int tag;
            tag = int'(wr_req.user[EPOCH_W+SLOT_W-1:0]);
            if (!tag_floor_held.exists(tag)) tag_floor_held[tag] = 0;
            tag_floor_held[tag]++;
            if (tag_floor_held[tag] > 1) $fatal(1, "slot %0d holds two floor requests", slot);
          end
          pass = !(jobs[job].mode == MODE_WINDOW &&
                   wr_req.addr + addr_t'((int'(wr_req.len) + 1) * BEAT_BYTES) > jobs[job].window_end);
          due = cycle + $urandom_range(1, 3);
          if (checks.size() != 0 && checks[$].due > due) due = checks[$].due;
          checks.push_back('{due: due, pass: pass, user: wr_req.user, job: job});
          bursts.push_back('{addr: wr_req.addr, beats_left: int'(wr_req.len) + 1, job: job,
                             data_at: cycle + req_to_data, write: pass, user: wr_req.user,
                             in_floor: in_floor, above: wr_req.above_floor});
          client_held++;
          responses_owed[job]++;
          if (client_held > CLIENT_CAP) $fatal(1, "port model above the client cap");
        end
      end

      // After a kill, requests already queued may still follow one another,
      // but none may start on an idle request port.
      if (wr_req_valid && !req_waiting && !req_taken) begin
        int slot;
        int job;
        slot = int'(wr_req.tag.slot);
        job  = job_of_tag[slot][int'(wr_req.tag.epoch)];
        if (kill_cycle.exists(job) && cycle - kill_cycle[job] > 3) begin
          $fatal(1, "job %0d: request raised %0d cycles after kill", job, cycle - kill_cycle[job]);
        end
      end
      // A request below the floor stays on the port until it is taken, and
      // only one above the floor may be withdrawn.
      if (req_waiting && !waiting_req.above_floor && (!wr_req_valid || wr_req != waiting_req)) begin
        $fatal(1, "cycle %0d: a floor request was withdrawn or changed while it waited", cycle);
      end
      if (wr_req_valid && !wr_req_ready && wr_req.above_floor) above_waits++;
      req_waiting = wr_req_valid && !wr_req_ready;
      req_taken   = wr_req_valid && wr_req_ready;
      waiting_req = wr_req;

      if (res_valid && res_ready) begin
        int slot;
        slot = int'(res_beat.hdr.tag.slot);
        if (slot < SLOTS && job_live[slot] &&
            jobs[current_job[slot]].epoch == res_beat.hdr.tag.epoch &&
            beat_live(
                slot_state[slot], res_beat.hdr.tag.epoch
            )) begin
          for (int lane = 0; lane < LANES; lane++) begin
            for (int unit = 0; unit < OUT_UNITS; unit++) begin
              if (res_beat.lanes[lane].mask[unit]) begin
                expected[current_job[slot]][res_beat.lanes[lane].unit[unit]]++;
                accepted_units[current_job[slot]]++;
              end
            end
          end
        end
      end

      if (err.valid) begin
        int slot;
        int job;
        slot = int'(err.tag.slot);
        if (slot >= SLOTS || !job_live[slot]) $fatal(1, "error for idle slot %0d", slot);
        job = current_job[slot];
        if (err.status != ST_OUT_OVERFLOW || err.tag.epoch != jobs[job].epoch) begin
          $fatal(1, "unexpected error %0d tag %0d/%0d", err.status, slot, err.tag.epoch);
        end
        if (accepted_units[job] * 8 <= int'(jobs[job].out_size)) begin
          $fatal(1, "job %0d: overflow with %0d units in %0d bytes", job, accepted_units[job],
                 jobs[job].out_size);
        end
        // every unit that fits is in memory before the error is raised
        if (written_units[job] != int'(jobs[job].out_size >> 3)) begin
          $fatal(1, "job %0d: overflow raised with %0d of %0d units written", job,
                 written_units[job], jobs[job].out_size >> 3);
        end
        errors_seen[job]++;
      end

    end
  end

  // ===========================================================================
  // Drivers, on the falling edge
  // ===========================================================================

  function automatic bit tag_live(logic [15:0] user);
    int     slot;
    epoch_t epoch;
    slot  = int'(user[EPOCH_W+:SLOT_W]);
    epoch = user[EPOCH_W-1:0];
    return slot < SLOTS && beat_live(slot_state[slot], epoch);
  endfunction

  always @(negedge i_clk) begin
    wr_req_ready  = rst_n &&
        ((!wr_req.above_floor && floor_held < PORT_FLOOR) ||
         (shared_held < CLIENT_CAP - PORT_FLOOR && shared_held < shared_free)) &&
        (throughput || random_pct(aw_ready_pct) != 0);
    // A burst's data is pulled req_to_data cycles after its request at the
    // earliest, as the memory port's firewall and ID stages delay it.
    wr_data_ready = rst_n && bursts.size() != 0 && cycle >= bursts[0].data_at &&
        (throughput || random_pct(w_ready_pct) != 0);

    // window check results, in request order
    wr_check_valid = 1'b0;
    if (rst_n && checks.size() != 0 && checks[0].due <= cycle) begin
      wr_check_valid = 1'b1;
      wr_check_pass  = checks[0].pass;
      wr_check_user  = checks[0].user;
      if (!checks[0].pass) refusals[checks[0].job]++;
      void'(checks.pop_front());
    end

    // A response of a live job is passed on unless its slot's responses are
    // held, and one of a dead job is discarded.
    wr_resp_valid = 1'b0;
    if (rst_n) begin
      for (int index = 0; index < resps.size(); index++) begin
        int slot;
        bit live;
        slot = int'(resps[index].user[EPOCH_W+:SLOT_W]);
        live = tag_live(resps[index].user);
        if (resps[index].due <= cycle && !(live && hold_resp[slot])) begin
          wr_resp_valid = live;
          wr_resp_err   = resps[index].err;
          wr_resp_user  = resps[index].user;
          responses_owed[resps[index].job]--;
          client_held--;
          if (resps[index].in_floor) floor_held--;
          else shared_held--;
          if (!resps[index].above) tag_floor_held[int'(resps[index].user[EPOCH_W+SLOT_W-1:0])]--;
          resps.delete(index);
          break;
        end
      end
    end
  end

  // The held beat is kept until taken, even when its job dies meanwhile.
  logic res_ready_at_edge = 1'b0;

  always @(posedge i_clk) res_ready_at_edge <= res_valid && res_ready;

  always @(negedge i_clk) begin
    if (!rst_n) begin
      res_valid = 1'b0;
      beat_held = 1'b0;
    end else begin
      if (beat_held && res_ready_at_edge) beat_held = 1'b0;
      if (!beat_held) begin
        automatic int choices[$];
        res_valid = 1'b0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (room_test && slot_room[slot]) room_slack[slot] = ROOM_UNITS;
          if (beat_queue[slot].size() != 0 &&
              (!room_test || beat_units(beat_queue[slot][0]) <= room_slack[slot])) begin
            choices.push_back(slot);
          end
        end
        if (choices.size() != 0 && (throughput || random_pct(in_valid_pct) != 0)) begin
          int slot;
          slot      = choices[$urandom_range(choices.size()-1)];
          if (room_test) room_slack[slot] -= beat_units(beat_queue[slot][0]);
          res_beat  = beat_queue[slot].pop_front();
          res_valid = 1'b1;
          beat_held = 1'b1;
        end else if (!throughput && random_pct(3) != 0) begin
          res_beat  = stale_beat();
          res_valid = 1'b1;
          beat_held = 1'b1;
        end
      end
    end
  end

  // With the room test the driver acts as the result producers do: a slot's
  // beats are offered while it has room, and after the room is withdrawn at
  // most the units the interface specification, section 14.2, lets still
  // arrive.
  localparam int ROOM_UNITS = (BUILD == BUILD_SMALL) ? 157 : 361;

  int room_slack[SLOTS];

  function automatic int beat_units(beat_t beat);
    int units;
    units = 0;
    for (int lane = 0; lane < LANES; lane++) units += $countones(beat.lanes[lane].mask);
    return units;
  endfunction

  // A beat whose tag is dead must be dropped without a trace.
  function automatic beat_t stale_beat();
    beat_t beat;
    int    slot;
    beat               = '0;
    slot               = $urandom_range(SLOTS - 1);
    beat.hdr.tag.slot  = slot_t'(slot);
    beat.hdr.tag.epoch = slot_state[slot].epoch - epoch_t'($urandom_range(1, 3));
    beat.hdr.kind      = KIND_PROBE;
    for (int lane = 0; lane < LANES; lane++) begin
      beat.lanes[lane].mask = 4'($urandom);
      for (int unit = 0; unit < OUT_UNITS; unit++) begin
        beat.lanes[lane].unit[unit] = {32'hDEAD_0000 | 32'($urandom_range(65535)), 32'($urandom)};
      end
    end
    return beat;
  endfunction

  // ===========================================================================
  // Job stimulus
  // ===========================================================================

  function automatic void make_beats(int slot, job_t job, int unit_total);
    int made;
    int seq;
    logic [63:0] previous;
    made     = 0;
    seq      = 0;
    previous = '0;
    while (made < unit_total) begin
      beat_t beat;
      beat               = '0;
      beat.hdr.tag.slot  = slot_t'(slot);
      beat.hdr.tag.epoch = job.epoch;
      beat.hdr.kind      = job.sort ? KIND_MERGE : KIND_PROBE;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int unit = 0; unit < OUT_UNITS; unit++) begin
          bit take;
          if (job.sort)
            take = (unit % 2 == 1) ? beat.lanes[lane].mask[unit-1] :
                               (made < unit_total && random_pct(
                unit_pct
            ) != 0);
          else take = made < unit_total && (throughput || random_pct(unit_pct) != 0);
          if (take) begin
            logic [63:0] value;
            value = {16'(job.id), 16'(seq), 32'($urandom)};
            if (!job.sort && random_pct(3) != 0) value = previous;
            if (job.sort) value = {16'(job.id), 8'(unit % 2), 8'(0), 32'(seq)};
            beat.lanes[lane].mask[unit] = 1'b1;
            beat.lanes[lane].unit[unit] = value;
            previous = value;
            made++;
            if (!job.sort || unit % 2 == 1) seq++;
          end
        end
      end
      if (beat.lanes != '0 || random_pct(10) != 0) beat_queue[slot].push_back(beat);
    end
  endfunction

  task automatic wait_cycle(int gen, output bit aborted);
    @(negedge i_clk);
    aborted = (gen != reset_gen);
  endtask

  task automatic check_job(int job, int rows_units);
    int found[logic [63:0]];
    for (int index = 0; index < rows_units; index++) begin
      addr_t unit_addr;
      unit_addr = jobs[job].out_addr + addr_t'(8 * index);
      if (!memory_writes.exists(unit_addr)) begin
        $fatal(1, "job %0d: unit %0d of %0d missing", job, index, rows_units);
      end
      found[memory[unit_addr]]++;
    end
    if (written_units[job] != rows_units) begin
      $fatal(1, "job %0d: %0d units written, %0d expected", job, written_units[job],
             rows_units);
    end
    foreach (found[value]) begin
      if (!expected[job].exists(value) || expected[job][value] < found[value]) begin
        $fatal(1, "job %0d: unit %h written %0d times, sent %0d", job, value, found[value],
               expected[job].exists(value) ? expected[job][value] : 0);
      end
    end

    // sort records stay whole, low unit first
    if (jobs[job].sort) begin
      for (int index = 0; index + 1 < rows_units; index += 2) begin
        logic [63:0] low;
        logic [63:0] high;
        low  = memory[jobs[job].out_addr+addr_t'(8*index)];
        high = memory[jobs[job].out_addr+addr_t'(8*index+8)];
        if (low[47:40] != 8'd0 || high[47:40] != 8'd1 || low[31:0] != high[31:0]) begin
          $fatal(1, "job %0d: record %0d split (%h %h)", job, index / 2, low, high);
        end
      end
    end
  endtask

  task automatic run_slot(int slot, int gen);
    bit aborted;
    for (int round = 0; round < jobs_per_slot; round++) begin
      job_t job;
      int   unit_total;
      int   cap_units;
      int   expect_rows;
      int   waited;

      // job setup
      job.id    = next_job_id++;
      job.epoch = slot_state[slot].epoch + 1'b1;
      job.ctx   = ctx_t'($urandom);
      job.sort  = sort_jobs && random_pct(50) != 0;
      job.mode  = MODE_NORMAL;
      if (!throughput) begin
        if (random_pct(overflow_pct) != 0) job.mode = MODE_OVERFLOW;
        else if (random_pct(kill_pct) != 0) job.mode = MODE_KILL;
        else if (random_pct(window_pct) != 0) job.mode = MODE_WINDOW;
      end
      unit_total = throughput ? max_units : $urandom_range(max_units);
      if (job.sort) unit_total = unit_total & ~1;
      if (job.mode == MODE_OVERFLOW) begin
        if (unit_total < 2) unit_total = 2;
        job.out_size = addr_t'($urandom_range(unit_total * 8 - 1));
      end else begin
        job.out_size = addr_t'(unit_total * 8 + int'($urandom_range(200)));
      end
      job.out_addr                      = next_region + addr_t'(BEAT_BYTES * $urandom_range(127));
      job.window_end                    = '1;
      if (job.mode == MODE_WINDOW) begin
        // the window ends at a 4 KiB boundary inside the job's output
        int beats_before;
        if (unit_total < 4 * BEAT_UNITS) unit_total = 4 * BEAT_UNITS;
        job.out_size   = addr_t'(unit_total * 8 + int'($urandom_range(200)));
        beats_before   = $urandom_range(1, (unit_total * 8 / BEAT_BYTES - 1) < 127 ?
                                        (unit_total * 8 / BEAT_BYTES - 1) : 127);
        job.window_end = next_region + 64'h2000;
        job.out_addr   = job.window_end - addr_t'(BEAT_BYTES * beats_before);
        next_region    = next_region + 64'h2000;
      end
      next_region                       = next_region + ((job.out_size + 64'h3FFF) & ~64'hFFF);

      jobs[job.id]                      = job;
      job_of_tag[slot][int'(job.epoch)] = job.id;
      expected[job.id]                  = '{default: 0};
      accepted_units[job.id]            = 0;
      written_units[job.id]             = 0;
      errors_seen[job.id]               = 0;
      responses_owed[job.id]            = 0;
      refusals[job.id]                  = 0;
      flush_done_seen[slot]             = 0;
      cap_units                         = int'(job.out_size >> 3);

      slot_job[slot].ctx                = job.ctx;
      slot_job[slot].plan               = '0;
      slot_job[slot].plan.op            = job.sort ? OP_SORT : OP_JOIN;
      slot_job[slot].out_addr           = job.out_addr;
      slot_job[slot].out_size           = job.out_size;
      slot_state[slot]                  = '0;
      slot_state[slot].active           = 1'b1;
      slot_state[slot].epoch            = job.epoch;
      current_job[slot]                 = job.id;
      job_live[slot]                    = 1'b1;
      make_beats(slot, job, unit_total);

      if (job.mode == MODE_KILL) begin
        // kill in mid-stream, then wait for the slot to empty
        repeat ($urandom_range(
            unit_total / 2 + 1
        )) begin
          wait_cycle(gen, aborted);
          if (aborted) return;
        end
        slot_state[slot].kill       = 1'b1;
        slot_state[slot].kill_epoch = job.epoch;
        kill_cycle[job.id]          = cycle;
        beat_queue[slot].delete();
        waited = 0;
        while (!slot_idle[slot] || bursts.size() != 0 || beat_held) begin
          wait_cycle(gen, aborted);
          if (aborted) return;
          if (++waited > STALL_LIMIT) $fatal(1, "slot %0d not idle after kill", slot);
        end
        expect_rows = int'(rows_written[slot]);
        check_job(job.id, job.sort ? 2 * expect_rows : expect_rows);
      end else begin
        // stream, then flush, or stop at the overflow error
        waited = 0;
        while ((beat_queue[slot].size() != 0 || beat_held) && errors_seen[job.id] == 0 &&
               refusals[job.id] == 0) begin
          wait_cycle(gen, aborted);
          if (aborted) return;
          if (++waited > STALL_LIMIT) $fatal(1, "slot %0d stream stalled", slot);
        end
        if (errors_seen[job.id] == 0 && refusals[job.id] == 0) begin
          repeat ($urandom_range(
              20
          )) begin
            wait_cycle(gen, aborted);
            if (aborted) return;
          end
          flush[slot] = 1'b1;
          wait_cycle(gen, aborted);
          if (aborted) return;
          flush[slot] = 1'b0;
          waited = 0;
          while (flush_done_seen[slot] == 0 && errors_seen[job.id] == 0 &&
                 refusals[job.id] == 0) begin
            wait_cycle(gen, aborted);
            if (aborted) return;
            if (++waited > STALL_LIMIT) $fatal(1, "slot %0d flush not done", slot);
          end
        end

        if (job.mode == MODE_WINDOW) begin
          // the scheduler kills the job on the window error
          waited = 0;
          while (refusals[job.id] == 0) begin
            wait_cycle(gen, aborted);
            if (aborted) return;
            if (++waited > STALL_LIMIT) $fatal(1, "job %0d: no request refused", job.id);
          end
          repeat ($urandom_range(1, 6)) begin
            wait_cycle(gen, aborted);
            if (aborted) return;
          end
          slot_state[slot].kill       = 1'b1;
          slot_state[slot].kill_epoch = job.epoch;
          kill_cycle[job.id]          = cycle;
          beat_queue[slot].delete();
          waited = 0;
          while (!slot_idle[slot] || bursts.size() != 0 || beat_held ||
                 responses_owed[job.id] != 0) begin
            wait_cycle(gen, aborted);
            if (aborted) return;
            if (++waited > STALL_LIMIT) $fatal(1, "slot %0d not idle after refusal", slot);
          end

          // rows hold exactly the units written, all before the window end
          expect_rows = int'(rows_written[slot]);
          check_job(job.id, job.sort ? 2 * expect_rows : expect_rows);
          if (jobs[job.id].out_addr + addr_t'(8 * written_units[job.id]) > job.window_end) begin
            $fatal(1, "job %0d: %0d units written past the window end", job.id,
                   written_units[job.id]);
          end
        end else if (accepted_units[job.id] > cap_units) begin
          waited = 0;
          while (errors_seen[job.id] == 0) begin
            wait_cycle(gen, aborted);
            if (aborted) return;
            if (++waited > STALL_LIMIT) $fatal(1, "job %0d: no overflow error", job.id);
          end
          expect_rows = job.sort ? cap_units / 2 : cap_units;
          if (rows_written[slot] != 64'(expect_rows)) begin
            $fatal(1, "job %0d: rows written %0d, %0d fit", job.id, rows_written[slot],
                   expect_rows);
          end
          check_job(job.id, cap_units);

          // the scheduler kills the job on the error
          slot_state[slot].kill       = 1'b1;
          slot_state[slot].kill_epoch = job.epoch;
          kill_cycle[job.id]          = cycle;
          beat_queue[slot].delete();
          waited = 0;
          while (!slot_idle[slot] || beat_held) begin
            wait_cycle(gen, aborted);
            if (aborted) return;
            if (++waited > STALL_LIMIT) $fatal(1, "slot %0d not idle after overflow", slot);
          end
        end else begin
          if (!slot_idle[slot]) $fatal(1, "slot %0d not idle at flush done", slot);
          expect_rows = job.sort ? accepted_units[job.id] / 2 : accepted_units[job.id];
          if (rows_written[slot] != 64'(expect_rows)) begin
            $fatal(1, "job %0d: rows written %0d expected %0d", job.id, rows_written[slot],
                   expect_rows);
          end
          check_job(job.id, accepted_units[job.id]);
          foreach (expected[job.id][value]) begin
            int count;
            count = 0;
            for (int index = 0; index < accepted_units[job.id]; index++) begin
              if (memory[job.out_addr+addr_t'(8*index)] == value) count++;
            end
            if (count != expected[job.id][value]) begin
              $fatal(1, "job %0d: unit %h written %0d times, sent %0d", job.id, value, count,
                     expected[job.id][value]);
            end
          end
          if (errors_seen[job.id] != 0) $fatal(1, "job %0d: error without overflow", job.id);
        end

        if (job.mode == MODE_OVERFLOW && accepted_units[job.id] <= cap_units) begin
          $fatal(1, "job %0d: overflow job did not overflow", job.id);
        end
      end

      // The slot is quiet once every response of the job is back. The
      // throughput tests end their jobs without waiting, so the W rate spans
      // no response latency, and the responses that come later are discarded.
      waited = 0;
      while (responses_owed[job.id] != 0 && !throughput) begin
        wait_cycle(gen, aborted);
        if (aborted) return;
        if (++waited > STALL_LIMIT) $fatal(1, "job %0d: write responses not back", job.id);
      end

      // job end and slot clear
      job_live[slot]          = 1'b0;
      slot_state[slot].active = 1'b0;
      repeat ($urandom_range(
          1, 4
      )) begin
        wait_cycle(gen, aborted);
        if (aborted) return;
      end
      if (!slot_idle[slot]) $fatal(1, "slot %0d not idle before clear", slot);
      slot_clear[slot] = 1'b1;
      wait_cycle(gen, aborted);
      if (aborted) return;
      slot_clear[slot] = 1'b0;
      wait_cycle(gen, aborted);
      if (aborted) return;
      if (rows_written[slot] != '0) $fatal(1, "slot %0d rows not cleared", slot);
      jobs_done++;
    end
  endtask

  // ===========================================================================
  // Held responses of one slot
  // ===========================================================================

  function automatic job_t start_job(int slot, int unit_total, addr_t out_addr);
    job_t job;
    job.id                            = next_job_id++;
    job.epoch                         = slot_state[slot].epoch + 1'b1;
    job.ctx                           = ctx_t'($urandom);
    job.sort                          = 1'b0;
    job.mode                          = MODE_NORMAL;
    job.window_end                    = '1;
    job.out_addr                      = out_addr;
    job.out_size                      = addr_t'(unit_total * 8 + 64);
    next_region                       = next_region + ((job.out_size + 64'h3FFF) & ~64'hFFF);

    jobs[job.id]                      = job;
    job_of_tag[slot][int'(job.epoch)] = job.id;
    expected[job.id]                  = '{default: 0};
    accepted_units[job.id]            = 0;
    written_units[job.id]             = 0;
    errors_seen[job.id]               = 0;
    responses_owed[job.id]            = 0;
    refusals[job.id]                  = 0;
    flush_done_seen[slot]             = 0;

    slot_job[slot].ctx                = job.ctx;
    slot_job[slot].plan               = '0;
    slot_job[slot].plan.op            = OP_JOIN;
    slot_job[slot].out_addr           = job.out_addr;
    slot_job[slot].out_size           = job.out_size;
    slot_state[slot]                  = '0;
    slot_state[slot].active           = 1'b1;
    slot_state[slot].epoch            = job.epoch;
    current_job[slot]                 = job.id;
    job_live[slot]                    = 1'b1;
    make_beats(slot, job, unit_total);
    return job;
  endfunction

  task automatic finish_job(int slot, job_t job, int gen, output bit aborted);
    int waited;
    aborted = 1'b0;
    waited  = 0;
    while (beat_queue[slot].size() != 0 || beat_held) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
      if (++waited > STALL_LIMIT) $fatal(1, "slot %0d stream stalled", slot);
    end
    flush[slot] = 1'b1;
    wait_cycle(gen, aborted);
    if (aborted) return;
    flush[slot] = 1'b0;
    waited = 0;
    while (flush_done_seen[slot] == 0 || responses_owed[job.id] != 0) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
      if (++waited > STALL_LIMIT) begin
        $fatal(1, "slot %0d: job %0d not done, %0d of %0d units written, %0d responses owed",
               slot, job.id, written_units[job.id], accepted_units[job.id],
               responses_owed[job.id]);
      end
    end
    if (rows_written[slot] != 64'(accepted_units[job.id])) begin
      $fatal(1, "job %0d: rows written %0d expected %0d", job.id, rows_written[slot],
             accepted_units[job.id]);
    end
    check_job(job.id, accepted_units[job.id]);

    job_live[slot]          = 1'b0;
    slot_state[slot].active = 1'b0;
    wait_cycle(gen, aborted);
    if (aborted) return;
    if (!slot_idle[slot]) $fatal(1, "slot %0d not idle before clear", slot);
    slot_clear[slot] = 1'b1;
    wait_cycle(gen, aborted);
    if (aborted) return;
    slot_clear[slot] = 1'b0;
    jobs_done++;
  endtask

  // Slot 0 sends one 1 KiB burst more than the writer's cap at the port and
  // its responses are held. Slot 1's job must still be written in full.
  task automatic run_held(int gen);
    localparam int BURST_UNITS = MAX_WR_BYTES / 8;
    bit   aborted;
    int   waited;
    job_t held_job;
    job_t other_job;

    hold_resp[0] = 1'b1;
    held_job = start_job(0, (CLIENT_CAP + 1) * BURST_UNITS, next_region);
    waited = 0;
    while (beat_queue[0].size() != 0 || beat_held) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
      if (++waited > STALL_LIMIT) $fatal(1, "slot 0 stream stalled");
    end
    repeat (1000) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
    end

    other_job = start_job(1, 1500, next_region + addr_t'(BEAT_BYTES * $urandom_range(127)));
    finish_job(1, other_job, gen, aborted);
    if (aborted) return;
    $display("held: slot 1 done at cycle %0d with %0d of slot 0's %0d units written", cycle,
             written_units[held_job.id], accepted_units[held_job.id]);

    hold_resp[0] = 1'b0;
    finish_job(0, held_job, gen, aborted);
  endtask

  // Slot 0's responses are held while it sends far more than the buffer and
  // its cap hold. Its beats stop when its room is withdrawn, and the job of
  // slot 1 must then be written in full beside it.
  task automatic run_held_room(int gen);
    localparam int BURST_UNITS = MAX_WR_BYTES / 8;
    bit   aborted;
    int   waited;
    int   units_before;
    job_t held_job;
    job_t other_job;

    hold_resp[0] = 1'b1;
    held_job = start_job(0, (CLIENT_CAP + 16) * BURST_UNITS, next_region);
    waited = 0;
    while (slot_room[0] || beat_held ||
           (beat_queue[0].size() != 0 && beat_units(beat_queue[0][0]) <= room_slack[0])) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
      if (++waited > STALL_LIMIT) $fatal(1, "slot 0 kept its room beside held responses");
    end
    repeat (500) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
    end
    if (beat_queue[0].size() == 0) $fatal(1, "slot 0 sent its whole job beside held responses");

    units_before = accepted_units[held_job.id];
    other_job = start_job(1, 1500, next_region + addr_t'(BEAT_BYTES * $urandom_range(127)));
    finish_job(1, other_job, gen, aborted);
    if (aborted) return;
    if (slot_room[0]) $fatal(1, "slot 0 regained its room with its responses held");
    if (accepted_units[held_job.id] != units_before) begin
      $fatal(1, "slot 0 took %0d units without room", accepted_units[held_job.id] - units_before);
    end
    $display("held_room: slot 1 done at cycle %0d, slot 0 stopped at %0d units, %0d written",
             cycle, accepted_units[held_job.id], written_units[held_job.id]);

    hold_resp[0] = 1'b0;
    finish_job(0, held_job, gen, aborted);
  endtask

  // The first half of the slots have their responses held while each sends
  // far more than the client cap. Once their rooms have fallen, every other
  // slot runs two jobs in turn, which must be written in full beside them.
  task automatic run_held_slots(int gen);
    localparam int BURST_UNITS = MAX_WR_BYTES / 8;
    localparam int HELD_SLOTS = SLOTS / 2;
    bit   aborted;
    int   waited;
    bit   busy;
    int   room_beside;
    int   units_before[HELD_SLOTS];
    job_t held_jobs   [HELD_SLOTS];

    for (int slot = 0; slot < HELD_SLOTS; slot++) begin
      hold_resp[slot] = 1'b1;
      held_jobs[slot] = start_job(slot, (CLIENT_CAP + 16) * BURST_UNITS, next_region);
    end

    // held slots until every room has fallen
    waited = 0;
    do begin
      busy = beat_held;
      for (int slot = 0; slot < HELD_SLOTS; slot++) begin
        if (slot_room[slot] || (beat_queue[slot].size() != 0 &&
                                beat_units(beat_queue[slot][0]) <= room_slack[slot])) begin
          busy = 1'b1;
        end
      end
      wait_cycle(gen, aborted);
      if (aborted) return;
      if (++waited > STALL_LIMIT) $fatal(1, "held slots kept their room");
    end while (busy);
    repeat (500) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
    end
    for (int slot = 0; slot < HELD_SLOTS; slot++) begin
      if (beat_queue[slot].size() == 0) begin
        $fatal(1, "slot %0d sent its whole job beside held responses", slot);
      end
      units_before[slot] = accepted_units[held_jobs[slot].id];
    end
    $display("held_slots: %0d requests held, %0d in the floor and %0d shared, at cycle %0d",
             client_held, floor_held, shared_held, cycle);

    // the other slots, two jobs each
    for (int slot = HELD_SLOTS; slot < SLOTS; slot++) begin
      automatic int index = slot;
      fork
        begin
          bit   stopped;
          job_t job;
          stopped = 1'b0;
          for (int round = 0; round < 2 && !stopped; round++) begin
            job = start_job(index, 1500, next_region + addr_t'(BEAT_BYTES * $urandom_range(127)));
            finish_job(index, job, gen, stopped);
          end
        end
      join_none
    end
    // held from their start, the held slots keep to their join share, so the
    // other slots must have room while they hold a request
    waited = 0;
    room_beside = 0;
    while (jobs_done < 2 * (SLOTS - HELD_SLOTS)) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
      if (++waited > 4 * STALL_LIMIT) $fatal(1, "other slots not done beside held slots");
      foreach (tag_floor_held[tag]) begin
        if ((tag >> EPOCH_W) >= HELD_SLOTS && tag_floor_held[tag] > 0 &&
            slot_room[tag>>EPOCH_W]) begin
          room_beside++;
        end
      end
    end
    if (room_beside == 0) begin
      $fatal(1, "the other slots had room beside the held slots only while they held nothing");
    end
    $display("held_slots: the other slots had room with a request held in %0d slot cycles",
             room_beside);

    for (int slot = 0; slot < HELD_SLOTS; slot++) begin
      if (slot_room[slot]) $fatal(1, "slot %0d regained its room with its responses held", slot);
      if (accepted_units[held_jobs[slot].id] != units_before[slot]) begin
        $fatal(1, "slot %0d took %0d units without room", slot,
               accepted_units[held_jobs[slot].id] - units_before[slot]);
      end
      $display("held_slots: slot %0d stopped at %0d units, %0d written", slot,
               accepted_units[held_jobs[slot].id], written_units[held_jobs[slot].id]);
    end
    $display("held_slots: %0d jobs of the other slots done at cycle %0d", jobs_done, cycle);

    for (int slot = 0; slot < HELD_SLOTS; slot++) hold_resp[slot] = 1'b0;
    for (int slot = 0; slot < HELD_SLOTS; slot++) begin
      finish_job(slot, held_jobs[slot], gen, aborted);
      if (aborted) return;
    end
  endtask

  // Other clients hold the port's whole shared part, and slot 0's responses
  // are held while it sends two bursts more than the port floor. Its
  // requests above its floor wait at the port, and slot 1's job must still be
  // written in full through slot 1's floor.
  task automatic run_held_shared(int gen);
    localparam int BURST_UNITS = MAX_WR_BYTES / 8;
    bit   aborted;
    int   waited;
    int   waits_before;
    job_t held_job;
    job_t other_job;

    shared_free  = 0;
    hold_resp[0] = 1'b1;
    held_job = start_job(0, (PORT_FLOOR + 2) * BURST_UNITS, next_region);
    waited = 0;
    while (beat_queue[0].size() != 0 || beat_held) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
      if (++waited > STALL_LIMIT) $fatal(1, "slot 0 stream stalled");
    end
    repeat (500) begin
      wait_cycle(gen, aborted);
      if (aborted) return;
    end
    waits_before = above_waits;

    other_job = start_job(1, 1500, next_region + addr_t'(BEAT_BYTES * $urandom_range(127)));
    finish_job(1, other_job, gen, aborted);
    if (aborted) return;
    if (above_waits == waits_before) $fatal(1, "no request above a floor waited beside slot 1");
    $display("held_shared: slot 1 done at cycle %0d, slot 0 %0d of %0d units written, %0d cycles of requests above the floor waiting",
             cycle, written_units[held_job.id], accepted_units[held_job.id],
             above_waits - waits_before);

    shared_free  = CLIENT_CAP - PORT_FLOOR;
    hold_resp[0] = 1'b0;
    finish_job(0, held_job, gen, aborted);
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  int jobs_done = 0;

  task automatic apply_reset(int cycles);
    @(negedge i_clk);
    rst_n = 1'b0;
    reset_gen++;
    res_valid  = 1'b0;
    flush      = '0;
    slot_clear = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      beat_queue[slot].delete();
      job_live[slot] = 1'b0;
      slot_state[slot].active = 1'b0;
      slot_state[slot].kill = 1'b0;
    end
    bursts.delete();
    checks.delete();
    resps.delete();
    client_held = 0;
    floor_held  = 0;
    shared_held = 0;
    tag_floor_held.delete();
    shared_free = CLIENT_CAP - PORT_FLOOR;
    foreach (hold_resp[slot]) hold_resp[slot] = 1'b0;
    repeat (cycles) @(negedge i_clk);
    rst_n = 1'b1;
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
      job_live[slot] = 1'b0;
    end
    beat_held = 1'b0;

    @(posedge i_start);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("jobs=%d", jobs_per_slot));
    case (test_name)
      "random", "small_random": ;
      "sort", "small_sort":     sort_jobs = 1'b1;
      "overflow": begin
        overflow_pct = 70;
        kill_pct     = 0;
      end
      "kill": begin
        overflow_pct = 0;
        kill_pct     = 70;
      end
      "reset", "small_reset":   resets = 1'b1;
      "throughput", "small_throughput": begin
        throughput    = 1'b1;
        jobs_per_slot = 2;
        max_units     = 4000;
        active_slots  = 1;
      end
      "throughput_port", "small_throughput_port": begin
        throughput    = 1'b1;
        req_to_data   = 7;
        jobs_per_slot = 2;
        max_units     = 4000;
        active_slots  = 1;
      end
      "window", "small_window": begin
        overflow_pct = 10;
        kill_pct     = 10;
        window_pct   = 60;
      end
      "held", "small_held":     held_test = 1'b1;
      "held_room", "small_held_room": begin
        held_test = 1'b1;
        room_test = 1'b1;
      end
      "held_slots": begin
        held_test  = 1'b1;
        room_test  = 1'b1;
        slots_test = 1'b1;
      end
      "held_shared", "small_held_shared": begin
        held_test   = 1'b1;
        shared_test = 1'b1;
      end
      "backpressure": begin
        aw_ready_pct = 15;
        w_ready_pct  = 20;
      end
      default:                  $fatal(1, "unknown test %s", test_name);
    endcase

    apply_reset(4);

    if (resets) begin
      // resets in mid-traffic, then a clean run to the end
      for (int round = 0; round < 3; round++) begin
        int gen;
        gen = reset_gen;
        for (int slot = 0; slot < active_slots; slot++) begin
          automatic int index = slot;
          fork
            run_slot(index, gen);
          join_none
        end
        repeat ($urandom_range(300, 1500)) @(negedge i_clk);
        apply_reset($urandom_range(1, 4));
        if (slot_idle != '1) $fatal(1, "slots not idle after reset: %b", slot_idle);
      end
      jobs_done = 0;
    end

    if (held_test) begin
      int gen;
      gen = reset_gen;
      fork
        if (slots_test) run_held_slots(gen);
        else if (shared_test) run_held_shared(gen);
        else if (room_test) run_held_room(gen);
        else run_held(gen);
      join_none
      while (jobs_done < (slots_test ? 2 * SLOTS - SLOTS / 2 : 2)) @(negedge i_clk);
    end else begin
      int gen;
      gen = reset_gen;
      for (int slot = 0; slot < active_slots; slot++) begin
        automatic int index = slot;
        fork
          run_slot(index, gen);
        join_none
      end
      while (jobs_done < active_slots * jobs_per_slot) @(negedge i_clk);
    end

    if (throughput) begin
      real rate;
      rate = real'(w_beats) / real'(w_last - w_first + 1);
      $display("throughput: %0d W beats in %0d cycles (%0.3f a cycle)", w_beats,
               w_last - w_first + 1, rate);
      if (rate < 0.9) $fatal(1, "W rate %0.3f below 0.9 beats a cycle", rate);
    end
    begin
      int modes[4];
      int units_total;
      int error_total;
      modes       = '{0, 0, 0, 0};
      units_total = 0;
      error_total = 0;
      foreach (jobs[job]) begin
        modes[int'(jobs[job].mode)]++;
        units_total += written_units[job];
        error_total += errors_seen[job];
      end
      $display(
          "%s: %0d jobs checked (%0d normal, %0d overflow, %0d kill, %0d window), %0d units written, %0d overflow errors, %0d cycles",
          test_name, jobs_done, modes[0], modes[1], modes[2], modes[3], units_total, error_total,
          cycle);
      if (units_total == 0) $fatal(1, "nothing was written");
    end
    o_done = 1'b1;
  end

endmodule
