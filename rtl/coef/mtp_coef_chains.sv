// Adaptation state of every chain: banks, coefficient set pointer, baseline,
// trial, measurement, hold, rejects, freeze and counters. The job controller
// reports what happened to the job's chain (verdict, swap, end), and the
// chain events (enable, PA fault, transmit change, unfreeze) are applied
// after it in the same clock, so an event always wins over the job. A clear
// from a change of the pair's mode drops the chain back to its reset banks
// and baseline, keeping the reject count, the freeze and the counters.
module mtp_coef_chains
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [NumChains-1:0] adapt_enable,
    input logic [NumChains-1:0] lut_bank_cfg,
    input logic [NumChains-1:0] tx_change,
    input logic [NumChains-1:0] pa_fault,
    input logic [NumChains-1:0] unfreeze,
    input logic [NumChains-1:0] clear,

    // Job's chain and what happened to it
    input logic         [ChainIdxW-1:0] chain,
    input logic                         accept,
    input logic         [ChainIdxW-1:0] accept_chain,
    input logic                         nmse_write,
    input mtp_fp_t                      nmse,
    input logic                         verdict_measure,
    input logic                         verdict_form,
    input logic                         verdict_grow,
    input logic                         verdict_disagree,
    input logic                         verdict_accept,
    input logic                         verdict_hold,
    input logic                         verdict_hold_limit,
    input mtp_fp_t                      judge_x,
    input mtp_fp_t                      judge_variance,
    input mtp_fp_t                      judge_new_trial_sum,
    input mtp_fp_t                      judge_new_trial_var,
    input mtp_fp_t                      judge_trial_mean,
    input mtp_fp_t                      judge_form_sum,
    input mtp_fp_t                      judge_form_var,
    input mtp_fp_t                      judge_form_mean,
    input mtp_fp_t                      judge_grow_sum,
    input mtp_fp_t                      judge_grow_var,
    input mtp_fp_t                      judge_grow_mean,
    input logic                         swap,
    input logic                         swap_bank,
    input logic                         end_valid,
    input mtp_job_end_e                 end_code,
    input mtp_cause_e                   end_cause,
    input logic                         end_rollback,

    // State of the job's chain
    output logic          frozen,
    output logic          baseline,
    output logic          measured,
    output logic          trial,
    output logic          good_bank,
    output logic          active_bank,
    output mtp_fp_t       base_sum,
    output mtp_fp_t       base_var,
    output logic    [3:0] base_count,
    output mtp_fp_t       trial_sum,
    output mtp_fp_t       trial_var,
    output logic    [3:0] trial_count,
    output mtp_fp_t       meas_x,
    output mtp_fp_t       meas_var,

    output logic             [NumChains-1:0] good_set,
    output logic             [NumChains-1:0] lut_bank_own,
    output logic             [NumChains-1:0] lut_bank_sel,
    output logic             [NumChains-1:0] lut_bank_writeback,
    output mtp_coef_status_t [NumChains-1:0] status
);

  localparam int unsigned CountW = 4;
  localparam logic [CountW-1:0] BaseLimit = 4'd8;
  localparam logic [1:0] FreezeRejects = 2'd3;

  // State per chain
  logic [NumChains-1:0] frozen_q;
  logic [NumChains-1:0] hold_q;
  logic [NumChains-1:0] base_q;
  logic [NumChains-1:0] meas_q;
  logic [NumChains-1:0] trial_q;
  logic [NumChains-1:0] active_bank_q;
  logic [NumChains-1:0] good_bank_q;
  logic [NumChains-1:0] good_set_q;
  logic [NumChains-1:0] enable_q;
  logic [NumChains-1:0] own_q;
  logic [NumChains-1:0] writeback_q;
  logic [1:0] rejects_q[NumChains];
  mtp_cause_e last_cause_q[NumChains];
  mtp_job_end_e last_end_q[NumChains];
  logic [15:0] jobs_q[NumChains];
  logic [15:0] updates_q[NumChains];
  logic [15:0] reject_total_q[NumChains];
  logic [15:0] aborts_q[NumChains];
  mtp_fp_t nmse_q[NumChains];
  mtp_fp_t base_mean_q[NumChains];
  mtp_fp_t base_sum_q[NumChains];
  mtp_fp_t base_var_q[NumChains];
  logic [CountW-1:0] base_count_q[NumChains];
  mtp_fp_t trial_sum_q[NumChains];
  mtp_fp_t trial_var_q[NumChains];
  logic [CountW-1:0] trial_count_q[NumChains];
  mtp_fp_t meas_x_q[NumChains];
  mtp_fp_t meas_var_q[NumChains];

  // Chain state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= '0;
      hold_q <= '0;
      base_q <= '0;
      meas_q <= '0;
      trial_q <= '0;
      active_bank_q <= '0;
      good_bank_q <= '0;
      good_set_q <= '0;
      enable_q <= '0;
      own_q <= '0;
      writeback_q <= '0;
      for (int c = 0; c < NumChains; c++) begin
        rejects_q[c] <= '0;
        last_cause_q[c] <= CauseNone;
        last_end_q[c] <= EndUpdate;
        jobs_q[c] <= '0;
        updates_q[c] <= '0;
        reject_total_q[c] <= '0;
        aborts_q[c] <= '0;
        nmse_q[c] <= '0;
        base_mean_q[c] <= '0;
        base_sum_q[c] <= '0;
        base_var_q[c] <= '0;
        base_count_q[c] <= '0;
        trial_sum_q[c] <= '0;
        trial_var_q[c] <= '0;
        trial_count_q[c] <= '0;
        meas_x_q[c] <= '0;
        meas_var_q[c] <= '0;
      end
    end else begin
      // Software requests are the only jobs of a holding chain
      if (accept) begin
        hold_q[accept_chain] <= 1'b0;
      end

      if (nmse_write) begin
        nmse_q[chain] <= nmse;
      end

      // Verdicts
      if (verdict_measure || verdict_disagree) begin
        meas_q[chain] <= 1'b1;
        meas_x_q[chain] <= judge_x;
        meas_var_q[chain] <= judge_variance;
      end
      if (verdict_disagree) begin
        base_q[chain] <= 1'b0;
      end
      if (verdict_form) begin
        meas_q[chain] <= 1'b0;
        base_q[chain] <= 1'b1;
        base_sum_q[chain] <= judge_form_sum;
        base_var_q[chain] <= judge_form_var;
        base_count_q[chain] <= CountW'(2);
        base_mean_q[chain] <= judge_form_mean;
      end
      if (verdict_grow && base_count_q[chain] < BaseLimit) begin
        base_sum_q[chain]   <= judge_grow_sum;
        base_var_q[chain]   <= judge_grow_var;
        base_count_q[chain] <= base_count_q[chain] + CountW'(1);
        base_mean_q[chain]  <= judge_grow_mean;
      end
      if (verdict_accept) begin
        trial_q[chain] <= 1'b0;
        good_bank_q[chain] <= active_bank_q[chain];
        good_set_q[chain] <= !good_set_q[chain];
        base_sum_q[chain] <= judge_new_trial_sum;
        base_var_q[chain] <= judge_new_trial_var;
        base_count_q[chain] <= trial_count_q[chain] + CountW'(1);
        base_mean_q[chain] <= judge_trial_mean;
      end
      if (verdict_hold) begin
        trial_sum_q[chain]   <= judge_new_trial_sum;
        trial_var_q[chain]   <= judge_new_trial_var;
        trial_count_q[chain] <= trial_count_q[chain] + CountW'(1);
      end
      // The trial is rolled back at its eighth capture, and only a full baseline holds
      if (verdict_hold_limit && base_count_q[chain] == BaseLimit) begin
        hold_q[chain] <= 1'b1;
      end

      // Bank swap at the end of an update
      if (swap) begin
        active_bank_q[chain] <= swap_bank;
        trial_q[chain] <= 1'b1;
        trial_sum_q[chain] <= '0;
        trial_var_q[chain] <= '0;
        trial_count_q[chain] <= '0;
      end

      // Job end
      if (end_valid) begin
        jobs_q[chain] <= jobs_q[chain] + 16'd1;
        last_end_q[chain] <= end_code;
        if (end_rollback) begin
          trial_q[chain] <= 1'b0;
          active_bank_q[chain] <= good_bank_q[chain];
        end
        case (end_code)
          EndUpdate: begin
            updates_q[chain] <= updates_q[chain] + 16'd1;
            rejects_q[chain] <= '0;
          end
          EndReject: begin
            reject_total_q[chain] <= reject_total_q[chain] + 16'd1;
            last_cause_q[chain] <= end_cause;
            rejects_q[chain] <= rejects_q[chain] + 2'd1;
            if (rejects_q[chain] + 2'd1 == FreezeRejects) begin
              frozen_q[chain] <= 1'b1;
              trial_q[chain] <= 1'b0;
              active_bank_q[chain] <= good_bank_q[chain];
            end
          end
          EndAbort: aborts_q[chain] <= aborts_q[chain] + 16'd1;
          default:  ;
        endcase
      end

      // Chain events, which take precedence over the job
      enable_q <= adapt_enable;
      writeback_q <= enable_q & ~adapt_enable;
      for (int c = 0; c < NumChains; c++) begin
        if (adapt_enable[c]) begin
          own_q[c] <= 1'b1;
        end else if (writeback_q[c]) begin
          own_q[c] <= 1'b0;
        end

        if (pa_fault[c] || tx_change[c] || (enable_q[c] && !adapt_enable[c])) begin
          trial_q[c] <= 1'b0;
          active_bank_q[c] <= good_bank_q[c];
        end
        if (pa_fault[c] || tx_change[c]) begin
          base_q[c] <= 1'b0;
          meas_q[c] <= 1'b0;
          hold_q[c] <= 1'b0;
        end
        if (adapt_enable[c] && !enable_q[c]) begin
          active_bank_q[c] <= lut_bank_cfg[c];
          good_bank_q[c] <= lut_bank_cfg[c];
          base_q[c] <= 1'b0;
          meas_q[c] <= 1'b0;
          trial_q[c] <= 1'b0;
          hold_q[c] <= 1'b0;
        end
        if (unfreeze[c]) begin
          frozen_q[c]  <= 1'b0;
          rejects_q[c] <= '0;
        end

        // Mode change of the pair
        if (clear[c]) begin
          base_q[c] <= 1'b0;
          meas_q[c] <= 1'b0;
          trial_q[c] <= 1'b0;
          hold_q[c] <= 1'b0;
          active_bank_q[c] <= 1'b0;
          good_bank_q[c] <= 1'b0;
          good_set_q[c] <= 1'b0;
          base_mean_q[c] <= '0;
          base_sum_q[c] <= '0;
          base_var_q[c] <= '0;
          base_count_q[c] <= '0;
          trial_sum_q[c] <= '0;
          trial_var_q[c] <= '0;
          trial_count_q[c] <= '0;
          meas_x_q[c] <= '0;
          meas_var_q[c] <= '0;
        end
      end
    end
  end

  assign good_set = good_set_q;
  assign lut_bank_own = own_q;
  assign lut_bank_sel = active_bank_q;
  assign lut_bank_writeback = writeback_q;

  for (genvar c = 0; c < NumChains; c++) begin : g_status
    always_comb begin
      status[c].frozen = frozen_q[c];
      status[c].hold = hold_q[c];
      status[c].baseline = base_q[c];
      status[c].trial = trial_q[c];
      status[c].active_bank = active_bank_q[c];
      status[c].good_bank = good_bank_q[c];
      status[c].rejects = rejects_q[c];
      status[c].last_cause = last_cause_q[c];
      status[c].last_end = last_end_q[c];
      status[c].jobs = jobs_q[c];
      status[c].updates = updates_q[c];
      status[c].reject_total = reject_total_q[c];
      status[c].aborts = aborts_q[c];
      status[c].nmse = nmse_q[c];
      status[c].baseline_nmse = base_mean_q[c];
    end
  end

  assign frozen = frozen_q[chain];
  assign baseline = base_q[chain];
  assign measured = meas_q[chain];
  assign trial = trial_q[chain];
  assign good_bank = good_bank_q[chain];
  assign active_bank = active_bank_q[chain];
  assign base_sum = base_sum_q[chain];
  assign base_var = base_var_q[chain];
  assign base_count = base_count_q[chain];
  assign trial_sum = trial_sum_q[chain];
  assign trial_var = trial_var_q[chain];
  assign trial_count = trial_count_q[chain];
  assign meas_x = meas_x_q[chain];
  assign meas_var = meas_var_q[chain];

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        verdict_measure,
        verdict_form,
        verdict_grow,
        verdict_disagree,
        verdict_accept,
        verdict_hold,
        verdict_hold_limit
      }
  ))
  else $error("mtp_coef_chains: two verdicts in one clock");

  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !trial_q[chain])
  else $error("mtp_coef_chains: bank swap over a trial");

  for (genvar c = 0; c < NumChains; c++) begin : g_chain_assert
    assert property (@(posedge clk) disable iff (!rst_n) frozen_q[c] && !unfreeze[c]
        |-> active_bank_q[c] == good_bank_q[c] && !trial_q[c])
    else $error("mtp_coef_chains: frozen chain with a trial on air");

    assert property (@(posedge clk) disable iff (!rst_n)
        base_count_q[c] <= BaseLimit && trial_count_q[c] < BaseLimit)
    else $error("mtp_coef_chains: set past eight captures");
  end
`endif

endmodule
