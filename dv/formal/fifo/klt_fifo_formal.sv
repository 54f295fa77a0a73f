module klt_fifo_formal #(
    parameter  int unsigned Width          = 3,
    parameter  int unsigned Depth          = 3,
    parameter  bit          RegisteredHead = 1'b0,
    parameter  bit          Ram            = 1'b0,
    parameter  int unsigned Latency        = 1,
    localparam int unsigned CountW         = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_valid_i,
    input  logic [Width-1:0] push_data_i,
    input  logic             pop_ready_i,
    input  logic [Width-1:0] track_value_i,
    output logic             push_ready_o,
    output logic             pop_valid_o,
    output logic [Width-1:0] pop_data_o,
    output logic             token_out_o
);

  logic [CountW-1:0] count;
  logic push;
  logic pop;

  // The register-file FIFO is taken directly, since the flop limit keeps it out of klt_fifo at
  // proof sizes. Its RAM reads in Latency cycles whatever the size.
  if (Ram) begin : g_ram
    klt_fifo_ram #(
        .Width  (Width),
        .Depth  (Depth),
        .Latency(Latency)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready_o),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid_o),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o),
        .count_o     (count)
    );
  end else begin : g_flops
    klt_fifo #(
        .Width         (Width),
        .Depth         (Depth),
        .RegisteredHead(RegisteredHead)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready_o),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid_o),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o),
        .count_o     (count)
    );
  end

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // occupancy model
  logic [CountW-1:0] model_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) model_count_q <= '0;
    else if (flush_i) model_count_q <= '0;
    else model_count_q <= model_count_q + CountW'(push) - CountW'(pop);
  end

  // tracked token: the one push of track_value_i since reset, with the entries ahead of it
  logic token_pushed;
  logic token_popped;
  logic seen_q;
  logic inside_q;
  logic [CountW-1:0] ahead_q;
  logic [Width-1:0] track_q;

  // the tracked value is chosen while in reset and held until the next one
  always_ff @(posedge clk_i) begin
    if (!rst_ni) track_q <= track_value_i;
  end

  assign token_pushed = push && (push_data_i == track_q);
  assign token_popped = pop && inside_q && (ahead_q == '0);
  assign token_out_o  = token_popped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q   <= 1'b0;
      inside_q <= 1'b0;
      ahead_q  <= '0;
    end else if (flush_i) begin
      seen_q   <= seen_q || token_pushed;
      inside_q <= 1'b0;
      ahead_q  <= '0;
    end else if (token_pushed) begin
      seen_q   <= 1'b1;
      inside_q <= 1'b1;
      ahead_q  <= count - CountW'(pop);
    end else begin
      if (token_popped) inside_q <= 1'b0;
      if (pop && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
    end
  end

  logic token_once;
  logic count_exact;
  logic ready_exact;
  logic valid_exact;
  logic token_in_order;
  logic token_not_lost;
  logic ahead_inside;

  assign token_once = !(token_pushed && seen_q);
  assign count_exact = (count == model_count_q);
  assign ready_exact = (push_ready_o == (model_count_q != CountW'(Depth)));
  assign valid_exact = (pop_valid_o == (model_count_q != '0));
  assign token_in_order = !(pop && pop_data_o == track_q) || token_popped;
  assign token_not_lost = !token_popped || (pop_data_o == track_q);
  assign ahead_inside = !inside_q || (ahead_q < model_count_q);

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assume property (@(posedge clk_i) init_q || !rst_ni);
  assume property (@(posedge clk_i) token_once);

  assert property (@(posedge clk_i) !rst_ni || count_exact);
  assert property (@(posedge clk_i) !rst_ni || ready_exact);
  assert property (@(posedge clk_i) !rst_ni || valid_exact);
  assert property (@(posedge clk_i) !rst_ni || token_in_order);
  assert property (@(posedge clk_i) !rst_ni || token_not_lost);
  assert property (@(posedge clk_i) !rst_ni || ahead_inside);
`else
  // the testbench keeps the tracked value out of every other push
  m_token_once :
  assume property (@(posedge clk_i) disable iff (!rst_ni) token_once);

  a_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);
  a_full_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_ready_o == (model_count_q != CountW'(Depth)));
  a_empty_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (model_count_q != '0));
  a_token_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && pop_data_o == track_q |-> inside_q && ahead_q == '0);
  a_token_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && inside_q && ahead_q == '0 |-> pop_data_o == track_q);
  a_ahead_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_q |-> ahead_q < model_count_q);
`endif

endmodule
