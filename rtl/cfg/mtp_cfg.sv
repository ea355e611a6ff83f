// APB writes land in shadow registers, and a commit write copies the whole shadow
// into the pending struct in its access cycle. The commit block moves it into cfg at
// a strobe and launches the marker. We track pulse and LUT bank validity here,
// refuse commits and imports that would expose a bank being written, and turn the
// trigger registers into one-clock command pulses. The adaptation registers and the
// job scheduler sit in their own blocks below. A commit that changes a pair's wide bit
// is held to the mode-change rules and, once accepted, voids the pair's banks and
// clears its adaptation state in the coefficient manager.
module mtp_cfg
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

    // APB4 subordinate
    input  logic [  ApbAddrW-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [  ApbDataW-1:0] pwdata,
    input  logic [ApbDataW/8-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [  ApbDataW-1:0] prdata,
    output logic                  pslverr,

    output mtp_cfg_t        cfg,
    output logic            strobe,
    output logic            marker,
    input  mtp_event_t      events,
    output mtp_cmd_t        cmd,
    // The import in flight is tracked here from the accepted start, so imp_busy is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_cmd_status_t cmd_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtp_bank_use_t   bank_use,
    output logic            irq,

    // PA protection of each chain: bit 0 fault latched, then the pin, peak and average causes
    input  logic [MaxChains-1:0][3:0] pa_status,
    input  logic [MaxChains-1:0]      pa_fault_set,
    output logic [MaxChains-1:0]      pa_clear,

    // Capture length in force in the capture memory
    input logic [CapLenW-1:0] eff_len,

    // Coefficient manager jobs and state
    output logic                              job_valid,
    input  logic                              job_ready,
    output mtp_job_t                          job,
    output logic                              job_abort,
    input  logic                              job_end_valid,
    input  logic              [ChainIdxW-1:0] job_end_chain,
    input  mtp_job_end_e                      job_end,
    input  logic                              job_busy,
    input  logic              [ChainIdxW-1:0] job_chain,
    input  mtp_job_step_e                     job_step,
    input  mtp_coef_status_t  [NumChains-1:0] coef_status,
    output logic              [ChainIdxW-1:0] coef_rd_chain,
    output logic                              coef_rd_set,
    output logic              [ CoefIdxW-1:0] coef_rd_index,
    input  mtp_cfp_t                          coef_rd_data,
    input  logic                              align_result_valid,
    input  mtp_align_result_t                 align_result,
    input  logic                              nmse_done,
    input  mtp_nmse_result_t                  nmse_result,
    output logic              [NumChains-1:0] adapt_enable,
    output logic              [NumChains-1:0] tx_change,
    output logic              [NumChains-1:0] unfreeze,

    // LUT banks of the coefficient manager
    input logic [NumChains-1:0]      lut_bank_own,
    input logic [NumChains-1:0]      lut_bank_sel,
    input logic [NumChains-1:0]      lut_bank_writeback,
    input logic [NumChains-1:0][1:0] lut_write_begin,
    input logic [NumChains-1:0][1:0] lut_write_end,

    // Adaptation state of both chains of a pair that changed mode
    output logic [NumChains-1:0] coef_clear
);

  localparam int unsigned ChainsW = 4;
  localparam int unsigned CapPowerW = 48;
  localparam addr_t CapStartAddr = {RegionCommand, WordCapStart, 2'b00};
  localparam int unsigned Pairs = pair_count(NumChains);
  localparam int unsigned PairChains = 2 * Pairs;

  typedef logic [MaxChains-1:0][1:0] bank_bits_t;

  // APB request, sampled while psel is high
  logic ready_q;
  logic sel_q;
  addr_t addr_q;
  logic write_q;
  word_t wdata_q;
  logic [ApbDataW/8-1:0] strb_q;
  logic access;

  // Decode
  logic aligned;
  logic [RegionW-1:0] region;
  word_idx_t word;
  logic [ChainIdxW-1:0] block_chain;
  logic [ChainIdxW-1:0] event_chain;
  event_idx_t event_index;
  logic in_chain;
  logic in_global;
  logic in_command;
  logic in_event;
  logic in_shared;
  logic in_pair;
  logic mapped;
  logic read_only;
  word_t read_value;
  word_t merged;
  logic do_write;
  logic trigger;

  // State
  mtp_cfg_t shadow_q;
  mtp_cfg_t snapshot;
  bank_bits_t pulse_valid;
  bank_bits_t lut_valid;
  bank_bits_t pulse_importing;
  bank_bits_t lut_importing;
  logic [MaxChains-1:0] table_importing;
  commit_result_e commit_reason_q;
  logic [ChainIdxW-1:0] commit_chain_q;
  mode_cause_t mode_cause_q;
  logic [NumChains-1:0] coef_clear_q;
  logic [ChainIdxW-1:0] cap_chain_q;
  logic imp_busy;
  import_result_e imp_reason;
  logic imp_refused;
  logic exp_refused_q;
  logic [AxiAddrW-1:0] exp_addr_q;
  logic [AxiAddrW-1:0] imp_addr_q;
  mtp_cmd_t cmd_q;
  logic cap_done_q;
  logic cap_fail_q;
  logic cap_discard_q;
  logic cap_flat_q;
  logic [CapSlotW-1:0] cap_slot_q;
  logic [15:0] cap_sat_q;
  logic [15:0] cap_drop_q;
  logic [CapPowerW-1:0] cap_ref_power_q;
  logic [CapPowerW-1:0] cap_fb_power_q;
  logic [MaxChains-1:0] pa_clear_q;

  // Commit block
  logic commit_pending;
  logic commit_busy;
  logic [31:0] strobe_count;
  logic [31:0] commit_stamp;
  logic take;

  // Events block
  logic [15:0] event_count;
  logic [IrqSources-1:0] irq_raw;
  logic [IrqSources-1:0] irq_enable;

  // Adaptation block
  logic adapt_hit;
  logic adapt_read_only;
  word_t adapt_read;
  logic job_request_raw;
  logic job_request;
  logic [ChainIdxW-1:0] job_request_chain;
  logic job_done;
  logic job_reject;
  logic [MaxChains-1:0] freeze_set;
  logic [NumChains-1:0] frozen;
  logic [NumChains-1:0] hold;
  logic [NumChains-1:0] pa_fault;
  logic sched_queued;
  logic [31:0] sched_cycles;
  logic sched_cap_start;
  logic [ChainIdxW-1:0] sched_cap_chain;
  logic cap_start_write;
  logic [MaxChains-1:0] pending_adapt;
  logic [MaxChains-1:0] pending_wide;
  logic [FlightW-1:0] flight;
  logic [MaxChains-1:0] wide_before;
  logic [MaxChains-1:0] partner_before;
  logic [NumChains-1:0] sched_flight;
  // Chains at or above NumChains never change
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MaxChains-1:0] tx_change_all;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MaxChains-1:0] lut_owned;
  logic [MaxChains-1:0] lut_owned_bank;
  logic [MaxChains-1:0] lut_writeback;

  // Register writes of this cycle
  logic commit_write;
  commit_result_e commit_result;
  logic [ChainIdxW-1:0] commit_refuse_chain;
  mode_cause_t commit_cause;
  // Only the enables, the bank selects and the adaptation enable are checked
  /* verilator lint_off UNUSEDSIGNAL */
  mtp_cfg_t snapshot_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumChains-1:0] starts_adapt;
  logic [MaxChains-1:0] mode_change;
  mode_cause_t [MaxChains-1:0] mode_causes;
  logic [MaxChains-1:0] mode_clear;
  logic [MaxChains-1:0] partner;
  logic job_write;
  logic job_refused;
  logic import_write;
  import_result_e import_result;
  mtp_import_target_e import_target;
  logic [ChainIdxW-1:0] import_chain;
  logic import_bank;
  logic import_accept;
  logic cap_outcome;

  function automatic logic chain_mapped(logic [ChainIdxW-1:0] chain);
    return 32'(chain) < NumChains;
  endfunction

  // Only the two enables are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic adapts(mtp_chain_cfg_t chain);
    return chain.enable && chain.adapt.enable;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // APB front end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      sel_q   <= 1'b0;
      addr_q  <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q  <= '0;
    end else begin
      ready_q <= 1'b1;
      sel_q   <= psel;
      if (psel) begin
        addr_q  <= paddr;
        write_q <= pwrite;
        wdata_q <= pwdata;
        strb_q  <= pstrb;
      end
    end
  end

  // The access cycle uses the copies taken in the cycle before, which hold the same
  // request, so no APB input reaches prdata or pslverr through logic
  assign access = psel && penable && ready_q;
  assign pready = ready_q;

  // Address decode
  assign aligned = (addr_q[1:0] == 2'b00);
  assign region = addr_q[15:8];
  assign word = addr_q[7:2];
  assign block_chain = addr_q[9:8];
  assign event_chain = addr_q[7:6];
  assign event_index = addr_q[5:2];
  assign in_chain = aligned && (addr_q[15:10] == RegionChain) && chain_mapped(
      block_chain
  ) && chain_word_mapped(
      word
  );
  assign in_global = aligned && (region == RegionGlobal) && (word <= WordPaClear);
  assign in_command = aligned && (region == RegionCommand) && (word <= WordImpStatus);
  assign in_event = aligned && (region == RegionEvent) && chain_mapped(
      event_chain
  ) && (32'(event_index) < EventsPerChain);
  assign in_shared = aligned && (region == RegionShadow) && shared_word_mapped(word);
  assign in_pair = aligned && (region == RegionShadow) && (word == WordPairCtrl);
  assign mapped = in_chain || in_global || in_command || in_event || in_shared || in_pair ||
      adapt_hit;

  // Read view
  always_comb begin
    read_value = '0;
    read_only  = 1'b0;
    if (in_chain) begin
      read_value = chain_read(shadow_q.chain[block_chain], word);
    end else if (adapt_hit) begin
      read_value = adapt_read;
      read_only  = adapt_read_only;
    end else if (in_shared) begin
      read_value = shared_read({shadow_q.obs, shadow_q.adapt, shadow_q.arb}, word);
    end else if (in_pair) begin
      for (int pair = 0; pair < int'(Pairs); pair++) begin
        read_value[pair] = shadow_q.chain[2*pair].wide;
      end
    end else if (in_event) begin
      read_value[15:0] = event_count;
    end else if (in_global) begin
      case (word)
        WordId: begin
          read_value[31:16] = IdIdent;
          read_value[15:8]  = IdVersion;
          read_value[3:0]   = ChainsW'(NumChains);
          read_only         = 1'b1;
        end
        WordCommitStatus: begin
          read_value[0]     = commit_pending;
          read_value[1]     = commit_busy;
          read_value[6:4]   = commit_reason_q;
          read_value[9:8]   = commit_chain_q;
          read_value[16:12] = mode_cause_q;
          read_only         = 1'b1;
        end
        WordStrobeCount: begin
          read_value = strobe_count;
          read_only  = 1'b1;
        end
        WordCommitStamp: begin
          read_value = commit_stamp;
          read_only  = 1'b1;
        end
        WordBankValid: begin
          for (int unsigned ch = 0; ch < MaxChains; ch++) begin
            read_value[2*ch+:2]   = pulse_valid[ch];
            read_value[8+2*ch+:2] = lut_valid[ch];
          end
          read_only = 1'b1;
        end
        WordIrqRaw: begin
          read_value[IrqSources-1:0] = irq_raw;
          read_only = 1'b1;
        end
        WordIrqStatus: read_value[IrqSources-1:0] = irq_raw & irq_enable;
        WordIrqEnable: read_value[IrqSources-1:0] = irq_enable;
        WordPaStatus: begin
          for (int unsigned ch = 0; ch < NumChains; ch++) begin
            for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
              read_value[4*bit_index+ch] = pa_status[ch][bit_index];
            end
          end
          read_only = 1'b1;
        end
        default: read_value = '0;
      endcase
    end else if (in_command) begin
      case (word)
        WordExpAddrLo: read_value = exp_addr_q[31:0];
        WordExpAddrHi: read_value[AxiAddrW-33:0] = exp_addr_q[AxiAddrW-1:32];
        WordImpAddrLo: read_value = imp_addr_q[31:0];
        WordImpAddrHi: read_value[AxiAddrW-33:0] = imp_addr_q[AxiAddrW-1:32];
        WordCapStatus: begin
          read_value[0]     = cmd_status.cap_busy;
          read_value[4]     = cap_done_q;
          read_value[5]     = cap_fail_q;
          read_value[6]     = cap_discard_q;
          read_value[7]     = cap_flat_q;
          read_value[9:8]   = cap_slot_q;
          read_value[15:12] = cmd_status.slot_free;
          read_only         = 1'b1;
        end
        WordCapCounts: begin
          read_value = {cap_drop_q, cap_sat_q};
          read_only  = 1'b1;
        end
        WordCapRefPowerLo: begin
          read_value = cap_ref_power_q[31:0];
          read_only  = 1'b1;
        end
        WordCapRefPowerHi: begin
          read_value[CapPowerW-33:0] = cap_ref_power_q[CapPowerW-1:32];
          read_only = 1'b1;
        end
        WordCapFbPowerLo: begin
          read_value = cap_fb_power_q[31:0];
          read_only  = 1'b1;
        end
        WordCapFbPowerHi: begin
          read_value[CapPowerW-33:0] = cap_fb_power_q[CapPowerW-1:32];
          read_only = 1'b1;
        end
        WordExpStatus: begin
          read_value[0] = cmd_status.exp_busy;
          read_value[1] = exp_refused_q;
          read_only     = 1'b1;
        end
        WordImpStatus: begin
          read_value[0]   = imp_busy;
          read_value[6:4] = imp_reason;
          read_value[8]   = imp_refused;
        end
        default:       read_value = '0;
      endcase
    end
  end

  // Write qualification
  assign merged   = merge_bytes(read_value, wdata_q, strb_q);
  assign do_write = access && write_q && mapped && !read_only;
  assign trigger  = do_write && strb_q[0];

  // The shadow flops take a write-back only at the end of its clock, so a commit in that
  // clock must copy the written-back bank from here or it would put the stale one on air.
  always_comb begin
    snapshot = shadow_q;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      if (lut_bank_writeback[ch]) snapshot.chain[ch].dpd.lut_bank = lut_bank_sel[ch];
    end
  end

  // Mode changes and their causes. The capture chain is the one the observation path
  // took, which ignores a start while it is busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_chain_q <= '0;
    end else if (cmd.cap_start && !cmd_status.cap_busy) begin
      cap_chain_q <= cmd.cap_chain;
    end
  end

  assign snapshot_view = follow_lead(snapshot, NumChains);

  always_comb begin
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      starts_adapt[ch] = adapts(snapshot_view.chain[ch]) && !adapts(cfg.chain[ch]);
    end
  end

  always_comb begin
    mode_change = '0;
    mode_causes = '0;
    partner = '0;
    partner_before = '0;
    for (int ch = 0; ch < int'(PairChains); ch++) begin
      mode_change[ch] = snapshot.chain[ch].wide != cfg.chain[ch].wide;
      partner[ch] = ((ch % 2) == 1) && cfg.chain[ch].wide;
      partner_before[ch] = ((ch % 2) == 1) && wide_before[ch];
      mode_causes[ch].enable = cfg.chain[ch].enable || snapshot_view.chain[ch].enable;
      mode_causes[ch].job = sched_flight[ch] || lut_bank_own[ch] ||
          (job_busy && (job_chain == ChainIdxW'(ch)));
      mode_causes[ch].capture = (cmd_status.cap_busy && (cap_chain_q == ChainIdxW'(ch))) ||
          (cmd.cap_start && (cmd.cap_chain == ChainIdxW'(ch)));
      mode_causes[ch].trial = coef_status[ch].trial;
      mode_causes[ch].import_busy = imp_busy && (cmd_q.imp_chain == ChainIdxW'(ch));
    end
  end

  // Commit check on the snapshot of the access cycle, a mode change first and then the
  // banks of every chain as the units will see them. A chain that starts to adapt hands
  // its lut_bank to the manager as the last good bank, so that bank must be valid even in
  // bypass.
  always_comb begin
    commit_result = CommitAccepted;
    commit_refuse_chain = '0;
    commit_cause = '0;
    if (commit_pending) begin
      commit_result = CommitPending;
    end else begin
      for (int ch = 0; ch < int'(PairChains); ch++) begin
        if ((commit_result == CommitAccepted) && mode_change[ch] && (mode_causes[ch] != '0)) begin
          commit_result = CommitModeChange;
          commit_refuse_chain = ChainIdxW'(ch);
          commit_cause = mode_causes[ch];
        end
      end

      // A wide chain does not adapt in this release
      for (int ch = 0; ch < int'(PairChains); ch += 2) begin
        if ((commit_result == CommitAccepted) && snapshot.chain[ch].wide &&
            snapshot.chain[ch].adapt.enable) begin
          commit_result = CommitWideAdapt;
          commit_refuse_chain = ChainIdxW'(ch);
        end
      end
      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        if (commit_result == CommitAccepted) begin
          if ((snapshot_view.chain[ch].enable && (snapshot_view.chain[ch].cfr.stages != '0) &&
               !pulse_valid[ch][snapshot_view.chain[ch].cfr.pulse_bank]) ||
              pulse_importing[ch][snapshot_view.chain[ch].cfr.pulse_bank]) begin
            commit_result = CommitPulseInvalid;
            commit_refuse_chain = ChainIdxW'(ch);
          end else if ((((snapshot_view.chain[ch].enable && !snapshot_view.chain[ch].dpd.bypass) ||
                         starts_adapt[ch]) && !lut_valid[ch][snapshot_view.chain[ch].dpd.lut_bank]) ||
                       lut_importing[ch][snapshot_view.chain[ch].dpd.lut_bank] ||
                       (table_importing[ch] && snapshot_view.chain[ch].adapt.enable)) begin
            commit_result = CommitLutInvalid;
            commit_refuse_chain = ChainIdxW'(ch);
          end
        end
      end
    end
  end

  assign commit_write = in_global && (word == WordCommit) && write_q && strb_q[0] && wdata_q[0];
  assign take = access && commit_write && (commit_result == CommitAccepted);
  assign mode_clear = take ? mode_change : '0;

  // A job request for the partner of a wide pair is refused
  assign job_write = adapt_hit && (word == WordAdaptJob) && write_q && strb_q[0];
  assign job_refused = job_write && partner[wdata_q[ChainIdxW-1:0]];

  // Import check
  assign import_target = mtp_import_target_e'(wdata_q[1:0]);
  assign import_chain = wdata_q[5:4];
  assign import_bank = wdata_q[6];

  assign import_write = in_command && (word == WordImpStart) && write_q && strb_q[0];

  // Error response, driven from registered request copies and state
  assign pslverr = sel_q && (!mapped || (write_q && read_only) ||
                             (commit_write && (commit_result != CommitAccepted)) || job_refused ||
                             (import_write && (import_result != ImportAccepted)));
  assign prdata = read_value;

  // Shadow registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CfgReset;
    end else begin
      if (do_write && in_chain) begin
        shadow_q.chain[block_chain] <= chain_write(shadow_q.chain[block_chain], word, merged);
      end else if (do_write && in_shared) begin
        {shadow_q.obs, shadow_q.adapt, shadow_q.arb} <=
            shared_write({shadow_q.obs, shadow_q.adapt, shadow_q.arb}, word, merged);
      end else if (do_write && in_pair) begin
        for (int pair = 0; pair < int'(Pairs); pair++) begin
          shadow_q.chain[2*pair].wide   <= merged[pair];
          shadow_q.chain[2*pair+1].wide <= merged[pair];
        end
      end

      // The manager's write-back wins over a software write of the same field
      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        if (lut_bank_writeback[ch]) shadow_q.chain[ch].dpd.lut_bank <= lut_bank_sel[ch];
      end
    end
  end

  // Commit result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_reason_q <= CommitAccepted;
      commit_chain_q  <= '0;
      mode_cause_q    <= '0;
    end else if (access && commit_write) begin
      commit_reason_q <= commit_result;
      commit_chain_q  <= commit_refuse_chain;
      mode_cause_q    <= commit_cause;
    end
  end

  // Manager clear, in the clock after the accepted change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_clear_q <= '0;
    end else begin
      coef_clear_q <= mode_clear[NumChains-1:0];
    end
  end

  assign coef_clear = coef_clear_q;

  // Export refusal, held until the next export start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_refused_q <= 1'b0;
    end else if (cmd.exp_start) begin
      exp_refused_q <= 1'b0;
    end else if (cmd_status.exp_error) begin
      exp_refused_q <= cmd_status.exp_refused;
    end
  end

  mtp_cfg_banks #(
      .NumChains(NumChains)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .bank_use(bank_use),
      .pending_adapt(pending_adapt),
      .pending(commit_pending),
      .pending_wide(pending_wide),
      .mode_clear(mode_clear),
      .import_write(access && import_write),
      .import_target(import_target),
      .import_chain(import_chain),
      .import_bank(import_bank),
      .refused_clear(do_write && in_command && (word == WordImpStatus) && strb_q[1] && wdata_q[8]),
      .import_result(import_result),
      .import_accept(import_accept),
      .imp_done(cmd_status.imp_done),
      .imp_error(cmd_status.imp_error),
      .lut_bank_own(lut_bank_own),
      .job_busy(job_busy),
      .job_chain(job_chain),
      .lut_write_begin(lut_write_begin),
      .lut_write_end(lut_write_end),
      .imp_busy(imp_busy),
      .imp_reason(imp_reason),
      .imp_refused(imp_refused),
      .pulse_valid(pulse_valid),
      .lut_valid(lut_valid),
      .pulse_importing(pulse_importing),
      .lut_importing(lut_importing),
      .table_importing(table_importing)
  );

  // Host addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_addr_q <= '0;
      imp_addr_q <= '0;
    end else if (do_write && in_command) begin
      case (word)
        WordExpAddrLo: exp_addr_q[31:0] <= merged;
        WordExpAddrHi: exp_addr_q[AxiAddrW-1:32] <= merged[AxiAddrW-33:0];
        WordImpAddrLo: imp_addr_q[31:0] <= merged;
        WordImpAddrHi: imp_addr_q[AxiAddrW-1:32] <= merged[AxiAddrW-33:0];
        default: ;
      endcase
    end
  end

  // Command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q.cap_start    <= 1'b0;
      cmd_q.slot_release <= 1'b0;
      cmd_q.exp_start    <= 1'b0;
      cmd_q.imp_start    <= import_accept;
      if (trigger && in_command && (word == WordCapStart)) begin
        cmd_q.cap_start <= 1'b1;
        cmd_q.cap_chain <= wdata_q[ChainIdxW-1:0];
      end
      if (trigger && in_command && (word == WordSlotRelease)) begin
        cmd_q.slot_release     <= 1'b1;
        cmd_q.slot_release_idx <= wdata_q[CapSlotW-1:0];
      end
      if (trigger && in_command && (word == WordExpStart)) begin
        cmd_q.exp_start <= 1'b1;
        cmd_q.exp_slot  <= wdata_q[CapSlotW-1:0];
        cmd_q.exp_ref   <= wdata_q[4];
        cmd_q.exp_fb    <= wdata_q[5];
        cmd_q.exp_addr  <= exp_addr_q;
      end
      if (import_accept) begin
        cmd_q.imp_target <= import_target;
        cmd_q.imp_chain  <= import_chain;
        cmd_q.imp_bank   <= import_bank;
        cmd_q.imp_addr   <= imp_addr_q;
      end
    end
  end

  // Capture starts of the scheduler and of software share the observation path
  always_comb begin
    cmd = cmd_q;
    cmd.cap_start = sched_cap_start;
    cmd.cap_chain = sched_cap_chain;
  end

  // PA fault clear pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_clear_q <= '0;
    end else begin
      pa_clear_q <= '0;
      if (trigger && in_global && (word == WordPaClear)) begin
        for (int unsigned ch = 0; ch < NumChains; ch++) pa_clear_q[ch] <= wdata_q[ch];
      end
    end
  end

  assign pa_clear = pa_clear_q;

  // Outcome of the last capture
  assign cap_outcome = cmd_status.cap_done || cmd_status.cap_fail || cmd_status.cap_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_done_q      <= 1'b0;
      cap_fail_q      <= 1'b0;
      cap_discard_q   <= 1'b0;
      cap_flat_q      <= 1'b0;
      cap_slot_q      <= '0;
      cap_sat_q       <= '0;
      cap_drop_q      <= '0;
      cap_ref_power_q <= '0;
      cap_fb_power_q  <= '0;
    end else if (cap_outcome) begin
      cap_done_q      <= cmd_status.cap_done;
      cap_fail_q      <= cmd_status.cap_fail;
      cap_discard_q   <= cmd_status.cap_discard;
      cap_flat_q      <= cmd_status.cap_flat;
      cap_slot_q      <= cmd_status.cap_slot;
      cap_sat_q       <= cmd_status.cap_sat_count;
      cap_drop_q      <= cmd_status.cap_drop_count;
      cap_ref_power_q <= cmd_status.cap_ref_power;
      cap_fb_power_q  <= cmd_status.cap_fb_power;
    end
  end

  mtp_cfg_commit #(
      .NumChains(NumChains)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .snapshot      (snapshot),
      .cfg           (cfg),
      .strobe        (strobe),
      .marker        (marker),
      .pending       (commit_pending),
      .busy          (commit_busy),
      .strobe_count  (strobe_count),
      .stamp         (commit_stamp),
      .lut_owned     (lut_owned),
      .lut_owned_bank(lut_owned_bank),
      .lut_writeback (lut_writeback),
      .bank_use      (bank_use),
      .tx_change     (tx_change_all),
      .pending_adapt (pending_adapt),
      .pending_wide  (pending_wide),
      .flight        (flight),
      .wide_before   (wide_before)
  );

  // Manager ports widened to every chain of the struct
  always_comb begin
    lut_owned      = '0;
    lut_owned_bank = '0;
    lut_writeback  = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      lut_owned[ch]      = lut_bank_own[ch];
      lut_owned_bank[ch] = lut_bank_sel[ch];
      lut_writeback[ch]  = lut_bank_writeback[ch];
      frozen[ch]         = coef_status[ch].frozen;
      hold[ch]           = coef_status[ch].hold;
      pa_fault[ch]       = pa_status[ch][0];
    end
  end

  assign tx_change = tx_change_all[NumChains-1:0];

  mtp_cfg_adapt #(
      .NumChains(NumChains)
  ) u_adapt (
      .clk               (clk),
      .rst_n             (rst_n),
      .chain_select      (aligned && (addr_q[15:10] == RegionChain) && chain_mapped(block_chain)),
      .shared_select     (aligned && (region == RegionShadow)),
      .word              (word),
      .chain             (block_chain),
      .write             (do_write),
      .trigger           (trigger),
      .merged            (merged),
      .hit               (adapt_hit),
      .read_only         (adapt_read_only),
      .read_value        (adapt_read),
      .coef_status       (coef_status),
      .job_busy          (job_busy),
      .job_chain         (job_chain),
      .job_step          (job_step),
      .job_end_valid     (job_end_valid),
      .job_end           (job_end),
      .coef_rd_chain     (coef_rd_chain),
      .coef_rd_set       (coef_rd_set),
      .coef_rd_index     (coef_rd_index),
      .coef_rd_data      (coef_rd_data),
      .align_result_valid(align_result_valid),
      .align_result      (align_result),
      .nmse_done         (nmse_done),
      .nmse_result       (nmse_result),
      .queued            (sched_queued),
      .cycles            (sched_cycles),
      .job_request       (job_request_raw),
      .job_request_chain (job_request_chain),
      .unfreeze          (unfreeze),
      .job_done          (job_done),
      .job_reject        (job_reject),
      .freeze_set        (freeze_set)
  );

  assign job_request = job_request_raw && !job_refused;

  // The scheduler decides a clock ahead, so it must see a CAP_START write from its setup
  // cycle on. Otherwise its start could fall in the access cycle and the software start
  // in the next clock would find the observation path busy.
  assign cap_start_write = psel && pwrite && (paddr == CapStartAddr);

  mtp_cfg_sched #(
      .NumChains(NumChains)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .eff_len          (eff_len),
      .job_request      (job_request),
      .job_request_chain(job_request_chain),
      .sw_cap_write     (cap_start_write),
      .sw_cap_start     (cmd_q.cap_start),
      .sw_cap_chain     (cmd_q.cap_chain),
      .frozen           (frozen),
      .hold             (hold),
      .pa_fault         (pa_fault),
      .tx_change        (tx_change),
      .cap_start        (sched_cap_start),
      .cap_chain        (sched_cap_chain),
      .cap_busy         (cmd_status.cap_busy),
      .cap_done         (cmd_status.cap_done),
      .cap_fail         (cmd_status.cap_fail),
      .cap_discard      (cmd_status.cap_discard),
      .cap_slot         (cmd_status.cap_slot),
      .slot_free        (cmd_status.slot_free),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job              (job),
      .job_abort        (job_abort),
      .job_end_valid    (job_end_valid),
      .job_end_chain    (job_end_chain),
      .adapt_enable     (adapt_enable),
      .in_flight        (sched_flight),
      .queued           (sched_queued),
      .cycles           (sched_cycles)
  );

  mtp_cfg_events #(
      .NumChains(NumChains)
  ) u_events (
      .clk             (clk),
      .rst_n           (rst_n),
      .events          (events),
      .partner         (partner),
      .partner_before  (partner_before),
      .flight          (flight),
      .cap_done        (cmd_status.cap_done),
      .cap_fail        (cmd_status.cap_fail),
      .exp_done        (cmd_status.exp_done),
      .exp_error       (cmd_status.exp_error),
      .imp_done        (cmd_status.imp_done),
      .imp_error       (cmd_status.imp_error),
      .pa_fault_set    (pa_fault_set),
      .job_done        (job_done),
      .job_reject      (job_reject),
      .freeze_set      (freeze_set),
      .clear           (trigger && in_event),
      .clear_chain     (event_chain),
      .clear_index     (event_index),
      .irq_status_write(do_write && in_global && (word == WordIrqStatus)),
      .irq_enable_write(do_write && in_global && (word == WordIrqEnable)),
      .irq_wdata       (wdata_q),
      .irq_strb        (strb_q),
      .read_chain      (event_chain),
      .read_index      (event_index),
      .read_count      (event_count),
      .irq_raw         (irq_raw),
      .irq_enable      (irq_enable),
      .irq             (irq)
  );

`ifndef SYNTHESIS
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> sel_q);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    access |-> ((paddr == addr_q) && (pwrite == write_q) &&
                           (!pwrite || ((pwdata == wdata_q) && (pstrb == strb_q)))));

  // Every access is allowed, so pprot is only checked for stability
  a_prot_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $stable(pprot));

  a_start_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmd.cap_start || cmd.slot_release || cmd.exp_start || cmd.imp_start) |=>
      !(cmd.cap_start || cmd.slot_release || cmd.exp_start || cmd.imp_start));

  a_import_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.imp_start |-> imp_busy);

  // The commit check never lets an owned chain adopt an invalid bank, and the manager only
  // writes the bank it does not drive, so a chain that reads its owned bank finds it valid
  for (genvar ch = 0; ch < NumChains; ch++) begin : g_owned_check
    a_owned_bank_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      lut_bank_own[ch] && cfg.chain[ch].enable && !cfg.chain[ch].dpd.bypass |->
        lut_valid[ch][lut_bank_sel[ch]]);
  end

  // A mode change never meets a chain of its pair that transmits or adapts
  for (genvar ch = 0; ch < PairChains; ch++) begin : g_mode_check
    a_mode_change_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      mode_clear[ch] |-> (mode_causes[ch] == '0));

    a_partner_not_adapting :
    assert property (@(posedge clk) disable iff (!rst_n)
      partner[ch] |-> !adapt_enable[ch] && !lut_bank_own[ch]);
  end

  a_no_start_in_cap_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    trigger && in_command && (word == WordCapStart) |-> !cmd.cap_start);
`endif

endmodule
