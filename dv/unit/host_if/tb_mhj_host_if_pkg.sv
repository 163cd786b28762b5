// =============================================================================
// tb_mhj_host_if_pkg.sv : register and memory models for the host interface
// =============================================================================

package tb_mhj_host_if_pkg;

  import mhj_pkg::*;

  localparam int MAX_CTXS = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_LOST = 2'b11;

  // per-context register offsets, in map order
  localparam int NUM_CTX_REGS = 19;
  localparam logic [7:0] CTX_OFFSETS[NUM_CTX_REGS] = '{
      8'h00,
      8'h04,
      8'h08,
      8'h0C,
      8'h10,
      8'h14,
      8'h18,
      8'h1C,
      8'h20,
      8'h24,
      8'h28,
      8'h2C,
      8'h30,
      8'h34,
      8'h38,
      8'h40,
      8'h44,
      8'h48,
      8'h4C
  };
  localparam int NUM_GLOBAL_REGS = 7;

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  function automatic logic [15:0] ctx_addr(int ctx, logic [7:0] offset);
    return 16'h1000 + 16'(ctx) * 16'h0100 + {8'h00, offset};
  endfunction

  // Completion entry as the host sees it, assembled byte by byte.
  function automatic logic [255:0] cpl_entry(cpl_t cpl, logic phase, int ctx);
    logic [  7:0] bytes [32];
    logic [255:0] entry;
    foreach (bytes[index]) bytes[index] = 8'h00;
    for (int index = 0; index < 4; index++) bytes[index] = cpl.cookie[8*index+:8];
    bytes[4] = 8'(cpl.status);
    bytes[5] = 8'h00;
    bytes[6] = {7'd0, phase};
    bytes[7] = 8'(ctx);
    for (int index = 0; index < 8; index++) bytes[8+index] = cpl.rows[8*index+:8];
    bytes[16] = cpl.index[7:0];
    bytes[17] = cpl.index[15:8];
    for (int index = 0; index < 32; index++) entry[8*index+:8] = bytes[index];
    return entry;
  endfunction

  // ===========================================================================
  // Register model
  // ===========================================================================

  class reg_model;
    int            ctxs;
    int            slots;
    int            lanes;
    int            banks;

    bit            enable        [MAX_CTXS];
    bit            fault         [MAX_CTXS];
    logic   [ 3:0] ring_log2     [MAX_CTXS];
    logic   [63:0] sq_base       [MAX_CTXS];
    logic   [63:0] cq_base       [MAX_CTXS];
    logic   [15:0] sq_tail       [MAX_CTXS];
    logic   [15:0] sq_head       [MAX_CTXS];
    logic   [15:0] cq_tail       [MAX_CTXS];
    logic   [15:0] cq_head       [MAX_CTXS];
    logic   [ 3:0] weight        [MAX_CTXS];
    logic   [15:0] quota         [MAX_CTXS];
    logic   [ 2:0] irq_status    [MAX_CTXS];
    logic   [ 2:0] irq_enable    [MAX_CTXS];
    logic   [31:0] win_stage     [MAX_CTXS] [4];
    logic   [63:0] win_base      [MAX_CTXS];
    logic   [63:0] win_size      [MAX_CTXS];
    int            abort_count   [MAX_CTXS];
    longint        irq_cycle     [MAX_CTXS] [3];
    int            fault_count   [MAX_CTXS];
    int            ring_gen      [MAX_CTXS];

    logic   [63:0] scratch_base;
    logic   [15:0] scratch_pages;
    logic   [14:0] pool_free;
    logic   [14:0] ctx_resv        [16];
    logic   [14:0] ctx_drawn       [16];
    int            pool_resets;

    // inputs the model does not own
    bit            busy          [MAX_CTXS];
    bit            cpl_wait      [MAX_CTXS];
    logic   [ 3:0] slot_active;
    logic   [ 3:0] slot_shadow;

    function new(int ctxs, int slots, int lanes, int banks);
      this.ctxs   = ctxs;
      this.slots  = slots;
      this.lanes  = lanes;
      this.banks  = banks;
      slot_active = '0;
      slot_shadow = '0;
      foreach (busy[c]) busy[c] = 0;
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < MAX_CTXS; c++) begin
        enable[c]      = 0;
        fault[c]       = 0;
        ring_log2[c]   = '0;
        sq_base[c]     = '0;
        cq_base[c]     = '0;
        sq_tail[c]     = '0;
        sq_head[c]     = '0;
        cq_tail[c]     = '0;
        cq_head[c]     = '0;
        ring_gen[c]    = 0;
        weight[c]      = 4'd1;
        quota[c]       = '0;
        irq_status[c]  = '0;
        irq_enable[c]  = '0;
        win_base[c]    = '0;
        win_size[c]    = '0;
        abort_count[c] = 0;
        fault_count[c] = 0;
        for (int word = 0; word < 4; word++) win_stage[c][word] = '0;
        for (int bit_index = 0; bit_index < 3; bit_index++) irq_cycle[c][bit_index] = -1;
        cpl_wait[c] = 0;
      end
      scratch_base  = '0;
      scratch_pages = '0;
      pool_free     = '0;
      pool_resets   = 0;
      for (int c = 0; c < 16; c++) begin
        ctx_resv[c]  = '0;
        ctx_drawn[c] = '0;
      end
    endfunction

    function logic [16:0] ring_size(int c);
      return 17'd1 << ring_log2[c];
    endfunction

    function bit irq_line(int c);
      return |(irq_status[c] & irq_enable[c]);
    endfunction

    function bit scratch_open();
      for (int c = 0; c < ctxs; c++) if (enable[c]) return 0;
      return (slot_active == 0) && (slot_shadow == 0);
    endfunction

    // Interrupt events carry the cycle they happened in, so a clear that
    // executes in the same cycle as an event keeps the event.
    function void raise_fault(int c, longint when);
      fault[c] = 1;
      enable[c] = 0;
      irq_status[c][IRQ_FAULT] = 1'b1;
      irq_cycle[c][IRQ_FAULT] = when;
      fault_count[c]++;
    endfunction

    function void sq_advance(int c);
      sq_head[c] = sq_head[c] + 16'd1;
    endfunction

    function void cpl_done(int c, bit error, longint when);
      cq_tail[c] = cq_tail[c] + 16'd1;
      irq_status[c][IRQ_DONE] = 1'b1;
      irq_cycle[c][IRQ_DONE] = when;
      if (error) begin
        irq_status[c][IRQ_ERROR] = 1'b1;
        irq_cycle[c][IRQ_ERROR]  = when;
      end
    endfunction

    function bit cq_has_space(int c);
      logic [15:0] used;
      used = cq_tail[c] - cq_head[c];
      return {1'b0, used} < ring_size(c);
    endfunction

    // Returns 1 for an unmapped address.
    function bit read(logic [15:0] addr, output logic [31:0] data);
      int         c;
      logic [7:0] offset;
      data = '0;
      if (addr[15:12] == 4'h0) begin
        case ({
          addr[11:2], 2'b00
        })
          12'h000: data = 32'h4D48_4A01;
          12'h004: data = {8'd0, 8'(banks), 4'(lanes), 4'(slots), 8'(ctxs)};
          12'h008: data = {scratch_base[31:12], 12'd0};
          12'h00C: data = scratch_base[63:32];
          12'h010: data = {16'd0, scratch_pages};
          12'h014: for (int k = 0; k < ctxs; k++) data[k] = irq_line(k);
          12'h018: data = {16'd0, 4'd0, slot_shadow, 4'd0, slot_active};
          12'h01C: data = {17'd0, pool_free};
          default: return 1;
        endcase
        return 0;
      end
      if (addr[15:12] != 4'h1 || int'(addr[11:8]) >= ctxs) return 1;
      c = int'(addr[11:8]);
      offset = {addr[7:2], 2'b00};
      case (offset)
        8'h00:   data = {31'd0, enable[c]};
        8'h04:   data = {29'd0, cpl_wait[c], fault[c], busy[c]};
        8'h08:   data = {sq_base[c][31:6], 6'd0};
        8'h0C:   data = sq_base[c][63:32];
        8'h10:   data = {cq_base[c][31:5], 5'd0};
        8'h14:   data = cq_base[c][63:32];
        8'h18:   data = {28'd0, ring_log2[c]};
        8'h1C:   data = {16'd0, sq_tail[c]};
        8'h20:   data = {16'd0, sq_head[c]};
        8'h24:   data = {16'd0, cq_tail[c]};
        8'h28:   data = {16'd0, cq_head[c]};
        8'h2C:   data = {28'd0, weight[c]};
        8'h30:   data = {16'd0, quota[c]};
        8'h34:   data = {29'd0, irq_status[c]};
        8'h38:   data = {29'd0, irq_enable[c]};
        8'h3C:   data = {1'b0, ctx_drawn[c], 1'b0, ctx_resv[c]};
        8'h40:   data = win_stage[c][0];
        8'h44:   data = win_stage[c][1];
        8'h48:   data = win_stage[c][2];
        8'h4C:   data = win_stage[c][3];
        default: return 1;
      endcase
      return 0;
    endfunction

    // Returns 1 for an unmapped address, which has no effect.
    function bit write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                       longint when = 64'h7FFF_FFFF_FFFF_FFFF);
      logic [31:0] old;
      logic [31:0] mask;
      logic [31:0] value;
      logic [15:0] pending;
      int          c;
      if (read(addr, old)) return 1;
      mask  = byte_mask(strb);
      value = (old & ~mask) | (data & mask);
      if (addr[15:12] == 4'h0) begin
        if (!scratch_open()) return 0;
        case ({
          addr[11:2], 2'b00
        })
          12'h008: begin
            scratch_base[31:12] = value[31:12];
            pool_resets++;
          end
          12'h00C: begin
            scratch_base[63:32] = value;
            pool_resets++;
          end
          12'h010: begin
            scratch_pages = value[15:0];
            pool_resets++;
          end
          default: ;
        endcase
        return 0;
      end
      c = int'(addr[11:8]);
      case ({
        addr[7:2], 2'b00
      })
        8'h00: begin
          if (strb[0] && data[1]) begin
            abort_count[c]++;
            enable[c] = 0;
          end else if (strb[0]) begin
            enable[c] = data[0];
            if (data[0]) fault[c] = 0;
          end
        end
        8'h08:   if (!enable[c]) sq_base[c][31:6] = value[31:6];
        8'h0C:   if (!enable[c]) sq_base[c][63:32] = value;
        8'h10:   if (!enable[c]) cq_base[c][31:5] = value[31:5];
        8'h14:   if (!enable[c]) cq_base[c][63:32] = value;
        8'h18: begin
          if (!enable[c] && strb[0]) begin
            ring_log2[c] = data[3:0];
            sq_head[c]   = '0;
            sq_tail[c]   = '0;
            cq_head[c]   = '0;
            cq_tail[c]   = '0;
            ring_gen[c]++;
          end
        end
        8'h1C: begin
          sq_tail[c] = value[15:0];
          pending = sq_tail[c] - sq_head[c];
          if ({1'b0, pending} > ring_size(c)) raise_fault(c, when);
        end
        8'h28:   cq_head[c] = value[15:0];
        8'h2C:   weight[c] = value[3:0];
        8'h30:   quota[c] = value[15:0];
        8'h34: begin
          for (int bit_index = 0; bit_index < 3; bit_index++) begin
            if (data[bit_index] && mask[bit_index] && irq_cycle[c][bit_index] < when)
              irq_status[c][bit_index] = 1'b0;
          end
        end
        8'h38:   irq_enable[c] = value[2:0];
        8'h40:   win_stage[c][0] = {value[31:12], 12'd0};
        8'h44:   win_stage[c][1] = value;
        8'h48:   win_stage[c][2] = {value[31:12], 12'd0};
        8'h4C: begin
          win_stage[c][3] = value;
          win_base[c] = {win_stage[c][1], win_stage[c][0]};
          win_size[c] = {win_stage[c][3], win_stage[c][2]};
        end
        default: ;
      endcase
      return 0;
    endfunction

    // window a SIZE_HI write would make live, without applying it
    function void preview_window(int c, logic [31:0] data, logic [3:0] strb,
                                 output logic [63:0] base, output logic [63:0] size);
      logic [31:0] mask;
      mask = byte_mask(strb);
      base = {win_stage[c][1], win_stage[c][0]};
      size = {(win_stage[c][3] & ~mask) | (data & mask), win_stage[c][2]};
    endfunction
  endclass

  // ===========================================================================
  // Sparse host memory
  // ===========================================================================

  class host_memory;
    logic [7:0] bytes[logic [63:0]];

    // unwritten bytes read as a pattern of their address
    function logic [7:0] read_byte(logic [63:0] addr);
      if (bytes.exists(addr)) return bytes[addr];
      return addr[7:0] ^ addr[15:8] ^ 8'h5A;
    endfunction

    function void write_byte(logic [63:0] addr, logic [7:0] value);
      bytes[addr] = value;
    endfunction

    function logic [511:0] read_block(logic [63:0] addr);
      logic [511:0] block;
      for (int index = 0; index < 64; index++) block[8*index+:8] = read_byte(addr + 64'(index));
      return block;
    endfunction

    function void write_block(logic [63:0] addr, logic [511:0] block);
      for (int index = 0; index < 64; index++) write_byte(addr + 64'(index), block[8*index+:8]);
    endfunction

    function logic [255:0] read_entry(logic [63:0] addr);
      logic [255:0] entry;
      for (int index = 0; index < 32; index++) entry[8*index+:8] = read_byte(addr + 64'(index));
      return entry;
    endfunction
  endclass

endpackage
