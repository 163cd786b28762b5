// =============================================================================
// mhj_host_if_regs.sv : global and per-context register file
// =============================================================================

module mhj_host_if_regs
  import mhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int CTXS = num_ctx(BUILD),
    localparam int SLOTS = num_slots(BUILD),
    localparam int SQ_BASE_W = ADDR_W - 6,
    localparam int CQ_BASE_W = ADDR_W - 5,
    localparam int LOG2_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // register access
    input  logic                   i_wr_valid,
    input  logic [AXIL_ADDR_W-1:0] i_wr_addr,
    input  logic [           31:0] i_wr_data,
    input  logic [            3:0] i_wr_strb,
    output logic                   o_wr_err,
    input  logic [AXIL_ADDR_W-1:0] i_rd_addr,
    output logic [           31:0] o_rd_data,
    output logic                   o_rd_err,

    // engine status
    input logic [ CTXS-1:0] i_ctx_busy,
    input logic [SLOTS-1:0] i_slot_active,
    input logic [SLOTS-1:0] i_slot_shadow,

    // scratch pool
    input page_cnt_t i_pool_free,
    input page_cnt_t i_ctx_resv [CTXS],
    input page_cnt_t i_ctx_drawn[CTXS],

    // ring events
    input logic [CTXS-1:0] i_sq_advance,
    input logic [CTXS-1:0] i_cq_advance,
    input logic [CTXS-1:0] i_cpl_error,
    input logic [CTXS-1:0] i_ring_fault,
    input logic [CTXS-1:0] i_cpl_wait,

    // context state
    output logic      [     CTXS-1:0] o_enable,
    output logic      [     CTXS-1:0] o_fault,
    output logic      [     CTXS-1:0] o_ring_reset,
    output logic      [     CTXS-1:0] o_abort,
    output logic      [     CTXS-1:0] o_irq,
    output logic      [   LOG2_W-1:0] o_ring_log2    [CTXS],
    output logic      [SQ_BASE_W-1:0] o_sq_base      [CTXS],
    output logic      [CQ_BASE_W-1:0] o_cq_base      [CTXS],
    output ring_idx_t                 o_sq_head      [CTXS],
    output ring_idx_t                 o_sq_tail      [CTXS],
    output ring_idx_t                 o_cq_head      [CTXS],
    output ring_idx_t                 o_cq_tail      [CTXS],
    output logic      [ WEIGHT_W-1:0] o_weight       [CTXS],
    output logic      [  QUOTA_W-1:0] o_quota        [CTXS],
    output window_t                   o_win          [CTXS],
    output page_t                     o_scratch_base,
    output logic      [         15:0] o_scratch_pages,
    output logic                      o_pool_reset
);

  localparam int CIDX_W = $clog2(CTXS);
  localparam int IRQ_W = 3;
  localparam int SQ_ALIGN = 6;
  localparam int CQ_ALIGN = 5;
  localparam int PAGE_ALIGN = 12;
  localparam int LO_PAGE_W = 32 - PAGE_ALIGN;
  localparam int HI_PAGE_W = PAGE_W - LO_PAGE_W;
  localparam int SHADOW_LSB = 8;
  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_CTX = CTX_BASE[15:12];

  localparam logic [31:0] CONFIG_VALUE = {
    8'd0, 8'(num_banks(BUILD)), 4'(num_lanes(BUILD)), 4'(SLOTS), 8'(CTXS)
  };

  typedef struct packed {
    logic                 enable;
    logic                 fault;
    logic [LOG2_W-1:0]    ring_log2;
    logic [SQ_BASE_W-1:0] sq_base;
    logic [CQ_BASE_W-1:0] cq_base;
    ring_idx_t            sq_tail;
    ring_idx_t            sq_head;
    ring_idx_t            cq_tail;
    ring_idx_t            cq_head;
    logic [WEIGHT_W-1:0]  weight;
    logic [QUOTA_W-1:0]   quota;
    logic [IRQ_W-1:0]     irq_status;
    logic [IRQ_W-1:0]     irq_enable;
    logic [LO_PAGE_W-1:0] win_base_lo;
    logic [31:0]          win_base_hi;
    logic [LO_PAGE_W-1:0] win_size_lo;
    logic [31:0]          win_size_hi;
    window_t              win;
  } ctx_regs_t;

  typedef struct packed {
    logic             mapped;
    logic             global_reg;
    logic [CTX_W-1:0] ctx;
    logic [7:0]       offset;
    logic [11:0]      global_offset;
  } decode_t;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // byte address bits 1:0 are ignored
  function automatic decode_t decode(logic [AXIL_ADDR_W-1:0] addr);
    decode_t dec;
    logic    ctx_offset_ok;
    dec.ctx = addr[11:8];
    dec.offset = {addr[7:2], 2'b00};
    dec.global_offset = {addr[11:2], 2'b00};
    dec.global_reg = (addr[15:12] == REGION_GLOBAL);
    ctx_offset_ok     = (dec.offset <= CREG_PAGES) ||
                        (dec.offset >= CREG_WIN_BASE_LO && dec.offset <= CREG_WIN_SIZE_HI);
    if (dec.global_reg) dec.mapped = (dec.global_offset <= REG_POOL_FREE[11:0]);
    else dec.mapped = (addr[15:12] == REGION_CTX) && (int'(dec.ctx) < CTXS) && ctx_offset_ok;
    return dec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ctx_regs_t ctx_reset_value();
    ctx_regs_t regs;
    regs        = '0;
    regs.weight = WEIGHT_W'(1);
    return regs;
  endfunction

  function automatic logic [16:0] ring_size(logic [LOG2_W-1:0] log2);
    return 17'd1 << log2;
  endfunction

  // ===========================================================================
  // Register reads
  // ===========================================================================

  // Packed so that synthesis keeps the registers as flops: every context is
  // read in parallel, and an inferred memory would exceed the macro limit.
  ctx_regs_t [CTXS-1:0] ctx_r;
  ctx_regs_t ctx_nxt [CTXS];
  logic [LO_PAGE_W-1:0] scratch_lo_r;
  logic [31:0] scratch_hi_r;
  logic [15:0] scratch_pages_r;
  logic [CTXS-1:0] irq_r;

  /* verilator lint_off UNUSEDSIGNAL */  // the live window is not readable
  function automatic logic [31:0] ctx_read(ctx_regs_t regs, logic [7:0] offset, logic busy,
                                           logic cpl_wait, page_cnt_t resv, page_cnt_t drawn);
    logic [31:0] word;
    word = '0;
    case (offset)
      CREG_CTRL:        word[CTRL_ENABLE] = regs.enable;
      CREG_STATUS: begin
        word[STAT_BUSY]     = busy;
        word[STAT_FAULT]    = regs.fault;
        word[STAT_CPL_WAIT] = cpl_wait;
      end
      CREG_SQ_BASE_LO:  word = {regs.sq_base[31-SQ_ALIGN:0], SQ_ALIGN'(0)};
      CREG_SQ_BASE_HI:  word = regs.sq_base[SQ_BASE_W-1-:32];
      CREG_CQ_BASE_LO:  word = {regs.cq_base[31-CQ_ALIGN:0], CQ_ALIGN'(0)};
      CREG_CQ_BASE_HI:  word = regs.cq_base[CQ_BASE_W-1-:32];
      CREG_RING_LOG2:   word[LOG2_W-1:0] = regs.ring_log2;
      CREG_SQ_TAIL:     word[RING_IDX_W-1:0] = regs.sq_tail;
      CREG_SQ_HEAD:     word[RING_IDX_W-1:0] = regs.sq_head;
      CREG_CQ_TAIL:     word[RING_IDX_W-1:0] = regs.cq_tail;
      CREG_CQ_HEAD:     word[RING_IDX_W-1:0] = regs.cq_head;
      CREG_WEIGHT:      word[WEIGHT_W-1:0] = regs.weight;
      CREG_QUOTA:       word[QUOTA_W-1:0] = regs.quota;
      CREG_IRQ_STATUS:  word[IRQ_W-1:0] = regs.irq_status;
      CREG_IRQ_ENABLE:  word[IRQ_W-1:0] = regs.irq_enable;
      CREG_PAGES: begin
        word[PAGE_CNT_W-1:0]    = resv;
        word[16+:PAGE_CNT_W]    = drawn;
      end
      CREG_WIN_BASE_LO: word = {regs.win_base_lo, PAGE_ALIGN'(0)};
      CREG_WIN_BASE_HI: word = regs.win_base_hi;
      CREG_WIN_SIZE_LO: word = {regs.win_size_lo, PAGE_ALIGN'(0)};
      CREG_WIN_SIZE_HI: word = regs.win_size_hi;
      default:          word = '0;
    endcase
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] global_read(logic [11:0] offset);
    logic [31:0] word;
    word = '0;
    case (offset)
      REG_ID[11:0]:            word = REG_ID_VALUE;
      REG_CONFIG[11:0]:        word = CONFIG_VALUE;
      REG_SCRATCH_LO[11:0]:    word = {scratch_lo_r, PAGE_ALIGN'(0)};
      REG_SCRATCH_HI[11:0]:    word = scratch_hi_r;
      REG_SCRATCH_PAGES[11:0]: word[15:0] = scratch_pages_r;
      REG_IRQ_SUMMARY[11:0]:   word[CTXS-1:0] = irq_r;
      REG_SLOT_STATUS[11:0]: begin
        word[SLOTS-1:0]         = i_slot_active;
        word[SHADOW_LSB+:SLOTS] = i_slot_shadow;
      end
      REG_POOL_FREE[11:0]:     word[PAGE_CNT_W-1:0] = i_pool_free;
      default:                 word = '0;
    endcase
    return word;
  endfunction

  decode_t rd_dec;
  decode_t wr_dec;
  logic [CIDX_W-1:0] rd_idx;
  logic [CIDX_W-1:0] wr_idx;
  logic [31:0] wr_old;
  logic [31:0] wr_mask;
  logic [31:0] wr_merged;

  assign rd_dec = decode(i_rd_addr);
  assign wr_dec = decode(i_wr_addr);
  assign rd_idx = rd_dec.ctx[CIDX_W-1:0];
  assign wr_idx = wr_dec.ctx[CIDX_W-1:0];

  always_comb begin
    o_rd_data = '0;
    if (!rd_dec.mapped) o_rd_data = '0;
    else if (rd_dec.global_reg) o_rd_data = global_read(rd_dec.global_offset);
    else o_rd_data = ctx_read(ctx_r[rd_idx], rd_dec.offset, i_ctx_busy[rd_idx], i_cpl_wait[rd_idx],
                                i_ctx_resv[rd_idx], i_ctx_drawn[rd_idx]);
  end

  assign o_rd_err = !rd_dec.mapped;
  assign o_wr_err = !wr_dec.mapped;

  // Writes merge the strobed bytes into the value a read would return.
  always_comb begin
    if (wr_dec.global_reg) wr_old = global_read(wr_dec.global_offset);
    else wr_old = ctx_read(ctx_r[wr_idx], wr_dec.offset, i_ctx_busy[wr_idx], i_cpl_wait[wr_idx],
                            i_ctx_resv[wr_idx], i_ctx_drawn[wr_idx]);
    for (int lane = 0; lane < 4; lane++) wr_mask[8*lane+:8] = {8{i_wr_strb[lane]}};
    wr_merged = (wr_old & ~wr_mask) | (i_wr_data & wr_mask);
  end

  // ===========================================================================
  // Context next state
  // ===========================================================================

  logic      [CTXS-1:0] ctx_wr;
  logic      [CTXS-1:0] abort_nxt;
  logic      [CTXS-1:0] abort_r;
  logic      [CTXS-1:0] ring_reset;
  logic      [CTXS-1:0] doorbell;
  logic      [CTXS-1:0] doorbell_fault;
  logic      [CTXS-1:0] fault_event;
  ring_idx_t            sq_pending     [CTXS];

  always_comb begin
    for (int c = 0; c < CTXS; c++) begin
      ctx_wr[c] = i_wr_valid && wr_dec.mapped && !wr_dec.global_reg && (int'(wr_idx) == c);
      ctx_nxt[c] = ctx_r[c];
      abort_nxt[c] = 1'b0;
      ring_reset[c] = ctx_wr[c] && (wr_dec.offset == CREG_RING_LOG2) && !ctx_r[c].enable &&
          i_wr_strb[0];
      doorbell[c] = ctx_wr[c] && (wr_dec.offset == CREG_SQ_TAIL);

      // host writes
      if (ctx_wr[c]) begin
        case (wr_dec.offset)
          CREG_CTRL: begin
            if (wr_merged[CTRL_ABORT]) begin
              abort_nxt[c]      = 1'b1;
              ctx_nxt[c].enable = 1'b0;
            end else begin
              ctx_nxt[c].enable = wr_merged[CTRL_ENABLE];
              if (wr_merged[CTRL_ENABLE]) ctx_nxt[c].fault = 1'b0;
            end
          end
          CREG_SQ_BASE_LO:
          if (!ctx_r[c].enable) ctx_nxt[c].sq_base[31-SQ_ALIGN:0] = wr_merged[31:SQ_ALIGN];
          CREG_SQ_BASE_HI: if (!ctx_r[c].enable) ctx_nxt[c].sq_base[SQ_BASE_W-1-:32] = wr_merged;
          CREG_CQ_BASE_LO:
          if (!ctx_r[c].enable) ctx_nxt[c].cq_base[31-CQ_ALIGN:0] = wr_merged[31:CQ_ALIGN];
          CREG_CQ_BASE_HI: if (!ctx_r[c].enable) ctx_nxt[c].cq_base[CQ_BASE_W-1-:32] = wr_merged;
          CREG_RING_LOG2: if (!ctx_r[c].enable) ctx_nxt[c].ring_log2 = wr_merged[LOG2_W-1:0];
          CREG_SQ_TAIL: ctx_nxt[c].sq_tail = wr_merged[RING_IDX_W-1:0];
          CREG_CQ_HEAD: ctx_nxt[c].cq_head = wr_merged[RING_IDX_W-1:0];
          CREG_WEIGHT: ctx_nxt[c].weight = wr_merged[WEIGHT_W-1:0];
          CREG_QUOTA: ctx_nxt[c].quota = wr_merged[QUOTA_W-1:0];
          CREG_IRQ_STATUS:
          ctx_nxt[c].irq_status = ctx_r[c].irq_status & ~(i_wr_data[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]);
          CREG_IRQ_ENABLE: ctx_nxt[c].irq_enable = wr_merged[IRQ_W-1:0];
          CREG_WIN_BASE_LO: ctx_nxt[c].win_base_lo = wr_merged[31:PAGE_ALIGN];
          CREG_WIN_BASE_HI: ctx_nxt[c].win_base_hi = wr_merged;
          CREG_WIN_SIZE_LO: ctx_nxt[c].win_size_lo = wr_merged[31:PAGE_ALIGN];
          CREG_WIN_SIZE_HI: begin
            ctx_nxt[c].win_size_hi = wr_merged;
            ctx_nxt[c].win.base = {ctx_r[c].win_base_hi[HI_PAGE_W-1:0], ctx_r[c].win_base_lo};
            ctx_nxt[c].win.size = {wr_merged[HI_PAGE_W-1:0], ctx_r[c].win_size_lo};
          end
          default: ;
        endcase
      end

      // ring counters
      if (ring_reset[c]) begin
        ctx_nxt[c].sq_head = '0;
        ctx_nxt[c].sq_tail = '0;
        ctx_nxt[c].cq_head = '0;
        ctx_nxt[c].cq_tail = '0;
      end else begin
        if (i_sq_advance[c]) ctx_nxt[c].sq_head = ctx_r[c].sq_head + 1'b1;
        if (i_cq_advance[c]) ctx_nxt[c].cq_tail = ctx_r[c].cq_tail + 1'b1;
      end

      // doorbell check
      sq_pending[c]     = ctx_nxt[c].sq_tail - ctx_nxt[c].sq_head;
      doorbell_fault[c] = doorbell[c] && ({1'b0, sq_pending[c]} > ring_size(ctx_r[c].ring_log2));

      // faults and interrupts
      fault_event[c]    = i_ring_fault[c] || doorbell_fault[c];
      if (fault_event[c]) begin
        ctx_nxt[c].fault  = 1'b1;
        ctx_nxt[c].enable = 1'b0;
      end
      ctx_nxt[c].irq_status[IRQ_DONE] = ctx_nxt[c].irq_status[IRQ_DONE] | i_cq_advance[c];
      ctx_nxt[c].irq_status[IRQ_ERROR] = ctx_nxt[c].irq_status[IRQ_ERROR] |
          (i_cq_advance[c] & i_cpl_error[c]);
      ctx_nxt[c].irq_status[IRQ_FAULT] = ctx_nxt[c].irq_status[IRQ_FAULT] | fault_event[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CTXS; c++) ctx_r[c] <= ctx_reset_value();
      abort_r <= '0;
      irq_r   <= '0;
    end else begin
      for (int c = 0; c < CTXS; c++) begin
        ctx_r[c] <= ctx_nxt[c];
        irq_r[c] <= |(ctx_r[c].irq_status & ctx_r[c].irq_enable);
      end
      abort_r <= abort_nxt;
    end
  end

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic scratch_open;
  logic scratch_wr;

  assign scratch_open = !(|o_enable) && !(|i_slot_active) && !(|i_slot_shadow);
  assign scratch_wr   = i_wr_valid && wr_dec.mapped && wr_dec.global_reg && scratch_open;

  // Every page returns to the pool when the region changes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pool_reset <= 1'b0;
    end else begin
      o_pool_reset <= scratch_wr && (wr_dec.global_offset inside {REG_SCRATCH_LO[11:0],
          REG_SCRATCH_HI[11:0], REG_SCRATCH_PAGES[11:0]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_lo_r    <= '0;
      scratch_hi_r    <= '0;
      scratch_pages_r <= '0;
    end else if (scratch_wr) begin
      case (wr_dec.global_offset)
        REG_SCRATCH_LO[11:0]:    scratch_lo_r <= wr_merged[31:PAGE_ALIGN];
        REG_SCRATCH_HI[11:0]:    scratch_hi_r <= wr_merged;
        REG_SCRATCH_PAGES[11:0]: scratch_pages_r <= wr_merged[15:0];
        default:                 ;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Decoded again outside the next-state block, because the completion
  // writer's response path feeds that block through CQ_TAIL.
  for (genvar c = 0; c < CTXS; c++) begin : g_ring_reset
    assign o_ring_reset[c] = i_wr_valid && wr_dec.mapped && !wr_dec.global_reg &&
        (int'(wr_idx) == c) && (wr_dec.offset == CREG_RING_LOG2) && !ctx_r[c].enable &&
        i_wr_strb[0];
  end

  for (genvar c = 0; c < CTXS; c++) begin : g_out
    assign o_enable[c]    = ctx_r[c].enable;
    assign o_fault[c]      = ctx_r[c].fault;
    assign o_ring_log2[c] = ctx_r[c].ring_log2;
    assign o_sq_base[c]   = ctx_r[c].sq_base;
    assign o_cq_base[c]   = ctx_r[c].cq_base;
    assign o_sq_head[c]   = ctx_r[c].sq_head;
    assign o_sq_tail[c]   = ctx_r[c].sq_tail;
    assign o_cq_head[c]   = ctx_r[c].cq_head;
    assign o_cq_tail[c]   = ctx_r[c].cq_tail;
    assign o_weight[c]    = ctx_r[c].weight;
    assign o_quota[c]     = ctx_r[c].quota;
    assign o_win[c]       = ctx_r[c].win;
  end

  assign o_abort         = abort_r;
  assign o_irq           = irq_r;
  assign o_scratch_base  = {scratch_hi_r[HI_PAGE_W-1:0], scratch_lo_r};
  assign o_scratch_pages = scratch_pages_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fault_disables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fault & o_enable) == '0);

  a_abort_pulse_disables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_abort & o_enable) == '0);

  a_single_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ctx_wr));
`endif

endmodule
