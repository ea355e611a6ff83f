// Layout top for the lag power search of the alignment unit, with the lane sums on packed ports
module mtp_pnr_align_power
  import mtp_pkg::*;
  import mtp_align_pkg::*;
(
    input  logic                                  clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  clear,
    input  logic                                  start,
    input  logic                                  hold,
    input  logic signed [CorrLanes-1:0][AccW-1:0] acc_re,
    input  logic signed [CorrLanes-1:0][AccW-1:0] acc_im,
    input  logic        [CorrLanes-1:0]           lane_active,
    input  logic signed [     TagW-1:0]           tag_base,
    input  logic                                  tag_wide,
    input  logic        [     LagW-1:0]           range_lags,
    output logic                                  done,
    output logic signed [     TagW-1:0]           best_tag,
    output logic                                  issue_valid,
    output logic        [ LaneIdxW-1:0]           issue_lane,
    output logic                                  lane_valid,
    output logic        [   PowerW-1:0]           lane_power,
    output logic signed [     TagW-1:0]           lane_tag,
    input  logic                                  finish,
    output logic                                  conf_valid,
    output logic        [    ConfW-1:0]           conf
);

  logic signed [AccW-1:0] re_lanes[CorrLanes];
  logic signed [AccW-1:0] im_lanes[CorrLanes];

  for (genvar k = 0; k < CorrLanes; k++) begin : g_unpack
    assign re_lanes[k] = acc_re[k];
    assign im_lanes[k] = acc_im[k];
  end

  mtp_align_power u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .start      (start),
      .hold       (hold),
      .acc_re     (re_lanes),
      .acc_im     (im_lanes),
      .lane_active(lane_active),
      .tag_base   (tag_base),
      .tag_wide   (tag_wide),
      .range_lags (range_lags),
      .done       (done),
      .best_tag   (best_tag),
      .issue_valid(issue_valid),
      .issue_lane (issue_lane),
      .lane_valid (lane_valid),
      .lane_power (lane_power),
      .lane_tag   (lane_tag),
      .finish     (finish),
      .conf_valid (conf_valid),
      .conf       (conf)
  );

endmodule
