// =============================================================================
// mhj_col_reader_bitmap.sv : banked validity bitmap rings with a write skid
// =============================================================================

module mhj_col_reader_bitmap
  import mhj_pkg::*;
#(
    parameter  build_e BUILD       = BUILD_LARGE,
    parameter  int     STREAMS     = 8,
    parameter  int     SLOT_BEATS  = 128,
    parameter  int     CHUNK_W     = 32,
    localparam int     SLOTS       = num_slots(BUILD),
    localparam int     AXI_DW      = axi_data_w(BUILD),
    localparam int     SLOT_IDX_W  = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int     ALL_STREAMS = SLOTS * STREAMS,
    localparam int     GRANT_W     = $clog2(ALL_STREAMS),
    localparam int     RING_W      = $clog2(SLOT_BEATS),
    localparam int     COUNT_W     = $clog2(SLOT_BEATS + 1),
    localparam int     CHUNKS      = AXI_DW / CHUNK_W,
    localparam int     CHUNK_IDX_W = $clog2(CHUNKS)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // stream setup
    input  logic                                    i_load,
    input  logic [ SLOT_IDX_W-1:0]                  i_load_slot,
    input  logic [    STREAMS-1:0]                  i_load_active,
    input  logic [    STREAMS-1:0][     RING_W-1:0] i_load_base,
    input  logic [    STREAMS-1:0][    COUNT_W-1:0] i_load_size,
    input  logic [    STREAMS-1:0][CHUNK_IDX_W-1:0] i_load_chunk,
    input  logic [      SLOTS-1:0]                  i_slot_reset,
    // read data from the memory port
    input  logic                                    i_rd_valid,
    input  logic [     AXI_DW-1:0]                  i_rd_data,
    input  logic [ MEM_USER_W-1:0]                  i_rd_user,
    // ring reads toward the assembler
    input  logic [ALL_STREAMS-1:0]                  i_want,
    output logic [ALL_STREAMS-1:0]                  o_pop,
    output logic                                    o_read_valid,
    output logic [    GRANT_W-1:0]                  o_read_stream,
    output logic [    CHUNK_W-1:0]                  o_read_data,
    output logic [      SLOTS-1:0]                  o_slot_idle
);

  localparam int RAM_ADDR_W = SLOT_IDX_W + RING_W;
  localparam int BANK_DEPTH = (SLOTS * SLOT_BEATS) / 2;
  localparam int BANK_ADDR_W = RAM_ADDR_W - 1;

  typedef struct packed {
    logic [GRANT_W-1:0]    stream;
    logic [RAM_ADDR_W-1:0] addr;
    logic [AXI_DW-1:0]     data;
  } ring_write_t;

  function automatic logic [SLOT_IDX_W-1:0] stream_slot(logic [GRANT_W-1:0] stream);
    return SLOT_IDX_W'(stream >> $clog2(STREAMS));
  endfunction

  // ===========================================================================
  // Ring pointers
  // ===========================================================================

  logic [ALL_STREAMS-1:0]                  active_r;
  logic [ALL_STREAMS-1:0][     RING_W-1:0] base_r;
  logic [ALL_STREAMS-1:0][     RING_W-1:0] last_r;
  logic [ALL_STREAMS-1:0][     RING_W-1:0] fill_r;
  logic [ALL_STREAMS-1:0][     RING_W-1:0] read_r;
  logic [ALL_STREAMS-1:0][    COUNT_W-1:0] landed_r;
  logic [ALL_STREAMS-1:0][CHUNK_IDX_W-1:0] chunk_r;
  logic [ALL_STREAMS-1:0]                  open_r;
  logic [ALL_STREAMS-1:0]                  stream_reset;
  logic [ALL_STREAMS-1:0]                  stream_load;

  always_comb begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      stream_reset[stream] = i_slot_reset[stream/STREAMS];
      stream_load[stream]  = i_load && (int'(i_load_slot) == stream / STREAMS);
    end
  end

  function automatic logic [RING_W-1:0] ring_next(logic [RING_W-1:0] pointer,
                                                  logic [RING_W-1:0] base, logic [RING_W-1:0] last);
    return (pointer == last) ? base : pointer + 1'b1;
  endfunction

  // ===========================================================================
  // Arrival
  // ===========================================================================

  // Beats of a stream arrive in request order, so the next free place of the
  // stream named in the user field is where each one lands.
  logic        [GRANT_W-1:0] arrive_stream;
  logic                      arrive;
  ring_write_t               new_r;
  logic                      new_valid_r;

  assign arrive_stream = i_rd_user[GRANT_W-1:0];
  assign arrive = i_rd_valid && active_r[arrive_stream] && !stream_reset[arrive_stream]
                  && (i_rd_user[MEM_USER_W-1:GRANT_W] == '0);

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      new_r.stream <= arrive_stream;
      new_r.addr   <= {stream_slot(arrive_stream), fill_r[arrive_stream]};
      new_r.data   <= i_rd_data;
    end
  end

  // ===========================================================================
  // Bank schedule
  // ===========================================================================

  // Beats are read a chunk at a time. The first chunk read of a beat returns
  // its ring place to the fetch, because the ring holds one beat more than
  // the fetch may reserve, so the open beat is never overwritten.
  // The skid entry always gets its bank, because reads to that bank wait a
  // cycle. The new beat takes its bank when neither the read nor the skid
  // entry uses it, else it replaces the skid entry, so one entry is enough.
  ring_write_t                   skid_r;
  logic                          skid_valid_r;
  logic        [ALL_STREAMS-1:0] read_request;
  logic        [ALL_STREAMS-1:0] read_grant;
  logic        [    GRANT_W-1:0] read_index;
  logic                          read_go;
  logic                          read_bank;
  logic        [ALL_STREAMS-1:0] read_open;
  logic        [ALL_STREAMS-1:0] read_last;
  logic        [ RAM_ADDR_W-1:0] read_addr;
  logic                          new_direct;
  logic                          new_to_skid;
  logic                          new_drop;

  always_comb begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      read_request[stream] = active_r[stream] && (open_r[stream] || landed_r[stream] != '0)
                             && i_want[stream]
                             && !stream_reset[stream]
                             && !(skid_valid_r && read_r[stream][0] == skid_r.addr[0]);
    end
  end

  mhj_rr_arb #(
      .N(ALL_STREAMS)
  ) u_read_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (read_request),
      .i_advance  (read_go),
      .o_grant    (read_grant),
      .o_grant_idx(read_index),
      .o_valid    (read_go)
  );

  assign read_addr = {stream_slot(read_index), read_r[read_index]};
  assign read_bank = read_addr[0];
  assign new_drop = i_slot_reset[stream_slot(new_r.stream)];
  assign new_direct  = new_valid_r && !(read_go && new_r.addr[0] == read_bank)
                       && !(skid_valid_r && new_r.addr[0] == skid_r.addr[0]);
  assign new_to_skid = new_valid_r && !new_direct && !new_drop;
  assign read_open = read_grant & ~open_r;
  assign o_pop = read_open;

  always_comb begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      read_last[stream] = read_grant[stream] && (chunk_r[stream] == '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      new_valid_r  <= arrive;
      skid_valid_r <= new_to_skid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_to_skid) skid_r <= new_r;
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [1:0]                  bank_en;
  logic [1:0]                  bank_we;
  logic [1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [1:0][     AXI_DW-1:0] bank_wdata;
  logic [1:0][     AXI_DW-1:0] bank_rdata;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_en[bank]    = 1'b0;
      bank_we[bank]    = 1'b0;
      bank_addr[bank]  = read_addr[RAM_ADDR_W-1:1];
      bank_wdata[bank] = new_r.data;
      if (skid_valid_r && int'(skid_r.addr[0]) == bank) begin
        bank_en[bank]    = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = skid_r.addr[RAM_ADDR_W-1:1];
        bank_wdata[bank] = skid_r.data;
      end else if (new_direct && int'(new_r.addr[0]) == bank) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = new_r.addr[RAM_ADDR_W-1:1];
      end else if (read_go && int'(read_bank) == bank) begin
        bank_en[bank] = 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    mhj_spram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(AXI_DW)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (bank_we[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(bank_wdata[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic                   read_valid_r;
  logic [    GRANT_W-1:0] read_stream_r;
  logic                   read_bank_r;
  logic [CHUNK_IDX_W-1:0] read_chunk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= read_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_go) begin
      read_stream_r <= read_index;
      read_bank_r   <= read_bank;
      read_chunk_r  <= chunk_r[read_index];
    end
  end

  assign o_read_valid  = read_valid_r;
  assign o_read_stream = read_stream_r;
  assign o_read_data   = bank_rdata[read_bank_r][int'(read_chunk_r)*CHUNK_W+:CHUNK_W];

  // ===========================================================================
  // Pointer and count updates
  // ===========================================================================

  logic [ALL_STREAMS-1:0] landing;
  logic [ALL_STREAMS-1:0] landing_second;

  always_comb begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      landing[stream] = skid_valid_r && int'(skid_r.stream) == stream;
      landing_second[stream] = new_direct && int'(new_r.stream) == stream;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      landed_r <= '0;
      open_r   <= '0;
    end else begin
      for (int stream = 0; stream < ALL_STREAMS; stream++) begin
        if (stream_reset[stream]) begin
          active_r[stream] <= 1'b0;
          landed_r[stream] <= '0;
          open_r[stream]   <= 1'b0;
        end else if (stream_load[stream]) begin
          active_r[stream] <= i_load_active[stream%STREAMS];
          landed_r[stream] <= '0;
          open_r[stream]   <= 1'b0;
        end else begin
          if (read_grant[stream]) open_r[stream] <= !read_last[stream];
          landed_r[stream] <= landed_r[stream] + COUNT_W'(landing[stream])
                              + COUNT_W'(landing_second[stream]) - COUNT_W'(read_open[stream]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stream = 0; stream < ALL_STREAMS; stream++) begin
      if (stream_load[stream]) begin
        base_r[stream] <= i_load_base[stream%STREAMS];
        last_r[stream] <= i_load_base[stream%STREAMS] + RING_W'(i_load_size[stream%STREAMS] - 1'b1);
        fill_r[stream] <= i_load_base[stream%STREAMS];
        read_r[stream] <= i_load_base[stream%STREAMS];
        chunk_r[stream] <= i_load_chunk[stream%STREAMS];
      end else begin
        if (arrive && int'(arrive_stream) == stream) begin
          fill_r[stream] <= ring_next(fill_r[stream], base_r[stream], last_r[stream]);
        end
        if (read_grant[stream]) chunk_r[stream] <= chunk_r[stream] + 1'b1;
        if (read_last[stream]) begin
          read_r[stream] <= ring_next(read_r[stream], base_r[stream], last_r[stream]);
        end
      end
    end
  end

  // ===========================================================================
  // Slot idle
  // ===========================================================================

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_idle[slot] = !(new_valid_r && int'(stream_slot(new_r.stream)) == slot) &&
          !(skid_valid_r && int'(stream_slot(skid_r.stream)) == slot) &&
          !(read_valid_r && int'(stream_slot(read_stream_r)) == slot);
      for (int stream = slot * STREAMS; stream < (slot + 1) * STREAMS; stream++) begin
        if (landed_r[stream] != '0) o_slot_idle[slot] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_skid_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_valid_r && read_go |-> read_bank != skid_r.addr[0]);

  a_bank_single_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(new_direct && skid_valid_r && new_r.addr[0] == skid_r.addr[0]));

  for (genvar stream = 0; stream < ALL_STREAMS; stream++) begin : g_stream_check
    a_landed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(landed_r[stream]) <= SLOT_BEATS);

    a_open_read_landed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_grant[stream] && !open_r[stream] |-> landed_r[stream] != '0);
  end
`endif

endmodule
