// Final rounding and packing of an IEEE single result, shared by the fp units.
module mtp_fp_round
  import mtp_pkg::*;
#(
    localparam int unsigned SigW = 24,
    localparam int unsigned WideExpW = 10
) (
    input  logic                       sign,
    input  logic signed [WideExpW-1:0] exp,
    input  logic        [    SigW-1:0] sig,
    input  logic                       round_bit,
    input  logic                       sticky,
    input  logic                       special,
    input  mtp_fp_t                    special_value,
    output mtp_fp_t                    result
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = SigW - 1;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic signed [WideExpW-1:0] ExpOverflow = WideExpW'(255);

  logic round_up;
  logic [SigW:0] sig_round;
  logic signed [WideExpW-1:0] exp_final;

  assign round_up  = round_bit && (sticky || sig[0]);
  assign sig_round = {1'b0, sig} + (SigW + 1)'(round_up);
  assign exp_final = exp + WideExpW'(sig_round[SigW]);

  // The range is checked after rounding, so a carry can overflow to infinity
  // and a magnitude that rounds up to 2^-126 is kept.
  always_comb begin
    if (special) begin
      result = special_value;
    end else if (exp_final >= ExpOverflow) begin
      result = {sign, ExpMax, {FracW{1'b0}}};
    end else if (exp_final <= 0) begin
      result = {sign, {(FpW - 1) {1'b0}}};
    end else begin
      // A carry out of the rounding leaves the fraction at zero
      result = {sign, exp_final[ExpW-1:0], sig_round[FracW-1:0]};
    end
  end

endmodule
