// =============================================================================
// mhj_axi_mem_bfm.sv : AXI4 memory subordinate with random latency
// =============================================================================

module mhj_axi_mem_bfm #(
    parameter int DW     = 512,
    parameter int RD_IDS = 64,
    parameter int WR_IDS = 32
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // write address
    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [       5:0] i_awid,
    input  logic [      63:0] i_awaddr,
    input  logic [       7:0] i_awlen,
    input  logic [       2:0] i_awsize,
    input  logic [       1:0] i_awburst,
    input  logic [       3:0] i_awcache,
    input  logic [       2:0] i_awprot,
    // write data
    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [  DW-1:0]   i_wdata,
    input  logic [DW/8-1:0]   i_wstrb,
    input  logic              i_wlast,
    // write response
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [       5:0] o_bid,
    output logic [       1:0] o_bresp,
    // read address
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [       5:0] i_arid,
    input  logic [      63:0] i_araddr,
    input  logic [       7:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    input  logic [       3:0] i_arcache,
    input  logic [       2:0] i_arprot,
    // read data
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [       5:0] o_rid,
    output logic [  DW-1:0]   o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast
);

  import mhj_ref_pkg::*;

  localparam int BYTES = DW / 8;
  localparam int SIZE_LOG2 = $clog2(BYTES);
  localparam int IDS = 64;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // ===========================================================================
  // Storage and settings
  // ===========================================================================

  mem_image store;

  int rd_lat_min = 50;
  int rd_lat_max = 400;
  int wr_lat_min = 50;
  int wr_lat_max = 400;
  int awready_pct = 100;
  int wready_pct = 100;
  int arready_pct = 100;
  int rvalid_pct = 100;
  int bvalid_pct = 100;
  int interleave_pct = 20;
  bit in_order = 1'b0;
  bit trace = 1'b0;

  typedef struct {
    u64_t lo;
    u64_t hi;
    bit   on_read;
    bit   on_write;
    int   skip;
    int   count;
  } err_rule_t;

  typedef struct {
    u64_t   lo;
    u64_t   hi;
    int     reads;
    int     writes;
    longint first;
    longint last;
    longint resp_last;
  } watch_t;

  typedef struct {
    u64_t lo;
    u64_t hi;
    int   cycles;
    int   count;
  } delay_rule_t;

  typedef struct {
    u64_t   lo;
    u64_t   hi;
    longint release_at;
  } hold_rule_t;

  typedef struct {
    u64_t      lo;
    u64_t      hi;
    bit [63:0] value;
    bit [63:0] mask;
    longint    release_at;
  } mark_rule_t;

  err_rule_t   err_rules[$];
  err_rule_t   beat_rules[$];
  bit [15:0]   beat_masks[$];
  watch_t      watches[$];
  delay_rule_t wr_delays[$];
  hold_rule_t  wr_holds[$];
  mark_rule_t  wr_marks[$];
  bit          wr_mark_hit[IDS][$];
  bit          wr_pinned[IDS];
  bit          plant_no_release = 1'b0;

  // first write to each start address in a range, held longer
  u64_t        first_lo = 0;
  u64_t        first_hi = 0;
  int          first_cycles = 0;
  bit          first_seen[u64_t];

  // ===========================================================================
  // Transaction state
  // ===========================================================================

  longint cycle = 0;
  bit     reset_seen = 1'b0;

  bit     rd_busy[IDS];
  u64_t   rd_addr[IDS];
  int     rd_len[IDS];
  int     rd_beat[IDS];
  longint rd_due[IDS];
  bit     rd_err[IDS];
  bit [15:0] rd_err_beats[IDS];
  int     rd_current = -1;

  bit                wr_busy[IDS];
  u64_t              wr_addr[IDS];
  int                wr_len[IDS];
  int                wr_beats[IDS];
  longint            wr_due[IDS];
  bit                wr_err[IDS];
  bit [  DW-1:0]     wr_data[IDS][$];
  bit [DW/8-1:0]     wr_strb[IDS][$];
  int                aw_order[$];
  bit [  DW-1:0]     w_data_q[$];
  bit [DW/8-1:0]     w_strb_q[$];
  bit                w_last_q[$];
  int                b_current = -1;
  bit                wready_roll = 1'b0;

  // statistics
  int     rd_outstanding = 0;
  int     wr_outstanding = 0;
  int     rd_peak = 0;
  int     wr_peak = 0;
  longint rd_sum = 0;
  longint wr_sum = 0;
  longint stat_cycles = 0;
  longint rd_count = 0;
  longint wr_count = 0;
  longint err_count = 0;
  longint last_resp = 0;

  initial begin
    store = new();
    trace = $test$plusargs("mem_trace");
    plant_no_release = $test$plusargs("plant_no_release");
    o_awready = 1'b0;
    o_arready = 1'b0;
    o_bvalid  = 1'b0;
    o_rvalid  = 1'b0;
    o_bid     = '0;
    o_bresp   = '0;
    o_rid     = '0;
    o_rdata   = '0;
    o_rresp   = '0;
    o_rlast   = 1'b0;
  end

  // ===========================================================================
  // Settings and queries
  // ===========================================================================

  function automatic void set_latency(int lo, int hi);
    rd_lat_min = lo;
    rd_lat_max = hi;
    wr_lat_min = lo;
    wr_lat_max = hi;
  endfunction

  function automatic void set_latency_rw(int rd_lo, int rd_hi, int wr_lo, int wr_hi);
    rd_lat_min = rd_lo;
    rd_lat_max = rd_hi;
    wr_lat_min = wr_lo;
    wr_lat_max = wr_hi;
  endfunction

  function automatic void set_ready(int pct);
    awready_pct = pct;
    wready_pct  = pct;
    arready_pct = pct;
    rvalid_pct  = pct;
    bvalid_pct  = pct;
  endfunction

  // AR alone; 0 holds arready low until set again
  function automatic void set_ar_ready(int pct);
    arready_pct = pct;
  endfunction

  // Fail count matching transactions after skipping the first skip ones;
  // a negative count fails every later match.
  function automatic void add_error(u64_t lo, u64_t hi, bit on_read, bit on_write, int skip,
                                    int count);
    err_rule_t rule;
    rule.lo = lo;
    rule.hi = hi;
    rule.on_read = on_read;
    rule.on_write = on_write;
    rule.skip = skip;
    rule.count = count;
    err_rules.push_back(rule);
  endfunction

  // Fail the read beats set in beats (beat 0 in bit 0) of count matching
  // reads, and answer the other beats OKAY; a negative count fails every match.
  function automatic void add_beat_error(u64_t lo, u64_t hi, bit [15:0] beats, int count);
    err_rule_t rule;
    rule = '{lo: lo, hi: hi, on_read: 1'b1, on_write: 1'b0, skip: 0, count: count};
    beat_rules.push_back(rule);
    beat_masks.push_back(beats);
  endfunction

  function automatic void clear_errors();
    err_rules.delete();
    beat_rules.delete();
    beat_masks.delete();
  endfunction

  // Hold the response of count matching writes a further cycles; a negative
  // count delays every later match.
  function automatic void add_wr_delay(u64_t lo, u64_t hi, int cycles, int count);
    delay_rule_t rule;
    rule.lo = lo;
    rule.hi = hi;
    rule.cycles = cycles;
    rule.count = count;
    wr_delays.push_back(rule);
  endfunction

  function automatic void clear_wr_delays();
    wr_delays.delete();
  endfunction

  // Hold the response of every write burst that meets [lo, hi], outstanding
  // now or issued later, until cycles have passed.
  function automatic void hold_writes(u64_t lo, u64_t hi, int cycles);
    hold_rule_t rule;
    rule.lo = lo;
    rule.hi = hi;
    rule.release_at = cycle + longint'(cycles);
    wr_holds.push_back(rule);
  endfunction

  // Hold the response of every write burst that meets [lo, hi] and carries
  // a marked word, outstanding now or issued later, until cycles have passed.
  // A marked word is eight strobed bytes at any offset of the burst that,
  // read in either byte order, equal value under mask, so a rule can hold
  // the scratch writes of one job by its keys whichever order a record
  // stores them in. The rule's number is returned for held_by.
  function automatic int hold_marked(u64_t lo, u64_t hi, bit [63:0] value, bit [63:0] mask,
                                     int cycles);
    mark_rule_t rule;
    rule.lo = lo;
    rule.hi = hi;
    rule.value = value & mask;
    rule.mask = mask;
    rule.release_at = cycle + longint'(cycles);
    wr_marks.push_back(rule);
    return wr_marks.size() - 1;
  endfunction

  // A planted fault for the tests of held writes: no hold is ever released
  function automatic void release_holds();
    if (plant_no_release) return;
    wr_holds.delete();
    wr_marks.delete();
    foreach (wr_mark_hit[id]) wr_mark_hit[id].delete();
  endfunction

  // Keep holding the writes outstanding now that meet [lo, hi], until
  // unpin_writes, while later writes to the range are answered as usual. A
  // response already on the bus is not held.
  function automatic int pin_writes(u64_t lo, u64_t hi);
    int count = 0;
    for (int id = 0; id < IDS; id++) begin
      if (wr_busy[id] && !(o_bvalid && b_current == id) &&
          lo <= burst_end(wr_addr[id], wr_len[id]) && hi >= wr_addr[id]) begin
        wr_pinned[id] = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  function automatic void unpin_writes();
    if (plant_no_release) return;
    foreach (wr_pinned[id]) wr_pinned[id] = 1'b0;
  endfunction

  function automatic int pinned_writes();
    int count = 0;
    foreach (wr_pinned[id]) if (wr_pinned[id] && wr_busy[id]) count++;
    return count;
  endfunction

  // The due ID that fell due first, lowest ID on a tie
  function automatic int oldest(int ids[$], longint due[IDS]);
    int pick = ids[0];
    foreach (ids[i]) if (due[ids[i]] < due[pick]) pick = ids[i];
    return pick;
  endfunction

  // Whether the burst of id, with all its data in, carries a word of mark
  // rule r. Each burst is searched once a rule.
  // Kept out of line, because held_by would otherwise copy it for every ID
  // and byte into each test that calls it. It reads and writes the model's
  // own tables only, which no combinational logic reads.
  /* verilator lint_off IMPURE */
  function automatic bit write_marked(int id, int r);
    /* verilator no_inline_task */
    while (wr_mark_hit[id].size() <= r) begin
      mark_rule_t rule;
      bit [7:0]   bytes [$];
      bit         strobe[$];
      bit         hit = 1'b0;
      rule = wr_marks[wr_mark_hit[id].size()];
      if (rule.lo <= burst_end(wr_addr[id], wr_len[id]) && rule.hi >= wr_addr[id]) begin
        foreach (wr_data[id][beat]) begin
          for (int k = 0; k < BYTES; k++) begin
            bytes.push_back(wr_data[id][beat][8*k+:8]);
            strobe.push_back(wr_strb[id][beat][k]);
          end
        end
        for (int at = 0; at + 8 <= bytes.size() && !hit; at++) begin
          bit [63:0] word = '0;
          bit [63:0] reversed = '0;
          bit        whole = 1'b1;
          for (int k = 0; k < 8; k++) begin
            word     = {word[55:0], bytes[at+k]};
            reversed = {bytes[at+k], reversed[63:8]};
            whole    = whole && strobe[at+k];
          end
          hit = whole && ((word & rule.mask) == rule.value || (reversed & rule.mask) == rule.value);
        end
      end
      wr_mark_hit[id].push_back(hit);
    end
    return wr_mark_hit[id][r];
  endfunction

  function automatic bit write_held(int id);
    if (wr_pinned[id]) return 1'b1;
    foreach (wr_holds[i]) begin
      if (cycle < wr_holds[i].release_at && wr_holds[i].lo <= burst_end(wr_addr[id], wr_len[id]) &&
          wr_holds[i].hi >= wr_addr[id])
        return 1'b1;
    end
    foreach (wr_marks[r]) if (cycle < wr_marks[r].release_at && write_marked(id, r)) return 1'b1;
    return 1'b0;
  endfunction

  // Outstanding writes with all their data in that mark rule r holds
  function automatic int held_by(int r);
    /* verilator no_inline_task */
    int count = 0;
    if (r >= wr_marks.size()) return 0;
    for (int id = 0; id < IDS; id++) begin
      if (wr_busy[id] && wr_beats[id] == wr_len[id] + 1 && cycle < wr_marks[r].release_at &&
          write_marked(id, r))
        count++;
    end
    return count;
  endfunction
  /* verilator lint_on IMPURE */

  // Hold the response of the first write burst to each start address in
  // [lo, hi] a further cycles. A later burst to the same address is not held,
  // so it lands first while both are outstanding. Zero cycles clears the rule.
  function automatic void set_first_write_delay(u64_t lo, u64_t hi, int cycles);
    first_lo = lo;
    first_hi = hi;
    first_cycles = cycles;
    first_seen.delete();
  endfunction

  function automatic int add_watch(u64_t lo, u64_t hi);
    watch_t watch;
    watch.lo = lo;
    watch.hi = hi;
    watch.reads = 0;
    watch.writes = 0;
    watch.first = -1;
    watch.last = -1;
    watch.resp_last = -1;
    watches.push_back(watch);
    return watches.size() - 1;
  endfunction

  function automatic int watch_hits(int handle);
    return watches[handle].reads + watches[handle].writes;
  endfunction

  function automatic int watch_reads(int handle);
    return watches[handle].reads;
  endfunction

  function automatic int watch_writes(int handle);
    return watches[handle].writes;
  endfunction

  // Cycle of the last read burst end or write response inside the range
  function automatic longint watch_resp_last(int handle);
    return watches[handle].resp_last;
  endfunction

  function automatic void clear_stats();
    rd_peak = rd_outstanding;
    wr_peak = wr_outstanding;
    rd_sum = 0;
    wr_sum = 0;
    stat_cycles = 0;
  endfunction

  function automatic void report(string label);
    $display("%s: reads %0d writes %0d errors %0d, outstanding reads avg %0.1f peak %0d, writes avg %0.1f peak %0d",
             label, rd_count, wr_count, err_count,
             stat_cycles ? real'(rd_sum) / real'(stat_cycles) : 0.0, rd_peak,
             stat_cycles ? real'(wr_sum) / real'(stat_cycles) : 0.0, wr_peak);
  endfunction

  function automatic bit idle();
    return rd_outstanding == 0 && wr_outstanding == 0 && w_data_q.size() == 0;
  endfunction

  // Transactions still waiting for their response that meet [lo, hi]
  function automatic int outstanding_in(u64_t lo, u64_t hi, bit is_write);
    int count = 0;
    for (int id = 0; id < IDS; id++) begin
      if (is_write ? (wr_busy[id] && lo <= burst_end(wr_addr[id], wr_len[id]) && hi >= wr_addr[id]) :
          (rd_busy[id] && lo <= burst_end(rd_addr[id], rd_len[id]) && hi >= rd_addr[id]))
        count++;
    end
    return count;
  endfunction

  // Answer up to count outstanding writes that meet [lo, hi] with SLVERR. A
  // response already on the bus keeps its value, as AXI requires.
  function automatic int fail_outstanding_writes(u64_t lo, u64_t hi, int count);
    int failed = 0;
    for (int id = 0; id < IDS && failed < count; id++) begin
      if (wr_busy[id] && !wr_err[id] && !(o_bvalid && b_current == id) &&
          lo <= burst_end(wr_addr[id], wr_len[id]) && hi >= wr_addr[id]) begin
        wr_err[id] = 1'b1;
        failed++;
      end
    end
    return failed;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic bit roll(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic longint latency(int lo, int hi);
    return longint'($urandom_range(hi, lo));
  endfunction

  function automatic u64_t beat_addr(u64_t addr, int beat);
    return (addr & ~u64_t'(BYTES - 1)) + u64_t'(beat * BYTES);
  endfunction

  function automatic u64_t burst_end(u64_t addr, int len);
    return beat_addr(addr, len) + u64_t'(BYTES - 1);
  endfunction

  function automatic bit [DW-1:0] read_beat(u64_t addr);
    bit [511:0] line;
    line = store.get_line(addr >> 6);
    if (DW == 512) return line[DW-1:0];
    return line[DW*int'((addr >> SIZE_LOG2) & u64_t'(512 / DW - 1))+:DW];
  endfunction

  function automatic void write_beat(u64_t addr, bit [DW-1:0] data, bit [DW/8-1:0] strobe);
    bit [511:0] line = '0;
    bit [63:0] mask = '0;
    int lane;
    lane = (DW == 512) ? 0 : int'((addr >> SIZE_LOG2) & u64_t'(512 / DW - 1));
    line[DW*lane+:DW] = data;
    mask[BYTES*lane+:BYTES] = strobe;
    store.put_line(addr >> 6, line, mask);
  endfunction

  function automatic bit inject(u64_t lo, u64_t hi, bit is_write);
    for (int i = 0; i < err_rules.size(); i++) begin
      err_rule_t rule;
      rule = err_rules[i];
      if ((is_write ? rule.on_write : rule.on_read) && lo <= rule.hi && hi >= rule.lo) begin
        if (rule.skip > 0) begin
          rule.skip--;
          err_rules[i] = rule;
        end else if (rule.count != 0) begin
          if (rule.count > 0) rule.count--;
          err_rules[i] = rule;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit [15:0] inject_beats(u64_t lo, u64_t hi);
    for (int i = 0; i < beat_rules.size(); i++) begin
      if (lo <= beat_rules[i].hi && hi >= beat_rules[i].lo && beat_rules[i].count != 0) begin
        if (beat_rules[i].count > 0) beat_rules[i].count--;
        return beat_masks[i];
      end
    end
    return '0;
  endfunction

  function automatic bit beat_error(int id);
    return rd_err[id] || (rd_beat[id] < 16 && rd_err_beats[id][rd_beat[id]]);
  endfunction

  function automatic longint extra_delay(u64_t lo, u64_t hi);
    longint extra = 0;
    for (int i = 0; i < wr_delays.size(); i++) begin
      delay_rule_t rule;
      rule = wr_delays[i];
      if (lo <= rule.hi && hi >= rule.lo && rule.count != 0) begin
        if (rule.count > 0) rule.count--;
        wr_delays[i] = rule;
        extra += longint'(rule.cycles);
      end
    end
    return extra;
  endfunction

  function automatic longint first_delay(u64_t addr);
    if (first_cycles == 0 || addr < first_lo || addr > first_hi) return 0;
    if (first_seen.exists(addr)) return 0;
    first_seen[addr] = 1'b1;
    return longint'(first_cycles);
  endfunction

  function automatic void note_access(u64_t lo, u64_t hi, bit is_write);
    for (int i = 0; i < watches.size(); i++) begin
      watch_t watch;
      watch = watches[i];
      if (lo <= watch.hi && hi >= watch.lo) begin
        if (is_write) watch.writes++;
        else watch.reads++;
        if (watch.first < 0) watch.first = cycle;
        watch.last = cycle;
        watches[i] = watch;
      end
    end
  endfunction

  function automatic void note_response(u64_t lo, u64_t hi);
    for (int i = 0; i < watches.size(); i++) begin
      if (lo <= watches[i].hi && hi >= watches[i].lo) watches[i].resp_last = cycle;
    end
  endfunction

  function automatic void check_request(string kind, int id, int ids, u64_t addr, int len,
                                        bit [2:0] size, bit [1:0] burst, bit [3:0] cache,
                                        bit [2:0] prot, bit busy);
    if (id >= ids) $fatal(1, "mem bfm: %s id %0d beyond %0d ids", kind, id, ids);
    if (busy) $fatal(1, "mem bfm: %s id %0d reused while outstanding", kind, id);
    if (size != 3'(SIZE_LOG2)) $fatal(1, "mem bfm: %s size %0d, expected %0d", kind, size, SIZE_LOG2);
    if (burst != 2'b01) $fatal(1, "mem bfm: %s burst %0d is not INCR", kind, burst);
    if (cache != 4'b0011) $fatal(1, "mem bfm: %s cache %b", kind, cache);
    if (prot != 3'b000) $fatal(1, "mem bfm: %s prot %b", kind, prot);
    if ((addr & u64_t'(BYTES - 1)) != 0)
      $fatal(1, "mem bfm: %s at %h not aligned to the %0d-byte beat", kind, addr, BYTES);
    if ((addr >> 12) != (burst_end(addr, len) >> 12))
      $fatal(1, "mem bfm: %s at %h len %0d crosses 4 KiB", kind, addr, len);
  endfunction

  // ===========================================================================
  // Channel engine
  // ===========================================================================

  // W beats may arrive ahead of their AW; they wait here and are matched to
  // addresses in AW order.
  assign o_wready = wready_roll;

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      // The memory is reset with the engine: outstanding work is forgotten.
      if (reset_seen) begin
        if (i_awvalid || i_wvalid || i_arvalid || i_bready || i_rready)
          $fatal(1, "mem bfm: manager valid or ready high during reset");
      end
      reset_seen <= 1'b1;
      for (int id = 0; id < IDS; id++) begin
        rd_busy[id] = 1'b0;
        wr_busy[id] = 1'b0;
        wr_pinned[id] = 1'b0;
        wr_data[id].delete();
        wr_strb[id].delete();
        wr_mark_hit[id].delete();
      end
      aw_order.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      rd_current = -1;
      b_current = -1;
      rd_outstanding = 0;
      wr_outstanding = 0;
      o_awready <= 1'b0;
      wready_roll <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid  <= 1'b0;
      o_rvalid  <= 1'b0;
    end else begin
      reset_seen <= 1'b0;

      // read address
      if (i_arvalid && o_arready) begin
        int id;
        id = int'(i_arid);
        check_request("AR", id, RD_IDS, i_araddr, int'(i_arlen), i_arsize, i_arburst, i_arcache,
                      i_arprot, rd_busy[id]);
        rd_busy[id] = 1'b1;
        rd_addr[id] = i_araddr;
        rd_len[id]  = int'(i_arlen);
        rd_beat[id] = 0;
        rd_due[id]  = cycle + latency(rd_lat_min, rd_lat_max);
        rd_err[id]  = inject(i_araddr, burst_end(i_araddr, int'(i_arlen)), 1'b0);
        rd_err_beats[id] = inject_beats(i_araddr, burst_end(i_araddr, int'(i_arlen)));
        note_access(i_araddr, burst_end(i_araddr, int'(i_arlen)), 1'b0);
        if (trace)
          $display("[%0d] mem AR id %0d addr %h len %0d%s", cycle, id, i_araddr, i_arlen,
                   rd_err[id] ? " SLVERR" : "");
        rd_outstanding++;
        rd_count++;
      end

      // write address
      if (i_awvalid && o_awready) begin
        int id;
        id = int'(i_awid);
        check_request("AW", id, WR_IDS, i_awaddr, int'(i_awlen), i_awsize, i_awburst, i_awcache,
                      i_awprot, wr_busy[id]);
        wr_busy[id]  = 1'b1;
        wr_addr[id]  = i_awaddr;
        wr_len[id]   = int'(i_awlen);
        wr_beats[id] = 0;
        wr_due[id]   = latency(wr_lat_min, wr_lat_max) +
            extra_delay(i_awaddr, burst_end(i_awaddr, int'(i_awlen))) + first_delay(i_awaddr);
        wr_err[id]   = inject(i_awaddr, burst_end(i_awaddr, int'(i_awlen)), 1'b1);
        wr_data[id].delete();
        wr_strb[id].delete();
        wr_mark_hit[id].delete();
        note_access(i_awaddr, burst_end(i_awaddr, int'(i_awlen)), 1'b1);
        if (trace)
          $display("[%0d] mem AW id %0d addr %h len %0d%s", cycle, id, i_awaddr, i_awlen,
                   wr_err[id] ? " SLVERR" : "");
        aw_order.push_back(id);
        wr_outstanding++;
        wr_count++;
      end

      // write data, matched to addresses in AW order
      if (i_wvalid && o_wready) begin
        w_data_q.push_back(i_wdata);
        w_strb_q.push_back(i_wstrb);
        w_last_q.push_back(i_wlast);
      end
      while (aw_order.size() != 0 && w_data_q.size() != 0) begin
        int id;
        bit last;
        id = aw_order[0];
        wr_data[id].push_back(w_data_q.pop_front());
        wr_strb[id].push_back(w_strb_q.pop_front());
        last = w_last_q.pop_front();
        wr_beats[id]++;
        if (last != (wr_beats[id] == wr_len[id] + 1))
          $fatal(1, "mem bfm: wlast=%0d on beat %0d of %0d (id %0d)", last, wr_beats[id],
                 wr_len[id] + 1, id);
        // the response latency counts from the last W beat
        if (last) begin
          wr_due[id] += cycle;
          void'(aw_order.pop_front());
        end
      end

      // read data handshake
      if (o_rvalid && i_rready) begin
        int id;
        id = int'(o_rid);
        if (!rd_busy[id]) $fatal(1, "mem bfm: read data for unknown id %0d", id);
        rd_beat[id]++;
        if (rd_beat[id] > rd_len[id]) begin
          last_resp = cycle;
          note_response(rd_addr[id], burst_end(rd_addr[id], rd_len[id]));
          rd_busy[id] = 1'b0;
          rd_outstanding--;
          if (rd_err[id]) err_count++;
          rd_current = -1;
        end
      end

      // write response handshake
      if (o_bvalid && i_bready) begin
        int id;
        id = int'(o_bid);
        if (!wr_busy[id]) $fatal(1, "mem bfm: write response for unknown id %0d", id);
        if (trace) $display("[%0d] mem B id %0d%s", cycle, id, wr_err[id] ? " SLVERR" : "");
        if (!wr_err[id]) begin
          for (int beat = 0; beat <= wr_len[id]; beat++)
            write_beat(beat_addr(wr_addr[id], beat), wr_data[id][beat], wr_strb[id][beat]);
        end else begin
          err_count++;
        end
        wr_busy[id] = 1'b0;
        wr_pinned[id] = 1'b0;
        wr_data[id].delete();
        wr_strb[id].delete();
        wr_outstanding--;
        last_resp = cycle;
        note_response(wr_addr[id], burst_end(wr_addr[id], wr_len[id]));
        b_current = -1;
      end

      // statistics
      stat_cycles++;
      rd_sum += rd_outstanding;
      wr_sum += wr_outstanding;
      if (rd_outstanding > rd_peak) rd_peak = rd_outstanding;
      if (wr_outstanding > wr_peak) wr_peak = wr_outstanding;

      // readies
      o_arready <= roll(arready_pct);
      o_awready <= roll(awready_pct);
      wready_roll <= roll(wready_pct) && w_data_q.size() < 16;

      // next read beat
      if (!(o_rvalid && !i_rready)) begin
        automatic int eligible[$];
        automatic int id = -1;
        for (int i = 0; i < IDS; i++) begin
          if (rd_busy[i] && rd_due[i] <= cycle) eligible.push_back(i);
        end
        if (rd_current >= 0 && rd_busy[rd_current] && !roll(interleave_pct)) id = rd_current;
        else if (eligible.size() != 0 && in_order) id = oldest(eligible, rd_due);
        else if (eligible.size() != 0) id = eligible[$urandom_range(eligible.size() - 1)];
        if (id >= 0 && roll(rvalid_pct)) begin
          rd_current = id;
          o_rvalid <= 1'b1;
          o_rid    <= 6'(id);
          o_rdata  <= beat_error(id) ? '0 : read_beat(beat_addr(rd_addr[id], rd_beat[id]));
          o_rresp  <= beat_error(id) ? RESP_SLVERR : RESP_OKAY;
          o_rlast  <= rd_beat[id] == rd_len[id];
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // next write response
      if (!(o_bvalid && !i_bready)) begin
        automatic int eligible[$];
        for (int i = 0; i < IDS; i++) begin
          if (wr_busy[i] && wr_beats[i] == wr_len[i] + 1 && wr_due[i] <= cycle && !write_held(i))
            eligible.push_back(i);
        end
        if (eligible.size() != 0 && roll(bvalid_pct)) begin
          b_current = in_order ? oldest(eligible, wr_due) :
              eligible[$urandom_range(eligible.size() - 1)];
          o_bvalid <= 1'b1;
          o_bid    <= 6'(b_current);
          o_bresp  <= wr_err[b_current] ? RESP_SLVERR : RESP_OKAY;
        end else begin
          o_bvalid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Manager handshake rules
  // ===========================================================================

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable({i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot}))
  else $fatal(1, "mem bfm: AR dropped or changed before arready");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot}))
  else $fatal(1, "mem bfm: AW dropped or changed before awready");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable({i_wdata, i_wstrb, i_wlast}))
  else $fatal(1, "mem bfm: W dropped or changed before wready");

endmodule
