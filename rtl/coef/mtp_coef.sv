// Coefficient manager. The job controller runs each adaptation job through
// alignment, the NMSE task, the judge, the solve and the LUT update, and owns
// every chain's coefficients, bank select, baseline and reject count. The
// judge, the damped update and the Horner conversion take turns on one
// multiply-add chain (a * b + c, built from the shared single-precision
// multiplier and adder), because only one job step runs at a time. A result
// returns FpMulLatency + FpAddLatency + 1 clocks after its operation.
module mtp_coef
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    input logic rst_n,

    input logic           [NumChains-1:0]      adapt_enable,
    input logic           [NumChains-1:0][7:0] mu,
    input mtp_basis_cfg_t [NumChains-1:0]      basis,
    input logic           [NumChains-1:0]      lut_bank_cfg,
    input logic           [NumChains-1:0]      tx_change,
    input logic           [NumChains-1:0]      pa_fault,
    input logic           [NumChains-1:0]      unfreeze,
    input logic           [NumChains-1:0]      clear,
    input mtp_fp_t                             judge_scatter,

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
    input  logic              delta_valid,
    output logic              delta_ready,
    input  mtp_delta_t        delta,
    output logic              adapt_abort,

    output logic        lut_wr_valid,
    input  logic        lut_wr_ready,
    output mtp_lut_wr_t lut_wr,

    output logic [NumChains-1:0]      lut_bank_own,
    output logic [NumChains-1:0]      lut_bank_sel,
    output logic [NumChains-1:0]      lut_bank_writeback,
    output logic [NumChains-1:0][1:0] lut_write_begin,
    output logic [NumChains-1:0][1:0] lut_write_end,

    input  logic         coef_wr_valid,
    output logic         coef_wr_ready,
    input  mtp_coef_wr_t coef_wr,

    input  logic     [ChainIdxW-1:0] coef_rd_chain,
    input  logic                     coef_rd_set,
    input  logic     [ CoefIdxW-1:0] coef_rd_index,
    output mtp_cfp_t                 coef_rd_data,

    output mtp_coef_status_t [NumChains-1:0] status
);

  localparam int unsigned TagW = 9;

  if (NumChains < 1 || NumChains > MaxChains) begin : g_bad_chains
    $error("mtp_coef: NumChains must be 1 to MaxChains");
  end

  // Chain state is sized for MaxChains, and chains past NumChains stay idle
  logic [MaxChains-1:0] adapt_enable_all;
  logic [MaxChains-1:0][7:0] mu_all;
  mtp_basis_cfg_t [MaxChains-1:0] basis_all;
  logic [MaxChains-1:0] lut_bank_cfg_all;
  logic [MaxChains-1:0] tx_change_all;
  logic [MaxChains-1:0] pa_fault_all;
  logic [MaxChains-1:0] unfreeze_all;
  logic [MaxChains-1:0] clear_all;
  logic [MaxChains-1:0] lut_bank_own_all;
  logic [MaxChains-1:0] lut_bank_sel_all;
  logic [MaxChains-1:0] lut_bank_writeback_all;
  logic [MaxChains-1:0][1:0] lut_write_begin_all;
  logic [MaxChains-1:0][1:0] lut_write_end_all;
  mtp_coef_status_t [MaxChains-1:0] status_all;

  always_comb begin
    adapt_enable_all = '0;
    mu_all = '0;
    basis_all = '0;
    lut_bank_cfg_all = '0;
    tx_change_all = '0;
    pa_fault_all = '0;
    unfreeze_all = '0;
    clear_all = '0;
    adapt_enable_all[NumChains-1:0] = adapt_enable;
    mu_all[NumChains-1:0] = mu;
    basis_all[NumChains-1:0] = basis;
    lut_bank_cfg_all[NumChains-1:0] = lut_bank_cfg;
    tx_change_all[NumChains-1:0] = tx_change;
    pa_fault_all[NumChains-1:0] = pa_fault;
    unfreeze_all[NumChains-1:0] = unfreeze;
    clear_all[NumChains-1:0] = clear;
  end

  assign lut_bank_own = lut_bank_own_all[NumChains-1:0];
  assign lut_bank_sel = lut_bank_sel_all[NumChains-1:0];
  assign lut_bank_writeback = lut_bank_writeback_all[NumChains-1:0];
  assign lut_write_begin = lut_write_begin_all[NumChains-1:0];
  assign lut_write_end = lut_write_end_all[NumChains-1:0];
  assign status = status_all[NumChains-1:0];

  if (NumChains < MaxChains) begin : g_idle_chains
    logic unused_idle_chains;
    assign unused_idle_chains = ^{
      lut_bank_own_all[MaxChains-1:NumChains],
      lut_bank_sel_all[MaxChains-1:NumChains],
      lut_bank_writeback_all[MaxChains-1:NumChains],
      lut_write_begin_all[MaxChains-1:NumChains],
      lut_write_end_all[MaxChains-1:NumChains],
      status_all[MaxChains-1:NumChains]
    };
  end

  // Job controller
  logic store_ready;
  logic [MaxChains-1:0] good_set;
  logic coef_wr_block;
  logic judge_start;
  logic judge_abort;
  mtp_fp_t judge_x;
  mtp_fp_t judge_sigma;
  logic [CapLenW-1:0] judge_cap_len;
  mtp_fp_t judge_base_sum;
  mtp_fp_t judge_base_var;
  logic [3:0] judge_base_count;
  mtp_fp_t judge_trial_sum;
  mtp_fp_t judge_trial_var;
  logic [3:0] judge_trial_count;
  mtp_fp_t judge_meas_x;
  mtp_fp_t judge_meas_var;
  logic judge_busy;
  logic judge_done;
  mtp_fp_t judge_variance;
  mtp_fp_t judge_new_trial_sum;
  mtp_fp_t judge_new_trial_var;
  mtp_fp_t judge_trial_mean;
  mtp_fp_t judge_form_sum;
  mtp_fp_t judge_form_var;
  mtp_fp_t judge_form_mean;
  mtp_fp_t judge_grow_sum;
  mtp_fp_t judge_grow_var;
  mtp_fp_t judge_grow_mean;
  logic judge_form_ok;
  logic judge_disagree;
  logic judge_worse;
  logic judge_better;
  logic damp_start;
  logic damp_stop;
  logic [7:0] damp_mu;
  logic damp_idle;
  logic lut_start;
  logic lut_abort;
  logic lut_bank;
  logic [DpdBranches-1:0][OrderW-1:0] job_order;
  logic lut_busy;
  logic lut_first_write;
  logic lut_done;

  mtp_coef_ctrl #(
      .NumChains(MaxChains)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .store_ready        (store_ready),
      .adapt_enable       (adapt_enable_all),
      .basis              (basis_all),
      .lut_bank_cfg       (lut_bank_cfg_all),
      .tx_change          (tx_change_all),
      .pa_fault           (pa_fault_all),
      .unfreeze           (unfreeze_all),
      .clear              (clear_all),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job                (job),
      .job_abort          (job_abort),
      .job_end_valid      (job_end_valid),
      .job_end_chain      (job_end_chain),
      .job_end            (job_end),
      .job_end_cause      (job_end_cause),
      .slot_release_valid (slot_release_valid),
      .slot_release_slot  (slot_release_slot),
      .job_busy           (job_busy),
      .job_chain          (job_chain),
      .job_step           (job_step),
      .align_job_valid    (align_job_valid),
      .align_job_ready    (align_job_ready),
      .align_job          (align_job),
      .align_abort        (align_abort),
      .align_result_valid (align_result_valid),
      .align_result       (align_result),
      .nmse_valid         (nmse_valid),
      .nmse_ready         (nmse_ready),
      .nmse_req           (nmse_req),
      .nmse_done          (nmse_done),
      .nmse_result        (nmse_result),
      .solve_valid        (solve_valid),
      .solve_ready        (solve_ready),
      .solve_req          (solve_req),
      .solve_done         (solve_done),
      .solve_result       (solve_result),
      .adapt_abort        (adapt_abort),
      .judge_start        (judge_start),
      .judge_abort        (judge_abort),
      .judge_x            (judge_x),
      .judge_sigma        (judge_sigma),
      .judge_cap_len      (judge_cap_len),
      .judge_base_sum     (judge_base_sum),
      .judge_base_var     (judge_base_var),
      .judge_base_count   (judge_base_count),
      .judge_trial_sum    (judge_trial_sum),
      .judge_trial_var    (judge_trial_var),
      .judge_trial_count  (judge_trial_count),
      .judge_meas_x       (judge_meas_x),
      .judge_meas_var     (judge_meas_var),
      .judge_done         (judge_done),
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
      .judge_form_ok      (judge_form_ok),
      .judge_disagree     (judge_disagree),
      .judge_worse        (judge_worse),
      .judge_better       (judge_better),
      .damp_start         (damp_start),
      .damp_stop          (damp_stop),
      .damp_mu            (damp_mu),
      .damp_idle          (damp_idle),
      .lut_start          (lut_start),
      .lut_abort          (lut_abort),
      .lut_bank           (lut_bank),
      .job_order          (job_order),
      .lut_busy           (lut_busy),
      .lut_first_write    (lut_first_write),
      .lut_done           (lut_done),
      .mu_cfg             (mu_all),
      .good_set           (good_set),
      .coef_wr_block      (coef_wr_block),
      .lut_bank_own       (lut_bank_own_all),
      .lut_bank_sel       (lut_bank_sel_all),
      .lut_bank_writeback (lut_bank_writeback_all),
      .lut_write_begin    (lut_write_begin_all),
      .lut_write_end      (lut_write_end_all),
      .status             (status_all)
  );

  // Multiply-add chain users
  logic op_valid;
  mtp_fp_t op_a;
  mtp_fp_t op_b;
  mtp_fp_t op_c;
  logic [TagW-1:0] op_tag;
  logic res_valid;
  logic [TagW-1:0] res_tag;
  mtp_fp_t res_value;

  logic judge_op_valid;
  mtp_fp_t judge_op_a;
  mtp_fp_t judge_op_b;
  mtp_fp_t judge_op_c;
  logic [TagW-1:0] judge_op_tag;
  logic damp_op_valid;
  mtp_fp_t damp_op_a;
  mtp_fp_t damp_op_b;
  mtp_fp_t damp_op_c;
  logic [TagW-1:0] damp_op_tag;
  logic lut_op_valid;
  mtp_fp_t lut_op_a;
  mtp_fp_t lut_op_b;
  mtp_fp_t lut_op_c;
  logic [TagW-1:0] lut_op_tag;
  logic judge_step;
  logic damp_step;
  logic lut_step;

  assign judge_step = job_step == StepJudge;
  assign damp_step  = job_step == StepSolve;
  assign lut_step   = job_step == StepUpdate;

  always_comb begin
    op_valid = 1'b0;
    op_a = '0;
    op_b = '0;
    op_c = '0;
    op_tag = '0;
    if (damp_step) begin
      op_valid = damp_op_valid;
      op_a = damp_op_a;
      op_b = damp_op_b;
      op_c = damp_op_c;
      op_tag = damp_op_tag;
    end else if (lut_step) begin
      op_valid = lut_op_valid;
      op_a = lut_op_a;
      op_b = lut_op_b;
      op_c = lut_op_c;
      op_tag = lut_op_tag;
    end else begin
      op_valid = judge_op_valid;
      op_a = judge_op_a;
      op_b = judge_op_b;
      op_c = judge_op_c;
      op_tag = judge_op_tag;
    end
  end

  mtp_coef_judge #(
      .TagW(TagW)
  ) u_judge (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (judge_start),
      .abort        (judge_abort),
      .x            (judge_x),
      .sigma        (judge_sigma),
      .scatter      (judge_scatter),
      .cap_len      (judge_cap_len),
      .base_sum     (judge_base_sum),
      .base_var     (judge_base_var),
      .base_count   (judge_base_count),
      .trial_sum    (judge_trial_sum),
      .trial_var    (judge_trial_var),
      .trial_count  (judge_trial_count),
      .meas_x       (judge_meas_x),
      .meas_var     (judge_meas_var),
      .op_valid     (judge_op_valid),
      .op_a         (judge_op_a),
      .op_b         (judge_op_b),
      .op_c         (judge_op_c),
      .op_tag       (judge_op_tag),
      .res_valid    (res_valid && judge_step),
      .res_tag      (res_tag),
      .res_value    (res_value),
      .busy         (judge_busy),
      .done         (judge_done),
      .variance     (judge_variance),
      .new_trial_sum(judge_new_trial_sum),
      .new_trial_var(judge_new_trial_var),
      .trial_mean   (judge_trial_mean),
      .form_sum     (judge_form_sum),
      .form_var     (judge_form_var),
      .form_mean    (judge_form_mean),
      .grow_sum     (judge_grow_sum),
      .grow_var     (judge_grow_var),
      .grow_mean    (judge_grow_mean),
      .form_ok      (judge_form_ok),
      .disagree     (judge_disagree),
      .worse        (judge_worse),
      .better       (judge_better)
  );

  // Store access by step
  logic damp_rd_en;
  logic [CoefIdxW-1:0] damp_rd_index;
  logic damp_wr_en;
  logic [CoefIdxW-1:0] damp_wr_index;
  mtp_cfp_t damp_wr_data;
  logic lut_rd_en;
  logic [CoefIdxW-1:0] lut_rd_index;
  mtp_cfp_t eng_rd_data;

  mtp_coef_damp #(
      .TagW(TagW)
  ) u_damp (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (damp_start),
      .abort      (damp_stop),
      .mu         (damp_mu),
      .delta_valid(delta_valid),
      .delta_ready(delta_ready),
      .delta      (delta),
      .rd_en      (damp_rd_en),
      .rd_index   (damp_rd_index),
      .rd_data    (eng_rd_data),
      .wr_en      (damp_wr_en),
      .wr_index   (damp_wr_index),
      .wr_data    (damp_wr_data),
      .op_valid   (damp_op_valid),
      .op_a       (damp_op_a),
      .op_b       (damp_op_b),
      .op_c       (damp_op_c),
      .op_tag     (damp_op_tag),
      .res_valid  (res_valid && damp_step),
      .res_tag    (res_tag),
      .res_value  (res_value),
      .idle       (damp_idle)
  );

  logic f2i_in_valid;
  logic f2i_out_valid;
  logic [SampleW-1:0] f2i_result;

  mtp_coef_lut #(
      .TagW(TagW)
  ) u_lut (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (lut_start),
      .abort        (lut_abort),
      .chain        (job_chain),
      .bank         (lut_bank),
      .order_cfg    (job_order),
      .rd_en        (lut_rd_en),
      .rd_index     (lut_rd_index),
      .rd_data      (eng_rd_data),
      .op_valid     (lut_op_valid),
      .op_a         (lut_op_a),
      .op_b         (lut_op_b),
      .op_c         (lut_op_c),
      .op_tag       (lut_op_tag),
      .res_valid    (res_valid && lut_step),
      .res_tag      (res_tag),
      .res_value    (res_value),
      .f2i_valid    (f2i_in_valid),
      .f2i_out_valid(f2i_out_valid),
      .f2i_result   (f2i_result),
      .lut_wr_valid (lut_wr_valid),
      .lut_wr_ready (lut_wr_ready),
      .lut_wr       (lut_wr),
      .busy         (lut_busy),
      .first_write  (lut_first_write),
      .done         (lut_done)
  );

  mtp_coef_store #(
      .NumChains(MaxChains)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .good_set           (good_set),
      .clear              (clear_all),
      .init_done          (store_ready),
      .eng_rd_en          (damp_step ? damp_rd_en : lut_rd_en),
      .eng_rd_chain       (job_chain),
      .eng_rd_set         (!damp_step),
      .eng_rd_index       (damp_step ? damp_rd_index : lut_rd_index),
      .eng_rd_data        (eng_rd_data),
      .eng_wr_en          (damp_wr_en && damp_step),
      .eng_wr_chain       (job_chain),
      .eng_wr_set         (1'b1),
      .eng_wr_index       (damp_wr_index),
      .eng_wr_data        (damp_wr_data),
      .coef_wr_block      (coef_wr_block),
      .coef_wr_block_chain(job_chain),
      .coef_wr_valid      (coef_wr_valid),
      .coef_wr_ready      (coef_wr_ready),
      .coef_wr            (coef_wr),
      .coef_rd_chain      (coef_rd_chain),
      .coef_rd_set        (coef_rd_set),
      .coef_rd_index      (coef_rd_index),
      .coef_rd_data       (coef_rd_data)
  );

  // The operation is registered before the multiplier, because the operand
  // muxes of the three users would otherwise share a cycle with the first
  // partial products.
  logic op_valid_q;
  mtp_fp_t op_a_q;
  mtp_fp_t op_b_q;
  mtp_fp_t op_c_q;
  logic [TagW-1:0] op_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    op_a_q   <= op_a;
    op_b_q   <= op_b;
    op_c_q   <= op_c;
    op_tag_q <= op_tag;
  end

  // Multiply, then add the delayed addend
  logic mul_valid;
  mtp_fp_t mul_result;
  mtp_fp_t addend;
  logic [TagW-1:0] tag;

  mtp_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid_q),
      .a        (op_a_q),
      .b        (op_b_q),
      .out_valid(mul_valid),
      .result   (mul_result)
  );

  mtp_delay #(
      .data_t(mtp_fp_t),
      .Depth (FpMulLatency)
  ) u_addend_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (op_c_q),
      .q    (addend)
  );

  mtp_delay #(
      .data_t(logic [TagW-1:0]),
      .Depth (FpMulLatency + FpAddLatency)
  ) u_tag_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (op_tag_q),
      .q    (tag)
  );

  mtp_fp_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid),
      .a        (mul_result),
      .b        (addend),
      .sub      (1'b0),
      .out_valid(res_valid),
      .result   (res_value)
  );

  assign res_tag = tag;

  mtp_fp_f2i16 u_f2i (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f2i_in_valid),
      .a        (res_value),
      .out_valid(f2i_out_valid),
      .result   (f2i_result)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) judge_op_valid |-> judge_step)
  else $error("mtp_coef: judge operation outside the judge step");

  assert property (@(posedge clk) disable iff (!rst_n) damp_op_valid |-> damp_step)
  else $error("mtp_coef: update operation outside the solve step");

  assert property (@(posedge clk) disable iff (!rst_n) lut_op_valid |-> lut_step)
  else $error("mtp_coef: conversion operation outside the update step");

  assert property (@(posedge clk) disable iff (!rst_n) lut_wr_valid |-> lut_wr.chain == job_chain)
  else $error("mtp_coef: LUT write for another chain");

  assert property (@(posedge clk) disable iff (!rst_n) !judge_busy || judge_step)
  else $error("mtp_coef: judge running outside the judge step");

  // An update targets the inactive bank of an owned select, from its start until it ends or
  // is aborted
  a_update_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      lut_start |-> lut_bank_own_all[job_chain] && lut_bank != lut_bank_sel_all[job_chain]);

  a_update_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      lut_step && !lut_abort |-> lut_bank_own_all[job_chain]
      && lut_bank != lut_bank_sel_all[job_chain]);

  // The manager writes the inactive bank of a chain whose select it owns
  a_write_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      lut_wr_valid |-> lut_bank_own_all[lut_wr.chain]
      && lut_wr.bank != lut_bank_sel_all[lut_wr.chain]);

  // Job bookkeeping, kept apart from the job state
  localparam int unsigned AbortClocks = 1200;

  logic job_open_q;
  logic [ChainIdxW-1:0] job_chain_q;
  logic [CapSlotW-1:0] job_slot_q;
  logic aborting;
  logic aborting_q;
  logic [$clog2(AbortClocks+2)-1:0] abort_age_q;

  assign aborting = (job_valid && job_ready && job_abort) || (job_open_q && !job_end_valid
      && (pa_fault_all[job_chain_q] || tx_change_all[job_chain_q]
      || !adapt_enable_all[job_chain_q]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q  <= 1'b0;
      job_chain_q <= '0;
      job_slot_q  <= '0;
      aborting_q  <= 1'b0;
      abort_age_q <= '0;
    end else begin
      if (job_valid && job_ready) begin
        job_open_q  <= 1'b1;
        job_chain_q <= job.chain;
        job_slot_q  <= job.slot;
      end else if (job_end_valid) begin
        job_open_q <= 1'b0;
      end
      if (job_end_valid) begin
        aborting_q  <= 1'b0;
        abort_age_q <= '0;
      end else if (aborting || aborting_q) begin
        aborting_q <= 1'b1;
        if (abort_age_q != '1) begin
          abort_age_q <= abort_age_q + 1'b1;
        end
      end
    end
  end

  a_end_of_open_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_end_valid |-> job_open_q);

  a_accept_when_ended :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> !job_open_q);

  a_release_with_end :
  assert property (@(posedge clk) disable iff (!rst_n) slot_release_valid |-> job_end_valid);

  a_release_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_release_valid |-> slot_release_slot == job_slot_q
      && job_end_chain == job_chain_q);

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborting_q |-> 32'(abort_age_q) <= AbortClocks);

  a_abort_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && aborting_q |-> job_end == EndAbort);

  a_abort_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborting || aborting_q |-> !lut_wr_valid && lut_write_end == '0);
`endif

endmodule
