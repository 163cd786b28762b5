// =============================================================================
// mhj_ht_chain_node.sv : chain node buffer, key compare and walk step
// =============================================================================

module mhj_ht_chain_node
  import mhj_ht_chain_pkg::*;
  import mhj_pkg::slot_set;
#(
    parameter  mhj_pkg::build_e BUILD      = mhj_pkg::BUILD_LARGE,
    parameter  int              ENTRIES    = 64,
    localparam int              SLOTS      = mhj_pkg::num_slots(BUILD),
    localparam int              AXI_DW     = mhj_pkg::axi_data_w(BUILD),
    localparam int              ENTRY_W    = $clog2(ENTRIES),
    localparam int              BEATS      = mhj_pkg::NODE_BYTES / (AXI_DW / 8),
    localparam int              BEAT_W     = $clog2(BEATS),
    localparam int              SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // walk fields written at accept
    input  logic                                  i_fields_we,
    input  logic                 [   ENTRY_W-1:0] i_fields_entry,
    input  walk_fields_t                          i_fields,
    // accepted read beats
    input  logic                                  i_beat_valid,
    input  logic                 [   ENTRY_W-1:0] i_beat_entry,
    input  logic                 [    BEAT_W-1:0] i_beat_index,
    input  logic                                  i_beat_last,
    input  logic                 [    AXI_DW-1:0] i_beat_data,
    // entry state
    input  logic                 [SLOT_IDX_W-1:0] i_entry_slot     [ENTRIES],
    input  mhj_pkg::epoch_t                       i_entry_epoch    [ENTRIES],
    input  mhj_pkg::node_ptr_t                    i_entry_ptr      [ENTRIES],
    input  logic                 [   ENTRIES-1:0] i_entry_scan,
    input  logic                 [   ENTRIES-1:0] i_entry_matched,
    input  logic                 [   ENTRIES-1:0] i_entry_killed,
    input  logic                 [   ENTRIES-1:0] i_entry_err,
    input  mhj_pkg::slot_state_t                  i_slot_state     [  SLOTS],
    input  mhj_pkg::slot_job_t                    i_slot_job       [  SLOTS],
    input  logic                 [     SLOTS-1:0] i_slot_clear,
    input  mhj_pkg::page_t                        i_scratch_base,
    // walk step
    output logic                                  o_upd_valid,
    output logic                 [   ENTRY_W-1:0] o_upd_entry,
    output logic                                  o_upd_continue,
    output mhj_pkg::node_ptr_t                    o_upd_ptr,
    output logic                                  o_upd_matched,
    output logic                                  o_upd_park,
    output logic                                  o_upd_park_room,
    output logic                                  o_scan_node_done,
    output mhj_pkg::job_tag_t                     o_scan_node_tag,
    // results
    output logic                                  o_emit_valid,
    input  logic                                  i_emit_ready,
    output node_emit_t                            o_emit,
    // match records
    output logic                                  o_bits_valid,
    input  logic                                  i_bits_ready,
    output bits_set_t                             o_bits,
    output logic                                  o_byte_valid,
    input  logic                 [     SLOTS-1:0] i_byte_room,
    output byte_write_t                           o_byte,
    // output room of each slot
    input  logic                 [     SLOTS-1:0] i_out_room,
    output logic                                  o_bits_read_valid,
    output bits_set_t                             o_bits_read,
    input  logic                                  i_bits_read_grant,
    input  row_mask_t                             i_bits_read_data,
    // occupancy, for the conservation check
    output logic                 [           2:0] o_pipe_count,
    output logic                 [     ENTRY_W:0] o_queue_count
);

  localparam int ROWS = mhj_pkg::NODE_ROWS;
  localparam int BANK_DEPTH = ENTRIES * BEATS / 2;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int FIELDS_W = $bits(walk_fields_t);
  localparam logic [31:0] ONCHIP_LIMIT = ONCHIP_NODES;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // Beat b of entry e sits in bank b[0] at row e * BEATS / 2 + b / 2.
  function automatic bank_addr_t bank_addr(entry_t entry, beat_t beat);
    return bank_addr_t'(unsigned'(int'(entry) * BEATS + int'(beat)) >> 1);
  endfunction

  // ===========================================================================
  // Beat write stage
  // ===========================================================================

  logic                bw_valid_r;
  entry_t              bw_entry_r;
  beat_t               bw_index_r;
  logic                bw_last_r;
  logic   [AXI_DW-1:0] bw_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bw_valid_r <= 1'b0;
    else bw_valid_r <= i_beat_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      bw_entry_r <= i_beat_entry;
      bw_index_r <= i_beat_index;
      bw_last_r  <= i_beat_last;
      bw_data_r  <= i_beat_data;
    end
  end

  // ===========================================================================
  // Complete nodes
  // ===========================================================================

  // Each entry has at most one node in flight, so the queue never fills.
  logic   queue_valid;
  logic   queue_ready;
  logic   queue_pop;
  entry_t queue_head;

  mhj_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(bw_valid_r && bw_last_r),
      .o_ready(queue_ready),
      .i_data (bw_entry_r),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count(o_queue_count)
  );

  // ===========================================================================
  // Gather
  // ===========================================================================

  // Beat writes own their bank, and the gather reads whichever bank is free.
  logic                                    g_valid_r;
  entry_t                                  g_entry_r;
  logic         [   BEATS-1:0]             g_req_r;
  logic         [   BEATS-1:0]             g_have_r;
  logic                                    g_fields_req_r;
  logic                                    g_fields_have_r;
  logic         [   BEATS-1:0][AXI_DW-1:0] node_r;
  walk_fields_t                            fields_r;
  logic         [         1:0]             rd_pend_r;
  beat_t        [         1:0]             rd_beat_r;
  logic                                    fields_pend_r;

  logic         [         1:0]             bank_write;
  logic         [         1:0]             bank_read;
  beat_t        [         1:0]             bank_read_beat;
  logic         [         1:0][AXI_DW-1:0] bank_rdata;
  logic                                    fields_read;
  logic         [FIELDS_W-1:0]             fields_rdata;

  logic         [   BEATS-1:0]             have_nxt;
  logic         [   BEATS-1:0][AXI_DW-1:0] node_nxt;
  walk_fields_t                            fields_nxt;
  logic                                    fields_have_nxt;
  logic                                    gather_done;
  logic                                    handover;
  logic                                    cmp_free;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write[bank]     = bw_valid_r && (bw_index_r[0] == bank[0]);
      bank_read[bank]      = 1'b0;
      bank_read_beat[bank] = '0;
      for (int beat = BEATS - 1; beat >= 0; beat--) begin
        if ((beat % 2) == bank && !g_req_r[beat]) begin
          bank_read[bank]      = g_valid_r && !bank_write[bank];
          bank_read_beat[bank] = beat_t'(beat);
        end
      end
    end
  end

  assign fields_read = g_valid_r && !g_fields_req_r && !i_fields_we;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    mhj_spram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(AXI_DW)
    ) u_ram (
        .i_clk(i_clk),
        .i_en(bank_write[bank] || bank_read[bank]),
        .i_we(bank_write[bank]),
        .i_addr(bank_write[bank] ? bank_addr(
            bw_entry_r, bw_index_r
        ) : bank_addr(
            g_entry_r, bank_read_beat[bank]
        )),
        .i_wdata(bw_data_r),
        .o_rdata(bank_rdata[bank])
    );
  end

  mhj_spram #(
      .DEPTH(ENTRIES),
      .WIDTH(FIELDS_W)
  ) u_fields (
      .i_clk  (i_clk),
      .i_en   (i_fields_we || fields_read),
      .i_we   (i_fields_we),
      .i_addr (i_fields_we ? i_fields_entry : g_entry_r),
      .i_wdata(i_fields),
      .o_rdata(fields_rdata)
  );

  always_comb begin
    have_nxt        = g_have_r;
    node_nxt        = node_r;
    fields_nxt      = fields_r;
    fields_have_nxt = g_fields_have_r;
    for (int bank = 0; bank < 2; bank++) begin
      if (rd_pend_r[bank]) begin
        have_nxt[rd_beat_r[bank]] = 1'b1;
        node_nxt[rd_beat_r[bank]] = bank_rdata[bank];
      end
    end
    if (fields_pend_r) begin
      fields_nxt      = walk_fields_t'(fields_rdata);
      fields_have_nxt = 1'b1;
    end
  end

  assign gather_done = g_valid_r && (&have_nxt) && fields_have_nxt;
  assign handover = gather_done && cmp_free;
  assign queue_pop = queue_valid && (!g_valid_r || handover);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_valid_r       <= 1'b0;
      g_req_r         <= '0;
      g_have_r        <= '0;
      g_fields_req_r  <= 1'b0;
      g_fields_have_r <= 1'b0;
      rd_pend_r       <= '0;
      fields_pend_r   <= 1'b0;
    end else begin
      rd_pend_r     <= bank_read;
      fields_pend_r <= fields_read;
      if (queue_pop) begin
        g_valid_r       <= 1'b1;
        g_req_r         <= '0;
        g_have_r        <= '0;
        // Scan entries carry no walk fields.
        g_fields_req_r  <= i_entry_scan[queue_head];
        g_fields_have_r <= i_entry_scan[queue_head];
      end else begin
        if (handover) g_valid_r <= 1'b0;
        g_have_r        <= have_nxt;
        g_fields_have_r <= fields_have_nxt;
        g_fields_req_r  <= g_fields_req_r || fields_read;
        for (int bank = 0; bank < 2; bank++) begin
          if (bank_read[bank]) g_req_r[bank_read_beat[bank]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_beat_r <= bank_read_beat;
    node_r    <= node_nxt;
    fields_r  <= fields_nxt;
    if (queue_pop) g_entry_r <= queue_head;
  end

  // ===========================================================================
  // Key compare
  // ===========================================================================

  logic                  cmp_valid_r;
  entry_t                cmp_entry_r;
  mhj_pkg::node_t        cmp_node_r;
  walk_fields_t          cmp_fields_r;
  mhj_pkg::node_fields_t cmp_unpacked;
  row_mask_t             cmp_equal;
  mhj_pkg::job_tag_t     cmp_tag;
  logic                  cmp_scan;
  logic                  cmp_onchip;
  logic                  cmp_bits_need;
  logic                  cmp_move;
  logic                  dec_free;

  assign cmp_unpacked = mhj_pkg::node_unpack(cmp_node_r);
  assign cmp_tag = '{
          slot: mhj_pkg::slot_t'(i_entry_slot[cmp_entry_r]),
          epoch: i_entry_epoch[cmp_entry_r]
      };
  assign cmp_scan = i_entry_scan[cmp_entry_r];
  assign cmp_onchip = (cmp_unpacked.index < ONCHIP_LIMIT);

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      cmp_equal[row] = (cmp_unpacked.key[row] == cmp_fields_r.key);
    end
  end

  assign cmp_bits_need = cmp_scan && cmp_onchip;
  assign o_bits_read_valid = cmp_valid_r && cmp_bits_need && dec_free;
  assign o_bits_read = '{tag: cmp_tag, index: onchip_index_t'(cmp_unpacked.index), mask: '0};
  assign cmp_move = cmp_valid_r && dec_free && (!cmp_bits_need || i_bits_read_grant);
  assign cmp_free = !cmp_valid_r || cmp_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cmp_valid_r <= 1'b0;
    else if (handover) cmp_valid_r <= 1'b1;
    else if (cmp_move) cmp_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (handover) begin
      cmp_entry_r  <= g_entry_r;
      cmp_node_r   <= mhj_pkg::node_t'(node_nxt);
      cmp_fields_r <= fields_nxt;
    end
  end

  // ===========================================================================
  // Walk step
  // ===========================================================================

  logic                             dec_valid_r;
  entry_t                           dec_entry_r;
  mhj_pkg::job_tag_t                dec_tag_r;
  logic                             dec_scan_r;
  logic                             dec_dead_r;
  logic                             dec_err_r;
  logic                             dec_matched_r;
  mhj_pkg::stream_kind_e            dec_kind_r;
  mhj_pkg::join_type_e              dec_join_type_r;
  mhj_pkg::row_t                    dec_probe_r;
  row_mask_t                        dec_equal_r;
  mhj_pkg::row_t         [ROWS-1:0] dec_rows_r;
  row_mask_t                        dec_stored_r;
  mhj_pkg::node_link_t              dec_next_r;
  logic                             dec_onchip_r;
  onchip_index_t                    dec_index_r;
  mhj_pkg::addr_t                   dec_addr_r;
  logic                             dec_bits_wait_r;
  row_mask_t                        dec_bits_r;

  logic                             dec_live;
  logic                             dec_ready;
  logic                             dec_fire;
  logic                             step_continue;
  logic                             step_matched;
  logic                             need_emit;
  logic                             need_bits;
  logic                             need_byte;
  logic                             park;
  logic                             park_room;
  node_emit_t                       step_emit;
  row_mask_t                        byte_mask;
  mhj_pkg::ctx_t                    dec_ctx;

  assign dec_live = !dec_dead_r && slot_set#(SLOTS)::tag_live(
      i_slot_state, i_slot_clear, dec_tag_r
  );

  always_comb begin
    logic any;
    logic outer_probe;
    logic records;
    any             = |dec_equal_r;
    outer_probe     = dec_join_type_r inside {mhj_pkg::JT_LEFT, mhj_pkg::JT_FULL};
    records         = dec_join_type_r inside {mhj_pkg::JT_RIGHT, mhj_pkg::JT_FULL};
    step_continue   = 1'b0;
    step_matched    = dec_matched_r || any;
    byte_mask       = dec_equal_r & ~dec_stored_r;
    need_bits       = 1'b0;
    need_byte       = 1'b0;

    step_emit       = '0;
    step_emit.tag   = dec_tag_r;
    step_emit.kind  = dec_scan_r ? mhj_pkg::KIND_SCAN : dec_kind_r;
    step_emit.scan  = dec_scan_r;
    step_emit.probe = dec_probe_r;
    step_emit.rows  = dec_rows_r;

    if (!dec_live || dec_err_r) begin
      // dropped: the job is ending
    end else if (dec_scan_r) begin
      step_emit.mask = dec_onchip_r ? ~dec_bits_r : ~dec_stored_r;
    end else begin
      case (dec_join_type_r)
        mhj_pkg::JT_SEMI: begin
          step_emit.none = any;
          step_continue  = !any && dec_next_r.valid;
        end
        mhj_pkg::JT_ANTI: begin
          step_continue  = !any && dec_next_r.valid;
          step_emit.none = !any && !dec_next_r.valid;
        end
        mhj_pkg::JT_INNER, mhj_pkg::JT_LEFT, mhj_pkg::JT_RIGHT, mhj_pkg::JT_FULL: begin
          step_emit.mask = dec_equal_r;
          step_continue  = dec_next_r.valid;
          step_emit.none = outer_probe && !step_matched && !dec_next_r.valid;
          need_bits      = records && any && dec_onchip_r;
          need_byte      = records && !dec_onchip_r && (byte_mask != '0);
        end
        default: ;
      endcase
    end
    need_emit = (step_emit.mask != '0) || step_emit.none;

    // A node that would emit a pair of a slot without output room, or whose
    // match bytes find its slot's queue full, is not stepped. Its walk or
    // scan node goes back to wait on the same node, which is read again
    // later, so a slot whose output or match writes wait for their
    // responses never stops the node pipeline.
    park_room = need_emit && !i_out_room[dec_tag_r.slot[SLOT_IDX_W-1:0]];
    park = park_room || (need_byte && !i_byte_room[dec_tag_r.slot[SLOT_IDX_W-1:0]]);
    if (park) begin
      step_emit.mask = '0;
      step_emit.none = 1'b0;
      step_continue  = 1'b1;
      step_matched   = dec_matched_r;
      need_emit      = 1'b0;
      need_bits      = 1'b0;
      need_byte      = 1'b0;
    end
  end

  assign dec_ready = !dec_bits_wait_r && (!need_emit || i_emit_ready) &&
      (!need_bits || i_bits_ready);
  assign dec_fire = dec_valid_r && dec_ready;
  assign dec_free = !dec_valid_r || dec_fire;
  assign dec_ctx = i_slot_job[dec_tag_r.slot[SLOT_IDX_W-1:0]].ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r     <= 1'b0;
      dec_bits_wait_r <= 1'b0;
    end else begin
      if (cmp_move) dec_valid_r <= 1'b1;
      else if (dec_fire) dec_valid_r <= 1'b0;
      dec_bits_wait_r <= cmp_move && cmp_bits_need;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_move) begin
      dec_entry_r <= cmp_entry_r;
      dec_tag_r <= cmp_tag;
      dec_scan_r <= cmp_scan;
      dec_dead_r <= i_entry_killed[cmp_entry_r] || !slot_set#(SLOTS)::tag_live(
          i_slot_state, i_slot_clear, cmp_tag
      );
      dec_err_r <= i_entry_err[cmp_entry_r];
      dec_matched_r <= i_entry_matched[cmp_entry_r];
      dec_kind_r <= cmp_fields_r.kind;
      dec_join_type_r <= cmp_fields_r.join_type;
      dec_probe_r <= cmp_fields_r.row;
      dec_equal_r <= cmp_equal;
      dec_rows_r <= cmp_unpacked.row;
      dec_stored_r <= cmp_unpacked.match;
      dec_next_r <= cmp_unpacked.next;
      dec_onchip_r <= cmp_onchip;
      dec_index_r <= onchip_index_t'(cmp_unpacked.index);
      dec_addr_r <= mhj_pkg::node_addr(i_scratch_base, i_entry_ptr[cmp_entry_r]);
    end else if (dec_valid_r && !slot_set#(SLOTS)::tag_live(
            i_slot_state, i_slot_clear, dec_tag_r
        )) begin
      dec_dead_r <= 1'b1;
    end
    if (dec_bits_wait_r) dec_bits_r <= i_bits_read_data;
  end

  assign o_upd_valid = dec_fire;
  assign o_upd_entry = dec_entry_r;
  assign o_upd_continue = step_continue;
  assign o_upd_ptr = park ? i_entry_ptr[dec_entry_r] : dec_next_r.ptr;
  assign o_upd_matched = step_matched;
  assign o_upd_park = park;
  assign o_upd_park_room = park_room;
  assign o_scan_node_done = dec_fire && dec_scan_r && !park;
  assign o_scan_node_tag = dec_tag_r;

  assign o_emit_valid = dec_fire && need_emit;
  assign o_emit = step_emit;
  assign o_bits_valid = dec_fire && need_bits;
  assign o_bits = '{tag: dec_tag_r, index: dec_index_r, mask: dec_equal_r};
  assign o_byte_valid = dec_fire && need_byte;
  assign o_byte = '{tag: dec_tag_r, ctx: dec_ctx, addr: dec_addr_r, mask: byte_mask};

  assign o_pipe_count = 3'(bw_valid_r && bw_last_r) + 3'(g_valid_r) + 3'(cmp_valid_r) +
      3'(dec_valid_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bw_valid_r && bw_last_r |-> queue_ready);

  a_bank_read_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bank_read & ~{2{g_valid_r}}) == '0);

  a_fields_not_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fields_read |-> !i_entry_scan[g_entry_r]);

  a_emit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_emit_valid |-> dec_live);

  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_bits_valid && o_byte_valid));

  a_emit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_emit_valid |-> i_out_room[dec_tag_r.slot[SLOT_IDX_W-1:0]]);

  a_park_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid && o_upd_park |-> o_upd_continue && !o_emit_valid && !o_bits_valid &&
      !o_byte_valid && !o_scan_node_done);
  // verilog_format: on
`endif

endmodule
