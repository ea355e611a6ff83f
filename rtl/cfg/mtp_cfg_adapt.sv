// Adaptation registers of the configuration unit: the per-chain status of the
// coefficient manager, the job controller state, the latched alignment and gain
// results, the coefficient store read window and the job and unfreeze triggers.
// The store is read through the select register, so its one clock of read latency
// has passed before any APB access can name the data registers.
module mtp_cfg_adapt
  import mtp_pkg::*;
  import mtp_cfg_reg_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    // The disable iff of the assertions samples rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Decoded access
    input  logic                      chain_select,
    input  logic                      shared_select,
    input  word_idx_t                 word,
    input  logic      [ChainIdxW-1:0] chain,
    input  logic                      write,
    input  logic                      trigger,
    // Only the fields of the adaptation registers are taken from a write
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                     merged,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      hit,
    output logic                      read_only,
    output word_t                     read_value,

    // Coefficient manager
    input mtp_coef_status_t [NumChains-1:0] coef_status,
    input logic                             job_busy,
    input logic             [ChainIdxW-1:0] job_chain,
    input mtp_job_step_e                    job_step,
    input logic                             job_end_valid,
    input mtp_job_end_e                     job_end,

    output logic     [ChainIdxW-1:0] coef_rd_chain,
    output logic                     coef_rd_set,
    output logic     [ CoefIdxW-1:0] coef_rd_index,
    input  mtp_cfp_t                 coef_rd_data,

    // Alignment and NMSE results
    input logic              align_result_valid,
    // The sums and the slot of a result are not shown in registers
    /* verilator lint_off UNUSEDSIGNAL */
    input mtp_align_result_t align_result,
    input logic              nmse_done,
    input mtp_nmse_result_t  nmse_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scheduler
    input logic        queued,
    input logic [31:0] cycles,

    output logic                 job_request,
    output logic [ChainIdxW-1:0] job_request_chain,
    output logic [NumChains-1:0] unfreeze,
    output logic                 job_done,
    output logic                 job_reject,
    output logic [MaxChains-1:0] freeze_set
);

  logic in_chain_status;
  logic in_global;
  mtp_coef_status_t status;

  logic [LagW-1:0] lag_q;
  logic [LagW-1:0] lag_end_q;
  logic signed [PhaseW-1:0] phase_q;
  mtp_cause_e align_cause_q;
  logic [ChainIdxW-1:0] align_chain_q;
  logic [ConfW-1:0] conf_q;
  logic [ConfW-1:0] conf_end_q;
  mtp_cfp_t gain_q;
  logic [ChainIdxW-1:0] sel_chain_q;
  logic sel_set_q;
  logic [CoefIdxW-1:0] sel_index_q;
  logic [NumChains-1:0] unfreeze_q;
  logic [NumChains-1:0] frozen_q;

  // Decode
  assign in_chain_status = chain_select && (word >= WordChAdaptStatus) &&
      (word <= WordChAdaptBaseline);
  assign in_global = shared_select && (((word >= WordAdaptJob) && (word <= WordAdaptCoefRe)) ||
                                       (word == WordAdaptCoefIm));
  assign hit = in_chain_status || in_global;

  always_comb begin
    status = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      if (chain == ChainIdxW'(ch)) status = coef_status[ch];
    end
  end

  // Read view
  always_comb begin
    read_value = '0;
    read_only  = 1'b1;
    if (in_chain_status) begin
      case (word)
        WordChAdaptStatus: begin
          read_value[0]     = status.frozen;
          read_value[1]     = status.hold;
          read_value[2]     = status.baseline;
          read_value[3]     = status.trial;
          read_value[4]     = status.active_bank;
          read_value[5]     = status.good_bank;
          read_value[9:8]   = status.rejects;
          read_value[14:12] = status.last_cause;
          read_value[18:16] = status.last_end;
        end
        WordChAdaptCount: read_value = {status.updates, status.jobs};
        WordChAdaptRejects: read_value = {status.aborts, status.reject_total};
        WordChAdaptNmse: read_value = status.nmse;
        default: read_value = status.baseline_nmse;
      endcase
    end else if (in_global) begin
      case (word)
        WordAdaptJob, WordAdaptUnfreeze: read_only = 1'b0;
        WordAdaptStatus: begin
          read_value[0]    = job_busy;
          read_value[5:4]  = job_chain;
          read_value[10:8] = job_step;
          read_value[12]   = queued;
        end
        WordAdaptCycles:                 read_value = cycles;
        WordAlignLag: begin
          read_value[LagW-1:0] = lag_q;
          read_value[16+:LagW] = lag_end_q;
        end
        WordAlignPhase: begin
          read_value[PhaseW-1:0] = phase_q;
          read_value[10:8]       = align_cause_q;
          read_value[13:12]      = align_chain_q;
        end
        WordAlignConf:                   read_value = {conf_end_q, conf_q};
        WordAlignGainRe:                 read_value = gain_q.re;
        WordAlignGainIm:                 read_value = gain_q.im;
        WordAdaptCoefSel: begin
          read_value[CoefIdxW-1:0] = sel_index_q;
          read_value[8]            = sel_set_q;
          read_value[13:12]        = sel_chain_q;
          read_only                = 1'b0;
        end
        WordAdaptCoefRe:                 read_value = coef_rd_data.re;
        default:                         read_value = coef_rd_data.im;
      endcase
    end
  end

  // Last alignment and gain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_q         <= '0;
      lag_end_q     <= '0;
      phase_q       <= '0;
      align_cause_q <= CauseNone;
      align_chain_q <= '0;
      conf_q        <= '0;
      conf_end_q    <= '0;
      gain_q        <= '0;
    end else begin
      if (align_result_valid) begin
        lag_q         <= align_result.lag;
        lag_end_q     <= align_result.lag_end;
        phase_q       <= align_result.phase;
        align_cause_q <= align_result.cause;
        align_chain_q <= align_result.chain;
        conf_q        <= align_result.conf;
        conf_end_q    <= align_result.conf_end;
      end
      if (nmse_done && !nmse_result.aborted) gain_q <= nmse_result.gain;
    end
  end

  // Coefficient read select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_chain_q <= '0;
      sel_set_q   <= 1'b0;
      sel_index_q <= '0;
    end else if (write && in_global && (word == WordAdaptCoefSel)) begin
      sel_index_q <= merged[CoefIdxW-1:0];
      sel_set_q   <= merged[8];
      sel_chain_q <= merged[13:12];
    end
  end

  assign coef_rd_chain = sel_chain_q;
  assign coef_rd_set = sel_set_q;
  assign coef_rd_index = sel_index_q;

  // Job request and unfreeze triggers
  assign job_request = trigger && in_global && (word == WordAdaptJob) &&
      (32'(merged[ChainIdxW-1:0]) < NumChains);
  assign job_request_chain = merged[ChainIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unfreeze_q <= '0;
      frozen_q   <= '0;
    end else begin
      unfreeze_q <= '0;
      if (trigger && in_global && (word == WordAdaptUnfreeze)) begin
        unfreeze_q <= merged[NumChains-1:0];
      end
      for (int unsigned ch = 0; ch < NumChains; ch++) frozen_q[ch] <= coef_status[ch].frozen;
    end
  end

  assign unfreeze   = unfreeze_q;

  // Interrupt sources
  assign job_done   = job_end_valid;
  assign job_reject = job_end_valid && (job_end == EndReject);

  always_comb begin
    freeze_set = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      freeze_set[ch] = coef_status[ch].frozen && !frozen_q[ch];
    end
  end

`ifndef SYNTHESIS
  a_unfreeze_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (|unfreeze) |=> (unfreeze == '0));

  a_one_region :
  assert property (@(posedge clk) disable iff (!rst_n) !(chain_select && shared_select));
`endif

endmodule
