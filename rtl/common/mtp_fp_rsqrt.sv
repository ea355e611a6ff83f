// IEEE single reciprocal square root, relative error below 2^-22, denormals flushed.
// The significand is reduced to r in [1, 4) by the exponent parity, a table gives
// the seed, and two Newton steps refine it. The first step runs on 16-bit
// operands, and the second forms e = 1 - r y1^2 exactly and adds y1 e / 2.
module mtp_fp_rsqrt
  import mtp_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    in_valid,
    input  mtp_fp_t a,
    output logic    out_valid,
    output mtp_fp_t result
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned SigW = 24;
  localparam int unsigned RootW = SigW + 1;
  localparam int unsigned IndexW = 8;
  localparam int unsigned SeedW = 18;
  localparam int unsigned CubeW = 16;
  localparam int unsigned HalfW = 16;
  localparam int unsigned SquareW = 2 * HalfW;
  localparam int unsigned StepW = SeedW + 15;
  localparam int unsigned MidW = 28;
  localparam int unsigned HighW = 12;
  localparam int unsigned CorrW = 2 * HalfW + 1;
  localparam int unsigned RefineW = 41;
  localparam int unsigned ArithStages = 11;
  localparam int unsigned WideExpW = 10;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [ExpW:0] ExpBase = (ExpW + 1)'(190);
  localparam mtp_fp_t QuietNan = 32'h7fc0_0000;
  localparam mtp_fp_t PlusInf = 32'h7f80_0000;

  typedef struct packed {
    logic special;
    mtp_fp_t special_value;
    logic [ExpW-1:0] exp;
  } head_t;

  // Decode and seed
  logic [ExpW-1:0] exp_in;
  logic odd;
  logic [ExpW:0] half_exp;
  logic [SeedW+CubeW-1:0] table_entry;
  head_t head_d;

  assign exp_in = a[FpW-2-:ExpW];
  assign odd = !exp_in[0];
  // floor((e - 127) / 2) is ((e + 1) >> 1) - 64, so the exponent below one is 190 - ((e + 1) >> 1)
  assign half_exp = ({1'b0, exp_in} + (ExpW + 1)'(1)) >> 1;

  mtp_fp_rsqrt_table u_table (
      .index({odd, a[FracW-1-:IndexW-1]}),
      .entry(table_entry)
  );

  always_comb begin
    head_d.exp = ExpW'(ExpBase - half_exp);
    head_d.special = 1'b1;
    if (exp_in == ExpMax && a[FracW-1:0] != '0) begin
      head_d.special_value = QuietNan;
    end else if (exp_in == '0) begin
      head_d.special_value = PlusInf;
    end else if (a[FpW-1]) begin
      head_d.special_value = QuietNan;
    end else if (exp_in == ExpMax) begin
      head_d.special_value = '0;
    end else begin
      head_d.special = 1'b0;
      head_d.special_value = '0;
    end
  end

  logic [ArithStages-1:0] valid_q;
  head_t head_q[ArithStages-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ArithStages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    head_q[0] <= head_d;
    for (int s = 1; s < ArithStages - 1; s++) begin
      head_q[s] <= head_q[s-1];
    end
  end

  // Stage 1: reduced argument and seed
  logic [RootW-1:0] root_q [4];
  logic [SeedW-1:0] seed_q [2];
  logic [CubeW-1:0] cube_q;

  always_ff @(posedge clk) begin
    root_q[0] <= RootW'({1'b1, a[FracW-1:0]}) << odd;
    seed_q[0] <= table_entry[SeedW+CubeW-1:CubeW];
    cube_q <= table_entry[CubeW-1:0];
    for (int s = 1; s < 4; s++) begin
      root_q[s] <= root_q[s-1];
    end
    seed_q[1] <= seed_q[0];
  end

  // Stage 2: r y0^3 on the top 16 bits of r
  logic [SquareW-1:0] cube_prod_q;

  always_ff @(posedge clk) begin
    cube_prod_q <= root_q[0][RootW-1-:HalfW] * cube_q;
  end

  // Stage 3: first Newton step, saturated to 16 bits
  logic signed [StepW-1:0] step1;
  logic [HalfW-1:0] y1;
  logic [HalfW-1:0] y1_q[7];

  assign step1 = $signed({1'b0, seed_q[1], 14'd0}) - $signed({1'b0, cube_prod_q});

  always_comb begin
    if (step1 < 0) begin
      y1 = '0;
    end else if (step1[StepW-2]) begin
      y1 = '1;
    end else begin
      y1 = step1[15+:HalfW];
    end
  end

  always_ff @(posedge clk) begin
    y1_q[0] <= y1;
    for (int s = 1; s < 7; s++) begin
      y1_q[s] <= y1_q[s-1];
    end
  end

  // Stage 4: y1 squared
  logic [SquareW-1:0] square_q;

  always_ff @(posedge clk) begin
    square_q <= y1_q[0] * y1_q[0];
  end

  // Stage 5: partial products of r y1^2
  logic [HighW-1:0] part_hh_q;
  logic [MidW-1:0] part_hl_q;
  logic [MidW-1:0] part_lh_q;
  logic [SquareW-1:0] part_ll_q;

  always_ff @(posedge clk) begin
    part_hh_q <= HighW'(root_q[3][RootW-1:HalfW] * square_q[SquareW-1:HalfW]);
    part_hl_q <= MidW'(root_q[3][RootW-1:HalfW] * square_q[HalfW-1:0]);
    part_lh_q <= MidW'(root_q[3][HalfW-1:0] * square_q[SquareW-1:HalfW]);
    part_ll_q <= root_q[3][HalfW-1:0] * square_q[HalfW-1:0];
  end

  // Stage 6: middle sum, modulo 2^28 because only u mod 2^44 is needed
  logic [MidW-1:0] mid_q;
  logic [HighW-1:0] high_q;
  logic [SquareW-1:0] low_in_q;

  always_ff @(posedge clk) begin
    mid_q <= part_hl_q + part_lh_q;
    high_q <= part_hh_q;
    low_in_q <= part_ll_q;
  end

  // Stage 7: low and high halves
  // The low bits of the sum only carry into the five that are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SquareW:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] low_q;
  logic [HighW-1:0] high_sum_q;

  assign low_sum = (SquareW + 1)'(low_in_q) + (SquareW + 1)'({mid_q[HalfW-1:0], {HalfW{1'b0}}});

  always_ff @(posedge clk) begin
    low_q <= low_sum[SquareW-:5];
    high_sum_q <= high_q + mid_q[MidW-1:HalfW];
  end

  // Stage 8: error term
  // u is within 2^-12 of one, so -u modulo 2^16 in units of 2^-27 is e itself,
  // and the inversion alone stands for the subtraction from one (off by 2^-27).
  logic [HighW-1:0] high_final;
  logic signed [HalfW-1:0] err_q;

  assign high_final = high_sum_q + HighW'(low_q[4]);

  always_ff @(posedge clk) begin
    err_q <= ~{high_final, low_q[3:0]};
  end

  // Stage 9: y1 e
  logic signed [CorrW-1:0] corr_q;

  always_ff @(posedge clk) begin
    corr_q <= $signed({1'b0, y1_q[5]}) * err_q;
  end

  // Stage 10: second Newton step
  logic [RefineW-1:0] y2_q;

  always_ff @(posedge clk) begin
    y2_q <= RefineW'({y1_q[6], 24'd0}) + RefineW'(corr_q >>> 4);
  end

  // Stage 11: round and pack
  logic ge_one;
  logic [SigW-1:0] sig_norm;
  logic round_bit;
  logic signed [WideExpW-1:0] exp_norm;
  mtp_fp_t result_d;

  assign ge_one = y2_q[RefineW-1];

  always_comb begin
    if (ge_one) begin
      sig_norm  = y2_q[RefineW-1-:SigW];
      round_bit = y2_q[16];
    end else begin
      sig_norm  = y2_q[RefineW-2-:SigW];
      round_bit = y2_q[15];
    end
    exp_norm = $signed({2'b00, head_q[ArithStages-2].exp}) + WideExpW'(ge_one);
  end

  // y2 is an approximation, so ties need not go to even, and we round half up
  // by holding the sticky bit set.
  mtp_fp_round u_round (
      .sign         (1'b0),
      .exp          (exp_norm),
      .sig          (sig_norm),
      .round_bit    (round_bit),
      .sticky       (1'b1),
      .special      (head_q[ArithStages-2].special),
      .special_value(head_q[ArithStages-2].special_value),
      .result       (result_d)
  );

  // Output delay up to the package latency
  localparam int unsigned PadStages = FpRsqrtLatency - ArithStages;

  mtp_fp_t result_q;

  always_ff @(posedge clk) begin
    result_q <= result_d;
  end

  if (PadStages == 0) begin : g_no_pad
    assign result = result_q;
    assign out_valid = valid_q[ArithStages-1];
  end else begin : g_pad
    mtp_fp_t pad_q[PadStages];
    logic [PadStages-1:0] pad_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_valid_q <= '0;
      end else begin
        pad_valid_q <= {pad_valid_q[PadStages-2:0], valid_q[ArithStages-1]};
      end
    end

    always_ff @(posedge clk) begin
      pad_q[0] <= result_q;
      for (int s = 1; s < PadStages; s++) begin
        pad_q[s] <= pad_q[s-1];
      end
    end

    assign result = pad_q[PadStages-1];
    assign out_valid = pad_valid_q[PadStages-1];
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(result));
`endif

endmodule
