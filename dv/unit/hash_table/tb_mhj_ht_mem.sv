// =============================================================================
// tb_mhj_ht_mem.sv : scratch memory and page allocator model
// =============================================================================

module tb_mhj_ht_mem #(
    parameter mhj_pkg::build_e BUILD = mhj_pkg::BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,
    input mhj_pkg::slot_state_t slot_state[mhj_pkg::num_slots(BUILD)],
    input logic [mhj_pkg::num_slots(BUILD)-1:0] slot_clear,
    input mhj_pkg::page_t scratch_base,
    // chain reads
    input logic rd_req_valid,
    output logic rd_req_ready,
    input mhj_pkg::mem_req_t rd_req,
    output logic rd_valid,
    output logic [mhj_pkg::axi_data_w(BUILD)-1:0] rd_data,
    output logic rd_err,
    output logic rd_last,
    output logic [15:0] rd_user,
    output logic [mhj_pkg::RD_BEAT_W-1:0] rd_beat,
    // write clients: 0 chain log, 1 match bytes
    input logic [1:0] wr_req_valid,
    output logic [1:0] wr_req_ready,
    input mhj_pkg::mem_req_t wr_req[2],
    input logic [1:0] wr_data_valid,
    output logic [1:0] wr_data_ready,
    input logic [mhj_pkg::axi_data_w(BUILD)-1:0] wr_data[2],
    input logic [mhj_pkg::axi_data_w(BUILD)/8-1:0] wr_strb[2],
    output logic [1:0] wr_resp_valid,
    output logic wr_resp_err,
    output logic [15:0] wr_resp_user[2],
    // allocator draw and next ports
    input logic draw_valid,
    input mhj_pkg::slot_t draw_slot,
    input mhj_pkg::list_t draw_list,
    output logic draw_ready,
    output mhj_pkg::page_idx_t draw_page,
    input logic next_valid,
    input mhj_pkg::page_idx_t next_page,
    output logic next_ready,
    output logic next_resp_valid,
    output mhj_pkg::page_idx_t next_resp_page
);

  import mhj_pkg::*;

  localparam int SLOTS = num_slots(BUILD);
  localparam int AXI_DW = axi_data_w(BUILD);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int POOL_PAGES = 512;

  typedef logic [AXI_DW-1:0] beat_t;

  // ===========================================================================
  // Knobs, set by the testbench
  // ===========================================================================

  int rd_lat_min = 20;
  int rd_lat_max = 200;
  int wr_lat_min = 20;
  int wr_lat_max = 300;
  int ready_pct = 70;
  int page_bound[SLOTS];
  int draws[SLOTS];
  int max_draws[SLOTS];
  int log_writes = 0;
  int log_write_beats = 0;
  int match_writes = 0;
  int chain_reads = 0;

  // The port's cap of each write client is applied only when wr_cap_on is
  // set. Responses to writes of held_slot wait until it is set back to -1.
  bit wr_cap_on = 1'b0;
  int wr_cap[2];
  int wr_held[2] = '{0, 0};
  int held_slot = -1;
  bit [SLOTS-1:0] held_mask = '0;
  int writes_of_slot[2][SLOTS];
  int resps_of_slot[2][SLOTS];

  // Floors as the port keeps them, applied when floors_on is set: a request
  // sent with above_floor clear is counted in the client's floor of one write
  // a slot while that has room, and any other in its shared count, which is
  // refused while shared_closed stands for a shared part full of other
  // clients' writes. Each write remembers its count until its response.
  bit floors_on = 1'b0;
  bit shared_closed = 1'b0;
  int port_floor = SLOTS;
  int floor_used[2] = '{0, 0};
  int shared_used[2] = '{0, 0};
  int below_of_slot[2][SLOTS];
  int held_of_slot[2][SLOTS];
  int max_held_of_slot[2][SLOTS];
  int above_taken[2] = '{0, 0};
  int withdrawals[2] = '{0, 0};

  longint unsigned rng = 64'h1234_5678_9ABC_DEF1;

  function automatic longint unsigned next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_rand() % 64'(high - low + 1));
  endfunction

  function automatic void seed(longint unsigned value);
    rng = rng ^ (value * 64'h9E37_79B9_7F4A_7C15);
    void'(next_rand());
  endfunction

  // ===========================================================================
  // Storage and page ownership
  // ===========================================================================

  // Beats never written read as a fixed pattern, so a read of stale or
  // unwritten bytes is visible.
  beat_t  mem               [longint];
  int     owner_slot        [int];
  epoch_t owner_epoch       [int];
  int     list_pages        [SLOTS]   [$];
  int     free_pages        [    $];
  bit     pool_ready = 1'b0;

  function automatic beat_t read_beat(longint addr);
    longint index;
    index = addr / BEAT_BYTES;
    if (mem.exists(index)) return mem[index];
    return {(AXI_DW / 64) {64'hDEAD_BEEF_0BAD_F00D ^ 64'(index)}};
  endfunction

  function automatic void write_beat(longint addr, beat_t data, logic [AXI_DW/8-1:0] strb);
    beat_t  old;
    longint index;
    index = addr / BEAT_BYTES;
    old   = read_beat(addr);
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      if (strb[byte_index]) old[8*byte_index+:8] = data[8*byte_index+:8];
    end
    mem[index] = old;
  endfunction

  function automatic void pool_reset();
    free_pages.delete();
    owner_slot.delete();
    owner_epoch.delete();
    for (int slot = 0; slot < SLOTS; slot++) begin
      list_pages[slot].delete();
      draws[slot] = 0;
    end
    // shuffled, so list order and page order differ
    for (int page = 0; page < POOL_PAGES; page++) begin
      free_pages.insert(pick(0, free_pages.size()), page);
    end
    pool_ready = 1'b1;
  endfunction

  function automatic void release_slot(int slot);
    foreach (list_pages[slot][index]) begin
      free_pages.insert(pick(0, free_pages.size()), list_pages[slot][index]);
      owner_slot.delete(list_pages[slot][index]);
    end
    list_pages[slot].delete();
    draws[slot] = 0;
  endfunction

  // A scratch access must lie in a page the tag holds.
  function automatic void check_owner(string what, mem_req_t req, int bytes);
    longint first_page;
    longint last_page;
    if (!req.scratch || req.host) $fatal(1, "%s: not a scratch request", what);
    first_page = longint'(req.addr >> 12) - longint'(scratch_base);
    last_page  = longint'((req.addr + addr_t'(bytes - 1)) >> 12) - longint'(scratch_base);
    if (first_page != last_page)
      $fatal(1, "%s: %0d bytes at %h cross 4 KiB", what, bytes, req.addr);
    if (bytes > 1024) $fatal(1, "%s: %0d bytes", what, bytes);
    if (req.addr % BEAT_BYTES != 0) $fatal(1, "%s: address %h not beat aligned", what, req.addr);
    if (!owner_slot.exists(
            int'(first_page)
        ) || owner_slot[int'(first_page)] != int'(req.tag.slot) ||
            owner_epoch[int'(first_page)] != req.tag.epoch) begin
      $fatal(1, "%s: page %0d not held by slot %0d epoch %0d", what, first_page, req.tag.slot,
             req.tag.epoch);
    end
  endfunction

  function automatic bit slot_held(int slot);
    return slot == held_slot || held_mask[slot];
  endfunction

  function automatic bit port_takes(int client);
    if (!floors_on) return 1'b1;
    if (!wr_req[client].above_floor && floor_used[client] < port_floor) return 1'b1;
    return !shared_closed && shared_used[client] < wr_cap[client] - port_floor;
  endfunction

  function automatic int writes_held(int slot);
    int count;
    count = 0;
    for (int client = 0; client < 2; client++) count += held_of_slot[client][slot];
    return count;
  endfunction

  function automatic bit tag_live(job_tag_t tag);
    return int'(tag.slot) < SLOTS && beat_live(slot_state[tag.slot], tag.epoch) &&
        !slot_clear[tag.slot];
  endfunction

  // ===========================================================================
  // Reads, beats of different requests interleaved
  // ===========================================================================

  typedef struct {
    mem_req_t    req;
    int unsigned due;
    int          beat;
  } read_t;

  read_t       reads   [$];
  int unsigned now = 0;

  always @(posedge clk) now <= now + 1;

  always @(negedge clk) begin
    rd_valid = 1'b0;
    rd_err   = 1'b0;
    rd_last  = 1'b0;
    rd_user  = '0;
    rd_beat  = '0;
    rd_data  = '0;
    if (!rst_n) begin
      reads.delete();
      rd_req_ready = 1'b0;
    end else begin
      int ready_count;
      int choice;
      ready_count = 0;
      foreach (reads[index]) if (reads[index].due <= now) ready_count++;
      if (ready_count != 0) begin
        choice = pick(0, ready_count - 1);
        foreach (reads[index]) begin
          if (reads[index].due <= now) begin
            if (choice == 0) begin
              read_t entry;
              entry = reads[index];
              if (tag_live(entry.req.tag)) begin
                rd_valid = 1'b1;
                rd_data  = read_beat(longint'(entry.req.addr) + longint'(entry.beat * BEAT_BYTES));
                rd_user  = entry.req.user;
                rd_beat  = RD_BEAT_W'(entry.beat);
                rd_last  = entry.beat == int'(entry.req.len);
              end
              if (entry.beat == int'(entry.req.len) || !tag_live(entry.req.tag)) begin
                reads.delete(index);
              end else begin
                reads[index].beat++;
              end
              break;
            end
            choice--;
          end
        end
      end
      rd_req_ready = pick(0, 99) < ready_pct;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      check_owner("chain read", rd_req, (int'(rd_req.len) + 1) * BEAT_BYTES);
      reads.push_back('{req: rd_req, due: now + pick(rd_lat_min, rd_lat_max), beat: 0});
      chain_reads++;
    end
  end

  // ===========================================================================
  // Writes: data buffered, applied when the response is due
  // ===========================================================================

  typedef struct {
    mem_req_t            req;
    bit                  in_floor;
    int                  beats_seen;
    beat_t               data[$];
    logic [AXI_DW/8-1:0] strb[$];
    int unsigned         due;
  } write_t;

  write_t writes     [2] [$];
  write_t landing    [$];
  int     land_client[$];

  always @(negedge clk) begin
    wr_resp_valid = '0;
    wr_resp_err   = 1'b0;
    for (int client = 0; client < 2; client++) wr_resp_user[client] = '0;
    if (!rst_n) begin
      for (int client = 0; client < 2; client++) begin
        writes[client].delete();
        wr_held[client]     = 0;
        floor_used[client]  = 0;
        shared_used[client] = 0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          below_of_slot[client][slot] = 0;
          held_of_slot[client][slot]  = 0;
        end
      end
      landing.delete();
      land_client.delete();
      wr_req_ready  = '0;
      wr_data_ready = '0;
    end else begin
      // one response a client a cycle, in any order
      for (int client = 0; client < 2; client++) begin
        foreach (landing[index]) begin
          if (land_client[index] == client && landing[index].due <= now &&
              !slot_held(int'(landing[index].req.tag.slot))) begin
            write_t entry;
            entry = landing[index];
            wr_held[client]--;
            held_of_slot[client][entry.req.tag.slot]--;
            if (!entry.req.above_floor) below_of_slot[client][entry.req.tag.slot]--;
            if (entry.in_floor) floor_used[client]--;
            else if (floors_on) shared_used[client]--;
            for (int beat = 0; beat < entry.data.size(); beat++) begin
              write_beat(longint'(entry.req.addr) + longint'(beat * BEAT_BYTES), entry.data[beat],
                         entry.strb[beat]);
            end
            if (tag_live(entry.req.tag)) begin
              wr_resp_valid[client] = 1'b1;
              wr_resp_user[client]  = entry.req.user;
              resps_of_slot[client][entry.req.tag.slot]++;
            end
            landing.delete(index);
            land_client.delete(index);
            break;
          end
        end
      end
      for (int client = 0; client < 2; client++) begin
        wr_req_ready[client] = pick(0, 99) < ready_pct &&
            (!wr_cap_on || wr_held[client] < wr_cap[client]) && port_takes(client);
        wr_data_ready[client] = pick(0, 99) < ready_pct + 20;
      end
    end
  end

  // A request still offered in the next cycle must be the same request,
  // unless it was sent above its floor, which the client may withdraw.
  logic     [1:0] offered_q = '0;
  mem_req_t       offered_req_q [2];

  always @(posedge clk) begin
    for (int client = 0; client < 2; client++) begin
      if (rst_n && offered_q[client]) begin
        if (!wr_req_valid[client]) begin
          if (!offered_req_q[client].above_floor) begin
            $fatal(1, "client %0d withdrew a write below its floor", client);
          end
          withdrawals[client]++;
        end else if (wr_req[client] != offered_req_q[client]) begin
          $fatal(1, "client %0d changed a request the port had not taken", client);
        end
      end
      offered_q[client]     <= rst_n && wr_req_valid[client] && !wr_req_ready[client];
      offered_req_q[client] <= wr_req[client];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int client = 0; client < 2; client++) begin
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          write_t entry;
          int     slot;
          slot             = int'(wr_req[client].tag.slot);
          entry.req        = wr_req[client];
          entry.in_floor   = floors_on && !wr_req[client].above_floor &&
              floor_used[client] < port_floor;
          entry.beats_seen = 0;
          entry.due        = 0;
          if (floors_on && !wr_req[client].above_floor && below_of_slot[client][slot] != 0) begin
            $fatal(1, "client %0d: slot %0d sent a second write below its floor of one", client,
                   slot);
          end
          if (floors_on && wr_req[client].above_floor && shared_closed) begin
            $fatal(1, "client %0d: a write above the floor taken while the shared part is full",
                   client);
          end
          if (!wr_req[client].above_floor) below_of_slot[client][slot]++;
          else above_taken[client]++;
          if (entry.in_floor) floor_used[client]++;
          else if (floors_on) shared_used[client]++;
          held_of_slot[client][slot]++;
          if (held_of_slot[client][slot] > max_held_of_slot[client][slot]) begin
            max_held_of_slot[client][slot] = held_of_slot[client][slot];
          end
          check_owner(client == 0 ? "log write" : "match write", wr_req[client],
                      (int'(wr_req[client].len) + 1) * BEAT_BYTES);
          writes[client].push_back(entry);
          wr_held[client]++;
          writes_of_slot[client][wr_req[client].tag.slot]++;
          if (client == 0) log_writes++;
          else match_writes++;
        end
        if (wr_data_valid[client] && wr_data_ready[client]) begin
          if (writes[client].size() == 0)
            $fatal(1, "write data of client %0d before its request", client);
          writes[client][0].data.push_back(wr_data[client]);
          writes[client][0].strb.push_back(wr_strb[client]);
          if (client == 0) log_write_beats++;
          if (writes[client][0].data.size() == int'(writes[client][0].req.len) + 1) begin
            write_t entry;
            entry     = writes[client].pop_front();
            entry.due = now + pick(wr_lat_min, wr_lat_max);
            landing.push_back(entry);
            land_client.push_back(client);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Page draws and next lookups
  // ===========================================================================

  int draw_wait = 0;

  always @(negedge clk) begin
    draw_ready = 1'b0;
    draw_page  = '0;
    if (!rst_n) begin
      draw_wait = 0;
      if (!pool_ready) pool_reset();
    end else if (draw_valid) begin
      if (draw_wait == 0) draw_wait = pick(1, 6);
      draw_wait--;
      if (draw_wait == 0) begin
        int slot;
        int page;
        slot = int'(draw_slot);
        if (draw_list != list_t'(LIST_CHAIN)) $fatal(1, "draw for list %0d", draw_list);
        if (!slot_state[slot].active) $fatal(1, "draw for idle slot %0d", slot);
        draws[slot]++;
        if (draws[slot] > max_draws[slot]) max_draws[slot] = draws[slot];
        if (draws[slot] > page_bound[slot]) begin
          $fatal(1, "slot %0d draws page %0d beyond its bound of %0d", slot, draws[slot],
                 page_bound[slot]);
        end
        page = free_pages.pop_front();
        list_pages[slot].push_back(page);
        owner_slot[page]  = slot;
        owner_epoch[page] = slot_state[slot].epoch;
        draw_ready        = 1'b1;
        draw_page         = page_idx_t'(page);
      end
    end
  end

  int next_due[$];
  int next_answer[$];

  always @(negedge clk) begin
    next_resp_valid = 1'b0;
    next_resp_page  = '0;
    if (!rst_n) begin
      next_due.delete();
      next_answer.delete();
      next_ready = 1'b0;
    end else begin
      if (next_due.size() != 0 && next_due[0] <= int'(now)) begin
        void'(next_due.pop_front());
        next_resp_valid = 1'b1;
        next_resp_page  = page_idx_t'(next_answer.pop_front());
      end
      next_ready = pick(0, 99) < ready_pct;
    end
  end

  always @(posedge clk) begin
    if (rst_n && next_valid && next_ready) begin
      int found;
      found = -1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        foreach (list_pages[slot][index]) begin
          if (list_pages[slot][index] == int'(next_page) && index + 1 < list_pages[slot].size()) begin
            found = list_pages[slot][index+1];
          end
        end
      end
      if (found < 0) $fatal(1, "next lookup of page %0d has no next page", next_page);
      next_due.push_back(int'(now) + pick(1, 4));
      next_answer.push_back(found);
    end
  end

  // pages return when the job-end controller clears the slot
  always @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (rst_n && slot_clear[slot]) release_slot(slot);
    end
    if (!rst_n) pool_ready = 1'b0;
  end

  initial begin
    wr_cap[0] = mhj_mem_port_pkg::wr_credit(BUILD, WR_CHAIN);
    wr_cap[1] = mhj_mem_port_pkg::wr_credit(BUILD, WR_MATCH);
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int client = 0; client < 2; client++) begin
        writes_of_slot[client][slot]   = 0;
        resps_of_slot[client][slot]    = 0;
        below_of_slot[client][slot]    = 0;
        held_of_slot[client][slot]     = 0;
        max_held_of_slot[client][slot] = 0;
      end
      page_bound[slot] = 0;
      draws[slot]      = 0;
      max_draws[slot]  = 0;
    end
  end

endmodule
