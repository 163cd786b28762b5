// =============================================================================
// tb_mhj_mem_port.sv : memory port unit testbench
// =============================================================================

module tb_mhj_mem_port
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  // ===========================================================================
  // Build and client set-up
  // ===========================================================================

  localparam bit SMALL = (BUILD == BUILD_SMALL);
  localparam int NRD = NUM_RD_CLIENTS;
  localparam int NWR = NUM_WR_CLIENTS;
  localparam int SLOTS = num_slots(BUILD);
  localparam int CTXS = num_ctx(BUILD);
  localparam int DW = axi_data_w(BUILD);
  localparam int STRB_W = DW / 8;
  localparam int BEAT_LOG2 = $clog2(STRB_W);
  localparam int PAGE_BEATS = PAGE_BYTES / STRB_W;
  localparam int RD_BEATS = mhj_mem_port_pkg::RD_MAX_BYTES / STRB_W;
  localparam int LEGAL_RD_BEATS = 256 / STRB_W;
  localparam int BLOCKS = mhj_mem_port_pkg::rob_bytes(BUILD) / mhj_mem_port_pkg::BLOCK_BYTES;
  localparam int CONTROL_BLOCKS = mhj_mem_port_pkg::rd_control_blocks(BUILD);
  localparam int PAGES = mhj_pkg::scratch_pages(BUILD);
  localparam int WR_BEATS = MAX_WR_BYTES / STRB_W;
  localparam int RD_IDS = num_rd_ids(BUILD);
  localparam int WR_IDS = num_wr_ids(BUILD);

  // Caps add up to more than the ID pools, so ID exhaustion is exercised. The
  // merge tree, result writer and partitioner caps are their floors plus the
  // shared part.
  localparam int RD_CREDITS[NRD] = SMALL ? '{4, 4, 26, 16, 24, 8} : '{8, 8, 56, 40, 54, 16};
  localparam int WR_CREDITS[NWR] = SMALL ? '{4, 9, 5, 5, 8, 8} : '{8, 20, 11, 7, 16, 18};

  // ID floors and the acceptance bound of the interface specification
  localparam int RD_FLOORS[NRD] = SMALL ? '{1, 1, 3, 2, 1, 1} : '{1, 1, 4, 3, 1, 1};
  localparam int WR_FLOORS[NWR] = SMALL ? '{1, 2, 2, 2, 1, 1} : '{1, 4, 4, 4, 1, 2};
  localparam int RD_SHARED = SMALL ? 23 : 53;
  localparam int WR_SHARED = SMALL ? 7 : 16;
  localparam int WR_RESERVES[NWR] = SMALL ? '{0, 1, 0, 0, 0, 0} : '{0, 2, 0, 0, 0, 0};

  // write clients whose above_floor bit the port reads
  localparam bit [NWR-1:0] SLOT_FLOORS = NWR'((1 << WR_RESULT) | (1 << WR_CHAIN) | (1 << WR_MATCH));
  localparam int FLOOR_WAIT = 8;
  localparam bit [NRD-1:0] ARRIVAL = NRD'((1 << RD_CHAIN) | (1 << RD_MERGE));
  localparam int OWN_OUTSTANDING = mhj_scratch_pkg::OWN_OUTSTANDING;

  localparam longint WATCHDOG = 2000000;
  localparam longint KILL_LAG = 3;
  localparam int SEQ_W = 13;

  typedef logic [DW-1:0] beat_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef longint unsigned addr_key_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        rst_seen = 1'b0;
  longint                      cycle = 0;

  logic        [      NRD-1:0] rd_req_valid;
  logic        [      NRD-1:0] rd_req_ready;
  mem_req_t                    rd_req          [  NRD];
  logic        [      NRD-1:0] rd_valid;
  beat_t                       rd_data;
  logic                        rd_err;
  logic                        rd_last;
  logic        [         15:0] rd_user;
  logic        [RD_BEAT_W-1:0] rd_beat;
  logic        [          1:0] own_valid;
  page_idx_t                   own_page        [    2];
  logic        [          1:0] own_resp_valid;
  job_tag_t                    own_tag         [    2];
  logic        [          1:0] own_held;
  logic        [      NWR-1:0] wr_req_valid;
  logic        [      NWR-1:0] wr_req_ready;
  mem_req_t                    wr_req          [  NWR];
  logic        [      NWR-1:0] wr_data_valid;
  logic        [      NWR-1:0] wr_data_ready;
  beat_t                       wr_data         [  NWR];
  strb_t                       wr_strb         [  NWR];
  logic        [      NWR-1:0] wr_resp_valid;
  logic                        wr_resp_err;
  logic        [         15:0] wr_resp_user;
  logic                        win_wr_valid;
  slot_t                       win_wr_slot;
  logic                        win_wr_parity;
  ctx_t                        win_wr_ctx;
  window_t                     win_wr_win;
  window_t                     ctx_win         [ CTXS];
  page_t                       scratch_base;
  logic        [         15:0] scratch_pages;
  slot_state_t                 slot_state      [SLOTS];
  logic        [          1:0] tag_busy        [SLOTS];
  err_evt_t                    err_evt;

  logic                        awvalid;
  logic                        awready;
  logic        [          5:0] awid;
  logic        [         63:0] awaddr;
  logic        [          7:0] awlen;
  logic        [          2:0] awsize;
  logic        [          1:0] awburst;
  logic        [          3:0] awcache;
  logic        [          2:0] awprot;
  logic                        wvalid;
  logic                        wready;
  beat_t                       wdata;
  strb_t                       wstrb;
  logic                        wlast;
  logic                        bvalid;
  logic                        bready;
  logic        [          5:0] bid;
  logic        [          1:0] bresp;
  logic                        arvalid;
  logic                        arready;
  logic        [          5:0] arid;
  logic        [         63:0] araddr;
  logic        [          7:0] arlen;
  logic        [          2:0] arsize;
  logic        [          1:0] arburst;
  logic        [          3:0] arcache;
  logic        [          2:0] arprot;
  logic                        rvalid;
  logic                        rready;
  logic        [          5:0] rid;
  beat_t                       rdata;
  logic        [          1:0] rresp;
  logic                        rlast;

  always #1 clk = ~clk;

  mhj_mem_port #(
      .BUILD     (BUILD),
      .NRD       (NRD),
      .NWR       (NWR),
      .RD_CREDITS(RD_CREDITS),
      .WR_CREDITS(WR_CREDITS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rd_req_valid  (rd_req_valid),
      .o_rd_req_ready  (rd_req_ready),
      .i_rd_req        (rd_req),
      .o_rd_valid      (rd_valid),
      .o_rd_data       (rd_data),
      .o_rd_err        (rd_err),
      .o_rd_last       (rd_last),
      .o_rd_user       (rd_user),
      .o_rd_beat       (rd_beat),
      .i_wr_req_valid  (wr_req_valid),
      .o_wr_req_ready  (wr_req_ready),
      .i_wr_req        (wr_req),
      .i_wr_data_valid (wr_data_valid),
      .o_wr_data_ready (wr_data_ready),
      .i_wr_data       (wr_data),
      .i_wr_strb       (wr_strb),
      .o_wr_resp_valid (wr_resp_valid),
      .o_wr_resp_err   (wr_resp_err),
      .o_wr_resp_user  (wr_resp_user),
      .i_win_wr_valid  (win_wr_valid),
      .i_win_wr_slot   (win_wr_slot),
      .i_win_wr_parity (win_wr_parity),
      .i_win_wr_ctx    (win_wr_ctx),
      .i_win_wr_win    (win_wr_win),
      .i_ctx_win       (ctx_win),
      .i_scratch_base  (scratch_base),
      .i_scratch_pages (scratch_pages),
      .o_own_valid     (own_valid),
      .o_own_page      (own_page),
      .i_own_resp_valid(own_resp_valid),
      .i_own_tag       (own_tag),
      .i_own_held      (own_held),
      .i_slot_state    (slot_state),
      .o_tag_busy      (tag_busy),
      .o_err           (err_evt),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awcache   (awcache),
      .o_axi_awprot    (awprot),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (wready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_axi_bid       (bid),
      .i_axi_bresp     (bresp),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (araddr),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (arsize),
      .o_axi_arburst   (arburst),
      .o_axi_arcache   (arcache),
      .o_axi_arprot    (arprot),
      .i_axi_rvalid    (rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       (rid),
      .i_axi_rdata     (rdata),
      .i_axi_rresp     (rresp),
      .i_axi_rlast     (rlast)
  );

  // Every instance must see the floors and caps the testbench sets
  initial begin
    for (int client = 0; client < NRD; client++) begin
      if (u_dut.u_rd_arb.FLOORS[client] != RD_FLOORS[client] ||
          u_dut.u_rd_arb.CAPS[client] != RD_CREDITS[client] ||
          u_dut.u_rob.RD_CREDITS[client] != RD_CREDITS[client]) begin
        $fatal(1, "credits: read client %0d has floor %0d and caps %0d and %0d, not %0d and %0d",
               client, u_dut.u_rd_arb.FLOORS[client], u_dut.u_rd_arb.CAPS[client],
               u_dut.u_rob.RD_CREDITS[client], RD_FLOORS[client], RD_CREDITS[client]);
      end
    end
    for (int client = 0; client < NWR; client++) begin
      if (u_dut.u_wr_arb.FLOORS[client] != WR_FLOORS[client] ||
          u_dut.u_wr_arb.CAPS[client] != WR_CREDITS[client] ||
          u_dut.u_wr.WR_CREDITS[client] != WR_CREDITS[client]) begin
        $fatal(1, "credits: write client %0d has floor %0d and caps %0d and %0d, not %0d and %0d",
               client, u_dut.u_wr_arb.FLOORS[client], u_dut.u_wr_arb.CAPS[client],
               u_dut.u_wr.WR_CREDITS[client], WR_FLOORS[client], WR_CREDITS[client]);
      end
      if (u_dut.u_wr_arb.RESERVES[client] != WR_RESERVES[client])
        $fatal(1, "credits: write client %0d has a reserve of %0d, not %0d", client,
               u_dut.u_wr_arb.RESERVES[client], WR_RESERVES[client]);
    end
  end

  mem_port_axi_model #(
      .DW  (DW),
      .ID_W(6)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // ===========================================================================
  // Request records
  // ===========================================================================

  class item_c;
    int       client;
    bit       write;
    int       seq;
    mem_req_t req;
    int       beats;
    bit       refuse;
    int       count_before;
    beat_t    data         [$];
    strb_t    strb         [$];
    int       done_beats;
    bit       killed;
    bit       mem_err;
    bit       in_floor;
    longint   taken_cycle;
  endclass

  // Per-tag error reasons seen by the testbench
  typedef struct {
    bit window;
    bit mem;
  } reason_t;

  typedef struct {
    longint   cycle;
    job_tag_t tag;
    status_e  status;
  } event_t;

  item_c rd_pending[NRD];
  item_c wr_pending[NWR];
  item_c rd_queue[NRD][$];
  item_c wr_queue[NWR][$];
  item_c wr_data_queue[NWR][$];
  item_c rd_by_seq[NRD][int];
  item_c wr_by_seq[NWR][int];
  int rd_seq[NRD];
  int wr_seq[NWR];
  int rd_outstanding[NRD];
  int wr_outstanding[NWR];
  int rd_outstanding_max[NRD];
  int wr_outstanding_max[NWR];
  int busy_count[SLOTS][2];
  bit busy_inexact[SLOTS][2];
  bit lock[addr_key_t];
  beat_t exp_mem[addr_key_t];
  reason_t reasons[int];
  event_t events[$];
  item_c finished[$];

  int rd_issue_pct[NRD];
  int wr_issue_pct[NWR];
  int above_pct = 30;
  longint wr_resp_count[NWR] = '{default: 0};
  int rd_len_cap = RD_BEATS;
  int legal_rd_beats = LEGAL_RD_BEATS;
  int rd_beats_of[NRD] = '{default: 0};
  longint rd_accepted[NRD] = '{default: 0};
  longint block_wait_cycles = 0;
  int scratch_pct = 2;
  longint interleaved = 0;
  longint beat_order_seen = 0;
  longint scratch_pass_seen = 0;
  longint scratch_refuse_seen = 0;

  // Owner table of the scratch pages, as the page allocator would answer
  typedef struct {
    job_tag_t tag;
    bit       held;
  } owner_t;

  typedef struct {
    int     page;
    longint due;
  } lookup_t;

  owner_t tb_owner[int];
  lookup_t own_queue[2][$];
  int own_lat_max = 6;
  bit issue_enable = 1'b0;
  bit legal_only = 1'b0;
  longint killed_at[int];
  longint read_beats = 0;
  longint rd_items_done = 0;
  longint wr_items_done = 0;
  longint refused_seen = 0;
  longint mem_err_seen = 0;
  longint dropped_seen = 0;

  job_tag_t rd_tags[NRD][$];
  job_tag_t wr_tags[NWR][$];
  window_t tb_win_copy[SLOTS][2];

  function automatic int tag_key(job_tag_t tag);
    return int'(tag);
  endfunction

  function automatic job_tag_t make_tag(int slot, int epoch);
    job_tag_t tag;
    tag.slot  = slot_t'(slot);
    tag.epoch = epoch_t'(epoch);
    return tag;
  endfunction

  function automatic beat_t exp_of(addr_key_t beat_addr);
    if (exp_mem.exists(beat_addr)) return exp_mem[beat_addr];
    return u_mem.pattern(beat_addr);
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < DW / 32; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(0, 99)) < pct;
  endfunction

  // ===========================================================================
  // Firewall reference, by byte ranges
  // ===========================================================================

  function automatic bit tb_refuses(mem_req_t req, bit write);
    longint unsigned first;
    longint unsigned last;
    longint unsigned win_lo;
    longint unsigned win_hi;
    longint unsigned scr_lo;
    longint unsigned scr_hi;
    window_t         win;
    int              max_beats;
    first     = req.addr;
    last      = req.addr + longint'(unsigned'((int'(req.len) + 1) * STRB_W)) - 64'd1;
    max_beats = write ? WR_BEATS : RD_BEATS;
    if (req.addr[BEAT_LOG2-1:0] != '0) return 1'b1;
    if (int'(req.len) + 1 > max_beats) return 1'b1;
    if ((first >> 12) != (last >> 12)) return 1'b1;
    scr_lo = longint'(scratch_base) * PAGE_BYTES;
    scr_hi = scr_lo + longint'(scratch_pages) * PAGE_BYTES;
    if (req.scratch) begin
      longint unsigned page;
      if (req.host || int'(req.tag.slot) >= SLOTS) return 1'b1;
      if (first < scr_lo || first >= scr_hi) return 1'b1;
      page = (first - scr_lo) >> 12;
      if (page >= longint'(PAGES)) return 1'b1;
      if (!tb_owner.exists(int'(page))) return 1'b1;
      return !(tb_owner[int'(page)].held && tb_owner[int'(page)].tag == req.tag);
    end
    if (write && req.host) begin
      if (int'(req.ctx) >= CTXS) return 1'b1;
      win = ctx_win[int'(req.ctx)];
    end else begin
      if (int'(req.tag.slot) >= SLOTS) return 1'b1;
      win = tb_win_copy[int'(req.tag.slot)][int'(req.tag.epoch[0])];
    end
    win_lo = longint'(win.base) * PAGE_BYTES;
    win_hi = win_lo + longint'(win.size) * PAGE_BYTES;
    scr_lo = longint'(scratch_base) * PAGE_BYTES;
    scr_hi = scr_lo + longint'(scratch_pages) * PAGE_BYTES;
    if (first < win_lo || last >= win_hi) return 1'b1;
    if (last >= scr_lo && first < scr_hi) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Request generation
  // ===========================================================================

  function automatic bit try_lock(longint unsigned addr, int beats);
    addr_key_t first;
    first = addr >> BEAT_LOG2;
    for (int beat = 0; beat < beats; beat++) begin
      if (lock.exists(first + addr_key_t'(beat))) return 1'b0;
    end
    for (int beat = 0; beat < beats; beat++) lock[first+addr_key_t'(beat)] = 1'b1;
    return 1'b1;
  endfunction

  function automatic void unlock(item_c item);
    addr_key_t first;
    first = item.req.addr >> BEAT_LOG2;
    for (int beat = 0; beat < item.beats; beat++) lock.delete(first + addr_key_t'(beat));
  endfunction

  // Picks a tag, an address and a length. Most requests are legal, and the
  // rest each break one firewall rule.
  function automatic item_c make_item(int client, bit write);
    item_c           item;
    job_tag_t        tag;
    window_t         win;
    int              kind;
    int              beats;
    int              start;
    longint unsigned page;
    int              max_beats;
    item        = new();
    item.client = client;
    item.write  = write;
    max_beats   = write ? WR_BEATS : RD_BEATS;
    item.req    = '0;
    if (write ? wr_tags[client].size() == 0 : rd_tags[client].size() == 0)
      $fatal(1, "%0s client %0d issues with no tags set up", write ? "write" : "read", client);
    if (write) begin
      tag = wr_tags[client][$urandom_range(0, wr_tags[client].size()-1)];
      item.req.host = (client == WR_HOST);
    end else begin
      tag = rd_tags[client][$urandom_range(0, rd_tags[client].size()-1)];
      item.req.host = (client == RD_HOST);
    end
    if (killed_at.exists(tag_key(tag)) && !item.req.host) return null;
    item.req.tag = tag;
    item.req.ctx = ctx_t'($urandom_range(0, CTXS - 1));
    if (write && item.req.host) begin
      item.req.ctx = ctx_t'($urandom_range(0, 5));
      win = (int'(item.req.ctx) < CTXS) ? ctx_win[int'(item.req.ctx)] : '0;
    end else begin
      win = tb_win_copy[int'(tag.slot)][int'(tag.epoch[0])];
    end
    beats = legal_only ? max_beats : int'($urandom_range(1, write ? max_beats : rd_len_cap));
    if (legal_only) beats = write ? 4 : (rd_beats_of[client] != 0) ? rd_beats_of[client] : legal_rd_beats;
    kind = legal_only ? 0 : int'($urandom_range(0, 99));
    if (win.size == '0) begin
      page = 64'h3000 + 64'($urandom_range(0, 255));
    end else begin
      page = longint'(win.base) + longint'($urandom_range(0, int'(win.size) - 1));
      while (legal_only && page >= longint'(scratch_base)
             && page < longint'(scratch_base) + longint'(scratch_pages)) begin
        page = longint'(win.base) + longint'($urandom_range(0, int'(win.size) - 1));
      end
    end
    start = int'($urandom_range(0, PAGE_BEATS - beats));
    if (kind >= 84 && kind < 88) begin
      page = (longint'(win.base) + longint'(win.size) + longint'($urandom_range(0, 3))) &
          64'hF_FFFF_FFFF_FFFF;
    end else if (kind >= 88 && kind < 91) begin
      page = longint'(scratch_base) + longint'($urandom_range(0, int'(scratch_pages) - 1));
    end else if (kind >= 91 && kind < 94 && beats > 1) begin
      start = PAGE_BEATS - beats + int'($urandom_range(1, beats - 1));
    end else if (kind >= 96 && kind < 98) begin
      beats = max_beats + int'($urandom_range(1, 4));
      start = 0;
    end
    if (!legal_only && chance(scratch_pct)) begin
      item.req.scratch = 1'b1;
      if (chance(85)) begin
        page = longint'(scratch_base) + longint'($urandom_range(0, int'(scratch_pages) - 1));
      end
    end
    item.req.addr = (page << 12) + longint'(start * STRB_W);
    if (kind >= 94 && kind < 96) item.req.addr = item.req.addr + 64'(8 * $urandom_range(1, 7));
    item.req.len = 8'(beats - 1);
    item.beats   = beats;
    if (!try_lock(item.req.addr, beats)) return null;
    item.refuse = tb_refuses(item.req, write);
    if (write) begin
      for (int beat = 0; beat < beats; beat++) begin
        item.data.push_back(random_beat());
        item.strb.push_back(chance(70) ? '1 : strb_t'({$urandom(), $urandom()}));
      end
      item.seq = wr_seq[client];
      wr_seq[client] = (wr_seq[client] + 1) % (1 << SEQ_W);
    end else begin
      item.seq = rd_seq[client];
      rd_seq[client] = (rd_seq[client] + 1) % (1 << SEQ_W);
    end
    item.req.user = {3'(client), SEQ_W'(item.seq)};
    item.req.above_floor = write && !legal_only && chance(above_pct);
    return item;
  endfunction

  // ===========================================================================
  // Floor and shared counts
  // ===========================================================================

  // The counts of the interface specification, section 14.2, kept from the
  // handshakes and responses seen here. A killed request's discarded response
  // is not seen, so the counts stop at the first kill. Releases seen in a cycle
  // are applied after its handshakes, as the port's registered room does.
  int rd_floor_held[NRD];
  int rd_shared_held[NRD];
  int wr_floor_held[NWR];
  int wr_shared_held[NWR];
  int rd_shared_total = 0;
  int wr_shared_total = 0;
  bit share_model_on = 1'b1;
  item_c release_q[$];

  function automatic bit floor_open(int client, bit write);
    return write ? wr_floor_held[client] < WR_FLOORS[client]
                 : rd_floor_held[client] < RD_FLOORS[client];
  endfunction

  function automatic bit marked_above(item_c item);
    return item.write && item.req.above_floor && SLOT_FLOORS[item.client];
  endfunction

  // Write reserves of the other clients that they do not hold
  function automatic int unused_reserves(int client);
    int sum;
    sum = 0;
    for (int other = 0; other < NWR; other++) begin
      if (other != client && wr_shared_held[other] < WR_RESERVES[other])
        sum += WR_RESERVES[other] - wr_shared_held[other];
    end
    return sum;
  endfunction

  function automatic void share_take(item_c item);
    int client;
    client = item.client;
    if (!share_model_on) return;
    item.in_floor = !marked_above(item) && floor_open(client, item.write);
    if (item.in_floor) begin
      if (item.write) wr_floor_held[client]++;
      else rd_floor_held[client]++;
      return;
    end
    if (item.write) begin
      if (wr_shared_held[client] >= WR_CREDITS[client] - WR_FLOORS[client] ||
          wr_shared_total + unused_reserves(client) >= WR_SHARED)
        $fatal(1,
               "write client %0d accepted above its share: %0d of %0d, part %0d and %0d reserved of %0d",
               client, wr_shared_held[client], WR_CREDITS[client] - WR_FLOORS[client],
               wr_shared_total, unused_reserves(client), WR_SHARED);
      wr_shared_held[client]++;
      wr_shared_total++;
    end else begin
      if (rd_shared_held[client] >= RD_CREDITS[client] - RD_FLOORS[client] ||
          rd_shared_total >= RD_SHARED)
        $fatal(1, "read client %0d accepted above its share: %0d of %0d, part %0d of %0d", client,
               rd_shared_held[client], RD_CREDITS[client] - RD_FLOORS[client], rd_shared_total,
               RD_SHARED);
      rd_shared_held[client]++;
      rd_shared_total++;
    end
  endfunction

  function automatic void share_release(item_c item);
    int client;
    client = item.client;
    if (!share_model_on) return;
    if (item.write && item.in_floor) wr_floor_held[client]--;
    else if (item.write) begin
      wr_shared_held[client]--;
      wr_shared_total--;
    end else if (item.in_floor) rd_floor_held[client]--;
    else begin
      rd_shared_held[client]--;
      rd_shared_total--;
    end
  endfunction

  function automatic void share_clear();
    for (int client = 0; client < NRD; client++) begin
      rd_floor_held[client]  = 0;
      rd_shared_held[client] = 0;
    end
    for (int client = 0; client < NWR; client++) begin
      wr_floor_held[client]  = 0;
      wr_shared_held[client] = 0;
    end
    rd_shared_total = 0;
    wr_shared_total = 0;
    release_q.delete();
  endfunction

  // ===========================================================================
  // Accounting helpers
  // ===========================================================================

  function automatic bit late_for_kill(job_tag_t tag);
    return killed_at.exists(tag_key(tag)) && cycle > killed_at[tag_key(tag)] + KILL_LAG;
  endfunction

  function automatic bit counted(item_c item);
    return !(item.write && item.req.host) && int'(item.req.tag.slot) < SLOTS;
  endfunction

  function automatic void note_reason(item_c item);
    reason_t reason;
    if (item.req.host) return;
    if (!item.refuse && !item.mem_err) return;
    if (reasons.exists(tag_key(item.req.tag))) reason = reasons[tag_key(item.req.tag)];
    else reason = '{window: 1'b0, mem: 1'b0};
    if (item.refuse) reason.window = 1'b1;
    if (item.mem_err) reason.mem = 1'b1;
    reasons[tag_key(item.req.tag)] = reason;
  endfunction

  // A write that never completes leaves its bytes undefined, so the memory's
  // content becomes the expectation.
  function automatic void resync(item_c item);
    addr_key_t first;
    first = item.req.addr >> BEAT_LOG2;
    for (int beat = 0; beat < item.beats; beat++) begin
      exp_mem[first+addr_key_t'(beat)] = u_mem.peek(first + addr_key_t'(beat));
    end
  endfunction

  // Cause of an item that never completes, from what the memory saw.
  function automatic void note_unfinished(item_c item);
    if (!item.refuse && u_mem.count_of(item.req.addr) > item.count_before)
      item.mem_err = u_mem.err_of(item.req.addr);
    note_reason(item);
  endfunction

  function automatic void accept(item_c item);
    share_take(item);
    item.taken_cycle  = cycle;
    item.count_before = u_mem.count_of(item.req.addr);
    item.killed = killed_at.exists(tag_key(item.req.tag)) && !item.req.host;
    if (!item.write) begin
      addr_key_t first;
      first = item.req.addr >> BEAT_LOG2;
      for (int beat = 0; beat < item.beats; beat++) begin
        item.data.push_back(exp_of(first + addr_key_t'(beat)));
      end
      rd_queue[item.client].push_back(item);
      rd_by_seq[item.client][item.seq] = item;
      rd_accepted[item.client]++;
      if (!item.killed) rd_outstanding[item.client]++;
      if (rd_outstanding[item.client] > rd_outstanding_max[item.client])
        rd_outstanding_max[item.client] = rd_outstanding[item.client];
    end else begin
      wr_queue[item.client].push_back(item);
      wr_data_queue[item.client].push_back(item);
      wr_by_seq[item.client][item.seq] = item;
      if (!item.killed) wr_outstanding[item.client]++;
      if (wr_outstanding[item.client] > wr_outstanding_max[item.client])
        wr_outstanding_max[item.client] = wr_outstanding[item.client];
    end
    if (counted(item)) begin
      busy_count[int'(item.req.tag.slot)][int'(item.req.tag.epoch[0])]++;
      if (item.killed) busy_inexact[int'(item.req.tag.slot)][int'(item.req.tag.epoch[0])] = 1'b1;
    end
  endfunction

  // Issue count at the memory must match the firewall verdict.
  function automatic void finish(item_c item);
    int issued;
    issued = u_mem.count_of(item.req.addr) - item.count_before;
    if (issued != (item.refuse ? 0 : 1))
      $fatal(
          1,
          "%0s client %0d seq %0d at %h: issued %0d times, refusal expected %0d",
          item.write ? "write" : "read",
          item.client,
          item.seq,
          item.req.addr,
          issued,
          item.refuse
      );
    unlock(item);
    release_q.push_back(item);
    if (counted(item)) busy_count[int'(item.req.tag.slot)][int'(item.req.tag.epoch[0])]--;
    if (item.refuse) refused_seen++;
    if (item.mem_err) mem_err_seen++;
    if (item.req.scratch && item.refuse) scratch_refuse_seen++;
    if (item.req.scratch && !item.refuse) scratch_pass_seen++;
    note_reason(item);
  endfunction

  // ===========================================================================
  // Monitors and client drivers
  // ===========================================================================

  task automatic check_read_beat(int client);
    item_c item;
    int    seq;
    seq = int'(rd_user[SEQ_W-1:0]);
    if (int'(rd_user[15:SEQ_W]) != client)
      $fatal(1, "read beat for client %0d has user %h", client, rd_user);
    if (!rd_by_seq[client].exists(seq)) $fatal(1, "read beat with unknown user %h", rd_user);
    item = rd_by_seq[client][seq];
    if (int'(rd_beat) != item.done_beats % (1 << RD_BEAT_W))
      $fatal(
          1,
          "client %0d: read seq %0d beat index %0d, expected %0d",
          client,
          seq,
          rd_beat,
          item.done_beats
      );

    // Arrival-order clients may see the beats of their reads interleaved.
    if (ARRIVAL[client]) begin
      foreach (rd_queue[client][index]) begin
        item_c other;
        other = rd_queue[client][index];
        if (other != item && other.done_beats > 0 && other.done_beats < other.beats) interleaved++;
      end
    end
    while (!ARRIVAL[client] && rd_queue[client].size() > 0 && rd_queue[client][0] != item) begin
      if (!rd_queue[client][0].killed)
        $fatal(
            1,
            "client %0d: read seq %0d delivered ahead of seq %0d",
            client,
            seq,
            rd_queue[client][0].seq
        );
      dropped_seen++;
      rd_by_seq[client].delete(rd_queue[client][0].seq);
      void'(rd_queue[client].pop_front());
    end
    if (rd_queue[client].size() == 0) $fatal(1, "client %0d: read seq %0d not queued", client, seq);
    if (item.killed && late_for_kill(item.req.tag))
      $fatal(1, "client %0d: read seq %0d of a killed tag delivered", client, seq);
    if (rd_last != (item.done_beats == item.beats - 1))
      $fatal(
          1,
          "client %0d: read seq %0d last %0d on beat %0d of %0d",
          client,
          seq,
          rd_last,
          item.done_beats,
          item.beats
      );
    if (item.done_beats == 0 && !item.refuse) item.mem_err = u_mem.err_of(item.req.addr);
    if (rd_err != (item.refuse || item.mem_err))
      $fatal(
          1,
          "client %0d: read seq %0d at %h err %0d, refusal %0d memory error %0d",
          client,
          seq,
          item.req.addr,
          rd_err,
          item.refuse,
          item.mem_err
      );
    if (item.refuse && rd_data != '0)
      $fatal(1, "client %0d: refused read seq %0d has data", client, seq);
    if (!rd_err && rd_data != item.data[item.done_beats])
      $fatal(
          1,
          "client %0d: read seq %0d beat %0d at %h data mismatch",
          client,
          seq,
          item.done_beats,
          item.req.addr
      );
    item.done_beats++;
    read_beats++;
    if (item.done_beats == item.beats) begin
      int index;
      finish(item);
      index = -1;
      foreach (rd_queue[client][position]) if (rd_queue[client][position] == item) index = position;
      rd_queue[client].delete(index);
      rd_by_seq[client].delete(seq);
      if (!item.killed) rd_outstanding[client]--;
      rd_items_done++;
      finished.push_back(item);
    end
  endtask

  task automatic check_write_resp(int client);
    item_c item;
    int    seq;
    int    index;
    seq = int'(wr_resp_user[SEQ_W-1:0]);
    if (int'(wr_resp_user[15:SEQ_W]) != client) $fatal(1, "write response user %h", wr_resp_user);
    if (!wr_by_seq[client].exists(seq))
      $fatal(1, "write response with unknown user %h", wr_resp_user);
    item = wr_by_seq[client][seq];
    if (item.killed && late_for_kill(item.req.tag))
      $fatal(1, "client %0d: write seq %0d of a killed tag answered", client, seq);
    if (item.done_beats != item.beats)
      $fatal(
          1,
          "client %0d: write seq %0d answered after %0d of %0d beats",
          client,
          seq,
          item.done_beats,
          item.beats
      );
    if (!item.refuse) item.mem_err = u_mem.err_of(item.req.addr);
    if (wr_resp_err != (item.refuse || item.mem_err))
      $fatal(
          1,
          "client %0d: write seq %0d at %h err %0d, refusal %0d memory error %0d",
          client,
          seq,
          item.req.addr,
          wr_resp_err,
          item.refuse,
          item.mem_err
      );
    if (!wr_resp_err) begin
      addr_key_t first;
      first = item.req.addr >> BEAT_LOG2;
      for (int beat = 0; beat < item.beats; beat++) begin
        beat_t merged;
        merged = exp_of(first + addr_key_t'(beat));
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (item.strb[beat][lane]) merged[8*lane+:8] = item.data[beat][8*lane+:8];
        end
        exp_mem[first+addr_key_t'(beat)] = merged;
      end
    end
    finish(item);
    wr_resp_count[client]++;
    index = -1;
    foreach (wr_queue[client][position]) if (wr_queue[client][position] == item) index = position;
    wr_queue[client].delete(index);
    wr_by_seq[client].delete(seq);
    if (!item.killed) wr_outstanding[client]--;
    wr_items_done++;
    finished.push_back(item);
  endtask

  task automatic check_quiet();
    if (rd_valid != '0 || wr_resp_valid != '0 || rd_req_ready != '0 || wr_req_ready != '0
        || wr_data_ready != '0 || awvalid || wvalid || arvalid || rready || bready || err_evt.valid
        || own_valid != '0)
      $fatal(1, "output active during reset");
  endtask

  task automatic check_busy();
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int parity = 0; parity < 2; parity++) begin
        if (!busy_inexact[slot][parity] && tag_busy[slot][parity] != (busy_count[slot][parity] != 0))
          $fatal(
              1,
              "tag busy [%0d][%0d] is %0d with %0d requests in the port",
              slot,
              parity,
              tag_busy[slot][parity],
              busy_count[slot][parity]
          );
      end
    end
  endtask

  task automatic check_credits();
    for (int client = 0; client < NRD; client++) begin
      if (rd_outstanding[client] > RD_CREDITS[client])
        $fatal(
            1,
            "read client %0d has %0d outstanding over %0d credits",
            client,
            rd_outstanding[client],
            RD_CREDITS[client]
        );
    end
    for (int client = 0; client < NWR; client++) begin
      if (wr_outstanding[client] > WR_CREDITS[client])
        $fatal(
            1,
            "write client %0d has %0d outstanding over %0d credits",
            client,
            wr_outstanding[client],
            WR_CREDITS[client]
        );
    end
  endtask

  task automatic note_event();
    event_t entry;
    entry.cycle  = cycle;
    entry.tag    = err_evt.tag;
    entry.status = err_evt.status;
    if (late_for_kill(err_evt.tag))
      $fatal(1, "error event for killed tag %0d/%0d", err_evt.tag.slot, err_evt.tag.epoch);
    events.push_back(entry);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);

    rst_seen <= !rst_n;
    if (!rst_n) begin
      if (rst_seen) check_quiet();

      // Only a request staged for the first cycle after reset is driven.
      for (int client = 0; client < NRD; client++) begin
        rd_req_valid[client] <= (rd_pending[client] != null);
        if (rd_pending[client] != null) rd_req[client] <= rd_pending[client].req;
      end
      wr_req_valid   <= '0;
      wr_data_valid  <= '0;
      own_resp_valid <= '0;
      own_queue[0].delete();
      own_queue[1].delete();
    end else begin
      check_busy();
      check_credits();
      if (u_dut.u_rd_arb.short_blocks != '0) block_wait_cycles++;

      // Owner lookups, answered in order after a random delay
      for (int port = 0; port < 2; port++) begin
        own_resp_valid[port] <= 1'b0;
        if (own_queue[port].size() > 0 && own_queue[port][0].due <= cycle) begin
          lookup_t lookup;
          lookup = own_queue[port].pop_front();
          own_resp_valid[port] <= 1'b1;
          own_tag[port] <= tb_owner.exists(lookup.page) ? tb_owner[lookup.page].tag : '0;
          own_held[port] <= tb_owner.exists(lookup.page) && tb_owner[lookup.page].held;
        end
        if (own_valid[port]) begin
          longint due;
          due = cycle + longint'($urandom_range(1, own_lat_max));
          if (own_queue[port].size() > 0 && own_queue[port][$].due > due)
            due = own_queue[port][$].due;
          own_queue[port].push_back('{page: int'(own_page[port]), due: due});
          if (own_queue[port].size() > OWN_OUTSTANDING)
            $fatal(1, "owner lookups on port %0d exceed %0d open", port, OWN_OUTSTANDING);
        end
      end

      // Deliveries and responses seen this cycle
      for (int client = 0; client < NRD; client++) if (rd_valid[client]) check_read_beat(client);
      for (int client = 0; client < NWR; client++)
      if (wr_resp_valid[client]) check_write_resp(client);
      if (err_evt.valid) note_event();

      // Write data pulled this cycle
      for (int client = 0; client < NWR; client++) begin
        if (wr_data_valid[client] && wr_data_ready[client]) begin
          item_c item;
          item = wr_data_queue[client][0];
          item.done_beats++;
          if (item.done_beats == item.beats) void'(wr_data_queue[client].pop_front());
        end
      end

      // Request handshakes
      for (int client = 0; client < NRD; client++) begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          accept(rd_pending[client]);
          rd_pending[client] = null;
        end
      end
      for (int client = 0; client < NWR; client++) begin
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          accept(wr_pending[client]);
          wr_pending[client] = null;
        end
      end
      while (release_q.size() > 0) share_release(release_q.pop_front());

      // New requests
      for (int client = 0; client < NRD; client++) begin
        if (rd_pending[client] == null && issue_enable && chance(rd_issue_pct[client]))
          rd_pending[client] = make_item(client, 1'b0);
        rd_req_valid[client] <= (rd_pending[client] != null);
        if (rd_pending[client] != null) rd_req[client] <= rd_pending[client].req;
      end
      for (int client = 0; client < NWR; client++) begin
        if (wr_pending[client] == null && issue_enable && chance(wr_issue_pct[client]))
          wr_pending[client] = make_item(client, 1'b1);
        wr_req_valid[client] <= (wr_pending[client] != null);
        if (wr_pending[client] != null) wr_req[client] <= wr_pending[client].req;
      end

      // Write data of the oldest accepted burst is always presented.
      for (int client = 0; client < NWR; client++) begin
        wr_data_valid[client] <= (wr_data_queue[client].size() > 0);
        if (wr_data_queue[client].size() > 0) begin
          item_c item;
          item = wr_data_queue[client][0];
          wr_data[client] <= item.data[item.done_beats];
          wr_strb[client] <= item.strb[item.done_beats];
        end
      end
    end
  end

  // ===========================================================================
  // Floor waits
  // ===========================================================================

  // Cycles a request has waited while its client held fewer than its floor.
  int rd_floor_wait[NRD];
  int wr_floor_wait[NWR];
  int rd_floor_wait_max[NRD];
  int wr_floor_wait_max[NWR];

  always @(posedge clk) begin
    for (int client = 0; client < NRD; client++) begin
      if (!rst_n || !rd_req_valid[client] || rd_req_ready[client]) begin
        rd_floor_wait[client] = 0;
      end else if (rd_outstanding[client] < RD_FLOORS[client]) begin
        rd_floor_wait[client]++;
        if (rd_floor_wait[client] > rd_floor_wait_max[client])
          rd_floor_wait_max[client] = rd_floor_wait[client];
      end
    end
    for (int client = 0; client < NWR; client++) begin
      if (!rst_n || !wr_req_valid[client] || wr_req_ready[client]) begin
        wr_floor_wait[client] = 0;
      end else if (wr_outstanding[client] < WR_FLOORS[client] &&
                   !(wr_req[client].above_floor && SLOT_FLOORS[client])) begin
        wr_floor_wait[client]++;
        if (wr_floor_wait[client] > wr_floor_wait_max[client])
          wr_floor_wait_max[client] = wr_floor_wait[client];
      end
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic clear_clients();
    for (int client = 0; client < NRD; client++) begin
      rd_pending[client] = null;
      rd_queue[client].delete();
      rd_by_seq[client].delete();
      rd_outstanding[client] = 0;
    end
    for (int client = 0; client < NWR; client++) begin
      wr_pending[client] = null;
      wr_queue[client].delete();
      wr_data_queue[client].delete();
      wr_by_seq[client].delete();
      wr_outstanding[client] = 0;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      busy_count[slot][0]   = 0;
      busy_count[slot][1]   = 0;
      busy_inexact[slot][0] = 1'b0;
      busy_inexact[slot][1] = 1'b0;
    end
    lock.delete();
    share_clear();
  endtask

  task automatic set_window(int slot, int parity, longint base, longint size);
    @(negedge clk);
    win_wr_valid  = 1'b1;
    win_wr_slot   = slot_t'(slot);
    win_wr_parity = parity[0];
    win_wr_ctx    = ctx_t'(slot);
    win_wr_win    = '{base: page_t'(base), size: page_t'(size)};
    tb_win_copy[slot][parity] = win_wr_win;
    @(negedge clk);
    win_wr_valid = 1'b0;
  endtask

  task automatic set_windows(longint shift);
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int parity = 0; parity < 2; parity++) begin
        set_window(slot, parity, 64'h1000 + shift + longint'(unsigned'((2 * slot + parity) * 'h20)),
                   64'h30);
      end
    end
  endtask

  task automatic run(int cycles);
    issue_enable = 1'b1;
    repeat (cycles) @(posedge clk);
    issue_enable = 1'b0;
  endtask

  function automatic int pending_items();
    int count;
    count = 0;
    for (int client = 0; client < NRD; client++) begin
      if (rd_pending[client] != null) count++;
      foreach (rd_queue[client][index]) if (!rd_queue[client][index].killed) count++;
    end
    for (int client = 0; client < NWR; client++) begin
      if (wr_pending[client] != null) count++;
      foreach (wr_queue[client][index]) if (!wr_queue[client][index].killed) count++;
    end
    return count;
  endfunction

  task automatic drain();
    longint start;
    start = cycle;
    issue_enable = 1'b0;
    while (pending_items() != 0 || u_mem.rd_outstanding != 0 || u_mem.wr_outstanding != 0
           || u_mem.resps.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "drain did not finish, %0d items left", pending_items());
    end
    repeat (20) @(posedge clk);
  endtask

  // Reset in mid-traffic, with a read presented in the first cycle after it.
  task automatic do_reset(int cycles);
    item_c  item;
    longint start;
    @(negedge clk);
    rst_n = 1'b0;

    // Reset empties the window copies, which are written again afterwards.
    for (int client = 0; client < NRD; client++) begin
      foreach (rd_queue[client][index]) note_unfinished(rd_queue[client][index]);
    end
    for (int client = 0; client < NWR; client++) begin
      foreach (wr_queue[client][index]) begin
        note_unfinished(wr_queue[client][index]);
        resync(wr_queue[client][index]);
      end
    end
    clear_clients();
    for (int slot = 0; slot < SLOTS; slot++) begin
      tb_win_copy[slot][0] = '0;
      tb_win_copy[slot][1] = '0;
    end
    repeat (cycles - 1) @(negedge clk);

    legal_only = 1'b1;
    item = null;
    while (item == null) item = make_item(RD_SCHED, 1'b0);
    legal_only = 1'b0;
    rd_pending[RD_SCHED] = item;
    @(negedge clk);
    rst_n = 1'b1;

    start = cycle;
    while (rd_pending[RD_SCHED] == item) begin
      @(posedge clk);
      if (cycle - start > 4) $fatal(1, "request presented after reset not taken");
    end
    while (rd_by_seq[RD_SCHED].exists(
        item.seq
    )) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "request presented after reset not answered");
    end
  endtask

  task automatic kill(int slot, int epoch);
    @(negedge clk);
    share_model_on = 1'b0;
    slot_state[slot].kill = 1'b1;
    slot_state[slot].kill_epoch = epoch_t'(epoch);
    killed_at[tag_key(make_tag(slot, epoch))] = cycle;
    for (int client = 0; client < NRD; client++) begin
      foreach (rd_queue[client][index]) begin
        item_c item;
        item = rd_queue[client][index];
        if (item.req.tag == make_tag(slot, epoch) && !item.req.host && !item.killed) begin
          item.killed = 1'b1;
          rd_outstanding[client]--;
          busy_inexact[slot][epoch%2] = 1'b1;
        end
      end
    end
    for (int client = 0; client < NWR; client++) begin
      foreach (wr_queue[client][index]) begin
        item_c item;
        item = wr_queue[client][index];
        if (item.req.tag == make_tag(slot, epoch) && !item.req.host && !item.killed) begin
          item.killed = 1'b1;
          wr_outstanding[client]--;
          busy_inexact[slot][epoch%2] = 1'b1;
        end
      end
    end
  endtask

  // Every live tag with an error has an event, and every event has a cause.
  task automatic check_events();
    bit seen[int];
    for (int client = 0; client < NRD; client++) begin
      foreach (rd_queue[client][index]) note_unfinished(rd_queue[client][index]);
    end
    for (int client = 0; client < NWR; client++) begin
      foreach (wr_queue[client][index]) note_unfinished(wr_queue[client][index]);
    end
    foreach (events[index]) begin
      int key;
      key = tag_key(events[index].tag);
      seen[key] = 1'b1;
      if (!reasons.exists(key))
        $fatal(
            1,
            "error event for tag %0d/%0d without a cause",
            events[index].tag.slot,
            events[index].tag.epoch
        );
      if (events[index].status == ST_WINDOW && !reasons[key].window)
        $fatal(
            1,
            "window event for tag %0d/%0d without a refusal",
            events[index].tag.slot,
            events[index].tag.epoch
        );
      if (events[index].status == ST_MEM_ERROR && !reasons[key].mem)
        $fatal(
            1,
            "memory error event for tag %0d/%0d without an error response",
            events[index].tag.slot,
            events[index].tag.epoch
        );
      if (events[index].status != ST_WINDOW && events[index].status != ST_MEM_ERROR)
        $fatal(1, "unexpected status %0d", events[index].status);
    end
    foreach (reasons[key]) begin
      if (!killed_at.exists(key) && !seen.exists(key))
        $fatal(1, "tag %0d had an error but no event", key);
    end
  endtask

  task automatic check_memory();
    for (int client = 0; client < NWR; client++) begin
      foreach (wr_queue[client][index]) resync(wr_queue[client][index]);
    end
    foreach (exp_mem[beat_addr]) begin
      if (u_mem.peek(beat_addr) != exp_mem[beat_addr])
        $fatal(1, "memory at beat %h differs from the expected image", beat_addr);
    end
  endtask

  task automatic check_idle();
    int free_blocks;
    int free_control;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tag_busy[slot] != 2'b00) $fatal(1, "slot %0d still busy after drain", slot);
    end
    // Every reorder block of each pool is back: returned, prefetched or never
    // used.
    free_blocks = int'(u_dut.u_rob.u_blocks.ret_count) + int'(u_dut.u_rob.u_blocks.count_r)
                + BLOCKS - int'(u_dut.u_rob.u_blocks.hwm_r);
    free_control = int'(u_dut.u_rob.u_control_blocks.ret_count)
                 + int'(u_dut.u_rob.u_control_blocks.count_r)
                 + CONTROL_BLOCKS - int'(u_dut.u_rob.u_control_blocks.hwm_r);
    if (free_blocks != BLOCKS || free_control != CONTROL_BLOCKS)
      $fatal(1, "%0d of %0d stream and %0d of %0d control blocks free after drain", free_blocks,
             BLOCKS, free_control, CONTROL_BLOCKS);
  endtask

  // Scratch pages held by live tags, by other tags, stale entries and pages
  // never drawn
  task automatic set_owners();
    job_tag_t used[$];
    tb_owner.delete();
    used = SMALL ?
    '{make_tag(0, 10), make_tag(1, 20)}
    :
    '{make_tag(0, 10), make_tag(1, 20), make_tag(2, 30)};
    for (int page = 0; page < int'(scratch_pages); page++) begin
      int kind;
      kind = int'($urandom_range(0, 99));
      if (kind < 50) begin
        tb_owner[page] = '{tag: used[$urandom_range(0, used.size()-1)], held: 1'b1};
      end else if (kind < 65) begin
        tb_owner[page] = '{tag: make_tag(SLOTS - 1, 77), held: 1'b1};
      end else if (kind < 85) begin
        tb_owner[page] = '{tag: used[$urandom_range(0, used.size()-1)], held: 1'b0};
      end
    end
  endtask

  // A client requests while it has a tag that has not been killed. Host
  // requests are never killed.
  function automatic bit requesting(int client, bit write);
    job_tag_t tags[$];
    if (write ? client == WR_HOST : client == RD_HOST) return 1'b1;
    tags = write ? wr_tags[client] : rd_tags[client];
    foreach (tags[index]) begin
      if (!killed_at.exists(tag_key(tags[index]))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Floors of the requesting clients plus what the shared part lets their caps
  // take above them. Clients without a reserve share the write part less
  // every reserve, and those with one take the rest.
  function automatic int reachable_ids(bit write);
    int floors;
    int above;
    int open_above;
    int reserved;
    int shared;
    floors     = 0;
    above      = 0;
    open_above = 0;
    reserved   = 0;
    shared     = write ? WR_SHARED : RD_SHARED;
    for (int client = 0; client < NWR && write; client++) reserved += WR_RESERVES[client];
    for (int client = 0; client < (write ? NWR : NRD); client++) begin
      if (!requesting(client, write)) continue;
      if (write) begin
        floors += WR_FLOORS[client];
        if (WR_RESERVES[client] == 0) open_above += WR_CREDITS[client] - WR_FLOORS[client];
        else above += WR_CREDITS[client] - WR_FLOORS[client];
      end else begin
        floors += RD_FLOORS[client];
        open_above += RD_CREDITS[client] - RD_FLOORS[client];
      end
    end
    if (open_above > shared - reserved) open_above = shared - reserved;
    above += open_above;
    return floors + ((above < shared) ? above : shared);
  endfunction

  // Many long reads and writes must reach every ID that the floors of idle
  // clients leave.
  task automatic fill_ids();
    int rd_expected;
    int wr_expected;
    rd_expected = reachable_ids(1'b0);
    wr_expected = reachable_ids(1'b1);
    u_mem.lat_min = 380;
    u_mem.lat_max = 400;
    u_mem.rd_outstanding_max = 0;
    u_mem.wr_outstanding_max = 0;
    for (int client = 0; client < NRD; client++) rd_issue_pct[client] = 100;
    for (int client = 0; client < NWR; client++) wr_issue_pct[client] = 100;
    legal_only = 1'b1;
    run(1500);
    legal_only = 1'b0;
    drain();
    if (u_mem.rd_outstanding_max != rd_expected)
      $fatal(1, "%0d read IDs in use at once, expected %0d", u_mem.rd_outstanding_max, rd_expected);
    if (u_mem.wr_outstanding_max != wr_expected)
      $fatal(
          1, "%0d write IDs in use at once, expected %0d", u_mem.wr_outstanding_max, wr_expected
      );
    $display("fill: %0d of %0d read and %0d of %0d write IDs outstanding at once",
             u_mem.rd_outstanding_max, RD_IDS, u_mem.wr_outstanding_max, WR_IDS);
  endtask

  // The merge tree fills the read shared part and the partitioner the write
  // shared part up to the result writer's reserve. Column reads and result
  // writes must then reach their floors, each request waiting no longer than
  // the specification's bound, and result writes may add the reserve.
  task automatic floor_under_load();
    longint start;
    longint rd_reached;
    longint wr_reached;
    int     bound;
    u_mem.lat_min      = 1500;
    u_mem.lat_max      = 1500;
    u_mem.ar_ready_pct = 100;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.err_page.delete();
    rd_issue_pct = '{0, 0, 0, 0, 100, 0};
    wr_issue_pct = '{0, 0, 0, 0, 0, 100};
    legal_only = 1'b1;
    issue_enable = 1'b1;
    start = cycle;
    while (cycle - start < 1000 && (int'(u_dut.u_rd_arb.shared_r) != RD_SHARED ||
                                    int'(u_dut.u_wr_arb.shared_r) != WR_SHARED - WR_RESERVES[WR_RESULT])) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (int'(u_dut.u_rd_arb.shared_r) != RD_SHARED || int'(u_dut.u_wr_arb.shared_r) != WR_SHARED - WR_RESERVES[WR_RESULT])
      $fatal(
          1,
          "shared parts not full: read %0d of %0d, write %0d of %0d",
          u_dut.u_rd_arb.shared_r,
          RD_SHARED,
          u_dut.u_wr_arb.shared_r,
          WR_SHARED - WR_RESERVES[WR_RESULT]
      );
    if (rd_outstanding[RD_MERGE] != RD_FLOORS[RD_MERGE] + RD_SHARED)
      $fatal(1, "merge reads hold %0d", rd_outstanding[RD_MERGE]);

    for (int client = 0; client < NRD; client++) rd_floor_wait_max[client] = 0;
    for (int client = 0; client < NWR; client++) wr_floor_wait_max[client] = 0;
    rd_issue_pct[RD_COL]    = 100;
    wr_issue_pct[WR_RESULT] = 100;
    start                   = cycle;
    rd_reached              = 0;
    wr_reached              = 0;
    while (cycle - start < 100) begin
      @(posedge clk);
      if (rd_reached == 0 && rd_outstanding[RD_COL] >= RD_FLOORS[RD_COL]) rd_reached = cycle;
      if (wr_reached == 0 && wr_outstanding[WR_RESULT] >= WR_FLOORS[WR_RESULT]) wr_reached = cycle;
    end
    if (rd_outstanding[RD_COL] != RD_FLOORS[RD_COL] ||
        wr_outstanding[WR_RESULT] < WR_FLOORS[WR_RESULT] ||
        wr_outstanding[WR_RESULT] > WR_FLOORS[WR_RESULT] + WR_RESERVES[WR_RESULT])
      $fatal(
          1,
          "column reads hold %0d and result writes %0d while the shared parts are full",
          rd_outstanding[RD_COL],
          wr_outstanding[WR_RESULT]
      );
    issue_enable = 1'b0;
    legal_only = 1'b0;

    // two cycles of the testbench's own between one acceptance and the next request
    bound = RD_FLOORS[RD_COL] * (FLOOR_WAIT + 2);
    if (rd_reached == 0 || rd_reached - start > bound)
      $fatal(
          1,
          "column reads reached their floor after %0d cycles, bound %0d",
          rd_reached - start,
          bound
      );
    bound = WR_FLOORS[WR_RESULT] * (FLOOR_WAIT + 2);
    if (wr_reached == 0 || wr_reached - start > bound)
      $fatal(
          1,
          "result writes reached their floor after %0d cycles, bound %0d",
          wr_reached - start,
          bound
      );
    if (rd_floor_wait_max[RD_COL] > FLOOR_WAIT || wr_floor_wait_max[WR_RESULT] > FLOOR_WAIT)
      $fatal(
          1,
          "a request below its floor waited %0d (read) and %0d (write) cycles",
          rd_floor_wait_max[RD_COL],
          wr_floor_wait_max[WR_RESULT]
      );
    $display(
        "floors reached in %0d (column reads) and %0d (result writes) cycles, longest wait %0d and %0d",
        rd_reached - start, wr_reached - start, rd_floor_wait_max[RD_COL],
        wr_floor_wait_max[WR_RESULT]);
    drain();
  endtask

  // Offers one legal write of a client with the given above_floor bit and
  // returns the cycles until the port takes it, or -1 after the limit.
  task automatic offer_write(int client, bit above, int limit, output int waited,
                             output item_c item);
    longint start;
    legal_only = 1'b1;
    item = null;
    while (item == null) item = make_item(client, 1'b1);
    legal_only = 1'b0;
    item.req.above_floor = above;
    @(negedge clk);
    wr_pending[client] = item;
    start  = cycle;
    waited = -1;
    while (cycle - start <= longint'(limit) + 1) begin
      @(negedge clk);
      if (wr_pending[client] != item) begin
        waited = int'(item.taken_cycle - start) - 1;
        break;
      end
    end
  endtask

  // Waits until a pending write of the client is taken.
  task automatic wait_taken(int client, int limit);
    longint start;
    start = cycle;
    while (wr_pending[client] != null) begin
      @(posedge clk);
      if (cycle - start > longint'(limit)) $fatal(1, "write client %0d never taken", client);
    end
  endtask

  // The result writer fills its shared limit, which is the whole shared part,
  // with writes marked above_floor. A further marked write waits, while writes
  // at 0 below a floor, of the chain log and then of the writer itself, are
  // taken within the bound. Returns then free the count their write was taken
  // into: a marked write waits through the return of every floor write and is
  // taken at the first return from the shared part.
  task automatic above_floor_shares();
    localparam int LATENCY = 1500;
    localparam int HELD_WAIT = 200;
    int    above_limit;
    int    waited;
    int    longest;
    item_c item;
    u_mem.lat_min      = LATENCY;
    u_mem.lat_max      = LATENCY;
    u_mem.ar_ready_pct = 100;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.b_busy_pct   = 0;
    u_mem.err_page.delete();
    rd_issue_pct = '{default: 0};
    wr_issue_pct = '{default: 0};
    above_limit  = WR_CREDITS[WR_RESULT] - WR_FLOORS[WR_RESULT];
    if (above_limit != WR_SHARED) $fatal(1, "the writer's shared limit is not the shared part");

    // marked writes up to the shared limit, then one that waits
    for (int round = 0; round < 2; round++) begin
      longest = 0;
      for (int index = 0; index < above_limit; index++) begin
        offer_write(WR_RESULT, 1'b1, FLOOR_WAIT, waited, item);
        if (waited < 0) $fatal(1, "marked write %0d not taken with room in the shared part", index);
      end
      if (int'(u_dut.u_wr_arb.shared_r) != WR_SHARED || wr_outstanding[WR_RESULT] != above_limit)
        $fatal(1, "marked writes hold %0d, shared part %0d", wr_outstanding[WR_RESULT],
               u_dut.u_wr_arb.shared_r);

      if (round == 0) begin
        offer_write(WR_RESULT, 1'b1, HELD_WAIT, waited, item);
        if (waited >= 0)
          $fatal(1, "marked write taken after %0d cycles beyond the writer's shared limit", waited);

        // the chain log's floor, with the writer's marked write waiting
        for (int index = 0; index < WR_FLOORS[WR_CHAIN]; index++) begin
          offer_write(WR_CHAIN, 1'b0, FLOOR_WAIT, waited, item);
          if (waited < 0) $fatal(1, "chain log write %0d below its floor not taken", index);
          if (waited > longest) longest = waited;
        end
        offer_write(WR_CHAIN, 1'b0, HELD_WAIT, waited, item);
        if (waited >= 0) $fatal(1, "chain log write above its floor taken with the shared part full");
        if (wr_req_ready[WR_RESULT] || !wr_req_valid[WR_RESULT])
          $fatal(1, "the writer's marked write left its client");
        $display("chain log floor taken with the shared part full, longest wait %0d cycles",
                 longest);
      end else begin
        // the writer's own floor, at its shared limit
        for (int index = 0; index < WR_FLOORS[WR_RESULT]; index++) begin
          offer_write(WR_RESULT, 1'b0, FLOOR_WAIT, waited, item);
          if (waited < 0) $fatal(1, "writer write %0d below its floor not taken", index);
          if (waited > longest) longest = waited;
        end
        offer_write(WR_RESULT, 1'b0, HELD_WAIT, waited, item);
        if (waited >= 0) $fatal(1, "writer write taken beyond its cap");
        $display("writer floor taken at its shared limit, longest wait %0d cycles", longest);
      end
      wait_taken(WR_RESULT, 4 * LATENCY);
      wait_taken(WR_CHAIN, 4 * LATENCY);
      drain();
    end

    // floor writes first, marked writes 100 cycles later, so the floor
    // writes return first
    for (int index = 0; index < WR_FLOORS[WR_RESULT]; index++) begin
      offer_write(WR_RESULT, 1'b0, FLOOR_WAIT, waited, item);
      if (waited < 0) $fatal(1, "writer write %0d below its floor not taken", index);
    end
    repeat (100) @(posedge clk);
    for (int index = 0; index < above_limit; index++) begin
      offer_write(WR_RESULT, 1'b1, FLOOR_WAIT, waited, item);
      if (waited < 0) $fatal(1, "marked write %0d not taken", index);
    end
    begin
      longint responses;
      responses = wr_resp_count[WR_RESULT];
      offer_write(WR_RESULT, 1'b1, 2 * LATENCY, waited, item);
      if (waited < 0) $fatal(1, "marked write never taken after the returns");
      if (wr_resp_count[WR_RESULT] - responses < WR_FLOORS[WR_RESULT] + 1)
        $fatal(1, "marked write taken after %0d returns, before the first shared one",
               wr_resp_count[WR_RESULT] - responses);
      $display("marked write taken after %0d cycles, with the return of the first shared write",
               waited);

      // the floor is empty again, so a write at 0 is taken at once
      offer_write(WR_RESULT, 1'b0, FLOOR_WAIT, waited, item);
      if (waited < 0) $fatal(1, "writer floor not freed by the floor writes' returns");
    end
    drain();
  endtask

  // Issues reads of one client until it holds the given number.
  task automatic fill_reads(int client, int beats, int count);
    rd_beats_of[client] = beats;
    rd_issue_pct[client] = 100;
    @(negedge clk);
    while (rd_outstanding[client] + int'(rd_pending[client] != null) < count) @(negedge clk);
    rd_issue_pct[client] = 0;
    while (rd_pending[client] != null) @(negedge clk);
  endtask

  // Column reads with a long latency hold all but seven blocks of the stream
  // pool, and a partition read of 1 KiB then waits short of blocks. Chain
  // engine, merge tree and scheduler reads must not wait behind it. The
  // partition read takes the block turn once one-block column reads have
  // passed it BLOCK_PATIENCE times, and is accepted once the long column
  // reads' blocks come back. Scheduler reads take the control pool, so they
  // neither pass it nor stop at its turn.
  task automatic floor_blocks();
    localparam int PATIENCE = mhj_mem_port_pkg::BLOCK_PATIENCE;
    localparam int LONG_LATENCY = 3000;
    int     col_reads;
    longint part_asked;
    longint part_taken;
    longint part_issued;
    longint sched_asked;
    longint sched_taken;
    longint sched_before;
    longint sched_in_turn;
    longint col_before;
    longint col_passed;
    longint chain_before;
    longint merge_before;
    item_c  part_item;
    int     part_count;
    bit     part_early;
    u_mem.lat_min      = LONG_LATENCY;
    u_mem.lat_max      = LONG_LATENCY;
    u_mem.ar_ready_pct = 100;
    u_mem.r_busy_pct   = 0;
    u_mem.err_page.delete();
    rd_issue_pct = '{0, 0, 0, 0, 0, 0};
    wr_issue_pct = '{0, 0, 0, 0, 0, 0};
    legal_only = 1'b1;
    issue_enable = 1'b1;

    // all but seven stream blocks held by column reads
    col_reads = BLOCKS / mhj_mem_port_pkg::RD_MAX_BLOCKS - 1;
    fill_reads(RD_COL, RD_BEATS, col_reads);
    fill_reads(RD_COL, mhj_mem_port_pkg::BLOCK_BYTES / STRB_W, col_reads + 1);
    part_asked = cycle;
    while (u_mem.rd_outstanding != col_reads + 1) begin
      @(negedge clk);
      if (cycle - part_asked > 1000)
        $fatal(1, "%0d column reads issued of %0d", u_mem.rd_outstanding, col_reads + 1);
    end
    repeat (20) @(negedge clk);

    // a partition read short of blocks
    u_mem.lat_min = 100;
    u_mem.lat_max = 100;
    rd_beats_of[RD_PART] = RD_BEATS;
    rd_issue_pct[RD_PART] = 100;
    while (!rd_req_valid[RD_PART]) @(negedge clk);
    part_asked = cycle;
    part_item  = rd_pending[RD_PART];
    part_count = u_mem.count_of(part_item.req.addr);
    rd_issue_pct[RD_PART] = 0;
    repeat (10) @(negedge clk);
    part_early = (rd_accepted[RD_PART] != 0);

    // the others ask while it waits
    for (int client = 0; client < NRD; client++) rd_floor_wait_max[client] = 0;
    rd_beats_of[RD_SCHED] = mhj_mem_port_pkg::BLOCK_BYTES / STRB_W;
    rd_beats_of[RD_COL] = mhj_mem_port_pkg::BLOCK_BYTES / STRB_W;
    sched_before = rd_accepted[RD_SCHED];
    col_before = rd_accepted[RD_COL];
    chain_before = rd_accepted[RD_CHAIN];
    merge_before = rd_accepted[RD_MERGE];
    rd_issue_pct[RD_SCHED] = 100;
    rd_issue_pct[RD_COL] = 100;
    rd_issue_pct[RD_CHAIN] = 100;
    rd_issue_pct[RD_MERGE] = 100;
    sched_asked = 0;
    sched_taken = 0;
    sched_in_turn = 0;
    part_taken = part_early ? part_asked : 0;
    part_issued = 0;
    col_passed = -1;
    while (part_issued == 0) begin
      @(negedge clk);
      if (sched_asked == 0 && rd_req_valid[RD_SCHED]) sched_asked = cycle;
      if (sched_taken == 0 && rd_accepted[RD_SCHED] != sched_before) sched_taken = cycle;
      if (u_dut.u_rd_arb.turn_r && rd_req_valid[RD_SCHED] && rd_req_ready[RD_SCHED])
        sched_in_turn++;
      if (part_taken == 0 && rd_accepted[RD_PART] != 0) begin
        part_taken = cycle;
        col_passed = rd_accepted[RD_COL] - col_before;
      end
      if (u_mem.count_of(part_item.req.addr) > part_count) part_issued = cycle;
      if (cycle - part_asked > 2 * LONG_LATENCY) $fatal(1, "partition read never issued");
    end
    issue_enable = 1'b0;
    legal_only = 1'b0;
    rd_beats_of = '{default: 0};

    $display(
        "partition read accepted after %0d and issued after %0d cycles; meanwhile %0d column, %0d scheduler (%0d in the turn), %0d chain and %0d merge reads accepted, longest floor waits %0d (scheduler's first), %0d (chain), %0d (merge)",
        part_taken - part_asked, part_issued - part_asked, col_passed,
        rd_accepted[RD_SCHED] - sched_before, sched_in_turn, rd_accepted[RD_CHAIN] - chain_before,
        rd_accepted[RD_MERGE] - merge_before, sched_taken - sched_asked,
        rd_floor_wait_max[RD_CHAIN], rd_floor_wait_max[RD_MERGE]);
    if (rd_floor_wait_max[RD_CHAIN] > FLOOR_WAIT || rd_floor_wait_max[RD_MERGE] > FLOOR_WAIT)
      $fatal(1, "arrival-order reads waited %0d (chain) and %0d (merge) cycles below their floors",
             rd_floor_wait_max[RD_CHAIN], rd_floor_wait_max[RD_MERGE]);
    if (sched_taken == 0 || sched_taken - sched_asked > FLOOR_WAIT)
      $fatal(1, "the scheduler's first read waited %0d cycles behind the partition read",
             sched_taken - sched_asked);
    if (rd_accepted[RD_CHAIN] - chain_before < 20 || rd_accepted[RD_MERGE] - merge_before < 20)
      $fatal(1, "only %0d chain and %0d merge reads accepted while the partition read waited",
             rd_accepted[RD_CHAIN] - chain_before, rd_accepted[RD_MERGE] - merge_before);
    if (part_early) $fatal(1, "partition read accepted without its blocks");
    if (col_passed != PATIENCE)
      $fatal(1, "%0d column reads passed the partition read, expected %0d", col_passed, PATIENCE);
    if (sched_in_turn == 0)
      $fatal(1, "no scheduler read accepted while the partition read held the block turn");
    if (part_taken - part_asked > LONG_LATENCY + 400)
      $fatal(1, "partition read accepted after %0d cycles", part_taken - part_asked);
    drain();
  endtask

  // Cycles in which a control read is offered and does not fit its budget
  longint control_short_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_req_valid[RD_HOST] && !u_dut.u_rd_arb.fits[RD_HOST]) control_short_cycles++;
      if (rd_req_valid[RD_SCHED] && !u_dut.u_rd_arb.fits[RD_SCHED]) control_short_cycles++;
    end
  end

  // Resets the port between two runs that must see the same cycles.
  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    clear_clients();
    for (int slot = 0; slot < SLOTS; slot++) begin
      tb_win_copy[slot][0] = '0;
      tb_win_copy[slot][1] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    set_windows(0);
  endtask

  // Presents one legal read of the client without waiting for it.
  task automatic present_read(int client, int beats, output item_c item);
    rd_beats_of[client] = beats;
    legal_only = 1'b1;
    item = null;
    while (item == null) item = make_item(client, 1'b0);
    legal_only = 1'b0;
    @(negedge clk);
    rd_pending[client] = item;
  endtask

  // Presents one legal read and returns the cycles until the port takes it,
  // after waiting for its AR as well when issue is set.
  task automatic offer_read(int client, int beats, bit issue, output int waited,
                            output item_c item);
    longint start;
    int     count;
    present_read(client, beats, item);
    count = u_mem.count_of(item.req.addr);
    start = cycle;
    while (rd_pending[client] == item) begin
      @(negedge clk);
      if (cycle - start > 20000) $fatal(1, "read client %0d never taken", client);
    end
    waited = int'(item.taken_cycle - start);
    while (issue && u_mem.count_of(item.req.addr) == count) @(negedge clk);
  endtask

  // Column reads hold all but three stream blocks, the first of them a
  // one-block read that returns long before the others, and a 512-byte column
  // read then waits for one more block. It must be accepted in the same cycle
  // after reset whether or not a scheduler read and a host read of 64 bytes,
  // which must each be taken at once and are still outstanding when the first
  // read returns, ask while it waits. Column reads then
  // hold every stream block, and as many control reads as the control pool
  // holds must be taken without a cycle short of blocks.
  task automatic ctrl_pool();
    localparam int EARLY_LATENCY = 1500;
    localparam int LONG_LATENCY = 3000;
    localparam int CONTROL_LATENCY = 2000;
    localparam int BLOCK_BEATS = mhj_mem_port_pkg::BLOCK_BYTES / STRB_W;
    localparam int CONTROL_BEATS = 64 / STRB_W;
    localparam int COLUMN_BEATS = 512 / STRB_W;
    localparam int MAX_BLOCKS = mhj_mem_port_pkg::RD_MAX_BLOCKS;
    longint taken[2];
    longint early_issued;
    longint base;
    longint col_before;
    int     waited;
    int     sched_reads;
    int     host_reads;
    item_c  item;
    item_c  col_item;
    u_mem.ar_ready_pct = 100;
    u_mem.r_busy_pct   = 0;
    u_mem.interleave   = 1'b0;
    u_mem.err_every    = 0;
    u_mem.err_page.delete();
    rd_issue_pct = '{default: 0};
    wr_issue_pct = '{default: 0};

    for (int run = 0; run < 2; run++) begin
      restart();
      base = cycle;

      // one-block read that returns first, then all but three blocks held
      u_mem.lat_min = EARLY_LATENCY;
      u_mem.lat_max = EARLY_LATENCY;
      offer_read(RD_COL, BLOCK_BEATS, 1'b1, waited, item);
      early_issued = cycle;
      u_mem.lat_min = LONG_LATENCY;
      u_mem.lat_max = LONG_LATENCY;
      for (int index = 0; index < (BLOCKS - 4) / MAX_BLOCKS; index++) begin
        offer_read(RD_COL, RD_BEATS, 1'b1, waited, item);
      end
      for (int index = 0; index < (BLOCKS - 4) % MAX_BLOCKS; index++) begin
        offer_read(RD_COL, BLOCK_BEATS, 1'b1, waited, item);
      end

      // a column read of four blocks, and the shadow load in the second run
      u_mem.lat_min = CONTROL_LATENCY;
      u_mem.lat_max = CONTROL_LATENCY;
      control_short_cycles = 0;
      present_read(RD_COL, COLUMN_BEATS, col_item);
      repeat (10) @(negedge clk);
      if (rd_pending[RD_COL] != col_item)
        $fatal(1, "column read accepted with %0d stream blocks held", BLOCKS - 3);
      if (run == 1) begin
        offer_read(RD_SCHED, CONTROL_BEATS, 1'b0, waited, item);
        if (waited > FLOOR_WAIT) $fatal(1, "scheduler read taken after %0d cycles", waited);
        offer_read(RD_HOST, CONTROL_BEATS, 1'b0, waited, item);
        if (waited > FLOOR_WAIT) $fatal(1, "host read taken after %0d cycles", waited);
      end
      while (rd_pending[RD_COL] == col_item) begin
        @(negedge clk);
        if (cycle - early_issued > 2 * LONG_LATENCY) $fatal(1, "column read never taken");
      end
      taken[run] = col_item.taken_cycle - base;
      if (col_item.taken_cycle < early_issued + EARLY_LATENCY ||
          col_item.taken_cycle >= early_issued + LONG_LATENCY)
        $fatal(1, "column read taken %0d cycles after the first read's issue",
               col_item.taken_cycle - early_issued);
      drain();
    end
    $display("column read taken %0d cycles after reset without the shadow load and %0d with it",
             taken[0], taken[1]);
    if (taken[0] != taken[1])
      $fatal(1, "the shadow load moved the column read from cycle %0d to %0d after reset",
             taken[0], taken[1]);

    // every stream block held and a column read waiting
    u_mem.lat_min = LONG_LATENCY;
    u_mem.lat_max = LONG_LATENCY;
    for (int index = 0; index < BLOCKS / MAX_BLOCKS; index++) begin
      offer_read(RD_COL, RD_BEATS, 1'b1, waited, item);
    end
    col_before = rd_accepted[RD_COL];
    present_read(RD_COL, RD_BEATS, col_item);
    repeat (20) @(negedge clk);
    if (u_dut.u_rd_arb.budget_r != '0) $fatal(1, "stream budget %0d with every block held",
                                             u_dut.u_rd_arb.budget_r);

    // the control pool's worth of reads, none returned before the last
    u_mem.lat_min = 1000;
    u_mem.lat_max = 1000;
    sched_reads = (RD_CREDITS[RD_SCHED] < CONTROL_BLOCKS) ? RD_CREDITS[RD_SCHED] : CONTROL_BLOCKS;
    host_reads = CONTROL_BLOCKS - sched_reads;
    if (host_reads > RD_CREDITS[RD_HOST]) host_reads = RD_CREDITS[RD_HOST];
    for (int index = 0; index < sched_reads || index < host_reads; index++) begin
      if (index < sched_reads) begin
        offer_read(RD_SCHED, CONTROL_BEATS, 1'b0, waited, item);
        if (waited > FLOOR_WAIT)
          $fatal(1, "scheduler read %0d taken after %0d cycles with the stream pool empty", index,
                 waited);
      end
      if (index < host_reads) begin
        offer_read(RD_HOST, CONTROL_BEATS, 1'b0, waited, item);
        if (waited > FLOOR_WAIT)
          $fatal(1, "host read %0d taken after %0d cycles with the stream pool empty", index,
                 waited);
      end
    end
    if (rd_accepted[RD_COL] != col_before || rd_pending[RD_COL] != col_item)
      $fatal(1, "column read taken with every stream block held");
    if (control_short_cycles != 0)
      $fatal(1, "control reads were short of blocks for %0d cycles", control_short_cycles);
    $display("%0d scheduler and %0d host reads taken with the stream pool empty",
             sched_reads, host_reads);
    rd_beats_of = '{default: 0};
    drain();
  endtask

  task automatic measure_throughput(int read_beats_each, bit arrival, real floor);
    longint beats_before;
    longint start;
    real    rate;
    u_mem.lat_min      = 200;
    u_mem.lat_max      = 200;
    u_mem.ar_ready_pct = 100;
    u_mem.r_busy_pct   = 0;
    u_mem.interleave   = 1'b0;
    u_mem.err_page.delete();
    rd_issue_pct = arrival ? '{0, 0, 0, 100, 100, 0} : '{0, 100, 100, 0, 0, 0};
    wr_issue_pct = '{0, 0, 0, 0, 0, 0};
    legal_rd_beats = read_beats_each;
    legal_only = 1'b1;
    issue_enable = 1'b1;
    repeat (3000) @(posedge clk);
    beats_before = read_beats;
    start        = cycle;
    repeat (20000) @(posedge clk);
    rate = real'(read_beats - beats_before) / real'(cycle - start);
    issue_enable = 1'b0;
    legal_only = 1'b0;
    drain();
    legal_rd_beats = LEGAL_RD_BEATS;
    $display("read throughput: %0.3f beats a cycle at 200-cycle latency, %0d-beat %0s reads", rate,
             read_beats_each, arrival ? "arrival-order" : "in-order");
    if (rate < floor) $fatal(1, "read throughput %0.3f below %0.2f beats a cycle", rate, floor);
  endtask

  function automatic void report();
    $display("reads %0d, writes %0d, refused %0d, memory errors %0d, dropped %0d, events %0d",
             rd_items_done, wr_items_done, refused_seen, mem_err_seen, dropped_seen, events.size());
    $display("most outstanding: reads %0d/%0d/%0d, writes %0d/%0d", rd_outstanding_max[0],
             rd_outstanding_max[1], rd_outstanding_max[2], wr_outstanding_max[0],
             wr_outstanding_max[1]);
  endfunction

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("test %s", test);

    // Static set-up
    win_wr_valid  = 1'b0;
    win_wr_slot   = '0;
    win_wr_parity = 1'b0;
    win_wr_ctx    = '0;
    win_wr_win    = '0;
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      ctx_win[ctx] = '0;
      if (ctx < 4) ctx_win[ctx] = '{base: page_t'(64'h2000 + 8 * ctx), size: page_t'(8)};
    end
    scratch_base  = page_t'(SMALL ? 64'h1050 : 64'h1090);
    scratch_pages = 16'h10;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot] = '{
          active: 1'b1,
          epoch: epoch_t'(10 * (slot + 1)),
          shadow: (slot != 1 || SMALL),
          shadow_epoch: epoch_t'(10 * (slot + 1) + 1),
          kill: 1'b0,
          kill_epoch: '0
      };
      tb_win_copy[slot][0] = '0;
      tb_win_copy[slot][1] = '0;
    end
    // Host traffic has tags of its own, so any event for them is an error.
    if (SMALL) begin
      rd_tags[RD_HOST]   = '{make_tag(1, 21)};
      rd_tags[RD_SCHED]  = '{make_tag(0, 11), make_tag(1, 20)};
      rd_tags[RD_COL]    = '{make_tag(0, 10), make_tag(1, 20)};
      wr_tags[WR_HOST]   = '{make_tag(1, 21), make_tag(1, 99), make_tag(0, 5)};
      wr_tags[WR_RESULT] = '{make_tag(0, 10), make_tag(1, 20)};
      rd_tags[RD_CHAIN]  = '{make_tag(0, 10), make_tag(1, 20)};
      rd_tags[RD_MERGE]  = '{make_tag(1, 20), make_tag(0, 10)};
      wr_tags[WR_CHAIN]  = '{make_tag(0, 10), make_tag(1, 20)};
      wr_tags[WR_MATCH]  = '{make_tag(1, 20)};
      wr_tags[WR_RUN]    = '{make_tag(0, 10), make_tag(1, 20)};
      rd_tags[RD_PART]   = '{make_tag(0, 10), make_tag(1, 20)};
      wr_tags[WR_PART]   = '{make_tag(1, 20), make_tag(0, 10)};
    end else begin
      rd_tags[RD_HOST]   = '{make_tag(3, 41)};
      rd_tags[RD_SCHED]  = '{make_tag(0, 11), make_tag(2, 31), make_tag(1, 20)};
      rd_tags[RD_COL]    = '{make_tag(0, 10), make_tag(1, 20), make_tag(2, 30)};
      wr_tags[WR_HOST]   = '{make_tag(3, 41), make_tag(3, 99), make_tag(1, 5)};
      wr_tags[WR_RESULT] = '{make_tag(0, 10), make_tag(1, 20), make_tag(2, 30)};
      rd_tags[RD_CHAIN]  = '{make_tag(0, 10), make_tag(2, 30)};
      rd_tags[RD_MERGE]  = '{make_tag(1, 20), make_tag(2, 30)};
      wr_tags[WR_CHAIN]  = '{make_tag(0, 10), make_tag(2, 30)};
      wr_tags[WR_MATCH]  = '{make_tag(2, 30)};
      wr_tags[WR_RUN]    = '{make_tag(1, 20), make_tag(2, 30)};
      rd_tags[RD_PART]   = '{make_tag(0, 10), make_tag(2, 30)};
      wr_tags[WR_PART]   = '{make_tag(2, 30), make_tag(1, 20)};
    end
    rd_issue_pct = '{20, 20, 60, 0, 0, 0};
    wr_issue_pct = '{15, 40, 0, 0, 0, 0};
    for (int client = 0; client < NRD; client++) rd_seq[client] = 0;
    for (int client = 0; client < NWR; client++) wr_seq[client] = 0;
    clear_clients();
    u_mem.err_page[64'h1005] = 1'b1;
    u_mem.err_page[64'h1045] = 1'b1;
    u_mem.err_page[64'h1085] = 1'b1;
    u_mem.err_page[64'h10E5] = 1'b1;
    u_mem.err_page[64'h1065] = 1'b1;
    u_mem.err_page[64'h2009] = 1'b1;

    set_owners();
    own_resp_valid = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    set_windows(0);

    case (test)
      "random": begin
        run(100000);
        drain();
        set_windows(64'h10);
        run(50000);
        drain();
      end
      "errcount": begin
        u_mem.err_page.delete();
        u_mem.err_every = 5;
        run(60000);
        drain();
      end
      "credit": begin
        u_mem.lat_min = 350;
        u_mem.lat_max = 400;
        rd_issue_pct  = '{0, 0, 100, 0, 0, 0};
        wr_issue_pct  = '{0, 100, 0, 0, 0, 0};
        rd_len_cap    = LEGAL_RD_BEATS;
        run(40000);
        drain();
        if (rd_outstanding_max[RD_COL] != RD_CREDITS[RD_COL])
          $fatal(
              1,
              "column reads peaked at %0d of %0d credits",
              rd_outstanding_max[RD_COL],
              RD_CREDITS[RD_COL]
          );
        if (wr_outstanding_max[WR_RESULT] != WR_CREDITS[WR_RESULT])
          $fatal(
              1,
              "result writes peaked at %0d of %0d credits",
              wr_outstanding_max[WR_RESULT],
              WR_CREDITS[WR_RESULT]
          );
      end
      "kill": begin
        u_mem.err_page[64'h1041] = 1'b1;
        u_mem.err_page[64'h1042] = 1'b1;
        u_mem.lat_min = 150;
        run(20000);
        kill(1, 20);
        run(10000);
        kill(0, 11);
        run(10000);
        drain();
        check_idle();
        if (dropped_seen == 0) $fatal(1, "no killed read was dropped");
        fill_ids();
      end
      "reset": begin
        for (int round = 0; round < 6; round++) begin
          run(6000 + 1000 * round);
          do_reset(1 + round % 3);
          set_windows(0);
        end
        run(6000);
        drain();
      end
      "floor": begin
        floor_under_load();
      end
      "floor_blocks": begin
        floor_blocks();
      end
      "ctrl_pool": begin
        ctrl_pool();
      end
      "above_floor": begin
        above_floor_shares();
      end
      "tput": begin
        measure_throughput(LEGAL_RD_BEATS, 1'b0, 0.95);
      end
      "tput_long": begin
        measure_throughput(RD_BEATS, 1'b0, 0.95);
      end
      "tput_arrival": begin
        measure_throughput(RD_BEATS, 1'b1, 0.95);
      end
      "blocks": begin
        u_mem.lat_min = 50;
        u_mem.lat_max = 400;
        rd_issue_pct  = '{10, 60, 100, 0, 0, 0};
        wr_issue_pct  = '{5, 10, 0, 0, 0, 0};
        run(60000);
        drain();
        if (block_wait_cycles == 0) $fatal(1, "reads never waited for reorder blocks");
        $display("reads waited %0d cycles for reorder blocks", block_wait_cycles);
      end
      "arrival": begin
        rd_issue_pct = '{10, 10, 40, 60, 60, 0};
        wr_issue_pct = '{10, 20, 0, 0, 0, 0};
        run(40000);
        // a killed tag's arrival-order beats are dropped and its IDs return
        if (SMALL) kill(1, 20);
        else kill(2, 30);
        run(20000);
        drain();
        check_idle();
        if (interleaved == 0) $fatal(1, "no arrival-order reads were interleaved");
        $display("interleaved arrival-order beats: %0d", interleaved);
        fill_ids();
      end
      "scratch": begin
        scratch_pct  = 60;
        rd_issue_pct = '{10, 10, 30, 40, 40, 30};
        wr_issue_pct = '{10, 20, 30, 30, 30, 30};
        for (int round = 0; round < 4; round++) begin
          set_owners();
          run(15000);
          drain();
        end
        if (scratch_pass_seen == 0 || scratch_refuse_seen == 0)
          $fatal(
              1,
              "scratch requests passed %0d and refused %0d",
              scratch_pass_seen,
              scratch_refuse_seen
          );
        $display("scratch requests passed %0d, refused %0d", scratch_pass_seen,
                 scratch_refuse_seen);
      end
      "random_all": begin
        scratch_pct  = 10;
        rd_issue_pct = '{15, 15, 40, 30, 30, 20};
        wr_issue_pct = '{10, 30, 20, 20, 20, 20};
        run(80000);
        drain();
        set_owners();
        set_windows(64'h10);
        run(40000);
        drain();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    drain();
    check_idle();
    check_events();
    check_memory();
    report();
    $display("TEST PASSED");
    $finish;
  end

endmodule
