// Formal harness of LUT bank atomicity: coefficient manager, LUT write merge and predistorters
module mtp_fv_lut_banks
  import mtp_pkg::*;
  import mtp_dpd_pkg::*;
#(
    parameter int unsigned NumChains = 2,
    // Clocks from a commit to its marker at the predistorter input
    parameter int unsigned MarkerLead = 4
) (
    input logic clk,

    // Configuration unit: commits, write-back and chain events
    input logic                                commit,
    input mtp_dpd_cfg_t   [NumChains-1:0]      commit_dpd,
    input logic           [NumChains-1:0]      commit_adapt,
    input logic           [NumChains-1:0]      commit_tx_change,
    input logic           [NumChains-1:0][7:0] mu,
    input mtp_basis_cfg_t [NumChains-1:0]      basis,
    input logic           [NumChains-1:0]      pa_fault,
    input logic           [NumChains-1:0]      unfreeze,
    input mtp_fp_t                             judge_scatter,
    input mtp_tx_sample_t [NumChains-1:0]      composite_in,

    input logic     job_valid,
    input mtp_job_t job,
    input logic     job_abort,

    // Free choices of the alignment unit and the engine
    input logic              align_answer,
    input mtp_align_result_t align_answer_result,
    input logic              align_idle_early,
    input logic              engine_answer,
    input mtp_nmse_result_t  nmse_answer,
    input mtp_solve_result_t solve_answer,
    input logic              stream_done_early,
    input logic              delta_valid,
    input mtp_delta_t        delta,

    // Import
    input logic        [NumChains-1:0] import_valid,
    input mtp_lut_wr_t                 import_wr
);

  localparam int unsigned FlightClocks = MarkerLead + LatHb + LatDpd + 2;
  localparam int unsigned FlightW = $clog2(FlightClocks + 1);
  localparam int unsigned ReadStage = MagLatency + 1 + BranchBankLead;
  localparam int unsigned TermStage = MagLatency + 1 + BranchDepth;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Committed configuration. A commit changes it only when no marker is in flight, and
  // its marker reaches the predistorters MarkerLead clocks later. A write-back copies the
  // owned select into the lut_bank field in the next clock.
  mtp_dpd_cfg_t [NumChains-1:0] cfg_dpd_q = '0;
  logic [NumChains-1:0] cfg_adapt_q = '0;
  logic [NumChains-1:0] tx_change_q = '0;
  logic [FlightW-1:0] flight_q = '0;
  logic [MarkerLead:1] marker_q = '0;
  logic commit_taken;

  logic [NumChains-1:0] lut_bank_own;
  logic [NumChains-1:0] lut_bank_sel;
  logic [NumChains-1:0] lut_bank_writeback;

  assign commit_taken = commit && flight_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_dpd_q <= '0;
      cfg_adapt_q <= '0;
      tx_change_q <= '0;
      flight_q <= '0;
      marker_q <= '0;
    end else begin
      tx_change_q <= commit_taken ? commit_tx_change : '0;
      marker_q <= {marker_q[MarkerLead-1:1], commit_taken};
      if (commit_taken) begin
        cfg_dpd_q <= commit_dpd;
        cfg_adapt_q <= commit_adapt;
        flight_q <= FlightW'(FlightClocks);
      end else if (flight_q != '0) begin
        flight_q <= flight_q - 1'b1;
      end
      for (int c = 0; c < NumChains; c++) begin
        if (lut_bank_writeback[c]) begin
          cfg_dpd_q[c].lut_bank <= lut_bank_sel[c];
        end
      end
    end
  end

  // Coefficient manager with free units
  logic [NumChains-1:0] lut_bank_cfg;

  logic              align_job_valid;
  logic              align_job_ready;
  logic              align_abort;
  logic              align_result_valid;
  mtp_align_result_t align_result;
  logic              nmse_valid;
  logic              nmse_ready;
  logic              nmse_done;
  mtp_nmse_result_t  nmse_result;
  logic              solve_valid;
  logic              solve_ready;
  logic              solve_done;
  mtp_solve_result_t solve_result;
  logic              adapt_abort;

  logic        manager_valid;
  logic        manager_ready;
  mtp_lut_wr_t manager_wr;

  for (genvar c = 0; c < NumChains; c++) begin : g_cfg
    assign lut_bank_cfg[c] = cfg_dpd_q[c].lut_bank;
  end

  mtp_coef #(
      .NumChains(NumChains)
  ) u_coef (
      .clk               (clk),
      .rst_n             (rst_n),
      .adapt_enable      (cfg_adapt_q),
      .mu                (mu),
      .basis             (basis),
      .lut_bank_cfg      (lut_bank_cfg),
      .tx_change         (tx_change_q),
      .pa_fault          (pa_fault),
      .unfreeze          (unfreeze),
      .clear             ('0),
      .judge_scatter     (judge_scatter),
      .job_valid         (job_valid),
      .job_ready         (),
      .job               (job),
      .job_abort         (job_abort),
      .job_end_valid     (),
      .job_end_chain     (),
      .job_end           (),
      .job_end_cause     (),
      .slot_release_valid(),
      .slot_release_slot (),
      .job_busy          (),
      .job_chain         (),
      .job_step          (),
      .align_job_valid   (align_job_valid),
      .align_job_ready   (align_job_ready),
      .align_job         (),
      .align_abort       (align_abort),
      .align_result_valid(align_result_valid),
      .align_result      (align_result),
      .nmse_valid        (nmse_valid),
      .nmse_ready        (nmse_ready),
      .nmse_req          (),
      .nmse_done         (nmse_done),
      .nmse_result       (nmse_result),
      .solve_valid       (solve_valid),
      .solve_ready       (solve_ready),
      .solve_req         (),
      .solve_done        (solve_done),
      .solve_result      (solve_result),
      .delta_valid       (delta_valid),
      .delta_ready       (),
      .delta             (delta),
      .adapt_abort       (adapt_abort),
      .lut_wr_valid      (manager_valid),
      .lut_wr_ready      (manager_ready),
      .lut_wr            (manager_wr),
      .lut_bank_own      (lut_bank_own),
      .lut_bank_sel      (lut_bank_sel),
      .lut_bank_writeback(lut_bank_writeback),
      .lut_write_begin   (),
      .lut_write_end     (),
      .coef_wr_valid     (1'b0),
      .coef_wr_ready     (),
      .coef_wr           ('0),
      .coef_rd_chain     ('0),
      .coef_rd_set       (1'b0),
      .coef_rd_index     ('0),
      .coef_rd_data      (),
      .status            ()
  );

  mtp_fv_coef_units u_units (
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
      .adapt_abort        (adapt_abort)
  );

  // Write merge
  logic [NumChains-1:0] import_ready;
  logic [NumChains-1:0] lut_wr_valid;
  logic [NumChains-1:0] lut_wr_ready;
  mtp_lut_wr_t lut_wr;

  mtp_lut_wr_merge #(
      .NumChains(NumChains)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .import_valid (import_valid),
      .import_ready (import_ready),
      .import_wr    (import_wr),
      .manager_valid(manager_valid),
      .manager_ready(manager_ready),
      .manager_wr   (manager_wr),
      .lut_wr_valid (lut_wr_valid),
      .lut_wr_ready (lut_wr_ready),
      .lut_wr       (lut_wr)
  );

  // Predistorters
  for (genvar c = 0; c < NumChains; c++) begin : g_chain
    mtp_chain_cfg_t chain_cfg;
    mtp_tx_sample_t composite;

    always_comb begin
      chain_cfg = '0;
      chain_cfg.dpd = cfg_dpd_q[c];
      composite = composite_in[c];
      composite.marker = marker_q[MarkerLead];
    end

    mtp_dpd u_dpd (
        .clk          (clk),
        .rst_n        (rst_n),
        .out_of_reset (rst_n),
        .composite    (composite),
        .chain_cfg    (chain_cfg),
        .pair         (),
        .ref_pair     (),
        .lut_wr_valid (lut_wr_valid[c]),
        .lut_wr_ready (lut_wr_ready[c]),
        .lut_wr       (lut_wr),
        .lut_bank_own (lut_bank_own[c]),
        .lut_bank_sel (lut_bank_sel[c]),
        .hb_sat_event (),
        .dpd_sat_event()
    );
  end

  // Import rules: one chain at a time, named in the payload, held until taken
  logic [NumChains-1:0] import_valid_q = '0;
  mtp_lut_wr_t import_wr_q = '0;
  logic import_waiting_q = 1'b0;

  always_ff @(posedge clk) begin
    import_valid_q <= import_valid;
    import_wr_q <= import_wr;
    import_waiting_q <= rst_n && |(import_valid & ~import_ready);
  end

  always_comb begin
    if (rst_n) begin
      assume ((import_valid & (import_valid - 1'b1)) == '0);
      for (int c = 0; c < NumChains; c++) begin
        assume (!import_valid[c] || 32'(import_wr.chain) == c);
      end
      if (import_waiting_q) begin
        assume (import_valid == import_valid_q && import_wr == import_wr_q);
      end
      assume (32'(job.chain) < NumChains);
      assume (delta.index < CoefIdxW'(MaxCoefs));
    end
  end

  // Owned select history
  logic [NumChains-1:0] own_1_q = '0;
  logic [NumChains-1:0] own_2_q = '0;
  logic [NumChains-1:0] sel_1_q = '0;
  logic [NumChains-1:0] sel_2_q = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_1_q <= '0;
      own_2_q <= '0;
    end else begin
      own_1_q <= lut_bank_own;
      own_2_q <= own_1_q;
    end
    sel_1_q <= lut_bank_sel;
    sel_2_q <= sel_1_q;
  end

  // A trial needs a baseline, a chain with no trial has its last good bank active, a job
  // past its check owns an enabled chain unless it was aborted, and one in its solve step
  // has no trial. These are invariants of the manager, joined to the update properties so
  // that they become inductive.
  logic chains_settled;
  logic stepping;
  logic [ChainIdxW-1:0] chain;

  assign chain = u_coef.job_chain;
  assign stepping = u_coef.job_step != StepIdle && !u_coef.u_ctrl.abort_q;

  always_comb begin
    chains_settled = 32'(chain) < NumChains;
    if (stepping && !(u_coef.u_ctrl.u_chains.own_q[chain] && u_coef.u_ctrl.u_chains.enable_q[chain])) begin
      chains_settled = 1'b0;
    end
    if (stepping && u_coef.job_step == StepSolve && u_coef.u_ctrl.u_chains.trial_q[chain]) begin
      chains_settled = 1'b0;
    end
    for (int c = 0; c < NumChains; c++) begin
      if (u_coef.u_ctrl.u_chains.trial_q[c] && !u_coef.u_ctrl.u_chains.base_q[c]) begin
        chains_settled = 1'b0;
      end
      if (!u_coef.u_ctrl.u_chains.trial_q[c]
          && u_coef.u_ctrl.u_chains.active_bank_q[c] != u_coef.u_ctrl.u_chains.good_bank_q[c]) begin
        chains_settled = 1'b0;
      end
    end
  end

  // Merge arbitration history
  logic both_waiting_q = 1'b0;

  always_ff @(posedge clk) begin
    both_waiting_q <= rst_n && manager_valid && |import_valid && !u_merge.grant_manager;
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      a_one_chain : assert ((lut_wr_valid & (lut_wr_valid - 1'b1)) == '0);
      a_one_source : assert (!(manager_valid && manager_ready && |(import_valid & import_ready)));
      a_update_start : assert ((!u_coef.lut_start || (lut_bank_own[u_coef.job_chain]
          && u_coef.lut_bank != lut_bank_sel[u_coef.job_chain])) && chains_settled);
      a_update_owned : assert ((!(u_coef.job_step == StepUpdate && !u_coef.lut_abort)
          || (lut_bank_own[u_coef.job_chain] && u_coef.lut_bank != lut_bank_sel[u_coef.job_chain]))
          && chains_settled);
      a_manager_payload : assert (!(manager_valid && manager_ready) || lut_wr == manager_wr);
      a_manager_turn : assert (!(both_waiting_q && manager_valid && |import_valid)
          || u_merge.grant_manager);
      for (int c = 0; c < NumChains; c++) begin
        assert (!(manager_valid && manager_ready && 32'(manager_wr.chain) == c)
            || (lut_wr_valid[c] && lut_wr_ready[c]));
        assert (!(import_valid[c] && import_ready[c])
            || (lut_wr == import_wr && lut_wr_valid[c] && lut_wr_ready[c]));
      end
    end
  end

  for (genvar c = 0; c < NumChains; c++) begin : g_check
    logic fire;
    logic on_air;

    assign fire = lut_wr_valid[c] && lut_wr_ready[c];
    assign on_air = g_chain[c].u_dpd.cfg_now.lut_bank;

    always_comb begin
      if (rst_n) begin
        a_not_on_air : assert (!fire || lut_wr.bank != on_air);
        a_not_owned : assert (!(fire && lut_bank_own[c]) || lut_wr.bank != lut_bank_sel[c]);
        a_owned_lag : assert (!own_2_q[c] || on_air == sel_2_q[c]);
        for (int p = 0; p <= ReadStage; p++) begin
          assert (!g_chain[c].u_dpd.wr_valid_q
              || g_chain[c].u_dpd.wr_bank_q != g_chain[c].u_dpd.stage_cfg[p].lut_bank);
        end
        for (int b = 0; b < DpdBranches; b++) begin
          assert (g_chain[c].u_dpd.term_bank[b]
              == {2{g_chain[c].u_dpd.stage_cfg[TermStage].lut_bank}});
        end
      end
    end
  end

endmodule
