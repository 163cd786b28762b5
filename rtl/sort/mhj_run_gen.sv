// =============================================================================
// mhj_run_gen.sv : sixteen-record bitonic run generator
// =============================================================================

module mhj_run_gen
  import mhj_pkg::*;
#(
    parameter  build_e BUILD         = BUILD_LARGE,
    parameter  int     CMP_PER_STAGE = 2,
    localparam int     LANES         = num_lanes(BUILD),
    localparam int     SLOTS         = num_slots(BUILD)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // normalized sort rows
    input  logic                    i_beat_valid,
    output logic                    o_beat_ready,
    input  beat_hdr_t               i_beat_hdr,
    input  norm_lane_t              i_beat_lane [LANES],
    // sorted runs to the run writer
    output logic                    o_rec_valid,
    input  logic                    i_rec_ready,
    output rec_hdr_t                o_rec_hdr,
    output sort_rec_t               o_rec       [LANES],
    // slot state
    input  slot_state_t             i_slot_state[SLOTS],
    input  logic        [SLOTS-1:0] i_slot_clear,
    output logic        [SLOTS-1:0] o_slot_idle
);

  // ===========================================================================
  // Network geometry
  // ===========================================================================

  localparam int GROUP = RUN_RECS;
  localparam int GROUP_LOG2 = $clog2(GROUP);
  localparam int CMP_STAGES = GROUP_LOG2 * (GROUP_LOG2 + 1) / 2;
  localparam int REGS = (CMP_STAGES + CMP_PER_STAGE - 1) / CMP_PER_STAGE;
  localparam int COUNT_W = $clog2(GROUP + 1);
  localparam int CARRY = (LANES > 1) ? LANES - 1 : 1;
  localparam int BEATS = GROUP / LANES;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int CHUNK_W = 8;
  localparam int CHUNKS = REC_W / CHUNK_W;
  localparam int CHUNK_LEVELS = $clog2(CHUNKS);

  typedef sort_rec_t [GROUP-1:0] group_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    job_tag_t tag;
    count_t   count;
    logic     last;
  } group_info_t;

  // stage s of the sorter compares i with i ^ j inside blocks of k
  function automatic int stage_k(int stage);
    int index;
    index = 0;
    for (int k = 2; k <= GROUP; k = k * 2) begin
      for (int j = k / 2; j >= 1; j = j / 2) begin
        if (index == stage) return k;
        index++;
      end
    end
    return GROUP;
  endfunction

  function automatic int stage_j(int stage);
    int index;
    index = 0;
    for (int k = 2; k <= GROUP; k = k * 2) begin
      for (int j = k / 2; j >= 1; j = j / 2) begin
        if (index == stage) return j;
        index++;
      end
    end
    return 1;
  endfunction

  // Byte compares reduced by a four-level tree, so a compare and its swap mux
  // come to about one 32-bit add level.
  function automatic logic rec_above(sort_rec_t a, sort_rec_t b);
    logic [CHUNKS-1:0] above;
    logic [CHUNKS-1:0] equal;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      above[chunk] = a[chunk*CHUNK_W+:CHUNK_W] > b[chunk*CHUNK_W+:CHUNK_W];
      equal[chunk] = a[chunk*CHUNK_W+:CHUNK_W] == b[chunk*CHUNK_W+:CHUNK_W];
    end
    for (int level = 0; level < CHUNK_LEVELS; level++) begin
      for (int pair = 0; pair < (CHUNKS >> (level + 1)); pair++) begin
        above[pair] = above[2*pair+1] || (equal[2*pair+1] && above[2*pair]);
        equal[pair] = equal[2*pair+1] && equal[2*pair];
      end
    end
    return above[0];
  endfunction

  function automatic group_t exchange(group_t in, int k, int j);
    group_t out;
    logic   swap;
    out = in;
    for (int index = 0; index < GROUP; index++) begin
      if ((index ^ j) > index) begin
        if ((index & k) == 0) swap = rec_above(in[index], in[index^j]);
        else swap = rec_above(in[index^j], in[index]);
        if (swap) begin
          out[index]   = in[index^j];
          out[index^j] = in[index];
        end
      end
    end
    return out;
  endfunction

  // ===========================================================================
  // Lane compaction
  // ===========================================================================

  // ===========================================================================
  // Registered slot state
  // ===========================================================================

  // Liveness is taken from a copy of the slot state one cycle old, so the
  // scheduler and the abort controller reach neither the beat ready nor the
  // record valid. A kill takes effect here one cycle late, and the run writer
  // drops a record offered in that cycle by its own check. A new epoch's first
  // beat arrives long after its commit, so the late copy never drops it.
  slot_state_t             state_r [SLOTS];
  logic        [SLOTS-1:0] clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) state_r[slot] <= '0;
      clear_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) state_r[slot] <= i_slot_state[slot];
      clear_r <= i_slot_clear;
    end
  end

  sort_rec_t [LANES-1:0] packed_rec;
  count_t                beat_count;
  logic                  beat_live_now;
  logic                  beat_drop;

  always_comb begin
    packed_rec = '0;
    beat_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_beat_lane[lane].valid) begin
        for (int place = 0; place < LANES; place++) begin
          if (beat_count == count_t'(place)) begin
            packed_rec[place] = sort_rec(i_beat_lane[lane].key, i_beat_lane[lane].row);
          end
        end
        beat_count = beat_count + 1'b1;
      end
    end
  end

  assign beat_live_now = slot_set#(SLOTS)::tag_live(state_r, clear_r, i_beat_hdr.tag);
  assign beat_drop     = !beat_live_now || i_beat_hdr.kind != KIND_SORT;

  // ===========================================================================
  // Group assembly
  // ===========================================================================

  // The assembly register holds the group being filled, with every place past
  // its records set to all ones. A beat that completes a group leaves its
  // extra records in the carry, which opens the next group when the full one
  // enters the network. Padding with the largest record value keeps the first
  // count records of the sorted group exact, even when a real record equals it.
  group_t                  asm_rec_r;
  count_t                  asm_count_r;
  logic                    asm_full_r;
  logic                    asm_last_r;
  job_tag_t                asm_tag_r;
  sort_rec_t   [CARRY-1:0] carry_rec_r;
  count_t                  carry_count_r;
  logic                    carry_last_r;

  group_t      [ REGS-1:0] reg_rec_r;
  group_info_t [ REGS-1:0] reg_info_r;
  logic        [ REGS-1:0] reg_valid_r;
  logic                    asm_held;
  logic                    asm_dead;
  logic                    launch;
  logic                    beat_take;
  logic                    beat_store;

  group_t                  base_rec;
  count_t                  base_count;
  logic                    base_open;
  count_t                  total_count;
  group_t                  asm_rec_nxt;
  count_t                  asm_count_nxt;
  logic                    asm_full_nxt;
  logic                    asm_last_nxt;
  job_tag_t                asm_tag_nxt;
  sort_rec_t   [CARRY-1:0] carry_rec_nxt;
  count_t                  carry_count_nxt;
  logic                    carry_last_nxt;
  group_info_t             launch_info;

  assign asm_held = asm_full_r || asm_count_r != '0;
  assign asm_dead = asm_held && !slot_set#(SLOTS)::tag_live(state_r, clear_r, asm_tag_r);
  assign launch   = asm_full_r && !asm_dead && !reg_valid_r[0];

  // A full group waits for the network; a carried last group also blocks the
  // next stream until it has launched.
  always_comb begin
    if (!i_rst_n) o_beat_ready = 1'b0;
    else if (beat_drop) o_beat_ready = 1'b1;
    else if (asm_dead || !asm_full_r) o_beat_ready = 1'b1;
    else o_beat_ready = launch && !carry_last_r;
  end

  assign beat_take  = i_beat_valid && o_beat_ready;
  assign beat_store = beat_take && !beat_drop;

  always_comb begin
    base_open = asm_dead || !asm_held;
    if (launch) begin
      base_rec   = '1;
      base_count = carry_count_r;
      for (int place = 0; place < CARRY; place++) begin
        if (count_t'(place) < carry_count_r) base_rec[place] = carry_rec_r[place];
      end
    end else if (base_open) begin
      base_rec   = '1;
      base_count = '0;
    end else begin
      base_rec   = asm_rec_r;
      base_count = asm_count_r;
    end
    total_count = base_count + (beat_store ? beat_count : count_t'(0));
  end

  always_comb begin
    asm_rec_nxt     = base_rec;
    asm_count_nxt   = base_count;
    asm_full_nxt    = asm_full_r && !launch && !asm_dead;
    asm_last_nxt    = asm_last_r;
    asm_tag_nxt     = asm_tag_r;
    carry_rec_nxt   = carry_rec_r;
    carry_count_nxt = asm_dead ? count_t'(0) : carry_count_r;
    carry_last_nxt  = carry_last_r && !asm_dead;

    if (launch) begin
      asm_full_nxt    = carry_last_r;
      asm_last_nxt    = carry_last_r;
      carry_count_nxt = '0;
      carry_last_nxt  = 1'b0;
    end

    if (beat_store) begin
      asm_tag_nxt = i_beat_hdr.tag;
      for (int place = 0; place < GROUP; place++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (count_t'(place) == base_count + count_t'(lane) && count_t'(lane) < beat_count) begin
            asm_rec_nxt[place] = packed_rec[lane];
          end
        end
      end
      for (int place = 0; place < CARRY; place++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (count_t'(place + GROUP) == base_count + count_t'(lane) &&
              count_t'(lane) < beat_count) begin
            carry_rec_nxt[place] = packed_rec[lane];
          end
        end
      end
      if (total_count >= count_t'(GROUP)) begin
        asm_count_nxt   = count_t'(GROUP);
        asm_full_nxt    = 1'b1;
        carry_count_nxt = total_count - count_t'(GROUP);
        asm_last_nxt    = i_beat_hdr.last && total_count == count_t'(GROUP);
        carry_last_nxt  = i_beat_hdr.last && total_count != count_t'(GROUP);
      end else begin
        asm_count_nxt = total_count;
        asm_full_nxt  = i_beat_hdr.last;
        asm_last_nxt  = i_beat_hdr.last;
      end
    end else if (launch) begin
      asm_count_nxt = carry_count_r;
    end else if (asm_dead) begin
      asm_count_nxt = '0;
      asm_full_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_count_r   <= '0;
      asm_full_r    <= 1'b0;
      asm_last_r    <= 1'b0;
      carry_count_r <= '0;
      carry_last_r  <= 1'b0;
    end else begin
      asm_count_r   <= asm_count_nxt;
      asm_full_r    <= asm_full_nxt;
      asm_last_r    <= asm_last_nxt;
      carry_count_r <= carry_count_nxt;
      carry_last_r  <= carry_last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    asm_rec_r   <= asm_rec_nxt;
    asm_tag_r   <= asm_tag_nxt;
    carry_rec_r <= carry_rec_nxt;
  end

  assign launch_info = '{tag: asm_tag_r, count: asm_count_r, last: asm_last_r};

  // ===========================================================================
  // Bitonic network
  // ===========================================================================

  // A register follows every CMP_PER_STAGE compare stages. A group moves on
  // only into a register that was empty at the start of the cycle, so no ready
  // chain runs through the network. That allows one group every two cycles,
  // twice the rate of four-record beats. The output register alone refills in
  // the cycle its last beat leaves, so runs leave back to back. A dead group is
  // dropped at the output.
  logic [REGS-1:0] reg_load;
  logic [REGS-1:0] reg_unload;
  logic            out_release;

  always_comb begin
    reg_load[0] = launch;
    for (int index = 1; index < REGS - 1; index++) begin
      reg_load[index] = reg_valid_r[index-1] && !reg_valid_r[index];
    end
    if (REGS > 1) reg_load[REGS-1] = reg_valid_r[REGS-2] && (!reg_valid_r[REGS-1] || out_release);
    for (int index = 0; index < REGS - 1; index++) reg_unload[index] = reg_load[index+1];
    reg_unload[REGS-1] = out_release;
  end

  for (genvar index = 0; index < REGS; index++) begin : g_reg
    localparam int FIRST = index * CMP_PER_STAGE;
    localparam int LAST = (FIRST + CMP_PER_STAGE < CMP_STAGES) ? FIRST + CMP_PER_STAGE : CMP_STAGES;

    group_t      stage_in;
    group_t      stage_out;
    group_info_t info_in;

    if (index == 0) begin : g_first
      assign stage_in = asm_rec_r;
      assign info_in  = launch_info;
    end else begin : g_next
      assign stage_in = reg_rec_r[index-1];
      assign info_in  = reg_info_r[index-1];
    end

    always_comb begin
      stage_out = stage_in;
      for (int stage = FIRST; stage < LAST; stage++) begin
        stage_out = exchange(stage_out, stage_k(stage), stage_j(stage));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) reg_valid_r[index] <= 1'b0;
      else if (reg_load[index]) reg_valid_r[index] <= 1'b1;
      else if (reg_unload[index]) reg_valid_r[index] <= 1'b0;
    end

    always_ff @(posedge i_clk) begin
      if (reg_load[index]) begin
        reg_rec_r[index]  <= stage_out;
        reg_info_r[index] <= info_in;
      end
    end
  end

  // ===========================================================================
  // Run beats
  // ===========================================================================

  group_t                   out_rec;
  group_info_t              out_info;
  logic                     out_live;
  logic                     out_final;
  logic        [BEAT_W-1:0] beat_r;
  count_t                   beat_first;

  assign out_rec    = reg_rec_r[REGS-1];
  assign out_info   = reg_info_r[REGS-1];
  assign out_live   = slot_set#(SLOTS)::tag_live(state_r, clear_r, out_info.tag);
  assign beat_first = count_t'(beat_r) * count_t'(LANES);
  assign out_final  = beat_first + count_t'(LANES) >= out_info.count;

  assign o_rec_valid = reg_valid_r[REGS-1] && out_live && i_rst_n;
  assign out_release = reg_valid_r[REGS-1] && (!out_live || (i_rec_ready && out_final));

  always_comb begin
    o_rec_hdr          = '0;
    o_rec_hdr.tag      = out_info.tag;
    o_rec_hdr.run_last = out_final && out_info.count != '0;
    o_rec_hdr.last     = out_final && out_info.last;
    for (int lane = 0; lane < LANES; lane++) begin
      o_rec_hdr.mask[lane] = beat_first + count_t'(lane) < out_info.count;
      o_rec[lane]          = out_rec[beat_first+count_t'(lane)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_r <= '0;
    else if (out_release) beat_r <= '0;
    else if (o_rec_valid && i_rec_ready) beat_r <= beat_r + 1'b1;
  end

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !(asm_held && asm_tag_r.slot == slot_t'(slot));
      for (int index = 0; index < REGS; index++) begin
        if (reg_valid_r[index] && reg_info_r[index].tag.slot == slot_t'(slot)) begin
          o_slot_idle[slot] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) asm_count_r <= count_t'(GROUP));

  a_carry_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_count_r != '0 |-> asm_full_r);

  a_carry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_count_r < count_t'(LANES));

  a_one_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_store && asm_held && !asm_dead |-> i_beat_hdr.tag == asm_tag_r);

  a_sort_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && beat_live_now |-> i_beat_hdr.kind == KIND_SORT);

  // A slot cleared in the previous cycle may still show its old job as
  // active, and that job's beats are dropped.
  a_late_state_keeps_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && slot_set#(SLOTS)::tag_live(i_slot_state, i_slot_clear | clear_r, i_beat_hdr.tag)
      |-> beat_live_now);

  a_dead_group_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reg_valid_r[REGS-1] && !out_live |-> out_release && !o_rec_valid);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> $stable(o_rec_hdr) || !o_rec_valid);

  a_out_mask_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !o_rec_hdr.run_last |-> o_rec_hdr.mask[LANES-1:0] == '1 || o_rec_hdr.last);

  a_out_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && LANES > 1 && o_rec_hdr.mask[LANES > 1 ? 1 : 0] |->
      !rec_above(o_rec[0], o_rec[LANES > 1 ? 1 : 0]));
  // verilog_format: on
`endif

endmodule
