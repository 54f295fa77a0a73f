package klt_pkg;

  // configuration
  typedef struct packed {
    int unsigned NumPorts;
    int unsigned NumRules;
    int unsigned NumProfiles;
    int unsigned NumTypeMap;
    int unsigned NumChannels;
    int unsigned RingDepth;
    int unsigned OrderSets;
    int unsigned OrderWays;
    int unsigned NumSessions;
    int unsigned NumStreams;
    int unsigned NumBins;
    int unsigned NumPct;
    int unsigned EventFifoDepth;
    int unsigned PayloadBufDepth;
    int unsigned HistQueueDepth;
    int unsigned MergerSkewCycles;
    int unsigned FePipeDepth;
    int unsigned ScrubPeriod;
    int unsigned RecordFifoDepth;
    int unsigned AlarmFifoDepth;
    int unsigned AxiMaxOutstanding;
    int unsigned AxiMaxBurst;
    int unsigned MinBoundaryCycles;
    int unsigned CarryBytes;
    int unsigned DealBufBytes;
  } klt_cfg_t;

  localparam klt_cfg_t KltCfgFull = '{
      NumPorts: 8,
      NumRules: 64,
      NumProfiles: 8,
      NumTypeMap: 8,
      NumChannels: 4,
      RingDepth: 16384,
      OrderSets: 4096,
      OrderWays: 4,
      NumSessions: 64,
      NumStreams: 64,
      NumBins: 1024,
      NumPct: 3,
      EventFifoDepth: 256,
      PayloadBufDepth: 512,
      HistQueueDepth: 64,
      MergerSkewCycles: 1024,
      FePipeDepth: 48,
      ScrubPeriod: 256,
      RecordFifoDepth: 64,
      AlarmFifoDepth: 16,
      AxiMaxOutstanding: 16,
      AxiMaxBurst: 16,
      MinBoundaryCycles: 262144,
      CarryBytes: 32,
      DealBufBytes: 4096
  };

  // layout size: the storage-heavy units shrink, every format stays the same
  localparam klt_cfg_t KltCfgReduced = '{
      NumPorts: 8,
      NumRules: 16,
      NumProfiles: 4,
      NumTypeMap: 8,
      NumChannels: 4,
      RingDepth: 256,
      OrderSets: 64,
      OrderWays: 4,
      NumSessions: 64,
      NumStreams: 4,
      NumBins: 1024,
      NumPct: 3,
      EventFifoDepth: 64,
      PayloadBufDepth: 512,
      HistQueueDepth: 64,
      MergerSkewCycles: 1024,
      FePipeDepth: 48,
      ScrubPeriod: 256,
      RecordFifoDepth: 64,
      AlarmFifoDepth: 16,
      AxiMaxOutstanding: 16,
      AxiMaxBurst: 16,
      MinBoundaryCycles: 262144,
      CarryBytes: 32,
      DealBufBytes: 2048
  };

  // ram wrapper read latency: the tiled macros add a registered read mux
  localparam int unsigned RamFlopMaxBits = 4096;

  function automatic int unsigned klt_ram_latency(int unsigned depth, int unsigned width);
    return (depth * width > RamFlopMaxBits) ? 2 : 1;
  endfunction

  // shipped builds: full size, and the reduced size used for layout
`ifdef KLT_REDUCED
  localparam klt_cfg_t KltCfgDefault = KltCfgReduced;
`else
  localparam klt_cfg_t KltCfgDefault = KltCfgFull;
