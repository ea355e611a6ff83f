// Time alignment unit. It reads the reference and feedback of one capture as
// the adaptation reader, finds the coarse lag in two windows and the fine
// phase with a Farrow interpolator and a score search, forms the gain and NMSE
// sums in a final pass, and then serves the aligned capture as a stream for as
// long as the engine holds the job.
module mtp_align
  import mtp_pkg::*;
  import mtp_align_pkg::*;
#(
    parameter type req_t = mtp_pkg::mtp_cap_req_t,
    parameter type rsp_t = mtp_pkg::mtp_cap_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic              [ LagW-1:0] lag_range,
    input  logic              [ConfW-1:0] conf_threshold,
    input  logic                          job_valid,
    output logic                          job_ready,
    input  mtp_job_t                      job,
    // The port name is fixed by the interface, and it is no C++ keyword.
    /* verilator lint_off SYMRSVDWORD */
    input  logic                          abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic                          result_valid,
    output mtp_align_result_t             result,
    input  logic                          stream_start,
    output logic                          stream_valid,
    input  logic                          stream_ready,
    output mtp_align_stream_t             stream,
    input  logic                          stream_done,
    output logic                          req_valid,
    input  logic                          req_ready,
    output req_t                          req,
    input  logic                          rsp_valid,
    input  rsp_t                          rsp,
    output logic                          busy
);

  // Reader
  logic rd_start;
  logic rd_flush;
  logic [RegionAddrW-1:0] rd_base;
  logic [IndexW-1:0] rd_ref_first;
  logic [IndexW-1:0] rd_ref_last;
  logic [IndexW-1:0] rd_fb_first;
  logic [IndexW-1:0] rd_fb_last;
  logic ref_valid;
  mtp_iq_t ref_sample;
  logic ref_pop;
  logic ref_done;
  logic fb_valid;
  mtp_iq_t fb_sample;
  logic fb_is_last;
  logic fb_pop;
  logic rd_idle;

  // Steps
  mtp_align_mode_e mode;
  logic pass_clear;
  logic [CorrLanes-1:0] lane_active;
  logic signed [FarrowTW-1:0] lane_t[CorrLanes];
  logic step;
  logic step_ref;
  logic step_shift;
  mtp_iq_t step_u;
  mtp_align_fb_t step_fb;

  // Interpolator
  logic fine_valid;
  mtp_align_fb_t fine_fb;
  mtp_iq_t fine_ua[CorrLanes];

  // Lanes and search
  logic signed [AccW-1:0] acc_re[CorrLanes];
  logic signed [AccW-1:0] acc_im[CorrLanes];
  logic [TermCountW-1:0] count;
  logic pass_done;
  logic power_clear;
  logic power_start;
  logic signed [TagW-1:0] power_tag_base;
  logic power_tag_wide;
  logic [LagW-1:0] power_range;
  logic power_done;
  logic signed [TagW-1:0] power_best;
  logic power_finish;
  logic power_conf_valid;
  logic [ConfW-1:0] power_conf;
  logic power_issue_valid;
  logic [LaneIdxW-1:0] power_issue_lane;
  logic power_lane_valid;
  logic [PowerW-1:0] power_lane;
  logic signed [TagW-1:0] power_lane_tag;

  // Fine score search
  logic [EnergyW-1:0] energy[CorrLanes];
  logic score_enable;
  logic score_hold;
  logic score_done;
  logic signed [PhaseW-1:0] score_best;

  // Stream buffer
  logic stream_out;
  logic stream_push;
  logic stream_flush;
  logic stream_end;
  logic buffer_valid;
  logic buffer_room;
  logic [StreamLevelW-1:0] stream_level;
  mtp_align_stream_t beat;

  mtp_align_reader #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_reader (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rd_start),
      .flush     (rd_flush),
      .base      (rd_base),
      .ref_first (rd_ref_first),
      .ref_last  (rd_ref_last),
      .fb_first  (rd_fb_first),
      .fb_last   (rd_fb_last),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req       (req),
      .rsp_valid (rsp_valid),
      .rsp       (rsp),
      .ref_valid (ref_valid),
      .ref_sample(ref_sample),
      .ref_pop   (ref_pop),
      .ref_done  (ref_done),
      .fb_valid  (fb_valid),
      .fb_sample (fb_sample),
      .fb_is_last(fb_is_last),
      .fb_pop    (fb_pop),
      .idle      (rd_idle)
  );

  mtp_align_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .lag_range       (lag_range),
      .conf_threshold  (conf_threshold),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .abort           (abort),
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
      .lane_t          (lane_t),
      .step            (step),
      .step_ref        (step_ref),
      .step_shift      (step_shift),
      .step_u          (step_u),
      .step_fb         (step_fb),
      .acc_re          (acc_re),
      .acc_im          (acc_im),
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

  mtp_align_farrow #(
      .tag_t(mtp_align_fb_t),
      .Lanes(CorrLanes)
  ) u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .shift    (step_shift),
      .sample   (step_u),
      .step     (step && (mode != ModeCoarse)),
      .tag      (step_fb),
      .t        (lane_t),
      .out_valid(fine_valid),
      .out_tag  (fine_fb),
      .ua       (fine_ua)
  );

  mtp_align_corr u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .mode       (mode),
      .clear      (pass_clear),
      .lane_active(lane_active),
      .step       (step && (mode == ModeCoarse)),
      .step_ref   (step_ref),
      .step_u     (step_u),
      .step_fb    (step_fb),
      .fine_valid (fine_valid),
      .fine_fb    (fine_fb),
      .fine_ua    (fine_ua),
      .acc_re     (acc_re),
      .acc_im     (acc_im),
      .energy     (energy),
      .count      (count),
      .pass_done  (pass_done)
  );

  mtp_align_power u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (power_clear),
      .start      (power_start),
      .hold       (score_hold),
      .acc_re     (acc_re),
      .acc_im     (acc_im),
      .lane_active(lane_active),
      .tag_base   (power_tag_base),
      .tag_wide   (power_tag_wide),
      .range_lags (power_range),
      .done       (power_done),
      .best_tag   (power_best),
      .issue_valid(power_issue_valid),
      .issue_lane (power_issue_lane),
      .lane_valid (power_lane_valid),
      .lane_power (power_lane),
      .lane_tag   (power_lane_tag),
      .finish     (power_finish),
      .conf_valid (power_conf_valid),
      .conf       (power_conf)
  );

  mtp_align_score u_score (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (score_enable),
      .issue_valid(power_issue_valid),
      .issue_lane (power_issue_lane),
      .energy     (energy),
      .lane_valid (power_lane_valid),
      .lane_power (power_lane),
      .lane_tag   (power_lane_tag),
      .search_done(power_done),
      .hold       (score_hold),
      .done       (score_done),
      .best_phase (score_best)
  );

  // Aligned stream buffer
  assign stream_out  = fine_valid && (mode == ModeStream);
  assign stream_push = stream_out && !stream_flush;

  always_comb begin
    beat.last = fine_fb.last;
    beat.term = fine_fb.term;
    beat.u = fine_ua[0];
    beat.y = fine_fb.y;
  end

  mtp_fifo #(
      .data_t(mtp_align_stream_t),
      .Depth (StreamDepth)
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_push),
      .in_ready (buffer_room),
      .in_data  (beat),
      .out_valid(buffer_valid),
      .out_ready(stream_ready || stream_flush),
      .out_data (stream),
      .count    (stream_level)
  );

  assign stream_valid = buffer_valid && !stream_flush;
  assign stream_end   = stream_valid && stream_ready && stream.last;

`ifndef SYNTHESIS
  a_job_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> !busy);

  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid && !stream_ready && !abort && !stream_done |=> stream_valid && $stable(
      stream
  ));

  a_stream_room :
  assert property (@(posedge clk) disable iff (!rst_n) stream_push |-> buffer_room);

  a_req_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !req.write);

  a_busy_ready :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !job_ready);
`endif

endmodule
