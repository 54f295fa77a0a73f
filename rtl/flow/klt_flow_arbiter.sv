module klt_flow_arbiter #(
    parameter  int unsigned NumReq = 8,
    localparam int unsigned IdxW   = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumReq-1:0] req_i,
    output logic [NumReq-1:0] grant_o,
    output logic [  IdxW-1:0] grant_idx_o
);

  logic [IdxW-1:0] next_q;
  logic [NumReq-1:0] upper;
  logic found;
  logic upper_found;

  // requesters at or after the pointer
  always_comb begin
    for (int unsigned index = 0; index < NumReq; index++) begin
      upper[index] = req_i[index] && (IdxW'(index) >= next_q);
    end
  end

  // lowest such requester, else the lowest of all
  always_comb begin
    grant_o = '0;
    grant_idx_o = '0;
    found = 1'b0;
    upper_found = |upper;
    for (int unsigned index = 0; index < NumReq; index++) begin
      if (!found && (upper_found ? upper[index] : req_i[index])) begin
        found = 1'b1;
        grant_o[index] = 1'b1;
        grant_idx_o = IdxW'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (found) begin
      next_q <= (grant_idx_o == IdxW'(NumReq - 1)) ? '0 : grant_idx_o + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (grant_o != '0));
  a_pointer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(next_q) < NumReq);
`endif

endmodule
