// Check code of a training word: CRC-32 as zlib computes it over bytes 0 to 27

`include "cll_assert.svh"

module cll_ltssm_ts_crc
  import cll_pkg::*;
(
    input  logic [TS_CHECK_BYTES*8-1:0] data_i,
    output logic [                31:0] crc_o
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  function automatic logic [31:0] crc32(logic [TS_CHECK_BYTES*8-1:0] data);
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

  assign crc_o = crc32(data_i);

  // ASCII "123456789" followed by 19 zero bytes
  `CLL_ASSERT_INIT(check_value_a, crc32((TS_CHECK_BYTES * 8)'(72'h39_3837_3635_3433_3231)
                   ) == 32'h6FDE_5A4A)

endmodule
