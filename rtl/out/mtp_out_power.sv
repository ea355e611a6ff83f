// Peak and average power detectors of one chain, fed with the gain-scaled pair
// before the ramp. A lead in wide mode also takes the partner's two sample powers
// from the link, so both detectors see all four samples of a clock. The average
// detector sums sample powers over blocks of 2^window clocks counted from reset and
// compares the block sum with a limit that already holds the threshold shifted up.
module mtp_out_power
  import mtp_pkg::*;
#(
    // Clocks from this unit's input to the DAC port, so that blocks are counted in DAC clocks
    parameter int unsigned PortOffset = 4
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input mtp_pair_t       pair,
    // The pair at the input counts the other half's powers
    input logic            wide,
    input logic      [3:0] window,
    input logic            protect,

    // Peak threshold of the pair three clocks after the input, and the block limit of the
    // pair four clocks after it (see mtp_out)
    input logic [                   31:0] peak_threshold,
    input logic [mtp_out_pkg::LimitW-1:0] avg_limit,

    // Sample powers of this half toward the other half, and the other half's
    output logic [1:0][mtp_out_pkg::LinkPowerW-1:0] power,
    input  logic [1:0][mtp_out_pkg::LinkPowerW-1:0] remote_power,

    output logic peak_event,
    output logic avg_event
);

  localparam int unsigned Rails = 4;
  localparam int unsigned SquareW = 2 * SampleW - 1;
  localparam int unsigned PowerW = mtp_out_pkg::LinkPowerW;
  localparam int unsigned LowW = 32;
  localparam int unsigned CarryW = 2;
  localparam int unsigned HighW = mtp_out_pkg::LimitW - LowW;
  localparam int unsigned ClockW = 15;

  typedef logic [SquareW-1:0] square_t;
  typedef logic [PowerW-1:0] power_t;
  typedef logic [PowerW:0] pair_power_t;
  typedef logic [ClockW-1:0] clock_t;

  typedef struct packed {
    logic last;
    logic protect;
  } block_t;

  // The reset configuration has window 0, under which every clock ends a block
  localparam block_t BlockReset = '{last: 1'b1, protect: 1'b0};

  // Block position
  // The counter reads the DAC clock of the pair at the input, which is
  // PortOffset clocks ahead of this clock. Every window divides 2^ClockW.
  clock_t clock_q;
  clock_t window_mask;
  block_t block_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_q <= clock_t'(PortOffset);
    end else begin
      clock_q <= clock_q + 1'b1;
    end
  end

  assign window_mask = ~(clock_t'('1) << window);
  assign block_in = '{last: (clock_q & window_mask) == window_mask, protect: protect};

  // Squares
  square_t square_q[Rails];
  block_t  block_square_q;
  logic    wide_square_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < Rails; r++) square_q[r] <= '0;
      block_square_q <= BlockReset;
      wide_square_q  <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < Rails; r++) begin
        square_q[r] <=
            square_t'($signed(pair[r*SampleW+:SampleW]) * $signed(pair[r*SampleW+:SampleW]));
      end
      block_square_q <= block_in;
      wide_square_q  <= wide;
    end
  end

  // Sample powers
  power_t sample_power_q[2];
  block_t block_power_q;
  logic   wide_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_power_q[0] <= '0;
      sample_power_q[1] <= '0;
      block_power_q     <= BlockReset;
      wide_power_q      <= 1'b0;
    end else begin
      sample_power_q[0] <= power_t'(square_q[0]) + power_t'(square_q[1]);
      sample_power_q[1] <= power_t'(square_q[2]) + power_t'(square_q[3]);
      block_power_q     <= block_square_q;
      wide_power_q      <= wide_square_q;
    end
  end

  assign power = {sample_power_q[1], sample_power_q[0]};

  // Four sample powers of the clock
  // The other half's powers cross the link in this stage, so ours wait one clock to
  // meet them. We add our own two meanwhile, which keeps the block sum stage down to
  // four operands. The partner's powers are zero unless the pair is wide.
  power_t      four_q       [4];
  pair_power_t own_sum_q;
  block_t      block_four_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < 4; s++) four_q[s] <= '0;
      own_sum_q    <= '0;
      block_four_q <= BlockReset;
    end else begin
      four_q[0]    <= sample_power_q[0];
      four_q[1]    <= sample_power_q[1];
      four_q[2]    <= wide_power_q ? remote_power[0] : '0;
      four_q[3]    <= wide_power_q ? remote_power[1] : '0;
      own_sum_q    <= pair_power_t'(sample_power_q[0]) + pair_power_t'(sample_power_q[1]);
      block_four_q <= block_power_q;
    end
  end

  // Peak compare
  logic peak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= 1'b0;
    end else begin
      peak_q <= block_four_q.protect &&
          ((four_q[0] > peak_threshold) || (four_q[1] > peak_threshold) ||
           (four_q[2] > peak_threshold) || (four_q[3] > peak_threshold));
    end
  end

  assign peak_event = peak_q;

  // Block sum
  // The low half, our pair sum and the two remote powers meet in a 4:2 compressor ahead
  // of one 34-bit adder. Its carries reach the high half one clock later, so the sum so
  // far is {high_q + carry_q, low_q}. After a block's last pair the next pair starts from
  // zero.
  logic   [LowW+CarryW-1:0] low_sum;
  logic   [       LowW-1:0] low_q;
  logic   [     CarryW-1:0] carry_q;
  logic   [      HighW-1:0] high_q;
  logic   [      HighW-1:0] high_total;
  block_t                   block_sum_q;

  assign high_total = high_q + HighW'(carry_q);
  assign low_sum = (block_sum_q.last ? '0 : (LowW + CarryW)'(low_q)) +
      (LowW + CarryW)'(own_sum_q) + (LowW + CarryW)'(four_q[2]) + (LowW + CarryW)'(four_q[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q       <= '0;
      carry_q     <= '0;
      high_q      <= '0;
      block_sum_q <= BlockReset;
    end else begin
      low_q       <= low_sum[LowW-1:0];
      carry_q     <= low_sum[LowW+:CarryW];
      high_q      <= block_sum_q.last ? '0 : high_total;
      block_sum_q <= block_four_q;
    end
  end

  // Average compare
  // S > limit, taken as a compare of the high halves and one of the low halves.
  logic                           high_above;
  logic                           high_equal;
  logic                           low_above;
  logic [mtp_out_pkg::LimitW-1:0] limit;
  logic                           avg_q;

  assign limit      = avg_limit;
  assign high_above = high_total > limit[LowW+:HighW];
  assign high_equal = high_total == limit[LowW+:HighW];
  assign low_above  = low_q > limit[LowW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_q <= 1'b0;
    end else begin
      avg_q <= block_sum_q.last && block_sum_q.protect && (high_above || (high_equal && low_above));
    end
  end

  assign avg_event = avg_q;

`ifndef SYNTHESIS
  // A block never spans more than 2^ClockW clocks of four powers below 2^31 each
  a_high_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) high_q <= HighW'(1 << (HighW - 1)));

  a_sample_power_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sample_power_q[0] <= power_t'(1 << (PowerW - 1))) &&
      (sample_power_q[1] <= power_t'(1 << (PowerW - 1))));
`endif

endmodule