`endif

  // fixed format widths
  localparam int unsigned MaxPorts = 8;
  localparam int unsigned PortW = 3;
  localparam int unsigned MaxRules = 64;
  localparam int unsigned RuleW = 6;
  localparam int unsigned ProfileW = 3;
  localparam int unsigned ChannelW = 2;
  localparam int unsigned MaxChannels = 4;
  localparam int unsigned SessionW = 6;
  localparam int unsigned StreamW = 6;
  localparam int unsigned MaxStreams = 64;
  localparam int unsigned BinW = 10;
  localparam int unsigned NumBinsFmt = 1024;
  localparam int unsigned BinUnderflow = 0;
  localparam int unsigned BinOverflow = 961;
  localparam int unsigned SubBinsLog2 = 5;
  localparam int unsigned Octaves = 30;
  localparam int unsigned BinsPerWord = 8;
  localparam int unsigned WordsPerStream = 128;
  localparam int unsigned WordIdxW = 7;
  localparam int unsigned CountW = 32;
  localparam int unsigned NumPctFmt = 3;
  localparam int unsigned PctIdxW = 2;
  localparam int unsigned GenW = 8;
  localparam int unsigned StepCntW = 8;
  localparam int unsigned IntervalW = 32;
  localparam int unsigned MsgIdxW = 32;

  // times: 64.16 ns, stored 40.16, tap time 32-bit columns of 1.28 ns
  localparam int unsigned TimeFracW = 16;
  localparam int unsigned TimeW = 80;
  localparam int unsigned StoredTimeW = 56;
  localparam int unsigned KeyW = 32;
  localparam int unsigned AgeStampW = 22;
  localparam int unsigned AgeStampLsb = 10;
  // The scrub judges an entry against the tap time less this many stamp units, because an event
  // can reach the tables up to that long after its key and is aged by its key.
  localparam int unsigned ScrubMargin = 32;
  localparam int unsigned IncrW = 40;
  localparam int unsigned LatW = 57;
  localparam int unsigned Log2W = 23;
  localparam int unsigned Log2FracW = 18;
  localparam int unsigned QFracW = 24;
  localparam int unsigned RankW = CountW + QFracW;
  localparam int unsigned ValueW = 46;

  typedef logic [TimeW-1:0] klt_time_t;
  typedef logic [StoredTimeW-1:0] klt_stime_t;
  typedef logic [KeyW-1:0] klt_key_t;
  typedef logic [AgeStampW-1:0] klt_age_t;

  // An age of base - stamp, read as signed, is over a limit of at most 2^21 - 1 when both the age
  // and the age less the limit less one are positive. The second difference is taken from a
  // carry-save sum, so that the two carry chains run side by side.
  function automatic logic klt_age_over(klt_age_t base, klt_age_t stamp, klt_age_t limit);
    klt_age_t age;
    klt_age_t save_sum;
    klt_age_t save_carry;
    logic [AgeStampW:0] excess;
    age = base - stamp;
    save_sum = base ^ ~stamp ^ ~limit;
    save_carry = ((base & ~stamp) | (base & ~limit) | (~stamp & ~limit)) << 1;
    excess = {save_sum, 1'b1} + {save_carry, 1'b1};
    return !age[AgeStampW-1] && !excess[AgeStampW];
  endfunction

  // key a is before key b when a - b, modulo 2^KeyW, is negative
  function automatic logic klt_key_before(klt_key_t a, klt_key_t b);
    klt_key_t difference;
    difference = a - b;
    return difference[KeyW-1];
  endfunction

  typedef logic signed [LatW-1:0] klt_lat_t;
  typedef logic [Log2W-1:0] klt_log2_t;
  typedef logic [BinW-1:0] klt_bin_t;
  typedef logic [RankW-1:0] klt_rank_t;
  typedef logic [ValueW-1:0] klt_value_t;

  // xgmii control characters
  localparam logic [7:0] XgmiiIdle = 8'h07;
  localparam logic [7:0] XgmiiStart = 8'hfb;
  localparam logic [7:0] XgmiiTerm = 8'hfd;
  localparam logic [7:0] XgmiiError = 8'hfe;
  localparam logic [7:0] XgmiiSeq = 8'h9c;

  // inline pass-through: transmit latency, the local fault word of both modes, and the words
  // after which an open frame no longer blocks a switch
  localparam int unsigned InlineDelay = 2;
  localparam logic [63:0] LocalFaultData = 64'h0707_0707_0100_009c;
  localparam logic [7:0] LocalFaultCtrl = 8'hf1;
  localparam int unsigned InlineOpenLimit = 2048;

  // settings word of the inline host port, held without reset until acknowledged
  typedef struct packed {
    logic load;
    logic clear_reset;
    logic mode_100g;
    logic [MaxPorts-1:0] enable;
  } klt_inline_set_t;

  // link domain state, seen by the register block through synchronizers
  typedef struct packed {
    logic ready;
    logic reset_seen;
    logic mode_100g;
    logic [MaxPorts-1:0] enable;
    logic [MaxPorts-1:0] forwarding;
  } klt_inline_status_t;

  // per transmit port, an /S/ sent in column 0 and in column 1 of this cycle's word
  typedef logic [MaxPorts-1:0][1:0] klt_inline_sent_t;

  // port front end to parser
  typedef struct packed {
    logic sof;
    logic eof;
    logic [3:0] nbytes;
    logic [63:0] data;
    klt_time_t ts;
  } klt_fword_t;

  // upper_offset is the time from lanes 0 to 3 of a word to lanes 4 to 7, valid with sof
  typedef struct packed {
    klt_time_t ts;
    klt_key_t key;
    logic [StepCntW-1:0] step_cnt;
    logic [PortW-1:0] port;
    logic [31:0] upper_offset;
  } klt_fstart_t;

  typedef struct packed {
    logic good;
    logic crc_err;
    logic runt;
    logic oversize;
    logic err_char;
    logic truncated;
    logic [13:0] length;
  } klt_fverdict_t;

  // 100G port groups: four lanes of 8 bytes per cycle
  localparam int unsigned PortGroups = 2;
  localparam int unsigned GroupLanes = 4;

  // wide front end to dealer, block i from lane i of the 32-byte word
  typedef struct packed {
    logic [GroupLanes-1:0] valid;
    klt_fword_t [GroupLanes-1:0] block;
  } klt_fwide_t;

  // dealer to parser: while hold is set the parser's watermark stays at or before key
  typedef struct packed {
    logic hold;
    klt_key_t key;
  } klt_deal_wm_t;

  // flow rules and profiles
  typedef enum logic [1:0] {
    RoleNone  = 2'd0,
    RoleFeed  = 2'd1,
    RoleOrder = 2'd2
  } klt_role_e;

  typedef struct packed {
    logic [4:0] offset;
    logic [3:0] width;
    logic big_endian;
  } klt_field_t;

  typedef enum logic [2:0] {
    KindNone    = 3'd0,
    KindUpdate  = 3'd1,
    KindOrder   = 3'd2,
    KindAck     = 3'd3,
    KindFill    = 3'd4,
    KindSeqOnly = 3'd5,
    KindToken   = 3'd7
  } klt_kind_e;

  typedef struct packed {
    logic valid;
    logic [15:0] value;
    klt_kind_e kind;
  } klt_type_map_t;

  typedef struct packed {
    logic [10:0] first_offset;
    klt_field_t len_field;
    klt_field_t type_field;
    klt_field_t chan_field;
    klt_field_t seq_field;
    klt_field_t oid_field;
    logic signed [7:0] len_adjust;
    logic [7:0] min_len;
    logic seq_per_packet;
    logic [10:0] pkt_seq_offset;
    logic [3:0] pkt_seq_width;
    logic pkt_seq_big_endian;
    klt_type_map_t [7:0] type_map;
  } klt_profile_t;

  typedef struct packed {
    klt_role_e role;
    logic [ProfileW-1:0] profile;
    logic [ChannelW-1:0] channel;
    logic channel_from_field;
    logic line_b;
    logic [SessionW-1:0] session;
    logic inbound;
    logic stream_a_en;
    logic [StreamW-1:0] stream_a;
    logic stream_b_en;
    logic [StreamW-1:0] stream_b;
    logic stream_c_en;
    logic [StreamW-1:0] stream_c;
  } klt_action_t;

  typedef struct packed {
    logic valid;
    logic [MaxPorts-1:0] port_mask;
    logic vlan_en;
    logic [11:0] vlan_id;
    logic [31:0] src_ip;
    logic [5:0] src_plen;
    logic [31:0] dst_ip;
    logic [5:0] dst_plen;
    logic [7:0] proto;
    logic sport_en;
    logic [15:0] sport;
    logic dport_en;
    logic [15:0] dport;
    klt_action_t action;
  } klt_rule_t;

  // flow table lookup
  typedef struct packed {
    logic [PortW-1:0] port;
    klt_key_t key;
    logic vlan_valid;
    logic [11:0] vlan_id;
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [7:0] proto;
    logic [15:0] sport;
    logic [15:0] dport;
  } klt_lookup_req_t;

  typedef struct packed {
    logic valid;
    logic [31:0] expected;
    logic carry_valid;
    logic [5:0] carry_len;
    logic [15:0] carry_remaining;
    logic [255:0] carry_bytes;
  } klt_tcp_state_t;

  typedef struct packed {
    logic [PortW-1:0] port;
    logic hit;
    logic [RuleW-1:0] rule;
    logic [GenW-1:0] gen;
    klt_action_t action;
    klt_profile_t profile;
    klt_tcp_state_t tcp;
  } klt_lookup_rsp_t;

  typedef struct packed {
    logic [RuleW-1:0] rule;
    logic [GenW-1:0]  gen;
    klt_tcp_state_t   state;
  } klt_tcp_wb_t;

  // message event, parser to merger
  typedef struct packed {
    klt_kind_e kind;
    logic [PortW-1:0] port;
    logic [RuleW-1:0] rule;
    logic line_b;
    logic [ChannelW-1:0] channel;
    logic [SessionW-1:0] session;
    logic [63:0] seq;
    logic [63:0] order_id;
    klt_key_t key;
    klt_time_t ts;
    logic [StepCntW-1:0] step_cnt;
    logic stream_a_en;
    logic [StreamW-1:0] stream_a;
    logic stream_b_en;
    logic [StreamW-1:0] stream_b;
    logic stream_c_en;
    logic [StreamW-1:0] stream_c;
  } klt_event_t;

  // boundary token from the time base
  typedef struct packed {
    klt_key_t key;
    klt_time_t time_at;
    logic [IntervalW-1:0] interval;
    logic apply;
  } klt_token_t;

  // merged stream, merger to feed store
  typedef struct packed {
    logic token;
    logic apply;
    logic late;
    logic [IntervalW-1:0] interval;
    logic [MsgIdxW-1:0] msg_idx;
    klt_event_t event_data;
  } klt_merged_t;

  // outcomes
  typedef enum logic [3:0] {
    OutNone       = 4'd0,
    OutStored     = 4'd1,
    OutMeasured   = 4'd2,
    OutNegative   = 4'd3,
    OutExpired    = 4'd4,
    OutMissing    = 4'd5,
    OutStale      = 4'd6,
    OutUnmatched  = 4'd7,
    OutDuplicate  = 4'd8,
    OutSubsequent = 4'd9,
    OutLateFill   = 4'd10,
    OutDropped    = 4'd11
  } klt_outcome_e;

  typedef enum logic [1:0] {
    InsNone      = 2'd0,
    InsInserted  = 2'd1,
    InsDuplicate = 2'd2,
    InsOverflow  = 2'd3
  } klt_insert_e;

  // feed store to order table
  typedef struct packed {
    klt_merged_t merged;
    klt_outcome_e outcome;
    logic meas_valid;
    klt_lat_t latency;
    klt_stime_t cited_ts;
    logic cited_hit;
  } klt_feed_out_t;

  // measurement, order table to binner
  typedef struct packed {
    logic token;
    logic apply;
    logic [IntervalW-1:0] interval;
    logic bin_en;
    logic [StreamW-1:0] stream;
    klt_lat_t latency;
    logic neg_en;
    logic [StreamW-1:0] neg_stream;
    klt_key_t key;
    klt_time_t ts;
    logic [MsgIdxW-1:0] msg_idx;
  } klt_meas_t;

  // binned update, binner to histogram engine
  typedef struct packed {
    logic token;
    logic apply;
    logic [IntervalW-1:0] interval;
    logic bin_en;
    logic [StreamW-1:0] stream;
    klt_bin_t bin;
    klt_log2_t log2;
    klt_lat_t latency;
    logic neg_en;
    logic [StreamW-1:0] neg_stream;
    klt_key_t key;
    klt_time_t ts;
    logic [MsgIdxW-1:0] msg_idx;
  } klt_binned_t;

  // histogram engine to tracker, in the order of the pipeline
  typedef enum logic [1:0] {
    HupdUpdate = 2'd0,
    HupdProbe  = 2'd1,
    HupdSwap   = 2'd2
  } klt_hupd_kind_e;

  typedef struct packed {
    klt_hupd_kind_e kind;
    logic apply;
    logic [IntervalW-1:0] interval;
    logic [StreamW-1:0] stream;
    klt_bin_t bin;
    logic [CountW-1:0] count;
    logic [WordIdxW-1:0] word;
    logic [PctIdxW-1:0] probe_tag;
    logic [BinsPerWord-1:0][CountW-1:0] word_counts;
    klt_key_t key;
    klt_time_t ts;
    logic [MsgIdxW-1:0] msg_idx;
  } klt_hupd_t;

  typedef struct packed {
    logic [StreamW-1:0]  stream;
    logic [WordIdxW-1:0] word;
    logic [PctIdxW-1:0]  tag;
  } klt_probe_t;

  // per-stream statistics
  typedef struct packed {
    logic [CountW-1:0] count;
    logic [CountW-1:0] neg_count;
    klt_stime_t min_lat;
    klt_stime_t max_lat;
    logic [95:0] sum_lat;
    logic [63:0] sum_log2;
  } klt_stats_t;

  // exact scan result of one stream, histogram engine to conversion unit
  typedef struct packed {
    klt_bin_t bin;
    klt_rank_t rank;
    logic [CountW-1:0] below;
    logic [CountW-1:0] bin_count;
    klt_bin_t marker;
    logic miss;
  } klt_pct_res_t;

  typedef struct packed {
    logic [IntervalW-1:0] interval;
    logic [StreamW-1:0] stream;
    klt_stats_t stats;
    klt_pct_res_t [NumPctFmt-1:0] pct;
  } klt_scan_res_t;

  typedef struct packed {
    logic underflow;
    logic overflow;
    logic empty;
    klt_value_t value;
  } klt_conv_val_t;

  typedef struct packed {
    klt_scan_res_t scan;
    klt_conv_val_t gmean;
    klt_conv_val_t [NumPctFmt-1:0] pct_value;
  } klt_conv_res_t;

  // results window reads carry a tag so a late answer can be told apart
  localparam int unsigned ResTagW = 4;

  // host conversion of a live marker, tracker to conversion unit
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [PctIdxW-1:0] pct;
    logic empty;
    klt_bin_t bin;
    klt_rank_t rank;
    logic [CountW-1:0] below;
    logic [CountW-1:0] bin_count;
  } klt_conv_req_t;

  // snapshot beats, histogram engine to export, in ring order
  typedef enum logic [1:0] {
    SnapHeader  = 2'd0,
    SnapBins    = 2'd1,
    SnapTrailer = 2'd2,
    SnapEnd     = 2'd3
  } klt_snap_kind_e;

  typedef struct packed {
    klt_snap_kind_e kind;
    logic last;
    logic [StreamW-1:0] stream;
    logic [WordIdxW-1:0] word;
    logic [255:0] data;
  } klt_snap_beat_t;

  typedef struct packed {
    logic [IntervalW-1:0] interval;
    klt_time_t start_time;
    klt_time_t end_time;
  } klt_snap_hdr_t;

  // export records, 256 bits in host memory
  typedef struct packed {
    logic [63:0] ident;
    logic [15:0] cited_seq;
    logic signed [47:0] latency;
    logic [63:0] ts;
    logic [3:0] step_cnt;
    klt_insert_e ins;
    klt_bin_t bin;
    logic [15:0] interval;
    logic meas_valid;
    logic [StreamW-1:0] stream;
    logic [ChannelW-1:0] channel;
    logic [SessionW-1:0] session;
    logic [RuleW-1:0] rule;
    logic line_b;
    logic [PortW-1:0] port;
    klt_outcome_e outcome;
    klt_kind_e kind;
  } klt_record_t;

  typedef struct packed {
    logic [63:0] ident;
    klt_time_t ts;
    klt_key_t key;
    logic [MsgIdxW-1:0] msg_idx;
    logic [CountW-1:0] count;
    klt_bin_t marker;
    klt_bin_t threshold;
    logic [IntervalW-1:0] interval;
    logic [PctIdxW-1:0] pct;
    logic [StreamW-1:0] stream;
  } klt_alarm_t;

  // register-side configuration
  typedef struct packed {
    logic enable;
    logic [13:0] max_len;
    logic signed [31:0] corr_ps;
  } klt_port_cfg_t;

  typedef struct packed {
    logic [IncrW-1:0] incr;
    logic [33:0] interval_len;
    logic step_arm;
    logic signed [TimeW-1:0] step_offset;
    klt_time_t step_at;
    logic slew_arm;
    logic signed [31:0] slew_offset;
    logic [31:0] slew_cycles;
    klt_time_t slew_at;
  } klt_tb_cfg_t;

  typedef struct packed {
    klt_time_t now;
    klt_key_t tap;
    logic [31:0] half_incr;
    logic [StepCntW-1:0] step_cnt;
    logic boundary;
    klt_token_t token;
  } klt_tb_out_t;

  typedef struct packed {
    klt_time_t pps_time;
    logic [31:0] pps_count;
    logic step_pending;
    logic slew_pending;
    logic slew_active;
    logic [IntervalW-1:0] interval;
    logic [31:0] boundaries_skipped;
    logic [31:0] incr_clamped;
  } klt_tb_status_t;

  typedef struct packed {
    logic [AgeStampW-1:0] feed_age_limit;
    logic [AgeStampW-1:0] order_age_limit;
    logic [31:0] order_salt;
  } klt_table_cfg_t;

  typedef struct packed {
    logic [BinW-1:0] threshold;
    logic [BinW-1:0] hysteresis;
    logic [CountW-1:0] min_count;
    logic enable;
  } klt_thresh_t;

  typedef struct packed {
    logic [NumPctFmt-1:0][QFracW-1:0] q;
    logic [MaxStreams-1:0][NumPctFmt-1:0] alarm_en;
  } klt_pct_cfg_t;

  // host access to configuration held by its owning unit (flow table, tracker)
  typedef struct packed {
    logic space;
    logic [5:0] entry;
    logic [4:0] word;
  } klt_cfg_addr_t;

  typedef struct packed {
    klt_cfg_addr_t addr;
    logic [31:0] data;
    logic [3:0] strb;
  } klt_cfg_wr_t;

  // one stream's percentiles of a finished interval, tracker to histogram engine
  typedef struct packed {
    logic [NumPctFmt-1:0][QFracW-1:0] q;
    logic [NumPctFmt-1:0][BinW-1:0]   marker;
  } klt_pct_snap_t;

  typedef struct packed {
    logic [63:0] base;
    logic [4:0] size_log2;
    logic enable;
    logic [31:0] consumer;
  } klt_ring_cfg_t;

  typedef struct packed {
    klt_ring_cfg_t [2:0] ring;
    logic [7:0] kind_en;
    logic [15:0] outcome_en;
    logic [31:0] snap_timeout;
  } klt_export_cfg_t;

  typedef struct packed {
    logic [31:0] producer;
    logic stopped;
    logic [1:0] error_resp;
  } klt_ring_status_t;

  // counter increments, one bit per event unless a width is given
  typedef struct packed {
    logic frame;
    logic [13:0] bytes;
    logic crc_err;
    logic runt;
    logic oversize;
    logic err_char;
    logic truncated;
    logic link_fault;
    logic discard;
  } klt_fe_cnt_t;

  typedef struct packed {
    logic non_ip;
    logic ip_bad_cksum;
    logic ip_fragment;
    logic non_udp_tcp;
    logic no_rule;
    logic messages;
    logic framing_err;
    logic unmapped;
    // an event drop and a whole-frame drop can meet in one cycle
    logic [1:0] fifo_drop;
    logic rollback;
    logic tcp_retrans;
    logic tcp_gap;
    logic tcp_carry_drop;
    logic tcp_resync_fail;
    logic tcp_stale_wb;
  } klt_parser_cnt_t;

  typedef struct packed {
    logic [GroupLanes-1:0] dealt;
    logic drop;
  } klt_deal_cnt_t;

  typedef struct packed {
    logic late;
    logic skew_excluded;
  } klt_merger_cnt_t;

  typedef struct packed {
    logic stored;
    logic ab_measured;
    logic a_wins;
    logic b_wins;
    logic duplicate;
    logic stale;
    logic gap;
    logic [15:0] missing;
    logic late_fill;
    logic t2t_measured;
    logic t2t_expired;
    logic t2t_missing;
    logic scrubbed;
  } klt_feed_cnt_t;

  typedef struct packed {
    logic inserted;
    logic dup_order;
    logic overflow;
    logic ack_measured;
    logic fill_measured;
    logic dup_ack;
    logic subsequent_fill;
    logic unmatched;
    logic expired;
    logic negative;
    logic scrubbed;
  } klt_order_cnt_t;

  typedef struct packed {
    logic drop;
    logic [StreamW-1:0] drop_stream;
    logic probes;
    logic snap_truncated;
    logic [1:0] marker_miss;
  } klt_hist_cnt_t;

  typedef struct packed {
    logic alarm;
    logic [1:0] alarm_drop;
  } klt_tracker_cnt_t;

  typedef struct packed {
    logic [2:0] ring_drop;
    logic [2:0] ring_write;
  } klt_export_cnt_t;

  // counter write-subtract from the host
  typedef struct packed {
    logic valid;
    logic [11:0] index;
    logic [31:0] value;
  } klt_cnt_wr_t;

  // axi4-lite slave, 32-bit data
  typedef struct packed {
    logic [31:0] addr;
    logic [2:0]  prot;
  } klt_axil_ax_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  strb;
  } klt_axil_w_t;

  typedef struct packed {
    klt_axil_ax_t aw;
    logic aw_valid;
    klt_axil_w_t w;
    logic w_valid;
    logic b_ready;
    klt_axil_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } klt_axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [31:0] r_data;
    logic [1:0] r_resp;
    logic r_valid;
  } klt_axil_rsp_t;

  // axi4 master, 256-bit data, write channels used
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned AxiDataW = 256;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } klt_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiDataW/8-1:0] strb;
    logic last;
  } klt_axi_w_t;

  typedef struct packed {
    klt_axi_ax_t aw;
    logic aw_valid;
    klt_axi_w_t w;
    logic w_valid;
    logic b_ready;
    klt_axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } klt_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [AxiIdW-1:0] b_id;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [AxiIdW-1:0] r_id;
    logic [AxiDataW-1:0] r_data;
    logic [1:0] r_resp;
    logic r_last;
    logic r_valid;
  } klt_axi_rsp_t;

endpackage
