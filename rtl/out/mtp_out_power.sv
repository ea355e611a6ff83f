// Peak and average power detectors of one chain, fed with the gain-scaled pair
// before the ramp. The peak detector compares each sample's power with its
// threshold, and the average detector sums pair powers over blocks of 2^window
// clocks counted from reset and compares the shifted block sum at each block end.
// The 48-bit block sum is kept as a 32-bit low half and a 16-bit high half that
// takes the low half's carry one clock later, so no add is wider than 32 bits.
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

    input mtp_pair_t        pair,
    input logic      [ 3:0] window,
    input logic             protect,
    // Thresholds that apply to the pair at each compare, which took the input two
    // clocks (peak) and six clocks (average) earlier
    input logic      [31:0] peak_threshold,
    input logic      [31:0] avg_threshold,

    output logic peak_event,
    output logic avg_event
);

  localparam int unsigned Rails = 4;
  localparam int unsigned SquareW = 2 * SampleW - 1;
  localparam int unsigned PowerW = 32;
  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = 16;
  localparam int unsigned SumW = LowW + HighW;
  localparam int unsigned ClockW = 15;

  typedef logic signed [SampleW-1:0] rail_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic [PowerW-1:0] power_t;
  typedef logic [ClockW-1:0] clock_t;

  typedef struct packed {
    logic       last;
    logic [3:0] window;
    logic       protect;
  } block_t;

  // The reset configuration has window 0, under which every clock ends a block
  localparam block_t BlockReset = '{last: 1'b1, window: '0, protect: 1'b0};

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
  assign block_in = '{
          last: (clock_q & window_mask) == window_mask,
          window: window,
          protect: protect
      };

  // Squares
  square_t square_q[Rails];
  block_t block_square_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < Rails; r++) square_q[r] <= '0;
      block_square_q <= BlockReset;
    end else begin
      for (int unsigned r = 0; r < Rails; r++) begin
        square_q[r] <=
            square_t'($signed(pair[r*SampleW+:SampleW]) * $signed(pair[r*SampleW+:SampleW]));
      end
      block_square_q <= block_in;
    end
  end

  // Sample powers
  power_t sample_power_q[2];
  block_t block_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_power_q[0] <= '0;
      sample_power_q[1] <= '0;
      block_power_q     <= BlockReset;
    end else begin
      sample_power_q[0] <= power_t'(square_q[0]) + power_t'(square_q[1]);
      sample_power_q[1] <= power_t'(square_q[2]) + power_t'(square_q[3]);
      block_power_q     <= block_square_q;
    end
  end

  // Peak compare and pair power
  logic   [PowerW:0] pair_power_q;
  logic              peak_q;
  block_t            block_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_power_q <= '0;
      peak_q       <= 1'b0;
      block_pair_q <= BlockReset;
    end else begin
      pair_power_q <= {1'b0, sample_power_q[0]} + {1'b0, sample_power_q[1]};
      peak_q <= block_power_q.protect &&
          ((sample_power_q[0] > peak_threshold) || (sample_power_q[1] > peak_threshold));
      block_pair_q <= block_power_q;
    end
  end

  assign peak_event = peak_q;

  // Low half of the block sum
  // After a block's last pair the next pair starts from zero.
  logic   [  LowW:0] low_sum;
  logic   [LowW-1:0] low_q;
  logic              carry_q;
  logic              top_q;
  block_t            block_low_q;

  assign low_sum = (block_low_q.last ? '0 : {1'b0, low_q}) + {1'b0, pair_power_q[LowW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q       <= '0;
      carry_q     <= 1'b0;
      top_q       <= 1'b0;
      block_low_q <= BlockReset;
    end else begin
      low_q       <= low_sum[LowW-1:0];
      carry_q     <= low_sum[LowW];
      top_q       <= pair_power_q[PowerW];
      block_low_q <= block_pair_q;
    end
  end

  // High half, one clock behind
  logic   [HighW-1:0] high_q;
  logic   [ LowW-1:0] low_total_q;
  block_t             block_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q       <= '0;
      low_total_q  <= '0;
      block_high_q <= BlockReset;
    end else begin
      high_q <= (block_high_q.last ? '0 : high_q) + HighW'(carry_q) + HighW'(top_q);
      low_total_q <= low_q;
      block_high_q <= block_low_q;
    end
  end

  // Shift to the mean sample power
  logic [SumW-1:0] mean_q;
  logic            mean_last_q;
  logic            mean_protect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_q         <= '0;
      mean_last_q    <= 1'b1;
      mean_protect_q <= 1'b0;
    end else begin
      mean_q         <= {high_q, low_total_q} >> (block_high_q.window + 1'b1);
      mean_last_q    <= block_high_q.last;
      mean_protect_q <= block_high_q.protect;
    end
  end

  // Average compare
  logic avg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_q <= 1'b0;
    end else begin
      avg_q <= mean_last_q && mean_protect_q &&
          ((mean_q[SumW-1:PowerW] != '0) || (mean_q[PowerW-1:0] > avg_threshold));
    end
  end

  assign avg_event = avg_q;

`ifndef SYNTHESIS
  // A block never spans more than 2^ClockW pairs, so the high half cannot wrap
  a_high_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) high_q <= HighW'(1 << (HighW - 1)));

  a_sample_power_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sample_power_q[0] <= power_t'(1 << (PowerW - 1))) &&
      (sample_power_q[1] <= power_t'(1 << (PowerW - 1))));
`endif

endmodule
