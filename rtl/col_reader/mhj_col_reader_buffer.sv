// =============================================================================
// mhj_col_reader_buffer.sv : column block pools with even/odd pair reads
// =============================================================================

module mhj_col_reader_buffer
  import mhj_pkg::*;
#(
    parameter  build_e BUILD       = BUILD_LARGE,
    parameter  int     BLOCK_BEATS = 8,
    parameter  int     COL_BLOCKS  = 16,
    localparam int     SLOTS       = num_slots(BUILD),
    localparam int     AXI_DW      = axi_data_w(BUILD),
    localparam int     SLOT_IDX_W  = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int     DSTREAMS    = SLOTS * KEY_COLS,
    localparam int     DSTREAM_W   = $clog2(DSTREAMS),
    localparam int     BLOCK_LOG2  = $clog2(BLOCK_BEATS),
    localparam int     BLOCK_W     = $clog2(COL_BLOCKS)
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // stream setup
    input  logic                                              i_load,
    input  logic [SLOT_IDX_W-1:0]                             i_load_slot,
    input  logic [  KEY_COLS-1:0]                             i_load_active,
    input  logic [  KEY_COLS-1:0][BLOCK_LOG2-1:0]             i_load_start,
    input  logic [     SLOTS-1:0]                             i_slot_reset,
    input  logic [     SLOTS-1:0]                             i_slot_finish,
    // block pool toward the fetch
    output logic [  DSTREAMS-1:0]                             o_take_ok,
    output logic [  KEY_COLS-1:0][   BLOCK_W-1:0]             o_free_block,
    output logic [  DSTREAMS-1:0][$clog2(COL_BLOCKS+1)-1:0]   o_held,
    output logic [  KEY_COLS-1:0]                             o_pool_short,
    input  logic                                              i_take,
    input  logic [ DSTREAM_W-1:0]                             i_take_stream,
    // column beats from the memory port
    input  logic                                              i_arrive,
    input  logic [ DSTREAM_W-1:0]                             i_arrive_stream,
    input  logic [   BLOCK_W-1:0]                             i_arrive_block,
    input  logic [    AXI_DW-1:0]                             i_arrive_data,
    // pair reads toward the assembler
    input  logic [  DSTREAMS-1:0]                             i_two,
    output logic [  DSTREAMS-1:0]                             o_ready,
    input  logic                                              i_pick,
    input  logic [SLOT_IDX_W-1:0]                             i_pick_slot,
    input  logic [  KEY_COLS-1:0]                             i_pick_used,
    input  logic [  KEY_COLS-1:0]                             i_pick_pop,
    input  logic                                              i_issue_valid,
    input  logic                                              i_issue,
    output logic                                              o_issue_stall,
    output logic [  KEY_COLS-1:0][           1:0][AXI_DW-1:0] o_pair_data,
    output logic [     SLOTS-1:0]                             o_slot_idle
);

  localparam int BANK_DEPTH = COL_BLOCKS * BLOCK_BEATS / 2;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int COUNT_W = $clog2(COL_BLOCKS * BLOCK_BEATS + 1);
  localparam int HELD_W = $clog2(COL_BLOCKS + 1);
  localparam int COL_W_IDX = $clog2(KEY_COLS);
  localparam logic [BLOCK_LOG2-1:0] LAST_BEAT = '1;

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  typedef struct packed {
    logic [DSTREAM_W-1:0] stream;
    logic [COL_W_IDX-1:0] col;
    logic                 bank;
    bank_addr_t           addr;
    logic [AXI_DW-1:0]    data;
  } beat_write_t;

  function automatic logic [SLOT_IDX_W-1:0] stream_slot(logic [DSTREAM_W-1:0] stream);
    return SLOT_IDX_W'(stream >> COL_W_IDX);
  endfunction

  // ===========================================================================
  // Stream state
  // ===========================================================================

  logic   [DSTREAMS-1:0]                 active_r;
  logic   [DSTREAMS-1:0][   COUNT_W-1:0] landed_r;
  logic   [DSTREAMS-1:0][BLOCK_LOG2-1:0] fill_r;
  logic   [DSTREAMS-1:0][BLOCK_LOG2-1:0] read_r;
  block_t [DSTREAMS-1:0]                 head_r;
  block_t [DSTREAMS-1:0]                 tail_r;
  held_t  [DSTREAMS-1:0]                 held_r;
  logic   [DSTREAMS-1:0]                 stream_reset;
  logic   [DSTREAMS-1:0]                 stream_load;
  logic   [DSTREAMS-1:0]                 stream_finish;

  always_comb begin
    for (int stream = 0; stream < DSTREAMS; stream++) begin
      stream_reset[stream]  = i_slot_reset[stream/KEY_COLS];
      stream_finish[stream] = i_slot_finish[stream/KEY_COLS];
      stream_load[stream]   = i_load && (int'(i_load_slot) == stream / KEY_COLS);
    end
  end

  // ===========================================================================
  // Block pools
  // ===========================================================================

  // Every slot keeps two blocks of each column reserved, because a group
  // needs at most two. A stream takes beyond its two only from blocks that
  // leave every other slot's reservation free, and never beyond half the
  // pool, so a slot whose beats are held cannot take the blocks of a job
  // that starts after it.
  localparam int RESERVED = 2;
  localparam int SLOT_CAP = COL_BLOCKS / 2;

  logic   [KEY_COLS-1:0][COL_BLOCKS-1:0]                 free_r;
  logic   [KEY_COLS-1:0][COL_BLOCKS-1:0][SLOT_IDX_W-1:0] owner_r;
  block_t [KEY_COLS-1:0][COL_BLOCKS-1:0]                 next_r;
  logic   [KEY_COLS-1:0][    HELD_W-1:0]                 free_count;
  logic   [KEY_COLS-1:0][    HELD_W+1:0]                 reserve;

  always_comb begin
    for (int col = 0; col < KEY_COLS; col++) begin
      free_count[col]   = '0;
      o_free_block[col] = '0;
      for (int block = COL_BLOCKS - 1; block >= 0; block--) begin
        free_count[col] = free_count[col] + HELD_W'(free_r[col][block]);
        if (free_r[col][block]) o_free_block[col] = block_t'(block);
      end
      reserve[col] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        int stream;
        stream = slot * KEY_COLS + col;
        if (held_r[stream] < held_t'(RESERVED)) begin
          reserve[col] = reserve[col] + (HELD_W + 2)'(held_t'(RESERVED) - held_r[stream]);
        end
      end
    end
    for (int col = 0; col < KEY_COLS; col++) begin
      o_pool_short[col] = (HELD_W + 2)'(free_count[col]) <= reserve[col] + 1'b1;
    end
    for (int stream = 0; stream < DSTREAMS; stream++) begin
      int col;
      col = stream % KEY_COLS;
      o_held[stream] = held_r[stream];
      o_take_ok[stream] = active_r[stream] && (free_count[col] != '0)
          && (held_r[stream] < held_t'(SLOT_CAP))
          && (held_r[stream] < held_t'(RESERVED) || (HELD_W + 2)'(free_count[col]) > reserve[col]);
    end
  end

  // ===========================================================================
  // Pair addresses
  // ===========================================================================

  // Blocks hold beats at their address offset, so beat parity picks the bank
  // and a pair never falls in one bank.
  logic       [DSTREAMS-1:0]      first_bank;
  logic       [DSTREAMS-1:0][1:0] bank_use;
  bank_addr_t [DSTREAMS-1:0][1:0] bank_address;

  always_comb begin
    for (int stream = 0; stream < DSTREAMS; stream++) begin
      logic       [BLOCK_LOG2-2:0] second;
      block_t                      second_block;
      bank_addr_t                  first_addr;
      bank_addr_t                  second_addr;
      int                          col;
      col = stream % KEY_COLS;
      second = read_r[stream][BLOCK_LOG2-1:1] + (BLOCK_LOG2 - 1)'(read_r[stream][0]);
      second_block = (read_r[stream] == LAST_BEAT) ? next_r[col][head_r[stream]] : head_r[stream];
      first_addr = {head_r[stream], read_r[stream][BLOCK_LOG2-1:1]};
      second_addr = {second_block, second};
      first_bank[stream] = read_r[stream][0];
      for (int bank = 0; bank < 2; bank++) begin
        bank_use[stream][bank] = i_two[stream] || (int'(first_bank[stream]) == bank);
        bank_address[stream][bank] = (int'(first_bank[stream]) == bank) ? first_addr : second_addr;
      end
    end
  end

  // ===========================================================================
  // Arrival
  // ===========================================================================

  // Beats of a stream arrive in request order, so the fill offset advances by
  // one a beat and the request's block comes with the beat.
  beat_write_t new_r;
  logic        new_valid_r;
  logic        arrive;

  assign arrive = i_arrive && active_r[i_arrive_stream] && !stream_reset[i_arrive_stream];

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      new_r.stream <= i_arrive_stream;
      new_r.col    <= i_arrive_stream[COL_W_IDX-1:0];
      new_r.bank   <= fill_r[i_arrive_stream][0];
      new_r.addr   <= {i_arrive_block, fill_r[i_arrive_stream][BLOCK_LOG2-1:1]};
      new_r.data   <= i_arrive_data;
    end
  end

  // ===========================================================================
  // Pick and bank schedule
  // ===========================================================================

  // Arriving beats wait in a short queue for a cycle in which no issue reads
  // their bank. A stream's beats land in order, so a count of landed beats is
  // enough. A full queue forces its oldest entry in, and an issue that needs
  // that bank stalls a cycle.
  localparam int QUEUE = 4;
  localparam int CAND = QUEUE + 1;
  localparam int CAND_W = $clog2(CAND);

  beat_write_t [   QUEUE-1:0]                      queue_r;
  logic        [   QUEUE-1:0]                      queue_valid_r;
  logic                                            queue_full;
  beat_write_t [    CAND-1:0]                      cand;
  logic        [    CAND-1:0]                      cand_valid;
  logic        [    CAND-1:0]                      cand_drop;
  logic        [    CAND-1:0]                      cand_written;
  logic        [KEY_COLS-1:0][1:0]                 bank_write;
  logic        [KEY_COLS-1:0][1:0][    CAND_W-1:0] bank_pick;
  logic        [DSTREAMS-1:0][1:0]                 landing;
  logic        [KEY_COLS-1:0][1:0]                 issue_want;
  logic        [KEY_COLS-1:0][1:0]                 bank_read;
  logic                                            issue_stall;
  logic        [KEY_COLS-1:0][1:0]                 beat_valid_r;
  logic        [KEY_COLS-1:0][1:0][SLOT_IDX_W-1:0] beat_slot_r;
  bank_addr_t  [KEY_COLS-1:0][1:0]                 beat_addr_r;
  logic        [DSTREAMS-1:0]                      pick_pop;
  logic        [DSTREAMS-1:0]                      release_block;

  assign queue_full = &queue_valid_r;

  always_comb begin
    for (int index = 0; index < QUEUE; index++) begin
      cand[index]       = queue_r[index];
      cand_valid[index] = queue_valid_r[index];
    end
    cand[QUEUE]       = new_r;
    cand_valid[QUEUE] = new_valid_r;
    for (int index = 0; index < CAND; index++) begin
      cand_drop[index] = i_slot_reset[stream_slot(cand[index].stream)];
    end
  end

  always_comb begin
    for (int stream = 0; stream < DSTREAMS; stream++) begin
      o_ready[stream] = active_r[stream] && !stream_reset[stream]
          && (landed_r[stream] > COUNT_W'(i_two[stream]));
    end
  end

  always_comb begin
    pick_pop      = '0;
    release_block = '0;
    for (int col = 0; col < KEY_COLS; col++) begin
      int stream;
      stream = int'(i_pick_slot) * KEY_COLS + col;
      if (i_pick && i_pick_used[col] && i_pick_pop[col]) begin
        pick_pop[stream]      = 1'b1;
        release_block[stream] = (read_r[stream] == LAST_BEAT);
      end
    end
  end

  // ===========================================================================
  // Issue stage
  // ===========================================================================

  // The picked group's bank addresses are registered, and its reads go out
  // in the next cycle or later. A block the group passed goes back to the
  // pool only when the group issues, because a stalled issue still has to
  // read it. A reset of the slot in between has already returned it.
  logic       [SLOT_IDX_W-1:0]      issue_slot_r;
  logic       [  KEY_COLS-1:0]      issue_used_r;
  logic       [  KEY_COLS-1:0][1:0] issue_use_r;
  bank_addr_t [  KEY_COLS-1:0][1:0] issue_addr_r;
  logic       [  KEY_COLS-1:0]      issue_first_r;
  logic       [  KEY_COLS-1:0]      issue_release_r;
  block_t     [  KEY_COLS-1:0]      issue_block_r;
  logic                             issue_dead_r;
  logic                             issue_dead;
  logic       [  KEY_COLS-1:0]      issue_free;

  always_ff @(posedge i_clk) begin
    if (i_pick) begin
      issue_slot_r <= i_pick_slot;
      for (int col = 0; col < KEY_COLS; col++) begin
        int stream;
        stream = int'(i_pick_slot) * KEY_COLS + col;
        issue_used_r[col]  <= i_pick_used[col];
        issue_use_r[col]   <= bank_use[stream];
        issue_addr_r[col]  <= bank_address[stream];
        issue_first_r[col] <= first_bank[stream];
        issue_block_r[col] <= head_r[stream];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_release_r <= '0;
      issue_dead_r    <= 1'b0;
    end else if (i_pick) begin
      for (int col = 0; col < KEY_COLS; col++) begin
        issue_release_r[col] <= release_block[int'(i_pick_slot)*KEY_COLS+col];
      end
      issue_dead_r <= 1'b0;
    end else if (i_issue) begin
      issue_release_r <= '0;
    end else if (i_slot_reset[issue_slot_r]) begin
      issue_dead_r <= 1'b1;
    end
  end

  // Reads wait for a forced write to their column and bank. Kept beats need
  // no read. A group of a slot reset since its pick reads nothing and never
  // waits, so a kill holds the issue stage for one cycle at most.
  assign issue_dead = issue_dead_r || i_slot_reset[issue_slot_r];

  assign issue_stall = queue_full && !issue_dead
      && issue_used_r[queue_r[0].col] && issue_use_r[queue_r[0].col][queue_r[0].bank];
  assign o_issue_stall = issue_stall;

  always_comb begin
    for (int col = 0; col < KEY_COLS; col++) begin
      for (int bank = 0; bank < 2; bank++) begin
        issue_want[col][bank] = i_issue_valid && !issue_stall && !issue_dead && issue_used_r[col]
            && issue_use_r[col][bank]
            && !(beat_valid_r[col][bank] && beat_slot_r[col][bank] == issue_slot_r
                 && beat_addr_r[col][bank] == issue_addr_r[col][bank]);
        bank_read[col][bank] = i_issue && issue_want[col][bank];
      end
      issue_free[col] = i_issue && issue_release_r[col] && !issue_dead;
    end
  end

  // ===========================================================================
  // Write schedule
  // ===========================================================================

  // Each bank takes its oldest writable beat. Banks the issue stage wants
  // stay closed to writes even when the issue waits, so the schedule does
  // not depend on the output handshake. A beat behind an older beat of
  // its stream that cannot go waits too.
  always_comb begin
    logic [DSTREAMS-1:0] blocked;
    blocked      = '0;
    cand_written = '0;
    bank_write   = '0;
    bank_pick    = '0;
    landing      = '0;
    for (int index = 0; index < CAND; index++) begin
      if (cand_valid[index]) begin
        if (!blocked[cand[index].stream] && !issue_want[cand[index].col][cand[index].bank]
            && !bank_write[cand[index].col][cand[index].bank]) begin
          cand_written[index]                           = 1'b1;
          bank_write[cand[index].col][cand[index].bank] = 1'b1;
          bank_pick[cand[index].col][cand[index].bank]  = CAND_W'(unsigned'(index));
          landing[cand[index].stream][cand[index].bank] = 1'b1;
        end else begin
          blocked[cand[index].stream] = 1'b1;
        end
      end
    end
  end

  // survivors keep their age order
  beat_write_t [QUEUE-1:0] queue_nxt;
  logic        [QUEUE-1:0] queue_valid_nxt;

  always_comb begin
    int fill;
    fill            = 0;
    queue_nxt       = queue_r;
    queue_valid_nxt = '0;
    for (int index = 0; index < CAND; index++) begin
      if (cand_valid[index] && !cand_drop[index] && !cand_written[index] && fill < QUEUE) begin
        queue_nxt[fill]       = cand[index];
        queue_valid_nxt[fill] = 1'b1;
        fill                  = fill + 1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r   <= 1'b0;
      queue_valid_r <= '0;
    end else begin
      new_valid_r   <= arrive;
      queue_valid_r <= queue_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic       [KEY_COLS-1:0][1:0]             bank_en;
  logic       [KEY_COLS-1:0][1:0]             bank_we;
  bank_addr_t [KEY_COLS-1:0][1:0]             bank_addr;
  logic       [KEY_COLS-1:0][1:0][AXI_DW-1:0] bank_wdata;
  logic       [KEY_COLS-1:0][1:0][AXI_DW-1:0] bank_rdata;

  always_comb begin
    for (int col = 0; col < KEY_COLS; col++) begin
      for (int bank = 0; bank < 2; bank++) begin
        bank_en[col][bank]    = 1'b0;
        bank_we[col][bank]    = 1'b0;
        bank_addr[col][bank]  = issue_addr_r[col][bank];
        bank_wdata[col][bank] = cand[bank_pick[col][bank]].data;
        if (bank_write[col][bank]) begin
          bank_en[col][bank]   = 1'b1;
          bank_we[col][bank]   = 1'b1;
          bank_addr[col][bank] = cand[bank_pick[col][bank]].addr;
        end else if (bank_read[col][bank]) begin
          bank_en[col][bank] = 1'b1;
        end
      end
    end
  end

  for (genvar col = 0; col < KEY_COLS; col++) begin : g_col
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      mhj_spram #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(AXI_DW)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (bank_en[col][bank]),
          .i_we   (bank_we[col][bank]),
          .i_addr (bank_addr[col][bank]),
          .i_wdata(bank_wdata[col][bank]),
          .o_rdata(bank_rdata[col][bank])
      );
    end
  end

  // ===========================================================================
  // Pair data
  // ===========================================================================

  // Each bank's last beat read is kept beside it, because a write leaves the
  // macro output undefined and a beat serves several groups. Only reads then
  // hold a bank against writes. A write to the kept address or a load of its
  // slot drops the kept beat, because blocks are reused.
  logic [KEY_COLS-1:0]                  first_r;
  logic [KEY_COLS-1:0][1:0]             fresh_r;
  logic [KEY_COLS-1:0][1:0][AXI_DW-1:0] beat_r;
  logic [KEY_COLS-1:0][1:0][AXI_DW-1:0] beat_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
      fresh_r      <= '0;
    end else begin
      fresh_r <= bank_read;
      for (int col = 0; col < KEY_COLS; col++) begin
        for (int bank = 0; bank < 2; bank++) begin
          if (bank_read[col][bank]) begin
            beat_valid_r[col][bank] <= 1'b1;
          end else if ((bank_we[col][bank] && bank_addr[col][bank] == beat_addr_r[col][bank])
                       || (i_load && beat_slot_r[col][bank] == i_load_slot)) begin
            beat_valid_r[col][bank] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) first_r <= issue_first_r;
    for (int col = 0; col < KEY_COLS; col++) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (bank_read[col][bank]) begin
          beat_slot_r[col][bank] <= issue_slot_r;
          beat_addr_r[col][bank] <= issue_addr_r[col][bank];
        end
        if (fresh_r[col][bank]) beat_r[col][bank] <= bank_rdata[col][bank];
      end
    end
  end

  always_comb begin
    for (int col = 0; col < KEY_COLS; col++) begin
      for (int bank = 0; bank < 2; bank++) begin
        beat_data[col][bank] = fresh_r[col][bank] ? bank_rdata[col][bank] : beat_r[col][bank];
      end
      o_pair_data[col][0] = beat_data[col][first_r[col]];
      o_pair_data[col][1] = beat_data[col][!first_r[col]];
    end
  end

  // ===========================================================================
  // Stream and pool updates
  // ===========================================================================

  logic [DSTREAMS-1:0] take;
  logic [   SLOTS-1:0] slot_free;

  always_comb begin
    for (int stream = 0; stream < DSTREAMS; stream++) begin
      take[stream] = i_take && int'(i_take_stream) == stream;
    end
    slot_free = i_slot_reset | i_slot_finish;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      landed_r <= '0;
      held_r   <= '0;
    end else begin
      for (int stream = 0; stream < DSTREAMS; stream++) begin
        if (stream_reset[stream] || stream_finish[stream]) begin
          active_r[stream] <= 1'b0;
          landed_r[stream] <= '0;
          held_r[stream]   <= '0;
        end else if (stream_load[stream]) begin
          active_r[stream] <= i_load_active[stream%KEY_COLS];
          landed_r[stream] <= '0;
          held_r[stream]   <= '0;
        end else begin
          landed_r[stream] <= landed_r[stream] + COUNT_W'(landing[stream][0])
              + COUNT_W'(landing[stream][1]) - COUNT_W'(pick_pop[stream]);
          held_r[stream] <= held_r[stream] + held_t'(take[stream]) - held_t'(release_block[stream]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stream = 0; stream < DSTREAMS; stream++) begin
      int col;
      col = stream % KEY_COLS;
      if (stream_load[stream]) begin
        fill_r[stream] <= i_load_start[stream%KEY_COLS];
        read_r[stream] <= i_load_start[stream%KEY_COLS];
      end else begin
        if (arrive && int'(i_arrive_stream) == stream) fill_r[stream] <= fill_r[stream] + 1'b1;
        if (pick_pop[stream]) read_r[stream] <= read_r[stream] + 1'b1;
      end
      if (take[stream]) begin
        tail_r[stream] <= o_free_block[col];
        if (held_r[stream] == '0 || (release_block[stream] && held_r[stream] == held_t'(1))) begin
          head_r[stream] <= o_free_block[col];
        end else if (release_block[stream]) begin
          head_r[stream] <= next_r[col][head_r[stream]];
        end
      end else if (release_block[stream]) begin
        head_r[stream] <= next_r[col][head_r[stream]];
      end
    end
  end

  // Blocks return one at a time as a stream passes them, and all at once when
  // their slot finishes or resets.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      for (int col = 0; col < KEY_COLS; col++) begin
        for (int block = 0; block < COL_BLOCKS; block++) begin
          if (!free_r[col][block] && slot_free[owner_r[col][block]]) free_r[col][block] <= 1'b1;
        end
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (take[slot*KEY_COLS+col]) free_r[col][o_free_block[col]] <= 1'b0;
        end
        if (issue_free[col]) free_r[col][issue_block_r[col]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < KEY_COLS; col++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        int stream;
        stream = slot * KEY_COLS + col;
        if (take[stream]) begin
          owner_r[col][o_free_block[col]] <= SLOT_IDX_W'(unsigned'(slot));
          if (held_r[stream] != '0) next_r[col][tail_r[stream]] <= o_free_block[col];
        end
      end
    end
  end

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !(issue_release_r != '0 && !issue_dead_r && int'(issue_slot_r) == slot);
      for (int index = 0; index < CAND; index++) begin
        if (cand_valid[index] && int'(stream_slot(cand[index].stream)) == slot) begin
          o_slot_idle[slot] = 1'b0;
        end
      end
      for (int stream = slot * KEY_COLS; stream < (slot + 1) * KEY_COLS; stream++) begin
        if (landed_r[stream] != '0 || held_r[stream] != '0) o_slot_idle[slot] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_write_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_write & bank_read) == '0);

  a_issue_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_free != '0 |-> i_issue_valid);

  for (genvar col = 0; col < KEY_COLS; col++) begin : g_issue_check
    a_issue_block_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue_free[col] |-> !free_r[col][issue_block_r[col]]
        && owner_r[col][issue_block_r[col]] == issue_slot_r);
  end

  a_queue_forced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_full && new_valid_r |-> cand_written[0]);

  a_queue_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (queue_valid_r & (queue_valid_r + 1'b1)) == '0);

  a_take_has_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> free_count[i_take_stream[COL_W_IDX-1:0]] != '0 && !slot_free[stream_slot(
      i_take_stream
  )]);

  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick |-> (o_ready[int'(i_pick_slot)*KEY_COLS+:KEY_COLS] & i_pick_used) == i_pick_used);

  // A block passed at the pick returns at the issue, so it counts as free
  // in between.
  for (genvar col = 0; col < KEY_COLS; col++) begin : g_pool_check
    a_reserve_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (HELD_W + 2)'(free_count[col]) + (HELD_W + 2)'(issue_release_r[col] && !issue_dead_r)
        >= reserve[col]);
  end

  for (genvar stream = 0; stream < DSTREAMS; stream++) begin : g_stream_check
    a_slot_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(held_r[stream]) <= SLOT_CAP);

    a_landed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(landed_r[stream]) <= COL_BLOCKS * BLOCK_BEATS);

    a_release_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_block[stream] |-> held_r[stream] != '0);
  end
`endif

endmodule
