module dcb_crc #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned CRC_W = 16,
    parameter logic [CRC_W-1:0] POLY = '1,
    parameter logic [CRC_W-1:0] INIT = '1
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [ CRC_W-1:0] o_crc
);

  typedef logic [DATA_W-1:0] row_t;

  // the serial register without input, one bit shift
  function automatic logic [CRC_W-1:0] shift(input logic [CRC_W-1:0] crc);
    return {crc[CRC_W-2:0], 1'b0} ^ (crc[CRC_W-1] ? POLY : '0);
  endfunction

  // Data bit i enters DATA_W-1-i bits before the end, so its column is the polynomial
  // shifted i times. Each check bit is the parity of the data bits its row selects,
  // because the unrolled serial form is hundreds of gates deep.
  function automatic row_t [CRC_W-1:0] rows();
    row_t [CRC_W-1:0] mask;
    logic [CRC_W-1:0] column;
    for (int k = 0; k < CRC_W; k++) mask[k] = '0;
    column = POLY;
    for (int i = 0; i < DATA_W; i++) begin
      for (int k = 0; k < CRC_W; k++) mask[k][i] = column[k];
      column = shift(column);
    end
    return mask;
  endfunction

  function automatic logic [CRC_W-1:0] offset();
    logic [CRC_W-1:0] crc;
    crc = INIT;
    for (int i = 0; i < DATA_W; i++) crc = shift(crc);
    return crc;
  endfunction

  localparam row_t [CRC_W-1:0] ROWS = rows();
  localparam logic [CRC_W-1:0] OFFSET = offset();

  always_comb begin
    for (int k = 0; k < CRC_W; k++) o_crc[k] = OFFSET[k] ^ (^(i_data & ROWS[k]));
  end

endmodule
