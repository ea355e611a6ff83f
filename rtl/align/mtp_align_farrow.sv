// Cubic Lagrange interpolator in Farrow form for the reference. A shared
// front end keeps the four-sample window u[n-1] .. u[n+2] and forms the
// coefficients c0 .. c3 of both rails once per step, and each lane then runs
// Horner's rule in its own phase t/64. The tag travels beside the samples, so
// it comes out with the interpolated sample of its step.
module mtp_align_farrow
  import mtp_pkg::*;
  import mtp_align_pkg::*;
#(
    parameter type tag_t = mtp_align_fb_t,
    parameter int unsigned Lanes = CorrLanes
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       shift,
    input  mtp_iq_t                    sample,
    input  logic                       step,
    input  tag_t                       tag,
    input  logic signed [FarrowTW-1:0] t        [Lanes],
    output logic                       out_valid,
    output tag_t                       out_tag,
    output mtp_iq_t                    ua       [Lanes]
);

  localparam int unsigned Rails = 2;
  localparam int unsigned Taps = 4;
  localparam int unsigned RawW = 34;
  localparam int unsigned CoefW = 20;
  localparam int unsigned ProductW = CoefW + FarrowTW;
  localparam int unsigned RoundShift = 15;
  localparam int unsigned HornerShift = 6;
  localparam int signed SixthQ15 = 5461;
  localparam logic signed [RawW-1:0] RoundBias = RawW'(1 << (RoundShift - 1));
  localparam logic [HornerShift-1:0] HornerBias = HornerShift'(1 << (HornerShift - 1));
  localparam int unsigned FrontDepth = 5;
  localparam int signed SatMax = 32767;
  localparam int signed SatMin = -32768;

  typedef logic signed [SampleW-1:0] rail_t;
  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic signed [ProductW-1:0] product_t;

  // Window, u[n-1] in tap 0 and u[n+2] in tap 3
  mtp_iq_t window_q[Taps];
  logic [FrontDepth-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (shift) begin
      window_q[0] <= window_q[1];
      window_q[1] <= window_q[2];
      window_q[2] <= window_q[3];
      window_q[3] <= sample;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FrontDepth-2:0], step};
    end
  end

  // Coefficients of both rails, c3 first needed and c0 last
  coef_t c3  [Rails];
  coef_t c2_q[Rails] [2];
  coef_t c1_q[Rails] [3];
  coef_t c0_q[Rails] [5];

  for (genvar r = 0; r < Rails; r++) begin : g_rail
    rail_t um1;
    rail_t u0;
    rail_t up1;
    rail_t up2;

    logic signed [SampleW+1:0] sum_a_q;
    logic signed [SampleW+1:0] diff_b_q;
    logic signed [SampleW+1:0] diff_c_q;
    logic signed [SampleW+1:0] sum_d_q;
    logic signed [SampleW+1:0] sum_e_q;
    rail_t um1_1_q;
    rail_t u0_1_q;

    logic signed [RawW-1:0] prod_a_q;
    logic signed [RawW-1:0] prod_b_q;
    logic signed [RawW-1:0] part_d_q;
    logic signed [SampleW+1:0] curve_q;
    logic signed [SampleW+1:0] diff_c2_q;
    rail_t u0_2_q;

    logic signed [RawW-1:0] c1_raw_q;
    logic signed [RawW-1:0] c3_raw_q;
    coef_t c2_3_q;
    rail_t u0_3_q;

    logic signed [RawW-1:0] c1_round;
    logic signed [RawW-1:0] c3_round;
    logic signed [SampleW+1:0] c2_round;
    coef_t c1_4_q;
    coef_t c3_4_q;
    coef_t c2_4_q;
    rail_t u0_4_q;

    assign um1 = window_q[0][r*SampleW+:SampleW];
    assign u0  = window_q[1][r*SampleW+:SampleW];
    assign up1 = window_q[2][r*SampleW+:SampleW];
    assign up2 = window_q[3][r*SampleW+:SampleW];

    // Sums of the window
    always_ff @(posedge clk) begin
      sum_a_q  <= 2 * (SampleW + 2)'(um1) + (SampleW + 2)'(up2);
      diff_b_q <= (SampleW + 2)'(up2) - (SampleW + 2)'(um1);
      diff_c_q <= (SampleW + 2)'(u0) - (SampleW + 2)'(up1);
      sum_d_q  <= 2 * (SampleW + 2)'(up1) - (SampleW + 2)'(u0);
      sum_e_q  <= (SampleW + 2)'(um1) + (SampleW + 2)'(up1);
      um1_1_q  <= um1;
      u0_1_q   <= u0;
    end

    // Products by one sixth
    always_ff @(posedge clk) begin
      prod_a_q  <= RawW'(sum_a_q) * RawW'(SixthQ15);
      prod_b_q  <= RawW'(diff_b_q) * RawW'(SixthQ15);
      part_d_q  <= (RawW'(sum_d_q) <<< 14) - RawW'(um1_1_q);
      curve_q   <= sum_e_q - 2 * (SampleW + 2)'(u0_1_q);
      diff_c2_q <= diff_c_q;
      u0_2_q    <= u0_1_q;
    end

    // Raw c1 and c3 in Q15, and c2 rounded directly
    assign c2_round = curve_q + 1'b1;

    always_ff @(posedge clk) begin
      c1_raw_q <= part_d_q - prod_a_q;
      c3_raw_q <= prod_b_q + (RawW'(diff_c2_q) <<< 14);
      c2_3_q   <= CoefW'(c2_round >>> 1);
      u0_3_q   <= u0_2_q;
    end

    assign c1_round = c1_raw_q + RoundBias;
    assign c3_round = c3_raw_q + RoundBias;

    always_ff @(posedge clk) begin
      c1_4_q <= CoefW'(c1_round >>> RoundShift);
      c3_4_q <= CoefW'(c3_round >>> RoundShift);
      c2_4_q <= c2_3_q;
      u0_4_q <= u0_3_q;
    end

    // Coefficient delays to the Horner steps
    assign c3[r] = c3_4_q;

    always_ff @(posedge clk) begin
      c2_q[r][0] <= c2_4_q;
      c1_q[r][0] <= c1_4_q;
      c0_q[r][0] <= CoefW'(u0_4_q);
      c2_q[r][1] <= c2_q[r][0];
      for (int i = 1; i < 3; i++) begin
        c1_q[r][i] <= c1_q[r][i-1];
      end
      for (int i = 1; i < 5; i++) begin
        c0_q[r][i] <= c0_q[r][i-1];
      end
    end
  end

  // Horner lanes
  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    for (genvar r = 0; r < Rails; r++) begin : g_lane_rail
      product_t p3_q;
      product_t p2_q;
      product_t p1_q;
      coef_t a2_q;
      coef_t a1_q;
      coef_t a0_q;
      rail_t out_q;

      // The rounding bias sits in the low bits of c << 6, so one add gives
      // c + round(a * t, 6).
      // The low bits of each sum are dropped by the shift.
      /* verilator lint_off UNUSEDSIGNAL */
      product_t a2_sum;
      product_t a1_sum;
      product_t a0_sum;
      /* verilator lint_on UNUSEDSIGNAL */

      assign a2_sum = p3_q + product_t'($signed({c2_q[r][0], HornerBias}));
      assign a1_sum = p2_q + product_t'($signed({c1_q[r][2], HornerBias}));
      assign a0_sum = p1_q + product_t'($signed({c0_q[r][4], HornerBias}));

      always_ff @(posedge clk) begin
        p3_q <= c3[r] * t[k];
        a2_q <= CoefW'(a2_sum >>> HornerShift);
        p2_q <= a2_q * t[k];
        a1_q <= CoefW'(a1_sum >>> HornerShift);
        p1_q <= a1_q * t[k];
        a0_q <= CoefW'(a0_sum >>> HornerShift);
        if (a0_q > coef_t'(SatMax)) begin
          out_q <= rail_t'(SatMax);
        end else if (a0_q < coef_t'(SatMin)) begin
          out_q <= rail_t'(SatMin);
        end else begin
          out_q <= rail_t'(a0_q);
        end
      end

      assign ua[k][r*SampleW+:SampleW] = out_q;
    end
  end

  // Tag and valid beside the samples
  mtp_delay #(
      .data_t(tag_t),
      .Depth (FarrowLatency),
      .Reset (1'b0)
  ) u_tag (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tag),
      .q    (out_tag)
  );

  mtp_delay #(
      .data_t(logic),
      .Depth (FarrowLatency - FrontDepth),
      .Reset (1'b1)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (valid_q[FrontDepth-1]),
      .q    (out_valid)
  );

`ifndef SYNTHESIS
  a_step_shifts :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> shift);
`endif

endmodule
