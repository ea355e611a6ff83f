// Job controller of the coefficient manager. It runs one job at a time
// through alignment, the NMSE task, the judge, the solve with the damped
// update and the LUT conversion, and ends every accepted job exactly once
// with its slot release. A PA fault, a transmit change or a cleared enable on
// the job's chain aborts the job, and so does the scheduler's flag for a cause
// met before we took it. The chain state itself is kept in mtp_coef_chains.
module mtp_coef_ctrl
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    input logic rst_n,
    input logic store_ready,

    input logic           [NumChains-1:0] adapt_enable,
    input mtp_basis_cfg_t [NumChains-1:0] basis,
    input logic           [NumChains-1:0] lut_bank_cfg,
    input logic           [NumChains-1:0] tx_change,
    input logic           [NumChains-1:0] pa_fault,
    input logic           [NumChains-1:0] unfreeze,
    input logic           [NumChains-1:0] clear,

    input  logic     job_valid,
    output logic     job_ready,
    input  mtp_job_t job,
    input  logic     job_abort,

    output logic                         job_end_valid,
    output logic         [ChainIdxW-1:0] job_end_chain,
    output mtp_job_end_e                 job_end,
    output mtp_cause_e                   job_end_cause,
    output logic                         slot_release_valid,
    output logic         [ CapSlotW-1:0] slot_release_slot,

    output logic                          job_busy,
    output logic          [ChainIdxW-1:0] job_chain,
    output mtp_job_step_e                 job_step,

    output logic              align_job_valid,
    input  logic              align_job_ready,
    output mtp_job_t          align_job,
    output logic              align_abort,
    input  logic              align_result_valid,
    input  mtp_align_result_t align_result,

    output logic              nmse_valid,
    input  logic              nmse_ready,
    output mtp_align_result_t nmse_req,
    input  logic              nmse_done,
    input  mtp_nmse_result_t  nmse_result,

    output logic              solve_valid,
    input  logic              solve_ready,
    output mtp_solve_req_t    solve_req,
    input  logic              solve_done,
    input  mtp_solve_result_t solve_result,
    output logic              adapt_abort,

    // Judge
    output logic                  judge_start,
    output logic                  judge_abort,
    output mtp_fp_t               judge_x,
    output mtp_fp_t               judge_sigma,
    output logic    [CapLenW-1:0] judge_cap_len,
    output mtp_fp_t               judge_base_sum,
    output mtp_fp_t               judge_base_var,
    output logic    [        3:0] judge_base_count,
    output mtp_fp_t               judge_trial_sum,
    output mtp_fp_t               judge_trial_var,
    output logic    [        3:0] judge_trial_count,
    output mtp_fp_t               judge_meas_x,
    output mtp_fp_t               judge_meas_var,
    input  logic                  judge_done,
    input  mtp_fp_t               judge_variance,
    input  mtp_fp_t               judge_new_trial_sum,
    input  mtp_fp_t               judge_new_trial_var,
    input  mtp_fp_t               judge_trial_mean,
    input  mtp_fp_t               judge_form_sum,
    input  mtp_fp_t               judge_form_var,
    input  mtp_fp_t               judge_form_mean,
    input  mtp_fp_t               judge_grow_sum,
    input  mtp_fp_t               judge_grow_var,
    input  mtp_fp_t               judge_grow_mean,
    input  logic                  judge_form_ok,
    input  logic                  judge_disagree,
    input  logic                  judge_worse,
    input  logic                  judge_better,

    // Damping and LUT conversion
    output logic                               damp_start,
    output logic                               damp_stop,
    output logic [            7:0]             damp_mu,
    input  logic                               damp_idle,
    output logic                               lut_start,
    output logic                               lut_abort,
    output logic                               lut_bank,
    output logic [DpdBranches-1:0][OrderW-1:0] job_order,
    input  logic                               lut_busy,
    input  logic                               lut_first_write,
    input  logic                               lut_done,
    input  logic [  NumChains-1:0][       7:0] mu_cfg,

    output logic             [NumChains-1:0]      good_set,
    output logic                                  coef_wr_block,
    output logic             [NumChains-1:0]      lut_bank_own,
    output logic             [NumChains-1:0]      lut_bank_sel,
    output logic             [NumChains-1:0]      lut_bank_writeback,
    output logic             [NumChains-1:0][1:0] lut_write_begin,
    output logic             [NumChains-1:0][1:0] lut_write_end,
    output mtp_coef_status_t [NumChains-1:0]      status
);

  localparam int unsigned CountW = 4;
  localparam logic [CountW-1:0] TrialLimit = 4'd8;
  localparam int unsigned SumW = CoefIdxW + 1;

  typedef enum logic [3:0] {
    JobIdle,
    JobCheck,
    JobAlignReq,
    JobAlignWait,
    JobNmseReq,
    JobNmseWait,
    JobJudge,
    JobSolveReq,
    JobSolveWait,
    JobDampDrain,
    JobLut,
    JobEnd
  } job_state_e;

  // Job state
  job_state_e state_q;
  mtp_job_t job_q;
  mtp_basis_cfg_t basis_q;
  mtp_align_result_t align_q;
  mtp_cfp_t gain_q;
  logic abort_q;
  logic abort_sent_q;
  logic align_holding_q;
  logic solve_failed_q;
  mtp_cause_e solve_cause_q;
  mtp_job_end_e end_q;
  mtp_cause_e cause_q;
  logic rollback_q;
  logic [ChainIdxW-1:0] chain;
  logic [SumW-1:0] coef_count;

  mtp_fp_t judge_x_q;
  logic verdict_valid;
  logic chain_frozen;
  logic chain_baseline;
  logic chain_measured;
  logic chain_trial;
  logic chain_good_bank;
  logic chain_active_bank;

  assign chain = job_q.chain;

  function automatic logic [SumW-1:0] order_sum(logic [DpdBranches-1:0][OrderW-1:0] orders);
    order_sum = '0;
    for (int b = 0; b < DpdBranches; b++) begin
      order_sum = order_sum + SumW'(orders[b]);
    end
  endfunction

  function automatic logic finite(logic [7:0] exponent);
    finite = exponent != 8'hff;
  endfunction

  assign coef_count = order_sum(basis_q.order);

  // Abort sources of the job's chain
  logic running;
  logic abort_hit;
  logic abort_now;

  assign running   = state_q != JobIdle && state_q != JobEnd;
  assign abort_hit = running && (pa_fault[chain] || tx_change[chain] || !adapt_enable[chain]);
  assign abort_now = abort_q || abort_hit;

  // Handshakes with the units
  logic align_fire;
  logic nmse_fire;
  logic solve_fire;
  logic send_abort;

  assign job_ready = store_ready && state_q == JobIdle;
  assign align_job_valid = state_q == JobAlignReq;
  assign align_job = job_q;
  assign align_fire = align_job_valid && align_job_ready;
  assign nmse_valid = state_q == JobNmseReq;
  assign nmse_req = align_q;
  assign nmse_fire = nmse_valid && nmse_ready;
  assign solve_valid = state_q == JobSolveReq;
  assign solve_req.chain = chain;
  assign solve_req.basis = basis_q;
  assign solve_req.gain = gain_q;
  assign solve_fire = solve_valid && solve_ready;

  // One abort pulse to both units once the request in flight was taken
  assign send_abort = abort_now && !abort_sent_q
      && (state_q == JobAlignWait || state_q == JobNmseWait || state_q == JobSolveWait);
  assign adapt_abort = send_abort && state_q != JobAlignWait;
  assign align_abort = send_abort || (state_q == JobEnd && align_holding_q);

  logic x_finite;
  logic sigma_finite;

  assign x_finite = finite(nmse_result.nmse[30:23]);
  assign sigma_finite = finite(nmse_result.sigma[30:23]);
  assign judge_start = state_q == JobNmseWait && nmse_done && !nmse_result.aborted && !abort_now
      && x_finite && sigma_finite;
  assign judge_abort = state_q == JobJudge && abort_now;
  assign judge_x = nmse_result.nmse;
  assign judge_sigma = nmse_result.sigma;
  assign judge_cap_len = job_q.cap_len;

  assign damp_mu = mu_cfg[chain];
  assign damp_stop = state_q == JobDampDrain || (abort_now && state_q == JobSolveWait);
  assign lut_abort = state_q == JobLut && abort_now;
  assign lut_bank = !chain_good_bank;
  assign job_order = basis_q.order;
  assign coef_wr_block = state_q == JobSolveReq || state_q == JobSolveWait
      || state_q == JobDampDrain || state_q == JobLut;

  // Judge outcome
  typedef enum logic [2:0] {
    VerdictMeasure,
    VerdictForm,
    VerdictGrow,
    VerdictDisagree,
    VerdictAccept,
    VerdictRollback,
    VerdictHold,
    VerdictHoldLimit
  } verdict_e;

  verdict_e verdict;

  always_comb begin
    if (!chain_baseline) begin
      verdict = (chain_measured && judge_form_ok) ? VerdictForm : VerdictMeasure;
    end else if (!chain_trial) begin
      verdict = judge_disagree ? VerdictDisagree : VerdictGrow;
    end else if (judge_worse) begin
      verdict = VerdictRollback;
    end else if (judge_better) begin
      verdict = VerdictAccept;
    end else if (judge_trial_count + CountW'(1) < TrialLimit) begin
      verdict = VerdictHold;
    end else begin
      verdict = VerdictHoldLimit;
    end
  end

  // Job sequence
  logic finish;
  mtp_job_end_e finish_end;
  mtp_cause_e finish_cause;
  logic finish_rollback;
  job_state_e next_state;
  logic swap;

  always_comb begin
    next_state = state_q;
    finish = 1'b0;
    finish_end = EndAbort;
    finish_cause = CauseNone;
    finish_rollback = 1'b0;
    swap = 1'b0;
    damp_start = 1'b0;
    lut_start = 1'b0;

    case (state_q)
      JobIdle: begin
        if (job_valid && job_ready) begin
          next_state = JobCheck;
        end
      end

      JobCheck: begin
        if (abort_now) begin
          finish = 1'b1;
          finish_rollback = 1'b1;
        end else if (chain_frozen || coef_count == '0 || coef_count > SumW'(MaxCoefs)) begin
          finish = 1'b1;
          finish_end = EndRefused;
          finish_rollback = 1'b1;
        end else if (job_q.cap_fail) begin
          finish = 1'b1;
          finish_end = EndReject;
          finish_cause = CauseCapture;
          finish_rollback = 1'b1;
        end else begin
          next_state = JobAlignReq;
        end
      end

      // Alignment may still be draining an earlier job for thousands of clocks while its
      // last read waits for a grant, so an abort here ends the job without it
      JobAlignReq: begin
        if (align_fire) begin
          next_state = JobAlignWait;
        end else if (abort_now) begin
          finish = 1'b1;
          finish_rollback = 1'b1;
        end
      end

      JobAlignWait: begin
        if (align_result_valid) begin
          if (abort_now || align_result.aborted) begin
            finish = 1'b1;
            finish_rollback = 1'b1;
          end else if (align_result.cause != CauseNone) begin
            finish = 1'b1;
            finish_end = EndReject;
            finish_cause = align_result.cause;
            finish_rollback = 1'b1;
          end else begin
            next_state = JobNmseReq;
          end
        end
      end

      JobNmseReq: begin
        if (nmse_fire) begin
          next_state = JobNmseWait;
        end
      end

      JobNmseWait: begin
        if (nmse_done) begin
          if (abort_now || nmse_result.aborted) begin
            finish = 1'b1;
            finish_rollback = 1'b1;
          end else if (!judge_start) begin
            finish = 1'b1;
            finish_end = EndReject;
            finish_cause = CauseCapture;
            finish_rollback = 1'b1;
          end else begin
            next_state = JobJudge;
          end
        end
      end

      JobJudge: begin
        if (abort_now) begin
          finish = 1'b1;
        end else if (judge_done) begin
          case (verdict)
            VerdictMeasure, VerdictDisagree: begin
              finish = 1'b1;
              finish_end = EndMeasure;
            end
            VerdictRollback: begin
              finish = 1'b1;
              finish_end = EndReject;
              finish_cause = CauseRollback;
              finish_rollback = 1'b1;
            end
            VerdictHold: begin
              finish = 1'b1;
              finish_end = EndHold;
            end
            VerdictHoldLimit: begin
              finish = 1'b1;
              finish_end = EndHold;
              finish_rollback = 1'b1;
            end
            default: begin
              next_state = JobSolveReq;
              damp_start = 1'b1;
            end
          endcase
        end
      end

      JobSolveReq: begin
        if (solve_fire) begin
          next_state = JobSolveWait;
        end
      end

      JobSolveWait: begin
        if (solve_done) begin
          next_state = JobDampDrain;
        end
      end

      JobDampDrain: begin
        if (damp_idle) begin
          if (abort_now || solve_failed_q) begin
            finish = 1'b1;
            if (!abort_now) begin
              finish_end   = EndReject;
              finish_cause = solve_cause_q;
            end
          end else begin
            next_state = JobLut;
            lut_start  = 1'b1;
          end
        end
      end

      JobLut: begin
        if (abort_now) begin
          if (!lut_busy) begin
            finish = 1'b1;
          end
        end else if (lut_done) begin
          finish = 1'b1;
          finish_end = EndUpdate;
          swap = 1'b1;
        end
      end

      JobEnd: next_state = JobIdle;

      default: next_state = JobIdle;
    endcase

    if (finish) begin
      next_state = JobEnd;
    end
  end

  // Layout of the job, a data register loaded at acceptance before any use
  always_ff @(posedge clk) begin
    if (state_q == JobIdle && job_valid && job_ready) begin
      basis_q <= basis[job.chain];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= JobIdle;
      job_q <= '0;
      align_q <= '0;
      gain_q <= '0;
      abort_q <= 1'b0;
      abort_sent_q <= 1'b0;
      align_holding_q <= 1'b0;
      solve_failed_q <= 1'b0;
      solve_cause_q <= CauseNone;
      end_q <= EndAbort;
      cause_q <= CauseNone;
      rollback_q <= 1'b0;
    end else begin
      state_q <= next_state;

      if (state_q == JobIdle && job_valid && job_ready) begin
        job_q <= job;
        // The scheduler's flag covers the clocks before this one
        abort_q <= job_abort || tx_change[job.chain] || pa_fault[job.chain]
            || !adapt_enable[job.chain];
        abort_sent_q <= 1'b0;
        align_holding_q <= 1'b0;
        solve_failed_q <= 1'b0;
      end

      if (abort_hit) begin
        abort_q <= 1'b1;
      end
      if (send_abort) begin
        abort_sent_q <= 1'b1;
        align_holding_q <= 1'b0;
      end

      if (state_q == JobAlignWait && align_result_valid) begin
        align_q <= align_result;
        align_holding_q <= !align_result.aborted && align_result.cause == CauseNone && !send_abort;
      end
      if (state_q == JobNmseWait && nmse_done) begin
        gain_q <= nmse_result.gain;
      end
      if (solve_fire) begin
        align_holding_q <= 1'b0;
      end
      if (state_q == JobSolveWait && solve_done) begin
        solve_failed_q <= solve_result.aborted || solve_result.cause != CauseNone;
        solve_cause_q  <= solve_result.cause;
      end
      if (state_q == JobEnd) begin
        align_holding_q <= 1'b0;
      end

      if (finish) begin
        end_q <= finish_end;
        cause_q <= finish_cause;
        rollback_q <= finish_rollback;
      end
    end
  end

  // Chain state

  assign verdict_valid = state_q == JobJudge && judge_done && !abort_now;

  mtp_coef_chains #(
      .NumChains(NumChains)
  ) u_chains (
      .clk                (clk),
      .rst_n              (rst_n),
      .adapt_enable       (adapt_enable),
      .lut_bank_cfg       (lut_bank_cfg),
      .tx_change          (tx_change),
      .pa_fault           (pa_fault),
      .unfreeze           (unfreeze),
      .clear              (clear),
      .chain              (chain),
      .accept             (state_q == JobIdle && job_valid && job_ready),
      .accept_chain       (job.chain),
      .nmse_write         (state_q == JobNmseWait && nmse_done && !nmse_result.aborted),
      .nmse               (nmse_result.nmse),
      .verdict_measure    (verdict_valid && verdict == VerdictMeasure),
      .verdict_form       (verdict_valid && verdict == VerdictForm),
      .verdict_grow       (verdict_valid && verdict == VerdictGrow),
      .verdict_disagree   (verdict_valid && verdict == VerdictDisagree),
      .verdict_accept     (verdict_valid && verdict == VerdictAccept),
      .verdict_hold       (verdict_valid && verdict == VerdictHold),
      .verdict_hold_limit (verdict_valid && verdict == VerdictHoldLimit),
      .judge_x            (judge_x_q),
      .judge_variance     (judge_variance),
      .judge_new_trial_sum(judge_new_trial_sum),
      .judge_new_trial_var(judge_new_trial_var),
      .judge_trial_mean   (judge_trial_mean),
      .judge_form_sum     (judge_form_sum),
      .judge_form_var     (judge_form_var),
      .judge_form_mean    (judge_form_mean),
      .judge_grow_sum     (judge_grow_sum),
      .judge_grow_var     (judge_grow_var),
      .judge_grow_mean    (judge_grow_mean),
      .swap               (swap),
      .swap_bank          (lut_bank),
      .end_valid          (state_q == JobEnd),
      .end_code           (end_q),
      .end_cause          (cause_q),
      .end_rollback       (rollback_q),
      .frozen             (chain_frozen),
      .baseline           (chain_baseline),
      .measured           (chain_measured),
      .trial              (chain_trial),
      .good_bank          (chain_good_bank),
      .active_bank        (chain_active_bank),
      .base_sum           (judge_base_sum),
      .base_var           (judge_base_var),
      .base_count         (judge_base_count),
      .trial_sum          (judge_trial_sum),
      .trial_var          (judge_trial_var),
      .trial_count        (judge_trial_count),
      .meas_x             (judge_meas_x),
      .meas_var           (judge_meas_var),
      .good_set           (good_set),
      .lut_bank_own       (lut_bank_own),
      .lut_bank_sel       (lut_bank_sel),
      .lut_bank_writeback (lut_bank_writeback),
      .status             (status)
  );

  // The measurement needs x after the NMSE pulse has gone
  always_ff @(posedge clk) begin
    if (judge_start) begin
      judge_x_q <= nmse_result.nmse;
    end
  end

  // Outputs
  assign job_end_valid = state_q == JobEnd;
  assign job_end_chain = chain;
  assign job_end = end_q;
  assign job_end_cause = cause_q;
  assign slot_release_valid = state_q == JobEnd;
  assign slot_release_slot = job_q.slot;
  assign job_busy = state_q != JobIdle;
  assign job_chain = chain;

  always_comb begin
    case (state_q)
      JobAlignReq, JobAlignWait: job_step = StepAlign;
      JobNmseReq, JobNmseWait: job_step = StepNmse;
      JobJudge: job_step = StepJudge;
      JobSolveReq, JobSolveWait, JobDampDrain: job_step = StepSolve;
      JobLut: job_step = StepUpdate;
      default: job_step = StepIdle;
    endcase
  end

  always_comb begin
    lut_write_begin = '0;
    lut_write_end   = '0;
    if (state_q == JobLut && lut_first_write) begin
      lut_write_begin[chain][lut_bank] = 1'b1;
    end
    if (swap) begin
      lut_write_end[chain][lut_bank] = 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // An aborted job withdraws its request, which alignment takes only while idle
  assert property (@(posedge clk) disable iff (!rst_n) align_job_valid && !align_job_ready
      |=> (align_job_valid && $stable(
      align_job
  )) || (job_end_valid && end_q == EndAbort))
  else $error("mtp_coef_ctrl: alignment request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) nmse_valid && !nmse_ready
      |=> nmse_valid && $stable(
      nmse_req
  ))
  else $error("mtp_coef_ctrl: NMSE request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) solve_valid && !solve_ready
      |=> solve_valid && $stable(
      solve_req
  ))
  else $error("mtp_coef_ctrl: solve request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) job_end_valid |-> slot_release_valid)
  else $error("mtp_coef_ctrl: job ended without its slot release");

  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> !job_busy)
  else $error("mtp_coef_ctrl: job accepted while another runs");

  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !abort_now)
  else $error("mtp_coef_ctrl: bank swap of an aborted job");

  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready && job_abort
      |-> ##2 job_end_valid && end_q == EndAbort)
  else $error("mtp_coef_ctrl: job flagged by the scheduler did not end with EndAbort");

  assert property (@(posedge clk) disable iff (!rst_n)
      lut_start |-> !chain_trial && chain_active_bank == chain_good_bank)
  else $error("mtp_coef_ctrl: update started over a trial");

`endif

endmodule
