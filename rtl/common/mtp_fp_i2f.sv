// Signed 48-bit integer to IEEE single times 2^-scale, round to nearest even.
// The first stage takes the magnitude with a carry-select negation, the second
// normalizes it, and the third rounds and packs. Every result is normal, because
// the exponent stays between 64 and 175.
module mtp_fp_i2f
  import mtp_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [AccW-1:0] a,
    input  logic        [     5:0] scale,
    output logic                   out_valid,
    output mtp_fp_t                result
);

  localparam int unsigned Latency = 3;
  localparam int unsigned WideExpW = 10;
  localparam int unsigned SigW = 24;
  localparam int unsigned HalfW = AccW / 2;
  localparam int unsigned CountW = $clog2(AccW);
  localparam int unsigned ScaleW = 6;
  localparam logic signed [WideExpW-1:0] ExpTop = WideExpW'(127 + AccW - 1);

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  // Stage 1: magnitude, each half negated on its own
  logic [HalfW-1:0] neg_low;
  logic [HalfW-1:0] neg_high;
  logic low_zero;
  logic sign_q[2];
  logic [ScaleW-1:0] scale_q[2];
  logic [AccW-1:0] mag_q;

  assign neg_low  = ~a[HalfW-1:0] + HalfW'(1);
  assign low_zero = a[HalfW-1:0] == '0;
  assign neg_high = ~a[AccW-1:HalfW] + HalfW'(low_zero);

  always_ff @(posedge clk) begin
    sign_q[0]  <= a[AccW-1];
    scale_q[0] <= scale;
    mag_q      <= a[AccW-1] ? {neg_high, neg_low} : a;
    sign_q[1]  <= sign_q[0];
    scale_q[1] <= scale_q[0];
  end

  // Stage 2: normalize
  logic [CountW-1:0] lead_zeros;
  logic [AccW-1:0] norm_q;
  logic [CountW-1:0] lead_zeros_q;
  logic zero_q;

  always_comb begin
    lead_zeros = '0;
    for (int k = 0; k < AccW; k++) begin
      if (mag_q[k]) begin
        lead_zeros = CountW'(AccW - 1 - k);
      end
    end
  end

  always_ff @(posedge clk) begin
    norm_q <= mag_q << lead_zeros;
    lead_zeros_q <= lead_zeros;
    zero_q <= mag_q == '0;
  end

  // Stage 3: round and pack
  logic signed [WideExpW-1:0] exp_norm;
  mtp_fp_t result_d;

  assign exp_norm = ExpTop - WideExpW'(lead_zeros_q) - WideExpW'(scale_q[1]);

  mtp_fp_round u_round (
      .sign         (sign_q[1]),
      .exp          (exp_norm),
      .sig          (norm_q[AccW-1-:SigW]),
      .round_bit    (norm_q[AccW-SigW-1]),
      .sticky       (norm_q[AccW-SigW-2:0] != '0),
      .special      (zero_q),
      .special_value('0),
      .result       (result_d)
  );

  always_ff @(posedge clk) begin
    result <= result_d;
  end

  assign out_valid = valid_q[Latency-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(result));
`endif

endmodule
