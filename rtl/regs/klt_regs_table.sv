module klt_regs_table
  import klt_pkg::*;
  import klt_regs_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           wr_valid_i,
    input  logic           [WordAddrW-1:0] wr_addr_i,
    input  logic           [         31:0] wr_data_i,
    input  logic           [         31:0] wr_mask_i,
    output logic                           wr_hit_o,
    input  logic           [WordAddrW-1:0] rd_addr_i,
    output logic                           rd_hit_o,
    output logic           [         31:0] rd_data_o,
    input  logic                           apply_i,
    output klt_table_cfg_t                 table_cfg_o
);

  klt_table_cfg_t shadow_q;
  klt_table_cfg_t applied_q;
  logic wr_hit;
  logic rd_hit;
  logic [31:0] merged;

  function automatic logic table_mapped(logic [WordAddrW-1:0] addr);
    return addr >= AddrFeedAge && addr <= AddrOrderSalt;
  endfunction

  function automatic logic [31:0] table_read(klt_table_cfg_t cfg, logic [1:0] item);
    unique case (item)
      2'd0: return 32'(cfg.feed_age_limit);
      2'd1: return 32'(cfg.order_age_limit);
      default: return cfg.order_salt;
    endcase
  endfunction

  function automatic logic [AgeStampW-1:0] age_limit_clamp(logic [AgeStampW-1:0] limit);
    return (limit > AgeLimitMax) ? AgeLimitMax : limit;
  endfunction

  assign wr_hit   = table_mapped(wr_addr_i);
  assign rd_hit   = table_mapped(rd_addr_i);
  assign wr_hit_o = wr_hit;
  assign merged   = merge_word(table_read(shadow_q, wr_addr_i[1:0]), wr_data_i, wr_mask_i);

  // shadow copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q.feed_age_limit <= FeedAgeReset;
      shadow_q.order_age_limit <= OrderAgeReset;
      shadow_q.order_salt <= '0;
    end else if (wr_valid_i && wr_hit) begin
      unique case (wr_addr_i[1:0])
        2'd0: shadow_q.feed_age_limit <= merged[AgeStampW-1:0];
        2'd1: shadow_q.order_age_limit <= merged[AgeStampW-1:0];
        default: shadow_q.order_salt <= merged;
      endcase
    end
  end

  // applied copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_q.feed_age_limit <= FeedAgeReset;
      applied_q.order_age_limit <= OrderAgeReset;
      applied_q.order_salt <= '0;
    end else if (apply_i) begin
      applied_q.feed_age_limit <= age_limit_clamp(shadow_q.feed_age_limit);
      applied_q.order_age_limit <= age_limit_clamp(shadow_q.order_age_limit);
      applied_q.order_salt <= shadow_q.order_salt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hit_o  <= 1'b0;
      rd_data_o <= '0;
    end else begin
      rd_hit_o  <= rd_hit;
      rd_data_o <= rd_hit ? table_read(shadow_q, rd_addr_i[1:0]) : '0;
    end
  end

  assign table_cfg_o = applied_q;

endmodule
