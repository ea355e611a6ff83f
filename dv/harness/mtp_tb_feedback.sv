// Observation receiver model of the top-level testbench
//
// In file mode we play 57-bit words {valid, Q1, I1, Q0, I0} one per clock. In
// loopback mode we take the DAC pair of the chain on obs_sel, delay it by a
// whole number of samples, apply a complex gain, shift to 14 bits with
// rounding, add noise, clip and drop clocks from a mask.
module mtp_tb_feedback
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4,
    parameter int unsigned Depth     = 65536,
    parameter int unsigned RingDepth = 2048,
    parameter int unsigned FileNameW = 2048
) (
    input  logic                                clk,
    input  logic        [           31:0]       cycle,
    input  logic        [  FileNameW-1:0]       file_name,
    input  logic                                load_words,
    input  logic                                load_noise,
    input  logic                                load_drops,
    input  logic                                start,
    input  logic        [           31:0]       argument,
    input  logic        [           10:0]       delay,
    input  logic signed [           15:0]       gain_i,
    input  logic signed [           15:0]       gain_q,
    input  logic        [            5:0]       shift,
    input  logic        [  NumChains-1:0][63:0] dac_data,
    input  logic        [  NumChains-1:0]       dac_valid,
    input  logic        [  ChainIdxW-1:0]       obs_sel,
    output logic        [4*FeedbackW-1:0]       fb_data,
    output logic                                fb_valid,
    output logic        [           31:0]       start_cycle
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RingAddrW = $clog2(RingDepth);
  localparam int unsigned WordW = 4 * FeedbackW;
  localparam logic signed [39:0] RailMax = 40'sd8191;
  localparam logic signed [39:0] RailMin = -40'sd8192;

  typedef enum logic [1:0] {
    ModeOff      = 2'd0,
    ModeFile     = 2'd1,
    ModeFileLoop = 2'd2,
    ModeLoopback = 2'd3
  } mode_e;

  logic        [      WordW:0] words         [    Depth];
  logic        [         63:0] noise         [    Depth];
  logic                        drops         [    Depth];
  logic        [         63:0] ring          [RingDepth];
  logic        [RingAddrW-1:0] write_pointer;

  mode_e                       mode;
  logic        [         31:0] word_count;
  logic        [         31:0] noise_length;
  logic        [         31:0] drop_length;
  logic        [         31:0] word_index;
  logic        [         31:0] noise_index;
  logic        [         31:0] drop_index;
  logic                        first;

  logic        [         63:0] source;
  logic        [         63:0] delayed;
  logic        [         63:0] noise_word;
  logic        [    WordW-1:0] loop_data;
  logic                        dropped;
  logic signed [         39:0] wide_gain_i;
  logic signed [         39:0] wide_gain_q;

  // Control state belongs to the receiver, not to the design, so a design
  // reset leaves it running.
  initial begin
    mode         = ModeOff;
    word_count   = '0;
    noise_length = '0;
    drop_length  = '0;
    word_index   = '0;
    noise_index  = '0;
    drop_index   = '0;
    first        = 1'b0;
    start_cycle  = '1;
  end

  // Memory loads
  always @(posedge clk) begin
    if (load_words) $readmemh(file_name, words);
    if (load_noise) $readmemh(file_name, noise);
    if (load_drops) $readmemh(file_name, drops);
  end

  // Lengths and mode
  always @(posedge clk) begin
    if (load_words) word_count <= argument;
    if (load_noise) noise_length <= argument;
    if (load_drops) drop_length <= argument;

    if (start) begin
      mode        <= mode_e'(argument[1:0]);
      word_index  <= '0;
      noise_index <= '0;
      drop_index  <= '0;
      first       <= 1'b1;
      start_cycle <= '1;
    end else if (mode != ModeOff) begin
      if (first) start_cycle <= cycle;
      first       <= 1'b0;
      word_index  <= word_index + 32'd1;
      noise_index <= (noise_index + 32'd1 >= noise_length) ? '0 : noise_index + 32'd1;
      drop_index  <= (drop_index + 32'd1 >= drop_length) ? '0 : drop_index + 32'd1;
      if (mode == ModeFile && word_index + 32'd1 >= word_count) mode <= ModeOff;
      if (mode == ModeFileLoop && word_index + 32'd1 >= word_count) word_index <= '0;
    end
  end

  // Delay line
  always_comb begin
    source = '0;
    for (int unsigned c = 0; c < NumChains; c++) begin
      if (obs_sel == ChainIdxW'(c) && dac_valid[c]) source = dac_data[c];
    end
  end

  always @(posedge clk) begin
    ring[write_pointer] <= source;
    write_pointer <= write_pointer + 1'b1;
  end

  function automatic logic [31:0] sample_ago(input logic [10:0] clocks, input logic half);
    logic [63:0] pair;
    pair = (clocks == 0) ? source : ring[write_pointer-clocks[RingAddrW-1:0]];
    return half ? pair[63:32] : pair[31:0];
  endfunction

  // Lane j shows the sample delay samples before its own, which is in the pair
  // (delay + 1 - j) / 2 clocks back.
  assign delayed = {
    sample_ago({1'b0, delay[10:1]}, !delay[0]),
    sample_ago(11'(({1'b0, delay} + 12'd1) >> 1), delay[0])
  };

  // Gain, shift, noise and clip
  function automatic logic [FeedbackW-1:0] rail(input logic signed [39:0] product,
                                                input logic signed [15:0] additive);
    logic signed [39:0] bias;
    logic signed [39:0] value;
    bias  = (shift == 0) ? 40'sd0 : (40'sd1 <<< (shift - 6'd1));
    value = ((product + bias) >>> shift) + 40'(additive);
    if (value > RailMax) value = RailMax;
    if (value < RailMin) value = RailMin;
    return value[FeedbackW-1:0];
  endfunction

  function automatic logic [2*FeedbackW-1:0] lane(input logic [31:0] sample,
                                                  input logic [31:0] additive);
    logic signed [39:0] in_i;
    logic signed [39:0] in_q;
    in_i = 40'($signed(sample[15:0]));
    in_q = 40'($signed(sample[31:16]));
    return {
      rail(in_i * wide_gain_q + in_q * wide_gain_i, $signed(additive[31:16])),
      rail(in_i * wide_gain_i - in_q * wide_gain_q, $signed(additive[15:0]))
    };
  endfunction

  assign wide_gain_i = 40'(gain_i);
  assign wide_gain_q = 40'(gain_q);
  assign noise_word = (noise_length == 0) ? '0 : noise[noise_index[AddrW-1:0]];
  assign loop_data = {
    lane(delayed[63:32], noise_word[63:32]), lane(delayed[31:0], noise_word[31:0])
  };

  assign dropped = drop_length != 0 && drops[drop_index[AddrW-1:0]];

  // Output
  always_comb begin
    fb_data  = '0;
    fb_valid = 1'b0;
    case (mode)
      ModeOff: ;
      ModeFile, ModeFileLoop: begin
        fb_valid = words[word_index[AddrW-1:0]][WordW];
        fb_data  = words[word_index[AddrW-1:0]][WordW-1:0];
      end
      ModeLoopback: begin
        fb_valid = !dropped;
        fb_data  = dropped ? '0 : loop_data;
      end
      default: ;
    endcase
  end

endmodule
