// =============================================================================
// tb_bfm_selftest.sv : checks of the bus models and reference model
// =============================================================================


module tb_bfm_selftest;

  import mhj_ref_pkg::*;

  localparam int DW = 512;
  localparam int BYTES = DW / 8;
  localparam int RD_IDS = 64;
  localparam int WR_IDS = 32;
  localparam int MAX_CYCLES = 400000;
  localparam u64_t REGION = 64'h0000_0012_3400_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // AXI4 manager side
  // ===========================================================================

  logic            awvalid = 1'b0;
  logic            awready;
  logic [     5:0] awid = '0;
  logic [    63:0] awaddr = '0;
  logic [     7:0] awlen = '0;
  logic            wvalid = 1'b0;
  logic            wready;
  logic [  DW-1:0] wdata = '0;
  logic [DW/8-1:0] wstrb = '0;
  logic            wlast = 1'b0;
  logic            bvalid;
  logic            bready = 1'b0;
  logic [     5:0] bid;
  logic [     1:0] bresp;
  logic            arvalid = 1'b0;
  logic            arready;
  logic [     5:0] arid = '0;
  logic [    63:0] araddr = '0;
  logic [     7:0] arlen = '0;
  logic            rvalid;
  logic            rready = 1'b0;
  logic [     5:0] rid;
  logic [  DW-1:0] rdata;
  logic [     1:0] rresp;
  logic            rlast;

  mhj_axi_mem_bfm #(
      .DW    (DW),
      .RD_IDS(RD_IDS),
      .WR_IDS(WR_IDS)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (3'($clog2(BYTES))),
      .i_awburst(2'b01),
      .i_awcache(4'b0011),
      .i_awprot (3'b000),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (3'($clog2(BYTES))),
      .i_arburst(2'b01),
      .i_arcache(4'b0011),
      .i_arprot (3'b000),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  // ===========================================================================
  // AXI4-Lite subordinate side
  // ===========================================================================

  logic        l_awvalid;
  logic        l_awready = 1'b0;
  logic [15:0] l_awaddr;
  logic [ 2:0] l_awprot;
  logic        l_wvalid;
  logic        l_wready = 1'b0;
  logic [31:0] l_wdata;
  logic [ 3:0] l_wstrb;
  logic        l_bvalid = 1'b0;
  logic        l_bready;
  logic [ 1:0] l_bresp = '0;
  logic        l_arvalid;
  logic        l_arready = 1'b0;
  logic [15:0] l_araddr;
  logic [ 2:0] l_arprot;
  logic        l_rvalid = 1'b0;
  logic        l_rready;
  logic [31:0] l_rdata = '0;
  logic [ 1:0] l_rresp = '0;

  mhj_axil_host_bfm u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(l_awvalid),
      .i_awready(l_awready),
      .o_awaddr (l_awaddr),
      .o_awprot (l_awprot),
      .o_wvalid (l_wvalid),
      .i_wready (l_wready),
      .o_wdata  (l_wdata),
      .o_wstrb  (l_wstrb),
      .i_bvalid (l_bvalid),
      .o_bready (l_bready),
      .i_bresp  (l_bresp),
      .o_arvalid(l_arvalid),
      .i_arready(l_arready),
      .o_araddr (l_araddr),
      .o_arprot (l_arprot),
      .i_rvalid (l_rvalid),
      .o_rready (l_rready),
      .i_rdata  (l_rdata),
      .i_rresp  (l_rresp)
  );

  // Eight registers at 0x00..0x1C; anything else answers SLVERR
  bit [31:0] regs[8];
  bit [15:0] pend_addr[$];
  bit        have_aw = 1'b0;
  bit        have_w = 1'b0;
  bit [15:0] got_awaddr;
  bit [31:0] got_wdata;
  bit [ 3:0] got_wstrb;

  always @(posedge clk) begin
    if (!rst_n) begin
      l_awready <= 1'b0;
      l_wready  <= 1'b0;
      l_arready <= 1'b0;
      l_bvalid  <= 1'b0;
      l_rvalid  <= 1'b0;
      have_aw = 1'b0;
      have_w = 1'b0;
    end else begin
      if (l_awvalid && l_awready) begin
        have_aw = 1'b1;
        got_awaddr = l_awaddr;
      end
      if (l_wvalid && l_wready) begin
        have_w = 1'b1;
        got_wdata = l_wdata;
        got_wstrb = l_wstrb;
      end
      if (l_bvalid && l_bready) l_bvalid <= 1'b0;
      if (have_aw && have_w && !(l_bvalid && !l_bready)) begin
        if (got_awaddr < 16'h20 && got_awaddr[1:0] == 0) begin
          for (int b = 0; b < 4; b++)
            if (got_wstrb[b]) regs[got_awaddr[4:2]][8*b+:8] = got_wdata[8*b+:8];
          l_bresp <= 2'b00;
        end else begin
          l_bresp <= 2'b10;
        end
        l_bvalid <= 1'b1;
        have_aw = 1'b0;
        have_w = 1'b0;
      end
      l_awready <= !have_aw && $urandom_range(3) != 0;
      l_wready  <= !have_w && $urandom_range(3) != 0;

      if (l_arvalid && l_arready) pend_addr.push_back(l_araddr);
      if (l_rvalid && l_rready) l_rvalid <= 1'b0;
      if (pend_addr.size() != 0 && !(l_rvalid && !l_rready) && $urandom_range(1)) begin
        bit [15:0] addr;
        addr = pend_addr.pop_front();
        l_rvalid <= 1'b1;
        l_rdata  <= addr < 16'h20 ? regs[addr[4:2]] : 32'hDEAD_BEEF;
        l_rresp  <= addr < 16'h20 ? 2'b00 : 2'b10;
      end
      l_arready <= pend_addr.size() < 2 && $urandom_range(1);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check(bit condition, string message);
    if (!condition) begin
      $display("FAIL: %s", message);
      errors++;
    end
  endfunction

  // Reference values below were computed with an independent script
  task automatic test_ref_model();
    key_t      key;
    bit        never;
    u64_t      values[4];
    bit        valid [4];
    plan_t     plan;
    u32_t      crc;
    bit [127:0] records[$];

    // CRC-32C and hash
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 9; i++) crc = crc32c_byte(crc, 8'h31 + 8'(i));
    check(~crc == 32'hE306_9283, "crc32c check value");
    check(crc32c_key('0) == 32'h4270_9AEA, "crc32c of zero key");
    check(key_hash('0) == 32'hDD59_6893, "hash of zero key");
    key = 128'h0001_0203_0405_0607_0809_0A0B_0C0D_0E0F;
    check(crc32c_key(key) == 32'hD9C9_08EB, "crc32c of 0..15");
    check(key_hash(key) == 32'h8DB3_B0C8, "hash of 0..15");
    key = 128'h0000_0000_0000_0001_0000_0000_0000_0000;
    check(crc32c_key(key) == 32'hB64E_4CA2 && key_hash(key) == 32'h8129_0F2B, "hash example");
    check(bucket_of(key, 0) == 32'h2B, "bucket example");

    // normalization
    check(norm_value(CT_UNSIGNED, 2, 64'h1234) == 64'h1234, "u16");
    check(norm_value(CT_SIGNED, 1, 64'hFF) == 64'h7F, "s8 -1");
    check(norm_value(CT_SIGNED, 8, 64'h5) == 64'h8000_0000_0000_0005, "s64 5");
    check(norm_value(CT_FLOAT, 4, 64'h8000_0000) == 64'h8000_0000, "f32 -0");
    check(norm_value(CT_FLOAT, 4, 64'h0) == 64'h8000_0000, "f32 +0");
    check(norm_value(CT_FLOAT, 4, 64'h3F80_0000) == 64'hBF80_0000, "f32 1.0");
    check(norm_value(CT_FLOAT, 4, 64'hBF80_0000) == 64'h407F_FFFF, "f32 -1.0");
    check(norm_value(CT_FLOAT, 4, 64'hFFFF_FFFF) == 64'hFFC0_0000, "f32 NaN");
    check(norm_value(CT_FLOAT, 8, 64'h8000_0000_0000_0000) == 64'h8000_0000_0000_0000,
          "f64 -0");
    check(norm_value(CT_FLOAT, 8, 64'hFFF0_0000_0000_0001) == 64'hFFF8_0000_0000_0000,
          "f64 NaN");
    check(norm_value(CT_FLOAT, 8, 64'hFFF0_0000_0000_0000) == 64'h000F_FFFF_FFFF_FFFF,
          "f64 -inf");

    // join key packing
    plan = '0;
    plan.keys = 2;
    plan.col_type[0] = CT_SIGNED;
    plan.col_width[0] = 8;
    plan.col_type[1] = CT_UNSIGNED;
    plan.col_width[1] = 2;
    values = '{64'h5, 64'hABCD, 0, 0};
    valid = '{1, 1, 1, 1};
    key = join_key(plan, values, valid, never);
    check(key == 128'h8000_0000_0000_0005_ABCD_0000_0000_0000 && !never, "join key s64,u16");
    valid[1] = 1'b0;
    key = join_key(plan, values, valid, never);
    check(never, "null key never matches");
    plan.col_type[1] = CT_FLOAT;
    plan.col_width[1] = 4;
    values = '{64'h5, 64'h7F80_0001, 0, 0};
    valid = '{1, 1, 1, 1};
    key = join_key(plan, values, valid, never);
    check(never, "NaN key never matches");

    // sort key: nullable descending u8 then s16
    plan = '0;
    plan.op = OP_SORT;
    plan.keys = 2;
    plan.col_type[0] = CT_UNSIGNED;
    plan.col_width[0] = 1;
    plan.col_flags[0] = CF_NULLABLE | CF_DESCENDING;
    plan.col_type[1] = CT_SIGNED;
    plan.col_width[1] = 2;
    values = '{64'h10, 64'hFFFE, 0, 0};
    valid = '{1, 1, 1, 1};
    key = sort_key(plan, values, valid);
    check(key == 128'h00EF_7FFE_0000_0000_0000_0000_0000_0000, "sort key");
    valid[0] = 1'b0;
    key = sort_key(plan, values, valid);
    check(key == 128'h0100_7FFE_0000_0000_0000_0000_0000_0000, "sort key null descending");

    // sort key examples: nullable u16, then descending f32
    plan.col_type = {8'd0, 8'd0, CT_FLOAT, CT_UNSIGNED};
    plan.col_width = {8'd0, 8'd0, 8'd4, 8'd2};
    plan.col_flags = {8'd0, 8'd0, CF_DESCENDING, CF_NULLABLE};
    values = '{64'h1234, 64'h3F80_0000, 0, 0};
    valid = '{1, 1, 1, 1};
    check(sort_key(plan, values, valid) == 128'h0012_3440_7FFF_FF00_0000_0000_0000_0000,
          "sort example 1.0");
    values[1] = 64'h8000_0000;
    check(sort_key(plan, values, valid) == 128'h0012_347F_FFFF_FF00_0000_0000_0000_0000,
          "sort example -0.0");
    values[1] = 64'h7FC0_0001;
    check(sort_key(plan, values, valid) == 128'h0012_34FF_FFFF_FF00_0000_0000_0000_0000,
          "sort example NaN");
    values[1] = 64'h3F80_0000;
    valid[0] = 1'b0;
    check(sort_key(plan, values, valid) == 128'h0100_0040_7FFF_FF00_0000_0000_0000_0000,
          "sort example null");

    // plan rules
    plan = '0;
    plan.keys = 1;
    plan.col_width[0] = 4;
    check(plan_valid(plan, 256), "plan u32");
    plan.fanout = 256;
    check(plan_valid(plan, 256) && !plan_valid(plan, 64), "fan-out 256");
    plan.fanout = 12;
    check(!plan_valid(plan, 256), "fan-out 12");
    plan.fanout = 0;
    plan.col_width[0] = 3;
    check(!plan_valid(plan, 256), "width 3");
    plan.col_width[0] = 2;
    plan.col_type[0] = CT_FLOAT;
    check(!plan_valid(plan, 256), "float width 2");
    plan.col_type[0] = CT_UNSIGNED;
    plan.col_flags[0] = 8'h04;
    check(!plan_valid(plan, 256), "flag bit 2");
    plan.col_flags[0] = 8'h03;
    check(plan_valid(plan, 256), "flags 1:0");
    plan.keys = 3;
    plan.col_width = {8'd0, 8'd8, 8'd8, 8'd2};
    check(!plan_valid(plan, 256), "join key 18 bytes");
    plan.col_width = {8'd0, 8'd8, 8'd4, 8'd4};
    check(plan_valid(plan, 256), "join key 16 bytes");
    plan.op = OP_SORT;
    plan.col_flags = '0;
    plan.col_width = {8'd0, 8'd4, 8'd4, 8'd4};
    check(plan_valid(plan, 256), "sort key 12 bytes");
    plan.col_flags[2] = CF_NULLABLE;
    check(!plan_valid(plan, 256), "sort key 13 bytes");
    plan.keys = 0;
    check(!plan_valid(plan, 256), "no keys");
    plan.keys = 1;
    plan.op = 2;
    check(!plan_valid(plan, 256), "op 2");
    plan.op = OP_JOIN;
    plan.join_type = 6;
    check(!plan_valid(plan, 256), "join type 6");

    check(bank_group_log2(0, 16) == 0 && bank_group_log2(512, 16) == 0, "group 1");
    check(bank_group_log2(513, 16) == 1 && bank_group_log2(4096, 16) == 3, "group 2 and 8");
    check(bank_group_log2(12288, 16) == 4 && bank_group_log2(12288, 4) == 2, "group capped");
    check(cpl_phase(16'd0, 2) == 1 && cpl_phase(16'd4, 2) == 0 && cpl_phase(16'd8, 2) == 1,
          "phase");
    test_join_model();

    // sort order of a small in-memory column
    begin
      mem_image image;
      desc_t    desc;
      image = new();
      plan = '0;
      plan.op = OP_SORT;
      plan.keys = 1;
      plan.col_type[0] = CT_FLOAT;
      plan.col_width[0] = 4;
      plan.col_flags[0] = CF_NULLABLE;
      desc = '0;
      desc.build_table = REGION;
      desc.build_rows = 5;
      desc.build_base = 100;
      image.write_column_ref(REGION, 0, REGION + 'h100, REGION + 'h200);
      image.wr(REGION + 'h100, 4, 32'h7FC0_0000);  // NaN
      image.wr(REGION + 'h104, 4, 32'hBF80_0000);  // -1.0
      image.wr(REGION + 'h108, 4, 32'h8000_0000);  // -0.0
      image.wr(REGION + 'h10C, 4, 32'h3F80_0000);  // null
      image.wr(REGION + 'h110, 4, 32'h0000_0000);  // +0.0
      image.wr8(REGION + 'h200, 8'b1_0111);
      job_model::sort_records(image, plan, desc, records);
      check(records.size() == 5, "sort size");
      check(records[0][31:0] == 101 && records[1][31:0] == 102 && records[2][31:0] == 104 &&
            records[3][31:0] == 100 && records[4][31:0] == 103, "sort order");
      check(records[1] == records[2] - 2, "signed zeros share a key");
      check(records[4][127:32] == {8'h01, 88'h0}, "null record key");
    end
  endtask

  // Two columns in memory and an expected join written out by hand
  task automatic test_join_model();
    mem_image  image;
    desc_t     desc;
    plan_t     plan;
    fence_t    fence;
    job_result result;
    u64_t      expected[$];
    u64_t      build_col = REGION + 'h1003;
    u64_t      probe_col = REGION + 'h2005;
    u64_t      probe_valid = REGION + 'h3001;
    image = new();
    fence = '{win_base: REGION, win_size: 64'h10_0000, scratch_base: 0, scratch_bytes: 0};

    // build keys 7, 7, 9, 3; probe keys 7, 3, null, 5, 9
    plan = '0;
    plan.keys = 1;
    plan.col_type[0] = CT_SIGNED;
    plan.col_width[0] = 2;
    plan.col_flags[0] = CF_NULLABLE;
    image.write_plan(REGION, plan);
    desc = '0;
    desc.plan_addr = REGION;
    desc.build_table = REGION + 'h40;
    desc.probe_table = REGION + 'h80;
    desc.out_addr = REGION + 'h8000;
    desc.out_size = 'h1000;
    desc.build_rows = 4;
    desc.probe_rows = 5;
    desc.build_base = 10;
    desc.probe_base = 20;
    image.write_column_ref(desc.build_table, 0, build_col, 0);
    image.write_column_ref(desc.probe_table, 0, probe_col, probe_valid);
    image.wr(build_col + 0, 2, 7);
    image.wr(build_col + 2, 2, 7);
    image.wr(build_col + 4, 2, 9);
    image.wr(build_col + 6, 2, 3);
    image.wr(probe_col + 0, 2, 7);
    image.wr(probe_col + 2, 2, 3);
    image.wr(probe_col + 4, 2, 5);
    image.wr(probe_col + 6, 2, 5);
    image.wr(probe_col + 8, 2, 9);
    image.wr8(probe_valid, 8'b1_1011);

    for (int jt = 0; jt < 6; jt++) begin
      image.wr8(REGION + 1, 8'(jt));
      result = job_model::run_job(image, desc, fence, 16, 256);
      expected.delete();
      case (jt)
        0: expected = '{{32'd10, 32'd20}, {32'd11, 32'd20}, {32'd13, 32'd21}, {32'd12, 32'd24}};
        1:
        expected = '{{32'd10, 32'd20}, {32'd11, 32'd20}, {32'd13, 32'd21}, {32'd12, 32'd24},
                     {NONE_ROW, 32'd22}, {NONE_ROW, 32'd23}};
        2: expected = '{{32'd10, 32'd20}, {32'd11, 32'd20}, {32'd13, 32'd21}, {32'd12, 32'd24}};
        3:
        expected = '{{32'd10, 32'd20}, {32'd11, 32'd20}, {32'd13, 32'd21}, {32'd12, 32'd24},
                     {NONE_ROW, 32'd22}, {NONE_ROW, 32'd23}};
        4: expected = '{{NONE_ROW, 32'd20}, {NONE_ROW, 32'd21}, {NONE_ROW, 32'd24}};
        default: expected = '{{NONE_ROW, 32'd22}, {NONE_ROW, 32'd23}};
      endcase
      check(result.status == ST_OK && result.rows == u64_t'(expected.size()),
            $sformatf("join type %0d status %0d rows %0d", jt, result.status, result.rows));
      check(compare_pairs(expected, result.pairs, 1'b1, "model") == 0,
            $sformatf("join type %0d pairs", jt));
    end

    // right outer with an unmatched build row
    image.wr(build_col + 6, 2, 4);
    image.wr8(REGION + 1, JT_RIGHT);
    result = job_model::run_job(image, desc, fence, 16, 256);
    expected = '{{32'd10, 32'd20}, {32'd11, 32'd20}, {32'd12, 32'd24}, {32'd13, NONE_ROW}};
    check(compare_pairs(expected, result.pairs, 1'b1, "model") == 0, "right outer unmatched");

    // outcome rules
    desc.out_size = 8 * 2 + 5;
    result = job_model::run_job(image, desc, fence, 16, 256);
    check(result.status == ST_OUT_OVERFLOW && result.rows == 2 && result.rows_exact,
          "overflow keeps rows that fit");
    desc.out_size = 'h1000;
    image.wr8(REGION + 10, 8'h00);
    result = job_model::run_job(image, desc, fence, 16, 256);
    check(result.status == ST_NULL_KEY, "null in non-nullable column");
    image.wr8(REGION + 10, CF_NULLABLE);
    fence.win_size = 'h2000;
    result = job_model::run_job(image, desc, fence, 16, 256);
    check(result.status == ST_WINDOW, "probe column outside window");
    fence.win_size = 'h10_0000;
    fence.scratch_base = REGION + 'h8000;
    fence.scratch_bytes = 'h1000;
    result = job_model::run_job(image, desc, fence, 16, 256);
    check(result.status == ST_WINDOW, "output inside scratch region");
    fence.scratch_bytes = 0;
    image.wr(REGION + 4, 2, 4);
    result = job_model::run_job(image, desc, fence, 16, 256);
    check(result.status == ST_OK, "partitioned join");
    image.wr(REGION + 4, 2, 3);
    result = job_model::run_job(image, desc, fence, 16, 256);
    check(result.status == ST_PLAN_INVALID, "fan-out 3");
    image.wr(REGION + 4, 2, 0);

    // five equal keys spill their bucket into a chain, and the join runs
    image.wr(build_col + 8, 2, 7);
    image.wr(build_col + 10, 2, 7);
    image.wr(build_col + 12, 2, 7);
    desc.build_rows = 7;
    result = job_model::run_job(image, desc, fence, 16, 256);
    check(result.status == ST_OK, "five equal keys spill");
  endtask

  // ===========================================================================
  // Memory traffic
  // ===========================================================================

  typedef struct {
    int   id;
    u64_t addr;
    int   len;
    bit   expect_err;
  } xfer_t;

  xfer_t     wq[$];
  bit        wr_out[64];
  bit        rd_out[64];
  xfer_t     rd_info[64];
  longint    rd_issue[64];
  int        rd_beats[64];
  bit [511:0] expect_lines[u64_t];
  int        writes_done = 0;
  int        reads_done = 0;
  int        reorders = 0;
  int        rd_errors_seen = 0;
  int        last_rd_seq = -1;
  int        rd_seq[64];
  int        seq_counter = 0;
  int        min_latency = 1 << 30;
  bit        count_mode = 1'b0;
  int        count_fail_seq = -1;

  function automatic bit [DW-1:0] pattern(u64_t addr);
    bit [DW-1:0] data;
    for (int w = 0; w < DW / 32; w++) data[32*w+:32] = 32'(addr >> 6) * 32'h9E37_79B1 + 32'(w);
    return data;
  endfunction

  function automatic int count_set(bit flags[64]);
    int count = 0;
    foreach (flags[i]) count += int'(flags[i]);
    return count;
  endfunction

  task automatic issue_writes(int count, u64_t base, u64_t err_lo, u64_t err_hi);
    for (int n = 0; n < count; n++) begin
      xfer_t x;
      int    id;
      while (count_set(wr_out) >= 24) @(negedge clk);
      do id = $urandom_range(WR_IDS - 1); while (wr_out[id]);
      x.id = id;
      x.addr = base + u64_t'(n) * 256;
      x.len = $urandom_range(3);
      x.expect_err = x.addr >= err_lo && x.addr <= err_hi;
      wr_out[id] = 1'b1;
      @(negedge clk);
      wq.push_back(x);
      awvalid = 1'b1;
      awid    = 6'(id);
      awaddr  = x.addr;
      awlen   = 8'(x.len);
      do @(posedge clk); while (!awready);
      @(negedge clk);
      awvalid = 1'b0;
    end
  endtask

  // W beats in AW order; a beat may go out in the same cycle as its AW
  task automatic drive_w(int count);
    for (int n = 0; n < count; n++) begin
      xfer_t x;
      while (wq.size() == 0) @(negedge clk);
      x = wq[0];
      for (int beat = 0; beat <= x.len; beat++) begin
        u64_t addr;
        addr = x.addr + u64_t'(beat * BYTES);
        while ($urandom_range(3) == 0) @(negedge clk);
        wvalid = 1'b1;
        wdata  = pattern(addr);
        wstrb  = '1;
        wlast  = beat == x.len;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
        if (!x.expect_err) expect_lines[addr] = 512'(pattern(addr));
      end
      void'(wq.pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (bvalid && bready) begin
      check(wr_out[bid], $sformatf("write response for idle id %0d", bid));
      wr_out[bid] = 1'b0;
      writes_done++;
    end
  end

  always @(negedge clk) begin
    bready = rst_n && $urandom_range(3) != 0;
    rready = rst_n && $urandom_range(4) != 0;
  end

  task automatic issue_reads(int count, u64_t base, int span, u64_t err_lo, u64_t err_hi);
    for (int n = 0; n < count; n++) begin
      xfer_t x;
      int    id;
      do id = $urandom_range(RD_IDS - 1); while (rd_out[id]);
      x.id = id;
      x.addr = base + u64_t'($urandom_range(span - 1)) * 256;
      // every fiftieth read meets the failing block, whatever the seed
      if (err_hi > err_lo && n % 50 == 7) x.addr = err_lo;
      x.len = $urandom_range(3);
      x.expect_err = x.addr >= err_lo && x.addr <= err_hi;
      rd_out[id] = 1'b1;
      rd_info[id] = x;
      rd_beats[id] = 0;
      rd_seq[id] = seq_counter++;
      @(negedge clk);
      arvalid = 1'b1;
      arid    = 6'(id);
      araddr  = x.addr;
      arlen   = 8'(x.len);
      do @(posedge clk); while (!arready);
      rd_issue[id] = cycle;
      @(negedge clk);
      arvalid = 1'b0;
      while (count_set(rd_out) >= 48) @(posedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rvalid && rready) begin
      int   id;
      u64_t addr;
      id = int'(rid);
      check(rd_out[id], $sformatf("read data for idle id %0d", id));
      addr = rd_info[id].addr + u64_t'(rd_beats[id] * BYTES);
      if (rd_beats[id] == 0) begin
        if (cycle - rd_issue[id] < min_latency) min_latency = int'(cycle - rd_issue[id]);
        if (rd_seq[id] < last_rd_seq) reorders++;
        if (rd_seq[id] > last_rd_seq) last_rd_seq = rd_seq[id];
      end
      if (count_mode) begin
        if (rresp != 0 && rd_beats[id] == 0) begin
          rd_errors_seen++;
          check(rd_seq[id] == count_fail_seq, $sformatf("read %0d failed", rd_seq[id]));
        end
      end else if (rd_info[id].expect_err || rresp != 0) begin
        check(rd_info[id].expect_err && rresp == 2'b10,
              $sformatf("read %h resp %0d", addr, rresp));
        rd_errors_seen++;
      end else if (expect_lines.exists(addr)) begin
        check(rdata == expect_lines[addr][DW-1:0], $sformatf("read data at %h", addr));
      end
      check(rlast == (rd_beats[id] == rd_info[id].len), "rlast");
      rd_beats[id]++;
      if (rlast) begin
        rd_out[id] = 1'b0;
        reads_done++;
      end
    end
  end

  task automatic test_memory();
    u64_t err_lo = REGION + 'h4000;
    u64_t err_hi = REGION + 'h40FF;
    int   watch_in;
    int   watch_out;
    foreach (wr_out[i]) begin
      wr_out[i] = 1'b0;
      rd_out[i] = 1'b0;
    end
    u_mem.set_latency(50, 400);
    u_mem.set_ready(70);
    u_mem.interleave_pct = 30;
    u_mem.add_error(err_lo, err_hi, 1'b1, 1'b1, 0, -1);
    watch_in = u_mem.add_watch(REGION, REGION + 'h1_FFFF);
    watch_out = u_mem.add_watch(REGION + 'h10_0000, REGION + 'h10_FFFF);

    // writes, then reads that overlap them and the failing block
    fork
      issue_writes(200, REGION, err_lo, err_hi);
      drive_w(200);
    join
    wait (writes_done == 200);
    u_mem.report("self-test writes");
    fork
      issue_reads(400, REGION, 200, err_lo, err_hi);
    join
    wait (reads_done == 400);
    repeat (10) @(posedge clk);
    u_mem.report("self-test reads");
    check(u_mem.idle(), "memory idle at end");
    check(reorders > 20, $sformatf("only %0d reads reordered", reorders));
    check(min_latency >= 50, $sformatf("read latency %0d below 50", min_latency));
    check(rd_errors_seen > 0, "no SLVERR seen");
    check(u_mem.watch_hits(watch_in) == 600, $sformatf("watch hits %0d", u_mem.watch_hits(watch_in)));
    check(u_mem.watch_hits(watch_out) == 0, "watch outside");
    check(u_mem.rd_peak > 16, $sformatf("read peak %0d", u_mem.rd_peak));
    check(u_mem.store.rd(err_lo, 8) != u64_t'(pattern(err_lo)), "failed write not stored");

    // count-based injection: exactly the third read fails
    u_mem.clear_errors();
    u_mem.add_error(0, '1, 1'b1, 1'b0, 2, 1);
    rd_errors_seen = 0;
    count_mode = 1'b1;
    count_fail_seq = seq_counter + 2;
    u_mem.set_latency(200, 200);
    issue_reads(10, REGION, 8, 0, 0);
    wait (reads_done == 410);
    check(rd_errors_seen == 1, $sformatf("count-based errors %0d", rd_errors_seen));
    count_mode = 1'b0;
  endtask

  // ===========================================================================
  // Register traffic
  // ===========================================================================

  task automatic test_host();
    bit [31:0] data;
    u_host.skew_max = 3;
    u_host.bready_pct = 60;
    u_host.rready_pct = 60;

    // back-to-back writes with reads alongside
    fork
      for (int i = 0; i < 8; i++) u_host.write(16'(4 * i), 32'h1111_1111 * (i + 1));
      begin
        repeat (3) @(posedge clk);
        u_host.read(16'h100, data, 2'b10);
      end
    join
    for (int i = 0; i < 8; i++) u_host.read_expect(16'(4 * i), 32'h1111_1111 * (i + 1));
    u_host.write(16'h8, 32'hAABB_CCDD, 4'b0101);
    u_host.read_expect(16'h8, 32'h33BB_33DD);
    u_host.write(16'h40, 0, 4'hF, 2'b10);

    // simultaneous write and read of one register returns either value
    fork
      u_host.write(16'h4, 32'h5555_AAAA);
      begin
        u_host.read(16'h4, data);
        check(data == 32'h5555_AAAA || data == 32'h2222_2222, "racing read");
      end
    join
    u_host.read_expect(16'h4, 32'h5555_AAAA);
    check(u_host.idle(), "host idle");
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    test_ref_model();
    fork
      test_memory();
      test_host();
    join
    if (errors != 0) $fatal(1, "%0d self-test errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
