package klt_crc_pkg;

  localparam int unsigned CrcDataW = 256;
  localparam logic [31:0] CrcPoly = 32'hedb88320;
  localparam logic [31:0] CrcInit = 32'hffffffff;
  localparam logic [31:0] CrcResidue = 32'hdebb20e3;

  // reflected CRC-32 over the first nbytes of data, least significant byte first
  function automatic logic [31:0] crc32_bytes(logic [31:0] crc, logic [CrcDataW-1:0] data,
                                              int nbytes);
    logic [31:0] value;
    value = crc;
    for (int b = 0; b < nbytes; b++) begin
      value = value ^ 32'(data[8*b+:8]);
      for (int i = 0; i < 8; i++) value = value[0] ? ((value >> 1) ^ CrcPoly) : (value >> 1);
    end
    return value;
  endfunction

endpackage
