// Output stage of one chain. Each rail is scaled by the output gain in Q2.14,
// rounded and saturated to 16 bits, then multiplied by the ramp gain in the last two
// stages before the DAC port. A PA fault at the pin or an over-power event latches
// the chain's fault and takes the ramp gain to zero in four clocks, after which pa_en
// falls and the output stays at zero until software clears the fault. In a wide pair
// the lead owns the ramp and the latch, and the partner applies the lead's ramp and
// sends its sample powers to the lead's detectors over the link.
module mtp_out
  import mtp_pkg::*;
#(
    // Set in chain 2k + 1, the partner of a pair
    parameter bit Partner = 1'b0
) (
    input  logic                  clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_tx_pair_t          din,
    // Only the chain enable, the wide bit and the output slice are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_chain_cfg_t        chain_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [63:0] dac_data,
    output logic                  dac_valid,
    output logic           [ 1:0] out_sat_event,

    // PA fault pin, asynchronous, active high
    input  logic             pa_fault,
    input  logic             pa_clear,
    output logic             pa_en,
    output logic [GainW-1:0] pa_ramp,
    // Bit 0 fault latched, then the pin, peak and average causes
    output logic [      3:0] pa_status,
    output logic             pa_fault_set,

    // Other half of the pair
    output mtp_out_pkg::mtp_out_link_t link_out,
    input  mtp_out_pkg::mtp_out_link_t link_in
);

  localparam int unsigned Rails = 4;
  localparam int unsigned ProductW = 32;
  localparam int unsigned GainFracBits = 14;
  localparam int unsigned ScaleStages = 4;
  localparam int unsigned RampStages = 4;
  localparam int unsigned RampW = mtp_out_pkg::LinkRampW;
  localparam int unsigned LimitW = mtp_out_pkg::LimitW;
  localparam int unsigned LinkPowerW = mtp_out_pkg::LinkPowerW;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned MarkerTaps = 7;

  // Stage of each configuration copy, counted from the input register as stage 1
  localparam int unsigned StepStage = 4;
  localparam int unsigned WindowStage = 4;
  localparam int unsigned PeakStage = 7;
  localparam int unsigned LimitStage = 8;

  // Clocks from the pin changing, or from an over-power pair at din, to a zero output,
  // and the clocks at which each cause appears
  localparam int unsigned FaultBound = 16;
  localparam int unsigned PinCauseDelay = 2;
  localparam int unsigned PeakCauseStage = 8;
  localparam int unsigned AvgCauseStage = 9;

  typedef logic signed [SampleW-1:0] rail_t;
  typedef logic signed [SampleW:0] factor_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic [RampW-1:0] ramp_t;

  localparam product_t RoundHalf = product_t'(1 << (GainFracBits - 1));
  localparam rail_t RailMax = rail_t'(2 ** (SampleW - 1) - 1);
  localparam rail_t RailMin = rail_t'(-(2 ** (SampleW - 1)));
  localparam ramp_t RampUnity = ramp_t'(1 << GainFracBits);
  localparam ramp_t RampFall = ramp_t'(4096);

  typedef struct packed {
    logic       valid;
    logic       wide;
    logic [1:0] sat_count;
    mtp_pair_t  pair;
  } scaled_t;

  typedef struct packed {
    logic       valid;
    logic       pa_en;
    logic       wide;
    ramp_t      ramp;
    logic [1:0] sat_count;
    mtp_pair_t  pair;
  } dac_word_t;

  typedef struct packed {
    logic avg;
    logic peak;
    logic pin;
  } cause_t;

  if (LatOut != ScaleStages + RampStages) begin : g_depth_check
    $error("mtp_out: LatOut does not match the scaling and ramp stages");
  end

  // Marker position
  logic [MarkerTaps:1] marker_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= '0;
    end else begin
      marker_q <= {marker_q[MarkerTaps-1:1], din.marker};
    end
  end

  // Held configuration
  // Each copy is loaded as the marker pair enters the stage that uses it. The copies
  // load from out_cfg_q, which the next marker at din can only replace after the
  // current pair has passed stage 8.
  mtp_out_cfg_t              out_cfg_q;
  logic                      enable_q;
  logic                      wide_q;
  logic         [ GainW-1:0] step_q;
  logic         [       3:0] window_q;
  logic                      protect_q;
  logic         [      31:0] peak_threshold_q;
  logic         [ShiftW-1:0] limit_shift;
  logic         [LimitW-1:0] limit_q;

  // The block mean is S >> (W + 1), or S >> (W + 2) for a lead in wide mode, and it is
  // above T exactly when S is above T shifted up by the same amount with ones below.
  assign limit_shift = ShiftW'(out_cfg_q.avg_window_log2) + ShiftW'(1) +
      ShiftW'(wide_q && !Partner);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cfg_q        <= '0;
      enable_q         <= 1'b0;
      wide_q           <= 1'b0;
      step_q           <= '0;
      window_q         <= '0;
      protect_q        <= 1'b0;
      peak_threshold_q <= '0;
      limit_q          <= '0;
    end else begin
      if (din.marker) begin
        out_cfg_q <= chain_cfg.out;
        enable_q  <= chain_cfg.enable;
        wide_q    <= chain_cfg.wide;
      end
      if (marker_q[StepStage-1]) step_q <= out_cfg_q.ramp_step;
      if (marker_q[WindowStage-1]) begin
        window_q  <= out_cfg_q.avg_window_log2;
        protect_q <= out_cfg_q.protect_enable;
      end
      if (marker_q[PeakStage-1]) peak_threshold_q <= out_cfg_q.peak_threshold;
      if (marker_q[LimitStage-1]) begin
        limit_q <= (LimitW'(out_cfg_q.avg_threshold) << limit_shift) |
            ~({LimitW{1'b1}} << limit_shift);
      end
    end
  end

  // Input register
  rail_t x_q[Rails];

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < Rails; r++) begin
      x_q[r] <= $signed(din.p[r*SampleW+:SampleW]);
    end
  end

  // Gain product
  // The product of a 16-bit rail and an unsigned 16-bit gain, rounding
  // constant included, always fits in 32 signed bits.
  product_t product_q       [Rails];
  logic     product_valid_q;
  logic     product_wide_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < Rails; r++) begin
      product_q[r] <= product_t'(factor_t'(x_q[r]) * $signed({1'b0, out_cfg_q.gain}));
    end
  end

  // Rounding
  product_t rounded_q       [Rails];
  logic     rounded_valid_q;
  logic     rounded_wide_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < Rails; r++) begin
      rounded_q[r] <= product_q[r] + RoundHalf;
    end
  end

  // Saturation
  product_t scaled   [Rails];
  rail_t    limited  [Rails];
  logic     rail_sat [Rails];
  scaled_t  scaled_q;

  always_comb begin
    for (int unsigned r = 0; r < Rails; r++) begin
      scaled[r] = rounded_q[r] >>> GainFracBits;
      if (scaled[r] > product_t'(RailMax)) begin
        limited[r]  = RailMax;
        rail_sat[r] = 1'b1;
      end else if (scaled[r] < product_t'(RailMin)) begin
        limited[r]  = RailMin;
        rail_sat[r] = 1'b1;
      end else begin
        limited[r]  = rail_t'(scaled[r]);
        rail_sat[r] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
      product_wide_q  <= 1'b0;
      rounded_valid_q <= 1'b0;
      rounded_wide_q  <= 1'b0;
      scaled_q        <= '0;
    end else begin
      product_valid_q    <= enable_q;
      product_wide_q     <= wide_q;
      rounded_valid_q    <= product_valid_q;
      rounded_wide_q     <= product_wide_q;
      scaled_q.valid     <= rounded_valid_q;
      scaled_q.wide      <= rounded_wide_q;
      scaled_q.sat_count <= '0;
      scaled_q.pair      <= '0;
      if (rounded_valid_q) begin
        scaled_q.sat_count <= 2'(rail_sat[3] | rail_sat[2]) + 2'(rail_sat[1] | rail_sat[0]);
        scaled_q.pair <= {limited[3], limited[2], limited[1], limited[0]};
      end
    end
  end

  // Power detectors
  logic                       peak_event;
  logic                       avg_event;
  logic [1:0][LinkPowerW-1:0] own_power;

  mtp_out_power #(
      .PortOffset(LatOut - ScaleStages)
  ) u_power (
      .clk           (clk),
      .rst_n         (rst_n),
      .pair          (scaled_q.pair),
      .wide          (scaled_q.wide && !Partner),
      .window        (window_q),
      .protect       (protect_q),
      .peak_threshold(peak_threshold_q),
      .avg_limit     (limit_q),
      .power         (own_power),
      .remote_power  (link_in.power),
      .peak_event    (peak_event),
      .avg_event     (avg_event)
  );

  // Fault latch
  // Each cause is sticky until a clear, and a clear in a clock with the cause
  // still present leaves it set. A partner in wide mode takes no cause.
  logic      pin_sync;
  logic      partner_wide;
  cause_t    cause;
  cause_t    cause_q;
  cause_t    cause_next;
  logic      fault_next;
  logic      fault_q;
  logic      fault_set_q;
  dac_word_t ramped_q;

  mtp_sync2 #(
      .Width(1)
  ) u_fault_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pa_fault),
      .q    (pin_sync)
  );

  assign partner_wide = Partner && ramped_q.wide;
  assign cause = partner_wide ? cause_t'('0) : cause_t'{
          avg: avg_event,
          peak: peak_event,
          pin: pin_sync
      };
  assign cause_next = cause | (pa_clear ? '0 : cause_q);
  assign fault_next = |cause_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q     <= '0;
      fault_q     <= 1'b0;
      fault_set_q <= 1'b0;
    end else begin
      cause_q     <= cause_next;
      fault_q     <= fault_next;
      fault_set_q <= (|cause) && (!fault_q || pa_clear);
    end
  end

  assign pa_status    = {cause_q.avg, cause_q.peak, cause_q.pin, fault_q};
  assign pa_fault_set = fault_set_q;

  // Ramp state of the pair entering stage 5
  // A fault drops the gain by a quarter of unity per clock, whatever ramp_step is.
  logic  [RampW:0] ramp_sum;
  logic            ramp_full;
  ramp_t           ramp_next;
  ramp_t           ramp_q;

  assign ramp_sum = {1'b0, ramp_q} + step_q;
  assign ramp_full = (step_q == '0) || (step_q[GainW-1:RampW] != '0) ||
      (ramp_sum >= (RampW + 1)'(RampUnity));

  always_comb begin
    if (!scaled_q.valid) begin
      ramp_next = '0;
    end else if (fault_next) begin
      ramp_next = (ramp_q > RampFall) ? ramp_q - RampFall : '0;
    end else if (ramp_full) begin
      ramp_next = RampUnity;
    end else begin
      ramp_next = ramp_t'(ramp_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_q <= '0;
    end else begin
      ramp_q <= ramp_next;
    end
  end

  assign link_out = '{ramp: ramp_q, power: own_power};

  // Stage 5
  scaled_t held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= scaled_q;
    end
  end

  // Applied gain
  // A partner in wide mode loads the lead's ramp state in the clock in which the
  // lead loads its own, so all four samples of a clock get the same gain.
  scaled_t applied_q;
  ramp_t   gain_q;
  logic    pins_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= '0;
      gain_q    <= '0;
      pins_q    <= 1'b0;
    end else begin
      applied_q <= held_q;
      if (Partner && held_q.wide) begin
        gain_q <= link_in.ramp;
        pins_q <= 1'b0;
      end else begin
        gain_q <= ramp_q;
        pins_q <= 1'b1;
      end
    end
  end

  // Ramp product
  product_t       ramp_product_q   [Rails];
  logic           ramp_valid_q;
  logic           ramp_wide_q;
  logic           ramp_pa_en_q;
  logic     [1:0] ramp_sat_count_q;
  ramp_t          ramp_applied_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < Rails; r++) begin
      ramp_product_q[r] <=
          product_t'($signed(applied_q.pair[r*SampleW+:SampleW]) * $signed({1'b0, gain_q}));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_valid_q     <= 1'b0;
      ramp_wide_q      <= 1'b0;
      ramp_pa_en_q     <= 1'b0;
      ramp_sat_count_q <= '0;
      ramp_applied_q   <= '0;
    end else begin
      ramp_valid_q     <= applied_q.valid;
      ramp_wide_q      <= applied_q.wide;
      ramp_pa_en_q     <= pins_q && applied_q.valid && (gain_q != '0);
      ramp_sat_count_q <= applied_q.sat_count;
      ramp_applied_q   <= pins_q ? gain_q : '0;
    end
  end

  // Ramp rounding
  // |y1 * R| is at most 2^29, so the rounded result always fits 16 bits.
  product_t ramp_rounded[Rails];

  always_comb begin
    for (int unsigned r = 0; r < Rails; r++) begin
      ramp_rounded[r] = ramp_product_q[r] + RoundHalf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramped_q <= '0;
    end else begin
      ramped_q.valid     <= ramp_valid_q;
      ramped_q.pa_en     <= ramp_pa_en_q;
      ramped_q.wide      <= ramp_wide_q;
      ramped_q.ramp      <= ramp_applied_q;
      ramped_q.sat_count <= ramp_sat_count_q;
      ramped_q.pair      <= '0;
      if (ramp_valid_q) begin
        for (int unsigned r = 0; r < Rails; r++) begin
          ramped_q.pair[r*SampleW+:SampleW] <= ramp_rounded[r][GainFracBits+:SampleW];
        end
      end
    end
  end

  assign dac_data      = ramped_q.pair;
  assign dac_valid     = ramped_q.valid;
  assign out_sat_event = ramped_q.sat_count;
  assign pa_en         = ramped_q.pa_en;
  assign pa_ramp       = GainW'(ramped_q.ramp);

`ifndef SYNTHESIS
  a_marker_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
      din.marker && chain_cfg.enable |-> ##LatOut dac_valid);

  a_marker_disables :
  assert property (@(posedge clk) disable iff (!rst_n)
      din.marker && !chain_cfg.enable |-> ##LatOut !dac_valid);

  a_valid_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_q |-> ##(LatOut-1) !dac_valid);

  a_zero_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !dac_valid |-> dac_data == '0);

  a_no_event_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !dac_valid |-> out_sat_event == '0);

  a_sat_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat_event <= 2'd2);

  // The commit protocol keeps at most one marker in the whole transmit path
  a_single_marker :
  assert property (@(posedge clk) disable iff (!rst_n) din.marker |=> !din.marker [* (LatOut - 1)]);

  // The output is zero within the bound after a fault, unless software clears it first
  a_pin_fault_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cause.pin ##1 !pa_clear [* (FaultBound - PinCauseDelay)] |-> dac_data == '0);

  a_peak_fault_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cause.peak ##1 !pa_clear [* (FaultBound - PeakCauseStage)] |-> dac_data == '0);

  a_avg_fault_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cause.avg ##1 !pa_clear [* (FaultBound - AvgCauseStage)] |-> dac_data == '0);

  if (Partner) begin : g_partner_checks
    // A wide partner's output follows the lead's ramp state three clocks later
    a_partner_follows_lead :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q.wide && (link_in.ramp == '0) |-> ##3 dac_data == '0);

    a_partner_pins_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        ramped_q.wide |-> !pa_en && (pa_ramp == '0));

    a_partner_no_cause :
    assert property (@(posedge clk) disable iff (!rst_n) ramped_q.wide |-> cause == '0);
  end

  a_latched_stays_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_q && (ramp_q == '0) && !pa_clear |=> ramp_q == '0);

  a_pa_en_low_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (pa_ramp == '0) |-> !pa_en);

  a_pa_en_follows_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pa_en |-> dac_valid);

  a_ramp_at_most_unity :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ramp_q <= RampUnity) && (pa_ramp <= GainW'(RampUnity)));

  a_fault_is_any_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fault_q == (|cause_q));
`endif

endmodule
