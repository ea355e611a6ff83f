// IEEE single multiply, round to nearest even, denormals flushed.
// The 24x24 significand product is formed from four 12x12 partial products in
// the first stage and summed with a carry-select upper half in the second. The
// third stage normalizes, rounds and packs.
module mtp_fp_mul
  import mtp_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    in_valid,
    input  mtp_fp_t a,
    input  mtp_fp_t b,
    output logic    out_valid,
    output mtp_fp_t result
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned SigW = 24;
  localparam int unsigned HalfW = 12;
  localparam int unsigned PartW = 2 * HalfW;
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned LowSumW = SigW + 2;
  localparam int unsigned WideExpW = 10;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic signed [WideExpW-1:0] Bias = WideExpW'(127);
  localparam mtp_fp_t QuietNan = 32'h7fc0_0000;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
    logic signed [WideExpW-1:0] exp;
  } head_t;

  // Operand fields
  logic sign_a;
  logic sign_b;
  logic [ExpW-1:0] exp_a;
  logic [ExpW-1:0] exp_b;
  logic [SigW-1:0] sig_a;
  logic [SigW-1:0] sig_b;
  logic zero_a;
  logic zero_b;
  logic inf_a;
  logic inf_b;
  logic nan_a;
  logic nan_b;
  head_t head_d;

  assign sign_a = a[FpW-1];
  assign sign_b = b[FpW-1];
  assign exp_a  = a[FpW-2-:ExpW];
  assign exp_b  = b[FpW-2-:ExpW];
  assign zero_a = exp_a == '0;
  assign zero_b = exp_b == '0;
  assign inf_a  = exp_a == ExpMax && a[FracW-1:0] == '0;
  assign inf_b  = exp_b == ExpMax && b[FracW-1:0] == '0;
  assign nan_a  = exp_a == ExpMax && a[FracW-1:0] != '0;
  assign nan_b  = exp_b == ExpMax && b[FracW-1:0] != '0;
  assign sig_a  = {1'b1, a[FracW-1:0]};
  assign sig_b  = {1'b1, b[FracW-1:0]};

  always_comb begin
    head_d.nan = nan_a || nan_b || (inf_a && zero_b) || (zero_a && inf_b);
    head_d.infinite = inf_a || inf_b;
    head_d.zero = zero_a || zero_b;
    head_d.sign = sign_a ^ sign_b;
    head_d.exp = $signed({2'b00, exp_a}) + $signed({2'b00, exp_b}) - Bias;
  end

  // Stage 1: partial products
  logic [2:0] valid_q;
  head_t head1_q;
  logic [PartW-1:0] part_hh_q;
  logic [PartW-1:0] part_hl_q;
  logic [PartW-1:0] part_lh_q;
  logic [PartW-1:0] part_ll_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    head1_q   <= head_d;
    part_hh_q <= sig_a[SigW-1:HalfW] * sig_b[SigW-1:HalfW];
    part_hl_q <= sig_a[SigW-1:HalfW] * sig_b[HalfW-1:0];
    part_lh_q <= sig_a[HalfW-1:0] * sig_b[SigW-1:HalfW];
    part_ll_q <= sig_a[HalfW-1:0] * sig_b[HalfW-1:0];
  end

  // Stage 2: product sum
  logic [LowSumW-1:0] low_sum;
  logic [SigW-1:0] high_sum[3];
  logic [SigW-1:0] high_select;
  head_t head2_q;
  logic [ProdW-1:0] prod_q;

  assign low_sum = LowSumW'(part_ll_q) + LowSumW'({part_hl_q[HalfW-1:0], {HalfW{1'b0}}}) +
      LowSumW'({part_lh_q[HalfW-1:0], {HalfW{1'b0}}});

  // The upper half is summed for each possible carry of the lower half.
  for (genvar c = 0; c < 3; c++) begin : g_high
    assign high_sum[c] = part_hh_q + SigW'(part_hl_q[PartW-1:HalfW]) +
        SigW'(part_lh_q[PartW-1:HalfW]) + SigW'(c);
  end

  always_comb begin
    case (low_sum[LowSumW-1:SigW])
      2'd1: high_select = high_sum[1];
      2'd2: high_select = high_sum[2];
      default: high_select = high_sum[0];
    endcase
  end

  always_ff @(posedge clk) begin
    head2_q <= head1_q;
    prod_q  <= {high_select, low_sum[SigW-1:0]};
  end

  // Stage 3: normalize, round, pack
  logic [SigW-1:0] sig_norm;
  logic round_bit;
  logic sticky;
  logic signed [WideExpW-1:0] exp_norm;
  logic special;
  mtp_fp_t special_value;
  mtp_fp_t result_d;

  always_comb begin
    if (prod_q[ProdW-1]) begin
      sig_norm = prod_q[ProdW-1-:SigW];
      round_bit = prod_q[SigW-1];
      sticky = prod_q[SigW-2:0] != '0;
    end else begin
      sig_norm = prod_q[ProdW-2-:SigW];
      round_bit = prod_q[SigW-2];
      sticky = prod_q[SigW-3:0] != '0;
    end
    exp_norm = head2_q.exp + WideExpW'(prod_q[ProdW-1]);
  end

  always_comb begin
    special = head2_q.nan || head2_q.infinite || head2_q.zero;
    if (head2_q.nan) begin
      special_value = QuietNan;
    end else if (head2_q.infinite) begin
      special_value = {head2_q.sign, ExpMax, {FracW{1'b0}}};
    end else begin
      special_value = {head2_q.sign, {(FpW - 1) {1'b0}}};
    end
  end

  mtp_fp_round u_round (
      .sign         (head2_q.sign),
      .exp          (exp_norm),
      .sig          (sig_norm),
      .round_bit    (round_bit),
      .sticky       (sticky),
      .special      (special),
      .special_value(special_value),
      .result       (result_d)
  );

  always_ff @(posedge clk) begin
    result <= result_d;
  end

  assign out_valid = valid_q[2];

  // Latency must match the package
  if (FpMulLatency != 3) begin : g_latency_check
    $error("mtp_fp_mul: pipeline depth differs from FpMulLatency");
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(result));
`endif

endmodule
