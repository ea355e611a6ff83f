// Power sum of a pair stream, I^2 + Q^2 of every sample, final four clocks after the last pair
module mtp_obs_power
  import mtp_pkg::*;
#(
    localparam int unsigned PowerW = 48
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   valid,
    input  mtp_pair_t              pair,
    output logic      [PowerW-1:0] power
);

  localparam int unsigned SquareW = 2 * SampleW;
  localparam int unsigned LoW = 24;
  localparam int unsigned HiW = PowerW - LoW;
  localparam int unsigned CarryW = 2;

  logic [3:0][SquareW-1:0] square_q;
  logic square_valid_q;
  logic [1:0][SquareW-1:0] sample_power_q;
  logic sum_valid_q;
  logic [LoW-1:0] acc_lo_q;
  logic [HiW-1:0] acc_hi_q;
  logic [CarryW-1:0] carry_q;
  logic [LoW+CarryW-1:0] lo_sum;

  // Squares
  always_ff @(posedge clk) begin
    square_q[0] <= $unsigned(SquareW'(pair.s0.i * pair.s0.i));
    square_q[1] <= $unsigned(SquareW'(pair.s0.q * pair.s0.q));
    square_q[2] <= $unsigned(SquareW'(pair.s1.i * pair.s1.i));
    square_q[3] <= $unsigned(SquareW'(pair.s1.q * pair.s1.q));
  end

  // Sample powers
  always_ff @(posedge clk) begin
    sample_power_q[0] <= square_q[0] + square_q[1];
    sample_power_q[1] <= square_q[2] + square_q[3];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
    end else if (clear) begin
      square_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
    end else begin
      square_valid_q <= valid;
      sum_valid_q <= square_valid_q;
    end
  end

  // Split accumulator with the low carry folded in one clock later
  assign lo_sum = (LoW + CarryW)'(acc_lo_q) + (LoW + CarryW)'(sample_power_q[0][LoW-1:0]) +
      (LoW + CarryW)'(sample_power_q[1][LoW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_lo_q <= '0;
      acc_hi_q <= '0;
      carry_q <= '0;
      power <= '0;
    end else if (clear) begin
      acc_lo_q <= '0;
      acc_hi_q <= '0;
      carry_q <= '0;
      power <= '0;
    end else begin
      if (sum_valid_q) begin
        acc_lo_q <= lo_sum[LoW-1:0];
        carry_q <= lo_sum[LoW+:CarryW];
        acc_hi_q <= acc_hi_q + HiW'(sample_power_q[0][SquareW-1:LoW]) +
            HiW'(sample_power_q[1][SquareW-1:LoW]) + HiW'(carry_q);
      end else begin
        carry_q  <= '0;
        acc_hi_q <= acc_hi_q + HiW'(carry_q);
      end
      power <= {acc_hi_q + HiW'(carry_q), acc_lo_q};
    end
  end

endmodule
