// Check code of a training word: CRC-32 as zlib computes it over bytes 0 to 27

`include "cll_assert.svh"

module cll_ltssm_ts_crc
  import cll_pkg::*;
(
    input  logic [TS_CHECK_BYTES*8-1:0] data_i,
    output logic [                31:0] crc_o
);

  localparam int unsigned DATA_W = TS_CHECK_BYTES * 8;
  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  typedef logic [DATA_W-1:0] data_t;
  typedef data_t [31:0] masks_t;

  function automatic logic [31:0] crc32(data_t data);
    logic [31:0] crc;
    crc = '1;
    for (int b = 0; b < TS_CHECK_BYTES; b++) begin
      crc ^= {24'h0, data[8*b+:8]};
      for (int i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ POLY_REFLECTED) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Input bits that feed each check bit, from the code of every one-hot word
  function automatic masks_t crc32_masks();
    masks_t masks;
    logic [31:0] column;
    masks = '0;
    for (int j = 0; j < DATA_W; j++) begin
      column = crc32(data_t'(1) << j) ^ crc32('0);
      for (int k = 0; k < 32; k++) begin
        masks[k][j] = column[k];
      end
    end
    return masks;
  endfunction

  localparam logic [31:0] CRC_OF_ZERO = crc32('0);
  localparam masks_t MASKS = crc32_masks();

  // The code is affine in the data, so each check bit is one balanced XOR
  // tree. The bitwise loop above, used as logic, gives a chain 224 steps deep.
  for (genvar k = 0; k < 32; k++) begin : g_bit
    assign crc_o[k] = CRC_OF_ZERO[k] ^ (^(data_i & MASKS[k]));
  end

  // ASCII "123456789" followed by 19 zero bytes
  `CLL_ASSERT_INIT(check_value_a, crc32(DATA_W'(72'h39_3837_3635_3433_3231)) == 32'h6FDE_5A4A)

endmodule
