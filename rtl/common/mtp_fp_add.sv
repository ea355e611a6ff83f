// IEEE single add and subtract, round to nearest even, denormals flushed.
// The first stage orders the operands by magnitude, the second aligns the
// smaller one with guard, round and sticky bits, and the third adds and counts
// leading zeros. The fourth normalizes, rounds and packs.
module mtp_fp_add
  import mtp_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    in_valid,
    input  mtp_fp_t a,
    input  mtp_fp_t b,
    input  logic    sub,
    output logic    out_valid,
    output mtp_fp_t result
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned SigW = 24;
  localparam int unsigned ExtW = SigW + 3;
  localparam int unsigned SumW = ExtW + 1;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned WideExpW = 10;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [ShiftW-1:0] ShiftMax = ShiftW'(ExtW);
  localparam mtp_fp_t QuietNan = 32'h7fc0_0000;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic infinite_sign;
    logic zero_sign;
    logic sign;
    logic [ExpW-1:0] exp;
  } head_t;

  // Operand fields
  logic sign_b;
  logic [ExpW-1:0] exp_a;
  logic [ExpW-1:0] exp_b;
  logic zero_a;
  logic zero_b;
  logic inf_a;
  logic inf_b;
  logic nan_a;
  logic nan_b;
  logic [FpW-2:0] mag_a;
  logic [FpW-2:0] mag_b;
  logic a_larger;
  logic [ExpW-1:0] exp_small;
  logic [SigW-1:0] sig_big;
  logic [SigW-1:0] sig_small;
  logic subtract;
  head_t head_d;

  assign sign_b = b[FpW-1] ^ sub;
  assign exp_a = a[FpW-2-:ExpW];
  assign exp_b = b[FpW-2-:ExpW];
  assign zero_a = exp_a == '0;
  assign zero_b = exp_b == '0;
  assign inf_a = exp_a == ExpMax && a[FracW-1:0] == '0;
  assign inf_b = exp_b == ExpMax && b[FracW-1:0] == '0;
  assign nan_a = exp_a == ExpMax && a[FracW-1:0] != '0;
  assign nan_b = exp_b == ExpMax && b[FracW-1:0] != '0;
  assign mag_a = zero_a ? '0 : a[FpW-2:0];
  assign mag_b = zero_b ? '0 : b[FpW-2:0];
  assign a_larger = mag_a >= mag_b;

  always_comb begin
    subtract = a[FpW-1] ^ sign_b;
    head_d.nan = nan_a || nan_b || (inf_a && inf_b && subtract);
    head_d.infinite = inf_a || inf_b;
    head_d.infinite_sign = inf_a ? a[FpW-1] : sign_b;
    head_d.zero_sign = a[FpW-1] && sign_b;
    if (a_larger) begin
      head_d.sign = a[FpW-1];
      head_d.exp = mag_a[FpW-2-:ExpW];
      exp_small = mag_b[FpW-2-:ExpW];
      sig_big = {!zero_a, mag_a[FracW-1:0]};
      sig_small = {!zero_b, mag_b[FracW-1:0]};
    end else begin
      head_d.sign = sign_b;
      head_d.exp = mag_b[FpW-2-:ExpW];
      exp_small = mag_a[FpW-2-:ExpW];
      sig_big = {!zero_b, mag_b[FracW-1:0]};
      sig_small = {!zero_a, mag_a[FracW-1:0]};
    end
  end

  // Stage 1: order by magnitude
  logic [3:0] valid_q;
  head_t head1_q;
  logic subtract1_q;
  logic [SigW-1:0] sig_big_q;
  logic [SigW-1:0] sig_small_q;
  logic [ShiftW-1:0] shift_q;
  logic [ExpW-1:0] exp_diff;

  assign exp_diff = head_d.exp - exp_small;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    head1_q <= head_d;
    subtract1_q <= subtract;
    sig_big_q <= sig_big;
    sig_small_q <= sig_small;
    shift_q <= exp_diff >= ExpW'(ExtW) ? ShiftMax : exp_diff[ShiftW-1:0];
  end

  // Stage 2: align
  logic [2*ExtW-1:0] shifted;
  head_t head2_q;
  logic subtract2_q;
  logic [ExtW-1:0] ext_big_q;
  logic [ExtW-1:0] ext_small_q;

  assign shifted = {sig_small_q, {(2 * ExtW - SigW) {1'b0}}} >> shift_q;

  always_ff @(posedge clk) begin
    head2_q <= head1_q;
    subtract2_q <= subtract1_q;
    ext_big_q <= {sig_big_q, 3'b000};
    ext_small_q <= {shifted[2*ExtW-1:ExtW+1], shifted[ExtW] || shifted[ExtW-1:0] != '0};
  end

  // Stage 3: add and count leading zeros
  logic [SumW-1:0] sum;
  logic [ShiftW-1:0] lead_zeros;
  head_t head3_q;
  logic [SumW-1:0] sum_q;
  logic [ShiftW-1:0] lead_zeros_q;

  assign sum = subtract2_q ? SumW'(ext_big_q) - SumW'(ext_small_q) :
      SumW'(ext_big_q) + SumW'(ext_small_q);

  always_comb begin
    lead_zeros = ShiftW'(ExtW);
    for (int k = 0; k < ExtW; k++) begin
      if (sum[k]) begin
        lead_zeros = ShiftW'(ExtW - 1 - k);
      end
    end
  end

  always_ff @(posedge clk) begin
    head3_q <= head2_q;
    sum_q <= sum;
    lead_zeros_q <= lead_zeros;
  end

  // Stage 4: normalize, round, pack
  logic [ExtW-1:0] sum_norm;
  logic signed [WideExpW-1:0] exp_norm;
  logic special;
  mtp_fp_t special_value;
  mtp_fp_t result_d;

  always_comb begin
    if (sum_q[SumW-1]) begin
      sum_norm = {sum_q[SumW-1:2], sum_q[1] || sum_q[0]};
      exp_norm = $signed({2'b00, head3_q.exp}) + WideExpW'(1);
    end else begin
      sum_norm = sum_q[ExtW-1:0] << lead_zeros_q;
      exp_norm = $signed({2'b00, head3_q.exp}) -
          $signed({{(WideExpW - ShiftW) {1'b0}}, lead_zeros_q});
    end
  end

  always_comb begin
    special = head3_q.nan || head3_q.infinite || sum_q == '0;
    if (head3_q.nan) begin
      special_value = QuietNan;
    end else if (head3_q.infinite) begin
      special_value = {head3_q.infinite_sign, ExpMax, {FracW{1'b0}}};
    end else begin
      special_value = {head3_q.zero_sign, {(FpW - 1) {1'b0}}};
    end
  end

  mtp_fp_round u_round (
      .sign         (head3_q.sign),
      .exp          (exp_norm),
      .sig          (sum_norm[ExtW-1:3]),
      .round_bit    (sum_norm[2]),
      .sticky       (sum_norm[1] || sum_norm[0]),
      .special      (special),
      .special_value(special_value),
      .result       (result_d)
  );

  always_ff @(posedge clk) begin
    result <= result_d;
  end

  assign out_valid = valid_q[3];

  // Latency must match the package
  if (FpAddLatency != 4) begin : g_latency_check
    $error("mtp_fp_add: pipeline depth differs from FpAddLatency");
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(result));
`endif

endmodule
