// GF(2^8) and CRC-64 arithmetic, constant tables and FEC decoder types

// Every unit uses its own subset of these constants
// verilator lint_off UNUSEDPARAM
package cll_gf_pkg;

  import cll_pkg::*;

  // GF(2^8) with primitive polynomial 0x11D, alpha = 0x02
  localparam logic [7:0] GF_POLY_LOW = 8'h1D;
  localparam int unsigned GF_ORDER = 255;

  typedef logic [7:0] gf_t;

  // Shift-and-add product for constant functions. Hardware calls gf_mul,
  // because this form builds a long XOR chain.
  function automatic gf_t gf_mul_serial(gf_t a, gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        product ^= shifted;
      end
      shifted = shifted[7] ? ((shifted << 1) ^ GF_POLY_LOW) : (shifted << 1);
    end
    return product;
  endfunction

  // Product with alpha, one step of the above
  function automatic gf_t gf_xtime(gf_t a);
    return a[7] ? ((a << 1) ^ GF_POLY_LOW) : (a << 1);
  endfunction

  // Constant functions never read a table localparam, because Verilator
  // evaluates the whole table again on every read.

  // alpha^n for any integer n
  function automatic gf_t gf_alpha(int n);
    int  exponent;
    gf_t power;
    exponent = n % int'(GF_ORDER);
    if (exponent < 0) begin
      exponent += int'(GF_ORDER);
    end
    power = 8'h01;
    for (int i = 0; i < exponent; i++) begin
      power = gf_xtime(power);
    end
    return power;
  endfunction

  // Inverse table, with 0 mapped to 0
  function automatic logic [255:0][7:0] gf_inv_table();
    logic [255:0][7:0] table_q;
    gf_t power;
    gf_t inverse;
    gf_t step;
    step    = gf_alpha(-1);
    table_q = '0;
    power   = 8'h01;
    inverse = 8'h01;
    for (int i = 0; i < int'(GF_ORDER); i++) begin
      table_q[power] = inverse;
      power = gf_xtime(power);
      inverse = gf_mul_serial(inverse, step);
    end
    return table_q;
  endfunction

  localparam logic [255:0][7:0] GF_INV = gf_inv_table();

  function automatic gf_t gf_inv(gf_t a);
    return GF_INV[a];
  endfunction

  // Product bit k is the XOR of the partial products a[i] & b[j] selected by
  // row k, so each bit is one balanced XOR tree.
  function automatic logic [7:0][63:0] gf_mul_rows();
    logic [7:0][63:0] rows;
    gf_t power;
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        power = gf_alpha(i + j);
        for (int k = 0; k < 8; k++) begin
          rows[k][8*i+j] = power[k];
        end
      end
    end
    return rows;
  endfunction

  localparam logic [7:0][63:0] GF_MUL_ROWS = gf_mul_rows();

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [63:0] partial;
    gf_t product;
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        partial[8*i+j] = a[i] & b[j];
      end
    end
    for (int k = 0; k < 8; k++) begin
      product[k] = ^(partial & GF_MUL_ROWS[k]);
    end
    return product;
  endfunction

  // Squaring is linear, bit k is the XOR of the a[i] with alpha^2i at bit k
  function automatic logic [7:0][7:0] gf_square_rows();
    logic [7:0][7:0] rows;
    gf_t power;
    for (int i = 0; i < 8; i++) begin
      power = gf_alpha(2 * i);
      for (int k = 0; k < 8; k++) begin
        rows[k][i] = power[k];
      end
    end
    return rows;
  endfunction

  localparam logic [7:0][7:0] GF_SQUARE_ROWS = gf_square_rows();

  function automatic gf_t gf_square(gf_t a);
    gf_t square;
    for (int k = 0; k < 8; k++) begin
      square[k] = ^(a & GF_SQUARE_ROWS[k]);
    end
    return square;
  endfunction

  // Bit matrix of a multiplication by the constant w. Row k selects the input
  // bits whose XOR is product bit k.
  function automatic logic [7:0][7:0] gf_const_rows(gf_t w);
    logic [7:0][7:0] rows;
    gf_t column;
    for (int b = 0; b < 8; b++) begin
      column = gf_mul_serial(8'(1 << b), w);
      for (int k = 0; k < 8; k++) begin
        rows[k][b] = column[k];
      end
    end
    return rows;
  endfunction

  // Reed-Solomon RS(64,60), four codewords interleaved by byte
  localparam int unsigned RS_CODEWORDS = 4;
  localparam int unsigned RS_PARITY = 4;
  localparam int unsigned RS_SYMBOLS = 64;
  localparam int unsigned RS_POS_W = 6;
  localparam int unsigned RS_LCW_SYMBOL = LCW_BYTE / RS_CODEWORDS;
  localparam int unsigned RS_BEAT_SYMBOLS = BEAT_BYTES / RS_CODEWORDS;

  // Coefficients g0..g3 of g(x) = (x + 1)(x + a)(x + a^2)(x + a^3), x^4 implied
  function automatic logic [RS_PARITY-1:0][7:0] rs_generator();
    logic [RS_PARITY:0][7:0] poly;
    logic [RS_PARITY:0][7:0] next;
    poly = '0;
    poly[0] = 8'h01;
    for (int root = 0; root < int'(RS_PARITY); root++) begin
      next = '0;
      for (int i = 0; i <= int'(RS_PARITY); i++) begin
        if (i > 0) begin
          next[i] ^= poly[i-1];
        end
        next[i] ^= gf_mul_serial(poly[i], gf_alpha(root));
      end
      poly = next;
    end
    return poly[RS_PARITY-1:0];
  endfunction

  // r(x) * x mod g(x), coefficient i of x^i in element i, generator passed in
  function automatic logic [RS_PARITY-1:0][7:0] rs_mulx(logic [RS_PARITY-1:0][7:0] r,
                                                        logic [RS_PARITY-1:0][7:0] generator);
    logic [RS_PARITY-1:0][7:0] next;
    for (int i = 0; i < int'(RS_PARITY); i++) begin
      next[i] = gf_mul_serial(r[RS_PARITY-1], generator[i]);
      if (i > 0) begin
        next[i] ^= r[i-1];
      end
    end
    return next;
  endfunction

  // Cycles from a flit's last beat to its correction leaving cll_fec_dec
  localparam int unsigned FEC_FIX_LATENCY = 7;

  // Correction of one codeword, up to two symbols, value zero where unused
  typedef struct packed {
    logic [RS_POS_W-1:0] pos_high;
    gf_t val_high;
    logic [RS_POS_W-1:0] pos_low;
    gf_t val_low;
  } cll_fec_fix_t;

  typedef cll_fec_fix_t [RS_CODEWORDS-1:0] cll_fec_flit_fix_t;

  // Error bytes of the link control word, symbols 56 and 57 of each codeword
  function automatic logic [LCW_BITS-1:0] fec_lcw_error(cll_fec_flit_fix_t fix);
    logic [LCW_BITS-1:0] error;
    cll_fec_fix_t one;
    logic [RS_POS_W-1:0] symbol;
    for (int m = 0; m < int'(LCW_BITS / 8); m++) begin
      one = fix[m%RS_CODEWORDS];
      symbol = RS_POS_W'(RS_LCW_SYMBOL + unsigned'(m) / RS_CODEWORDS);
      error[8*m+:8] = ((one.pos_low == symbol) ? one.val_low : '0) |
          ((one.pos_high == symbol) ? one.val_high : '0);
    end
    return error;
  endfunction

  // Flit record fields written when the syndromes are in
  typedef struct packed {
    cll_lcw_t lcw;
    logic train_seen;
    logic train_all;
    logic crc_fail;
    logic clean;
  } cll_dec_entry_t;

  // Flit record fields written when a correction has been checked
  typedef struct packed {
    logic crc_fail;
    logic uncorrectable;
    logic [3:0] symbols;
    cll_fec_flit_fix_t fix;
  } cll_dec_result_t;

  // CRC-64/WE, register bit 63 is the x^63 coefficient
  localparam logic [63:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693;
  localparam logic [63:0] CRC_INIT = '1;
  localparam logic [63:0] CRC_XOROUT = '1;
  localparam int unsigned CRC_W = 64;
  localparam int unsigned CRC_IN_BITS = CRC_W + BEAT_BITS;

  function automatic logic [63:0] crc_mulx(logic [63:0] r);
    return r[63] ? ((r << 1) ^ CRC_POLY) : (r << 1);
  endfunction

  // Division by x exists because the polynomial has a constant term
  function automatic logic [63:0] crc_divx(logic [63:0] r);
    return r[0] ? (((r ^ CRC_POLY) >> 1) | {1'b1, 63'b0}) : (r >> 1);
  endfunction

  // r(x) * x^n mod P(x), n may be negative
  function automatic logic [63:0] crc_shift(logic [63:0] r, int n);
    logic [63:0] value;
    value = r;
    if (n >= 0) begin
      for (int i = 0; i < n; i++) begin
        value = crc_mulx(value);
      end
    end else begin
      for (int i = 0; i < -n; i++) begin
        value = crc_divx(value);
      end
    end
    return value;
  endfunction

  // One beat of the parallel CRC. Input bits 63:0 are the register, bits
  // 64+8j+7:64+8j are beat byte j. Every beat is processed whole and the tail of
  // the last beat is zero, so all weights carry x^-tail_bits and the register
  // ends on the value for the covered bytes alone.
  typedef logic [CRC_W-1:0][CRC_IN_BITS-1:0] crc_matrix_t;

  // Row k walks the weights upwards from the last stream bit. Bits are
  // collected 64 at a time because elaboration slows down with every write
  // into a wide vector.
  function automatic logic [CRC_IN_BITS-1:0] crc_row(int unsigned tail_bits, logic [5:0] k);
    logic [CRC_IN_BITS-1:0] row;
    logic [63:0] chunk;
    logic [63:0] weight;
    int unsigned data_bit;
    weight = crc_shift(64'(1), int'(CRC_W) - int'(tail_bits));
    for (int position = int'(BEAT_BITS) - 1; position >= 0; position--) begin
      data_bit = 8 * (unsigned'(position) / 8) + 7 - (unsigned'(position) % 8);
      chunk[data_bit%64] = weight[k];
      if (position % 64 == 0) begin
        row[CRC_W+unsigned'(position)+:64] = chunk;
      end
      weight = weight[63] ? ((weight << 1) ^ CRC_POLY) : (weight << 1);
    end
    weight = crc_shift(weight, int'(tail_bits) - int'(CRC_W));
    for (int m = 0; m < int'(CRC_W); m++) begin
      row[m] = weight[k];
      weight = crc_mulx(weight);
    end
    return row;
  endfunction

  function automatic crc_matrix_t crc_matrix(int unsigned tail_bits);
    crc_matrix_t rows;
    for (int k = 0; k < int'(CRC_W); k++) begin
      rows[k] = crc_row(tail_bits, 6'(k));
    end
    return rows;
  endfunction

  // Generator covers bytes 0..231, checker bytes 0..239
  localparam int unsigned CRC_GEN_TAIL = FLIT_BITS - 8 * CRC_BYTE;
  localparam int unsigned CRC_CHK_TAIL = FLIT_BITS - 8 * PARITY_BYTE;
  localparam crc_matrix_t CRC_GEN_MATRIX = crc_matrix(CRC_GEN_TAIL);
  localparam crc_matrix_t CRC_CHK_MATRIX = crc_matrix(CRC_CHK_TAIL);

  // Register contribution of the initial value after the first beat
  function automatic logic [63:0] crc_first_state(int unsigned tail_bits);
    return crc_shift(CRC_INIT, int'(BEAT_BITS) - int'(tail_bits));
  endfunction

  // Register after bytes 0..239 of an intact flit, x^64 * xorout mod P
  localparam logic [63:0] CRC_RESIDUE = crc_shift(CRC_XOROUT, 64);

  // Byte mask of the last beat, ones below the first uncovered flit byte
  function automatic logic [BEAT_BITS-1:0] last_beat_mask(int unsigned cover_bytes);
    logic [BEAT_BITS-1:0] mask;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      mask[8*j+:8] = ((BEATS_PER_FLIT - 1) * BEAT_BYTES + unsigned'(j) < cover_bytes) ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction


  // Late link control fill. The transmit pipeline computes CRC and parity with
  // the feedback fields of the LCW at zero and the FEC encoder reading the CRC
  // bytes as zero. Both codes are linear, so the fill stage adds the parity of
  // the CRC bytes and the CRC and parity of the feedback fields afterwards.
  localparam int unsigned RS_PARITY_BITS = 8 * RS_PARITY * RS_CODEWORDS;

  typedef logic [CRC_W-1:0][LCW_BITS-1:0] lcw_crc_matrix_t;
  typedef logic [RS_PARITY_BITS-1:0][LCW_BITS-1:0] lcw_parity_matrix_t;
  typedef logic [RS_PARITY_BITS-1:0][CRC_W-1:0] crc_parity_matrix_t;

  // Parity bytes 240..255 (byte 240 at bits 7:0) that a value at one message
  // byte adds, symbol j of codeword c weighing x^(63-j) mod g(x)
  function automatic logic [RS_PARITY_BITS-1:0] rs_parity_of_byte(int unsigned flit_byte,
                                                                  gf_t value);
    logic [RS_PARITY-1:0][7:0] generator;
    logic [RS_PARITY-1:0][7:0] weight;
    logic [RS_PARITY_BITS-1:0] parity;
    int unsigned codeword;
    int unsigned symbol;
    generator = rs_generator();
    codeword = flit_byte % RS_CODEWORDS;
    symbol = flit_byte / RS_CODEWORDS;
    weight = '0;
    weight[0] = 8'h01;
    for (int i = 0; i < int'(RS_SYMBOLS - 1 - symbol); i++) begin
      weight = rs_mulx(weight, generator);
    end
    parity = '0;
    for (int n = 0; n < int'(RS_PARITY); n++) begin
      parity[8*(RS_CODEWORDS*unsigned'(n)+codeword)+:8] =
          gf_mul_serial(value, weight[RS_PARITY-1-n]);
    end
    return parity;
  endfunction

  // CRC register change for LCW bit i, which is the last covered byte stream
  // bit count 8 * (7 - i / 8) + i % 8 from the end of bytes 0..231
  function automatic logic [CRC_W-1:0] lcw_crc_column(int unsigned lcw_bit);
    return crc_shift(64'(1), int'(CRC_W) + 8 * (7 - int'(lcw_bit / 8)) + int'(lcw_bit % 8));
  endfunction

  // Parity change for bit m of the CRC, stored big-endian in bytes 232..239
  function automatic logic [RS_PARITY_BITS-1:0] crc_parity_column(int unsigned crc_bit);
    return rs_parity_of_byte(CRC_BYTE + 7 - crc_bit / 8, gf_t'(1 << (crc_bit % 8)));
  endfunction

  function automatic lcw_crc_matrix_t lcw_crc_matrix();
    lcw_crc_matrix_t rows;
    logic [CRC_W-1:0] column;
    for (int i = 0; i < int'(LCW_BITS); i++) begin
      column = lcw_crc_column(unsigned'(i));
      for (int k = 0; k < int'(CRC_W); k++) begin
        rows[k][i] = column[k];
      end
    end
    return rows;
  endfunction

  function automatic crc_parity_matrix_t crc_parity_matrix();
    crc_parity_matrix_t rows;
    logic [RS_PARITY_BITS-1:0] column;
    for (int m = 0; m < int'(CRC_W); m++) begin
      column = crc_parity_column(unsigned'(m));
      for (int p = 0; p < int'(RS_PARITY_BITS); p++) begin
        rows[p][m] = column[p];
      end
    end
    return rows;
  endfunction

  // Parity change for LCW bit i, directly and through the CRC change it causes
  function automatic lcw_parity_matrix_t lcw_parity_matrix();
    lcw_parity_matrix_t rows;
    logic [CRC_W-1:0][RS_PARITY_BITS-1:0] through_crc;
    logic [RS_PARITY_BITS-1:0] column;
    logic [CRC_W-1:0] crc_change;
    for (int m = 0; m < int'(CRC_W); m++) begin
      through_crc[m] = crc_parity_column(unsigned'(m));
    end
    for (int i = 0; i < int'(LCW_BITS); i++) begin
      column = rs_parity_of_byte(LCW_BYTE + unsigned'(i) / 8, gf_t'(1 << (i % 8)));
      crc_change = lcw_crc_column(unsigned'(i));
      for (int m = 0; m < int'(CRC_W); m++) begin
        if (crc_change[m]) begin
          column ^= through_crc[m];
        end
      end
      for (int p = 0; p < int'(RS_PARITY_BITS); p++) begin
        rows[p][i] = column[p];
      end
    end
    return rows;
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
