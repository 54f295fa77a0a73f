module klt_fifo_head #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [ Width-1:0] push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned BodyDepth = Depth - 1;
  localparam int unsigned PtrW = (BodyDepth > 1) ? $clog2(BodyDepth) : 1;

  logic head_valid_q;
  logic [Width-1:0] head_q;
  logic [Width-1:0] body_q[BodyDepth];
  logic [PtrW-1:0] rd_ptr_q;
  logic [BodyDepth-1:0] wr_onehot_q;
  logic [CountW-1:0] body_count_q;
  logic [Width-1:0] body_data;
  logic body_valid;
  logic push;
  logic pop;
  logic head_load;
  logic body_push;
  logic body_pop;

  assign count_o = CountW'(head_valid_q) + body_count_q;
  assign push_ready_o = count_o != CountW'(Depth);
  assign pop_valid_o = head_valid_q;
  assign pop_data_o = head_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = head_valid_q && pop_ready_i;

  // The head refills from the body, or straight from the push when the body is empty, so an
  // entry is visible the cycle after its push as in a plain flop fifo.
  assign body_valid = body_count_q != '0;
  assign head_load = !head_valid_q || pop;
  assign body_pop = head_load && body_valid;
  assign body_push = push && !(head_load && !body_valid);

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(BodyDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // read by compare, since the body depth is rarely a power of two
  always_comb begin
    body_data = body_q[0];
    for (int unsigned i = 1; i < BodyDepth; i++) begin
      if (rd_ptr_q == PtrW'(i)) body_data = body_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      rd_ptr_q <= '0;
      wr_onehot_q <= BodyDepth'(1);
      body_count_q <= '0;
    end else if (flush_i) begin
      head_valid_q <= 1'b0;
      rd_ptr_q <= '0;
      wr_onehot_q <= BodyDepth'(1);
      body_count_q <= '0;
    end else begin
      if (head_load) head_valid_q <= body_valid || push;
      if (body_push) wr_onehot_q <= BodyDepth'({wr_onehot_q, wr_onehot_q[BodyDepth-1]});
      if (body_pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (body_push && !body_pop) body_count_q <= body_count_q + 1'b1;
      else if (body_pop && !body_push) body_count_q <= body_count_q - 1'b1;
    end
  end

  // Storage is not reset. Every push writes the body slot under the write pointer, also one that
  // goes straight to the head, so the write enables wait on no pop. That slot is free then.
  always_ff @(posedge clk_i) begin
    if (head_load) head_q <= body_valid ? body_data : push_data_i;
    for (int unsigned i = 0; i < BodyDepth; i++) begin
      if (push && wr_onehot_q[i]) body_q[i] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  // handshake, occupancy and order
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i && !push_ready_o |-> !push);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountW'(Depth));
  a_body_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_valid |-> head_valid_q);
  a_body_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_push |-> body_count_q != CountW'(BodyDepth));
  a_write_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(wr_onehot_q));
  a_pop_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o && $stable(
      pop_data_o
  ));
`endif

endmodule
