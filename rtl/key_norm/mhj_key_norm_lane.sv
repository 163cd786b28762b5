// =============================================================================
// mhj_key_norm_lane.sv : per-lane key transform and packing
// =============================================================================

module mhj_key_norm_lane
  import mhj_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // transform stage
    input  logic                       i_load_norm,
    input  tuple_lane_t                i_lane,
    input  op_e                        i_norm_op,
    input  key_col_t    [KEY_COLS-1:0] i_norm_col,
    // packing stage
    input  logic                       i_load_pack,
    input  op_e                        i_pack_op,
    input  logic        [         2:0] i_pack_num_keys,
    input  key_col_t    [KEY_COLS-1:0] i_pack_col,
    output logic                       o_valid,
    output row_t                       o_row,
    output key_t                       o_key,
    output logic                       o_never_match,
    output logic                       o_null_error
);

  localparam int FIELD_W = COL_W + 8;

  typedef struct packed {
    logic [COL_W-1:0] value;
    logic             is_null;
    logic             is_nan;
  } norm_col_t;

  // ===========================================================================
  // Column transform
  // ===========================================================================

  function automatic logic [COL_W-1:0] width_mask(logic [1:0] width_log2);
    case (width_log2)
      2'd0:    return 64'h0000_0000_0000_00FF;
      2'd1:    return 64'h0000_0000_0000_FFFF;
      2'd2:    return 64'h0000_0000_FFFF_FFFF;
      default: return '1;
    endcase
  endfunction

  function automatic logic [COL_W-1:0] sign_bit(logic [1:0] width_log2);
    case (width_log2)
      2'd0:    return 64'h0000_0000_0000_0080;
      2'd1:    return 64'h0000_0000_0000_8000;
      2'd2:    return 64'h0000_0000_8000_0000;
      default: return 64'h8000_0000_0000_0000;
    endcase
  endfunction

  // Floats of 1 or 2 bytes never pass plan validation and fall back to the
  // unsigned transform.
  function automatic norm_col_t normalize(logic [COL_W-1:0] raw, logic is_null, key_type_e ktype,
                                          logic [1:0] width_log2, logic descending, op_e op);
    norm_col_t             result;
    logic      [COL_W-1:0] mask;
    logic      [COL_W-1:0] value;
    logic      [COL_W-1:0] order;
    logic                  single;
    logic                  double;
    logic                  nan;
    logic      [     31:0] bits32;
    logic      [     63:0] bits64;

    mask   = width_mask(width_log2);
    value  = raw & mask;
    single = (ktype == KT_FLOAT) && (width_log2 == 2'd2);
    double = (ktype == KT_FLOAT) && (width_log2 == 2'd3);
    nan    = 1'b0;
    order  = value;

    if (single) begin
      bits32 = value[31:0];
      nan    = (bits32[30:23] == '1) && (bits32[22:0] != '0);
      if (nan) bits32 = 32'h7FC0_0000;
      else if (bits32[30:0] == '0) bits32 = '0;
      bits32 = bits32[31] ? ~bits32 : (bits32 ^ 32'h8000_0000);
      order  = {32'd0, bits32};
    end else if (double) begin
      bits64 = value;
      nan    = (bits64[62:52] == '1) && (bits64[51:0] != '0);
      if (nan) bits64 = 64'h7FF8_0000_0000_0000;
      else if (bits64[62:0] == '0) bits64 = '0;
      order = bits64[63] ? ~bits64 : (bits64 ^ 64'h8000_0000_0000_0000);
    end else if (ktype == KT_SINT) begin
      order = value ^ sign_bit(width_log2);
    end

    // sort direction, then NaN forced last, then nulls cleared
    if (op == OP_SORT) begin
      if (descending) order = ~order & mask;
      if (nan) order = mask;
    end
    if (is_null) order = '0;

    result.value   = order;
    result.is_null = is_null;
    result.is_nan  = nan && !is_null;
    return result;
  endfunction

  // ===========================================================================
  // Transform stage registers
  // ===========================================================================

  norm_col_t [KEY_COLS-1:0] norm_r;
  logic                     norm_valid_r;
  row_t                     norm_row_r;

  always_ff @(posedge i_clk) begin
    if (i_load_norm) begin
      for (int col = 0; col < KEY_COLS; col++) begin
        norm_r[col] <= normalize(
            i_lane.col[col],
            i_lane.is_null[col],
            i_norm_col[col].ktype,
            i_norm_col[col].width_log2,
            i_norm_col[col].descending,
            i_norm_op
        );
      end
      norm_row_r <= i_lane.row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else if (i_load_norm) begin
      norm_valid_r <= i_lane.valid;
    end
  end

  // ===========================================================================
  // Key packing
  // ===========================================================================

  // Each column becomes a field of up to nine bytes, left aligned: the null
  // indicator byte of a nullable sort column, then the value bytes, most
  // significant first. Fields are placed one after another from key byte 0.
  logic [KEY_COLS-1:0]              col_used;
  logic [KEY_COLS-1:0]              col_indicator;
  logic [KEY_COLS-1:0][        3:0] field_bytes;
  logic [KEY_COLS-1:0][FIELD_W-1:0] field_left;
  key_t                             packed_key;
  logic                             never_match;
  logic                             null_error;

  always_comb begin
    logic [      4:0] offset;
    logic [COL_W-1:0] value_left;
    offset      = '0;
    packed_key  = '0;
    never_match = 1'b0;
    null_error  = 1'b0;
    for (int col = 0; col < KEY_COLS; col++) begin
      col_used[col]      = (col < int'(i_pack_num_keys));
      col_indicator[col] = (i_pack_op == OP_SORT) && i_pack_col[col].nullable;
      field_bytes[col]   = (4'd1 << i_pack_col[col].width_log2) + 4'(col_indicator[col]);

      value_left         = norm_r[col].value << (COL_W - (8 << i_pack_col[col].width_log2));
      if (col_indicator[col]) field_left[col] = {7'd0, norm_r[col].is_null, value_left};
      else field_left[col] = {value_left, 8'd0};

      if (col_used[col]) begin
        packed_key  = packed_key | ({field_left[col], (KEY_W - FIELD_W)'(0)} >> (8 * offset));
        offset      = offset + 5'(field_bytes[col]);
        never_match = never_match | norm_r[col].is_null | norm_r[col].is_nan;
        null_error  = null_error | (norm_r[col].is_null && !i_pack_col[col].nullable);
      end
    end
    if (i_pack_op == OP_SORT) packed_key[KEY_W-8*SORT_KEY_BYTES-1:0] = '0;
  end

  // ===========================================================================
  // Packing stage registers
  // ===========================================================================

  key_t pack_key_r;
  row_t pack_row_r;
  logic pack_valid_r;
  logic pack_never_match_r;
  logic pack_null_error_r;

  always_ff @(posedge i_clk) begin
    if (i_load_pack) begin
      pack_key_r <= packed_key;
      pack_row_r <= norm_row_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_valid_r       <= 1'b0;
      pack_never_match_r <= 1'b0;
      pack_null_error_r  <= 1'b0;
    end else if (i_load_pack) begin
      pack_valid_r       <= norm_valid_r;
      pack_never_match_r <= norm_valid_r && never_match;
      pack_null_error_r  <= norm_valid_r && null_error;
    end
  end

  assign o_valid       = pack_valid_r;
  assign o_row         = pack_row_r;
  assign o_key         = pack_key_r;
  assign o_never_match = pack_never_match_r;
  assign o_null_error  = pack_null_error_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_flags_need_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pack_valid_r |-> !pack_never_match_r && !pack_null_error_r);

  a_null_error_never_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pack_null_error_r |-> pack_never_match_r);
`endif

endmodule
