module klt_regs_owner
  import klt_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 wr_valid_i,
    input  klt_cfg_wr_t          wr_i,
    input  logic                 wr_younger_i,
    input  logic                 read_waits_i,
    output logic                 buf_full_o,
    output logic                 buf_younger_o,
    input  logic                 rd_valid_i,
    input  klt_cfg_addr_t        rd_addr_i,
    output logic                 rd_sent_o,
    output logic                 rd_rvalid_o,
    output logic          [31:0] rd_rdata_o,
    output logic                 cfg_wr_valid_o,
    input  logic                 cfg_wr_ready_i,
    output klt_cfg_wr_t          cfg_wr_o,
    output logic                 cfg_rd_valid_o,
    input  logic                 cfg_rd_ready_i,
    output klt_cfg_addr_t        cfg_rd_addr_o,
    input  logic                 cfg_rd_rvalid_i,
    input  logic          [31:0] cfg_rd_rdata_i
);

  logic buf_valid_q;
  logic buf_younger_q;
  klt_cfg_wr_t buf_q;
  logic pass;

  // A write goes straight to a ready owner in the cycle it takes effect here, and waits in the
  // buffer otherwise. A write that came after a waiting read of this owner is kept back until
  // the read has gone, so the owner sees both in bus order.
  assign pass = !read_waits_i || (buf_valid_q ? !buf_younger_q : !wr_younger_i);
  assign cfg_wr_valid_o = pass && (buf_valid_q || wr_valid_i);
  assign cfg_wr_o = buf_valid_q ? buf_q : wr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= 1'b0;
      buf_younger_q <= 1'b0;
      buf_q <= '0;
    end else if (buf_valid_q) begin
      if (pass && cfg_wr_ready_i) buf_valid_q <= 1'b0;
    end else if (wr_valid_i && !(pass && cfg_wr_ready_i)) begin
      buf_valid_q <= 1'b1;
      buf_younger_q <= read_waits_i && wr_younger_i;
      buf_q <= wr_i;
    end
  end

  assign buf_full_o = buf_valid_q;
  assign buf_younger_o = buf_valid_q && buf_younger_q;

  // read request, held until the owner takes it
  assign cfg_rd_valid_o = rd_valid_i;
  assign cfg_rd_addr_o = rd_addr_i;
  assign rd_sent_o = rd_valid_i && cfg_rd_ready_i;
  assign rd_rvalid_o = cfg_rd_rvalid_i;
  assign rd_rdata_o = cfg_rd_rdata_i;

`ifndef SYNTHESIS
  a_no_write_on_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_valid_q |-> !wr_valid_i);
  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_wr_valid_o && !cfg_wr_ready_i |=> cfg_wr_valid_o && $stable(
      cfg_wr_o
  ));
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_rd_valid_o && !cfg_rd_ready_i |=> cfg_rd_valid_o && $stable(
      cfg_rd_addr_o
  ));
  a_read_after_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_rd_valid_o |-> !buf_valid_q || buf_younger_q);
  a_no_write_beside_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rd_valid_o |-> !cfg_wr_valid_o);
`endif

endmodule
