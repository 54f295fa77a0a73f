module klt_fe100_crc
  import klt_pkg::*;
  import klt_crc_pkg::*;
  import klt_fe100_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic [GroupLanes-1:0][8*LaneBytes-1:0] data_i,
    input  logic [GroupLanes-1:0]                  valid_i,
    input  logic [GroupLanes-1:0]                  is_new_i,
    input  logic [GroupLanes-1:0][   BytePosW-1:0] nbytes_i,
    input  logic [  LaneIdxW-1:0]                  old_lane_i,
    input  logic [  BytePosW-1:0]                  old_nbytes_i,
    input  logic [  LaneIdxW-1:0]                  new_lane_i,
    input  logic [  BytePosW-1:0]                  new_nbytes_i,
    input  logic [  LaneIdxW-1:0]                  start_lane_i,
    input  logic                                   new_open_i,
    output logic                                   old_match_o,
    output logic                                   new_match_o
);

  localparam int unsigned WordW = 8 * WordBytes;
  localparam int unsigned LaneW = 8 * LaneBytes;

  typedef logic [31:0] crc_t;

  // The functions below only build constants at elaboration, so they are kept out of line
  // coverage.
  // verilator coverage_off
  // rows of the linear maps over one whole word: output bit k is the parity of the masked input
  function automatic logic [31:0][31:0] state_rows();
    logic [31:0][31:0] rows;
    crc_t column;
    for (int p = 0; p < 32; p++) begin
      column = crc32_bytes(crc_t'(1) << p, '0, WordBytes);
      for (int k = 0; k < 32; k++) rows[k][p] = column[k];
    end
    return rows;
  endfunction

  function automatic logic [31:0][WordW-1:0] data_rows();
    logic [31:0][WordW-1:0] rows;
    crc_t column;
    for (int p = 0; p < WordW; p++) begin
      column = crc32_bytes('0, WordW'(1) << p, WordBytes);
      for (int k = 0; k < 32; k++) rows[k][p] = column[k];
    end
    return rows;
  endfunction

  // A frame that starts at lane s is taken as a whole word whose first s lanes are zero, from
  // the state that those zeros turn into the initial value, so a start needs only a constant.
  function automatic logic [GroupLanes-1:0][31:0] start_states();
    logic [GroupLanes-1:0][31:0] states;
    for (int b = 0; b < GroupLanes; b++) begin
      states[b] = crc32_bytes(CrcInit, '0, LaneBytes * (GroupLanes - 1 - b));
    end
    return states;
  endfunction

  // The last word is taken whole with its bytes after the frame zeroed. Those z zero bytes turn
  // the residue into its own constant, so the check compares against the one for z.
  function automatic logic [WordBytes-1:0][31:0] residues();
    logic [WordBytes-1:0][31:0] values;
    for (int z = 0; z < WordBytes; z++) values[z] = crc32_bytes(CrcResidue, '0, z);
    return values;
  endfunction

  // verilator coverage_on

  localparam logic [31:0][31:0] StateRows = state_rows();
  localparam logic [31:0][WordW-1:0] DataRows = data_rows();
  localparam logic [GroupLanes-1:0][31:0] StartStates = start_states();
  localparam logic [WordBytes-1:0][31:0] Residues = residues();

  function automatic logic [PadW-1:0] pad_bytes(logic [LaneIdxW-1:0] lane,
                                                logic [BytePosW-1:0] nbytes);
    return PadW'(LaneBytes * (GroupLanes - 1 - int'(lane)) + (LaneBytes - int'(nbytes)));
  endfunction

  // data terms of each lane, bytes outside the frame zeroed
  logic [GroupLanes-1:0][LaneW-1:0] masked;
  logic [GroupLanes-1:0][31:0] lane_term;
  crc_t old_data;
  crc_t new_data;

  always_comb begin
    for (int i = 0; i < GroupLanes; i++) begin
      for (int k = 0; k < LaneBytes; k++) begin
        masked[i][8*k+:8] = (valid_i[i] && BytePosW'(k) < nbytes_i[i]) ? data_i[i][8*k+:8] : 8'h00;
      end
      for (int k = 0; k < 32; k++) begin
        lane_term[i][k] = ^(masked[i] & DataRows[k][LaneW*i+:LaneW]);
      end
    end
    old_data = '0;
    new_data = '0;
    for (int i = 0; i < GroupLanes; i++) begin
      if (is_new_i[i]) new_data = new_data ^ lane_term[i];
      else old_data = old_data ^ lane_term[i];
    end
  end

  crc_t old_data_q;
  crc_t new_data_q;
  logic [LaneIdxW-1:0] start_lane_q;
  logic new_open_q;
  logic [PadW-1:0] old_pad_q;
  logic [PadW-1:0] new_pad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_data_q <= '0;
      new_data_q <= '0;
      start_lane_q <= '0;
      new_open_q <= 1'b0;
      old_pad_q <= '0;
      new_pad_q <= '0;
    end else begin
      old_data_q <= old_data;
      new_data_q <= new_data;
      start_lane_q <= start_lane_i;
      new_open_q <= new_open_i;
      old_pad_q <= pad_bytes(old_lane_i, old_nbytes_i);
      new_pad_q <= pad_bytes(new_lane_i, new_nbytes_i);
    end
  end

  // word loop: the state of the frame open before the word, or the start constant
  crc_t crc_q;
  crc_t advanced;
  crc_t old_crc;
  crc_t new_crc;

  always_comb begin
    for (int k = 0; k < 32; k++) advanced[k] = ^(crc_q & StateRows[k]);
  end

  assign old_crc = advanced ^ old_data_q;
  assign new_crc = StartStates[start_lane_q] ^ new_data_q;

  crc_t old_crc_q;
  crc_t new_crc_q;
  crc_t old_residue_q;
  crc_t new_residue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
      old_crc_q <= '0;
      new_crc_q <= '0;
      old_residue_q <= '0;
      new_residue_q <= '0;
    end else begin
      crc_q <= new_open_q ? new_crc : old_crc;
      old_crc_q <= old_crc;
      new_crc_q <= new_crc;
      old_residue_q <= Residues[old_pad_q];
      new_residue_q <= Residues[new_pad_q];
    end
  end

  // residue check
  assign old_match_o = old_crc_q == old_residue_q;
  assign new_match_o = new_crc_q == new_residue_q;

`ifndef SYNTHESIS
  a_new_lanes_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (is_new_i & ~valid_i) == '0);
  a_new_lanes_above_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_new_i != '0 |-> is_new_i >= (GroupLanes'(1) << start_lane_i));
`endif

endmodule
