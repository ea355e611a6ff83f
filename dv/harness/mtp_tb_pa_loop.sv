// Block loop of the top-level testbench for a PA model in Python
//
// We collect the DAC pairs of the chain on obs_sel in blocks of Block clocks. At the end of
// each block the whole block is shown on block_out and block_count steps. The testbench
// answers within the same clock with the PA output on block_in and block_in_count, and the
// answer is played as the feedback Fixed clocks later, one pair per clock. The loop delay is
// therefore exactly Block + Fixed clocks.
module mtp_tb_pa_loop
  import mtp_pkg::*;
#(
    parameter  int unsigned NumChains = 4,
    parameter  int unsigned Block     = 128,
    parameter  int unsigned Fixed     = 4,
    localparam int unsigned OutW      = 72,
    localparam int unsigned InW       = 64
) (
    input  logic                             clk,
    input  logic                             start,
    input  logic                             stop,
    input  logic [  NumChains-1:0][    63:0] dac_data,
    input  logic [  NumChains-1:0]           dac_valid,
    input  logic [  ChainIdxW-1:0]           obs_sel,
    output logic [      Block-1:0][OutW-1:0] block_out,
    output logic [           31:0]           block_count,
    input  logic [      Block-1:0][ InW-1:0] block_in,
    input  logic [           31:0]           block_in_count,
    output logic                             active,
    output logic [           31:0]           late_count,
    output logic [4*FeedbackW-1:0]           fb_data,
    output logic                             fb_valid
);

  localparam int unsigned PosW = $clog2(Block);

  logic [Block-1:0][OutW-1:0] collect;
  logic [Block-1:0][ InW-1:0] playing;
  logic [ PosW-1:0]           position;
  logic [ PosW-1:0]           play_position;
  logic [     31:0]           load_countdown;
  logic                       play_valid;
  logic [     31:0]           expected;
  logic [     63:0]           source;
  logic                       source_valid;

  // The loop belongs to the testbench, so a design reset leaves it running.
  initial begin
    active         = 1'b0;
    block_count    = '0;
    late_count     = '0;
    position       = '0;
    play_position  = '0;
    load_countdown = '0;
    play_valid     = 1'b0;
    expected       = '0;
  end

  // Observed chain
  always_comb begin
    source       = '0;
    source_valid = 1'b0;
    for (int unsigned c = 0; c < NumChains; c++) begin
      if (obs_sel == ChainIdxW'(c)) begin
        source       = dac_valid[c] ? dac_data[c] : '0;
        source_valid = dac_valid[c];
      end
    end
  end

  // Collect
  always @(posedge clk) begin
    if (start) begin
      active         <= 1'b1;
      position       <= '0;
      play_valid     <= 1'b0;
      load_countdown <= '0;
      late_count     <= '0;
    end else if (stop) begin
      active     <= 1'b0;
      play_valid <= 1'b0;
    end else if (active) begin
      collect[position] <= {5'd0, obs_sel, source_valid, source};
      position <= position + 1'b1;
      if (position == PosW'(Block - 1)) begin
        block_out <= collect;
        block_out[Block-1] <= {5'd0, obs_sel, source_valid, source};
        block_count <= block_count + 32'd1;
        expected <= block_count + 32'd1;
        load_countdown <= 32'(Fixed);
      end
      if (load_countdown == 32'd1) begin
        playing <= block_in;
        play_position <= '0;
        play_valid <= block_in_count == expected;
        if (block_in_count != expected) late_count <= late_count + 32'd1;
      end else if (play_valid) begin
        play_position <= play_position + 1'b1;
      end
      if (load_countdown != 0) load_countdown <= load_countdown - 32'd1;
    end
  end

  // Feedback is the block word {valid, Q1, I1, Q0, I0}, and all zero until the first answer.
  assign fb_data  = play_valid ? playing[play_position][4*FeedbackW-1:0] : '0;
  assign fb_valid = play_valid && playing[play_position][4*FeedbackW];

endmodule
