// Half-band interpolation by two of the composite stream into sample pairs.
// The even output z[2n] is the symmetric filter, built from five pre-adds of
// mirrored samples and five multiplies per rail, and the odd output z[2n+1] is
// s[n-4] taken from the same delay line. In wide mode the taps alternate
// between this half's lane and the other half's, so the same filter runs on
// the interleaved stream. The input is padded so that a pair leaves exactly
// LatHb clocks after its newest composite sample.
module mtp_dpd_hb
  import mtp_pkg::*;
#(
    parameter bit Partner = 1'b0
) (
    input  logic           clk,
    // The assertion samples rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_tx_sample_t composite,
    input  logic           wide_cfg,
    // Composite sample of the other half, one clock late
    input  mtp_iq_t        other,
    // The pair one clock ahead of pair, which the actuator starts from
    output mtp_pair_t      early,
    output mtp_tx_pair_t   pair,
    // Mode in which the leaving pair was filtered
    output logic           pair_wide,
    output logic           sat_event,
    output logic           marker_pending
);

  localparam int unsigned Span = 10;
  localparam int unsigned Pairs = Span / 2;
  localparam int unsigned Rails = 2;
  localparam int unsigned PassTap = 4;
  localparam int unsigned PreW = SampleW + 1;
  localparam int unsigned HbAccW = 32;
  localparam int unsigned Shift = 15;
  localparam logic signed [HbAccW-1:0] RoundBias = 1 << (Shift - 1);
  localparam int unsigned ComputeDepth = 7;
  localparam int unsigned PadDepth = LatHb - ComputeDepth - 1;
  localparam int unsigned OtherSpan = Span / 2 + 1;
  // The other lane of wide tap 2k + 1 is its entry k + 1 in the lead and k in the partner
  localparam int unsigned OtherShift = Partner ? 0 : 1;
  localparam int unsigned WarmClocks = LatHb + Span;
  localparam int unsigned WarmW = $clog2(WarmClocks + 1);

  function automatic logic signed [SampleW-1:0] rail(mtp_iq_t sample, int unsigned r);
    return (r == 0) ? sample.i : sample.q;
  endfunction

  // Mode, loaded with the marker
  logic wide_q;
  logic wide_in;

  assign wide_in = composite.marker ? wide_cfg : wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_q <= 1'b0;
    end else begin
      wide_q <= wide_in;
    end
  end

  // Input padding
  mtp_iq_t padded;
  mtp_iq_t other_padded;
  logic wide_padded;

  mtp_delay #(
      .data_t(mtp_iq_t),
      .Depth (PadDepth),
      .Reset (1'b1)
  ) u_pad (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (composite.s),
      .q    (padded)
  );

  mtp_delay #(
      .data_t(mtp_iq_t),
      .Depth (PadDepth - 1),
      .Reset (1'b1)
  ) u_other_pad (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (other),
      .q    (other_padded)
  );

  mtp_delay #(
      .data_t(logic),
      .Depth (PadDepth),
      .Reset (1'b1)
  ) u_wide_pad (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (wide_in),
      .q    (wide_padded)
  );

  // Delay lines, zero after reset like the samples before it. history_q[k] is this
  // half's lane k clocks back and other_q[k] the other half's.
  mtp_iq_t history_q[Span];
  mtp_iq_t other_q[OtherSpan];
  logic history_wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < Span; k++) begin
        history_q[k] <= '0;
      end
      for (int unsigned k = 0; k < OtherSpan; k++) begin
        other_q[k] <= '0;
      end
      history_wide_q <= 1'b0;
    end else begin
      history_q[0] <= padded;
      for (int unsigned k = 1; k < Span; k++) begin
        history_q[k] <= history_q[k-1];
      end
      other_q[0] <= other_padded;
      for (int unsigned k = 1; k < OtherSpan; k++) begin
        other_q[k] <= other_q[k-1];
      end
      history_wide_q <= wide_padded;
    end
  end

  // Filter taps, tap[k] = s[n-k] in either mode
  mtp_iq_t tap[Span];

  always_comb begin
    for (int unsigned k = 0; k < Span; k++) begin
      if (!history_wide_q) begin
        tap[k] = history_q[k];
      end else if (k % 2 == 0) begin
        tap[k] = history_q[k/2];
      end else begin
        tap[k] = other_q[k/2+OtherShift];
      end
    end
  end

  // Pass-through lane
  mtp_iq_t odd_sample;

  mtp_delay #(
      .data_t(mtp_iq_t),
      .Depth (ComputeDepth - 1),
      .Reset (1'b0)
  ) u_odd (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tap[PassTap]),
      .q    (odd_sample)
  );

  mtp_delay #(
      .data_t(logic),
      .Depth (ComputeDepth),
      .Reset (1'b1)
  ) u_wide_out (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (history_wide_q),
      .q    (pair_wide)
  );

  // Filtered lane
  logic signed [SampleW-1:0] even_rail[Rails];
  logic [Rails-1:0] even_sat;

  for (genvar r = 0; r < Rails; r++) begin : g_rail
    logic signed [PreW-1:0] pre_q[Pairs];
    logic signed [HbAccW-1:0] product_q[Pairs];
    logic signed [HbAccW-1:0] sum01_q;
    logic signed [HbAccW-1:0] sum23_q;
    logic signed [HbAccW-1:0] sum4_q;
    logic signed [HbAccW-1:0] sum0123_q;
    logic signed [HbAccW-1:0] sum4_d_q;
    logic signed [HbAccW-1:0] total_q;
    logic signed [SampleW-1:0] out_q;
    logic sat_q;

    // Mirrored pre-adds
    always_ff @(posedge clk) begin
      for (int unsigned t = 0; t < Pairs; t++) begin
        pre_q[t] <= PreW'(rail(tap[t], r)) + PreW'(rail(tap[Span-1-t], r));
      end
    end

    // Taps g[2t]
    always_ff @(posedge clk) begin
      for (int unsigned t = 0; t < Pairs; t++) begin
        product_q[t] <= pre_q[t] * SampleW'(mtp_coef_pkg::HbCoef[2*t]);
      end
    end

    // Adder tree with the rounding bias
    always_ff @(posedge clk) begin
      sum01_q <= product_q[0] + product_q[1];
      sum23_q <= product_q[2] + product_q[3];
      sum4_q <= product_q[4] + RoundBias;
      sum0123_q <= sum01_q + sum23_q;
      sum4_d_q <= sum4_q;
      total_q <= sum0123_q + sum4_d_q;
    end

    // Saturate to 16 bits
    always_ff @(posedge clk) begin
      if (total_q[HbAccW-1] != total_q[HbAccW-2]) begin
        out_q <= total_q[HbAccW-1] ? 16'sh8000 : 16'sh7fff;
        sat_q <= 1'b1;
      end else begin
        out_q <= $signed(total_q[Shift+SampleW-1:Shift]);
        sat_q <= 1'b0;
      end
    end

    assign even_rail[r] = out_q;
    assign even_sat[r]  = sat_q;
  end

  // Marker
  logic [LatHb-1:0] marker_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= '0;
    end else begin
      marker_q <= {marker_q[LatHb-2:0], composite.marker};
    end
  end

  assign marker_pending = composite.marker || (|marker_q);

  // Saturation is not reported until the delay line holds samples taken after reset.
  logic [WarmW-1:0] warm_count_q;
  logic warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count_q <= '0;
    end else if (!warm) begin
      warm_count_q <= warm_count_q + 1'b1;
    end
  end

  assign warm = warm_count_q == WarmW'(WarmClocks);

  // Output, registered once more after the early copy
  // The filter pipeline behind the delay line is not reset, so its output is held at zero
  // until the zeros of the reset delay line have reached it.
  logic flushed;
  logic sat_any_q;

  assign flushed = warm_count_q >= WarmW'(ComputeDepth);

  assign early.s0.i = flushed ? even_rail[0] : '0;
  assign early.s0.q = flushed ? even_rail[1] : '0;
  assign early.s1 = flushed ? odd_sample : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair.p <= '0;
    end else begin
      pair.p <= early;
    end
  end

  always_ff @(posedge clk) begin
    sat_any_q <= |even_sat;
  end

  assign pair.marker = marker_q[LatHb-1];
  assign sat_event   = warm && sat_any_q;

`ifndef SYNTHESIS
  initial begin
    assert (LatHb > ComputeDepth + 2)
    else $error("mtp_dpd_hb: LatHb too small for the filter pipeline");
  end

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) composite.marker |-> ##LatHb pair.marker);
`endif

endmodule
