package tb_crc_pkg;

  // remainder over a whole frame with a good fcs
  localparam logic [31:0] CrcResidue = 32'hdebb20e3;

  // reference crc-32, bit by bit
  function automatic logic [31:0] crc32(input byte unsigned bytes[$], input int count);
    logic [31:0] crc;
    crc = 32'hffffffff;
    for (int i = 0; i < count; i++) begin
      for (int b = 0; b < 8; b++) begin
        if (crc[0] ^ bytes[i][b]) crc = (crc >> 1) ^ 32'hedb88320;
        else crc = crc >> 1;
      end
    end
    return crc;
  endfunction

endpackage
