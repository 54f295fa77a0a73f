module klt_flow_banks
  import klt_pkg::*;
  import klt_flow_pkg::*;
#(
    parameter klt_cfg_t Cfg = KltCfgFull
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      host_open_i,
    input  logic                                      cfg_wr_valid_i,
    output logic                                      cfg_wr_ready_o,
    input  klt_cfg_wr_t                               cfg_wr_i,
    input  logic                                      cfg_rd_valid_i,
    output logic                                      cfg_rd_ready_o,
    input  klt_cfg_addr_t                             cfg_rd_addr_i,
    output logic                                      cfg_rd_rvalid_o,
    output logic          [31:0]                      cfg_rd_rdata_o,
    input  logic                                      flip_i,
    input  logic                                      load_i,
    output logic                                      sel_o,
    output klt_rule_t     [ 1:0][   Cfg.NumRules-1:0] rules_o,
    output klt_profile_t  [ 1:0][Cfg.NumProfiles-1:0] profiles_o
);

  localparam int unsigned NumRules = Cfg.NumRules;
  localparam int unsigned NumProfiles = Cfg.NumProfiles;
  localparam logic SpaceRule = 1'b0;
  localparam logic SpaceProfile = 1'b1;

  klt_rule_t [1:0][NumRules-1:0] rules_q;
  klt_profile_t [1:0][NumProfiles-1:0] profiles_q;
  logic sel_q;
  logic pending;

  logic wr_take;
  logic wr_rule;
  logic wr_profile;
  klt_rule_t wr_rule_old;
  klt_rule_t wr_rule_new;
  klt_profile_t wr_profile_old;
  klt_profile_t wr_profile_new;

  logic rd_take;
  klt_rule_t rd_rule;
  klt_profile_t rd_profile;
  logic [31:0] rd_word;
  logic rvalid_q;
  logic [31:0] rdata_q;

  assign pending = !sel_q;
  assign cfg_wr_ready_o = host_open_i;
  assign cfg_rd_ready_o = host_open_i;

  // host write into the pending bank
  assign wr_take = cfg_wr_valid_i && host_open_i;
  assign wr_rule = wr_take && cfg_wr_i.addr.space == SpaceRule &&
      32'(cfg_wr_i.addr.entry) < NumRules;
  assign wr_profile = wr_take && cfg_wr_i.addr.space == SpaceProfile &&
      32'(cfg_wr_i.addr.entry) < NumProfiles;

  always_comb begin
    wr_rule_old = '0;
    wr_profile_old = '0;
    for (int rule = 0; rule < int'(NumRules); rule++) begin
      if (cfg_wr_i.addr.entry == 6'(rule)) wr_rule_old = rules_q[pending][rule];
    end
    for (int profile = 0; profile < int'(NumProfiles); profile++) begin
      if (cfg_wr_i.addr.entry == 6'(profile)) wr_profile_old = profiles_q[pending][profile];
    end
    wr_rule_new = rule_write(
      wr_rule_old,
      cfg_wr_i.addr.word[2:0],
      strobe_merge(
        rule_word(wr_rule_old, cfg_wr_i.addr.word[2:0]), cfg_wr_i.data, cfg_wr_i.strb)
    );
    wr_profile_new = profile_write(
      wr_profile_old,
      cfg_wr_i.addr.word,
      strobe_merge(
        profile_word(wr_profile_old, cfg_wr_i.addr.word), cfg_wr_i.data, cfg_wr_i.strb)
    );
  end

  // banks: the load copies the active bank over the pending one
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar rule = 0; rule < NumRules; rule++) begin : g_rule
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rules_q[bank][rule] <= '0;
        end else if (pending == 1'(bank)) begin
          if (load_i) begin
            rules_q[bank][rule] <= rules_q[!pending][rule];
          end else if (wr_rule && cfg_wr_i.addr.entry == 6'(rule)) begin
            rules_q[bank][rule] <= wr_rule_new;
          end
        end
      end
    end

    for (genvar profile = 0; profile < NumProfiles; profile++) begin : g_profile
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          profiles_q[bank][profile] <= '0;
        end else if (pending == 1'(bank)) begin
          if (load_i) begin
            profiles_q[bank][profile] <= profiles_q[!pending][profile];
          end else if (wr_profile && cfg_wr_i.addr.entry == 6'(profile)) begin
            profiles_q[bank][profile] <= wr_profile_new;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sel_q <= 1'b0;
    else if (flip_i) sel_q <= !sel_q;
  end

  // host read of the pending bank
  assign rd_take = cfg_rd_valid_i && host_open_i;

  always_comb begin
    rd_rule = '0;
    rd_profile = '0;
    for (int rule = 0; rule < int'(NumRules); rule++) begin
      if (cfg_rd_addr_i.entry == 6'(rule)) rd_rule = rules_q[pending][rule];
    end
    for (int profile = 0; profile < int'(NumProfiles); profile++) begin
      if (cfg_rd_addr_i.entry == 6'(profile)) rd_profile = profiles_q[pending][profile];
    end
    rd_word = '0;
    if (cfg_rd_addr_i.space == SpaceRule && 32'(cfg_rd_addr_i.entry) < NumRules) begin
      rd_word = rule_word(rd_rule, cfg_rd_addr_i.word[2:0]);
    end
    if (cfg_rd_addr_i.space == SpaceProfile && 32'(cfg_rd_addr_i.entry) < NumProfiles) begin
      rd_word = profile_word(rd_profile, cfg_rd_addr_i.word);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
    end else begin
      rvalid_q <= rd_take;
      if (rd_take) rdata_q <= rd_word;
    end
  end

  assign cfg_rd_rvalid_o = rvalid_q;
  assign cfg_rd_rdata_o = rdata_q;
  assign sel_o = sel_q;
  assign rules_o = rules_q;
  assign profiles_o = profiles_q;

`ifndef SYNTHESIS
  a_no_write_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !wr_take && !rd_take);
  a_no_write_at_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_i |-> !wr_take && !rd_take);
  a_load_after_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !flip_i);
`endif

endmodule
