module klt_parser_hdr
  import klt_pkg::*;
  import klt_parser_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       word_valid_i,
    input  klt_fword_t word_i,
    output logic       hdr_valid_o,
    output klt_hdr_t   hdr_o
);

  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [15:0] EtherVlan = 16'h8100;
  localparam logic [15:0] EtherQinQ = 16'h88a8;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [7:0] ProtoUdp = 8'd17;

  typedef enum int unsigned {
    FieldTotalLen,
    FieldFrag,
    FieldProto,
    FieldSrc,
    FieldDst,
    FieldSport,
    FieldDport,
    FieldSeq,
    FieldDoff,
    NumFields
  } field_e;

  // word holding a field's last byte, and its first byte in the window of that word and the one before
  typedef struct packed {
    logic [FrameWordW-1:0] word;
    logic [3:0] first;
  } field_pos_t;

  function automatic field_pos_t field_pos(int unsigned offset, int unsigned width);
    field_pos_t pos;
    pos.word  = FrameWordW'((offset + width - 1) / 8);
    pos.first = 4'(offset + 8 - 8 * ((offset + width - 1) / 8));
    return pos;
  endfunction

  typedef struct packed {
    logic [15:0] total_len;
    logic [15:0] frag;
    logic proto_seen;
    logic [7:0] proto;
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [15:0] sport;
    logic [15:0] dport;
    logic [31:0] tcp_seq;
    logic [15:0] tcp_doff_flags;
  } hdr_acc_t;

  typedef struct packed {
    logic truncated;
    logic l2_done;
    logic ipv4;
    logic [3:0] version;
    logic [3:0] ihl;
    logic [4:0] l3_off;
    logic vlan_valid;
    logic [11:0] vlan_id;
    logic [20:0] csum;
    logic [20:0] lanes;
    hdr_acc_t acc;
  } hdr_snap_t;

  function automatic logic [15:0] be16(logic [63:0] data, int unsigned lane);
    return {data[16*lane+:8], data[16*lane+8+:8]};
  endfunction

  // raw stage: ethernet and vlan tags from words 1 and 2
  logic [FrameWordW-1:0] raw_idx_q;
  logic [FrameWordW-1:0] raw_idx;
  logic [63:0] word1_q;
  logic l2_done_q;
  logic ipv4_q;
  logic [3:0] version_q;
  logic [3:0] ihl_q;
  logic [4:0] l3_off_q;
  logic [7:0] ip_end_q;
  field_pos_t [NumFields-1:0] pos_q;
  field_pos_t [NumFields-1:0] pos_d;
  logic [FrameWordW-1:0] need_tcp_q;
  logic [FrameWordW-1:0] need_udp_q;
  logic [FrameWordW-1:0] need_ip_q;
  logic vlan_valid_q;
  logic [11:0] vlan_id_q;

  logic [15:0] etype0;
  logic [15:0] etype1;
  logic [15:0] etype2;
  logic tagged0;
  logic tagged1;
  logic [15:0] etype_final;
  logic [4:0] l3_off;
  logic [7:0] ver_ihl;
  logic [127:0] l2_window;

  assign raw_idx = word_i.sof ? '0 : raw_idx_q;
  assign l2_window = {word_i.data, word1_q};
  assign etype0 = be16(word1_q, 2);
  assign etype1 = be16(word_i.data, 0);
  assign etype2 = be16(word_i.data, 2);
  assign tagged0 = (etype0 == EtherVlan) || (etype0 == EtherQinQ);
  assign tagged1 = (etype1 == EtherVlan) || (etype1 == EtherQinQ);

  always_comb begin
    if (!tagged0) begin
      etype_final = etype0;
      l3_off = 5'd14;
    end else if (!tagged1) begin
      etype_final = etype1;
      l3_off = 5'd18;
    end else begin
      etype_final = etype2;
      l3_off = 5'd22;
    end
    ver_ihl = l2_window[8*(l3_off-8)+:8];
  end

  // field positions from the raw offsets, so the delayed stage only compares and selects
  always_comb begin
    int unsigned l3;
    int unsigned l4;
    l3 = 32'(l3_off);
    l4 = l3 + 4 * 32'(ver_ihl[3:0]);
    pos_d[FieldTotalLen] = field_pos(l3 + 2, 2);
    pos_d[FieldFrag] = field_pos(l3 + 6, 2);
    pos_d[FieldProto] = field_pos(l3 + 9, 1);
    pos_d[FieldSrc] = field_pos(l3 + 12, 4);
    pos_d[FieldDst] = field_pos(l3 + 16, 4);
    pos_d[FieldSport] = field_pos(l4, 2);
    pos_d[FieldDport] = field_pos(l4 + 2, 2);
    pos_d[FieldSeq] = field_pos(l4 + 4, 4);
    pos_d[FieldDoff] = field_pos(l4 + 12, 2);
  end

  // Checksum lanes of the word are chosen here, from the header bounds as they stand once the
  // word is taken, so the delayed stage only adds. Word 1 is folded in with word 2.
  logic [3:0] sum_mask_d;
  logic [3:0] fold_mask_d;

  always_comb begin
    int unsigned at;
    int unsigned l3;
    int unsigned ip_end;
    logic sum_on;
    if (raw_idx == FrameWordW'(2)) begin
      l3 = 32'(l3_off);
      ip_end = 32'(l3_off) + 4 * 32'(ver_ihl[3:0]);
      sum_on = etype_final == EtherIpv4;
    end else begin
      l3 = 32'(l3_off_q);
      ip_end = 32'(ip_end_q);
      sum_on = l2_done_q && ipv4_q && (raw_idx > FrameWordW'(2));
    end
    for (int unsigned j = 0; j < 4; j++) begin
      at = 8 * 32'(raw_idx) + 2 * j;
      sum_mask_d[j] = sum_on && (at >= l3) && (at < ip_end);
      at = 8 + 2 * j;
      fold_mask_d[j] = sum_on && (raw_idx == FrameWordW'(2)) && (at >= l3) && (at < ip_end);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_idx_q <= '0;
      word1_q <= '0;
      l2_done_q <= 1'b0;
      ipv4_q <= 1'b0;
      version_q <= '0;
      ihl_q <= '0;
      l3_off_q <= '0;
      ip_end_q <= '0;
      pos_q <= '0;
      need_tcp_q <= '0;
      need_udp_q <= '0;
      need_ip_q <= '0;
      vlan_valid_q <= 1'b0;
      vlan_id_q <= '0;
    end else if (word_valid_i) begin
      if (raw_idx != '1) raw_idx_q <= raw_idx + 1'b1;
      if (word_i.sof) l2_done_q <= 1'b0;
      if (raw_idx == FrameWordW'(1)) word1_q <= word_i.data;
      if (raw_idx == FrameWordW'(2)) begin
        l2_done_q <= 1'b1;
        ipv4_q <= (etype_final == EtherIpv4);
        version_q <= ver_ihl[7:4];
        ihl_q <= ver_ihl[3:0];
        l3_off_q <= l3_off;
        ip_end_q <= 8'(l3_off) + {2'b00, ver_ihl[3:0], 2'b00};
        pos_q <= pos_d;
        need_tcp_q <= pos_d[FieldDoff].word;
        need_udp_q <= pos_d[FieldDport].word;
        need_ip_q <= FrameWordW'((32'(l3_off) + 4 * 32'(ver_ihl[3:0]) - 1) / 8);
        vlan_valid_q <= tagged0;
        vlan_id_q <= tagged0 ? {word1_q[51:48], word1_q[63:56]} : '0;
      end
    end
  end

  // delayed stage: ip and l4 fields and the header checksum, one word later
  logic d1_valid_q;
  logic d1_sof_q;
  logic d1_eof_q;
  logic [63:0] d1_data_q;
  logic [63:0] d2_data_q;
  logic [FrameWordW-1:0] d1_idx_q;
  logic [3:0] sum_mask_q;
  logic [3:0] fold_mask_q;
  logic decided_q;
  hdr_acc_t acc_q;
  hdr_acc_t acc_base;
  hdr_acc_t acc_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d1_sof_q <= 1'b0;
      d1_eof_q <= 1'b0;
      d1_data_q <= '0;
      d2_data_q <= '0;
      d1_idx_q <= '0;
      sum_mask_q <= '0;
      fold_mask_q <= '0;
    end else begin
      d1_valid_q <= word_valid_i;
      if (word_valid_i) begin
        d1_sof_q <= word_i.sof;
        d1_eof_q <= word_i.eof;
        d1_data_q <= word_i.data;
        d2_data_q <= d1_data_q;
        d1_idx_q <= raw_idx;
        sum_mask_q <= sum_mask_d;
        fold_mask_q <= fold_mask_d;
      end
    end
  end

  logic [127:0] window;
  logic [FrameWordW-1:0] need_word;
  logic need_known;
  logic decide;
  logic truncated;

  assign window = {d1_data_q, d2_data_q};

  // field whose last byte is in the current word and first byte in the window
  function automatic logic [31:0] field_get(logic [127:0] win, logic [3:0] first,
                                            int unsigned width);
    logic [31:0] value;
    value = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      if (i < width) value = {value[23:0], win[8*((32'(first)+i)%16)+:8]};
    end
    return value;
  endfunction

  // checksum lanes of the current word are summed here and accumulated one cycle later
  logic [20:0] lanes;
  logic [20:0] lanes_q;
  logic [20:0] csum_q;
  logic [20:0] csum_part;

  assign csum_part = d1_sof_q ? '0 : csum_q + lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q <= '0;
      csum_q  <= '0;
    end else begin
      lanes_q <= d1_valid_q ? lanes : '0;
      csum_q  <= (d1_valid_q && d1_sof_q) ? '0 : csum_q + lanes_q;
    end
  end

  always_comb begin
    acc_base = d1_sof_q ? '0 : acc_q;
    acc_d = acc_base;

    // checksum over the ipv4 header
    lanes = '0;
    for (int unsigned j = 0; j < 4; j++) begin
      if (sum_mask_q[j]) lanes = lanes + 21'(be16(d1_data_q, j));
      if (fold_mask_q[j]) lanes = lanes + 21'(be16(d2_data_q, j));
    end

    // ip fields
    if ((d1_idx_q == pos_q[FieldTotalLen].word))
      acc_d.total_len = 16'(field_get(window, pos_q[FieldTotalLen].first, 2));
    if ((d1_idx_q == pos_q[FieldFrag].word))
      acc_d.frag = 16'(field_get(window, pos_q[FieldFrag].first, 2));
    if ((d1_idx_q == pos_q[FieldProto].word)) begin
      acc_d.proto = 8'(field_get(window, pos_q[FieldProto].first, 1));
      acc_d.proto_seen = 1'b1;
    end
    if ((d1_idx_q == pos_q[FieldSrc].word))
      acc_d.src_ip = field_get(window, pos_q[FieldSrc].first, 4);
    if ((d1_idx_q == pos_q[FieldDst].word))
      acc_d.dst_ip = field_get(window, pos_q[FieldDst].first, 4);

    // l4 fields
    if ((d1_idx_q == pos_q[FieldSport].word))
      acc_d.sport = 16'(field_get(window, pos_q[FieldSport].first, 2));
    if ((d1_idx_q == pos_q[FieldDport].word))
      acc_d.dport = 16'(field_get(window, pos_q[FieldDport].first, 2));
    if ((d1_idx_q == pos_q[FieldSeq].word))
      acc_d.tcp_seq = field_get(window, pos_q[FieldSeq].first, 4);
    if ((d1_idx_q == pos_q[FieldDoff].word))
      acc_d.tcp_doff_flags = 16'(field_get(window, pos_q[FieldDoff].first, 2));
  end

  // decide on the word that completes what the frame needs, or at its end
  always_comb begin
    need_known = 1'b1;
    need_word  = '1;
    if (!l2_done_q || (d1_idx_q < FrameWordW'(2))) need_known = 1'b0;
    else if (!ipv4_q || (version_q != 4'd4) || (ihl_q < 4'd5)) need_word = FrameWordW'(2);
    else if (!acc_d.proto_seen) need_known = 1'b0;
    else if (acc_d.proto == ProtoTcp) need_word = need_tcp_q;
    else if (acc_d.proto == ProtoUdp) need_word = need_udp_q;
    else need_word = need_ip_q;
  end

  assign decide = d1_valid_q && !(decided_q && !d1_sof_q) &&
      ((need_known && (d1_idx_q >= need_word)) || d1_eof_q);
  assign truncated = !(need_known && (d1_idx_q >= need_word));

  hdr_snap_t snap_q;
  logic snap_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      decided_q <= 1'b0;
      snap_q <= '0;
      snap_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= decide;
      if (d1_valid_q) begin
        acc_q <= acc_d;
        if (d1_sof_q) decided_q <= 1'b0;
        if (decide) decided_q <= 1'b1;
      end
      // taken every cycle and read only with snap_valid_q
      snap_q.truncated <= truncated;
      snap_q.l2_done <= l2_done_q && (d1_idx_q >= FrameWordW'(2));
      snap_q.ipv4 <= ipv4_q;
      snap_q.version <= version_q;
      snap_q.ihl <= ihl_q;
      snap_q.l3_off <= l3_off_q;
      snap_q.vlan_valid <= vlan_valid_q;
      snap_q.vlan_id <= vlan_id_q;
      snap_q.csum <= csum_part;
      snap_q.lanes <= lanes;
      snap_q.acc <= acc_d;
    end
  end

  // classify
  logic [20:0] csum_total;
  logic csum_ok;
  logic is_tcp;
  logic is_udp;
  logic [7:0] snap_hlen;
  klt_off_t snap_l4;
  klt_off_t l4_hdr_len;
  klt_off_t payload_start;
  klt_off_t payload_end;
  klt_hdr_t hdr_d;

  assign csum_total = snap_q.csum + snap_q.lanes;
  // The folded sum is 0xFFFF exactly when the low half plus the carries is 0xFFFF, which is
  // checked without an adder, to keep the folds off the header decision.
  assign csum_ok = (csum_total[15:5] == '1) && (csum_total[4:0] == ~csum_total[20:16]);
  assign is_tcp = snap_q.acc.proto == ProtoTcp;
  assign is_udp = snap_q.acc.proto == ProtoUdp;
  assign snap_hlen = {2'b00, snap_q.ihl, 2'b00};
  assign snap_l4 = klt_off_t'(snap_q.l3_off) + klt_off_t'(snap_hlen);
  assign l4_hdr_len = is_tcp ? klt_off_t'({snap_q.acc.tcp_doff_flags[15:12], 2'b00}) : klt_off_t'(8);
  assign payload_start = snap_l4 + l4_hdr_len;
  assign payload_end = klt_off_t'(snap_q.l3_off) + klt_off_t'(snap_q.acc.total_len);

  always_comb begin
    hdr_d = '0;
    hdr_d.tcp = is_tcp;
    hdr_d.syn = snap_q.acc.tcp_doff_flags[1];
    hdr_d.tcp_seq = snap_q.acc.tcp_seq;
    hdr_d.payload_start = payload_start;
    hdr_d.payload_end = payload_end;
    hdr_d.need_bytes = payload_start + klt_off_t'(FcsBytes);
    hdr_d.vlan_valid = snap_q.vlan_valid;
    hdr_d.vlan_id = snap_q.vlan_id;
    hdr_d.src_ip = snap_q.acc.src_ip;
    hdr_d.dst_ip = snap_q.acc.dst_ip;
    hdr_d.proto = snap_q.acc.proto;
    hdr_d.sport = snap_q.acc.sport;
    hdr_d.dport = snap_q.acc.dport;
    if (!snap_q.l2_done || !snap_q.ipv4) hdr_d.cls = HdrNonIp;
    else if ((snap_q.version != 4'd4) || (snap_q.ihl < 4'd5) || snap_q.truncated)
      hdr_d.cls = HdrBadIp;
    else if (!csum_ok) hdr_d.cls = HdrBadIp;
    else if (snap_q.acc.frag[13] || (snap_q.acc.frag[12:0] != '0)) hdr_d.cls = HdrFragment;
    else if (!is_tcp && !is_udp) hdr_d.cls = HdrNonL4;
    else if ((is_tcp && (snap_q.acc.tcp_doff_flags[15:12] < 4'd5)) || (payload_start > payload_end))
      hdr_d.cls = HdrBadIp;
    else hdr_d.cls = HdrOk;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_o <= 1'b0;
      hdr_o <= '0;
    end else begin
      hdr_valid_o <= snap_valid_q;
      if (snap_valid_q) hdr_o <= hdr_d;
    end
  end

`ifndef SYNTHESIS
  a_one_decision_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d1_valid_q && d1_eof_q |-> decide || (decided_q && !d1_sof_q));
  a_offsets_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_valid_o && (hdr_o.cls == HdrOk) |-> hdr_o.payload_start <= hdr_o.payload_end);
`endif

endmodule
