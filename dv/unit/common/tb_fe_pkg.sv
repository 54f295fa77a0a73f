package tb_fe_pkg;

  // remainder over a whole frame with a good fcs
  localparam logic [31:0] CrcResidue = 32'hdebb20e3;

  // standard check value over the text "123456789"
  localparam logic [31:0] CrcCheckValue = 32'hcbf43926;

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

  // reference against its check value, so that a wrong reference cannot
  // agree with itself on both sides of a test
  function automatic bit crc32_known_answer();
    byte unsigned text[$];
    for (int digit = 1; digit <= 9; digit++) text.push_back(8'h30 + 8'(digit));
    return ~crc32(text, text.size()) == CrcCheckValue;
  endfunction

  // round(ps * 65.536) in exact integer arithmetic
  function automatic logic signed [63:0] corr_value(input logic signed [31:0] ps);
    longint num;
    num = longint'(ps) * 64'sd65536;
    if (num >= 0) return (num + 500) / 1000;
    else return -((-num + 500) / 1000);
  endfunction

endpackage
