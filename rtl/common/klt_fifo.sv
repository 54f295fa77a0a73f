module klt_fifo #(
    parameter  int unsigned Width          = 32,
    parameter  int unsigned Depth          = 4,
    parameter  bit          RegisteredHead = 1'b0,
    localparam int unsigned CountW         = $clog2(Depth + 1)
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

  // Arrays above the flop limit go to the register-file FIFO, whose head is registered anyway.
  // A single entry is a register already, so it takes the plain form.
  localparam bit InRam = (Width * Depth > klt_pkg::RamFlopMaxBits);
  localparam bit HeadForm = !InRam && RegisteredHead && (Depth > 1);

  logic push;

  assign push = push_valid_i && push_ready_o;

  if (InRam) begin : g_ram
    klt_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_body (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready_o),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid_o),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o),
        .count_o     (count_o)
    );
  end else if (HeadForm) begin : g_head
    localparam int unsigned BodyDepth = Depth - 1;
    localparam int unsigned PtrW = (BodyDepth > 1) ? $clog2(BodyDepth) : 1;

    logic head_valid_q;
    logic [Width-1:0] head_q;
    logic [Width-1:0] body_q[BodyDepth];
    logic [PtrW-1:0] rd_ptr_q;
    logic [BodyDepth-1:0] wr_onehot_q;
    logic [CountW-1:0] body_count_q;
    logic [Width-1:0] body_data;
    logic pop;
    logic body_valid;
    logic head_load;
    logic body_push;
    logic body_pop;

    assign count_o = CountW'(head_valid_q) + body_count_q;
    assign push_ready_o = count_o != CountW'(Depth);
    assign pop_valid_o = head_valid_q;
    assign pop_data_o = head_q;
    assign pop = head_valid_q && pop_ready_i;

    // The head refills from the body, or straight from the push when the body is empty, so an
    // entry is visible the cycle after its push as in the plain form.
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

    // Storage is not reset. Every push writes the body slot under the write pointer, also one
    // that goes straight to the head, so the write enables wait on no pop. That slot is free then.
    always_ff @(posedge clk_i) begin
      if (head_load) head_q <= body_valid ? body_data : push_data_i;
      for (int unsigned i = 0; i < BodyDepth; i++) begin
        if (push && wr_onehot_q[i]) body_q[i] <= push_data_i;
      end
    end
  end else begin : g_flops
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

    logic [Width-1:0] mem_q[Depth];
    logic [PtrW-1:0] rd_ptr_q;
    logic [PtrW-1:0] wr_ptr_q;
    logic [CountW-1:0] count_q;
    logic pop;

    assign push_ready_o = (count_q != CountW'(Depth));
    assign pop_valid_o = (count_q != '0);
    assign pop_data_o = mem_q[rd_ptr_q];
    assign count_o = count_q;
    assign pop = pop_valid_o && pop_ready_i;

    function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
      return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
    endfunction

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q <= '0;
        wr_ptr_q <= '0;
        count_q  <= '0;
      end else if (flush_i) begin
        rd_ptr_q <= '0;
        wr_ptr_q <= '0;
        count_q  <= '0;
      end else begin
        if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
        if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
        if (push && !pop) count_q <= count_q + 1'b1;
        else if (pop && !push) count_q <= count_q - 1'b1;
      end
    end

    // storage is not reset
    always_ff @(posedge clk_i) begin
      if (push) mem_q[wr_ptr_q] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  // handshake and occupancy
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i && !push_ready_o |-> !push);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountW'(Depth));
  a_pop_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o && $stable(
      pop_data_o
  ));

  // registered head and its body
  if (HeadForm) begin : g_head_checks
    a_body_behind_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_head.body_valid |-> g_head.head_valid_q);
    a_body_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_head.body_push |-> g_head.body_count_q != CountW'(g_head.BodyDepth));
    a_write_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(g_head.wr_onehot_q));
  end
`endif

endmodule
