// =============================================================================
// mhj_ht_in_queue.sv : hash table input queue, one list a slot
// =============================================================================

module mhj_ht_in_queue
  import mhj_pkg::*;
#(
    parameter  build_e BUILD   = BUILD_LARGE,
    localparam int     LANES   = num_lanes(BUILD),
    localparam int     SLOTS   = num_slots(BUILD),
    localparam int     CREDITS = dest_credits(BUILD, DEST_TABLE)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // beats from the key normalizer, covered by credits
    input  logic                    i_valid,
    input  beat_hdr_t               i_hdr,
    input  norm_lane_t              i_lane      [LANES],
    // hash table, through the beat arbiter
    output logic                    o_valid,
    input  logic                    i_ready,
    output beat_hdr_t               o_hdr,
    output norm_lane_t              o_lane      [LANES],
    input  logic        [SLOTS-1:0] i_slot_open,
    // credits and slot state
    output logic        [SLOTS-1:0] o_credit,
    input  slot_state_t             i_slot_state[SLOTS],
    output logic        [SLOTS-1:0] o_slot_idle
);

  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int LANE_W = LANES * $bits(norm_lane_t);
  localparam int BANK_DEPTH = 2 ** $clog2(CREDITS);
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int PLACES = 2 * BANK_DEPTH;
  localparam int COUNT_W = $clog2(CREDITS + 1);

  typedef struct packed {
    logic                   bank;
    logic [BANK_ADDR_W-1:0] addr;
  } place_t;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;

  /* verilator lint_off UNUSEDSIGNAL */  // top slot bit unused on the small build
  function automatic slot_idx_t slot_index(slot_t slot);
    return SLOT_IDX_W'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Input
  // ===========================================================================

  logic                   push;
  slot_idx_t              push_slot;
  logic      [LANE_W-1:0] in_lanes;

  assign push      = i_valid && i_rst_n;
  assign push_slot = slot_index(i_hdr.tag.slot);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_lanes[lane*$bits(norm_lane_t)+:$bits(norm_lane_t)] = i_lane[lane];
    end
  end

  // ===========================================================================
  // Places and slot lists
  // ===========================================================================

  // The lanes of a beat sit in the RAM and its header, its link and the free
  // bit of its place in flops. Each slot keeps the first two places of its
  // list and their headers in registers, so the pick reads no table.
  beat_hdr_t                              hdr_r        [PLACES];
  place_t                                 next_r       [PLACES];
  logic      [       1:0][BANK_DEPTH-1:0] free_r;

  place_t    [ SLOTS-1:0]                 first_r;
  place_t    [ SLOTS-1:0]                 second_r;
  place_t    [ SLOTS-1:0]                 last_r;
  beat_hdr_t [ SLOTS-1:0]                 first_hdr_r;
  beat_hdr_t [ SLOTS-1:0]                 second_hdr_r;
  count_t    [ SLOTS-1:0]                 count_r;

  // ===========================================================================
  // Output stage
  // ===========================================================================

  // The stage holds the first beat of one slot. A beat whose slot has closed
  // is not offered, even one offered in an earlier cycle, and it goes back to
  // the head of its list once a beat of another slot waits for the stage. The
  // arbiter reads the same open bit in the same cycle, so a withdrawn offer is
  // never one it takes, and a slot kept closed by its own held writes cannot
  // hold the stage.
  logic                                   out_valid_r;
  slot_idx_t                              out_slot_r;
  place_t                                 out_place_r;
  beat_hdr_t                              out_hdr_r;
  logic                                   land_r;
  logic      [LANE_W-1:0]                 hold_r;
  logic      [LANE_W-1:0]                 read_data;
  logic      [LANE_W-1:0]                 out_lanes;
  logic                                   out_live;
  logic                                   offer;
  logic                                   drop;
  logic                                   park;
  logic                                   others_wait;
  logic                                   leave;
  logic                                   out_free;

  assign out_live  = beat_live(i_slot_state[out_slot_r], out_hdr_r.tag.epoch);
  assign offer     = out_valid_r && out_live && i_slot_open[out_slot_r];
  assign drop      = out_valid_r && !out_live;
  assign park      = out_valid_r && out_live && !i_slot_open[out_slot_r] && others_wait;
  assign leave     = drop || (offer && i_ready);
  assign out_free  = !out_valid_r || leave || park;

  assign out_lanes = land_r ? read_data : hold_r;
  assign o_valid   = offer;
  assign o_hdr     = out_hdr_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_lane[lane] = out_lanes[lane*$bits(norm_lane_t)+:$bits(norm_lane_t)];
    end
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  // The next beat of each slot: its first, or its second while its first is
  // in the stage and offered or dropped. The read is made before the ready is
  // known, and its data is dropped if the offered beat stays. A beat that
  // finds its list empty goes to the stage in the cycle of its write.
  logic      [SLOTS-1:0] here;
  logic      [SLOTS-1:0] waiting;
  logic      [SLOTS-1:0] candidate_bypass;
  logic      [SLOTS-1:0] request;
  place_t    [SLOTS-1:0] candidate_place;
  beat_hdr_t [SLOTS-1:0] candidate_hdr;
  logic      [SLOTS-1:0] pick_grant;
  slot_idx_t             pick_slot;
  logic                  pick_any;
  logic                  pick_bypass;
  logic                  pick;
  logic                  read_en;
  place_t                read_place;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic in_ram;
      here[slot] = out_valid_r && int'(out_slot_r) == slot;
      if (here[slot]) begin
        in_ram                = count_r[slot] > count_t'(1);
        candidate_place[slot] = second_r[slot];
        candidate_hdr[slot]   = second_hdr_r[slot];
      end else begin
        in_ram                = count_r[slot] != '0;
        candidate_place[slot] = first_r[slot];
        candidate_hdr[slot]   = first_hdr_r[slot];
      end
      candidate_bypass[slot] = !in_ram && push && int'(push_slot) == slot;
      if (candidate_bypass[slot]) candidate_hdr[slot] = i_hdr;
      waiting[slot] = (in_ram || candidate_bypass[slot]) &&
          (i_slot_open[slot] || !beat_live(i_slot_state[slot], candidate_hdr[slot].tag.epoch));
    end
  end

  assign others_wait = (waiting & ~here) != '0;
  assign request     = waiting & ~(here & {SLOTS{park}});

  mhj_rr_arb #(
      .N(SLOTS)
  ) u_pick_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (request),
      .i_advance  (pick),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_slot),
      .o_valid    (pick_any)
  );

  assign pick        = pick_any && out_free;
  assign pick_bypass = (pick_grant & candidate_bypass) != '0;
  assign read_en     = pick_any && !pick_bypass;
  assign read_place  = candidate_place[pick_slot];

  // ===========================================================================
  // Write place
  // ===========================================================================

  // Each bank holds every credit, so a write always finds a free place in the
  // bank that the read of its cycle leaves alone.
  logic   [1:0][BANK_ADDR_W-1:0] free_addr;
  logic                          write_bank;
  place_t                        push_place;

  // lowest free place of each bank
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      free_addr[bank] = '0;
      for (int addr = BANK_DEPTH - 1; addr >= 0; addr--) begin
        if (free_r[bank][addr]) free_addr[bank] = BANK_ADDR_W'(unsigned'(addr));
      end
    end
  end

  assign write_bank = read_en ? !read_place.bank : !(|free_r[0]);
  assign push_place = '{bank: write_bank, addr: free_addr[write_bank]};

  // ===========================================================================
  // RAM banks
  // ===========================================================================

  logic [1:0]             bank_read;
  logic [1:0]             bank_write;
  logic [1:0][LANE_W-1:0] bank_data;
  logic                   read_bank_r;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_read[bank]  = read_en && read_place.bank == 1'(unsigned'(bank));
    assign bank_write[bank] = push && write_bank == 1'(unsigned'(bank));

    mhj_spram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(LANE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_read[bank] || bank_write[bank]),
        .i_we   (bank_write[bank]),
        .i_addr (bank_read[bank] ? read_place.addr : push_place.addr),
        .i_wdata(in_lanes),
        .o_rdata(bank_data[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (read_en) read_bank_r <= read_place.bank;
  end

  assign read_data = bank_data[read_bank_r];

  // ===========================================================================
  // Output stage update
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      land_r      <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_r <= pick_any;
        land_r      <= read_en;
      end else begin
        land_r <= 1'b0;
      end
    end
  end

  // next beat, its lanes from the bypass or the RAM
  always_ff @(posedge i_clk) begin
    if (pick) begin
      out_slot_r  <= pick_slot;
      out_place_r <= pick_bypass ? push_place : read_place;
      out_hdr_r   <= candidate_hdr[pick_slot];
    end
    if (pick && pick_bypass) hold_r <= in_lanes;
    else if (land_r) hold_r <= read_data;
  end

  // ===========================================================================
  // List update
  // ===========================================================================

  // Only the slot in the stage leaves, so one third place is looked up.
  place_t    third_place;
  beat_hdr_t third_hdr;

  assign third_place = next_r[second_r[out_slot_r]];
  assign third_hdr   = hdr_r[third_place];

  logic   [SLOTS-1:0] slot_push;
  logic   [SLOTS-1:0] slot_leave;
  count_t [SLOTS-1:0] rest;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_push[slot]  = push && int'(push_slot) == slot;
      slot_leave[slot] = leave && int'(out_slot_r) == slot;
      rest[slot]       = count_r[slot] - count_t'(slot_leave[slot]);
    end
  end

  // counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        count_r[slot] <= rest[slot] + count_t'(slot_push[slot]);
      end
    end
  end

  // first, second and last places
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_leave[slot]) begin
        if (rest[slot] != '0) begin
          first_r[slot]     <= second_r[slot];
          first_hdr_r[slot] <= second_hdr_r[slot];
        end else if (slot_push[slot]) begin
          first_r[slot]     <= push_place;
          first_hdr_r[slot] <= i_hdr;
        end
        if (rest[slot] > count_t'(1)) begin
          second_r[slot]     <= third_place;
          second_hdr_r[slot] <= third_hdr;
        end else if (rest[slot] == count_t'(1) && slot_push[slot]) begin
          second_r[slot]     <= push_place;
          second_hdr_r[slot] <= i_hdr;
        end
      end else if (slot_push[slot]) begin
        if (count_r[slot] == '0) begin
          first_r[slot]     <= push_place;
          first_hdr_r[slot] <= i_hdr;
        end
        if (count_r[slot] == count_t'(1)) begin
          second_r[slot]     <= push_place;
          second_hdr_r[slot] <= i_hdr;
        end
      end
      if (slot_push[slot]) last_r[slot] <= push_place;
    end
  end

  // headers and links
  always_ff @(posedge i_clk) begin
    if (push) begin
      hdr_r[push_place] <= i_hdr;
      if (count_r[push_slot] != '0) next_r[last_r[push_slot]] <= push_place;
    end
  end

  // free places
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      if (push) free_r[push_place.bank][push_place.addr] <= 1'b0;
      if (leave) free_r[out_place_r.bank][out_place_r.addr] <= 1'b1;
    end
  end

  // ===========================================================================
  // Credit return and slot idle
  // ===========================================================================

  logic [SLOTS-1:0] credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= slot_leave;
    end
  end

  assign o_credit = credit_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) o_slot_idle[slot] = (count_r[slot] == '0);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [COUNT_W+2:0] count_total;

  always_comb begin
    count_total = '0;
    for (int slot = 0; slot < SLOTS; slot++) count_total += (COUNT_W + 3)'(count_r[slot]);
  end

  // credits keep the queue within its credit count
  a_credit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_total) <= CREDITS);

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PLACES - $countones(
      free_r
  ) == int'(count_total));

  a_push_place_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> free_r[push_place.bank][push_place.addr]);

  a_bank_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_read & bank_write) == '0);

  a_read_place_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_en |-> !free_r[read_place.bank][read_place.addr]);

  a_out_is_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r |-> count_r[out_slot_r] != '0 && first_r[out_slot_r] == out_place_r &&
      first_hdr_r[out_slot_r] == out_hdr_r);

  a_out_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> slot_index(
      out_hdr_r.tag.slot
  ) == out_slot_r);

  // only a live beat of an open slot is offered, in every cycle of its offer
  a_offer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> i_slot_open[out_slot_r] && out_live);

  // A refused beat stays in the stage, offered unchanged unless its slot
  // closed or its job ended.
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> out_valid_r && $stable(
      o_hdr
  ) && (o_valid ? $stable(
      out_lanes
  ) : !(out_live && i_slot_open[out_slot_r])));

  // Each beat carries an arrival number of its slot, and beats of a slot
  // leave in that order.
  logic [SLOTS-1:0][15:0] arrive_r;
  logic [SLOTS-1:0][15:0] depart_r;
  logic [     15:0]       seq_r    [PLACES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_r <= '0;
      depart_r <= '0;
    end else begin
      if (push) begin
        seq_r[push_place]   <= arrive_r[push_slot];
        arrive_r[push_slot] <= arrive_r[push_slot] + 1'b1;
      end
      if (leave) depart_r[out_slot_r] <= depart_r[out_slot_r] + 1'b1;
    end
  end

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leave |-> seq_r[out_place_r] == depart_r[out_slot_r]);
`endif

endmodule
