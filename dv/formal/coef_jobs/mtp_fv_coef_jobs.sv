// Formal harness of the coefficient manager's job controller
module mtp_fv_coef_jobs
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 2,
    // Clocks the alignment unit may take to go idle after an abort or a release, and the
    // engine to end a task after an abort. The specification gives 1,100 and 200.
    parameter int unsigned AlignIdleClocks = 6,
    parameter int unsigned EngineAbortClocks = 4,
    // Clocks from an abort to the end pulse of the job. With the unit times above, the drain
    // of the LUT conversion is the longest path.
    parameter int unsigned AbortClocks = 19
) (
    input logic clk,

    input logic           [NumChains-1:0]      adapt_enable,
    input logic           [NumChains-1:0][7:0] mu,
    input mtp_basis_cfg_t [NumChains-1:0]      basis,
    input logic           [NumChains-1:0]      lut_bank_cfg,
    input logic           [NumChains-1:0]      tx_change,
    input logic           [NumChains-1:0]      pa_fault,
    input logic           [NumChains-1:0]      unfreeze,
    input mtp_fp_t                             judge_scatter,

    input logic     job_valid,
    input mtp_job_t job,
    input logic     job_abort,

    // Free choices of the alignment unit
    input logic              align_answer,
    input mtp_align_result_t align_answer_result,
    input logic              align_idle_early,

    // Free choices of the engine
    input logic              engine_answer,
    input mtp_nmse_result_t  nmse_answer,
    input mtp_solve_result_t solve_answer,
    input logic              stream_done_early,
    input logic              delta_offer,
    input mtp_delta_t        delta,

    input logic         lut_wr_ready,
    input logic         coef_wr_valid,
    input mtp_coef_wr_t coef_wr,
    input logic [ChainIdxW-1:0] coef_rd_chain,
    input logic                 coef_rd_set,
    input logic [ CoefIdxW-1:0] coef_rd_index
);

  localparam int unsigned AgeW = $clog2(AbortClocks + 2);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Manager ports
  logic                          job_ready;
  logic                          job_end_valid;
  logic          [ChainIdxW-1:0] job_end_chain;
  mtp_job_end_e                  job_end;
  mtp_cause_e                    job_end_cause;
  logic                          slot_release_valid;
  logic          [ CapSlotW-1:0] slot_release_slot;
  logic                          job_busy;
  logic          [ChainIdxW-1:0] job_chain;
  mtp_job_step_e                 job_step;

  logic              align_job_valid;
  logic              align_job_ready;
  mtp_job_t          align_job;
  logic              align_abort;
  logic              align_result_valid;
  mtp_align_result_t align_result;

  logic              nmse_valid;
  logic              nmse_ready;
  mtp_align_result_t nmse_req;
  logic              nmse_done;
  mtp_nmse_result_t  nmse_result;
  logic              solve_valid;
  logic              solve_ready;
  mtp_solve_req_t    solve_req;
  logic              solve_done;
  mtp_solve_result_t solve_result;
  logic              delta_valid;
  logic              delta_ready;
  logic              adapt_abort;
  logic              solve_running;

  logic        lut_wr_valid;
  mtp_lut_wr_t lut_wr;

  logic             [NumChains-1:0]      lut_bank_own;
  logic             [NumChains-1:0]      lut_bank_sel;
  logic             [NumChains-1:0]      lut_bank_writeback;
  logic             [NumChains-1:0][1:0] lut_write_begin;
  logic             [NumChains-1:0][1:0] lut_write_end;
  logic                                  coef_wr_ready;
  mtp_cfp_t                              coef_rd_data;
  mtp_coef_status_t [NumChains-1:0]      status;

  mtp_coef #(
      .NumChains(NumChains)
  ) u_coef (
      .clk               (clk),
      .rst_n             (rst_n),
      .adapt_enable      (adapt_enable),
      .mu                (mu),
      .basis             (basis),
      .lut_bank_cfg      (lut_bank_cfg),
      .tx_change         (tx_change),
      .pa_fault          (pa_fault),
      .unfreeze          (unfreeze),
      .clear             ('0),
      .judge_scatter     (judge_scatter),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .job_abort         (job_abort),
      .job_end_valid     (job_end_valid),
      .job_end_chain     (job_end_chain),
      .job_end           (job_end),
      .job_end_cause     (job_end_cause),
      .slot_release_valid(slot_release_valid),
      .slot_release_slot (slot_release_slot),
      .job_busy          (job_busy),
      .job_chain         (job_chain),
      .job_step          (job_step),
      .align_job_valid   (align_job_valid),
      .align_job_ready   (align_job_ready),
      .align_job         (align_job),
      .align_abort       (align_abort),
      .align_result_valid(align_result_valid),
      .align_result      (align_result),
      .nmse_valid        (nmse_valid),
      .nmse_ready        (nmse_ready),
      .nmse_req          (nmse_req),
      .nmse_done         (nmse_done),
      .nmse_result       (nmse_result),
      .solve_valid       (solve_valid),
      .solve_ready       (solve_ready),
      .solve_req         (solve_req),
      .solve_done        (solve_done),
      .solve_result      (solve_result),
      .delta_valid       (delta_valid),
      .delta_ready       (delta_ready),
      .delta             (delta),
      .adapt_abort       (adapt_abort),
      .lut_wr_valid      (lut_wr_valid),
      .lut_wr_ready      (lut_wr_ready),
      .lut_wr            (lut_wr),
      .lut_bank_own      (lut_bank_own),
      .lut_bank_sel      (lut_bank_sel),
      .lut_bank_writeback(lut_bank_writeback),
      .lut_write_begin   (lut_write_begin),
      .lut_write_end     (lut_write_end),
      .coef_wr_valid     (coef_wr_valid),
      .coef_wr_ready     (coef_wr_ready),
      .coef_wr           (coef_wr),
      .coef_rd_chain     (coef_rd_chain),
      .coef_rd_set       (coef_rd_set),
      .coef_rd_index     (coef_rd_index),
      .coef_rd_data      (coef_rd_data),
      .status            (status)
  );

  // Scheduler rules
  always_comb begin
    if (rst_n) begin
      assume (32'(job.chain) < NumChains);
      assume (32'(coef_wr.chain) < NumChains);
      assume (delta.index < CoefIdxW'(MaxCoefs));
    end
  end

  mtp_fv_coef_units #(
      .AlignIdleClocks  (AlignIdleClocks),
      .EngineAbortClocks(EngineAbortClocks)
  ) u_units (
      .clk                (clk),
      .rst_n              (rst_n),
      .align_answer       (align_answer),
      .align_answer_result(align_answer_result),
      .align_idle_early   (align_idle_early),
      .engine_answer      (engine_answer),
      .nmse_answer        (nmse_answer),
      .solve_answer       (solve_answer),
      .stream_done_early  (stream_done_early),
      .align_job_valid    (align_job_valid),
      .align_job_ready    (align_job_ready),
      .align_abort        (align_abort),
      .align_result_valid (align_result_valid),
      .align_result       (align_result),
      .nmse_valid         (nmse_valid),
      .nmse_ready         (nmse_ready),
      .nmse_done          (nmse_done),
      .nmse_result        (nmse_result),
      .solve_valid        (solve_valid),
      .solve_ready        (solve_ready),
      .solve_done         (solve_done),
      .solve_result       (solve_result),
      .adapt_abort        (adapt_abort),
      .solve_running      (solve_running)
  );

  // Step beats come only while a solve task runs
  assign delta_valid = delta_offer && solve_running;

  // Job bookkeeping
  logic accept;
  logic job_open_q = 1'b0;
  mtp_job_t job_q = '0;
  logic abort_event;
  logic aborted_q = 1'b0;
  logic [AgeW-1:0] abort_age_q = '0;

  assign accept = job_valid && job_ready;
  assign abort_event = (accept && job_abort) || (job_open_q && !job_end_valid
      && (pa_fault[job_q.chain] || tx_change[job_q.chain] || !adapt_enable[job_q.chain]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
      aborted_q <= 1'b0;
      abort_age_q <= '0;
    end else begin
      if (accept) begin
        job_open_q <= 1'b1;
        job_q <= job;
      end else if (job_end_valid) begin
        job_open_q <= 1'b0;
      end

      if (job_end_valid) begin
        aborted_q <= 1'b0;
        abort_age_q <= '0;
      end else if (abort_event || aborted_q) begin
        aborted_q <= 1'b1;
        if (abort_age_q != '1) begin
          abort_age_q <= abort_age_q + 1'b1;
        end
      end
    end
  end

  // The update unit counts exactly the operations in the multiply-add chain during the
  // solve step and is idle outside it. This is an invariant of the design, joined to the
  // abort bound so that the bound becomes inductive.
  logic [3:0] chain_ops;
  logic damp_in_step;

  assign chain_ops = 4'(u_coef.op_valid_q) + 4'(u_coef.u_mul.valid_q[0]) + 4'(u_coef.u_mul.valid_q[1])
      + 4'(u_coef.u_mul.valid_q[2]) + 4'(u_coef.u_add.valid_q[0]) + 4'(u_coef.u_add.valid_q[1])
      + 4'(u_coef.u_add.valid_q[2]) + 4'(u_coef.u_add.valid_q[3]);
  assign damp_in_step = (job_step == StepSolve) ? u_coef.u_damp.in_flight_q == chain_ops
      : u_coef.u_damp.idle;

  // Properties
  always_comb begin
    if (rst_n) begin
      a_end_of_open_job : assert (!job_end_valid || job_open_q);
      a_accept_when_ended : assert (!accept || !job_open_q);
      a_release_with_end : assert (slot_release_valid == job_end_valid);
      a_release_slot : assert (!slot_release_valid || slot_release_slot == job_q.slot);
      a_end_chain : assert (!job_end_valid || job_end_chain == job_q.chain);
      a_abort_bound : assert ((!aborted_q || 32'(abort_age_q) <= AbortClocks) && damp_in_step);
      a_abort_end : assert (!(job_end_valid && aborted_q) || job_end == EndAbort);
      a_abort_no_swap : assert (!(|lut_write_end && (aborted_q || abort_event)));
    end
  end

endmodule
