// Layout top for the alignment job control and its fine score search, wired as in the unit
module mtp_pnr_align_control
  import mtp_pkg::*;
  import mtp_align_pkg::*;
(
    input logic clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Job control
    input  logic              [        LagW-1:0]               lag_range,
    input  logic              [       ConfW-1:0]               conf_threshold,
    input  logic                                               job_valid,
    output logic                                               job_ready,
    input  mtp_job_t                                           job,
    input  logic                                               job_abort,
    output logic                                               result_valid,
    output mtp_align_result_t                                  result,
    input  logic                                               stream_start,
    input  logic                                               stream_done,
    output logic                                               busy,
    output logic                                               rd_start,
    output logic                                               rd_flush,
    output logic              [ RegionAddrW-1:0]               rd_base,
    output logic              [      IndexW-1:0]               rd_ref_first,
    output logic              [      IndexW-1:0]               rd_ref_last,
    output logic              [      IndexW-1:0]               rd_fb_first,
    output logic              [      IndexW-1:0]               rd_fb_last,
    input  logic                                               ref_valid,
    input  mtp_iq_t                                            ref_sample,
    output logic                                               ref_pop,
    input  logic                                               ref_done,
    input  logic                                               fb_valid,
    input  mtp_iq_t                                            fb_sample,
    input  logic                                               fb_is_last,
    output logic                                               fb_pop,
    input  logic                                               rd_idle,
    output mtp_align_mode_e                                    mode,
    output logic                                               pass_clear,
    output logic              [   CorrLanes-1:0]               lane_active,
    output logic signed       [   CorrLanes-1:0][FarrowTW-1:0] lane_t,
    output logic                                               step,
    output logic                                               step_ref,
    output logic                                               step_shift,
    output mtp_iq_t                                            step_u,
    output mtp_align_fb_t                                      step_fb,
    input  logic signed       [   CorrLanes-1:0][    AccW-1:0] acc_re,
    input  logic signed       [   CorrLanes-1:0][    AccW-1:0] acc_im,
    input  logic              [  TermCountW-1:0]               count,
    input  logic                                               pass_done,
    output logic                                               power_clear,
    output logic                                               power_start,
    output logic signed       [        TagW-1:0]               power_tag_base,
    output logic                                               power_tag_wide,
    output logic              [        LagW-1:0]               power_range,
    input  logic                                               power_done,
    input  logic signed       [        TagW-1:0]               power_best,
    output logic                                               power_finish,
    input  logic                                               power_conf_valid,
    input  logic              [       ConfW-1:0]               power_conf,
    input  logic                                               stream_out,
    input  logic              [StreamLevelW-1:0]               stream_level,
    input  logic                                               stream_end,
    output logic                                               stream_flush,

    // Fine score search
    input  logic                                     issue_valid,
    input  logic        [ LaneIdxW-1:0]              issue_lane,
    input  logic        [CorrLanes-1:0][EnergyW-1:0] energy,
    input  logic                                     lane_valid,
    input  logic        [   PowerW-1:0]              lane_power,
    input  logic signed [     TagW-1:0]              lane_tag,
    output logic                                     score_hold
);

  logic signed [FarrowTW-1:0] t_lanes[CorrLanes];
  logic signed [AccW-1:0] re_lanes[CorrLanes];
  logic signed [AccW-1:0] im_lanes[CorrLanes];
  logic [EnergyW-1:0] energy_lanes[CorrLanes];

  for (genvar k = 0; k < CorrLanes; k++) begin : g_lane
    assign lane_t[k] = t_lanes[k];
    assign re_lanes[k] = acc_re[k];
    assign im_lanes[k] = acc_im[k];
    assign energy_lanes[k] = energy[k];
  end

  // Score search handshake, as in the unit
  logic score_enable;
  logic score_done;
  logic signed [PhaseW-1:0] score_best;

  mtp_align_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .lag_range       (lag_range),
      .conf_threshold  (conf_threshold),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .abort           (job_abort),
      .result_valid    (result_valid),
      .result          (result),
      .stream_start    (stream_start),
      .stream_done     (stream_done),
      .busy            (busy),
      .rd_start        (rd_start),
      .rd_flush        (rd_flush),
      .rd_base         (rd_base),
      .rd_ref_first    (rd_ref_first),
      .rd_ref_last     (rd_ref_last),
      .rd_fb_first     (rd_fb_first),
      .rd_fb_last      (rd_fb_last),
      .ref_valid       (ref_valid),
      .ref_sample      (ref_sample),
      .ref_pop         (ref_pop),
      .ref_done        (ref_done),
      .fb_valid        (fb_valid),
      .fb_sample       (fb_sample),
      .fb_is_last      (fb_is_last),
      .fb_pop          (fb_pop),
      .rd_idle         (rd_idle),
      .mode            (mode),
      .pass_clear      (pass_clear),
      .lane_active     (lane_active),
      .lane_t          (t_lanes),
      .step            (step),
      .step_ref        (step_ref),
      .step_shift      (step_shift),
      .step_u          (step_u),
      .step_fb         (step_fb),
      .acc_re          (re_lanes),
      .acc_im          (im_lanes),
      .count           (count),
      .pass_done       (pass_done),
      .power_clear     (power_clear),
      .power_start     (power_start),
      .power_tag_base  (power_tag_base),
      .power_tag_wide  (power_tag_wide),
      .power_range     (power_range),
      .power_done      (power_done),
      .power_best      (power_best),
      .power_finish    (power_finish),
      .power_conf_valid(power_conf_valid),
      .power_conf      (power_conf),
      .score_enable    (score_enable),
      .score_done      (score_done),
      .score_best      (score_best),
      .stream_out      (stream_out),
      .stream_level    (stream_level),
      .stream_end      (stream_end),
      .stream_flush    (stream_flush)
  );

  mtp_align_score u_score (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (score_enable),
      .issue_valid(issue_valid),
      .issue_lane (issue_lane),
      .energy     (energy_lanes),
      .lane_valid (lane_valid),
      .lane_power (lane_power),
      .lane_tag   (lane_tag),
      .search_done(power_done),
      .hold       (score_hold),
      .done       (score_done),
      .best_phase (score_best)
  );

endmodule
