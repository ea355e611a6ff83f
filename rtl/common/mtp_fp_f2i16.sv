// IEEE single to signed 16-bit integer, round to nearest even, saturating, NaN to zero
module mtp_fp_f2i16
  import mtp_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  mtp_fp_t                   a,
    output logic                      out_valid,
    output logic signed [SampleW-1:0] result
);

  localparam int unsigned Latency = 2;
  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned SigW = 24;
  localparam int unsigned FixW = 2 * SigW + 1;
  localparam int unsigned MagW = SampleW - 1;
  localparam int unsigned ShiftW = 5;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [ExpW-1:0] ExpHalf = ExpW'(126);
  localparam logic [ExpW-1:0] ExpSaturate = ExpW'(142);
  localparam logic signed [SampleW-1:0] MaxValue = 16'sh7fff;
  localparam logic signed [SampleW-1:0] MinValue = -16'sh8000;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], in_valid};
    end
  end

  // Stage 1: fixed point with round and sticky bits
  logic [ExpW-1:0] exp_in;
  logic [ShiftW-1:0] shift;
  logic [FixW-1:0] fixed;
  logic round_up;
  logic sign_q;
  logic nan_q;
  logic saturate_q;
  logic [MagW-1:0] mag_q;
  logic round_up_q;

  assign exp_in = a[FpW-2-:ExpW];
  // The binary point sits 23 - (e - 127) bits up, between 9 and 24 here
  assign shift = ShiftW'(ExpW'(150) - exp_in);
  assign fixed = {1'b1, a[FracW-1:0], {(SigW + 1) {1'b0}}} >> shift;
  assign round_up = fixed[SigW] && (fixed[SigW-1:0] != '0 || fixed[SigW+1]);

  always_ff @(posedge clk) begin
    sign_q <= a[FpW-1];
    nan_q <= exp_in == ExpMax && a[FracW-1:0] != '0;
    saturate_q <= exp_in >= ExpSaturate;
    if (exp_in < ExpHalf) begin
      mag_q <= '0;
      round_up_q <= 1'b0;
    end else begin
      mag_q <= fixed[SigW+1+:MagW];
      round_up_q <= round_up;
    end
  end

  // Stage 2: signed result
  logic [SampleW:0] rounded;

  // The negative result is ~mag + 1 - round_up, so one adder serves both signs.
  assign rounded = sign_q ? {2'b11, ~mag_q} + (SampleW + 1)'(!round_up_q) :
      {2'b00, mag_q} + (SampleW + 1)'(round_up_q);

  always_ff @(posedge clk) begin
    if (nan_q) begin
      result <= '0;
    end else if (saturate_q) begin
      result <= sign_q ? MinValue : MaxValue;
    end else if (!sign_q && rounded[SampleW-1]) begin
      result <= MaxValue;
    end else begin
      result <= rounded[SampleW-1:0];
    end
  end

  assign out_valid = valid_q[Latency-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(result));
`endif

endmodule
