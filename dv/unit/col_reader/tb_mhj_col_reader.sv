// =============================================================================
// tb_mhj_col_reader.sv : unit test of the column reader
// =============================================================================

module tb_mhj_col_reader
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int LANES = num_lanes(BUILD);
  localparam int SLOTS = num_slots(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int STREAMS = 2 * KEY_COLS;
  localparam int USER_STREAM_W = $clog2(SLOTS * STREAMS);
  localparam int COL_READ_BYTES = 1024;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  typedef struct {
    beat_hdr_t   hdr;
    tuple_lane_t lane[LANES];
  } out_beat_t;

  typedef struct {
    mem_req_t req;
    int       ready_cycle;
    int       beats_sent;
  } mem_resp_t;

  // per-slot view of the stream in flight
  typedef struct {
    logic        busy;
    logic        killed;
    col_cmd_t    cmd;
    logic [63:0] next_beat[STREAMS];
    logic [63:0] end_beat[STREAMS];
    logic        stream_on[STREAMS];
    int          dead_requests;
    int          finished_cycle;
  } slot_view_t;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    cycle = 0;
  string test_name;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                     cmd_valid = 1'b0;
  logic                     cmd_ready;
  col_cmd_t                 cmd = '0;
  logic                     done_valid;
  job_tag_t                 done_tag;
  logic                     rd_req_valid;
  logic                     rd_req_ready = 1'b0;
  mem_req_t                 rd_req;
  logic                     rd_valid = 1'b0;
  logic        [AXI_DW-1:0] rd_data = '0;
  logic                     rd_last = 1'b0;
  logic        [      15:0] rd_user = '0;
  logic                     beat_valid;
  logic                     beat_ready = 1'b0;
  beat_hdr_t                beat_hdr;
  tuple_lane_t              beat_lane           [LANES];
  slot_state_t              slot_state          [SLOTS];
  logic        [ SLOTS-1:0] slot_clear = '0;
  logic        [ SLOTS-1:0] slot_idle;
  logic    [NUM_DESTS-1:0][SLOTS-1:0] credit_return = '0;
  hold_t                    hold                [SLOTS];

  mhj_col_reader #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .o_done_valid  (done_valid),
      .o_done_tag    (done_tag),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req      (rd_req),
      .i_rd_valid    (rd_valid),
      .i_rd_data     (rd_data),
      .i_rd_err      (1'b0),
      .i_rd_last     (rd_last),
      .i_rd_user     (rd_user),
      .o_beat_valid  (beat_valid),
      .i_beat_ready  (beat_ready),
      .o_beat_hdr    (beat_hdr),
      .o_beat_lane   (beat_lane),
      .i_credit_return(credit_return),
      .i_slot_state  (slot_state),
      .i_slot_clear  (slot_clear),
      .o_slot_idle   (slot_idle),
      .o_hold        (hold)
  );

  // ===========================================================================
  // Memory contents
  // ===========================================================================

  // Every byte is a hash of its address, so columns, bitmaps and bytes past
  // their ends are all defined without storage.
  logic [63:0] mem_seed = 64'h1234_5678_9ABC_DEF0;

  function automatic logic [7:0] mem_byte(logic [63:0] addr);
    logic [63:0] mixed = addr ^ mem_seed;
    mixed = mixed * 64'h9E37_79B9_7F4A_7C15;
    mixed = mixed ^ (mixed >> 29);
    mixed = mixed * 64'hBF58_476D_1CE4_E5B9;
    mixed = mixed ^ (mixed >> 32);
    return mixed[7:0];
  endfunction

  function automatic logic [AXI_DW-1:0] mem_beat(logic [63:0] addr);
    logic [AXI_DW-1:0] data;
    for (int index = 0; index < BEAT_BYTES; index++) data[8*index+:8] = mem_byte(addr + 64'(index));
    return data;
  endfunction

  // ===========================================================================
  // Reference model of the tuple stream
  // ===========================================================================

  function automatic logic [63:0] column_value(logic [63:0] base, logic [31:0] row, int width);
    logic [63:0] value = '0;
    for (int index = 0; index < width; index++) begin
      value[8*index+:8] = mem_byte(base + 64'(row) * 64'(width) + 64'(index));
    end
    return value;
  endfunction

  function automatic logic row_valid(logic [63:0] bitmap, logic [31:0] row);
    logic [7:0] bits;
    if (bitmap == '0) return 1'b1;
    bits = mem_byte(bitmap + 64'(row >> 3));
    return bits[row[2:0]];
  endfunction

  function automatic out_beat_t model_beat(col_cmd_t command, logic [31:0] first_row);
    out_beat_t beat;
    beat.hdr.tag  = command.tag;
    beat.hdr.kind = command.kind;
    beat.hdr.last = (64'(first_row) + 64'(LANES) >= 64'(command.rows));
    for (int lane = 0; lane < LANES; lane++) begin
      logic [31:0] row = first_row + 32'(lane);
      beat.lane[lane] = '0;
      beat.lane[lane].valid = (64'(row) < 64'(command.rows));
      beat.lane[lane].row = command.row_base + row;
      for (int col = 0; col < int'(command.num_cols); col++) begin
        beat.lane[lane].col[col] =
            column_value(command.cols[col].data_addr, row, 1 << command.width_log2[col]);
        beat.lane[lane].is_null[col] = !row_valid(command.cols[col].valid_addr, row);
      end
    end
    return beat;
  endfunction

  // ===========================================================================
  // Memory model
  // ===========================================================================

  int         latency_min = 50;
  int         latency_max = 400;
  int         req_ready_pct = 90;
  int         resp_gap_pct = 5;
  mem_resp_t  resp_q             [    $];
  slot_view_t view               [SLOTS];
  int         requests = 0;

  function automatic logic [63:0] beat_of(logic [63:0] addr);
    return addr >> $clog2(BEAT_BYTES);
  endfunction

  task automatic check_request(mem_req_t req);
    int          slot = int'(req.user[USER_STREAM_W-1:0]) / STREAMS;
    int          stream = int'(req.user[USER_STREAM_W-1:0]) % STREAMS;
    logic [63:0] first = beat_of(req.addr);
    int          beats = int'(req.len) + 1;
    if (slot >= SLOTS) $fatal(1, "request user %h out of range", req.user);
    if (req.host || req.scratch)
      $fatal(1, "request flags host %b scratch %b", req.host, req.scratch);
    if (req.addr[$clog2(BEAT_BYTES)-1:0] != '0) $fatal(1, "request %h not beat aligned", req.addr);
    if (beats * BEAT_BYTES > COL_READ_BYTES) $fatal(1, "request of %0d beats", beats);
    if ((req.addr >> 12) != ((req.addr + 64'(beats * BEAT_BYTES - 1)) >> 12))
      $fatal(1, "request %h of %0d beats crosses 4 KiB", req.addr, beats);
    if (!beat_live(slot_state[slot], req.tag.epoch)) begin
      // one request already held in the request register may leave after a kill
      view[slot].dead_requests++;
      if (view[slot].dead_requests > 1) $fatal(1, "slot %0d issued after its kill", slot);
      return;
    end
    if (!view[slot].busy || req.tag != view[slot].cmd.tag)
      $fatal(1, "request for slot %0d tag %p with no stream", slot, req.tag);
    if (!view[slot].stream_on[stream])
      $fatal(1, "request for idle stream %0d of slot %0d", stream, slot);
    if (first != view[slot].next_beat[stream])
      $fatal(
          1,
          "slot %0d stream %0d read beat %h, expected %h",
          slot,
          stream,
          first,
          view[slot].next_beat[stream]
      );
    if (first + 64'(beats) > view[slot].end_beat[stream])
      $fatal(1, "slot %0d stream %0d reads past its end", slot, stream);
    view[slot].next_beat[stream] = first + 64'(beats);
  endtask

  always @(negedge clk) begin
    rd_req_ready <= rst_n && ($urandom_range(99) < req_ready_pct);
    rd_valid <= 1'b0;
    rd_last <= 1'b0;
    if (rst_n) begin
      // in-order delivery, dropping beats of dead tags like the memory port
      while (resp_q.size() != 0 && !beat_live(
          slot_state[int'(resp_q[0].req.user[USER_STREAM_W-1:0])/STREAMS], resp_q[0].req.tag.epoch
      ) && resp_q[0].ready_cycle <= cycle) begin
        void'(resp_q.pop_front());
      end
      if (resp_q.size() != 0 && resp_q[0].ready_cycle <= cycle && $urandom_range(
              99
          ) >= resp_gap_pct) begin
        automatic mem_resp_t head = resp_q[0];
        rd_valid <= 1'b1;
        rd_data  <= mem_beat(head.req.addr + 64'(head.beats_sent * BEAT_BYTES));
        rd_user  <= head.req.user;
        rd_last  <= (head.beats_sent == int'(head.req.len));
        head.beats_sent++;
        if (head.beats_sent > int'(head.req.len)) void'(resp_q.pop_front());
        else resp_q[0] = head;
      end
    end
  end

  // ===========================================================================
  // Command driver
  // ===========================================================================

  col_cmd_t cmd_q               [    $];
  logic     cmd_accepted = 1'b0;
  int       done_due            [SLOTS];

  always @(negedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (!cmd_valid || cmd_accepted) begin
      cmd_valid <= 1'b0;
      foreach (cmd_q[index]) begin
        automatic int slot = int'(cmd_q[index].tag.slot);
        if (!view[slot].busy && !slot_state[slot].kill && done_due[slot] == 0) begin
          cmd_valid <= 1'b1;
          cmd <= cmd_q[index];
          cmd.tag.epoch <= slot_state[slot].epoch;
          cmd_q.delete(index);
          break;
        end
      end
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================

  out_beat_t exp_q                 [SLOTS][$];
  int        beats_out = 0;
  int        rows_out = 0;
  int        nulls_out = 0;
  int        streams_done = 0;
  int        kills = 0;
  int        slot_switches = 0;
  int        previous_slot = 0;
  int        first_beat_cycle = -1;
  int        cmd_cycle = 0;
  int        last_beat_cycle = 0;
  int        beat_ready_pct = 90;
  int        dead_beats = 0;
  int        run_length = 0;
  int        longest_run = 0;

  always @(negedge clk) begin
    beat_ready <= ($urandom_range(99) < beat_ready_pct);
  end

  // Kill hold runs against the architecture's bound for the issue stage
  localparam int KILL_HOLD_BOUND = 1;
  int kill_run        [SLOTS];
  int kill_hold_cycles = 0;
  int kill_hold_worst = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) kill_run[slot] = 0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (hold[slot].kill) begin
          kill_run[slot]++;
          kill_hold_cycles++;
          if (kill_run[slot] > kill_hold_worst) kill_hold_worst = kill_run[slot];
          if (kill_run[slot] > KILL_HOLD_BOUND)
            $fatal(1, "kill hold of slot %0d lasted %0d cycles, bound %0d", slot, kill_run[slot],
                   KILL_HOLD_BOUND);
        end else begin
          kill_run[slot] = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Destination queues
  // ===========================================================================

  // Each destination holds the beats it was sent and returns a credit of the
  // beat's slot as one leaves. A beat leaves at the earliest CREDIT_LAG cycles
  // after it left the reader, the normalizer's seven stages, the queue head
  // and the registered return, so the loop is the engine's own. The
  // partitioner and the run generator take their beats in order, and the
  // table takes the oldest beat of a slot it has open.
  localparam int CREDIT_LAG = 9;

  typedef struct {
    int cycle;
    int slot;
  } dest_beat_t;

  dest_beat_t             dest_q    [NUM_DESTS][$];
  int                     dest_pct  [NUM_DESTS] = '{100, 100, 100};
  logic       [SLOTS-1:0] table_open = '1;

  always @(negedge clk) begin
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      credit_return[dest] <= '0;
      if (!rst_n) begin
        dest_q[dest].delete();
      end else if ($urandom_range(99) < dest_pct[dest]) begin
        int pick;
        pick = -1;
        foreach (dest_q[dest][n]) begin
          if (cycle - dest_q[dest][n].cycle < CREDIT_LAG) break;
          if (dest != int'(DEST_TABLE) || table_open[dest_q[dest][n].slot]) begin
            pick = n;
            break;
          end
        end
        if (pick >= 0 && (dest == int'(DEST_TABLE) || pick == 0)) begin
          credit_return[dest][dest_q[dest][pick].slot] <= 1'b1;
          dest_q[dest].delete(pick);
        end
      end
    end
  end

  function automatic int dest_held();
    int held = 0;
    for (int dest = 0; dest < NUM_DESTS; dest++) held += dest_q[dest].size();
    return held;
  endfunction

  function automatic int dest_slot_held(int dest, int slot);
    int held = 0;
    foreach (dest_q[dest][n]) held += int'(dest_q[dest][n].slot == slot);
    return held;
  endfunction

  // A destination's beats of one slot stay within the cap, and those above
  // the floors within the shared part.
  task automatic check_dest_credits(int dest);
    int above = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      int held = dest_slot_held(dest, slot);
      if (held > DEST_CREDITS)
        $fatal(1, "destination %0d holds %0d beats of slot %0d, cap %0d", dest, held, slot,
               DEST_CREDITS);
      if (held > dest_floor(beat_dest_e'(dest))) above += held - dest_floor(beat_dest_e'(dest));
    end
    if (above > dest_shared(beat_dest_e'(dest)))
      $fatal(1, "destination %0d holds %0d beats above the floors, shared part %0d", dest, above,
             dest_shared(beat_dest_e'(dest)));
  endtask

  function automatic string lane_text(tuple_lane_t lane);
    return $sformatf(
        "v %b row %0d null %b col %h %h %h %h",
        lane.valid,
        lane.row,
        lane.is_null,
        lane.col[0],
        lane.col[1],
        lane.col[2],
        lane.col[3]
    );
  endfunction

  task automatic start_stream(col_cmd_t command);
    int slot = int'(command.tag.slot);
    view[slot].busy = 1'b1;
    view[slot].killed = 1'b0;
    view[slot].cmd = command;
    view[slot].dead_requests = 0;
    for (int col = 0; col < KEY_COLS; col++) begin
      int          width = 1 << command.width_log2[col];
      logic [63:0] data_end = command.cols[col].data_addr + 64'(command.rows) * 64'(width);
      logic [63:0] bits_end = command.cols[col].valid_addr + 64'((64'(command.rows) + 7) >> 3);
      logic        on = (col < int'(command.num_cols)) && command.rows != 0;
      view[slot].stream_on[col] = on;
      view[slot].next_beat[col] = beat_of(command.cols[col].data_addr);
      view[slot].end_beat[col] = beat_of(data_end + 64'(BEAT_BYTES - 1));
      view[slot].stream_on[KEY_COLS+col] = on && command.cols[col].valid_addr != '0;
      view[slot].next_beat[KEY_COLS+col] = beat_of(command.cols[col].valid_addr);
      view[slot].end_beat[KEY_COLS+col] = beat_of(bits_end + 64'(BEAT_BYTES - 1));
    end
    for (logic [31:0] row = 0; 64'(row) < 64'(command.rows) || row == 0; row += LANES) begin
      exp_q[slot].push_back(model_beat(command, row));
      if (64'(row) + LANES >= 64'(command.rows)) break;
    end
  endtask

  always @(posedge clk) begin
    cmd_accepted <= cmd_valid && cmd_ready;
    if (!rst_n) begin
      if (cmd_ready) $fatal(1, "command ready in reset");
    end else begin

      // slot idle, against the state before this edge
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (view[slot].busy && !view[slot].killed && slot_idle[slot])
          $fatal(1, "slot %0d idle while streaming", slot);
        if (!view[slot].busy && cycle - view[slot].finished_cycle > 4 && !slot_idle[slot])
          $fatal(1, "slot %0d busy after its stream ended", slot);
        if (done_due[slot] != 0 && cycle > done_due[slot]) $fatal(1, "slot %0d done missing", slot);
      end

      // commands
      if (cmd_valid && cmd_ready) begin
        if (view[int'(cmd.tag.slot)].busy) $fatal(1, "command taken for a busy slot");
        cmd_cycle = cycle;
        start_stream(cmd);
      end

      // memory requests
      if (rd_req_valid && rd_req_ready) begin
        mem_resp_t resp;
        check_request(rd_req);
        resp.req = rd_req;
        resp.ready_cycle = cycle + $urandom_range(latency_min, latency_max);
        resp.beats_sent = 0;
        if (resp_q.size() != 0 && resp_q[$].ready_cycle > resp.ready_cycle)
          resp.ready_cycle = resp_q[$].ready_cycle;
        resp_q.push_back(resp);
        requests++;
      end

      // tuples
      if (beat_valid && beat_ready) begin
        automatic int slot = int'(beat_hdr.tag.slot);
        automatic int dest = int'(beat_dest(beat_hdr.kind));
        dest_q[dest].push_back('{cycle: cycle, slot: slot});
        check_dest_credits(dest);
      end

      // A beat of a killed job still leaves, to return its credit, and is
      // not checked.
      if (beat_valid && beat_ready && slot_state[int'(beat_hdr.tag.slot)].kill &&
          slot_state[int'(beat_hdr.tag.slot)].kill_epoch == beat_hdr.tag.epoch) begin
        if (!view[int'(beat_hdr.tag.slot)].killed || beat_hdr.tag != view[int'(beat_hdr.tag.slot)].cmd.tag)
          $fatal(1, "dead beat of slot %0d not from its killed job", beat_hdr.tag.slot);
        dead_beats++;
      end else if (beat_valid && beat_ready) begin
        automatic int slot = int'(beat_hdr.tag.slot);
        out_beat_t expected;
        if (slot >= SLOTS || exp_q[slot].size() == 0)
          $fatal(1, "unexpected beat for slot %0d", slot);
        expected = exp_q[slot].pop_front();
        if (beat_hdr != expected.hdr)
          $fatal(1, "slot %0d header %p expected %p", slot, beat_hdr, expected.hdr);
        for (int lane = 0; lane < LANES; lane++) begin
          automatic logic bad = beat_lane[lane].valid != expected.lane[lane].valid;
          if (expected.lane[lane].valid) begin
            bad |= beat_lane[lane].row != expected.lane[lane].row;
            for (int col = 0; col < int'(view[slot].cmd.num_cols); col++) begin
              bad |= beat_lane[lane].col[col] != expected.lane[lane].col[col];
              bad |= beat_lane[lane].is_null[col] != expected.lane[lane].is_null[col];
              if (beat_lane[lane].is_null[col]) nulls_out++;
            end
            rows_out++;
          end
          if (bad)
            $fatal(
                1,
                "slot %0d lane %0d: %s expected %s",
                slot,
                lane,
                lane_text(
                    beat_lane[lane]
                ),
                lane_text(
                    expected.lane[lane]
                )
            );
        end
        beats_out++;
        if (slot != previous_slot) slot_switches++;
        previous_slot = slot;
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        run_length = (last_beat_cycle == cycle - 1) ? run_length + 1 : 1;
        if (run_length > longest_run) longest_run = run_length;
        last_beat_cycle = cycle;
        if (beat_hdr.last) begin
          if (exp_q[slot].size() != 0) $fatal(1, "slot %0d last flag early", slot);
          for (int stream = 0; stream < STREAMS; stream++) begin
            if (view[slot].stream_on[stream]
                && view[slot].next_beat[stream] != view[slot].end_beat[stream])
              $fatal(1, "slot %0d stream %0d ended with beats never read", slot, stream);
          end
          if (!view[slot].killed) done_due[slot] = cycle + 3;
          view[slot].busy = 1'b0;
          view[slot].finished_cycle = cycle;
        end
      end

      // stream done
      if (done_valid) begin
        automatic int slot = int'(done_tag.slot);
        if (slot >= SLOTS || done_due[slot] == 0) $fatal(1, "unexpected done for slot %0d", slot);
        if (done_tag != view[slot].cmd.tag)
          $fatal(1, "done tag %p expected %p", done_tag, view[slot].cmd.tag);
        done_due[slot] = 0;
        streams_done++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic logic [63:0] random_addr();
    logic [63:0] page = 64'({$urandom_range(16'hFFFF), $urandom_range(16'hFFFF)}) << 12;
    case ($urandom_range(
        3
    ))
      0: return page - 64'($urandom_range(40));
      1: return page + 64'($urandom_range(4095));
      2: return page + 64'($urandom_range(63) * BEAT_BYTES);
      default: return page + 64'(4096 - 8 * $urandom_range(8));
    endcase
  endfunction

  function automatic int random_rows();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 1;
      2: return LANES - 1;
      3: return LANES + 1;
      4, 5: return $urandom_range(2, 64);
      6, 7: return $urandom_range(65, 800);
      default: return $urandom_range(801, 3000);
    endcase
  endfunction

  function automatic col_cmd_t random_cmd(int slot, int rows);
    col_cmd_t command = '0;
    int       kind_pick = $urandom_range(3);
    command.tag.slot = slot_t'(slot);
    command.kind = (kind_pick == 0) ? KIND_BUILD : (kind_pick == 1) ? KIND_PROBE
                   : (kind_pick == 2) ? KIND_SORT : KIND_PART_BUILD;
    command.rows = row_t'(rows);
    command.row_base = ($urandom_range(7) == 0) ? 32'hFFFF_FFFF - 32'($urandom_range(100)) :
        row_t'($urandom);
    command.num_cols = 3'($urandom_range(1, KEY_COLS));
    for (int col = 0; col < KEY_COLS; col++) begin
      command.width_log2[col] = 2'($urandom_range(3));
      command.cols[col].data_addr = random_addr();
      command.cols[col].valid_addr = ($urandom_range(9) < 4) ? '0 : random_addr();
    end
    return command;
  endfunction

  task automatic wait_all_done(int limit);
    int   waited = 0;
    logic busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "streams did not finish, %0d commands queued", cmd_q.size());
      busy = (cmd_q.size() != 0) || cmd_valid;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (view[slot].busy || done_due[slot] != 0) busy = 1'b1;
      end
    end
    while (dest_held() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "destinations never drained");
    end
    repeat (8) @(posedge clk);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_idle[slot]) $fatal(1, "slot %0d not idle at the end", slot);
    end
    if (u_dut.u_assembler.g_credit[0].u_credit.held_r != '0 ||
        u_dut.u_assembler.g_credit[1].u_credit.held_r != '0 ||
        u_dut.u_assembler.g_credit[2].u_credit.held_r != '0)
      $fatal(1, "credits still held at the end");
  endtask

  task automatic init_slots();
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot] = '0;
      slot_state[slot].active = 1'b1;
      slot_state[slot].epoch = epoch_t'($urandom);
      view[slot].busy = 1'b0;
      view[slot].finished_cycle = 0;
      done_due[slot] = 0;
      exp_q[slot].delete();
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The end of a killed job, as the job-end controller runs it: wait for the
  // slot to go idle, clear it, then start the next job under a new epoch.
  task automatic kill_slot(int slot);
    int waited = 0;
    @(negedge clk);
    slot_state[slot].kill = 1'b1;
    slot_state[slot].kill_epoch = slot_state[slot].epoch;
    view[slot].killed = 1'b1;
    while (!slot_idle[slot]) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "killed slot %0d never idle", slot);
    end
    slot_clear[slot] = 1'b1;
    @(negedge clk);
    slot_clear[slot] = 1'b0;
    exp_q[slot].delete();
    view[slot].busy = 1'b0;
    view[slot].finished_cycle = cycle;
    done_due[slot] = 0;
    slot_state[slot].kill = 1'b0;
    slot_state[slot].epoch = slot_state[slot].epoch + 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_basic();
    int rows_list[$] = '{0, 1, LANES - 1, LANES, LANES + 1, 37, 300};
    int slot = 0;
    foreach (rows_list[index]) begin
      for (int width_log2 = 0; width_log2 < 4; width_log2++) begin
        for (int start = 0; start < 3; start++) begin
          col_cmd_t command = random_cmd(slot, rows_list[index]);
          command.num_cols = 3'd1;
          command.width_log2[0] = 2'(width_log2);
          command.cols[0].data_addr = 64'h0000_1000_0000 + 64'(start * 21);
          command.cols[0].valid_addr = (start == 0) ? '0 : 64'h0000_2000_0000 + 64'(start * 5);
          cmd_q.push_back(command);
          slot = (slot + 1) % SLOTS;
        end
      end
    end
    for (int index = 0; index < 12; index++) cmd_q.push_back(random_cmd(index % SLOTS, 200));
    wait_all_done(400000);
  endtask

  task automatic test_random(int commands);
    for (int phase = 0; phase < 4; phase++) begin
      beat_ready_pct = (phase == 0) ? 100 : (phase == 1) ? 30 : 80;
      req_ready_pct  = (phase == 2) ? 40 : 90;
      resp_gap_pct   = (phase == 3) ? 40 : 5;
      for (int dest = 0; dest < NUM_DESTS; dest++) dest_pct[dest] = (phase == dest + 1) ? 10 : 100;
      for (int index = 0; index < commands / 4; index++) begin
        cmd_q.push_back(random_cmd($urandom_range(SLOTS - 1), random_rows()));
      end
      wait_all_done(1000000);
    end
  endtask

  task automatic test_kill(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int victim = $urandom_range(SLOTS - 1);
      beat_ready_pct = (round % 2 == 0) ? 60 : 100;
      for (int dest = 0; dest < NUM_DESTS; dest++) dest_pct[dest] = (round % 3 == dest) ? 20 : 100;
      for (int slot = 0; slot < SLOTS; slot++)
      cmd_q.push_back(random_cmd(slot, $urandom_range(200, 2000)));
      repeat ($urandom_range(100, 1500)) @(negedge clk);
      if (view[victim].busy) begin
        kill_slot(victim);
        kills++;
      end
      wait_all_done(1000000);
      // the victim streams again after its clear, under the new epoch
      cmd_q.push_back(random_cmd(victim, $urandom_range(50, 500)));
      wait_all_done(1000000);
    end
  endtask

  // Kills land while responses arrive every cycle on every slot, so the
  // arrival queue is often full and forces writes into banks the issue stage
  // wants. The group of the killed slot must still leave the issue stage in
  // the cycle after the kill.
  task automatic test_kill_stall(int rounds);
    latency_min    = 20;
    latency_max    = 60;
    req_ready_pct  = 100;
    resp_gap_pct   = 0;
    beat_ready_pct = 100;
    for (int dest = 0; dest < NUM_DESTS; dest++) dest_pct[dest] = 100;
    for (int round = 0; round < rounds; round++) begin
      int victim = $urandom_range(SLOTS - 1);
      for (int slot = 0; slot < SLOTS; slot++)
      cmd_q.push_back(random_cmd(slot, $urandom_range(1000, 3000)));
      repeat ($urandom_range(60, 400)) @(negedge clk);
      if (view[victim].busy) begin
        kill_slot(victim);
        kills++;
      end
      wait_all_done(1000000);
    end
  endtask

  task automatic test_reset(int rounds);
    for (int round = 0; round < rounds; round++) begin
      beat_ready_pct = 70;
      for (int slot = 0; slot < SLOTS; slot++)
      cmd_q.push_back(random_cmd(slot, $urandom_range(100, 1500)));
      repeat ($urandom_range(50, 800)) @(negedge clk);
      rst_n = 1'b0;
      cmd_q.delete();
      resp_q.delete();
      repeat ($urandom_range(1, 4)) @(negedge clk);
      init_slots();
      // a command is offered in the first cycle after reset
      for (int slot = 0; slot < SLOTS; slot++)
      cmd_q.push_back(random_cmd(slot, $urandom_range(1, 300)));
      rst_n = 1'b1;
      wait_all_done(1000000);
    end
  endtask

  // A destination that takes nothing holds only the streams of its own kind.
  // Every other slot streams to the end meanwhile, and the held slot finishes
  // once its destination drains again.
  task automatic test_credits(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int held_dest = round % NUM_DESTS;
      int held_slot = $urandom_range(SLOTS - 1);
      int waited = 0;
      int held_beats;
      for (int dest = 0; dest < NUM_DESTS; dest++) dest_pct[dest] = 100;
      dest_pct[held_dest] = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        col_cmd_t command = random_cmd(slot, $urandom_range(400, 1500));
        stream_kind_e kinds[NUM_DESTS] = '{KIND_PROBE, KIND_PART_PROBE, KIND_SORT};
        command.kind = kinds[(slot == held_slot) ? held_dest : (held_dest + 1) % NUM_DESTS];
        cmd_q.push_back(command);
      end
      // every other slot finishes while the held one cannot
      forever begin
        logic others_done = (cmd_q.size() == 0) && !cmd_valid;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot != held_slot && (view[slot].busy || done_due[slot] != 0)) others_done = 1'b0;
        end
        if (others_done) break;
        @(posedge clk);
        waited++;
        if (waited > 400000) $fatal(1, "streams beside a held destination did not finish");
      end
      waited = 0;
      while (dest_q[held_dest].size() < DEST_CREDITS && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      repeat (200) @(posedge clk);
      held_beats = dest_q[held_dest].size();
      if (held_beats != DEST_CREDITS)
        $fatal(1, "held destination %0d has %0d beats, %0d expected", held_dest, held_beats,
               DEST_CREDITS);
      if (!view[held_slot].busy) $fatal(1, "held slot %0d finished with no credits", held_slot);
      $display("credits: destination %0d held with %0d beats while %0d other slots finished",
               held_dest, held_beats, SLOTS - 1);
      dest_pct[held_dest] = 100;
      wait_all_done(1000000);
    end
  endtask

  // A slot whose destination takes nothing is started alone and left long
  // enough to fetch all it can. Streams of other destinations started after
  // that must still run to their end while it stays held.
  task automatic test_credits_late(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int held_dest = round % NUM_DESTS;
      int held_slot = round % SLOTS;
      int waited = 0;
      stream_kind_e kinds[NUM_DESTS] = '{KIND_PROBE, KIND_PART_PROBE, KIND_SORT};
      col_cmd_t command;
      for (int dest = 0; dest < NUM_DESTS; dest++) dest_pct[dest] = 100;
      dest_pct[held_dest] = 0;
      command = random_cmd(held_slot, 20000);
      command.kind = kinds[held_dest];
      cmd_q.push_back(command);
      repeat (4000) @(posedge clk);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot == held_slot) continue;
        command = random_cmd(slot, $urandom_range(400, 1500));
        command.kind = kinds[(held_dest + 1) % NUM_DESTS];
        cmd_q.push_back(command);
      end
      forever begin
        logic others_done = (cmd_q.size() == 0) && !cmd_valid;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot != held_slot && (view[slot].busy || done_due[slot] != 0)) others_done = 1'b0;
        end
        if (others_done) break;
        @(posedge clk);
        waited++;
        if (waited > 100000)
          $fatal(1, "streams started after slot %0d was held did not finish in %0d cycles", held_slot,
                 waited);
      end
      $display("credits_late: slot %0d held, the other slots finished in %0d cycles", held_slot,
               waited);
      dest_pct[held_dest] = 100;
      wait_all_done(1000000);
    end
  endtask

  // The table closes one or more slots and takes the beats of the others.
  // Those must stream to their end, and the closed slots must hold exactly
  // what their floors, caps and the shared part allow.
  task automatic test_credits_slot(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int         closed = 1 + round % (SLOTS - 1);
      int         expect_held;
      int         held = 0;
      int         waited = 0;
      logic [SLOTS-1:0] closed_set = '0;
      while ($countones(closed_set) < closed) closed_set[$urandom_range(SLOTS - 1)] = 1'b1;
      table_open = ~closed_set;
      for (int slot = 0; slot < SLOTS; slot++) begin
        col_cmd_t command;
        command = random_cmd(slot, closed_set[slot] ? 4000 : $urandom_range(400, 1500));
        command.kind = (slot % 2 == 0) ? KIND_PROBE : KIND_BUILD;
        cmd_q.push_back(command);
      end
      forever begin
        logic others_done = (cmd_q.size() == 0) && !cmd_valid;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!closed_set[slot] && (view[slot].busy || done_due[slot] != 0)) others_done = 1'b0;
        end
        if (others_done) break;
        @(posedge clk);
        waited++;
        if (waited > 400000) $fatal(1, "streams beside %0d closed slots did not finish", closed);
      end
      repeat (200) @(posedge clk);
      expect_held = closed * TABLE_FLOOR + TABLE_SHARED;
      if (expect_held > closed * DEST_CREDITS) expect_held = closed * DEST_CREDITS;
      for (int slot = 0; slot < SLOTS; slot++) begin
        int slot_held = dest_slot_held(int'(DEST_TABLE), slot);
        if (closed_set[slot]) begin
          if (!view[slot].busy) $fatal(1, "closed slot %0d finished", slot);
          if (slot_held < TABLE_FLOOR)
            $fatal(1, "closed slot %0d holds %0d beats, below its floor", slot, slot_held);
          held += slot_held;
        end else if (slot_held != 0) begin
          $fatal(1, "open slot %0d still has %0d beats at the table", slot, slot_held);
        end
      end
      if (held != expect_held)
        $fatal(1, "%0d closed slots hold %0d table beats, %0d expected", closed, held,
               expect_held);
      $display("credits_slot: slots %b closed with %0d table beats while the others finished",
               closed_set, held);
      table_open = '1;
      wait_all_done(1000000);
    end
  endtask

  // One 8-byte column at a fixed 200-cycle latency with no backpressure.
  task automatic test_rate();
    real rate[2];
    latency_min = 200;
    latency_max = 200;
    req_ready_pct = 100;
    resp_gap_pct = 0;
    beat_ready_pct = 100;
    for (int pass = 0; pass < 2; pass++) begin
      col_cmd_t command = random_cmd(0, 16384);
      command.num_cols = 3'd1;
      command.width_log2[0] = 2'd3;
      command.cols[0].data_addr = 64'h0000_4000_0000 + 64'(pass * 13);
      command.cols[0].valid_addr = '0;
      first_beat_cycle = -1;
      longest_run = 0;
      cmd_q.push_back(command);
      wait_all_done(400000);
      rate[pass] = 16384.0 / real'(last_beat_cycle - first_beat_cycle + 1);
      $display("rate: longest run of back-to-back beats %0d", longest_run);
      if (longest_run <= 2 * DEST_CREDITS)
        $fatal(1, "beats ran back to back for only %0d cycles", longest_run);
      $display(
          "rate: %s start, %0d rows, %.2f rows a cycle from the first tuple, %.2f from the command",
          pass ? "unaligned" : "aligned", 16384, rate[pass],
          16384.0 / real'(last_beat_cycle - cmd_cycle + 1));
      if (rate[pass] < 0.95 * LANES)
        $fatal(1, "rate %.2f rows a cycle is below %0d", rate[pass], LANES);
    end
  endtask

  // A slot whose destination takes nothing fills all it may of every pool,
  // then one 8-byte column streams on another slot at a fixed 200-cycle
  // latency. The held slot keeps at most half of each pool, so the stream
  // must reach the probe target of 3.0 rows a cycle on the large build and
  // 0.95 rows on the small one.
  task automatic test_rate_held();
    int       held_slot = 0;
    int       stream_slot = SLOTS - 1;
    real      min_rate = (LANES > 1) ? 3.0 : 0.95;
    real      rate;
    col_cmd_t command;
    latency_min = 200;
    latency_max = 200;
    req_ready_pct = 100;
    resp_gap_pct = 0;
    beat_ready_pct = 100;
    for (int dest = 0; dest < NUM_DESTS; dest++) dest_pct[dest] = 100;
    dest_pct[2] = 0;
    command = random_cmd(held_slot, 20000);
    command.kind = KIND_SORT;
    command.num_cols = 3'(KEY_COLS);
    for (int col = 0; col < KEY_COLS; col++) command.width_log2[col] = 2'd3;
    cmd_q.push_back(command);
    repeat (4000) @(posedge clk);
    for (int col = 0; col < KEY_COLS; col++) begin
      if (int'(u_dut.u_buffer.free_count[col]) == 0)
        $fatal(1, "held slot took every block of column %0d", col);
    end
    command = random_cmd(stream_slot, 16384);
    command.kind = KIND_PROBE;
    command.num_cols = 3'd1;
    command.width_log2[0] = 2'd3;
    command.cols[0].data_addr = 64'h0000_4000_0000 + 64'd13;
    command.cols[0].valid_addr = '0;
    first_beat_cycle = -1;
    cmd_q.push_back(command);
    while (view[stream_slot].busy || done_due[stream_slot] != 0 || cmd_q.size() != 0 || cmd_valid)
    begin
      @(posedge clk);
      if (cycle > 400000) $fatal(1, "stream beside held slot %0d did not finish", held_slot);
    end
    if (!view[held_slot].busy) $fatal(1, "held slot %0d finished with no credits", held_slot);
    rate = 16384.0 / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("rate_held: slot %0d held, slot %0d at %.2f rows a cycle (at least %.2f)", held_slot,
             stream_slot, rate, min_rate);
    if (rate < min_rate) $fatal(1, "rate %.2f rows a cycle beside a held slot", rate);
    dest_pct[2] = 100;
    wait_all_done(1000000);
  endtask

  // A slot that the table has closed holds its cap of table credits, and
  // one 8-byte column of another slot streams into the table at a fixed
  // 200-cycle latency. The stream must never lack a table credit, and it
  // must reach the rate of rate_held, which the column pools bound.
  int dry_cycles = 0;
  bit dry_watch = 1'b0;

  always @(posedge clk) begin
    if (dry_watch && u_dut.u_assembler.run_r[SLOTS-1] &&
        !u_dut.u_assembler.credit_ok[DEST_TABLE][SLOTS-1])
      dry_cycles++;
  end

  task automatic test_rate_slot_held();
    int       held_slot = 0;
    int       stream_slot = SLOTS - 1;
    real      min_rate = (LANES > 1) ? 3.0 : 0.95;
    real      rate;
    col_cmd_t command;
    latency_min = 200;
    latency_max = 200;
    req_ready_pct = 100;
    resp_gap_pct = 0;
    beat_ready_pct = 100;
    table_open = '1;
    table_open[held_slot] = 1'b0;
    command = random_cmd(held_slot, 20000);
    command.kind = KIND_PROBE;
    command.num_cols = 3'd1;
    command.width_log2[0] = 2'd3;
    cmd_q.push_back(command);
    repeat (4000) @(posedge clk);
    if (dest_slot_held(int'(DEST_TABLE), held_slot) != DEST_CREDITS)
      $fatal(1, "closed slot %0d holds %0d table beats, its cap is %0d", held_slot,
             dest_slot_held(int'(DEST_TABLE), held_slot), DEST_CREDITS);
    command = random_cmd(stream_slot, 16384);
    command.kind = KIND_PROBE;
    command.num_cols = 3'd1;
    command.width_log2[0] = 2'd3;
    command.cols[0].data_addr = 64'h0000_4000_0000 + 64'd13;
    command.cols[0].valid_addr = '0;
    first_beat_cycle = -1;
    dry_watch = 1'b1;
    cmd_q.push_back(command);
    while (view[stream_slot].busy || done_due[stream_slot] != 0 || cmd_q.size() != 0 || cmd_valid)
    begin
      @(posedge clk);
      if (cycle > 400000) $fatal(1, "stream beside closed slot %0d did not finish", held_slot);
    end
    dry_watch = 1'b0;
    if (!view[held_slot].busy) $fatal(1, "closed slot %0d finished", held_slot);
    rate = 16384.0 / real'(last_beat_cycle - first_beat_cycle + 1);
    $display(
        "rate_slot_held: slot %0d closed, slot %0d at %.2f rows a cycle (at least %.2f), %0d cycles without a table credit",
        held_slot, stream_slot, rate, min_rate, dry_cycles);
    if (dry_cycles != 0)
      $fatal(1, "stream lacked a table credit for %0d cycles beside a closed slot", dry_cycles);
    if (rate < min_rate) $fatal(1, "rate %.2f rows a cycle beside a closed slot", rate);
    table_open = '1;
    wait_all_done(1000000);
  endtask

  // Key column mixes at a fixed 200-cycle latency with no backpressure. The
  // target is min(LANES, beat bytes / tuple bytes) rows a cycle.
  task automatic test_rate_mix();
    int mixes[5][$] = '{'{3}, '{3, 3}, '{2, 2, 2, 2}, '{0, 0, 0, 0}, '{0, 3}};
    int failures = 0;
    int rows = 16384;
    latency_min = 200;
    latency_max = 200;
    req_ready_pct = 100;
    resp_gap_pct = 0;
    beat_ready_pct = 100;
    foreach (mixes[mix]) begin
      for (int pass = 0; pass < 2; pass++) begin
        col_cmd_t command = random_cmd(0, rows);
        int       tuple_bytes = 0;
        real      target;
        real      rate;
        command.num_cols = 3'(mixes[mix].size());
        foreach (mixes[mix][col]) begin
          command.width_log2[col] = 2'(mixes[mix][col]);
          command.cols[col].data_addr = 64'h0000_4000_0000 + 64'(col) * 64'h0100_0000
              + 64'(pass * 13 * (col + 1));
          // the unaligned pass also carries a bitmap on the last column
          command.cols[col].valid_addr = (pass == 1 && col == mixes[mix].size() - 1) ?
              64'h0000_5000_0000 + 64'(col * 7) : '0;
          tuple_bytes += 1 << mixes[mix][col];
        end
        target = real'(BEAT_BYTES) / real'(tuple_bytes);
        if (target > real'(LANES)) target = real'(LANES);
        first_beat_cycle = -1;
        cmd_q.push_back(command);
        wait_all_done(400000);
        rate = real'(rows) / real'(last_beat_cycle - first_beat_cycle + 1);
        $display("rate_mix: widths %p %s, %.2f rows a cycle (target %.2f), %.2f from the command",
                 mixes[mix], pass ? "unaligned" : "aligned", rate, target,
                 real'(rows) / real'(last_beat_cycle - cmd_cycle + 1));
        if (rate < 0.95 * target) begin
          $display("rate_mix: widths %p %s below target", mixes[mix],
                   pass ? "unaligned" : "aligned");
          failures++;
        end
      end
    end
    if (failures != 0) $fatal(1, "%0d column mixes below their target rate", failures);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    mem_seed = {$urandom, $urandom};
    init_slots();
    reset_dut();

    case (test_name)
      "basic": test_basic();
      "random": test_random(400);
      "kill": test_kill(10);
      "kill_stall": test_kill_stall(40);
      "reset": test_reset(6);
      "rate": test_rate();
      "rate_mix": test_rate_mix();
      "credits": test_credits(6);
      "credits_late": test_credits_late(3);
      "rate_held": test_rate_held();
      "credits_slot": test_credits_slot(6);
      "rate_slot_held": test_rate_slot_held();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (rows_out == 0 || streams_done == 0) $fatal(1, "no tuples came out");
    if (!(test_name inside {"rate", "rate_mix", "rate_held", "rate_slot_held"}) && nulls_out == 0)
      $fatal(1, "no null rows seen");
    if (test_name == "kill" && kills < 5) $fatal(1, "only %0d streams were killed", kills);
    if (test_name == "kill_stall" && kills < 20) $fatal(1, "only %0d streams were killed", kills);
    if (test_name == "kill_stall" && SLOTS > 1 && kill_hold_cycles == 0)
      $fatal(1, "no kill met another slot's waiting group");
    if (test_name == "kill" && dead_beats == 0) $fatal(1, "no beat of a killed job left the reader");
    if (test_name == "random" && SLOTS > 1 && slot_switches < 1000)
      $fatal(1, "slots interleaved only %0d times", slot_switches);
    $display("%s: %0d streams, %0d beats, %0d rows, %0d nulls, %0d reads, %0d kills, %0d dead beats",
             test_name, streams_done, beats_out, rows_out, nulls_out, requests, kills, dead_beats);
    $display("%s: %0d kill hold cycles, longest run %0d", test_name, kill_hold_cycles,
             kill_hold_worst);
    $display("TEST PASSED");
    $finish;
  end

endmodule
