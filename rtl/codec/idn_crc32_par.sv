// idn_crc32_par: CRC-32 register update over DATA_BITS bits in one step (combinational).
// Polynomial 0x04C11DB7, not reflected: bytes in order, each byte bit 7 first. The data
// word is little-endian (byte k in bits [8k+7:8k], byte 0 first). crc_i is the running CRC
// register (0xFFFFFFFF before the first byte); the final XOR with 0xFFFFFFFF is left to the
// user. The update is one constant XOR matrix over {data, crc} built at elaboration.
// Latency: zero (no registers). Handshakes: none.
module idn_crc32_par #(
    parameter int unsigned DATA_BITS = 64
) (
    // Update
    input  logic [DATA_BITS-1:0] data_i,
    input  logic [         31:0] crc_i,
    output logic [         31:0] crc_o
);

  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned IN_W = DATA_BITS + CRC_BITS;
  localparam logic [CRC_BITS-1:0] POLY = 32'h04C1_1DB7;

  if (DATA_BITS == 0 || (DATA_BITS % 8) != 0) begin : gen_width_check
    $error("idn_crc32_par: DATA_BITS must be a positive multiple of 8");
  end

  // Row r of the update: mask over {crc_i, data_i} (crc_i in the upper CRC_BITS columns).
  function automatic logic [IN_W-1:0] crc_row(input int unsigned r);
    logic [CRC_BITS-1:0][IN_W-1:0] reg_mask;
    logic [    IN_W-1:0]           feedback;
    for (int unsigned j = 0; j < CRC_BITS; j++) begin
      reg_mask[j] = IN_W'(1) << (DATA_BITS + j);
    end
    for (int unsigned byte_idx = 0; byte_idx < DATA_BITS / 8; byte_idx++) begin
      for (int unsigned bit_idx = 0; bit_idx < 8; bit_idx++) begin
        feedback = reg_mask[CRC_BITS-1] ^ (IN_W'(1) << (8 * byte_idx + 7 - bit_idx));
        for (int unsigned j = CRC_BITS - 1; j > 0; j--) begin
          reg_mask[j] = reg_mask[j-1] ^ (POLY[j] ? feedback : '0);
        end
        reg_mask[0] = feedback;
      end
    end
    return reg_mask[r];
  endfunction

  logic [IN_W-1:0] vec;

  assign vec = {crc_i, data_i};

  for (genvar r = 0; r < CRC_BITS; r++) begin : gen_row
    localparam logic [IN_W-1:0] ROW = crc_row(r);
    assign crc_o[r] = ^(vec & ROW);
  end

endmodule
