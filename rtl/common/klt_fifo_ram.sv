module klt_fifo_ram #(
    parameter  int unsigned Width   = 256,
    parameter  int unsigned Depth   = 64,
    parameter  int unsigned Latency = klt_pkg::klt_ram_latency(Depth, Width),
    localparam int unsigned CountW  = $clog2(Depth + 1)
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

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  // one head slot per cycle of read latency plus the one being popped keeps pops back to back
  localparam int unsigned Slots = Latency + 1;
  localparam int unsigned SlotW = $clog2(Slots + 1);
  localparam int unsigned SlotIdxW = $clog2(Slots);

  // occupancy
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] stored_q;
  logic [SlotW-1:0] claimed_q;
  logic push;
  logic pop;
  logic room;
  logic bypass;
  logic fetch;
  logic store;

  // storage
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [Width-1:0] read_data;
  logic [Latency-1:0] reading_q;
  logic arrive;
  logic landed;

  // head slots
  logic [Slots-1:0] filled_q;
  logic [Slots-1:0] filled_d;
  logic [Width-1:0] slot_q[Slots];
  logic [Width-1:0] slot_d[Slots];

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o = filled_q[0];
  assign pop_data_o = slot_q[0];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // A slot is claimed when a push bypasses the RAM or a read is issued, and freed by a pop, so
  // every read in flight has a slot to land in. A push goes to the RAM while it holds entries.
  assign room = (claimed_q != SlotW'(Slots)) || pop;
  assign bypass = push && (stored_q == '0) && room;
  assign store = push && !bypass;
  assign fetch = (stored_q != '0) && room;
  assign arrive = reading_q[Latency-1];

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  klt_ram_1r1w #(
      .Depth  (Depth),
      .Width  (Width),
      .Latency(Latency)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (store),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (fetch),
      .raddr_i(rd_ptr_q),
      .rdata_o(read_data)
  );

  // Slots shift down on a pop. A read lands in the oldest slot still waiting, which is the
  // lowest empty one, because a bypass only ever claims the slot after every read in flight.
  always_comb begin
    logic [SlotIdxW-1:0] tail;

    for (int unsigned i = 0; i < Slots; i++) begin
      if (pop) begin
        filled_d[i] = (i + 1 < Slots) ? filled_q[(i+1)%Slots] : 1'b0;
        slot_d[i]   = slot_q[(i+1)%Slots];
      end else begin
        filled_d[i] = filled_q[i];
        slot_d[i]   = slot_q[i];
      end
    end

    tail   = SlotIdxW'(claimed_q - SlotW'(pop));
    landed = 1'b0;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (bypass && tail == SlotIdxW'(i)) begin
        filled_d[i] = 1'b1;
        slot_d[i]   = push_data_i;
      end
      if (arrive && !landed && !filled_d[i]) begin
        filled_d[i] = 1'b1;
        slot_d[i]   = read_data;
        landed      = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      stored_q  <= '0;
      claimed_q <= '0;
      rd_ptr_q  <= '0;
      wr_ptr_q  <= '0;
      reading_q <= '0;
      filled_q  <= '0;
    end else if (flush_i) begin
      count_q   <= '0;
      stored_q  <= '0;
      claimed_q <= '0;
      rd_ptr_q  <= '0;
      wr_ptr_q  <= '0;
      reading_q <= '0;
      filled_q  <= '0;
    end else begin
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;

      if (store && !fetch) stored_q <= stored_q + 1'b1;
      else if (fetch && !store) stored_q <= stored_q - 1'b1;

      claimed_q <= claimed_q - SlotW'(pop) + SlotW'(bypass || fetch);

      if (store) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (fetch) rd_ptr_q <= next_ptr(rd_ptr_q);

      reading_q[0] <= fetch;
      if (Latency > 1) reading_q[Latency-1] <= reading_q[0];
      filled_q <= filled_d;
    end
  end

  // slot data is not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) slot_q[i] <= slot_d[i];
  end

`ifndef SYNTHESIS
  // handshake and occupancy
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i && !push_ready_o |-> !push);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  a_pop_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o && $stable(
      pop_data_o
  ));

  // head slots and RAM account for every entry
  a_count_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == stored_q + CountW'(claimed_q));
  a_slots_full_ahead_of_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stored_q != '0 |-> claimed_q == SlotW'(Slots));
  a_head_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (count_q != '0));
  a_arrival_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> landed);
`endif

endmodule
