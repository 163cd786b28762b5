// =============================================================================
// mhj_key_hash.sv : four-stage CRC-32C and multiply key hash
// =============================================================================

module mhj_key_hash
  import mhj_pkg::*;
(
    input  logic  i_clk,
    input  key_t  i_key,
    input  logic  i_load_crc,
    input  logic  i_load_product,
    input  logic  i_load_sum,
    input  logic  i_load_fold,
    output hash_t o_hash
);

  localparam int HALF_W = HASH_W / 2;

  // ===========================================================================
  // CRC-32C as an XOR network
  // ===========================================================================

  // The CRC is affine in the key bits, so each output bit is the parity of a
  // fixed subset of key bits plus the image of the all-zero key. Both come from
  // a bit-serial CRC evaluated at elaboration.
  function automatic logic [31:0] crc_serial(key_t key);
    logic [31:0] crc;
    crc = '1;
    for (int index = 0; index < JOIN_KEY_BYTES; index++) begin
      crc = crc ^ {24'd0, key[KEY_W-1-8*index-:8]};
      for (int step = 0; step < 8; step++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC32C_POLY) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0][KEY_W-1:0] crc_masks();
    logic [31:0][KEY_W-1:0] masks;
    logic [31:0]            offset;
    logic [31:0]            column;
    masks  = '0;
    offset = crc_serial('0);
    for (int key_bit = 0; key_bit < KEY_W; key_bit++) begin
      column = crc_serial(key_t'(1) << key_bit) ^ offset;
      for (int crc_bit = 0; crc_bit < 32; crc_bit++) begin
        masks[crc_bit][key_bit] = column[crc_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [31:0][KEY_W-1:0] CRC_MASK = crc_masks();
  localparam logic [31:0] CRC_OFFSET = crc_serial('0);

  logic [31:0] crc_value;
  logic [31:0] crc_r;

  always_comb begin
    for (int crc_bit = 0; crc_bit < 32; crc_bit++) begin
      crc_value[crc_bit] = ^(i_key & CRC_MASK[crc_bit]) ^ CRC_OFFSET[crc_bit];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_crc) crc_r <= crc_value;
  end

  // ===========================================================================
  // Partial products of the multiply by HASH_MIX_MUL
  // ===========================================================================

  // Only the low 16 bits of the upper product survive the shift mod 2^32.
  logic [HASH_W-1:0] product_low;
  logic [HALF_W-1:0] product_high;
  logic [HASH_W-1:0] product_low_r;
  logic [HALF_W-1:0] product_high_r;

  assign product_low  = {HALF_W'(0), crc_r[HALF_W-1:0]} * HASH_MIX_MUL;
  assign product_high = HALF_W'({HALF_W'(0), crc_r[HASH_W-1:HALF_W]} * HASH_MIX_MUL);

  always_ff @(posedge i_clk) begin
    if (i_load_product) begin
      product_low_r  <= product_low;
      product_high_r <= product_high;
    end
  end

  // ===========================================================================
  // Sum and fold
  // ===========================================================================

  logic  [HASH_W-1:0] sum_r;
  hash_t              hash_r;

  always_ff @(posedge i_clk) begin
    if (i_load_sum) sum_r <= product_low_r + {product_high_r, HALF_W'(0)};
  end

  always_ff @(posedge i_clk) begin
    if (i_load_fold) hash_r <= sum_r ^ (sum_r >> HALF_W);
  end

  assign o_hash = hash_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_crc_matches :
  assert property (@(posedge i_clk) i_load_crc |=> crc_r == $past(crc32c_key(i_key)));
`endif

endmodule
