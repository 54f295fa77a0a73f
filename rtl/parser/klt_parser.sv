module klt_parser
  import klt_pkg::*;
  import klt_parser_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull,
    parameter int unsigned Port = 0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  klt_tb_out_t            tb_i,
    input  logic                   word_valid_i,
    input  klt_fword_t             word_i,
    input  klt_fstart_t            start_i,
    input  logic                   verdict_valid_i,
    input  klt_fverdict_t          verdict_i,
    input  klt_deal_wm_t           deal_wm_i,
    output logic                   lk_req_valid_o,
    input  logic                   lk_req_ready_i,
    output klt_lookup_req_t        lk_req_o,
    input  logic                   lk_rsp_valid_i,
    input  klt_lookup_rsp_t        lk_rsp_i,
    output logic                   wb_valid_o,
    input  logic                   wb_ready_i,
    output klt_tcp_wb_t            wb_o,
    output logic                   ev_valid_o,
    input  logic                   ev_ready_i,
    output klt_event_t             ev_o,
    output klt_key_t               watermark_o,
    output logic                   busy_o,
    output logic            [15:0] level_o,
    output klt_parser_cnt_t        cnt_o
);

  localparam int unsigned BufDepth = Cfg.PayloadBufDepth;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned DescCountW = $clog2(NumDesc + 1);
  localparam int unsigned TagDepth = 4;
  localparam int unsigned AnswerDepth = 4;
  localparam int unsigned AnswerCountW = $clog2(AnswerDepth + 1);

  typedef logic [DescW-1:0] slot_t;
  typedef logic [BufAddrW:0] buf_ptr_t;

  typedef struct packed {
    logic hit;
    logic [RuleW-1:0] rule;
    logic [GenW-1:0] gen;
    klt_action_t action;
    klt_profile_t profile;
    klt_tcp_state_t tcp;
  } answer_t;

  typedef enum logic [2:0] {
    HeadIdle,
    HeadPlan,
    HeadDecide,
    HeadLaunch,
    HeadRun,
    HeadWait
  } head_state_e;

  // frame descriptors, allocated at start of frame and retired in order
  logic [NumDesc-1:0] desc_valid_q;
  klt_key_t [NumDesc-1:0] desc_key_q;
  logic [NumDesc-1:0][StepCntW-1:0] desc_step_q;
  logic [NumDesc-1:0][PortW-1:0] desc_port_q;
  logic [NumDesc-1:0][31:0] desc_upper_q;
  buf_ptr_t [NumDesc-1:0] desc_base_q;
  klt_widx_t [NumDesc-1:0] desc_words_q;
  logic [NumDesc-1:0] desc_complete_q;
  klt_off_t [NumDesc-1:0] desc_bytes_q;
  logic [NumDesc-1:0] desc_overflow_q;
  logic [NumDesc-1:0] desc_hdr_done_q;
  klt_hdr_t [NumDesc-1:0] desc_hdr_q;
  logic [NumDesc-1:0] desc_req_done_q;
  logic [NumDesc-1:0] desc_requested_q;
  logic [NumDesc-1:0] desc_ans_done_q;
  logic [NumDesc-1:0] desc_answered_q;
  logic [NumDesc-1:0] desc_ans_tcp_q;
  logic [NumDesc-1:0][RuleW-1:0] desc_ans_rule_q;
  logic [NumDesc-1:0][GenW-1:0] desc_ans_gen_q;
  logic [NumDesc-1:0] desc_started_q;
  logic [NumDesc-1:0] desc_verdict_q;
  logic [NumDesc-1:0] desc_good_q;

  slot_t alloc_ptr_q;
  slot_t head_ptr_q;
  slot_t hdr_ptr_q;
  slot_t req_ptr_q;
  slot_t ans_ptr_q;
  slot_t verdict_ptr_q;
  logic [DescCountW-1:0] desc_count_q;

  // input side
  logic in_frame_q;
  logic in_accept_q;
  slot_t in_slot_q;
  buf_ptr_t buf_wr_q;
  buf_ptr_t buf_tail;
  logic sof;
  logic accept_new;
  logic frame_word;
  slot_t word_slot;
  logic buf_full;
  logic buf_write;
  logic overflow_now;
  logic desc_drop;
  logic retire;

  assign sof = word_valid_i && word_i.sof;
  assign accept_new = sof && (desc_count_q != DescCountW'(NumDesc));
  assign desc_drop = sof && !accept_new;
  assign word_slot = sof ? alloc_ptr_q : in_slot_q;
  assign frame_word = word_valid_i && (sof ? accept_new : (in_frame_q && in_accept_q));
  assign buf_tail = desc_valid_q[head_ptr_q] ? desc_base_q[head_ptr_q] : buf_wr_q;
  assign buf_full = desc_valid_q[head_ptr_q] && (buf_wr_q == (desc_base_q[head_ptr_q] ^ buf_ptr_t'(BufDepth)));
  assign buf_write = frame_word && !(desc_overflow_q[word_slot] && !sof) && !buf_full;
  assign overflow_now = frame_word && !(desc_overflow_q[word_slot] && !sof) && buf_full;

  logic ext_busy;
  logic ext_rd_en;
  logic [BufAddrW-1:0] ext_rd_addr;
  klt_buf_word_t ext_rd_data;
  logic ext_ev_valid;
  klt_event_t ext_ev;
  logic ext_done;
  logic ext_finish;
  klt_ext_result_t ext_result;
  logic ext_framing_err;
  logic ext_unmapped;

  klt_buf_word_t buf_wdata;

  assign buf_wdata = '{data: word_i.data, ts: word_i.ts};

  klt_ram_1r1w #(
      .Depth(BufDepth),
      .Width($bits(klt_buf_word_t))
  ) u_payload_buf (
      .clk_i  (clk_i),
      .we_i   (buf_write),
      .waddr_i(buf_wr_q[BufAddrW-1:0]),
      .wdata_i(buf_wdata),
      .re_i   (ext_rd_en),
      .raddr_i(ext_rd_addr),
      .rdata_o(ext_rd_data)
  );

  // header decode, one decision per accepted frame in frame order
  logic hdr_valid;
  klt_hdr_t hdr;

  klt_parser_hdr u_hdr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(frame_word),
      .word_i      (word_i),
      .hdr_valid_o (hdr_valid),
      .hdr_o       (hdr)
  );

  // verdicts of frames that found no descriptor are dropped
  logic tag_valid;
  logic tag_accepted;
  logic tag_room;

  klt_fifo #(
      .Width(1),
      .Depth(TagDepth)
  ) u_verdict_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(sof),
      .push_ready_o(tag_room),
      .push_data_i (accept_new),
      .pop_valid_o (tag_valid),
      .pop_ready_i (verdict_valid_i),
      .pop_data_o  (tag_accepted),
      .count_o     ()
  );

  // lookups, requested and answered in frame order
  logic req_pending;
  logic req_short;
  logic req_room;
  logic req_skip;
  logic req_fire;
  logic ans_skip;
  logic ans_fire;
  answer_t ans_in;
  answer_t ans_head;
  logic ans_head_valid;
  logic ans_pop;
  logic [AnswerCountW-1:0] answers_owed_q;
  logic answer_credit;
  logic ans_room;

  // A frame that ends, FCS excluded, before its payload start has a bad header. Its lookup waits
  // until the frame is known to reach that far, so none is sent for a short frame.
  assign req_pending = desc_valid_q[req_ptr_q] && desc_hdr_done_q[req_ptr_q] && !desc_req_done_q[req_ptr_q];
  assign req_short = desc_complete_q[req_ptr_q] && !desc_overflow_q[req_ptr_q] &&
      (desc_bytes_q[req_ptr_q] < desc_hdr_q[req_ptr_q].need_bytes);
  assign req_room = desc_overflow_q[req_ptr_q] ||
      (desc_complete_q[req_ptr_q] ? !req_short :
       (klt_off_t'({desc_words_q[req_ptr_q], 3'b000}) >= desc_hdr_q[req_ptr_q].need_bytes));
  assign lk_req_valid_o = req_pending && (desc_hdr_q[req_ptr_q].cls == HdrOk) && req_room &&
      answer_credit;
  assign req_skip = req_pending && ((desc_hdr_q[req_ptr_q].cls != HdrOk) || req_short);
  assign req_fire = lk_req_valid_o && lk_req_ready_i;

  always_comb begin
    klt_hdr_t h;
    h = desc_hdr_q[req_ptr_q];
    lk_req_o = '0;
    lk_req_o.port = desc_port_q[req_ptr_q];
    lk_req_o.key = desc_key_q[req_ptr_q];
    lk_req_o.vlan_valid = h.vlan_valid;
    lk_req_o.vlan_id = h.vlan_id;
    lk_req_o.src_ip = h.src_ip;
    lk_req_o.dst_ip = h.dst_ip;
    lk_req_o.proto = h.proto;
    lk_req_o.sport = h.sport;
    lk_req_o.dport = h.dport;
  end

  assign ans_skip = desc_valid_q[ans_ptr_q] && desc_req_done_q[ans_ptr_q] && !desc_ans_done_q[ans_ptr_q] &&
      !desc_requested_q[ans_ptr_q];
  assign ans_fire = lk_rsp_valid_i;
  assign ans_in = '{
          hit: lk_rsp_i.hit,
          rule: lk_rsp_i.rule,
          gen: lk_rsp_i.gen,
          action: lk_rsp_i.action,
          profile: lk_rsp_i.profile,
          tcp: lk_rsp_i.tcp
      };

  // A lookup is sent only while its answer will find room. The head frame keeps its answer
  // until it retires.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answers_owed_q <= '0;
    end else begin
      answers_owed_q <= answers_owed_q + AnswerCountW'(req_fire) - AnswerCountW'(ans_pop);
    end
  end

  assign answer_credit = answers_owed_q != AnswerCountW'(AnswerDepth);

  // the head is a register, since its profile feeds the extractor start directly
  klt_fifo #(
      .Width($bits(answer_t)),
      .Depth(AnswerDepth),
      .RegisteredHead(1'b1)
  ) u_answers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ans_fire),
      .push_ready_o(ans_room),
      .push_data_i (ans_in),
      .pop_valid_o (ans_head_valid),
      .pop_ready_i (ans_pop),
      .pop_data_o  (ans_head),
      .count_o     ()
  );

  // head of the frame queue: plan, extract, commit
  head_state_e head_state_q;
  slot_t head;
  klt_hdr_t head_hdr;
  klt_hdr_t plan_hdr_q;
  klt_widx_t head_words_q;
  logic head_complete_q;
  klt_off_t head_fcs;
  klt_off_t head_fcs_q;
  klt_off_t head_pe_q;
  logic head_fcs_first_q;
  klt_widx_t head_fcs_last_q;
  klt_widx_t head_pe_last_q;
  logic head_extract;
  klt_tcp_state_t state_q;
  klt_tcp_state_t post_q;
  logic extracted_q;
  logic chain_fail_q;
  logic tcp_frame_q;
  logic retrans_q;
  logic gap_q;
  logic carry_drop_q;
  logic ext_start;
  klt_ext_ctx_t ctx_d;
  logic commit_ready;
  logic commit_good;

  logic head_go;
  logic head_start;
  logic fwd_use;
  logic fwd_stale;
  logic fwd_ready;
  klt_tcp_state_t fwd_state_sel;

  assign head = head_ptr_q;
  assign head_hdr = desc_hdr_q[head];
  assign head_extract = desc_requested_q[head] && (head_hdr.cls == HdrOk) && ans_head.hit &&
      (ans_head.action.role != RoleNone) && !desc_overflow_q[head];
  assign head_go = (head_state_q == HeadIdle) && desc_valid_q[head] && desc_ans_done_q[head];
  assign head_start = head_go && head_extract;

  // tcp plan of the head segment
  logic [31:0] plan_expected;
  logic plan_use_carry;
  logic plan_resync;
  logic plan_skip;
  klt_off_t plan_start_pos;
  klt_off_t plan_first_new;
  klt_off_t plan_forced_end;
  logic plan_retrans;
  logic plan_gap;
  logic plan_carry_drop;

  klt_parser_plan u_plan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .plan_i           (head_state_q == HeadPlan),
      .decide_i         (head_state_q == HeadDecide),
      .tcp_i            (plan_hdr_q.tcp),
      .syn_i            (plan_hdr_q.syn),
      .seq_i            (plan_hdr_q.tcp_seq),
      .payload_start_i  (plan_hdr_q.payload_start),
      .payload_end_i    (plan_hdr_q.payload_end),
      .first_offset_i   (ans_head.profile.first_offset),
      .state_valid_i    (state_q.valid),
      .expected_i       (state_q.expected),
      .carry_valid_i    (state_q.carry_valid),
      .carry_len_i      (state_q.carry_len),
      .carry_remaining_i(state_q.carry_remaining),
      .use_carry_o      (plan_use_carry),
      .resync_o         (plan_resync),
      .skip_o           (plan_skip),
      .start_pos_o      (plan_start_pos),
      .first_new_o      (plan_first_new),
      .forced_end_o     (plan_forced_end),
      .retrans_o        (plan_retrans),
      .gap_o            (plan_gap),
      .carry_drop_o     (plan_carry_drop),
      .expected_o       (plan_expected)
  );

  // the wide fields come from the answer and the state, both held until the frame retires
  always_comb begin
    ctx_d = '0;
    ctx_d.payload_start = plan_hdr_q.payload_start;
    ctx_d.payload_end = plan_hdr_q.payload_end;
    ctx_d.profile = ans_head.profile;
    ctx_d.action = ans_head.action;
    ctx_d.rule = ans_head.rule;
    ctx_d.key = desc_key_q[head];
    ctx_d.step_cnt = desc_step_q[head];
    ctx_d.port = desc_port_q[head];
    ctx_d.upper_offset = desc_upper_q[head];
    ctx_d.first_new = plan_first_new;
    ctx_d.start_pos = plan_start_pos;
    ctx_d.first_word = klt_widx_t'(plan_first_new >> 3);
    if (plan_hdr_q.tcp) begin
      ctx_d.tcp = 1'b1;
      ctx_d.resync = plan_resync;
      if (plan_use_carry) begin
        ctx_d.carry_len = state_q.carry_len;
        ctx_d.carry_bytes = state_q.carry_bytes;
        ctx_d.forced = state_q.carry_len == CarryLenW'(CarryMax);
        ctx_d.forced_end = plan_forced_end;
      end
    end
  end

  // extractor

  assign ext_start = (head_state_q == HeadLaunch) && !plan_skip;

  klt_parser_extract #(
      .Cfg(Cfg)
  ) u_extract (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .read_start_i    (head_start),
      .read_base_i     (desc_base_q[head][BufAddrW-1:0]),
      .read_word_i     (klt_widx_t'(head_hdr.payload_start >> 3)),
      .read_stop_i     ((head_state_q == HeadLaunch) && plan_skip),
      .start_i         (ext_start),
      .ctx_i           (ctx_d),
      .frame_words_i   (head_words_q),
      .frame_complete_i(head_complete_q),
      .fcs_first_i     (head_fcs_first_q),
      .fcs_end_i       (head_fcs_q),
      .header_end_i    (head_pe_q),
      .fcs_last_i      (head_fcs_last_q),
      .header_last_i   (head_pe_last_q),
      .busy_o          (ext_busy),
      .rd_en_o         (ext_rd_en),
      .rd_addr_o       (ext_rd_addr),
      .rd_data_i       (ext_rd_data),
      .ev_valid_o      (ext_ev_valid),
      .ev_o            (ext_ev),
      .finish_o        (ext_finish),
      .result_o        (ext_result),
      .done_o          (ext_done),
      .framing_err_o   (ext_framing_err),
      .unmapped_o      (ext_unmapped)
  );

  // The extractor sees the head frame's arrival one cycle late, which only delays it. The payload
  // end is the header's until the frame ends short of it. Both ends and their last words are
  // registered apart, and the extractor compares against each before it picks one.
  assign head_fcs = (desc_bytes_q[head] > klt_off_t'(FcsBytes)) ?
      desc_bytes_q[head] - klt_off_t'(FcsBytes) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_words_q <= '0;
      head_complete_q <= 1'b0;
      head_fcs_q <= '0;
      head_pe_q <= '0;
      head_fcs_first_q <= 1'b0;
      head_fcs_last_q <= '0;
      head_pe_last_q <= '0;
    end else begin
      head_words_q <= desc_words_q[head];
      head_complete_q <= desc_complete_q[head];
      head_fcs_q <= head_fcs;
      head_pe_q <= head_hdr.payload_end;
      head_fcs_first_q <= desc_complete_q[head] && (head_fcs < head_hdr.payload_end);
      head_fcs_last_q <= klt_widx_t'((head_fcs - 1'b1) >> 3);
      head_pe_last_q <= klt_widx_t'((head_hdr.payload_end - 1'b1) >> 3);
    end
  end

  // event fifo with commit and rollback
  logic ev_commit;
  logic ev_rollback;
  logic ev_drop;
  logic ev_transit;
  klt_key_t ev_transit_key;
  klt_key_t commit_key;

  klt_parser_evq #(
      .Depth(Cfg.EventFifoDepth)
  ) u_evq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (ext_ev_valid),
      .wr_data_i    (ext_ev),
      .commit_i     (ev_commit),
      .commit_key_i (commit_key),
      .rollback_i   (ev_rollback),
      .drop_o       (ev_drop),
      .transit_o    (ev_transit),
      .transit_key_o(ev_transit_key),
      .ev_valid_o   (ev_valid_o),
      .ev_ready_i   (ev_ready_i),
      .ev_o         (ev_o)
  );

  // commit decision at the head, applied to the events once the extractor has drained
  logic drained_seen_q;
  logic pend_commit_q;
  logic pend_keep_q;
  klt_key_t pend_key_q;
  logic keep_events;
  logic commit_now;

  logic finishing;
  logic chain_fail_sel;
  klt_tcp_state_t post_d;
  klt_tcp_state_t post_sel;

  // state after the segment, from the extractor result
  always_comb begin
    post_d = '0;
    post_d.valid = 1'b1;
    post_d.expected = plan_expected;
    if (ext_result.framing_err || ext_result.chain_fail) begin
      post_d.carry_valid = 1'b1;
    end else if (ext_result.cut) begin
      post_d.carry_valid = 1'b1;
      post_d.carry_len = ext_result.carry_len;
      post_d.carry_remaining = ext_result.carry_remaining;
      post_d.carry_bytes = ext_result.carry_bytes;
    end
  end

  assign finishing = (head_state_q == HeadRun) && ext_finish;
  assign chain_fail_sel = finishing ? ext_result.chain_fail : chain_fail_q;
  assign post_sel = finishing ? post_d : post_q;
  // A frame that ends before its IPv4 total length may have messages decided against that length,
  // so its events are removed whatever its verdict. A TCP segment's state is then left as it was.
  assign commit_good = desc_good_q[head] && !desc_overflow_q[head] && !head_fcs_first_q;
  assign commit_ready = ((head_state_q == HeadWait) || finishing) && desc_verdict_q[head] &&
      !(commit_good && tcp_frame_q && !fwd_ready);
  assign retire = commit_ready;
  assign keep_events = commit_good && !chain_fail_sel;
  assign commit_now = retire && extracted_q && (ext_done || drained_seen_q);
  assign ev_commit = (commit_now && keep_events) || (pend_commit_q && ext_done && pend_keep_q);
  assign ev_rollback = (commit_now && !keep_events) || (pend_commit_q && ext_done && !pend_keep_q);
  assign ans_pop = retire && desc_requested_q[head];
  assign commit_key = commit_now ? desc_key_q[head] : pend_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_seen_q <= 1'b0;
      pend_commit_q <= 1'b0;
      pend_keep_q <= 1'b0;
      pend_key_q <= '0;
    end else begin
      if (ext_start) drained_seen_q <= 1'b0;
      else if (ext_done && !pend_commit_q) drained_seen_q <= 1'b1;
      if (pend_commit_q && ext_done) pend_commit_q <= 1'b0;
      if (retire && extracted_q && !commit_now) begin
        pend_commit_q <= 1'b1;
        pend_keep_q <= keep_events;
        pend_key_q <= desc_key_q[head];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_state_q <= HeadIdle;
      state_q <= '0;
      plan_hdr_q <= '0;
      post_q <= '0;
      extracted_q <= 1'b0;
      chain_fail_q <= 1'b0;
      tcp_frame_q <= 1'b0;
      retrans_q <= 1'b0;
      gap_q <= 1'b0;
      carry_drop_q <= 1'b0;
    end else begin
      unique case (head_state_q)
        HeadIdle: begin
          if (head_go) begin
            extracted_q <= 1'b0;
            chain_fail_q <= 1'b0;
            tcp_frame_q <= 1'b0;
            retrans_q <= 1'b0;
            gap_q <= 1'b0;
            carry_drop_q <= 1'b0;
            state_q <= fwd_use ? fwd_state_sel : ans_head.tcp;
            plan_hdr_q <= head_hdr;
            head_state_q <= head_extract ? HeadPlan : HeadWait;
          end
        end
        HeadPlan: begin
          head_state_q <= HeadDecide;
        end
        HeadDecide: begin
          head_state_q <= HeadLaunch;
        end
        HeadLaunch: begin
          extracted_q <= ext_start;
          tcp_frame_q <= plan_hdr_q.tcp;
          retrans_q <= plan_retrans;
          gap_q <= plan_gap;
          carry_drop_q <= plan_carry_drop;
          post_q <= state_q;
          head_state_q <= ext_start ? HeadRun : HeadWait;
        end
        HeadRun: begin
          if (ext_finish) begin
            chain_fail_q <= ext_result.chain_fail;
            post_q <= post_d;
            head_state_q <= retire ? HeadIdle : HeadWait;
          end
        end
        HeadWait: begin
          if (retire) head_state_q <= HeadIdle;
        end
        default: head_state_q <= HeadIdle;
      endcase
    end
  end

  // forwarding of committed tcp state ahead of the flow table, and the write-back
  logic [NumDesc-1:0] waiting;
  logic [NumDesc-1:0] req_onehot;

  always_comb begin
    for (int unsigned d = 0; d < NumDesc; d++) begin
      waiting[d] = desc_valid_q[d] && desc_requested_q[d] && !desc_started_q[d];
      req_onehot[d] = req_fire && (slot_t'(d) == req_ptr_q);
    end
  end

  klt_parser_fwd u_fwd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rule_i        (ans_head.rule),
      .gen_i         (ans_head.gen),
      .head_i        (head),
      .head_start_i  (head_start),
      .use_o         (fwd_use),
      .state_o       (fwd_state_sel),
      .stale_o       (fwd_stale),
      .req_i         (req_onehot),
      .waiting_i     (waiting),
      .answered_i    (desc_answered_q),
      .slot_tcp_i    (desc_ans_tcp_q),
      .slot_rule_i   (desc_ans_rule_q),
      .slot_gen_i    (desc_ans_gen_q),
      .ans_valid_i   (ans_fire),
      .ans_slot_i    (ans_ptr_q),
      .ans_tcp_i     (lk_rsp_i.hit && desc_hdr_q[ans_ptr_q].tcp),
      .ans_rule_i    (lk_rsp_i.rule),
      .ans_gen_i     (lk_rsp_i.gen),
      .commit_i      (retire && tcp_frame_q && commit_good),
      .commit_state_i(post_sel),
      .ready_o       (fwd_ready),
      .wb_valid_o    (wb_valid_o),
      .wb_ready_i    (wb_ready_i),
      .wb_o          (wb_o)
  );

  // descriptor bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= '0;
      desc_key_q <= '0;
      desc_step_q <= '0;
      desc_port_q <= '0;
      desc_upper_q <= '0;
      desc_base_q <= '0;
      desc_words_q <= '0;
      desc_complete_q <= '0;
      desc_bytes_q <= '0;
      desc_overflow_q <= '0;
      desc_hdr_done_q <= '0;
      desc_hdr_q <= '0;
      desc_req_done_q <= '0;
      desc_requested_q <= '0;
      desc_ans_done_q <= '0;
      desc_answered_q <= '0;
      desc_ans_tcp_q <= '0;
      desc_ans_rule_q <= '0;
      desc_ans_gen_q <= '0;
      desc_started_q <= '0;
      desc_verdict_q <= '0;
      desc_good_q <= '0;
      alloc_ptr_q <= '0;
      head_ptr_q <= '0;
      hdr_ptr_q <= '0;
      req_ptr_q <= '0;
      ans_ptr_q <= '0;
      verdict_ptr_q <= '0;
      desc_count_q <= '0;
      in_frame_q <= 1'b0;
      in_accept_q <= 1'b0;
      in_slot_q <= '0;
      buf_wr_q <= '0;
    end else begin
      // frame arrival
      if (sof && in_frame_q && in_accept_q) desc_complete_q[in_slot_q] <= 1'b1;
      if (sof) begin
        in_frame_q  <= !word_i.eof;
        in_accept_q <= accept_new;
        in_slot_q   <= alloc_ptr_q;
      end else if (word_valid_i && word_i.eof) begin
        in_frame_q <= 1'b0;
      end
      if (accept_new) begin
        desc_valid_q[alloc_ptr_q] <= 1'b1;
        desc_key_q[alloc_ptr_q] <= start_i.key;
        desc_step_q[alloc_ptr_q] <= start_i.step_cnt;
        desc_port_q[alloc_ptr_q] <= start_i.port;
        desc_upper_q[alloc_ptr_q] <= start_i.upper_offset;
        desc_base_q[alloc_ptr_q] <= buf_wr_q;
        desc_words_q[alloc_ptr_q] <= '0;
        desc_complete_q[alloc_ptr_q] <= 1'b0;
        desc_bytes_q[alloc_ptr_q] <= '0;
        desc_overflow_q[alloc_ptr_q] <= 1'b0;
        desc_hdr_done_q[alloc_ptr_q] <= 1'b0;
        desc_req_done_q[alloc_ptr_q] <= 1'b0;
        desc_requested_q[alloc_ptr_q] <= 1'b0;
        desc_ans_done_q[alloc_ptr_q] <= 1'b0;
        desc_answered_q[alloc_ptr_q] <= 1'b0;
        desc_ans_tcp_q[alloc_ptr_q] <= 1'b0;
        desc_started_q[alloc_ptr_q] <= 1'b0;
        desc_verdict_q[alloc_ptr_q] <= 1'b0;
        desc_good_q[alloc_ptr_q] <= 1'b0;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (buf_write) begin
        buf_wr_q <= buf_wr_q + 1'b1;
        desc_words_q[word_slot] <= (sof ? '0 : desc_words_q[word_slot]) + 1'b1;
      end
      if (overflow_now) desc_overflow_q[word_slot] <= 1'b1;
      if (frame_word && word_i.eof) begin
        desc_complete_q[word_slot] <= 1'b1;
        if ((desc_overflow_q[word_slot] && !sof) || overflow_now)
          desc_bytes_q[word_slot] <= klt_off_t'({sof ? '0 : desc_words_q[word_slot], 3'b000});
        else
          desc_bytes_q[word_slot] <= klt_off_t'({sof ? '0 : desc_words_q[word_slot], 3'b000}) +
              klt_off_t'(word_i.nbytes);
      end

      // header decisions, lookups and answers
      if (hdr_valid) begin
        desc_hdr_done_q[hdr_ptr_q] <= 1'b1;
        desc_hdr_q[hdr_ptr_q] <= hdr;
        hdr_ptr_q <= hdr_ptr_q + 1'b1;
      end
      if (req_fire || req_skip) begin
        desc_req_done_q[req_ptr_q] <= 1'b1;
        desc_requested_q[req_ptr_q] <= req_fire;
        req_ptr_q <= req_ptr_q + 1'b1;
      end
      if (ans_fire || ans_skip) begin
        desc_ans_done_q[ans_ptr_q] <= 1'b1;
        desc_answered_q[ans_ptr_q] <= ans_fire;
        desc_ans_tcp_q[ans_ptr_q] <= ans_fire && lk_rsp_i.hit && desc_hdr_q[ans_ptr_q].tcp;
        desc_ans_rule_q[ans_ptr_q] <= lk_rsp_i.rule;
        desc_ans_gen_q[ans_ptr_q] <= lk_rsp_i.gen;
        ans_ptr_q <= ans_ptr_q + 1'b1;
      end

      // verdicts
      if (verdict_valid_i && tag_valid && tag_accepted) begin
        desc_verdict_q[verdict_ptr_q] <= 1'b1;
        desc_good_q[verdict_ptr_q] <= verdict_i.good;
        verdict_ptr_q <= verdict_ptr_q + 1'b1;
      end

      // head
      if (head_start) desc_started_q[head] <= 1'b1;
      if (retire) begin
        desc_valid_q[head] <= 1'b0;
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      desc_count_q <= desc_count_q + DescCountW'(accept_new) - DescCountW'(retire);
    end
  end

  // Frames still held, from the cycle after their first word until they are committed or rolled
  // back, and a write-back still offered.
  assign busy_o = (desc_count_q != '0) || pend_commit_q || wb_valid_o;

  // payload words held, for the dealer's placement
  buf_ptr_t held;
  logic [15:0] level_q;

  assign held = buf_wr_q - buf_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) level_q <= '0;
    else level_q <= 16'(held);
  end

  assign level_o = level_q;

  // watermark
  logic watermark_valid;

  klt_parser_watermark #(
      .Cfg(Cfg)
  ) u_watermark (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tap_i           (tb_i.tap),
      .frame_valid_i   (desc_valid_q[head]),
      .frame_key_i     (desc_key_q[head]),
      .commit_pending_i(pend_commit_q),
      .commit_key_i    (pend_key_q),
      .transit_i       (ev_transit),
      .transit_key_i   (ev_transit_key),
      .hold_i          (deal_wm_i.hold),
      .hold_key_i      (deal_wm_i.key),
      .watermark_o     (watermark_o),
      .valid_o         (watermark_valid)
  );

  // counters
  klt_parser_cnt_t cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= '0;
      cnt_q.non_ip <= req_skip && (desc_hdr_q[req_ptr_q].cls == HdrNonIp);
      cnt_q.ip_bad_cksum <= req_skip && ((desc_hdr_q[req_ptr_q].cls == HdrBadIp) ||
                                         (desc_hdr_q[req_ptr_q].cls == HdrOk));
      cnt_q.ip_fragment <= req_skip && (desc_hdr_q[req_ptr_q].cls == HdrFragment);
      cnt_q.non_udp_tcp <= req_skip && (desc_hdr_q[req_ptr_q].cls == HdrNonL4);
      cnt_q.no_rule <= ans_fire && (!lk_rsp_i.hit || (lk_rsp_i.action.role == RoleNone));
      cnt_q.messages <= ext_ev_valid;
      cnt_q.framing_err <= ext_framing_err;
      cnt_q.unmapped <= ext_unmapped;
      cnt_q.fifo_drop <= 2'(ev_drop) + 2'(overflow_now || desc_drop);
      cnt_q.rollback <= retire && extracted_q && !commit_good;
      cnt_q.tcp_retrans <= retire && tcp_frame_q && commit_good && retrans_q;
      cnt_q.tcp_gap <= retire && tcp_frame_q && commit_good && gap_q;
      cnt_q.tcp_carry_drop <= retire && tcp_frame_q && commit_good && carry_drop_q;
      cnt_q.tcp_resync_fail <= retire && tcp_frame_q && commit_good && chain_fail_sel;
      cnt_q.tcp_stale_wb <= head_start && head_hdr.tcp && fwd_stale;
    end
  end

  assign cnt_o = cnt_q;

