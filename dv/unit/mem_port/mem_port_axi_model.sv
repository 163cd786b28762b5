// =============================================================================
// mem_port_axi_model.sv : AXI4 memory model with latency and errors
// =============================================================================

module mem_port_axi_model #(
    parameter int DW   = 512,
    parameter int ID_W = 6
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            awvalid,
    output logic            awready,
    input  logic [ID_W-1:0] awid,
    input  logic [    63:0] awaddr,
    input  logic [     7:0] awlen,
    input  logic [     2:0] awsize,
    input  logic [     1:0] awburst,
    input  logic [     3:0] awcache,
    input  logic [     2:0] awprot,
    input  logic            wvalid,
    output logic            wready,
    input  logic [  DW-1:0] wdata,
    input  logic [DW/8-1:0] wstrb,
    input  logic            wlast,
    output logic            bvalid,
    input  logic            bready,
    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    input  logic            arvalid,
    output logic            arready,
    input  logic [ID_W-1:0] arid,
    input  logic [    63:0] araddr,
    input  logic [     7:0] arlen,
    input  logic [     2:0] arsize,
    input  logic [     1:0] arburst,
    input  logic [     3:0] arcache,
    input  logic [     2:0] arprot,
    output logic            rvalid,
    input  logic            rready,
    output logic [ID_W-1:0] rid,
    output logic [  DW-1:0] rdata,
    output logic [     1:0] rresp,
    output logic            rlast
);

  localparam int BEAT_BYTES = DW / 8;
  localparam int BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int IDS = 1 << ID_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ===========================================================================
  // Settings, written by the testbench
  // ===========================================================================

  int lat_min = 50;
  int lat_max = 400;
  int ar_ready_pct = 80;
  int aw_ready_pct = 80;
  int w_ready_pct = 80;
  int r_busy_pct = 10;
  int b_busy_pct = 10;
  int err_every = 0;
  bit interleave = 1'b1;
  bit err_page[longint unsigned];

  // ===========================================================================
  // Storage and logs
  // ===========================================================================

  logic [DW-1:0] mem[longint unsigned];
  int txn_count[longint unsigned];
  bit txn_err[longint unsigned];
  int txn_total = 0;
  int rd_outstanding = 0;
  int rd_outstanding_max = 0;
  int wr_outstanding = 0;
  int wr_outstanding_max = 0;
  longint cycle = 0;

  function automatic logic [DW-1:0] pattern(longint unsigned beat_addr);
    logic [DW-1:0] value;
    for (int word = 0; word < DW / 64; word++) begin
      value[64*word+:64] = (beat_addr * 64'h9E37_79B9_7F4A_7C15) ^ (64'(word) << 56) ^ 64'h5A5A;
    end
    return value;
  endfunction

  function automatic logic [DW-1:0] peek(longint unsigned beat_addr);
    if (mem.exists(beat_addr)) return mem[beat_addr];
    return pattern(beat_addr);
  endfunction

  function automatic int count_of(longint unsigned addr);
    if (txn_count.exists(addr)) return txn_count[addr];
    return 0;
  endfunction

  function automatic bit err_of(longint unsigned addr);
    if (txn_err.exists(addr)) return txn_err[addr];
    return 1'b0;
  endfunction

  function automatic bit pick_err(longint unsigned addr);
    bit err;
    err = err_page.exists(addr >> 12);
    if (err_every > 0 && (txn_total % err_every) == err_every - 1) err = 1'b1;
    return err;
  endfunction

  function automatic int latency();
    return lat_min + int'($urandom_range(0, lat_max - lat_min));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(0, 99)) < pct;
  endfunction

  // ===========================================================================
  // Transaction records
  // ===========================================================================

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int              beats;
    int              sent;
    longint          due;
    bit              err;
  } read_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int              beats;
    int              got;
    bit              err;
  } write_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint          due;
    bit              err;
  } resp_t;

  typedef struct {
    logic [DW-1:0]   data;
    logic [DW/8-1:0] strb;
    logic            last;
  } wbeat_t;

  read_t  reads        [  $];
  wbeat_t wbeats       [  $];
  write_t writes       [  $];
  resp_t  resps        [  $];
  bit     rd_busy      [IDS];
  bit     wr_busy      [IDS];
  int     current = -1;

  task automatic check_shape(string kind, longint unsigned addr, int beats, logic [2:0] size,
                             logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    if ((addr & 64'hFFF) + longint'(beats * BEAT_BYTES) > 4096)
      $fatal(1, "memory: %s burst at %h with %0d beats crosses 4 KiB", kind, addr, beats);
    if (size != 3'(BEAT_LOG2) || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000)
      $fatal(
          1,
          "memory: %s attributes size %0d burst %0d cache %h prot %0d",
          kind,
          size,
          burst,
          cache,
          prot
      );
  endtask

  // ===========================================================================
  // Channel engine
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      resps.delete();
      for (int id = 0; id < IDS; id++) begin
        rd_busy[id] = 1'b0;
        wr_busy[id] = 1'b0;
      end
      current = -1;
      rd_outstanding = 0;
      wr_outstanding = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // AR
      if (arvalid && arready) begin
        read_t rd;
        if (rd_busy[arid]) $fatal(1, "memory: read ID %0d reused while outstanding", arid);
        check_shape("read", araddr, int'(arlen) + 1, arsize, arburst, arcache, arprot);
        rd.id = arid;
        rd.addr = araddr;
        rd.beats = int'(arlen) + 1;
        rd.sent = 0;
        rd.due = cycle + longint'(latency());
        rd.err = pick_err(araddr);
        txn_total++;
        txn_count[araddr] = count_of(araddr) + 1;
        txn_err[araddr] = rd.err;
        rd_busy[arid] = 1'b1;
        reads.push_back(rd);
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
      end

      // AW
      if (awvalid && awready) begin
        write_t wr;
        if (wr_busy[awid]) $fatal(1, "memory: write ID %0d reused while outstanding", awid);
        check_shape("write", awaddr, int'(awlen) + 1, awsize, awburst, awcache, awprot);
        wr.id = awid;
        wr.addr = awaddr;
        wr.beats = int'(awlen) + 1;
        wr.got = 0;
        wr.err = pick_err(awaddr);
        txn_total++;
        txn_count[awaddr] = count_of(awaddr) + 1;
        txn_err[awaddr] = wr.err;
        wr_busy[awid] = 1'b1;
        writes.push_back(wr);
        wr_outstanding++;
        if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
      end

      // W beats may arrive ahead of their AW, so they queue until it is known.
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        wbeats.push_back(beat);
      end
      while (writes.size() > 0 && wbeats.size() > 0) begin
        longint unsigned beat_addr;
        wbeat_t          beat;
        beat = wbeats.pop_front();
        beat_addr = (writes[0].addr >> BEAT_LOG2) + longint'(writes[0].got);
        if (!writes[0].err) begin
          logic [DW-1:0] merged;
          merged = peek(beat_addr);
          for (int lane = 0; lane < DW / 8; lane++) begin
            if (beat.strb[lane]) merged[8*lane+:8] = beat.data[8*lane+:8];
          end
          mem[beat_addr] = merged;
        end
        writes[0].got++;
        if (beat.last != (writes[0].got == writes[0].beats))
          $fatal(
              1, "memory: wlast %0d on beat %0d of %0d", beat.last, writes[0].got, writes[0].beats
          );
        if (beat.last) begin
          resp_t resp;
          resp.id  = writes[0].id;
          resp.due = cycle + longint'(latency());
          resp.err = writes[0].err;
          resps.push_back(resp);
          void'(writes.pop_front());
        end
      end

      // R
      if (rvalid && rready) begin
        int index;
        index = current;
        reads[index].sent++;
        if (reads[index].sent == reads[index].beats) begin
          rd_busy[reads[index].id] = 1'b0;
          reads.delete(index);
          current = -1;
          rd_outstanding--;
        end
      end
      if (!rvalid || rready) begin
        int eligible[$];
        eligible.delete();
        rvalid <= 1'b0;
        if (current >= 0 && !interleave) begin
          eligible.push_back(current);
        end else begin
          for (int index = 0; index < reads.size(); index++) begin
            if (reads[index].due <= cycle) eligible.push_back(index);
          end
        end
        if (eligible.size() > 0 && !chance(r_busy_pct)) begin
          int              index;
          longint unsigned beat_addr;
          index = eligible[$urandom_range(0, eligible.size()-1)];
          current = index;
          beat_addr = (reads[index].addr >> BEAT_LOG2) + longint'(reads[index].sent);
          rvalid <= 1'b1;
          rid    <= reads[index].id;
          rdata  <= reads[index].err ? {(DW / 32) {32'hDEAD_BEEF}} : peek(beat_addr);
          rresp  <= reads[index].err ? RESP_SLVERR : RESP_OKAY;
          rlast  <= (reads[index].sent + 1 == reads[index].beats);
        end
      end

      // B
      if (bvalid && bready) begin
        wr_busy[bid] = 1'b0;
        wr_outstanding--;
      end
      if (!bvalid || bready) begin
        int eligible[$];
        eligible.delete();
        bvalid <= 1'b0;
        for (int index = 0; index < resps.size(); index++) begin
          if (resps[index].due <= cycle) eligible.push_back(index);
        end
        if (eligible.size() > 0 && !chance(b_busy_pct)) begin
          int index;
          index = eligible[$urandom_range(0, eligible.size()-1)];
          bvalid <= 1'b1;
          bid    <= resps[index].id;
          bresp  <= resps[index].err ? RESP_SLVERR : RESP_OKAY;
          resps.delete(index);
        end
      end

      arready <= chance(ar_ready_pct);
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);
    end
  end

endmodule
