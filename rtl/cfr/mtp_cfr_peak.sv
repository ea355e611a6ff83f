// Peak qualifier and cancellation scale of one CFR stage. Every input sample
// gets its power, which is compared with the threshold and with the seven
// powers on either side once the last of them has arrived. In wide mode the
// window runs over both lanes, with the other half's powers taken from the link,
// so both halves decide the same peak. In parallel the shared magnitude and
// reciprocal run on every sample, and the peak takes the scale
// c = round(x * (32768 - ((T * r) >> 16)), 15) of its own lane, from this half
// or from the link. All outputs describe input clock m in clock m + Latency.
module mtp_cfr_peak
  import mtp_pkg::*;
#(
    parameter int unsigned Latency = 32,
    parameter bit          Partner = 1'b0
) (
    input  logic           clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_iq_t        sample,
    input  logic           enable,
    input  logic           wide,
    input  logic    [15:0] threshold,
    input  logic    [ 2:0] win_half,
    input  logic           bank,
    input  logic    [ 6:0] length,
    output logic           peak,
    output logic           peak_lane,
    output logic           peak_bank,
    output logic    [ 6:0] peak_length,
    output logic           decided_wide,
    output mtp_iq_t        scale,
    // Link to the other half of a wide pair
    output logic    [31:0] power_out,
    input  logic    [31:0] power_in,
    output mtp_iq_t        scale_out,
    input  mtp_iq_t        scale_in
);

  localparam int unsigned MaxHalf = 7;
  localparam int unsigned WinLen = 2 * MaxHalf + 1;
  localparam int unsigned PowerW = 32;
  localparam int unsigned ScaleW = 17;
  localparam int unsigned ProductW = SampleW + ScaleW + 1;

  // Clocks from the input to each pipeline point
  localparam int unsigned LatPower = 2;
  localparam int unsigned LatCompare = LatPower + MaxHalf + 1;
  localparam int unsigned LatQualify = LatCompare + 1;
  localparam int unsigned LatRecip = MagLatency + RecipLatency;
  localparam int unsigned LatScale = LatRecip + 5;

  // Wide window, wide samples 2(m - 4) .. 2(m + 4) + 1 around the candidates of clock m
  localparam int unsigned WideLen = 18;
  localparam int unsigned OtherLen = 11;

  if (Latency != LatScale) begin : g_latency_check
    $error("mtp_cfr_peak: Latency must match the pipeline");
  end

  // Power
  logic [PowerW-2:0] square_i_q;
  logic [PowerW-2:0] square_q_q;
  logic [PowerW-1:0] power_q;
  logic [PowerW-1:0] thr_square_q;

  // Samples before reset count as zero, so the power registers are reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_i_q <= '0;
      square_q_q <= '0;
      power_q    <= '0;
    end else begin
      square_i_q <= (PowerW - 1)'(32'(sample.i * sample.i));
      square_q_q <= (PowerW - 1)'(32'(sample.q * sample.q));
      power_q    <= PowerW'(square_i_q) + PowerW'(square_q_q);
    end
  end

  assign power_out = power_q;

  always_ff @(posedge clk) begin
    thr_square_q <= threshold * threshold;
  end

  // Window of powers, window[MaxHalf] is the candidate
  logic [PowerW-1:0] window[WinLen];
  logic [PowerW-1:0] history_q[WinLen-1];

  assign window[0] = power_q;

  for (genvar k = 1; k < WinLen; k++) begin : g_window
    assign window[k] = history_q[k-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < WinLen - 1; k++) begin
        history_q[k] <= '0;
      end
    end else begin
      history_q[0] <= power_q;
      for (int k = 1; k < WinLen - 1; k++) begin
        history_q[k] <= history_q[k-1];
      end
    end
  end

  // Powers of the other lane
  // The link value is registered on arrival, so other_q[j] and history_q[j] both
  // hold the powers of clock t - 3 - j.
  logic [PowerW-1:0] other_q[OtherLen];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < OtherLen; k++) begin
        other_q[k] <= '0;
      end
    end else begin
      other_q[0] <= power_in;
      for (int k = 1; k < OtherLen; k++) begin
        other_q[k] <= other_q[k-1];
      end
    end
  end

  // Wide window of the candidates of clock t - 9
  logic [PowerW-1:0] wide_window[WideLen];

  for (genvar k = 0; k < WideLen; k++) begin : g_wide_window
    localparam int unsigned Age = 10 - k / 2;
    if ((k % 2 == 1) == Partner) begin : g_own
      assign wide_window[k] = history_q[Age];
    end else begin : g_other
      assign wide_window[k] = other_q[Age];
    end
  end

  // Settings of the candidate
  logic [PowerW-1:0] thr_square_cand;
  logic [2:0] half_cand;
  logic enable_cand;
  logic bank_cand;
  logic wide_cand;
  logic [PowerW-1:0] thr_square_delayed;

  mtp_delay #(
      .data_t(logic [PowerW-1:0]),
      .Depth (LatCompare - 2)
  ) u_thr_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (thr_square_q),
      .q    (thr_square_delayed)
  );

  assign thr_square_cand = thr_square_delayed;

  mtp_delay #(
      .data_t(logic [4:0]),
      .Depth (LatCompare - 1),
      .Reset (1'b1)
  ) u_cfg_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({enable, bank, win_half}),
      .q    ({enable_cand, bank_cand, half_cand})
  );

  mtp_delay #(
      .data_t(logic),
      .Depth (LatCompare - 1),
      .Reset (1'b1)
  ) u_wide_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (wide),
      .q    (wide_cand)
  );

  // Compare
  logic [MaxHalf:1] left_ok_q;
  logic [MaxHalf:1] right_ok_q;
  logic             above_q;
  logic [MaxHalf:1] wide_left_ok_q [2];
  logic [MaxHalf:1] wide_right_ok_q[2];
  logic [      1:0] wide_above_q;
  logic             lane1_larger_q;
  logic             enable_cmp_q;
  logic             wide_cmp_q;
  logic             bank_cmp_q;
  logic [      2:0] half_cmp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_ok_q       <= '0;
      right_ok_q      <= '0;
      above_q         <= 1'b0;
      wide_left_ok_q  <= '{default: '0};
      wide_right_ok_q <= '{default: '0};
      wide_above_q    <= '0;
      lane1_larger_q  <= 1'b0;
      enable_cmp_q    <= 1'b0;
      wide_cmp_q      <= 1'b0;
      bank_cmp_q      <= 1'b0;
      half_cmp_q      <= '0;
    end else begin
      for (int k = 1; k <= MaxHalf; k++) begin
        left_ok_q[k]  <= window[MaxHalf] > window[MaxHalf+k];
        right_ok_q[k] <= window[MaxHalf] >= window[MaxHalf-k];
      end
      above_q <= window[MaxHalf] > thr_square_cand;
      for (int l = 0; l < 2; l++) begin
        for (int k = 1; k <= MaxHalf; k++) begin
          wide_left_ok_q[l][k]  <= wide_window[8+l] > wide_window[8+l-k];
          wide_right_ok_q[l][k] <= wide_window[8+l] >= wide_window[8+l+k];
        end
        wide_above_q[l] <= wide_window[8+l] > thr_square_cand;
      end
      lane1_larger_q <= wide_window[9] > wide_window[8];
      enable_cmp_q   <= enable_cand;
      wide_cmp_q     <= wide_cand;
      bank_cmp_q     <= bank_cand;
      half_cmp_q     <= half_cand;
    end
  end

  // Qualify
  // A window half-width of 0 acts as 1 in wide mode, so the two lanes of a clock
  // are never both peaks. The tie rule still picks lane 0 if they were.
  logic [MaxHalf:1] in_window;
  logic [      1:0] wide_candidate;
  logic             wide_lane;
  logic             peak_q;
  logic             bank_q;
  logic             lane_q;
  logic             other_q_scale;
  logic             wide_q;

  always_comb begin
    for (int k = 1; k <= MaxHalf; k++) begin
      in_window[k] = k <= 32'(half_cmp_q) || (wide_cmp_q && k == 1);
    end
    for (int l = 0; l < 2; l++) begin
      wide_candidate[l] = enable_cmp_q && wide_above_q[l] &&
          &(~in_window | (wide_left_ok_q[l] & wide_right_ok_q[l]));
    end
  end

  assign wide_lane = wide_candidate[1] && (!wide_candidate[0] || lane1_larger_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q        <= 1'b0;
      bank_q        <= 1'b0;
      lane_q        <= 1'b0;
      other_q_scale <= 1'b0;
      wide_q        <= 1'b0;
    end else begin
      if (wide_cmp_q) begin
        peak_q <= |wide_candidate;
      end else begin
        peak_q <= enable_cmp_q && above_q && &(~in_window | (left_ok_q & right_ok_q));
      end
      bank_q        <= bank_cmp_q;
      lane_q        <= wide_cmp_q && wide_lane;
      other_q_scale <= wide_cmp_q && wide_lane != Partner;
      wide_q        <= wide_cmp_q;
    end
  end

  mtp_delay #(
      .data_t(logic [1:0]),
      .Depth (LatScale - LatQualify),
      .Reset (1'b1)
  ) u_peak_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({peak_q, bank_q}),
      .q    ({peak, peak_bank})
  );

  logic take_other;

  mtp_delay #(
      .data_t(logic [2:0]),
      .Depth (LatScale - LatQualify),
      .Reset (1'b1)
  ) u_lane_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({lane_q, other_q_scale, wide_q}),
      .q    ({peak_lane, take_other, decided_wide})
  );

  // Pulse length of the candidate, which only matters for a peak
  mtp_delay #(
      .data_t(logic [6:0]),
      .Depth (LatScale)
  ) u_length_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (length),
      .q    (peak_length)
  );

  // Magnitude and reciprocal
  logic [15:0] magnitude;
  logic [31:0] recip;

  mtp_mag u_mag (
      .clk   (clk),
      .sample(sample),
      .mag   (magnitude)
  );

  mtp_recip u_recip (
      .clk(clk),
      .d  (magnitude),
      .q  (recip)
  );

  // Scale
  // T * r is 16 x 32 bits, split in two 16 x 16 products. The low product only
  // adds its upper half because the shift by 16 drops the rest. The amplitude
  // 32768 - k lies in 0 .. 32768 for a peak, so a 17-bit sum of three terms
  // gives it exactly in one stage.
  logic [15:0] thr_recip;
  mtp_iq_t sample_scale;

  mtp_delay #(
      .data_t(logic [15:0]),
      .Depth (LatRecip)
  ) u_thr_recip_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (threshold),
      .q    (thr_recip)
  );

  mtp_delay #(
      .data_t(mtp_iq_t),
      .Depth (LatRecip + 2)
  ) u_sample_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sample),
      .q    (sample_scale)
  );

  logic [ScaleW-1:0] k_hi_q;
  logic [15:0] k_lo_q;
  logic [ScaleW-1:0] a_q;
  logic signed [ProductW-1:0] prod_i_q;
  logic signed [ProductW-1:0] prod_q_q;
  mtp_iq_t scale_q;
  mtp_iq_t own_scale_q;
  mtp_iq_t other_scale_q;

  always_ff @(posedge clk) begin
    k_hi_q        <= ScaleW'(thr_recip * recip[31:16]);
    k_lo_q        <= 16'((32'(thr_recip) * recip[15:0]) >> 16);
    a_q           <= ScaleW'(32768) - k_hi_q - ScaleW'(k_lo_q);
    prod_i_q      <= sample_scale.i * $signed({1'b0, a_q});
    prod_q_q      <= sample_scale.q * $signed({1'b0, a_q});
    scale_q.i     <= SampleW'((prod_i_q + ProductW'(1 << 14)) >>> 15);
    scale_q.q     <= SampleW'((prod_q_q + ProductW'(1 << 14)) >>> 15);
    own_scale_q   <= scale_q;
    other_scale_q <= scale_in;
  end

  assign scale_out = scale_q;
  assign scale     = take_other ? other_scale_q : own_scale_q;

endmodule
