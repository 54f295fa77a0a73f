module klt_dealer_classify
  import klt_pkg::*;
(
    input  klt_fwide_t [3:0] stage_i,
    output logic             frame_o,
    output logic             tcp_o,
    output logic       [1:0] hash_o
);

  localparam int unsigned HeaderWords = 11;

  // stage_i[3] holds the sof block, stages 2 to 0 the three cycles after it
  logic [1:0] sof_lane;

  always_comb begin
    frame_o  = 1'b0;
    sof_lane = '0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (stage_i[3].valid[lane] && stage_i[3].block[lane].sof) begin
        frame_o  = 1'b1;
        sof_lane = 2'(lane);
      end
    end
  end

  // The header is parsed once for every possible sof lane, side by side, and the sof lane only
  // picks a result, so the lane search stays off the parse path.
  logic [GroupLanes-1:0] lane_tcp;
  logic [GroupLanes-1:0][1:0] lane_hash;

  for (genvar lane = 0; lane < GroupLanes; lane++) begin : g_lane
    logic [HeaderWords-1:0][63:0] word_data;
    logic [HeaderWords-1:0] word_valid;
    logic [HeaderWords-1:0] word_eof;
    logic [HeaderWords-1:0][3:0] word_nbytes;

    for (genvar j = 0; j < HeaderWords; j++) begin : g_word
      localparam int unsigned Age = 3 - (lane + j) / GroupLanes;
      localparam int unsigned Position = (lane + j) % GroupLanes;
      assign word_data[j] = stage_i[Age].block[Position].data;
      assign word_valid[j] = stage_i[Age].valid[Position];
      assign word_eof[j] = stage_i[Age].block[Position].eof;
      assign word_nbytes[j] = stage_i[Age].block[Position].nbytes;
    end

    klt_dealer_header u_header (
        .word_data_i  (word_data),
        .word_valid_i (word_valid),
        .word_eof_i   (word_eof),
        .word_nbytes_i(word_nbytes),
        .tcp_o        (lane_tcp[lane]),
        .hash_o       (lane_hash[lane])
    );
  end

  assign tcp_o  = frame_o && lane_tcp[sof_lane];
  assign hash_o = lane_hash[sof_lane];

`ifndef SYNTHESIS
  if (GroupLanes != 4) begin : g_lanes_check
    $error("the sof lane and the hash are two bits wide, so GroupLanes must be 4, not %0d",
           GroupLanes);
  end
`endif

endmodule
