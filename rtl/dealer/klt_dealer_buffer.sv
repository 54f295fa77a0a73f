module klt_dealer_buffer
  import klt_pkg::*;
#(
    parameter  klt_cfg_t    Cfg        = KltCfgFull,
    parameter  int unsigned FrameSlots = 8,
    localparam int unsigned Words      = Cfg.DealBufBytes / 8,
    localparam int unsigned PtrW       = $clog2(Words) + 1,
    localparam int unsigned FillW      = $clog2(Words + 1),
    localparam int unsigned SlotW      = $clog2(FrameSlots + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [GroupLanes-1:0] write_mask_i,
    input  klt_fword_t    [GroupLanes-1:0] write_block_i,
    input  logic                           place_i,
    input  logic                           start_push_i,
    input  klt_fstart_t                    start_i,
    input  logic                           verdict_push_i,
    input  klt_fverdict_t                  verdict_i,
    output logic          [     FillW-1:0] used_o,
    output logic          [     FillW-1:0] waiting_o,
    output logic          [     SlotW-1:0] slots_o,
    output logic                           head_valid_o,
    output klt_key_t                       head_key_o,
    output logic                           word_valid_o,
    output klt_fword_t                     word_o,
    output klt_fstart_t                    start_o,
    output logic                           verdict_valid_o,
    output klt_fverdict_t                  verdict_o
);

  localparam int unsigned Banks = GroupLanes;
  localparam int unsigned BankDepth = Words / Banks;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned BankAddrW = AddrW - 2;
  localparam int unsigned WordW = $bits(klt_fword_t);
  localparam int unsigned ReadLatency = klt_ram_latency(BankDepth, WordW);
  localparam int unsigned GapCycles = 1;
  localparam int unsigned SofSpacing = 10;
  localparam int unsigned VerdictCountW = $clog2(FrameSlots + 1);

  // ring pointers with a wrap bit
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [FillW-1:0] queued_q;
  logic [SlotW-1:0] slots_q;

  // lane to bank steering
  logic [Banks-1:0] bank_we;
  logic [Banks-1:0][BankAddrW-1:0] bank_waddr;
  klt_fword_t [Banks-1:0] bank_wdata;
  logic [2:0] write_count;

  always_comb begin
    logic [2:0] offset;
    logic [AddrW-1:0] address;
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    offset = '0;
    address = '0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (write_mask_i[lane]) begin
        address = write_ptr_q[AddrW-1:0] + AddrW'(offset);
        bank_we[address[1:0]] = 1'b1;
        bank_waddr[address[1:0]] = address[AddrW-1:2];
        bank_wdata[address[1:0]] = write_block_i[lane];
        offset = offset + 3'd1;
      end
    end
    write_count = offset;
  end

  // reader
  logic issue;
  logic in_frame_q;
  logic [1:0] gap_q;
  logic [3:0] spacing_q;
  // frames whose eof word has been started, and presented, without their verdict popped; a
  // one-cycle gap lets a short frame end before the verdict of the one ahead of it is out
  logic [1:0] verdicts_owed_q;
  logic [1:0] eofs_shown_q;
  logic available;
  logic at_eof;
  logic at_eof_q;
  logic [AddrW-1:0] next_address;
  logic eof_here;
  logic eof_next;
  logic may_start;
  logic [Banks-1:0] bank_re;
  logic [ReadLatency-1:0] reading_q;
  logic [ReadLatency-1:0][1:0] read_bank_q;
  klt_fword_t [Banks-1:0] bank_rdata;
  logic [Banks-1:0][BankDepth-1:0] eof_map_q;

  logic start_room;
  logic eof_now;
  logic verdict_room;
  logic start_valid;
  klt_fstart_t start_head;
  logic start_pop;
  logic verdict_valid;
  klt_fverdict_t verdict_head;
  logic verdict_pop;
  logic [$clog2(FrameSlots+1)-1:0] start_count;
  logic [VerdictCountW-1:0] verdict_count;
  logic verdicts_paired;

  logic word_valid_q;
  klt_fword_t word_q;
  klt_fstart_t start_q;
  logic verdict_valid_q;
  klt_fverdict_t verdict_q;

  assign available = write_ptr_q != read_ptr_q;
  assign at_eof = at_eof_q;
  assign verdicts_paired = verdict_count >= VerdictCountW'(verdicts_owed_q);
  assign may_start = gap_q == '0 && spacing_q == '0 && start_valid && verdicts_paired;
  assign issue = available && (in_frame_q || may_start);

  always_comb begin
    bank_re = '0;
    bank_re[read_ptr_q[1:0]] = issue;
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    klt_ram_1r1w #(
        .Depth  (BankDepth),
        .Width  (WordW),
        .Latency(ReadLatency)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank]),
        .re_i   (bank_re[bank]),
        .raddr_i(read_ptr_q[AddrW-1:2]),
        .rdata_o(bank_rdata[bank])
    );

    // eof flags beside the ram, so the reader sees a frame end when it starts the word
    always_ff @(posedge clk_i) begin
      if (bank_we[bank]) eof_map_q[bank][bank_waddr[bank]] <= bank_wdata[bank].eof;
    end
  end

  // The eof flag of the word at the read pointer is kept in a register. Both candidates for the
  // next cycle are looked up from the map, with this cycle's writes forwarded, and the start
  // decision only picks one of them.
  assign next_address = read_ptr_q[AddrW-1:0] + 1'b1;

  function automatic logic eof_of(
      logic [AddrW-1:0] address, logic [Banks-1:0] we, logic [Banks-1:0][BankAddrW-1:0] waddr,
      klt_fword_t [Banks-1:0] wdata, logic [Banks-1:0][BankDepth-1:0] map);
    logic [1:0] bank;
    bank = address[1:0];
    if (we[bank] && waddr[bank] == address[AddrW-1:2]) return wdata[bank].eof;
    return map[bank][address[AddrW-1:2]];
  endfunction

  assign eof_here = eof_of(read_ptr_q[AddrW-1:0], bank_we, bank_waddr, bank_wdata, eof_map_q);
  assign eof_next = eof_of(next_address, bank_we, bank_waddr, bank_wdata, eof_map_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) at_eof_q <= 1'b0;
    else at_eof_q <= issue ? eof_next : eof_here;
  end

  // start records and verdicts
  klt_fifo #(
      .Width($bits(klt_fstart_t)),
      .Depth(FrameSlots)
  ) u_starts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(start_push_i),
      .push_ready_o(start_room),
      .push_data_i (start_i),
      .pop_valid_o (start_valid),
      .pop_ready_i (start_pop),
      .pop_data_o  (start_head),
      .count_o     (start_count)
  );

  klt_fifo #(
      .Width($bits(klt_fverdict_t)),
      .Depth(FrameSlots)
  ) u_verdicts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(verdict_push_i),
      .push_ready_o(verdict_room),
      .push_data_i (verdict_i),
      .pop_valid_o (verdict_valid),
      .pop_ready_i (verdict_pop),
      .pop_data_o  (verdict_head),
      .count_o     (verdict_count)
  );

  // The start record leaves its fifo only after its sof word has been presented, because the
  // watermark hint keeps the key up to the cycle after.
  assign start_pop = word_valid_q && word_q.sof;
  assign eof_now = word_valid_q && word_q.eof;
  assign verdict_pop = verdict_valid && (eofs_shown_q != '0 || eof_now);

  // pointers and figures; the words written and not yet started are kept beside the pointers
  logic [SlotW-1:0] slots_kept;

  assign slots_kept = slots_q - SlotW'(verdict_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      queued_q <= '0;
      slots_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PtrW'(write_count);
      if (issue) read_ptr_q <= read_ptr_q + 1'b1;
      queued_q <= queued_q + FillW'(write_count) - FillW'(issue);
      slots_q  <= place_i ? slots_kept + 1'b1 : slots_kept;
    end
  end

  // reader state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      gap_q <= '0;
      spacing_q <= '0;
      verdicts_owed_q <= '0;
      eofs_shown_q <= '0;
      reading_q <= '0;
      read_bank_q <= '0;
    end else begin
      if (issue) in_frame_q <= !at_eof;
      if (issue && at_eof) gap_q <= 2'(GapCycles);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;
      if (issue && !in_frame_q) spacing_q <= 4'(SofSpacing - 1);
      else if (spacing_q != '0) spacing_q <= spacing_q - 1'b1;
      verdicts_owed_q <= verdicts_owed_q + 2'(issue && at_eof) - 2'(verdict_pop);
      eofs_shown_q <= eofs_shown_q + 2'(eof_now) - 2'(verdict_pop);
      reading_q[0] <= issue;
      read_bank_q[0] <= read_ptr_q[1:0];
      for (int stage = 1; stage < ReadLatency; stage++) begin
        reading_q[stage]   <= reading_q[stage-1];
        read_bank_q[stage] <= read_bank_q[stage-1];
      end
    end
  end

  // parser outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_q <= '0;
      start_q <= '0;
      verdict_valid_q <= 1'b0;
      verdict_q <= '0;
    end else begin
      word_valid_q <= reading_q[ReadLatency-1];
      if (reading_q[ReadLatency-1]) begin
        word_q <= bank_rdata[read_bank_q[ReadLatency-1]];
        if (bank_rdata[read_bank_q[ReadLatency-1]].sof) start_q <= start_head;
      end
      verdict_valid_q <= verdict_pop;
      if (verdict_pop) verdict_q <= verdict_head;
    end
  end

  assign used_o = queued_q;
  // the used figure counts a word out when its read starts, the wait figure when it is presented
  assign waiting_o = queued_q + FillW'(reading_q[0]) + FillW'(reading_q[ReadLatency-1]) +
      FillW'(word_valid_q);
  assign slots_o = slots_q;
  assign head_valid_o = start_valid;
  assign head_key_o = start_head.key;
  assign word_valid_o = word_valid_q;
  assign word_o = word_q;
  assign start_o = start_q;
  assign verdict_valid_o = verdict_valid_q;
  assign verdict_o = verdict_q;

  logic unused_counts;
  assign unused_counts = ^start_count;

`ifndef SYNTHESIS
  a_eof_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      available |-> at_eof_q == eof_map_q[read_ptr_q[1:0]][read_ptr_q[AddrW-1:2]]);

  // reservation and ring
  a_queued_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queued_q <= FillW'(Words));
  a_queued_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      FillW'(write_ptr_q - read_ptr_q) == queued_q);
  a_slots_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_q <= SlotW'(FrameSlots));

  // fifo handshakes
  a_start_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_push_i |-> start_room);
  a_start_follows_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) place_i |=> start_push_i);
  a_verdict_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_push_i |-> verdict_room);
  a_start_for_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_pop |-> start_valid);
  // a frame leaves in consecutive cycles, and its verdict comes after its eof and before the next
  logic in_frame_out_q;
  logic [1:0] verdicts_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_out_q <= 1'b0;
      verdicts_due_q <= '0;
    end else begin
      if (reading_q[ReadLatency-1]) in_frame_out_q <= !bank_rdata[read_bank_q[ReadLatency-1]].eof;
      verdicts_due_q <= verdicts_due_q + 2'(eof_now) - 2'(verdict_valid_q);
    end
  end

  a_sof_only_at_frame_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reading_q[ReadLatency-1] |-> bank_rdata[read_bank_q[ReadLatency-1]].sof == !in_frame_out_q);
  a_no_underflow_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_frame_q |-> available);
  a_words_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_q && !word_q.eof |=> word_valid_q && !word_q.sof);
  a_gap_after_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_q && word_q.eof |=> !word_valid_q);
  a_sof_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_q && word_q.sof |=> !(word_valid_q && word_q.sof) [* SofSpacing - 1]);
  a_verdict_after_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid_q |-> verdicts_due_q != '0);
  a_verdict_before_next_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_q && word_q.sof |-> verdicts_due_q == 2'(verdict_valid_q));
  a_owed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      verdicts_owed_q <= 2'd2 && eofs_shown_q <= verdicts_owed_q);
  a_issue_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> available);

  // bank steering and ring layout
  if (Banks != 4) begin : g_banks_check
    $error("the bank and lane indices are two bits wide, so GroupLanes must be 4, not %0d", Banks);
  end
  if (Words != 2 ** AddrW || Words % Banks != 0) begin : g_ring_check
    $error("DealBufBytes / 8 = %0d must be a power of two and a multiple of %0d", Words, Banks);
  end

  // The wait figure adds the first and the last read stage, so a one-cycle read would count a
  // word twice.
  if (ReadLatency != 2) begin : g_read_latency_check
    $error("the wait figure needs bank reads of two cycles, not %0d", ReadLatency);
  end
`endif

endmodule
