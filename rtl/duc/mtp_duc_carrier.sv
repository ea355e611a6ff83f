// One carrier of the DUC: interpolation by three, NCO mixer and gain.
// Carrier samples shift into an 18-deep delay line on each strobe, and one bank
// of 18 multipliers per rail computes the three output phases in the three clocks
// that follow. In the 400 MHz mode the same bank computes three of the six phases
// of the wide filter, the even ones in the lead and the odd ones in the partner,
// and the NCO steps two wide samples a clock. Each stage loads its part of the
// configuration when the commit marker reaches it, so every composite sample sees
// exactly one configuration.
module mtp_duc_carrier
  import mtp_pkg::*;
  import mtp_coef_pkg::*;
#(
    parameter int unsigned Latency = 13,
    parameter bit          Partner = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             strobe,
    input  logic             marker,
    input  mtp_carrier_cfg_t cfg,
    input  logic             wide,
    input  mtp_iq_t          x,
    output mtp_iq_t          g
);

  localparam int unsigned Interp = 3;
  localparam int unsigned WideInterp = 6;
  localparam int unsigned TapsPerPhase = DucTaps / Interp;
  localparam int unsigned Lane = Partner ? 1 : 0;
  localparam int unsigned FirLatency = 1 + $clog2(TapsPerPhase);
  localparam int unsigned NcoLatency = 5;
  localparam int unsigned AccW = 32;

  // Clock after the strobe in which each stage holds phase 0 of the sample
  localparam int unsigned FirStage = 1;
  localparam int unsigned UStage = FirStage + FirLatency + 1;
  localparam int unsigned PhaseStage = UStage - NcoLatency;
  localparam int unsigned WStage = UStage + 3;
  localparam int unsigned GStage = WStage + 2;

  // Rounding shifts of the filter, mixer and gain
  localparam int unsigned FilterShift = 13;
  localparam int unsigned MixerShift = 15;
  localparam int unsigned GainShift = 14;

  typedef logic signed [AccW-1:0] acc_t;

  if (GStage != Latency) begin : g_latency_check
    $error("mtp_duc_carrier: pipeline depth %0d does not match Latency %0d", GStage, Latency);
  end

  if (DucWideTaps != WideInterp * TapsPerPhase) begin : g_wide_taps_check
    $error("mtp_duc_carrier: the wide set needs %0d taps per phase", DucWideTaps / WideInterp);
  end

  function automatic mtp_rail_t round_sat(acc_t value, int unsigned shift);
    acc_t rounded;
    rounded = (value + (acc_t'(1) <<< (shift - 1))) >>> shift;
    if (rounded > acc_t'(32767)) begin
      return 16'sd32767;
    end else if (rounded < acc_t'(-32768)) begin
      return -16'sd32768;
    end
    return mtp_rail_t'(rounded);
  endfunction

  logic             [    WStage:1] marker_q;
  logic             [PhaseStage:1] strobe_q;
  mtp_carrier_cfg_t                cfg_q;
  logic                            wide_q;
  logic                            restart_q;
  logic             [    NcoW-1:0] nco_step_q;
  logic             [    NcoW-1:0] nco_start;
  logic             [   GainW-1:0] gain_q;
  logic                            active_q;
  logic                            nco_live_q;

  mtp_iq_t                         history_q  [TapsPerPhase];
  logic signed      [        15:0] coef_q     [TapsPerPhase];
  mtp_rail_t                       in_phase   [TapsPerPhase];
  mtp_rail_t                       quadrature [TapsPerPhase];
  logic             [BwClassW-1:0] class_sel;
  logic                            wide_sel;
  int unsigned                     phase_sel;
  acc_t                            filtered_i;
  acc_t                            filtered_q;
  mtp_iq_t                         u_q;
  mtp_iq_t                         phasor;
  acc_t                            mix_ic_q;
  acc_t                            mix_qs_q;
  acc_t                            mix_is_q;
  acc_t                            mix_qc_q;
  acc_t                            mix_i_q;
  acc_t                            mix_q_q;
  mtp_iq_t                         w_q;
  acc_t                            scaled_i_q;
  acc_t                            scaled_q_q;

  // Commit and strobe tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= '0;
      strobe_q <= '0;
      cfg_q <= '0;
      wide_q <= 1'b0;
      restart_q <= 1'b0;
      nco_step_q <= '0;
      gain_q <= '0;
      active_q <= 1'b0;
      nco_live_q <= 1'b0;
    end else begin
      marker_q <= {marker_q[WStage-1:1], marker};
      strobe_q <= {strobe_q[PhaseStage-1:1], strobe};
      if (marker) begin
        cfg_q <= cfg;
        wide_q <= wide;
        restart_q <= (cfg.nco_fcw != cfg_q.nco_fcw) || (cfg.enable && !cfg_q.enable) ||
            (wide != wide_q);
      end
      if (marker_q[PhaseStage-1]) begin
        nco_step_q <= wide_q ? {cfg_q.nco_fcw[NcoW-2:0], 1'b0} : cfg_q.nco_fcw;
      end
      if (marker_q[WStage-1]) begin
        gain_q <= cfg_q.gain;
      end
      if (marker_q[WStage]) begin
        active_q <= cfg_q.enable;
      end
      if (strobe_q[PhaseStage]) begin
        nco_live_q <= 1'b1;
      end
    end
  end

  // Delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '{default: '0};
    end else if (strobe) begin
      history_q[0] <= x;
      for (int unsigned j = 1; j < TapsPerPhase; j++) begin
        history_q[j] <= history_q[j-1];
      end
    end
  end

  // Coefficients for the phase computed in the next clock
  assign class_sel = marker ? cfg.bw_class : cfg_q.bw_class;
  assign wide_sel  = marker ? wide : wide_q;

  always_comb begin
    if (strobe) begin
      phase_sel = 0;
    end else if (strobe_q[1]) begin
      phase_sel = 1;
    end else begin
      phase_sel = 2;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < TapsPerPhase; j++) begin
      if (wide_sel) begin
        coef_q[j] <= DucWideCoef[32'(class_sel)*DucWideTaps+WideInterp*j+2*phase_sel+Lane];
      end else begin
        coef_q[j] <= DucCoef[32'(class_sel)*DucTaps+Interp*j+phase_sel];
      end
    end
  end

  // Polyphase filter
  always_comb begin
    for (int unsigned j = 0; j < TapsPerPhase; j++) begin
      in_phase[j]   = history_q[j].i;
      quadrature[j] = history_q[j].q;
    end
  end

  mtp_duc_fir #(
      .Taps(TapsPerPhase)
  ) u_fir_i (
      .clk (clk),
      .coef(coef_q),
      .taps(in_phase),
      .sum (filtered_i)
  );

  mtp_duc_fir #(
      .Taps(TapsPerPhase)
  ) u_fir_q (
      .clk (clk),
      .coef(coef_q),
      .taps(quadrature),
      .sum (filtered_q)
  );

  always_ff @(posedge clk) begin
    u_q.i <= round_sat(filtered_i, FilterShift);
    u_q.q <= round_sat(filtered_q, FilterShift);
  end

  // NCO, with the partner of a wide pair one wide sample ahead of the lead
  assign nco_start = (Partner && wide_q) ? cfg_q.nco_fcw : '0;

  mtp_duc_nco u_nco (
      .clk    (clk),
      .rst_n  (rst_n),
      .run    (nco_live_q || strobe_q[PhaseStage]),
      .restart(marker_q[PhaseStage-1] && restart_q),
      .start  (nco_start),
      .step   (nco_step_q),
      .phasor (phasor)
  );

  // Mixer
  always_ff @(posedge clk) begin
    mix_ic_q <= u_q.i * phasor.i;
    mix_qs_q <= u_q.q * phasor.q;
    mix_is_q <= u_q.i * phasor.q;
    mix_qc_q <= u_q.q * phasor.i;
  end

  always_ff @(posedge clk) begin
    mix_i_q <= mix_ic_q - mix_qs_q;
    mix_q_q <= mix_is_q + mix_qc_q;
  end

  always_ff @(posedge clk) begin
    w_q.i <= round_sat(mix_i_q, MixerShift);
    w_q.q <= round_sat(mix_q_q, MixerShift);
  end

  // Gain
  always_ff @(posedge clk) begin
    scaled_i_q <= acc_t'(w_q.i) * acc_t'($signed({1'b0, gain_q}));
    scaled_q_q <= acc_t'(w_q.q) * acc_t'($signed({1'b0, gain_q}));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g <= '0;
    end else if (active_q) begin
      g.i <= round_sat(scaled_i_q, GainShift);
      g.q <= round_sat(scaled_q_q, GainShift);
    end else begin
      g <= '0;
    end
  end

`ifndef SYNTHESIS
  // The configuration register feeds stages up to WStage clocks after a marker
  a_marker_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> marker_q == '0);
`endif

endmodule
