// =============================================================================
// mhj_page_alloc.sv : scratch page reservations and lists
// =============================================================================

module mhj_page_alloc #(
    parameter  mhj_pkg::build_e BUILD      = mhj_pkg::BUILD_LARGE,
    parameter  int              DRAW_PORTS = 3,
    parameter  int              NEXT_PORTS = 3,
    localparam int              SLOTS      = mhj_pkg::num_slots(BUILD),
    localparam int              CTXS       = mhj_pkg::num_ctx(BUILD),
    localparam int              OWN_PORTS  = mhj_scratch_pkg::OWN_PORTS
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // pool set-up
    input  logic                                  i_pool_reset,
    input  logic                 [          15:0] i_scratch_pages,
    input  mhj_pkg::slot_state_t                  i_slot_state     [     SLOTS],
    // reservations
    input  logic                 [     SLOTS-1:0] i_resv_req,
    input  mhj_pkg::ctx_t                         i_resv_ctx       [     SLOTS],
    input  mhj_pkg::bound_t                       i_resv_pages     [     SLOTS],
    output logic                 [     SLOTS-1:0] o_resv_grant,
    output logic                 [     SLOTS-1:0] o_resv_held,
    // job end and list return
    input  logic                 [     SLOTS-1:0] i_release,
    output logic                 [     SLOTS-1:0] o_release_done,
    input  logic                 [     SLOTS-1:0] i_list_free,
    input  mhj_pkg::list_t                        i_list_free_id   [     SLOTS],
    output logic                 [     SLOTS-1:0] o_list_free_done,
    // page draws
    input  logic                 [DRAW_PORTS-1:0] i_draw_valid,
    input  mhj_pkg::slot_t                        i_draw_slot      [DRAW_PORTS],
    input  mhj_pkg::list_t                        i_draw_list      [DRAW_PORTS],
    output logic                 [DRAW_PORTS-1:0] o_draw_ready,
    output mhj_pkg::page_idx_t                    o_draw_page,
    // next page lookups
    input  logic                 [NEXT_PORTS-1:0] i_next_valid,
    input  mhj_pkg::page_idx_t                    i_next_page      [NEXT_PORTS],
    output logic                 [NEXT_PORTS-1:0] o_next_ready,
    output logic                 [NEXT_PORTS-1:0] o_next_resp_valid,
    output mhj_pkg::page_idx_t                    o_next_resp_page,
    // owner lookups
    input  logic                 [ OWN_PORTS-1:0] i_own_valid,
    input  mhj_pkg::page_idx_t                    i_own_page       [ OWN_PORTS],
    output logic                 [ OWN_PORTS-1:0] o_own_resp_valid,
    output mhj_pkg::job_tag_t                     o_own_tag        [ OWN_PORTS],
    output logic                 [ OWN_PORTS-1:0] o_own_held,
    // counters
    output mhj_pkg::page_cnt_t                    o_pool_free,
    output mhj_pkg::page_cnt_t                    o_ctx_resv       [      CTXS],
    output mhj_pkg::page_cnt_t                    o_ctx_drawn      [      CTXS],
    // isolation holds
    output mhj_pkg::hold_t                        o_hold           [     SLOTS]
);

  localparam int PAGES = mhj_pkg::scratch_pages(BUILD);
  localparam int LISTS = mhj_pkg::PAGE_LISTS;
  localparam int PAGE_IDX_W = mhj_pkg::PAGE_IDX_W;
  localparam int RAM_ADDR_W = $clog2(PAGES);
  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int DRAW_IDX_W = (DRAW_PORTS > 1) ? $clog2(DRAW_PORTS) : 1;
  localparam int NEXT_IDX_W = (NEXT_PORTS > 1) ? $clog2(NEXT_PORTS) : 1;
  localparam int CTX_IDX_W = $clog2(CTXS);

  typedef mhj_pkg::page_idx_t page_idx_t;
  typedef mhj_pkg::page_cnt_t page_cnt_t;
  typedef mhj_scratch_pkg::gen_t gen_t;
  typedef mhj_scratch_pkg::owner_t owner_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [DRAW_IDX_W-1:0] draw_idx_t;
  typedef logic [CTX_IDX_W-1:0] ctx_idx_t;

  localparam page_cnt_t MAX_PAGES = page_cnt_t'(PAGES);

  /* verilator lint_off UNUSEDSIGNAL */  // the small build needs fewer address bits
  function automatic ram_addr_t ram_addr(page_idx_t page);
    return page[RAM_ADDR_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Pool size
  // ===========================================================================

  page_cnt_t usable;
  page_cnt_t usable_r;
  logic      pool_reset_r;

  assign usable = (i_scratch_pages > 16'(unsigned'(PAGES))) ? MAX_PAGES : page_cnt_t'(i_scratch_pages);

  // The pool is rebuilt one cycle after the pulse and after reset, so the
  // page count written with the pulse has settled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pool_reset_r <= 1'b1;
    else pool_reset_r <= i_pool_reset;
  end

  // ===========================================================================
  // Per-slot state
  // ===========================================================================

  page_cnt_t                 pool_free_r;
  page_cnt_t                 resv_r        [SLOTS];
  page_cnt_t                 drawn_r       [SLOTS];
  logic          [SLOTS-1:0] held_r;
  mhj_pkg::ctx_t             slot_ctx_r    [SLOTS];
  page_idx_t                 head_r        [SLOTS] [LISTS];
  page_idx_t                 tail_r        [SLOTS] [LISTS];
  page_cnt_t                 count_r       [SLOTS] [LISTS];
  gen_t                      gen_r         [SLOTS] [LISTS];
  page_idx_t                 free_head_r;
  page_cnt_t                 free_count_r;
  page_cnt_t                 hwm_r;

  // ===========================================================================
  // Reservations, oldest first
  // ===========================================================================

  // older_r[a][b] is set while both wait and a asked first. Requests raised in
  // one cycle are ordered by slot.
  logic          [SLOTS-1:0] waiting_r;
  logic          [SLOTS-1:0] older_r       [SLOTS];
  logic          [SLOTS-1:0] arrive;
  logic          [SLOTS-1:0] oldest;
  logic          [SLOTS-1:0] grant;
  logic          [SLOTS-1:0] fits;
  page_cnt_t                 grant_pages;
  page_cnt_t                 grant_pages_r;
  mhj_pkg::ctx_t             grant_ctx_r;

  assign arrive = i_resv_req & ~waiting_r & ~held_r & ~o_resv_grant;
  assign o_resv_held = held_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic blocked;
      blocked = 1'b0;
      for (int other = 0; other < SLOTS; other++) begin
        if (other != slot && waiting_r[other] && older_r[other][slot]) blocked = 1'b1;
      end
      oldest[slot] = waiting_r[slot] && !blocked;
      fits[slot]   = i_resv_pages[slot] <= mhj_pkg::bound_t'(pool_free_r);
    end
  end

  // Only the oldest waiter can be granted, so a later request never passes it.
  // The pool takes a grant a cycle later, to keep the compare and the update
  // in separate stages, so no grant is made in that cycle.
  always_comb begin
    grant       = '0;
    grant_pages = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (oldest[slot] && i_resv_req[slot] && fits[slot] && !pool_reset_r && o_resv_grant == '0) begin
        grant[slot] = 1'b1;
        grant_pages = page_cnt_t'(i_resv_pages[slot]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    grant_pages_r <= grant_pages;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (grant[slot]) grant_ctx_r <= i_resv_ctx[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r    <= '0;
      o_resv_grant <= '0;
      for (int slot = 0; slot < SLOTS; slot++) older_r[slot] <= '0;
    end else begin
      waiting_r    <= (waiting_r & i_resv_req & ~grant) | arrive;
      o_resv_grant <= grant;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int other = 0; other < SLOTS; other++) begin
          if (arrive[slot]) begin
            older_r[slot][other] <= arrive[other] && slot < other;
          end else if (arrive[other]) begin
            older_r[slot][other] <= waiting_r[slot] && i_resv_req[slot] && !grant[slot];
          end
        end
      end
    end
  end

  // ===========================================================================
  // List operation sequencer
  // ===========================================================================

  // One draw, list return or release runs at a time. Each holds the next
  // pointer RAM for at most one cycle per step, and lookups take it otherwise.
  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_DRAW_READ,
    SEQ_DRAW_LINK,
    SEQ_SPLICE,
    SEQ_FINISH
  } seq_e;

  seq_e                            seq_r;
  logic                            op_release_r;
  slot_idx_t                       op_slot_r;
  mhj_pkg::list_t                  op_list_r;
  logic           [DRAW_IDX_W-1:0] op_port_r;
  logic                            op_pop_r;
  page_idx_t                       op_page_r;
  logic           [     SLOTS-1:0] release_pend_r;
  logic           [     SLOTS-1:0] list_free_pend_r;
  mhj_pkg::list_t                  list_free_id_r   [SLOTS];

  // draw eligibility
  logic           [DRAW_PORTS-1:0] draw_ok;
  /* verilator lint_off UNUSEDSIGNAL */  // the index alone selects the winner
  logic           [DRAW_PORTS-1:0] draw_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [DRAW_IDX_W-1:0] draw_idx;
  logic                            draw_any;
  logic                            draw_start;

  always_comb begin
    for (int port = 0; port < DRAW_PORTS; port++) begin
      slot_idx_t slot;
      slot = i_draw_slot[port][SLOT_IDX_W-1:0];
      draw_ok[port] = i_draw_valid[port] && held_r[slot] && drawn_r[slot] < resv_r[slot]
                    && int'(i_draw_list[port]) < LISTS && !release_pend_r[slot];
    end
  end

  mhj_rr_arb #(
      .N(DRAW_PORTS)
  ) u_draw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (draw_ok),
      .i_advance  (draw_start),
      .o_grant    (draw_grant),
      .o_grant_idx(draw_idx),
      .o_valid    (draw_any)
  );

  // pick: release, then list return, then draw
  logic      release_any;
  logic      list_free_any;
  slot_idx_t release_slot;
  slot_idx_t list_free_slot;
  logic      seq_start;

  always_comb begin
    release_slot   = '0;
    list_free_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (release_pend_r[slot]) release_slot = slot_idx_t'(slot);
      if (list_free_pend_r[slot]) list_free_slot = slot_idx_t'(slot);
    end
  end

  assign release_any   = |release_pend_r;
  assign list_free_any = |list_free_pend_r;
  assign seq_start     = (seq_r == SEQ_IDLE) && !pool_reset_r;
  assign draw_start    = seq_start && !release_any && !list_free_any && draw_any;

  // current list
  page_idx_t op_head;
  page_idx_t op_tail;
  page_cnt_t op_count;
  logic      op_last_list;

  assign op_head      = head_r[op_slot_r][op_list_r];
  assign op_tail      = tail_r[op_slot_r][op_list_r];
  assign op_count     = count_r[op_slot_r][op_list_r];
  assign op_last_list = !op_release_r || int'(op_list_r) == LISTS - 1;

  // ===========================================================================
  // Next pointer RAM
  // ===========================================================================

  logic                       seq_ram;
  logic                       seq_we;
  ram_addr_t                  seq_addr;
  page_idx_t                  seq_wdata;
  logic                       ram_en;
  logic                       ram_we;
  ram_addr_t                  ram_a;
  page_idx_t                  ram_wdata;
  page_idx_t                  ram_rdata;
  logic      [NEXT_PORTS-1:0] next_grant;
  logic      [NEXT_IDX_W-1:0] next_idx;
  logic                       next_any;
  logic                       next_take;

  always_comb begin
    seq_ram   = 1'b0;
    seq_we    = 1'b0;
    seq_addr  = ram_addr(free_head_r);
    seq_wdata = op_page_r;
    case (seq_r)
      SEQ_DRAW_READ: begin
        seq_ram = free_count_r != '0;
      end
      SEQ_DRAW_LINK: begin
        seq_ram  = op_count != '0;
        seq_we   = 1'b1;
        seq_addr = ram_addr(op_tail);
      end
      SEQ_SPLICE: begin
        seq_ram   = op_count != '0;
        seq_we    = 1'b1;
        seq_addr  = ram_addr(op_tail);
        seq_wdata = free_head_r;
      end
      SEQ_IDLE, SEQ_FINISH: ;
      default: ;
    endcase
  end

  mhj_rr_arb #(
      .N(NEXT_PORTS)
  ) u_next_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_next_valid),
      .i_advance  (next_take),
      .o_grant    (next_grant),
      .o_grant_idx(next_idx),
      .o_valid    (next_any)
  );

  assign next_take    = next_any && !seq_ram;
  assign o_next_ready = next_grant & {NEXT_PORTS{next_take}};
  assign ram_en       = seq_ram || next_take;
  assign ram_we       = seq_ram && seq_we;
  assign ram_a        = seq_ram ? seq_addr : ram_addr(i_next_page[next_idx]);
  assign ram_wdata    = seq_wdata;

  mhj_spram #(
      .DEPTH(PAGES),
      .WIDTH(PAGE_IDX_W)
  ) u_next_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_a),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // next lookup response, two cycles after the accept
  logic                  next_read_r;
  logic [NEXT_PORTS-1:0] next_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_read_r       <= 1'b0;
      next_port_r       <= '0;
      o_next_resp_valid <= '0;
    end else begin
      next_read_r       <= next_take;
      next_port_r       <= o_next_ready;
      o_next_resp_valid <= next_read_r ? next_port_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_read_r) o_next_resp_page <= ram_rdata;
  end

  // ===========================================================================
  // Sequencer state
  // ===========================================================================

  page_idx_t draw_page;
  logic      draw_pop;

  assign draw_pop  = free_count_r != '0;
  assign draw_page = draw_pop ? free_head_r : page_idx_t'(hwm_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r            <= SEQ_IDLE;
      release_pend_r   <= '0;
      list_free_pend_r <= '0;
    end else begin
      release_pend_r   <= release_pend_r | i_release;
      list_free_pend_r <= list_free_pend_r | i_list_free;
      case (seq_r)
        SEQ_IDLE: begin
          if (seq_start && release_any) begin
            seq_r <= SEQ_SPLICE;
            release_pend_r[release_slot] <= i_release[release_slot];
          end else if (seq_start && list_free_any) begin
            seq_r <= SEQ_SPLICE;
            list_free_pend_r[list_free_slot] <= i_list_free[list_free_slot];
          end else if (draw_start) begin
            seq_r <= SEQ_DRAW_READ;
          end
        end
        SEQ_DRAW_READ: seq_r <= SEQ_DRAW_LINK;
        SEQ_DRAW_LINK: seq_r <= SEQ_IDLE;
        SEQ_SPLICE:    if (op_last_list) seq_r <= SEQ_FINISH;
        SEQ_FINISH:    seq_r <= SEQ_IDLE;
        default:       seq_r <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_list_free[slot]) list_free_id_r[slot] <= i_list_free_id[slot];
    end
    case (seq_r)
      SEQ_IDLE: begin
        if (release_any) begin
          op_release_r <= 1'b1;
          op_slot_r    <= release_slot;
          op_list_r    <= '0;
        end else if (list_free_any) begin
          op_release_r <= 1'b0;
          op_slot_r    <= list_free_slot;
          op_list_r    <= list_free_id_r[list_free_slot];
        end else begin
          op_release_r <= 1'b0;
          op_slot_r    <= i_draw_slot[draw_idx][SLOT_IDX_W-1:0];
          op_list_r    <= i_draw_list[draw_idx];
          op_port_r    <= draw_idx;
        end
      end
      SEQ_DRAW_READ: begin
        op_pop_r  <= draw_pop;
        op_page_r <= draw_page;
      end
      SEQ_SPLICE: if (!op_last_list) op_list_r <= op_list_r + 1'b1;
      SEQ_DRAW_LINK, SEQ_FINISH: ;
      default: ;
    endcase
  end

  // ===========================================================================
  // Lists, free list and counts
  // ===========================================================================

  logic finish_release;

  assign finish_release = (seq_r == SEQ_FINISH) && op_release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pool_reset_r) begin
      free_count_r <= '0;
      hwm_r        <= '0;
      held_r       <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        resv_r[slot]  <= '0;
        drawn_r[slot] <= '0;
        for (int list = 0; list < LISTS; list++) count_r[slot][list] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (o_resv_grant[slot]) begin
          held_r[slot] <= 1'b1;
          resv_r[slot] <= grant_pages_r;
        end
      end
      case (seq_r)
        SEQ_DRAW_LINK: begin
          if (op_pop_r) free_count_r <= free_count_r - 1'b1;
          else hwm_r <= hwm_r + 1'b1;
          count_r[op_slot_r][op_list_r] <= op_count + 1'b1;
          drawn_r[op_slot_r] <= drawn_r[op_slot_r] + 1'b1;
        end
        SEQ_SPLICE: begin
          free_count_r <= free_count_r + op_count;
          count_r[op_slot_r][op_list_r] <= '0;
          drawn_r[op_slot_r] <= drawn_r[op_slot_r] - op_count;
        end
        SEQ_FINISH: begin
          if (op_release_r) begin
            held_r[op_slot_r]  <= 1'b0;
            resv_r[op_slot_r]  <= '0;
            drawn_r[op_slot_r] <= '0;
          end
        end
        SEQ_IDLE, SEQ_DRAW_READ: ;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int list = 0; list < LISTS; list++) gen_r[slot][list] <= '0;
      end
    end else if (seq_r == SEQ_SPLICE) begin
      gen_r[op_slot_r][op_list_r] <= gen_r[op_slot_r][op_list_r] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    case (seq_r)
      SEQ_DRAW_LINK: begin
        if (op_pop_r) free_head_r <= ram_rdata;
        if (op_count == '0) head_r[op_slot_r][op_list_r] <= op_page_r;
        tail_r[op_slot_r][op_list_r] <= op_page_r;
      end
      SEQ_SPLICE: begin
        if (op_count != '0) free_head_r <= op_head;
      end
      SEQ_IDLE, SEQ_DRAW_READ, SEQ_FINISH: ;
      default: ;
    endcase
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (o_resv_grant[slot]) slot_ctx_r[slot] <= grant_ctx_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_free_r <= '0;
      usable_r    <= '0;
    end else if (pool_reset_r) begin
      pool_free_r <= usable;
      usable_r    <= usable;
    end else begin
      pool_free_r <= pool_free_r - (o_resv_grant != '0 ? grant_pages_r : '0)
                   + (finish_release ? resv_r[op_slot_r] : '0);
    end
  end

  // done pulses and the drawn page, decoded from the sequencer state
  always_comb begin
    o_draw_ready     = '0;
    o_release_done   = '0;
    o_list_free_done = '0;
    if (seq_r == SEQ_DRAW_LINK) o_draw_ready[op_port_r] = 1'b1;
    if (seq_r == SEQ_FINISH) begin
      if (op_release_r) o_release_done[op_slot_r] = 1'b1;
      else o_list_free_done[op_slot_r] = 1'b1;
    end
  end

  assign o_draw_page = op_page_r;

  // ===========================================================================
  // Owner table
  // ===========================================================================

  owner_t draw_owner;
  logic   owner_write;

  always_comb begin
    draw_owner.tag.slot  = mhj_pkg::slot_t'(op_slot_r);
    draw_owner.tag.epoch = i_slot_state[op_slot_r].epoch;
    draw_owner.list      = op_list_r;
    draw_owner.gen       = gen_r[op_slot_r][op_list_r];
  end

  // The owner is written when the page is picked, a cycle before the draw is
  // answered, so a lookup can never see the previous owner of a fresh page.
  assign owner_write = (seq_r == SEQ_DRAW_READ);

  mhj_page_alloc_owner #(
      .BUILD(BUILD)
  ) u_owner (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_write         (owner_write),
      .i_write_page    (draw_page),
      .i_write_owner   (draw_owner),
      .i_hwm           (hwm_r),
      .i_held          (held_r),
      .i_gen           (gen_r),
      .i_own_valid     (i_own_valid),
      .i_own_page      (i_own_page),
      .o_own_resp_valid(o_own_resp_valid),
      .o_own_tag       (o_own_tag),
      .o_own_held      (o_own_held)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  assign o_pool_free = pool_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        o_ctx_resv[ctx]  <= '0;
        o_ctx_drawn[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        page_cnt_t resv_sum;
        page_cnt_t drawn_sum;
        resv_sum  = '0;
        drawn_sum = '0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (held_r[slot] && slot_ctx_r[slot][CTX_IDX_W-1:0] == ctx_idx_t'(ctx)) begin
            resv_sum  = resv_sum + resv_r[slot];
            drawn_sum = drawn_sum + drawn_r[slot];
          end
        end
        o_ctx_resv[ctx]  <= resv_sum;
        o_ctx_drawn[ctx] <= drawn_sum;
      end
    end
  end

  // ===========================================================================
  // Isolation holds
  // ===========================================================================

  // A release or list return holds draws of other slots from its pick to its
  // finish, and next-page lookups while it owns the RAM.
  logic [SLOTS-1:0] op_release;
  logic [SLOTS-1:0] op_list_free;
  logic [SLOTS-1:0] draw_waits;
  logic             next_waits;

  assign next_waits = (i_next_valid & ~o_next_ready) != '0;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic op_running;
      op_running = (seq_r == SEQ_SPLICE || seq_r == SEQ_FINISH) && int'(op_slot_r) == slot;
      op_release[slot] = (op_running && op_release_r)
                         || (seq_start && release_any && int'(release_slot) == slot);
      op_list_free[slot] = (op_running && !op_release_r)
                           || (seq_start && !release_any && list_free_any
                               && int'(list_free_slot) == slot);
      draw_waits[slot] = 1'b0;
      for (int port = 0; port < DRAW_PORTS; port++) begin
        if (i_draw_valid[port] && int'(i_draw_slot[port]) != slot) draw_waits[slot] = 1'b1;
      end
      o_hold[slot]       = '0;
      o_hold[slot].pages = op_release[slot] && (draw_waits[slot] || next_waits);
      o_hold[slot].list  = op_list_free[slot] && (draw_waits[slot] || next_waits);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  page_cnt_t resv_total;
  page_cnt_t drawn_total;
  logic      lists_match;

  always_comb begin
    resv_total  = '0;
    drawn_total = '0;
    lists_match = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      page_cnt_t listed;
      listed      = '0;
      resv_total  = resv_total + resv_r[slot];
      drawn_total = drawn_total + drawn_r[slot];
      for (int list = 0; list < LISTS; list++) listed = listed + count_r[slot][list];
      if (listed != drawn_r[slot] || drawn_r[slot] > resv_r[slot]) lists_match = 1'b0;
    end
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || pool_reset_r)
      pool_free_r + resv_total == usable_r);

  a_pages_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || pool_reset_r)
      free_count_r + drawn_total == hwm_r && hwm_r <= usable_r);

  a_lists_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || pool_reset_r) lists_match);

  a_idle_pool_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || pool_reset_r)
      held_r == '0 |-> pool_free_r == usable_r && resv_total == '0 && drawn_total == '0);

  a_reset_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pool_reset |-> held_r == '0 && waiting_r == '0 && seq_r == SEQ_IDLE);

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant != '0 |-> (grant & oldest) == grant);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_release & release_pend_r) == '0 && (i_list_free & list_free_pend_r) == '0);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_list_assert
    a_list_free_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_list_free[slot] |-> int'(i_list_free_id[slot]) < LISTS);
  end

  a_draw_page_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_r == SEQ_DRAW_READ |-> page_cnt_t'(draw_page) < usable_r);

  // Packed copy, because $stable of an unpacked array element fails in Verilator.
  logic [DRAW_PORTS-1:0][mhj_pkg::SLOT_W+mhj_pkg::LIST_W-1:0] draw_req_packed;

  always_comb begin
    for (int port = 0; port < DRAW_PORTS; port++) begin
      draw_req_packed[port] = {i_draw_slot[port], i_draw_list[port]};
    end
  end

  for (genvar port = 0; port < DRAW_PORTS; port++) begin : g_draw_assert
    logic [SLOT_IDX_W-1:0] slot;
    assign slot = i_draw_slot[port][SLOT_IDX_W-1:0];

    a_draw_within_reservation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_draw_valid[port] && !(seq_r == SEQ_DRAW_LINK && op_port_r == draw_idx_t'(port))
        |-> int'(i_draw_slot[port]) < SLOTS && held_r[slot] && drawn_r[slot] < resv_r[slot]);

    a_draw_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_draw_valid[port] && !o_draw_ready[port] |=> i_draw_valid[port] && $stable(
        draw_req_packed[port]
    ));
  end
`endif

endmodule
