module klt_parser_fwd
  import klt_pkg::*;
  import klt_parser_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic           [  RuleW-1:0]            rule_i,
    input  logic           [   GenW-1:0]            gen_i,
    input  logic           [  DescW-1:0]            head_i,
    input  logic                                    head_start_i,
    output logic                                    use_o,
    output klt_tcp_state_t                          state_o,
    output logic                                    stale_o,
    input  logic           [NumDesc-1:0]            req_i,
    input  logic           [NumDesc-1:0]            waiting_i,
    input  logic           [NumDesc-1:0]            answered_i,
    input  logic           [NumDesc-1:0]            slot_tcp_i,
    input  logic           [NumDesc-1:0][RuleW-1:0] slot_rule_i,
    input  logic           [NumDesc-1:0][ GenW-1:0] slot_gen_i,
    input  logic                                    ans_valid_i,
    input  logic           [  DescW-1:0]            ans_slot_i,
    input  logic                                    ans_tcp_i,
    input  logic           [  RuleW-1:0]            ans_rule_i,
    input  logic           [   GenW-1:0]            ans_gen_i,
    input  logic                                    commit_i,
    input  klt_tcp_state_t                          commit_state_i,
    output logic                                    ready_o,
    output logic                                    wb_valid_o,
    input  logic                                    wb_ready_i,
    output klt_tcp_wb_t                             wb_o
);

  // one entry per rule with its last committed state and the frames whose lookups may predate its write-back
  logic [NumFwd-1:0] valid_q;
  logic [NumFwd-1:0][RuleW-1:0] rule_q;
  logic [NumFwd-1:0][GenW-1:0] gen_q;
  klt_tcp_state_t [NumFwd-1:0] state_q;
  logic [NumFwd-1:0] wb_pend_q;
  logic [NumFwd-1:0][NumDesc-1:0] pin_q;
  logic [NumFwd-1:0][GuardW-1:0] guard_q;
  logic [NumFwd-1:0] same_rule;
  logic [NumFwd-1:0] match;
  logic [NumFwd-1:0] free;
  logic [FwdW-1:0] entry;
  logic entry_ok;
  logic wb_valid_q;
  logic [NumFwd-1:0] wb_entry_q;
  logic wb_accept;

  // head lookup
  always_comb begin
    use_o   = 1'b0;
    stale_o = 1'b0;
    state_o = '0;
    for (int unsigned e = 0; e < NumFwd; e++) begin
      same_rule[e] = valid_q[e] && (rule_q[e] == rule_i);
      match[e] = same_rule[e] && (gen_q[e] == gen_i);
      if (match[e] && (wb_pend_q[e] || pin_q[e][head_i])) begin
        use_o   = 1'b1;
        state_o = state_q[e];
      end
      if (same_rule[e] && !match[e]) stale_o = 1'b1;
    end
  end

  // entry for a commit, the rule's own or else the lowest free one
  always_comb begin
    entry = '0;
    entry_ok = 1'b0;
    for (int e = NumFwd - 1; e >= 0; e--) begin
      free[e] = !valid_q[e] || (!wb_pend_q[e] && (pin_q[e] == '0) && (guard_q[e] == '0));
      if (free[e]) begin
        entry = FwdW'(e);
        entry_ok = 1'b1;
      end
    end
    for (int e = NumFwd - 1; e >= 0; e--) begin
      if (same_rule[e]) begin
        entry = FwdW'(e);
        entry_ok = 1'b1;
      end
    end
  end

  assign ready_o = !wb_valid_q && entry_ok;
  assign wb_valid_o = wb_valid_q;
  assign wb_accept = wb_valid_q && wb_ready_i;

  // the write-back is read from its entry, which no commit changes while it waits
  always_comb begin
    wb_o = '0;
    for (int unsigned e = 0; e < NumFwd; e++) begin
      if (wb_entry_q[e]) wb_o = '{rule: rule_q[e], gen: gen_q[e], state: state_q[e]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rule_q <= '0;
      gen_q <= '0;
      state_q <= '0;
      wb_pend_q <= '0;
      pin_q <= '0;
      guard_q <= '0;
      wb_valid_q <= 1'b0;
      wb_entry_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumFwd; e++) begin
        logic [NumDesc-1:0] pin;
        logic [NumDesc-1:0] keep;
        pin = pin_q[e];

        // lookups accepted shortly after the write-back may still miss it
        if (guard_q[e] != '0) begin
          guard_q[e] <= guard_q[e] - 1'b1;
          pin = pin | req_i;
        end
        if (wb_accept && wb_entry_q[e]) begin
          for (int unsigned d = 0; d < NumDesc; d++) begin
            if ((waiting_i[d] || req_i[d]) && (!answered_i[d] ||
                (slot_tcp_i[d] && (slot_rule_i[d] == rule_q[e]) && (slot_gen_i[d] == gen_q[e]))))
              pin[d] = 1'b1;
          end
          guard_q[e]   <= GuardW'(WbGuardCycles);
          wb_pend_q[e] <= 1'b0;
        end

        // answers of other rules and started frames release their pins
        keep = '1;
        if (ans_valid_i && !(ans_tcp_i && (ans_rule_i == rule_q[e]) && (ans_gen_i == gen_q[e])))
          keep[ans_slot_i] = 1'b0;
        if (head_start_i) keep[head_i] = 1'b0;
        pin_q[e] <= pin & keep;
      end

      if (wb_accept) wb_valid_q <= 1'b0;
      if (commit_i) begin
        valid_q[entry] <= 1'b1;
        rule_q[entry] <= rule_i;
        gen_q[entry] <= gen_i;
        state_q[entry] <= commit_state_i;
        wb_pend_q[entry] <= 1'b1;
        wb_valid_q <= 1'b1;
        wb_entry_q <= NumFwd'(1) << entry;
      end
    end
  end

`ifndef SYNTHESIS
  a_commit_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> ready_o);
  a_wb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(
      wb_o
  ));
  a_one_entry_per_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(same_rule));
`endif

endmodule
