module klt_parser_evq
  import klt_pkg::*;
#(
    parameter  int unsigned Depth        = 64,
    parameter  int unsigned TransitDepth = (Depth >= 16) ? Depth / 4 : 4,
    localparam int unsigned AddrW        = $clog2(Depth),
    localparam int unsigned Width        = $bits(klt_event_t),
    localparam int unsigned Latency      = klt_ram_latency(Depth, Width)
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       wr_valid_i,
    input  klt_event_t wr_data_i,
    input  logic       commit_i,
    input  klt_key_t   commit_key_i,
    input  logic       rollback_i,
    output logic       drop_o,
    output logic       transit_o,
    output klt_key_t   transit_key_o,
    output logic       ev_valid_o,
    input  logic       ev_ready_i,
    output klt_event_t ev_o
);

  localparam int unsigned OutDepth = Latency + 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // pointers with a wrap bit, the speculative tail running ahead of the committed one
  logic [AddrW:0] wr_spec_q;
  logic [AddrW:0] wr_commit_q;
  logic [AddrW:0] rd_q;
  logic full;
  logic write;
  logic read;
  logic [Latency-1:0] read_pipe_q;
  logic [OutCountW-1:0] out_count;
  logic [OutCountW-1:0] inflight;
  klt_event_t rdata;

  assign full   = (wr_spec_q - rd_q) == (AddrW + 1)'(Depth);
  assign write  = wr_valid_i && !full;
  assign drop_o = wr_valid_i && full;

  always_comb begin
    inflight = '0;
    for (int unsigned i = 0; i < Latency; i++) inflight = inflight + OutCountW'(read_pipe_q[i]);
  end

  assign read = (rd_q != wr_commit_q) && ((out_count + inflight) < OutCountW'(OutDepth));

  // committed frames whose events have not all reached the output fifo, oldest first
  typedef struct packed {
    logic [AddrW:0] end_ptr;
    klt_key_t key;
  } transit_t;

  logic [AddrW:0] landed_q;
  logic [AddrW:0] landed_next;
  logic [AddrW:0] commit_end;
  logic commit_events;
  logic transit_room;
  logic transit_move;
  logic transit_pop;
  logic queue_valid;
  transit_t queue_head;
  transit_t commit_entry;

  // Every committed frame enters the tail register first and moves into the queue a cycle later,
  // so the queue write waits on no commit decision. The tail counts as the youngest entry. When
  // the queue is full, later frames join the tail entry.
  logic tail_valid_q;
  transit_t tail_q;

  assign commit_end = wr_spec_q + (AddrW + 1)'(write);
  assign commit_events = commit_i && (commit_end != wr_commit_q);
  assign commit_entry = '{end_ptr: commit_end, key: commit_key_i};
  assign transit_move = tail_valid_q && transit_room;

  // A frame leaves the list as its last event lands, not a cycle later. The watermark takes
  // three more registers, and the merger's quiet window allows no more than that.
  assign landed_next = landed_q + (AddrW + 1)'(read_pipe_q[Latency-1]);
  assign transit_o = queue_valid || tail_valid_q;
  assign transit_pop = queue_valid && (landed_next == queue_head.end_ptr);
  assign transit_key_o = queue_valid ? queue_head.key : tail_q.key;

  // the head is a register, because its key feeds the watermark compare
  klt_fifo #(
      .Width($bits(transit_t)),
      .Depth(TransitDepth),
      .RegisteredHead(1'b1)
  ) u_transit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(tail_valid_q),
      .push_ready_o(transit_room),
      .push_data_i (tail_q),
      .pop_valid_o (queue_valid),
      .pop_ready_i (transit_pop),
      .pop_data_o  (queue_head),
      .count_o     ()
  );

  // A joined frame keeps the key of the oldest frame in the tail, which only holds the watermark
  // back. Such frames are deep in the queue, so the port shows events meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
      tail_q <= '0;
    end else if (commit_events && (transit_move || !tail_valid_q)) begin
      tail_valid_q <= 1'b1;
      tail_q <= commit_entry;
    end else if (commit_events) begin
      tail_q.end_ptr <= commit_end;
    end else if (transit_move) begin
      tail_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_spec_q <= '0;
      wr_commit_q <= '0;
      rd_q <= '0;
      landed_q <= '0;
      read_pipe_q <= '0;
    end else begin
      // a write in the commit cycle is the last event of the frame and belongs to it
      if (rollback_i) wr_spec_q <= wr_commit_q;
      else if (write) wr_spec_q <= wr_spec_q + 1'b1;
      if (commit_i) wr_commit_q <= commit_end;
      landed_q <= landed_next;
      if (read) rd_q <= rd_q + 1'b1;
      read_pipe_q[0] <= read;
      for (int unsigned i = 1; i < Latency; i++) read_pipe_q[i] <= read_pipe_q[i-1];
    end
  end

  klt_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(wr_spec_q[AddrW-1:0]),
      .wdata_i(wr_data_i),
      .re_i   (read),
      .raddr_i(rd_q[AddrW-1:0]),
      .rdata_o(rdata)
  );

  klt_fifo #(
      .Width($bits(klt_event_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(read_pipe_q[Latency-1]),
      .push_ready_o(),
      .push_data_i (rdata),
      .pop_valid_o (ev_valid_o),
      .pop_ready_i (ev_ready_i),
      .pop_data_o  (ev_o),
      .count_o     (out_count)
  );

`ifndef SYNTHESIS
  a_quiet_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_i || rollback_i) |=> !wr_valid_i);
  a_commit_or_rollback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && rollback_i));
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((wr_spec_q - rd_q) <= (AddrW + 1)'(Depth)) && ((wr_commit_q - rd_q) <= (wr_spec_q - rd_q)));
  a_tail_not_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_valid_q && !queue_valid |-> landed_next != tail_q.end_ptr);
  a_transit_ends_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_valid |-> (queue_head.end_ptr - landed_q) <= (wr_commit_q - landed_q));
  a_tail_ends_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_valid_q |-> (tail_q.end_ptr - landed_q) <= (wr_commit_q - landed_q));
  a_nothing_untracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !transit_o |-> landed_q == wr_commit_q);
  a_read_committed_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> rd_q != wr_commit_q);
`endif

endmodule
