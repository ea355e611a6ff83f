// Power ratio window check, fb_power * 4096 against ratio_lo and ratio_hi times ref_power
module mtp_obs_ratio #(
    localparam int unsigned PowerW = 48,
    localparam int unsigned RatioW = 16,
    localparam int unsigned FracW  = 12
) (
    input  logic              clk,
    input  logic [RatioW-1:0] ratio_lo,
    input  logic [RatioW-1:0] ratio_hi,
    input  logic [PowerW-1:0] ref_power,
    input  logic [PowerW-1:0] fb_power,
    output logic              pass
);

  localparam int unsigned LimbW = 16;
  localparam int unsigned ProductW = 2 * LimbW;
  localparam int unsigned WideW = 4 * LimbW;
  localparam int unsigned HalfW = WideW / 2;

  logic [WideW-1:0] scaled_fb_q1;
  logic [WideW-1:0] scaled_fb_q2;
  logic [WideW-1:0] scaled_fb_q3;
  logic [WideW-1:0] scaled_fb_q4;
  logic [1:0] outside_q;

  always_ff @(posedge clk) begin
    scaled_fb_q1 <= WideW'(fb_power) << FracW;
    scaled_fb_q2 <= scaled_fb_q1;
    scaled_fb_q3 <= scaled_fb_q2;
    scaled_fb_q4 <= scaled_fb_q3;
  end

  // Bound 0 is the lower one
  for (genvar b = 0; b < 2; b++) begin : g_bound
    logic [RatioW-1:0] ratio;
    logic [ProductW-1:0] partial0_q;
    logic [ProductW-1:0] partial1_q;
    logic [ProductW-1:0] partial2_q;
    logic [LimbW:0] column1_q;
    logic [LimbW+1:0] column2_q;
    logic [LimbW-1:0] limb0_q2;
    logic [LimbW-1:0] limb0_q3;
    logic [LimbW-1:0] limb0_q4;
    logic [LimbW-1:0] limb1_q3;
    logic [LimbW-1:0] limb1_q4;
    logic [LimbW-1:0] limb2_q4;
    logic [LimbW-1:0] limb3_q4;
    logic [LimbW-1:0] partial1_hi_q2;
    logic [ProductW-1:0] partial2_q2;
    logic [LimbW-1:0] partial2_hi_q3;
    logic [WideW-1:0] product;
    logic hi_less_q;
    logic hi_equal_q;
    logic lo_less_q;
    logic lo_greater_q;

    assign ratio = (b == 0) ? ratio_lo : ratio_hi;

    // Partial products
    always_ff @(posedge clk) begin
      partial0_q <= ratio * ref_power[0+:LimbW];
      partial1_q <= ratio * ref_power[LimbW+:LimbW];
      partial2_q <= ratio * ref_power[2*LimbW+:LimbW];
    end

    // Column sums, one carry-propagate add per stage
    always_ff @(posedge clk) begin
      column1_q <= (LimbW + 1)'(partial0_q[ProductW-1:LimbW]) + (LimbW + 1)'(partial1_q[LimbW-1:0]);
      limb0_q2 <= partial0_q[LimbW-1:0];
      partial1_hi_q2 <= partial1_q[ProductW-1:LimbW];
      partial2_q2 <= partial2_q;

      column2_q <= (LimbW + 2)'(partial1_hi_q2) + (LimbW + 2)'(partial2_q2[LimbW-1:0]) +
          (LimbW + 2)'(column1_q[LimbW]);
      limb0_q3 <= limb0_q2;
      limb1_q3 <= column1_q[LimbW-1:0];
      partial2_hi_q3 <= partial2_q2[ProductW-1:LimbW];

      limb3_q4 <= partial2_hi_q3 + LimbW'(column2_q[LimbW+1:LimbW]);
      limb2_q4 <= column2_q[LimbW-1:0];
      limb1_q4 <= limb1_q3;
      limb0_q4 <= limb0_q3;
    end

    assign product = {limb3_q4, limb2_q4, limb1_q4, limb0_q4};

    // Compare in two halves
    always_ff @(posedge clk) begin
      hi_less_q <= scaled_fb_q4[WideW-1:HalfW] < product[WideW-1:HalfW];
      hi_equal_q <= scaled_fb_q4[WideW-1:HalfW] == product[WideW-1:HalfW];
      lo_less_q <= scaled_fb_q4[HalfW-1:0] < product[HalfW-1:0];
      lo_greater_q <= scaled_fb_q4[HalfW-1:0] > product[HalfW-1:0];
    end

    // Below the lower bound or above the upper one
    always_ff @(posedge clk) begin
      if (b == 0) begin
        outside_q[b] <= hi_less_q || (hi_equal_q && lo_less_q);
      end else begin
        outside_q[b] <= (!hi_less_q && !hi_equal_q) || (hi_equal_q && lo_greater_q);
      end
    end
  end

  assign pass = outside_q == '0;

endmodule
