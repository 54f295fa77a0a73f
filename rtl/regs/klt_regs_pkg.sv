package klt_regs_pkg;

  import klt_pkg::*;

  localparam int unsigned WordAddrW = 14;
  localparam int unsigned NumCounters = 512;
  localparam int unsigned CntIdxW = 9;
  localparam int unsigned CntColW = 4;
  localparam int unsigned CntCols = 1 << CntColW;
  localparam int unsigned CntRows = NumCounters / CntCols;

  localparam logic [31:0] IdValue = 32'h4b4c_5441;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // word addresses (byte offset / 4)
  localparam logic [WordAddrW-1:0] AddrId = 14'h0000;
  localparam logic [WordAddrW-1:0] AddrVersion = 14'h0001;
  localparam logic [WordAddrW-1:0] AddrCaps = 14'h0002;
  localparam logic [WordAddrW-1:0] AddrCtrl = 14'h0004;
  localparam logic [WordAddrW-1:0] AddrStatus = 14'h0005;
  localparam logic [WordAddrW-1:0] AddrIrqStatus = 14'h0006;
  localparam logic [WordAddrW-1:0] AddrIrqEnable = 14'h0007;
  localparam logic [WordAddrW-1:0] AddrScratch = 14'h0008;

  localparam logic [WordAddrW-1:0] AddrTbIncrLo = 14'h0040;
  localparam logic [WordAddrW-1:0] AddrTbIncrHi = 14'h0041;
  localparam logic [WordAddrW-1:0] AddrTbIntervalLo = 14'h0042;
  localparam logic [WordAddrW-1:0] AddrTbIntervalHi = 14'h0043;
  localparam logic [WordAddrW-1:0] AddrTbStepOffset = 14'h0044;
  localparam logic [WordAddrW-1:0] AddrTbStepAt = 14'h0048;
  localparam logic [WordAddrW-1:0] AddrTbSlewOffset = 14'h004c;
  localparam logic [WordAddrW-1:0] AddrTbSlewCycles = 14'h004d;
  localparam logic [WordAddrW-1:0] AddrTbSlewAt = 14'h004e;
  localparam logic [WordAddrW-1:0] AddrTbArm = 14'h0051;
  localparam logic [WordAddrW-1:0] AddrTbStatus = 14'h0052;
  localparam logic [WordAddrW-1:0] AddrTbTime = 14'h0054;
  localparam logic [WordAddrW-1:0] AddrTbTap = 14'h0057;
  localparam logic [WordAddrW-1:0] AddrTbPpsTime = 14'h0058;
  localparam logic [WordAddrW-1:0] AddrTbPpsCount = 14'h005b;
  localparam logic [WordAddrW-1:0] AddrTbStepCount = 14'h005c;
  localparam logic [WordAddrW-1:0] AddrTbIntervalNum = 14'h005d;
  localparam logic [WordAddrW-1:0] AddrTbSkipped = 14'h005e;
  localparam logic [WordAddrW-1:0] AddrTbIncrClamped = 14'h005f;

  localparam logic [WordAddrW-1:0] AddrFeedAge = 14'h0080;
  localparam logic [WordAddrW-1:0] AddrOrderSalt = 14'h0082;
  localparam logic [WordAddrW-1:0] AddrPctQ = 14'h00c0;

  localparam logic [WordAddrW-1:0] AddrExportKindEn = 14'h1430;
  localparam logic [WordAddrW-1:0] AddrExportOutcomeEn = 14'h1431;
  localparam logic [WordAddrW-1:0] AddrExportSnapTimeout = 14'h1432;

  localparam logic [WordAddrW-1:0] AddrLiveReq = 14'h1800;
  localparam logic [WordAddrW-1:0] AddrLiveStatus = 14'h1801;
  localparam logic [WordAddrW-1:0] AddrLiveCount = 14'h1802;
  localparam logic [WordAddrW-1:0] AddrLiveNegCount = 14'h1803;
  localparam logic [WordAddrW-1:0] AddrLiveMin = 14'h1804;
  localparam logic [WordAddrW-1:0] AddrLiveSumLog2 = 14'h180b;
  localparam logic [WordAddrW-1:0] AddrConvReq = 14'h1810;
  localparam logic [WordAddrW-1:0] AddrConvStatus = 14'h1811;
  localparam logic [WordAddrW-1:0] AddrConvValueLo = 14'h1812;
  localparam logic [WordAddrW-1:0] AddrConvValueHi = 14'h1813;
  localparam logic [WordAddrW-1:0] AddrConvFlags = 14'h1814;
  localparam logic [WordAddrW-1:0] AddrResAddr = 14'h1820;
  localparam logic [WordAddrW-1:0] AddrResData = 14'h1821;

  // region bases
  localparam logic [WordAddrW-1:0] ThreshBase = 14'h0400;
  localparam logic [WordAddrW-1:0] RuleBase = 14'h0800;
  localparam logic [WordAddrW-1:0] ProfileBase = 14'h0c00;
  localparam logic [WordAddrW-1:0] PortBase = 14'h1000;
  localparam logic [WordAddrW-1:0] RingBase = 14'h1400;
  localparam logic [WordAddrW-1:0] AlarmBase = 14'h1c00;
  localparam logic [WordAddrW-1:0] CounterBase = 14'h2000;

  localparam int unsigned RuleWords = 7;

  // reset values
  localparam logic [IncrW-1:0] IncrReset = 40'h02_8f5c_28f6;
  localparam logic [33:0] IntervalReset = 34'd1_000_000;
  localparam logic [13:0] MaxLenReset = 14'd1522;
  localparam logic [AgeStampW-1:0] FeedAgeReset = 22'd1000;
  localparam logic [AgeStampW-1:0] OrderAgeReset = 22'd100000;
  localparam logic [AgeStampW-1:0] AgeLimitMax = 22'h10_0000;
  localparam logic [NumPctFmt-1:0][QFracW-1:0] PctQReset = {24'hffbe77, 24'hfd70a4, 24'h800000};
  localparam logic [31:0] SnapTimeoutReset = 32'd4096;

  // irq status bits
  localparam int unsigned IrqAlarm = 0;
  localparam int unsigned IrqRingError = 1;
  localparam int unsigned IrqApplyDone = 4;
  localparam int unsigned IrqPps = 5;
  localparam int unsigned IrqLiveDone = 6;
  localparam int unsigned IrqConvDone = 7;
  localparam int unsigned IrqW = 8;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge_word(logic [31:0] old_word, logic [31:0] data,
                                             logic [31:0] mask);
    return (old_word & ~mask) | (data & mask);
  endfunction

  // flow rule words
  function automatic logic [31:0] rule_word(klt_rule_t rule, logic [2:0] word);
    logic [31:0] data;
    data = '0;
    unique case (word)
      3'd0: begin
        data[0] = rule.valid;
        data[1] = rule.vlan_en;
        data[2] = rule.sport_en;
        data[3] = rule.dport_en;
        data[15:8] = rule.port_mask;
        data[23:16] = rule.proto;
      end
      3'd1: begin
        data[11:0]  = rule.vlan_id;
        data[21:16] = rule.src_plen;
        data[29:24] = rule.dst_plen;
      end
      3'd2: data = rule.src_ip;
      3'd3: data = rule.dst_ip;
      3'd4: data = {rule.dport, rule.sport};
      3'd5: begin
        data[1:0] = rule.action.role;
        data[6:4] = rule.action.profile;
        data[9:8] = rule.action.channel;
        data[12] = rule.action.channel_from_field;
        data[13] = rule.action.line_b;
        data[14] = rule.action.inbound;
        data[21:16] = rule.action.session;
      end
      3'd6: begin
        data[5:0] = rule.action.stream_a;
        data[7] = rule.action.stream_a_en;
        data[13:8] = rule.action.stream_b;
        data[15] = rule.action.stream_b_en;
        data[21:16] = rule.action.stream_c;
        data[23] = rule.action.stream_c_en;
      end
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic klt_rule_t rule_write(klt_rule_t rule, logic [2:0] word, logic [31:0] data);
    klt_rule_t next;
    next = rule;
    unique case (word)
      3'd0: begin
        next.valid = data[0];
        next.vlan_en = data[1];
        next.sport_en = data[2];
        next.dport_en = data[3];
        next.port_mask = data[15:8];
        next.proto = data[23:16];
      end
      3'd1: begin
        next.vlan_id  = data[11:0];
        next.src_plen = data[21:16];
        next.dst_plen = data[29:24];
      end
      3'd2: next.src_ip = data;
      3'd3: next.dst_ip = data;
      3'd4: begin
        next.sport = data[15:0];
        next.dport = data[31:16];
      end
      3'd5: begin
        next.action.role = klt_role_e'(data[1:0]);
        next.action.profile = data[6:4];
        next.action.channel = data[9:8];
        next.action.channel_from_field = data[12];
        next.action.line_b = data[13];
        next.action.inbound = data[14];
        next.action.session = data[21:16];
      end
      3'd6: begin
        next.action.stream_a = data[5:0];
        next.action.stream_a_en = data[7];
        next.action.stream_b = data[13:8];
        next.action.stream_b_en = data[15];
        next.action.stream_c = data[21:16];
        next.action.stream_c_en = data[23];
      end
      default: ;
    endcase
    return next;
  endfunction

  // extractor profile words
  function automatic logic [15:0] field_bits(klt_field_t field);
    return {3'b000, field.big_endian, field.width, 3'b000, field.offset};
  endfunction

  function automatic klt_field_t field_from_bits(logic [15:0] bits);
    klt_field_t field;
    field.offset = bits[4:0];
    field.width = bits[11:8];
    field.big_endian = bits[12];
    return field;
  endfunction

  function automatic logic profile_word_mapped(logic [4:0] word);
    return (word <= 5'd4) || (word >= 5'd8 && word <= 5'd15);
  endfunction

  function automatic logic [31:0] profile_word(klt_profile_t profile, logic [4:0] word);
    logic [31:0] data;
    data = '0;
    if (word >= 5'd8 && word <= 5'd15) begin
      data[15:0] = profile.type_map[word[2:0]].value;
      data[18:16] = profile.type_map[word[2:0]].kind;
      data[31] = profile.type_map[word[2:0]].valid;
    end else begin
      unique case (word)
        5'd0: begin
          data[10:0] = profile.first_offset;
          data[16] = profile.seq_per_packet;
          data[17] = profile.pkt_seq_big_endian;
          data[23:20] = profile.pkt_seq_width;
        end
        5'd1: begin
          data[10:0]  = profile.pkt_seq_offset;
          data[23:16] = profile.len_adjust;
          data[31:24] = profile.min_len;
        end
        5'd2: data = {field_bits(profile.type_field), field_bits(profile.len_field)};
        5'd3: data = {field_bits(profile.seq_field), field_bits(profile.chan_field)};
        5'd4: data = {16'h0000, field_bits(profile.oid_field)};
        default: data = '0;
      endcase
    end
    return data;
  endfunction

  function automatic klt_profile_t profile_write(klt_profile_t profile, logic [4:0] word,
                                                 logic [31:0] data);
    klt_profile_t next;
    next = profile;
    if (word >= 5'd8 && word <= 5'd15) begin
      next.type_map[word[2:0]].value = data[15:0];
      next.type_map[word[2:0]].kind  = klt_kind_e'(data[18:16]);
      next.type_map[word[2:0]].valid = data[31];
    end else begin
      unique case (word)
        5'd0: begin
          next.first_offset = data[10:0];
          next.seq_per_packet = data[16];
          next.pkt_seq_big_endian = data[17];
          next.pkt_seq_width = data[23:20];
        end
        5'd1: begin
          next.pkt_seq_offset = data[10:0];
          next.len_adjust = data[23:16];
          next.min_len = data[31:24];
        end
        5'd2: begin
          next.len_field  = field_from_bits(data[15:0]);
          next.type_field = field_from_bits(data[31:16]);
        end
        5'd3: begin
          next.chan_field = field_from_bits(data[15:0]);
          next.seq_field  = field_from_bits(data[31:16]);
        end
        5'd4: next.oid_field = field_from_bits(data[15:0]);
        default: ;
      endcase
    end
    return next;
  endfunction

  // threshold words
  function automatic logic [31:0] thresh_word(klt_thresh_t thresh, logic word);
    logic [31:0] data;
    data = '0;
    if (word) begin
      data = thresh.min_count;
    end else begin
      data[9:0] = thresh.threshold;
      data[25:16] = thresh.hysteresis;
      data[31] = thresh.enable;
    end
    return data;
  endfunction

  function automatic klt_thresh_t thresh_write(klt_thresh_t thresh, logic word, logic [31:0] data);
    klt_thresh_t next;
    next = thresh;
    if (word) begin
      next.min_count = data;
    end else begin
      next.threshold = data[9:0];
      next.hysteresis = data[25:16];
      next.enable = data[31];
    end
    return next;
  endfunction

endpackage
