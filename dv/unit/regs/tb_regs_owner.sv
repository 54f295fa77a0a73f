package tb_regs_owner_pkg;
  import klt_pkg::*;

  typedef struct {
    bit write;
    klt_cfg_addr_t addr;
    logic [31:0] data;
    logic [3:0] strb;
    longint unsigned cycle;
  } tb_regs_owner_access_t;
endpackage

module tb_regs_owner
  import klt_pkg::*;
  import tb_regs_owner_pkg::*;
#(
    parameter bit Tracker = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 hold_i,
    input  logic                 cfg_wr_valid_i,
    output logic                 cfg_wr_ready_o,
    input  klt_cfg_wr_t          cfg_wr_i,
    input  logic                 cfg_rd_valid_i,
    output logic                 cfg_rd_ready_o,
    input  klt_cfg_addr_t        cfg_rd_addr_i,
    output logic                 cfg_rd_rvalid_o,
    output logic          [31:0] cfg_rd_rdata_o
);

  // the bits each word keeps, as the owner stores fields only
  function automatic logic [31:0] word_mask(klt_cfg_addr_t addr);
    if (Tracker) begin
      if (addr.space) return 32'h00ff_ffff;
      return addr.word[0] ? 32'hffff_ffff : 32'h83ff_03ff;
    end
    if (!addr.space) begin
      case (addr.word)
        5'd0: return 32'h00ff_ff0f;
        5'd1: return 32'h3f3f_0fff;
        5'd5: return 32'h003f_7373;
        5'd6: return 32'h00bf_bfbf;
        default: return 32'hffff_ffff;
      endcase
    end
    case (addr.word)
      5'd0: return 32'h00f3_07ff;
      5'd1: return 32'hffff_07ff;
      5'd2, 5'd3: return 32'h1f1f_1f1f;
      5'd4: return 32'h0000_1f1f;
      default: return 32'h8007_ffff;
    endcase
  endfunction

  function automatic logic [31:0] reset_word(klt_cfg_addr_t addr);
    if (Tracker && addr.space) begin
      case (addr.word)
        5'd0: return 32'h0080_0000;
        5'd1: return 32'h00fd_70a4;
        default: return 32'h00ff_be77;
      endcase
    end
    return '0;
  endfunction


  logic [31:0] words[int unsigned];
  tb_regs_owner_access_t log_q[$];
  longint unsigned cycle = 0;
  int unsigned latency = 1;
  logic [31:0] answer_q[$];
  longint unsigned answer_due[$];

  function automatic logic [31:0] read_word(klt_cfg_addr_t addr);
    if (!words.exists(int'(addr))) return reset_word(addr);
    return words[int'(addr)];
  endfunction

  function automatic void clear();
    words.delete();
    log_q.delete();
    answer_q.delete();
    answer_due.delete();
  endfunction

  assign cfg_wr_ready_o = rst_ni && !hold_i;
  assign cfg_rd_ready_o = rst_ni && !hold_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    cfg_rd_rvalid_o <= 1'b0;
    if (!rst_ni) begin
      words.delete();
      answer_q.delete();
      answer_due.delete();
    end else begin
      if (cfg_rd_valid_i && cfg_rd_ready_o) begin
        tb_regs_owner_access_t entry;
        entry.write = 1'b0;
        entry.addr  = cfg_rd_addr_i;
        entry.data  = read_word(cfg_rd_addr_i);
        entry.strb  = '0;
        entry.cycle = cycle;
        log_q.push_back(entry);
        answer_q.push_back(entry.data);
        answer_due.push_back(cycle + latency);
      end
      if (answer_due.size() != 0 && answer_due[0] <= cycle + 1) begin
        cfg_rd_rvalid_o <= 1'b1;
        cfg_rd_rdata_o  <= answer_q.pop_front();
        void'(answer_due.pop_front());
      end
      if (cfg_wr_valid_i && cfg_wr_ready_o) begin
        tb_regs_owner_access_t entry;
        logic [31:0] mask;
        mask = {{8{cfg_wr_i.strb[3]}}, {8{cfg_wr_i.strb[2]}}, {8{cfg_wr_i.strb[1]}},
                {8{cfg_wr_i.strb[0]}}} & word_mask(cfg_wr_i.addr);
        entry.write = 1'b1;
        entry.addr = cfg_wr_i.addr;
        entry.data = cfg_wr_i.data;
        entry.strb = cfg_wr_i.strb;
        entry.cycle = cycle;
        log_q.push_back(entry);
        words[int'(cfg_wr_i.addr)] = (read_word(cfg_wr_i.addr) & ~mask) | (cfg_wr_i.data & mask);
      end
    end
  end

endmodule
