// Layout top for one correlator lane and the Farrow interpolator, side by side.
// The interpolator is built with 4 of its 16 lanes, because all 16 come to about
// 100,000 cells, and its front end is the same at any lane count.
module mtp_pnr_align_parts
  import mtp_pkg::*;
  import mtp_align_pkg::*;
#(
    localparam int unsigned FarrowLanes = 4
) (
    input logic clk,
    input logic rst_n,

    // Correlator lane
    input  logic                      lane_clear,
    input  logic                      lane_enable,
    input  logic                      lane_energy_enable,
    input  mtp_iq_t                   lane_a,
    input  mtp_iq_t                   lane_b,
    output logic signed [   AccW-1:0] lane_acc_re,
    output logic signed [   AccW-1:0] lane_acc_im,
    output logic        [EnergyW-1:0] lane_energy,

    // Farrow interpolator
    input  logic                                     farrow_shift,
    input  mtp_iq_t                                  farrow_sample,
    input  logic                                     farrow_step,
    input  mtp_align_fb_t                            farrow_tag,
    input  logic          [FarrowLanes*FarrowTW-1:0] farrow_t,
    output logic                                     farrow_out_valid,
    output mtp_align_fb_t                            farrow_out_tag,
    output mtp_iq_t       [         FarrowLanes-1:0] farrow_ua
);

  logic signed [FarrowTW-1:0] phase_lanes[FarrowLanes];
  mtp_iq_t                    ua_lanes   [FarrowLanes];

  for (genvar k = 0; k < FarrowLanes; k++) begin : g_lane
    assign phase_lanes[k] = farrow_t[FarrowTW*k+:FarrowTW];
    assign farrow_ua[k]   = ua_lanes[k];
  end

  mtp_align_lane u_lane (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (lane_clear),
      .enable       (lane_enable),
      .energy_enable(lane_energy_enable),
      .a            (lane_a),
      .b            (lane_b),
      .acc_re       (lane_acc_re),
      .acc_im       (lane_acc_im),
      .energy       (lane_energy)
  );

  mtp_align_farrow #(
      .tag_t(mtp_align_fb_t),
      .Lanes(FarrowLanes)
  ) u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .shift    (farrow_shift),
      .sample   (farrow_sample),
      .step     (farrow_step),
      .tag      (farrow_tag),
      .t        (phase_lanes),
      .out_valid(farrow_out_valid),
      .out_tag  (farrow_out_tag),
      .ua       (ua_lanes)
  );

endmodule
