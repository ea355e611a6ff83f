// Cover points of the job ends and abort causes
module mtp_coef_ctrl_cover
  import mtp_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         job_end_valid,
    input mtp_job_end_e job_end,
    input mtp_cause_e   job_end_cause,
    input logic         abort_first,
    input logic         abort_pa_fault,
    input logic         abort_tx_change,
    input logic         abort_disable
);

  c_job_measure :
  cover property (@(posedge clk) disable iff (!rst_n) job_end_valid && job_end == EndMeasure);

  c_job_update :
  cover property (@(posedge clk) disable iff (!rst_n) job_end_valid && job_end == EndUpdate);

  c_job_hold :
  cover property (@(posedge clk) disable iff (!rst_n) job_end_valid && job_end == EndHold);

  c_job_refused :
  cover property (@(posedge clk) disable iff (!rst_n) job_end_valid && job_end == EndRefused);

  c_job_reject_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && job_end == EndReject && job_end_cause == CauseCapture);

  c_job_reject_confidence :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && job_end == EndReject && job_end_cause == CauseConfidence);

  c_job_reject_delay_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && job_end == EndReject && job_end_cause == CauseDelayStep);

  c_job_reject_pivot :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && job_end == EndReject && job_end_cause == CausePivot);

  c_job_reject_rollback :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && job_end == EndReject && job_end_cause == CauseRollback);

  c_job_abort :
  cover property (@(posedge clk) disable iff (!rst_n) job_end_valid && job_end == EndAbort);

  // The cause is taken in the clock the abort is first seen, because the end code does not carry it
  c_job_abort_pa_fault :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && abort_pa_fault);

  c_job_abort_tx_change :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && abort_tx_change);

  c_job_abort_disable :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && abort_disable);

endmodule

bind mtp_coef_ctrl mtp_coef_ctrl_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_end_valid  (job_end_valid),
    .job_end        (job_end),
    .job_end_cause  (job_end_cause),
    .abort_first    (abort_hit && !abort_q),
    .abort_pa_fault (pa_fault[chain]),
    .abort_tx_change(tx_change[chain]),
    .abort_disable  (!adapt_enable[chain])
);
