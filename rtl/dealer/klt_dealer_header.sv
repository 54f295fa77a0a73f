module klt_dealer_header
  import klt_pkg::*;
#(
    localparam int unsigned HeaderWords = 11
) (
    input  logic [HeaderWords-1:0][63:0] word_data_i,
    input  logic [HeaderWords-1:0]       word_valid_i,
    input  logic [HeaderWords-1:0]       word_eof_i,
    input  logic [HeaderWords-1:0][ 3:0] word_nbytes_i,
    output logic                         tcp_o,
    output logic [            1:0]       hash_o
);

  localparam int unsigned HeaderBytes = 8 * HeaderWords;
  // IPv4 header starts without, with one and with two vlan tags, and the TCP port offsets for
  // every IHL, which end by byte 85
  localparam int unsigned Starts = 3;
  localparam int unsigned PortPlaces = 13;

  logic [HeaderBytes-1:0][7:0] header;

  always_comb begin
    for (int k = 0; k < HeaderBytes; k++) header[k] = word_data_i[k/8][8*(k%8)+:8];
  end

  function automatic logic is_vlan(logic [7:0] high, logic [7:0] low);
    return {high, low} == 16'h8100 || {high, low} == 16'h88a8;
  endfunction

  function automatic logic [1:0] fold(logic [31:0] value);
    logic [1:0] folded;
    folded = '0;
    for (int j = 0; j < 16; j++) folded ^= value[2*j+:2];
    return folded;
  endfunction

  // Every candidate is decoded side by side from fixed byte positions, and the vlan tags and the
  // IHL only select among them, because the hash is linear in its bytes.
  logic [Starts-1:0] at_start;
  logic [Starts-1:0] ip_ok;
  logic [Starts-1:0][3:0] ihl;
  logic [Starts-1:0][1:0] address_hash;
  logic [PortPlaces-1:0] ports_delivered;
  logic [PortPlaces-1:0][1:0] port_hash;
  logic [PortPlaces-1:0] ports_at;

  assign at_start[0] = !is_vlan(header[12], header[13]);
  assign at_start[1] = !at_start[0] && !is_vlan(header[16], header[17]);
  assign at_start[2] = !at_start[0] && !at_start[1];

  for (genvar start = 0; start < Starts; start++) begin : g_start
    localparam int unsigned E = 14 + 4 * start;
    logic fragment;
    logic [31:0] source;
    logic [31:0] destination;

    assign fragment = header[E+6][5] || header[E+6][4:0] != '0 || header[E+7] != '0;
    assign ip_ok[start] = {header[E-2], header[E-1]} == 16'h0800 && header[E][7:4] == 4'd4 &&
        !fragment && header[E+9] == 8'd6;
    assign ihl[start] = header[E][3:0];
    assign source = {header[E+12], header[E+13], header[E+14], header[E+15]};
    assign destination = {header[E+16], header[E+17], header[E+18], header[E+19]};
    assign address_hash[start] = fold(source ^ destination);
  end

  // ports at byte 34 + 4p, delivered when every byte up to the last port byte is
  for (genvar place = 0; place < PortPlaces; place++) begin : g_ports
    localparam int unsigned T = 34 + 4 * place;
    localparam int unsigned LastWord = (T + 3) / 8;
    localparam int unsigned LastByte = (T + 3) % 8;
    logic earlier_whole;

    always_comb begin
      earlier_whole = 1'b1;
      for (int j = 0; j < LastWord; j++) begin
        if (!word_valid_i[j] || word_eof_i[j]) earlier_whole = 1'b0;
      end
    end

    assign ports_delivered[place] = earlier_whole && word_valid_i[LastWord] &&
        (!word_eof_i[LastWord] || word_nbytes_i[LastWord] > 4'(LastByte));
    assign port_hash[place] = fold({16'h0, {header[T], header[T+1]} ^ {header[T+2], header[T+3]}});

    // T = 14 + 4 x start + 4 x IHL
    always_comb begin
      ports_at[place] = 1'b0;
      for (int start = 0; start <= place && start < Starts; start++) begin
        if (5 + place - start <= 15 && at_start[start] && ihl[start] == 4'(5 + place - start)) begin
          ports_at[place] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    tcp_o  = 1'b0;
    hash_o = '0;
    for (int start = 0; start < Starts; start++) begin
      if (at_start[start] && ip_ok[start]) tcp_o = 1'b1;
      if (at_start[start]) hash_o ^= address_hash[start];
    end
    tcp_o = tcp_o && (ports_at & ports_delivered) != '0;
    for (int place = 0; place < PortPlaces; place++) begin
      if (ports_at[place]) hash_o ^= port_hash[place];
    end
  end

`ifndef SYNTHESIS
  if (GroupLanes != 4) begin : g_lanes_check
    $error("the hash names one of four parsers, so GroupLanes must be 4, not %0d", GroupLanes);
  end
`endif

endmodule
