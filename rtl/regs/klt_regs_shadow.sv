module klt_regs_shadow
  import klt_pkg::*;
  import klt_regs_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           wr_valid_i,
    input  logic           [ WordAddrW-1:0]                wr_addr_i,
    input  logic           [          31:0]                wr_data_i,
    input  logic           [          31:0]                wr_mask_i,
    output logic                                           wr_hit_o,
    input  logic           [ WordAddrW-1:0]                rd_addr_i,
    output logic                                           rd_hit_o,
    output logic           [          31:0]                rd_data_o,
    input  logic                                           apply_i,
    output klt_rule_t      [  MaxRules-1:0]                rules_o,
    output klt_profile_t   [           7:0]                profiles_o,
    output klt_table_cfg_t                                 table_cfg_o,
    output klt_pct_cfg_t                                   pct_cfg_o,
    output klt_thresh_t    [MaxStreams-1:0][NumPctFmt-1:0] thresh_o
);

  localparam int unsigned NumRules = Cfg.NumRules;
  localparam int unsigned NumProfiles = Cfg.NumProfiles;
  localparam int unsigned NumStreams = Cfg.NumStreams;

  typedef enum logic [2:0] {
    RegionNone,
    RegionTable,
    RegionPct,
    RegionThresh,
    RegionRule,
    RegionProfile
  } region_e;

  typedef struct packed {
    region_e region;
    logic [RuleW-1:0] rule;
    logic [2:0] rule_word;
    logic [ProfileW-1:0] profile;
    logic [4:0] profile_word;
    logic [StreamW-1:0] stream;
    logic [1:0] pct;
    logic thresh_word;
    logic [1:0] item;
  } decode_t;

  function automatic decode_t decode(logic [WordAddrW-1:0] addr);
    decode_t result;
    result = '0;
    result.region = RegionNone;
    result.rule = addr[8:3];
    result.rule_word = addr[2:0];
    result.profile = addr[7:5];
    result.profile_word = addr[4:0];
    result.stream = addr[8:3];
    result.pct = addr[2:1];
    result.thresh_word = addr[0];
    result.item = addr[1:0];
    if (addr >= AddrFeedAge && addr <= AddrOrderSalt) begin
      result.region = RegionTable;
    end else if (addr >= AddrPctQ && addr < AddrPctQ + WordAddrW'(NumPctFmt)) begin
      result.region = RegionPct;
    end else if (addr[13:9] == ThreshBase[13:9]) begin
      if (32'(result.stream) < NumStreams && result.pct != 2'd3) result.region = RegionThresh;
    end else if (addr[13:9] == RuleBase[13:9]) begin
      if (32'(result.rule) < NumRules && 32'(result.rule_word) < RuleWords)
        result.region = RegionRule;
    end else if (addr[13:8] == ProfileBase[13:8]) begin
      if (32'(result.profile) < NumProfiles && profile_word_mapped(result.profile_word)) begin
        result.region = RegionProfile;
      end
    end
    return result;
  endfunction

  klt_rule_t [NumRules-1:0] rule_shadow_q;
  klt_profile_t [NumProfiles-1:0] profile_shadow_q;
  klt_thresh_t [NumStreams-1:0][NumPctFmt-1:0] thresh_shadow_q;
  klt_table_cfg_t table_shadow_q;
  logic [NumPctFmt-1:0][QFracW-1:0] q_shadow_q;

  klt_rule_t [NumRules-1:0] rule_applied_q;
  klt_profile_t [NumProfiles-1:0] profile_applied_q;
  klt_thresh_t [NumStreams-1:0][NumPctFmt-1:0] thresh_applied_q;
  klt_table_cfg_t table_applied_q;
  logic [NumPctFmt-1:0][QFracW-1:0] q_applied_q;

  decode_t wr_dec;
  decode_t rd_dec;
  logic [31:0] table_word;
  logic [31:0] table_merged;

  assign wr_dec   = decode(wr_addr_i);
  assign rd_dec   = decode(rd_addr_i);
  assign wr_hit_o = (wr_dec.region != RegionNone);

  function automatic logic [31:0] table_read(klt_table_cfg_t cfg, logic [1:0] item);
    unique case (item)
      2'd0: return 32'(cfg.feed_age_limit);
      2'd1: return 32'(cfg.order_age_limit);
      default: return cfg.order_salt;
    endcase
  endfunction

  assign table_word   = table_read(table_shadow_q, wr_dec.item);
  assign table_merged = merge_word(table_word, wr_data_i, wr_mask_i);

  // table settings and percentiles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_shadow_q.feed_age_limit <= FeedAgeReset;
      table_shadow_q.order_age_limit <= OrderAgeReset;
      table_shadow_q.order_salt <= '0;
      q_shadow_q <= PctQReset;
    end else if (wr_valid_i) begin
      if (wr_dec.region == RegionTable) begin
        unique case (wr_dec.item)
          2'd0: table_shadow_q.feed_age_limit <= table_merged[AgeStampW-1:0];
          2'd1: table_shadow_q.order_age_limit <= table_merged[AgeStampW-1:0];
          default: table_shadow_q.order_salt <= table_merged;
        endcase
      end
      for (int pct = 0; pct < int'(NumPctFmt); pct++) begin
        if (wr_dec.region == RegionPct && wr_dec.item == 2'(pct)) begin
          q_shadow_q[pct] <= QFracW'(merge_word(32'(q_shadow_q[pct]), wr_data_i, wr_mask_i));
        end
      end
    end
  end

  // flow rules
  for (genvar rule = 0; rule < NumRules; rule++) begin : g_rule
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rule_shadow_q[rule] <= '0;
      end else if (wr_valid_i && wr_dec.region == RegionRule && wr_dec.rule == RuleW'(rule)) begin
        rule_shadow_q[rule] <= rule_write(
            rule_shadow_q[rule],
            wr_dec.rule_word,
            merge_word(
                rule_word(rule_shadow_q[rule], wr_dec.rule_word), wr_data_i, wr_mask_i)
        );
      end
    end
  end

  // extractor profiles
  for (genvar profile = 0; profile < NumProfiles; profile++) begin : g_profile
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        profile_shadow_q[profile] <= '0;
      end else if (wr_valid_i && wr_dec.region == RegionProfile &&
                   wr_dec.profile == ProfileW'(profile)) begin
        profile_shadow_q[profile] <= profile_write(
            profile_shadow_q[profile],
            wr_dec.profile_word,
            merge_word(
                profile_word(profile_shadow_q[profile], wr_dec.profile_word), wr_data_i, wr_mask_i)
        );
      end
    end
  end

  // thresholds
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    for (genvar pct = 0; pct < NumPctFmt; pct++) begin : g_pct
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          thresh_shadow_q[stream][pct] <= '0;
        end else if (wr_valid_i && wr_dec.region == RegionThresh &&
                     wr_dec.stream == StreamW'(stream) && wr_dec.pct == 2'(pct)) begin
          thresh_shadow_q[stream][pct] <= thresh_write(
              thresh_shadow_q[stream][pct],
              wr_dec.thresh_word,
              merge_word(
                  thresh_word(
                      thresh_shadow_q[stream][pct], wr_dec.thresh_word
                  ),
                  wr_data_i,
                  wr_mask_i)
          );
        end
      end
    end
  end

  function automatic logic [AgeStampW-1:0] age_limit_clamp(logic [AgeStampW-1:0] limit);
    return (limit > AgeLimitMax) ? AgeLimitMax : limit;
  endfunction

  // applied copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int rule = 0; rule < int'(NumRules); rule++) rule_applied_q[rule] <= '0;
      for (int profile = 0; profile < int'(NumProfiles); profile++) begin
        profile_applied_q[profile] <= '0;
      end
      for (int stream = 0; stream < int'(NumStreams); stream++) thresh_applied_q[stream] <= '0;
      table_applied_q.feed_age_limit <= FeedAgeReset;
      table_applied_q.order_age_limit <= OrderAgeReset;
      table_applied_q.order_salt <= '0;
      q_applied_q <= PctQReset;
    end else if (apply_i) begin
      rule_applied_q <= rule_shadow_q;
      profile_applied_q <= profile_shadow_q;
      thresh_applied_q <= thresh_shadow_q;
      table_applied_q.feed_age_limit <= age_limit_clamp(table_shadow_q.feed_age_limit);
      table_applied_q.order_age_limit <= age_limit_clamp(table_shadow_q.order_age_limit);
      table_applied_q.order_salt <= table_shadow_q.order_salt;
      q_applied_q <= q_shadow_q;
    end
  end

  always_comb begin
    for (int rule = 0; rule < int'(MaxRules); rule++) rules_o[rule] = '0;
    for (int stream = 0; stream < int'(MaxStreams); stream++) thresh_o[stream] = '0;
    profiles_o = '0;
    pct_cfg_o  = '0;
    for (int rule = 0; rule < int'(NumRules); rule++) rules_o[rule] = rule_applied_q[rule];
    for (int profile = 0; profile < int'(NumProfiles); profile++) begin
      profiles_o[profile] = profile_applied_q[profile];
    end
    for (int stream = 0; stream < int'(NumStreams); stream++) begin
      for (int pct = 0; pct < int'(NumPctFmt); pct++) begin
        thresh_o[stream][pct] = thresh_applied_q[stream][pct];
        pct_cfg_o.alarm_en[stream][pct] = thresh_applied_q[stream][pct].enable;
      end
    end
    pct_cfg_o.q = q_applied_q;
  end

  assign table_cfg_o = table_applied_q;

  // read selection over the mapped entries only
  logic [QFracW-1:0] rd_q_word;
  klt_thresh_t rd_thresh;
  klt_rule_t rd_rule;
  klt_profile_t rd_profile;

  always_comb begin
    rd_q_word = '0;
    rd_thresh = '0;
    rd_rule = '0;
    rd_profile = '0;
    for (int pct = 0; pct < int'(NumPctFmt); pct++) begin
      if (rd_dec.item == 2'(pct)) rd_q_word = q_shadow_q[pct];
    end
    for (int stream = 0; stream < int'(NumStreams); stream++) begin
      for (int pct = 0; pct < int'(NumPctFmt); pct++) begin
        if (rd_dec.stream == StreamW'(stream) && rd_dec.pct == 2'(pct)) begin
          rd_thresh = thresh_shadow_q[stream][pct];
        end
      end
    end
    for (int rule = 0; rule < int'(NumRules); rule++) begin
      if (rd_dec.rule == RuleW'(rule)) rd_rule = rule_shadow_q[rule];
    end
    for (int profile = 0; profile < int'(NumProfiles); profile++) begin
      if (rd_dec.profile == ProfileW'(profile)) rd_profile = profile_shadow_q[profile];
    end
  end

  // read mux, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hit_o  <= 1'b0;
      rd_data_o <= '0;
    end else begin
      rd_hit_o <= (rd_dec.region != RegionNone);
      unique case (rd_dec.region)
        RegionTable: rd_data_o <= table_read(table_shadow_q, rd_dec.item);
        RegionPct: rd_data_o <= 32'(rd_q_word);
        RegionThresh: begin
          rd_data_o <= thresh_word(rd_thresh, rd_dec.thresh_word);
        end
        RegionRule: rd_data_o <= rule_word(rd_rule, rd_dec.rule_word);
        RegionProfile: begin
          rd_data_o <= profile_word(rd_profile, rd_dec.profile_word);
        end
        default: rd_data_o <= '0;
      endcase
    end
  end

endmodule