`ifndef SYNTHESIS
  a_lookup_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_req_valid_o && !lk_req_ready_i |=> lk_req_valid_o && $stable(
      lk_req_o
  ));
  a_wb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(
      wb_o
  ));
  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_rsp_valid_i |-> desc_valid_q[ans_ptr_q] && desc_requested_q[ans_ptr_q] && !desc_ans_done_q[ans_ptr_q]);
  a_verdict_has_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid_i |-> tag_valid);
  a_verdict_tags_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sof |-> tag_room);
  a_answers_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answers_owed_q <= AnswerCountW'(AnswerDepth));
  a_answer_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_fire |-> ans_room);
  a_answer_fifo_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_start |-> ans_head_valid);
  a_commit_before_next_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_start |-> !pend_commit_q || ext_done);
  a_new_frame_not_below_watermark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_new && watermark_valid |-> $signed(
      start_i.key - watermark_o
  ) >= 0);
  a_extractor_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_start |-> !ext_busy);
  a_descriptor_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_count_q <= DescCountW'(NumDesc));
  a_own_port_at_25g :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sof && !deal_wm_i.hold |-> start_i.port == PortW'(Port));
  a_idle_when_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o |-> !ext_busy && !wb_valid_o && (desc_valid_q == '0));

  // The full test compares the write pointer with the oldest frame's base one lap on, which
  // only wraps with the pointer when the buffer is a power of two.
  if (BufDepth != 2 ** BufAddrW) begin : g_buffer_depth_check
    $error("PayloadBufDepth = %0d must be a power of two", BufDepth);
  end
`endif

endmodule
