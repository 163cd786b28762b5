// =============================================================================
// tb_mhj_scratch.sv : page allocator unit testbench
// =============================================================================

module tb_mhj_scratch
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  // ===========================================================================
  // Build set-up
  // ===========================================================================

  localparam bit SMALL = (BUILD == BUILD_SMALL);
  localparam int SLOTS = num_slots(BUILD);
  localparam int CTXS = num_ctx(BUILD);
  localparam int PAGES = scratch_pages(BUILD);
  localparam int DRAW_PORTS = 3;
  localparam int NEXT_PORTS = 3;
  localparam int OWN_PORTS = mhj_scratch_pkg::OWN_PORTS;
  localparam int OWN_OPEN = mhj_scratch_pkg::OWN_OUTSTANDING;
  localparam int LISTS = PAGE_LISTS;

  localparam longint WATCHDOG = 3000000;
  localparam int GRANT_BOUND = 6;
  localparam int DONE_BOUND = 64;
  localparam int DRAW_BOUND = 64;
  localparam int QUIET = 4;

  // hold bounds of the list sequencer (architecture, section 13.2)
  localparam int RELEASE_SPAN = 5;
  localparam int LIST_SPAN = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  longint                       cycle = 0;

  logic                         pool_reset;
  logic        [          15:0] scratch_pages_reg;
  slot_state_t                  slot_state        [     SLOTS];
  logic        [     SLOTS-1:0] resv_req;
  ctx_t                         resv_ctx          [     SLOTS];
  bound_t                       resv_pages        [     SLOTS];
  logic        [     SLOTS-1:0] resv_grant;
  logic        [     SLOTS-1:0] resv_held;
  logic        [     SLOTS-1:0] release_req;
  logic        [     SLOTS-1:0] release_done;
  logic        [     SLOTS-1:0] list_free;
  list_t                        list_free_id      [     SLOTS];
  logic        [     SLOTS-1:0] list_free_done;
  logic        [DRAW_PORTS-1:0] draw_valid;
  slot_t                        draw_slot         [DRAW_PORTS];
  list_t                        draw_list         [DRAW_PORTS];
  logic        [DRAW_PORTS-1:0] draw_ready;
  page_idx_t                    draw_page;
  logic        [NEXT_PORTS-1:0] next_valid;
  page_idx_t                    next_page         [NEXT_PORTS];
  logic        [NEXT_PORTS-1:0] next_ready;
  logic        [NEXT_PORTS-1:0] next_resp_valid;
  page_idx_t                    next_resp_page;
  logic        [ OWN_PORTS-1:0] own_valid;
  page_idx_t                    own_page          [ OWN_PORTS];
  logic        [ OWN_PORTS-1:0] own_resp_valid;
  job_tag_t                     own_tag           [ OWN_PORTS];
  logic        [ OWN_PORTS-1:0] own_held;
  page_cnt_t                    pool_free;
  page_cnt_t                    ctx_resv          [      CTXS];
  page_cnt_t                    ctx_drawn         [      CTXS];
  hold_t                        hold              [     SLOTS];

  always #1 clk = ~clk;

  mhj_page_alloc #(
      .BUILD     (BUILD),
      .DRAW_PORTS(DRAW_PORTS),
      .NEXT_PORTS(NEXT_PORTS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_pool_reset     (pool_reset),
      .i_scratch_pages  (scratch_pages_reg),
      .i_slot_state     (slot_state),
      .i_resv_req       (resv_req),
      .i_resv_ctx       (resv_ctx),
      .i_resv_pages     (resv_pages),
      .o_resv_grant     (resv_grant),
      .o_resv_held      (resv_held),
      .i_release        (release_req),
      .o_release_done   (release_done),
      .i_list_free      (list_free),
      .i_list_free_id   (list_free_id),
      .o_list_free_done (list_free_done),
      .i_draw_valid     (draw_valid),
      .i_draw_slot      (draw_slot),
      .i_draw_list      (draw_list),
      .o_draw_ready     (draw_ready),
      .o_draw_page      (draw_page),
      .i_next_valid     (next_valid),
      .i_next_page      (next_page),
      .o_next_ready     (next_ready),
      .o_next_resp_valid(next_resp_valid),
      .o_next_resp_page (next_resp_page),
      .i_own_valid      (own_valid),
      .i_own_page       (own_page),
      .o_own_resp_valid (own_resp_valid),
      .o_own_tag        (own_tag),
      .o_own_held       (own_held),
      .o_pool_free      (pool_free),
      .o_ctx_resv       (ctx_resv),
      .o_ctx_drawn      (ctx_drawn),
      .o_hold           (hold)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // A job's lists hold its pages in draw order, so the next page of a page is
  // the one after it in its list.
  typedef struct {
    bit       held;
    int       resv;
    int       ctx;
    job_tag_t tag;
    int       list[LISTS][$];
  } job_t;

  typedef struct {
    int slot;
    int list;
  } place_t;

  // A lookup on a held page keeps its list from being returned meanwhile.
  typedef struct {
    int page;
    int successor;
    int slot;
    int list;
  } next_t;

  typedef struct {
    int page;
    bit loose;
    int slot;
    int list;
  } own_t;

  int     usable;
  int     model_free;
  job_t   job               [     SLOTS];
  place_t where             [int];
  int     wait_queue        [         $];
  bit     waiting           [     SLOTS];
  int     draw_pending      [     SLOTS];
  int     list_busy         [     SLOTS] [LISTS];
  int     slot_busy         [     SLOTS];
  bit     releasing         [     SLOTS];
  bit     freeing           [     SLOTS];
  longint done_due          [     SLOTS];
  longint draw_since        [DRAW_PORTS];
  longint fit_since;
  longint last_change = 0;
  next_t  next_open         [NEXT_PORTS] [    $];
  own_t   own_open          [ OWN_PORTS] [    $];
  int     epoch_of          [     SLOTS];

  // statistics
  longint draws = 0;
  longint grants = 0;
  longint releases = 0;
  longint list_frees = 0;
  longint next_checked = 0;
  longint own_checked = 0;
  longint own_held_seen = 0;
  longint waits_blocked = 0;
  int     most_drawn = 0;

  // random traffic rates, in percent a cycle
  int     pct_resv = 0;
  int     pct_draw = 0;
  int     pct_next = 0;
  int     pct_own = 0;
  int     pct_free = 0;
  int     pct_release = 0;
  int     bound_max = 64;
  bit     traffic = 1'b0;

  function automatic bit chance(int pct);
    return int'($urandom_range(0, 99)) < pct;
  endfunction

  function automatic job_tag_t tag_of(int slot);
    job_tag_t tag;
    tag.slot  = slot_t'(slot);
    tag.epoch = epoch_t'(epoch_of[slot]);
    return tag;
  endfunction

  function automatic int drawn_of(int slot);
    int count;
    count = 0;
    for (int list = 0; list < LISTS; list++) count += job[slot].list[list].size();
    return count;
  endfunction

  function automatic bit any_held();
    for (int slot = 0; slot < SLOTS; slot++) if (job[slot].held) return 1'b1;
    return 1'b0;
  endfunction

  // A list already on its way back may be answered either way.
  function automatic bit returning(int slot, int list);
    if (slot < 0) return 1'b0;
    return releasing[slot] || (freeing[slot] && int'(list_free_id[slot]) == list);
  endfunction

  function automatic bit ops_open();
    for (int slot = 0; slot < SLOTS; slot++)
    if (slot_busy[slot] != 0 || draw_pending[slot] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int drawn_total();
    int count;
    count = 0;
    for (int slot = 0; slot < SLOTS; slot++) count += drawn_of(slot);
    return count;
  endfunction

  function automatic void model_clear(int pages_reg);
    usable = (pages_reg > PAGES) ? PAGES : pages_reg;
    model_free = usable;
    where.delete();
    wait_queue.delete();
    for (int slot = 0; slot < SLOTS; slot++) begin
      job[slot].held = 1'b0;
      job[slot].resv = 0;
      for (int list = 0; list < LISTS; list++) job[slot].list[list].delete();
      waiting[slot] = 1'b0;
      draw_pending[slot] = 0;
      slot_busy[slot] = 0;
      releasing[slot] = 1'b0;
      freeing[slot] = 1'b0;
      for (int list = 0; list < LISTS; list++) list_busy[slot][list] = 0;
    end
    for (int port = 0; port < NEXT_PORTS; port++) next_open[port].delete();
    for (int port = 0; port < OWN_PORTS; port++) own_open[port].delete();
    fit_since = -1;
    hold_clear();
  endfunction

  // Every page of a list goes back to the pool.
  function automatic void free_list(int slot, int list);
    foreach (job[slot].list[list][index]) where.delete(job[slot].list[list][index]);
    job[slot].list[list].delete();
  endfunction

  // An owner lookup in flight on a page that changes may see either state.
  function automatic void page_changed(int page);
    for (int port = 0; port < OWN_PORTS; port++) begin
      foreach (own_open[port][index])
      if (own_open[port][index].page == page) own_open[port][index].loose = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Checks of responses
  // ===========================================================================

  task automatic on_grant(int slot);
    if (wait_queue.size() == 0 || wait_queue[0] != slot)
      $fatal(
          1,
          "slot %0d granted while slot %0d is the oldest waiter",
          slot,
          wait_queue.size() ? wait_queue[0] : -1
      );
    if (int'(resv_pages[slot]) > model_free)
      $fatal(1, "slot %0d granted %0d pages with %0d free", slot, resv_pages[slot], model_free);
    void'(wait_queue.pop_front());
    waiting[slot] = 1'b0;
    model_free -= int'(resv_pages[slot]);
    job[slot].held = 1'b1;
    job[slot].resv = int'(resv_pages[slot]);
    job[slot].ctx  = int'(resv_ctx[slot]);
    resv_req[slot] <= 1'b0;
    fit_since = -1;
    grants++;
  endtask

  task automatic on_draw(int port);
    int slot;
    int list;
    int page;
    slot = int'(draw_slot[port]);
    list = int'(draw_list[port]);
    page = int'(draw_page);
    if (page >= usable) $fatal(1, "drew page %0d of %0d usable", page, usable);
    if (where.exists(page))
      $fatal(
          1,
          "page %0d drawn again while slot %0d list %0d holds it",
          page,
          where[page].slot,
          where[page].list
      );
    if (drawn_of(slot) >= job[slot].resv) $fatal(1, "slot %0d drew past its reservation", slot);
    if (!resv_held[slot]) $fatal(1, "slot %0d drew without its held flag", slot);
    job[slot].list[list].push_back(page);
    where[page] = '{slot: slot, list: list};
    page_changed(page);
    draw_pending[slot]--;
    list_busy[slot][list]--;
    draw_valid[port] <= 1'b0;
    draw_since[port] = -1;
    if (drawn_total() > most_drawn) most_drawn = drawn_total();
    draws++;
  endtask

  task automatic on_release_done(int slot);
    if (!releasing[slot]) $fatal(1, "release done for slot %0d without a release", slot);
    for (int list = 0; list < LISTS; list++) free_list(slot, list);
    if (job[slot].held) model_free += job[slot].resv;
    job[slot].held  = 1'b0;
    job[slot].resv  = 0;
    releasing[slot] = 1'b0;
    slot_busy[slot]--;
    epoch_of[slot] = (epoch_of[slot] + 1) % 256;
    slot_state[slot].epoch <= epoch_t'(epoch_of[slot]);
    releases++;
  endtask

  task automatic on_list_free_done(int slot);
    if (!freeing[slot]) $fatal(1, "list free done for slot %0d without a request", slot);
    free_list(slot, int'(list_free_id[slot]));
    freeing[slot] = 1'b0;
    slot_busy[slot]--;
    list_frees++;
  endtask

  task automatic on_next(int port);
    next_t entry;
    if (next_open[port].size() == 0) $fatal(1, "next response on idle port %0d", port);
    entry = next_open[port].pop_front();
    if (entry.successor >= 0) begin
      if (int'(next_resp_page) != entry.successor)
        $fatal(
            1, "next of page %0d is %0d, expected %0d", entry.page, next_resp_page, entry.successor
        );
      next_checked++;
    end
  endtask

  task automatic on_own(int port);
    own_t entry;
    bit   expect_held;
    if (own_open[port].size() == 0) $fatal(1, "owner response on idle port %0d", port);
    entry = own_open[port].pop_front();
    expect_held = where.exists(entry.page);
    if (own_held[port]) own_held_seen++;
    if (entry.loose) return;
    if (own_held[port] != expect_held)
      $fatal(
          1, "owner of page %0d held %0d, expected %0d", entry.page, own_held[port], expect_held
      );
    if (expect_held && own_tag[port] != job[where[entry.page].slot].tag)
      $fatal(
          1,
          "owner of page %0d is %0d/%0d, expected %0d/%0d",
          entry.page,
          own_tag[port].slot,
          own_tag[port].epoch,
          job[where[entry.page].slot].tag.slot,
          job[where[entry.page].slot].tag.epoch
      );
    own_checked++;
  endtask

  task automatic check_counts();
    if (int'(pool_free) != model_free)
      $fatal(1, "pool free %0d, expected %0d", pool_free, model_free);
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      int resv;
      int drawn;
      resv  = 0;
      drawn = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (job[slot].held && job[slot].ctx == ctx) begin
          resv += job[slot].resv;
          drawn += drawn_of(slot);
        end
      end
      if (int'(ctx_resv[ctx]) != resv || int'(ctx_drawn[ctx]) != drawn)
        $fatal(
            1,
            "context %0d reserved %0d drawn %0d, expected %0d and %0d",
            ctx,
            ctx_resv[ctx],
            ctx_drawn[ctx],
            resv,
            drawn
        );
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  task automatic request(int slot, int pages, int ctx);
    resv_req[slot]   <= 1'b1;
    resv_pages[slot] <= bound_t'(pages);
    resv_ctx[slot]   <= ctx_t'(ctx);
    job[slot].tag = tag_of(slot);
    waiting[slot] = 1'b1;
    wait_queue.push_back(slot);
  endtask

  function automatic int pick_held_page();
    int page;
    if (where.num() == 0) return -1;
    void'(where.first(page));
    repeat ($urandom_range(0, where.num() > 40 ? 40 : where.num() - 1)) void'(where.next(page));
    return page;
  endfunction

  task automatic random_traffic();
    // reservations in slot order, so same-cycle requests are queued by slot
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!job[slot].held && !waiting[slot] && slot_busy[slot] == 0 && chance(pct_resv)) begin
        int pages;
        pages = int'($urandom_range(0, bound_max));
        if (pages > usable) pages = usable;
        request(slot, pages, int'($urandom_range(0, CTXS - 1)));
        last_change = cycle;
      end
    end

    // draws within the reservation
    for (int port = 0; port < DRAW_PORTS; port++) begin
      if (!draw_valid[port] && chance(pct_draw)) begin
        int slot;
        int list;
        slot = int'($urandom_range(0, SLOTS - 1));
        list = int'($urandom_range(0, LISTS - 1));
        if (job[slot].held && !releasing[slot] && !(freeing[slot] && int'(list_free_id[slot]) == list)
            && drawn_of(
                slot
            ) + draw_pending[slot] < job[slot].resv) begin
          draw_valid[port] <= 1'b1;
          draw_slot[port]  <= slot_t'(slot);
          draw_list[port]  <= list_t'(list);
          draw_pending[slot]++;
          list_busy[slot][list]++;
          draw_since[port] = cycle;
          last_change      = cycle;
        end
      end
    end

    // next lookups of pages with a known successor, and of stray pages
    for (int port = 0; port < NEXT_PORTS; port++) begin
      if (!next_valid[port] && chance(pct_next)) begin
        int page;
        int expect_page;
        page = pick_held_page();
        expect_page = -1;
        if (page >= 0) begin
          int slot;
          int list;
          slot = where[page].slot;
          list = where[page].list;
          if (returning(slot, list)) slot = -1;
          else
            foreach (job[slot].list[list][index]) begin
              if (job[slot].list[list][index] == page && index + 1 < job[slot].list[list].size())
                expect_page = job[slot].list[list][index+1];
            end
          if (expect_page >= 0) begin
            list_busy[slot][list]++;
            next_valid[port] <= 1'b1;
            next_page[port]  <= page_idx_t'(page);
            next_open[port].push_back('{page: page, successor: expect_page, slot: slot,
                                      list: list});
          end
        end else if (chance(20)) begin
          page = int'($urandom_range(0, PAGES - 1));
          next_valid[port] <= 1'b1;
          next_page[port]  <= page_idx_t'(page);
          next_open[port].push_back('{page: page, successor: -1, slot: -1, list: 0});
        end
      end
    end

    // owner lookups, at most OWN_OPEN open a port
    for (int port = 0; port < OWN_PORTS; port++) begin
      if (own_open[port].size() < OWN_OPEN && chance(pct_own)) begin
        int page;
        int slot;
        int list;
        page = chance(60) ? pick_held_page() : -1;
        if (page < 0) page = int'($urandom_range(0, PAGES - 1));
        slot = -1;
        list = 0;
        if (where.exists(page)) begin
          slot = where[page].slot;
          list = where[page].list;
          list_busy[slot][list]++;
        end
        own_valid[port] <= 1'b1;
        own_page[port]  <= page_idx_t'(page);
        own_open[port].push_back('{page: page, loose: returning(slot, list), slot: slot,
                                 list: list});
      end
    end

    // list returns and releases, only with nothing in flight on the list
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (job[slot].held && !releasing[slot] && !freeing[slot] && chance(pct_free)) begin
        int list;
        list = int'($urandom_range(0, LISTS - 1));
        if (list_busy[slot][list] == 0) begin
          list_free[slot]    <= 1'b1;
          list_free_id[slot] <= list_t'(list);
          freeing[slot] = 1'b1;
          slot_busy[slot]++;
          done_due[slot] = cycle + DONE_BOUND;
          last_change    = cycle;
        end
      end else if (job[slot].held && !releasing[slot] && !freeing[slot] && chance(
              pct_release
          )) begin
        bit idle;
        idle = (draw_pending[slot] == 0);
        for (int list = 0; list < LISTS; list++) if (list_busy[slot][list] != 0) idle = 1'b0;
        if (idle) begin
          release_req[slot] <= 1'b1;
          releasing[slot] = 1'b1;
          slot_busy[slot]++;
          done_due[slot] = cycle + DONE_BOUND;
          last_change    = cycle;
        end
      end
    end
  endtask

  // ===========================================================================
  // Hold vector
  // ===========================================================================

  // A release of a slot takes the pick, three splices and the finish, and a
  // list return the pick, one splice and the finish, each ending in the cycle
  // of its done pulse. In those cycles the slot's bit is raised exactly while
  // a draw of another slot or a next-page lookup waits, and it is never raised
  // outside them.
  typedef struct {
    bit pages;
    bit list;
    bit waits;
  } hold_sample_t;

  hold_sample_t hold_history      [SLOTS] [$];
  int           pages_raised      [SLOTS];
  int           list_raised       [SLOTS];
  int           last_pages_run    [SLOTS];
  int           last_list_run     [SLOTS];
  int           longest_pages = 0;
  int           longest_list = 0;
  longint       hold_cycles = 0;

  function automatic void hold_clear();
    for (int slot = 0; slot < SLOTS; slot++) begin
      hold_history[slot].delete();
      pages_raised[slot]   = 0;
      list_raised[slot]    = 0;
      last_pages_run[slot] = -1;
      last_list_run[slot]  = -1;
    end
  endfunction

  function automatic bit others_wait(int slot);
    for (int port = 0; port < DRAW_PORTS; port++) begin
      if (draw_valid[port] && !draw_ready[port] && int'(draw_slot[port]) != slot) return 1'b1;
    end
    for (int port = 0; port < NEXT_PORTS; port++) begin
      if (next_valid[port] && !next_ready[port]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the last span samples must show the bit exactly where others wait
  task automatic check_hold_run(int slot, bit is_release);
    int span;
    int raised;
    span   = is_release ? RELEASE_SPAN : LIST_SPAN;
    raised = 0;
    if (hold_history[slot].size() < span)
      $fatal(1, "slot %0d finished a list operation within %0d cycles of reset", slot, span);
    for (int back = 0; back < span; back++) begin
      hold_sample_t sample;
      bit           bit_now;
      sample  = hold_history[slot][hold_history[slot].size()-1-back];
      bit_now = is_release ? sample.pages : sample.list;
      if (bit_now != sample.waits)
        $fatal(
            1,
            "slot %0d %s hold %0d, %0d cycles before its done pulse, while others wait %0d",
            slot,
            is_release ? "pages" : "list",
            bit_now,
            back,
            sample.waits
        );
      raised += int'(bit_now);
    end
    if (is_release) begin
      if (pages_raised[slot] != raised)
        $fatal(
            1,
            "slot %0d pages hold raised %0d cycles, %0d of them before its release ran",
            slot,
            pages_raised[slot],
            pages_raised[slot] - raised
        );
      last_pages_run[slot] = raised;
      pages_raised[slot]   = 0;
      if (raised > longest_pages) longest_pages = raised;
    end else begin
      if (list_raised[slot] != raised)
        $fatal(
            1,
            "slot %0d list hold raised %0d cycles, %0d of them before its list return ran",
            slot,
            list_raised[slot],
            list_raised[slot] - raised
        );
      last_list_run[slot] = raised;
      list_raised[slot]   = 0;
      if (raised > longest_list) longest_list = raised;
    end
  endtask

  task automatic check_holds();
    for (int slot = 0; slot < SLOTS; slot++) begin
      hold_t        others;
      hold_sample_t sample;
      others       = hold[slot];
      others.pages = 1'b0;
      others.list  = 1'b0;
      if (others != '0)
        $fatal(1, "slot %0d hold bits %b that the allocator never drives", slot, hold[slot]);
      if (hold[slot].pages && !releasing[slot])
        $fatal(1, "slot %0d pages hold raised without a release", slot);
      if (hold[slot].list && !freeing[slot])
        $fatal(1, "slot %0d list hold raised without a list return", slot);
      sample = '{pages: hold[slot].pages, list: hold[slot].list, waits: others_wait(slot)};
      hold_history[slot].push_back(sample);
      if (hold_history[slot].size() > RELEASE_SPAN) void'(hold_history[slot].pop_front());
      pages_raised[slot] += int'(sample.pages);
      list_raised[slot] += int'(sample.list);
      hold_cycles += longint'(sample.pages) + longint'(sample.list);
      if (release_done[slot]) check_hold_run(slot, 1'b1);
      if (list_free_done[slot]) check_hold_run(slot, 1'b0);
    end
  endtask

  // ===========================================================================
  // Per-cycle driver and monitor
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);
    // Pulses end here, set by the traffic below or by a test step.
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (release_req[slot]) release_req[slot] <= 1'b0;
      if (list_free[slot]) list_free[slot] <= 1'b0;
    end
    for (int port = 0; port < OWN_PORTS; port++) if (own_valid[port]) own_valid[port] <= 1'b0;
    if (pool_reset) pool_reset <= 1'b0;

    if (!rst_n) last_change = cycle;
    if (rst_n) begin
      check_holds();

      // responses of this cycle: returns first, then grants and draws
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (release_done[slot]) begin
          on_release_done(slot);
          last_change = cycle;
        end
        if (list_free_done[slot]) begin
          on_list_free_done(slot);
          last_change = cycle;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (resv_grant[slot]) begin
          on_grant(slot);
          last_change = cycle;
        end
      end
      for (int port = 0; port < DRAW_PORTS; port++) begin
        if (draw_valid[port] && draw_ready[port]) begin
          on_draw(port);
          last_change = cycle;
        end
      end
      for (int port = 0; port < NEXT_PORTS; port++) begin
        if (next_valid[port] && next_ready[port]) next_valid[port] <= 1'b0;
        if (next_resp_valid[port]) begin
          if (next_open[port].size() > 0 && next_open[port][0].slot >= 0)
            list_busy[next_open[port][0].slot][next_open[port][0].list]--;
          on_next(port);
        end
      end
      for (int port = 0; port < OWN_PORTS; port++) begin
        if (own_resp_valid[port]) begin
          if (own_open[port].size() > 0 && own_open[port][0].slot >= 0)
            list_busy[own_open[port][0].slot][own_open[port][0].list]--;
          on_own(port);
        end
      end

      // bounds on waits
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((releasing[slot] || freeing[slot]) && cycle > done_due[slot])
          $fatal(1, "list return of slot %0d not done within %0d cycles", slot, DONE_BOUND);
      end
      for (int port = 0; port < DRAW_PORTS; port++) begin
        if (draw_since[port] >= 0 && cycle - draw_since[port] > DRAW_BOUND)
          $fatal(1, "draw on port %0d not answered within %0d cycles", port, DRAW_BOUND);
      end
      if (wait_queue.size() > 0 && int'(resv_pages[wait_queue[0]]) <= model_free) begin
        if (fit_since < 0) fit_since = cycle;
        if (cycle - fit_since > GRANT_BOUND)
          $fatal(1, "oldest waiter slot %0d fits but is not granted", wait_queue[0]);
      end else begin
        fit_since = -1;
      end
      for (int index = 1; index < wait_queue.size(); index++) begin
        if (int'(resv_pages[wait_queue[index]]) <= model_free) waits_blocked++;
      end

      if (cycle - last_change > QUIET && !ops_open()) check_counts();
      if (traffic) random_traffic();
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_idle();
    longint start;
    start = cycle;
    forever begin
      bit busy;
      busy = (draw_valid != '0) || (next_valid != '0);
      for (int slot = 0; slot < SLOTS; slot++)
      if (slot_busy[slot] != 0 || draw_pending[slot] != 0) busy = 1'b1;
      for (int port = 0; port < NEXT_PORTS; port++) if (next_open[port].size() != 0) busy = 1'b1;
      for (int port = 0; port < OWN_PORTS; port++) if (own_open[port].size() != 0) busy = 1'b1;
      if (!busy && cycle - last_change > QUIET + 2) break;
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "allocator did not go idle");
    end
  endtask

  task automatic release_all();
    traffic = 1'b0;
    wait_idle();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (job[slot].held) begin
        @(posedge clk);
        release_req[slot] <= 1'b1;
        releasing[slot] = 1'b1;
        slot_busy[slot]++;
        done_due[slot] = cycle + DONE_BOUND;
        last_change = cycle;
      end
    end
    wait_idle();
    // Waiters left are granted as pages come back, then released too.
    while (wait_queue.size() > 0 || any_held()) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (job[slot].held && !releasing[slot]) begin
          @(posedge clk);
          release_req[slot] <= 1'b1;
          releasing[slot] = 1'b1;
          slot_busy[slot]++;
          done_due[slot] = cycle + DONE_BOUND;
          last_change = cycle;
        end
      end
      wait_idle();
    end
    for (int slot = 0; slot < SLOTS; slot++)
      if (job[slot].held || waiting[slot]) $fatal(1, "slot %0d still holds pages", slot);
    if (model_free != usable)
      $fatal(1, "pool %0d after every release, expected %0d", model_free, usable);
    check_counts();
  endtask

  task automatic pool_reset_to(int pages_reg);
    wait_idle();
    @(posedge clk);
    scratch_pages_reg <= 16'(pages_reg);
    pool_reset        <= 1'b1;
    model_clear(pages_reg);
    last_change = cycle;
    wait_cycles(QUIET + 4);
    check_counts();
  endtask

  task automatic draw_one(int port, int slot, int list);
    @(posedge clk);
    draw_valid[port] <= 1'b1;
    draw_slot[port]  <= slot_t'(slot);
    draw_list[port]  <= list_t'(list);
    draw_pending[slot]++;
    list_busy[slot][list]++;
    draw_since[port] = cycle;
    last_change = cycle;
    @(posedge clk);
    while (draw_valid[port]) @(posedge clk);
  endtask

  task automatic check_next_all(int slot);
    for (int list = 0; list < LISTS; list++) begin
      for (int index = 0; index + 1 < job[slot].list[list].size(); index++) begin
        @(posedge clk);
        next_valid[0] <= 1'b1;
        next_page[0]  <= page_idx_t'(job[slot].list[list][index]);
        next_open[0].push_back('{page: job[slot].list[list][index],
                               successor: job[slot].list[list][index+1], slot: -1, list: 0});
        @(posedge clk);
        while (next_valid[0]) @(posedge clk);
      end
    end
    wait_idle();
  endtask

  task automatic check_owner(int page);
    @(posedge clk);
    own_valid[0] <= 1'b1;
    own_page[0]  <= page_idx_t'(page);
    own_open[0].push_back('{page: page, loose: 1'b0, slot: -1, list: 0});
    @(posedge clk);
    own_valid[0] <= 1'b0;
    wait_idle();
  endtask

  task automatic expect_no_grant(int slot, int cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (resv_grant[slot]) $fatal(1, "slot %0d granted while an older request waits", slot);
    end
  endtask

  task automatic wait_granted(int slot);
    longint start;
    start = cycle;
    while (waiting[slot]) begin
      @(posedge clk);
      if (cycle - start > 100) $fatal(1, "slot %0d never granted", slot);
    end
  endtask

  // Draws, next links, owners, list return and release of one job
  task automatic test_basic();
    int counts[LISTS];
    int freed[$];
    counts = '{4, 3, 2};
    @(posedge clk);
    request(0, 12, 1);
    wait_granted(0);
    for (int list = 0; list < LISTS; list++) begin
      for (int page = 0; page < counts[list]; page++) draw_one(page % DRAW_PORTS, 0, list);
    end
    // interleaved draws still link each list in draw order
    draw_one(1, 0, 0);
    draw_one(2, 0, 2);
    draw_one(0, 0, 0);
    check_next_all(0);
    foreach (job[0].list[1][index]) check_owner(job[0].list[1][index]);
    foreach (job[0].list[1][index]) freed.push_back(job[0].list[1][index]);
    @(posedge clk);
    list_free[0] <= 1'b1;
    list_free_id[0] <= list_t'(1);
    freeing[0]  = 1'b1;
    done_due[0] = cycle + DONE_BOUND;
    slot_busy[0]++;
    last_change = cycle;
    wait_idle();
    foreach (freed[index]) check_owner(freed[index]);
    if (model_free != usable - 12) $fatal(1, "list return changed the pool");
    // the reservation covers the returned pages again
    while (drawn_of(0) < 12) draw_one(drawn_of(0) % DRAW_PORTS, 0, 1);
    check_next_all(0);
    release_all();
    foreach (freed[index]) check_owner(freed[index]);
    check_owner(0);
  endtask

  // No later request passes an older waiter, even one that would fit.
  task automatic test_oldest();
    int big;
    big = usable - 10;
    @(posedge clk);
    request(0, big, 0);
    wait_granted(0);
    @(posedge clk);
    request(1, 20, 1);
    if (SLOTS > 2) begin
      @(posedge clk);
      request(2, 5, 2);
      expect_no_grant(2, 50);
    end
    expect_no_grant(1, 20);
    @(posedge clk);
    release_req[0] <= 1'b1;
    releasing[0] = 1'b1;
    slot_busy[0]++;
    done_due[0] = cycle + DONE_BOUND;
    last_change = cycle;
    wait_idle();
    wait_granted(1);
    if (SLOTS > 2) wait_granted(2);
    release_all();

    // Same-cycle requests are ordered by slot. Slot 0 takes the whole pool,
    // so slot 1 waits although it was raised in the same cycle.
    @(posedge clk);
    request(0, usable, 0);
    request(1, 1, 1);
    wait_granted(0);
    expect_no_grant(1, 20);
    release_all();

    // With the pool nearly full, a lower slot that does not fit holds back
    // a higher slot of the same cycle that would.
    if (SLOTS > 2) begin
      @(posedge clk);
      request(SLOTS - 1, usable - 4, 3);
      wait_granted(SLOTS - 1);
      @(posedge clk);
      request(1, 10, 1);
      request(2, 2, 2);
      expect_no_grant(2, 30);
      release_all();
    end
  endtask

  // Every page of the pool, drawn through the free list after the high-water
  // mark is spent
  task automatic test_exhaust();
    int share;
    share = usable / SLOTS;
    for (int round = 0; round < 2; round++) begin
      @(posedge clk);
      for (int slot = 0; slot < SLOTS; slot++)
      request(slot, (slot == SLOTS - 1) ? usable - share * (SLOTS - 1) : share, slot);
      for (int slot = 0; slot < SLOTS; slot++) wait_granted(slot);
      traffic = 1'b1;
      pct_resv = 0;
      pct_draw = 100;
      pct_next = 30;
      pct_own = 30;
      pct_free = 0;
      pct_release = 0;
      while (drawn_total() < usable) @(posedge clk);
      traffic = 1'b0;
      wait_idle();
      check_counts();
      release_all();
    end
  endtask

  task automatic test_random(int cycles);
    traffic     = 1'b1;
    pct_resv    = 5;
    pct_draw    = 40;
    pct_next    = 20;
    pct_own     = 40;
    pct_free    = 1;
    pct_release = 1;
    wait_cycles(cycles);
    release_all();
  endtask

  task automatic release_one(int slot);
    @(posedge clk);
    release_req[slot] <= 1'b1;
    releasing[slot] = 1'b1;
    slot_busy[slot]++;
    done_due[slot] = cycle + DONE_BOUND;
    last_change = cycle;
  endtask

  task automatic list_free_one(int slot, int list);
    @(posedge clk);
    list_free[slot]    <= 1'b1;
    list_free_id[slot] <= list_t'(list);
    freeing[slot] = 1'b1;
    slot_busy[slot]++;
    done_due[slot] = cycle + DONE_BOUND;
    last_change = cycle;
  endtask

  // a draw raised in the next cycle, so it meets the operation's pick
  task automatic draw_behind(int port, int slot, int list);
    @(posedge clk);
    draw_valid[port] <= 1'b1;
    draw_slot[port]  <= slot_t'(slot);
    draw_list[port]  <= list_t'(list);
    draw_pending[slot]++;
    list_busy[slot][list]++;
    draw_since[port] = cycle;
    last_change = cycle;
  endtask

  // Each list operation of one slot, with a draw of another slot waiting
  // through all of it, with only the slot's own draw waiting, and alone
  task automatic test_holds();
    @(posedge clk);
    request(0, 30, 0);
    request(1, 30, 1);
    wait_granted(0);
    wait_granted(1);
    for (int list = 0; list < LISTS; list++) begin
      for (int page = 0; page < 3; page++) begin
        draw_one(0, 0, list);
        draw_one(1, 1, list);
      end
    end

    // list return of slot 0 with slot 1 drawing
    list_free_one(0, 1);
    draw_behind(2, 1, 0);
    wait_idle();
    if (last_list_run[0] != LIST_SPAN)
      $fatal(
          1,
          "list hold of slot 0 raised %0d cycles with slot 1 waiting, expected %0d",
          last_list_run[0],
          LIST_SPAN
      );

    // list return of slot 0 with only its own draw waiting
    list_free_one(0, 2);
    draw_behind(2, 0, 0);
    wait_idle();
    if (last_list_run[0] != 0)
      $fatal(1, "list hold of slot 0 raised %0d cycles for its own draw", last_list_run[0]);

    // list return of slot 1 alone
    list_free_one(1, 2);
    wait_idle();
    if (last_list_run[1] != 0)
      $fatal(1, "list hold of slot 1 raised %0d cycles with nothing waiting", last_list_run[1]);

    // release of slot 0 with slot 1 drawing
    release_one(0);
    draw_behind(1, 1, 2);
    wait_idle();
    if (last_pages_run[0] != RELEASE_SPAN)
      $fatal(
          1,
          "pages hold of slot 0 raised %0d cycles with slot 1 waiting, expected %0d",
          last_pages_run[0],
          RELEASE_SPAN
      );

    // release of slot 1 alone
    release_one(1);
    wait_idle();
    if (last_pages_run[1] != 0)
      $fatal(1, "pages hold of slot 1 raised %0d cycles with nothing waiting", last_pages_run[1]);
    release_all();
  endtask

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("test %s", test);

    pool_reset        = 1'b0;
    scratch_pages_reg = 16'(SMALL ? 256 : 1024);
    resv_req          = '0;
    release_req       = '0;
    list_free         = '0;
    draw_valid        = '0;
    next_valid        = '0;
    own_valid         = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      epoch_of[slot] = 16 * slot + 3;
      slot_state[slot] = '{
          active: 1'b1,
          epoch: epoch_t'(epoch_of[slot]),
          shadow: 1'b0,
          shadow_epoch: '0,
          kill: 1'b0,
          kill_epoch: '0
      };
      resv_pages[slot] = '0;
      resv_ctx[slot] = '0;
      list_free_id[slot] = '0;
    end
    for (int port = 0; port < DRAW_PORTS; port++) draw_since[port] = -1;
    model_clear(int'(scratch_pages_reg));

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(QUIET + 4);
    check_counts();

    case (test)
      "basic": begin
        test_basic();
        pool_reset_to(40);
        test_basic();
      end
      "oldest": begin
        pool_reset_to(100);
        test_oldest();
        if (waits_blocked == 0) $fatal(1, "no later request ever fitted while an older one waited");
      end
      "exhaust": begin
        pool_reset_to(SMALL ? 300 : 700);
        test_exhaust();
        pool_reset_to(16'hFFFF);
        if (usable != PAGES) $fatal(1, "page count not capped");
        bound_max = PAGES / SLOTS;
        test_exhaust();
      end
      "random": begin
        for (int round = 0; round < 4; round++) begin
          pool_reset_to(round % 2 ? 200 : 3000);
          bound_max = (round % 2) ? 80 : 400;
          test_random(40000);
        end
        if (draws < 1000 || releases < 50 || list_frees < 20 || next_checked < 500 || own_checked < 1000)
          $fatal(1, "too little traffic");
      end
      "holds": begin
        test_holds();
        test_random(20000);
        if (longest_pages != RELEASE_SPAN || longest_list != LIST_SPAN)
          $fatal(
              1,
              "longest holds %0d and %0d cycles, bounds %0d and %0d",
              longest_pages,
              longest_list,
              RELEASE_SPAN,
              LIST_SPAN
          );
      end
      "reset": begin
        for (int round = 0; round < 5; round++) begin
          traffic     = 1'b1;
          pct_resv    = 10;
          pct_draw    = 50;
          pct_next    = 20;
          pct_own     = 30;
          pct_free    = 2;
          pct_release = 2;
          wait_cycles(3000 + 700 * round);
          traffic = 1'b0;
          @(negedge clk);
          rst_n = 1'b0;
          resv_req = '0;
          draw_valid = '0;
          next_valid = '0;
          own_valid = '0;
          for (int port = 0; port < DRAW_PORTS; port++) draw_since[port] = -1;
          model_clear(int'(scratch_pages_reg));
          repeat (1 + round % 3) @(negedge clk);
          // a request in the first cycle after reset
          resv_req[0]   = 1'b1;
          resv_pages[0] = bound_t'(5);
          resv_ctx[0]   = ctx_t'(2);
          job[0].tag    = tag_of(0);
          waiting[0]    = 1'b1;
          wait_queue.push_back(0);
          rst_n = 1'b1;
          wait_granted(0);
          draw_one(0, 0, 0);
          release_all();
        end
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    traffic = 1'b0;
    wait_idle();
    $display(
        "grants %0d, draws %0d, list returns %0d, releases %0d, next checked %0d, owners checked %0d (%0d held), most drawn %0d",
        grants, draws, list_frees, releases, next_checked, own_checked, own_held_seen, most_drawn);
    $display("hold cycles %0d, longest pages hold %0d, longest list hold %0d", hold_cycles,
             longest_pages, longest_list);
    $display("TEST PASSED");
    $finish;
  end

endmodule
