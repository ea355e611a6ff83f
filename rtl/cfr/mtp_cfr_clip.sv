// CFR hard clipper. We take the magnitude of each sample and compare it with
// the clip threshold C, and a sample above C is scaled by a = C * floor(2^31 / m)
// >> 16, which is below 2^15, so one signed 16 x 16 multiply per rail suffices.
// The result is padded to the fixed depth, and the clip event leaves with the
// clipped sample.
module mtp_cfr_clip
  import mtp_pkg::*;
#(
    parameter int unsigned Depth = LatCfrClip
) (
    input  logic           clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_tx_sample_t din,
    // Only the clipper fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_cfr_cfg_t   cfr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtp_tx_sample_t dout,
    output logic           clip_event
);

  // Clocks after the input at which each step sees its sample
  localparam int unsigned CompareAt = MagLatency;
  localparam int unsigned ScaleAt = MagLatency + RecipLatency;
  localparam int unsigned ProductAt = ScaleAt + 2;
  localparam int unsigned SelectAt = ProductAt + 2;
  localparam int unsigned TailDepth = Depth - SelectAt - 1;

  localparam int unsigned WordW = 32;
  localparam int unsigned HalfW = 16;
  localparam int unsigned Frac = 15;
  localparam logic signed [WordW-1:0] RoundHalf = 1 <<< (Frac - 1);
  localparam logic [HalfW-1:0] MaxScale = HalfW'(32767);

  typedef struct packed {
    logic    clip;
    mtp_iq_t s;
  } clip_sample_t;

  if (Depth < SelectAt + 2) begin : g_depth_check
    $error("mtp_cfr_clip: Depth is too small for the clipper pipeline");
  end

  // Held configuration
  logic               clip_enable_q;
  logic [SampleW-1:0] clip_threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_enable_q    <= 1'b0;
      clip_threshold_q <= '0;
    end else if (din.marker) begin
      clip_enable_q    <= cfr_cfg.clip_enable;
      clip_threshold_q <= cfr_cfg.clip_threshold;
    end
  end

  // Each step keeps its own copy of the settings and loads it one clock before the
  // marker sample reaches it, because a later commit can change the held copy while
  // older samples are still in the pipeline.
  logic marker_before_compare;
  logic marker_before_scale;

  mtp_cfr_marker #(
      .Depth(CompareAt - 1)
  ) u_marker_compare (
      .clk       (clk),
      .rst_n     (rst_n),
      .marker_in (din.marker),
      .marker_out(marker_before_compare)
  );

  mtp_cfr_marker #(
      .Depth(ScaleAt - 1)
  ) u_marker_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .marker_in (din.marker),
      .marker_out(marker_before_scale)
  );

  logic               compare_enable_q;
  logic [SampleW-1:0] compare_threshold_q;
  logic [SampleW-1:0] scale_threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_enable_q    <= 1'b0;
      compare_threshold_q <= '0;
      scale_threshold_q   <= '0;
    end else begin
      if (marker_before_compare) begin
        compare_enable_q    <= clip_enable_q;
        compare_threshold_q <= clip_threshold_q;
      end
      if (marker_before_scale) begin
        scale_threshold_q <= clip_threshold_q;
      end
    end
  end

  // Magnitude and reciprocal
  logic [HalfW-1:0] magnitude;
  logic [WordW-1:0] reciprocal;

  mtp_mag u_mag (
      .clk   (clk),
      .sample(din.s),
      .mag   (magnitude)
  );

  mtp_recip u_recip (
      .clk(clk),
      .d  (magnitude),
      .q  (reciprocal)
  );

  // Compare
  logic clip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_q <= 1'b0;
    end else begin
      clip_q <= compare_enable_q && magnitude > compare_threshold_q;
    end
  end

  // Scale factor, split into two 16 x 16 products
  logic [WordW-1:0] scale_high_q;
  logic [WordW-1:0] scale_low_q;
  logic [HalfW-1:0] scale_q;

  always_ff @(posedge clk) begin
    scale_high_q <= scale_threshold_q * reciprocal[WordW-1-:HalfW];
    scale_low_q  <= scale_threshold_q * reciprocal[HalfW-1:0];
    scale_q      <= HalfW'(scale_high_q + (scale_low_q >> HalfW));
  end

  // Samples and clip flags in step with the arithmetic
  mtp_iq_t x_at_product;
  logic    clip_at_product;

  mtp_delay #(
      .data_t(mtp_iq_t),
      .Depth (ProductAt),
      .Reset (1'b1)
  ) u_sample_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (din.s),
      .q    (x_at_product)
  );

  mtp_delay #(
      .data_t(logic),
      .Depth (ProductAt - CompareAt - 1),
      .Reset (1'b1)
  ) u_clip_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (clip_q),
      .q    (clip_at_product)
  );

  // Rail products and rounding
  logic signed [WordW-1:0] product_i_q;
  logic signed [WordW-1:0] product_q_q;
  logic signed [WordW-1:0] rounded_i_q;
  logic signed [WordW-1:0] rounded_q_q;
  mtp_iq_t                 x_product_q;
  mtp_iq_t                 x_round_q;
  logic                    clip_product_q;
  logic                    clip_round_q;

  always_ff @(posedge clk) begin
    product_i_q <= x_at_product.i * $signed(scale_q);
    product_q_q <= x_at_product.q * $signed(scale_q);
    rounded_i_q <= (product_i_q + RoundHalf) >>> Frac;
    rounded_q_q <= (product_q_q + RoundHalf) >>> Frac;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_product_q    <= '0;
      x_round_q      <= '0;
      clip_product_q <= 1'b0;
      clip_round_q   <= 1'b0;
    end else begin
      x_product_q    <= x_at_product;
      x_round_q      <= x_product_q;
      clip_product_q <= clip_at_product;
      clip_round_q   <= clip_product_q;
    end
  end

  // Select
  clip_sample_t selected_q;
  clip_sample_t tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selected_q <= '0;
    end else begin
      selected_q.clip <= clip_round_q;
      if (clip_round_q) begin
        selected_q.s.i <= SampleW'(rounded_i_q);
        selected_q.s.q <= SampleW'(rounded_q_q);
      end else begin
        selected_q.s <= x_round_q;
      end
    end
  end

  // Pad to the fixed depth
  mtp_delay #(
      .data_t(clip_sample_t),
      .Depth (TailDepth),
      .Reset (1'b1)
  ) u_tail (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (selected_q),
      .q    (tail)
  );

  assign dout.s     = tail.s;
  assign clip_event = tail.clip;

  // Marker
  mtp_cfr_marker #(
      .Depth(Depth)
  ) u_marker (
      .clk       (clk),
      .rst_n     (rst_n),
      .marker_in (din.marker),
      .marker_out(dout.marker)
  );

`ifndef SYNTHESIS
  // The scale of a clipped sample is below one, so the rail product needs no extra bit
  a_scale_below_one :
  assert property (@(posedge clk) disable iff (!rst_n) clip_at_product |-> scale_q <= MaxScale);

  a_rounded_fits :
  assert property (@(posedge clk) disable iff (!rst_n) clip_round_q |-> $signed(
      rounded_i_q
  ) >= -32768 && $signed(
      rounded_i_q
  ) <= 32767 && $signed(
      rounded_q_q
  ) >= -32768 && $signed(
      rounded_q_q
  ) <= 32767);
`endif

endmodule
