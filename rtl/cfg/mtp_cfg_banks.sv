// Bank validity and import checks of the configuration unit. An accepted import
// makes its bank invalid until the DMA unit reports the import done, and the
// coefficient manager marks the bank it updates the same way. Imports are refused
// while another one runs, into a selected bank, and for LUT entries and coefficients
// while the chain adapts or is the partner of a wide pair. The partner's LUT banks
// follow the lead's while the pair is wide, because every LUT write reaches both.
module mtp_cfg_banks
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

    // Only the enables and the bank selects are checked, and the draining bits of the
    // bank use are for the DMA unit
    /* verilator lint_off UNUSEDSIGNAL */
    input mtp_cfg_t                      cfg,
    input mtp_bank_use_t                 bank_use,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [MaxChains-1:0] pending_adapt,
    input logic                          pending,
    input logic          [MaxChains-1:0] pending_wide,

    // Accepted change of a pair's wide bit, both chains of the pair
    input logic [MaxChains-1:0] mode_clear,

    // IMP_START write in its access cycle, and the IMP_STATUS.REFUSED clear
    input  logic                               import_write,
    input  mtp_import_target_e                 import_target,
    input  logic               [ChainIdxW-1:0] import_chain,
    input  logic                               import_bank,
    input  logic                               refused_clear,
    output import_result_e                     import_result,
    output logic                               import_accept,
    input  logic                               imp_done,
    input  logic                               imp_error,

    // Coefficient manager
    input logic [NumChains-1:0]      lut_bank_own,
    input logic                      job_busy,
    input logic [ChainIdxW-1:0]      job_chain,
    input logic [NumChains-1:0][1:0] lut_write_begin,
    input logic [NumChains-1:0][1:0] lut_write_end,

    output logic                                imp_busy,
    output import_result_e                      imp_reason,
    output logic                                imp_refused,
    output logic           [MaxChains-1:0][1:0] pulse_valid,
    output logic           [MaxChains-1:0][1:0] lut_valid,

    // Import in flight, for the commit check
    output logic [MaxChains-1:0][1:0] pulse_importing,
    output logic [MaxChains-1:0][1:0] lut_importing,
    output logic [MaxChains-1:0]      table_importing
);

  localparam int unsigned PairChains = 2 * pair_count(NumChains);

  typedef logic [MaxChains-1:0][1:0] bank_bits_t;

  bank_bits_t pulse_valid_q;
  bank_bits_t lut_valid_q;
  logic imp_busy_q;
  mtp_import_target_e imp_target_q;
  logic [ChainIdxW-1:0] imp_chain_q;
  logic imp_bank_q;
  logic imp_mirror_q;
  import_result_e imp_reason_q;
  logic imp_refused_q;
  logic [MaxChains-1:0] adapting;
  logic [MaxChains-1:0] partner;
  logic [MaxChains-1:0] wide_partner;
  logic [MaxChains-1:0] wide_pair;
  logic [MaxChains-1:0] mode_pending;
  logic [NumChains-1:0][1:0] write_begin;
  logic [NumChains-1:0][1:0] write_end;
  logic [MaxChains-1:0] own_all;
  logic [MaxChains-1:0][1:0] begin_all;
  logic [MaxChains-1:0][1:0] end_all;
  logic import_mirror;
  logic [ChainIdxW-1:0] import_other;

  function automatic logic chain_mapped(logic [ChainIdxW-1:0] chain);
    return 32'(chain) < NumChains;
  endfunction

  // Wide pairs. The partner of a pair wide in cfg stands for the lead in every check, and
  // one wide in cfg or the pending struct takes no LUT or coefficient import.
  always_comb begin
    partner = '0;
    wide_partner = '0;
    wide_pair = '0;
    mode_pending = '0;
    for (int ch = 0; ch < int'(PairChains); ch++) begin
      partner[ch] = ((ch % 2) == 1) && cfg.chain[ch].wide;
      wide_pair[ch] = cfg.chain[ch].wide || pending_wide[ch];
      wide_partner[ch] = ((ch % 2) == 1) && wide_pair[ch];
      mode_pending[ch] = pending && (pending_wide[ch] != cfg.chain[ch].wide);
    end
  end

  // A chain adapts while enabled in cfg or the pending struct, owned or in a job
  always_comb begin
    own_all = '0;
    begin_all = '0;
    end_all = '0;
    own_all[NumChains-1:0] = lut_bank_own;
    begin_all[NumChains-1:0] = lut_write_begin;
    end_all[NumChains-1:0] = lut_write_end;
  end

  always_comb begin
    adapting = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      logic [ChainIdxW-1:0] owner;
      owner = ChainIdxW'(partner[ch] ? ch - 1 : ch);
      adapting[ch] = cfg.chain[ch].adapt.enable || pending_adapt[ch] || own_all[owner] ||
          (job_busy && (job_chain == owner));
    end
  end

  // Manager updates, the lead's reaching its partner
  always_comb begin
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      logic [ChainIdxW-1:0] owner;
      owner = ChainIdxW'(partner[ch] ? ch - 1 : ch);
      write_begin[ch] = begin_all[owner];
      write_end[ch] = end_all[owner];
    end
  end

  assign import_other = {import_chain[ChainIdxW-1:1], !import_chain[0]};

  // A LUT import to the lead of a pair wide in cfg also writes the partner
  assign import_mirror = (import_target == ImportLut) && !import_chain[0] &&
      (int'(import_chain) + 1 < int'(PairChains)) && cfg.chain[import_chain].wide;

  // Import check
  always_comb begin
    import_result = ImportAccepted;
    if (!(import_target inside {ImportPulse, ImportLut, ImportCoef}) || !chain_mapped(
            import_chain
        )) begin
      import_result = ImportBadTarget;
    end else if (imp_busy_q) begin
      import_result = ImportInFlight;
    end else if ((import_target != ImportPulse) &&
                 (wide_partner[import_chain] || mode_pending[import_chain])) begin
      import_result = ImportWide;
    end else if (((import_target == ImportPulse) &&
                  bank_use.pulse_selected[import_chain][import_bank]) ||
                 ((import_target == ImportLut) &&
                  bank_use.lut_selected[import_chain][import_bank]) ||
                 ((import_target != ImportPulse) && adapting[import_chain])) begin
      import_result = ImportSelected;
    end
  end

  assign import_accept = import_write && (import_result == ImportAccepted);

  // Import tracking and bank validity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_valid_q <= '0;
      lut_valid_q   <= '0;
      imp_busy_q    <= 1'b0;
      imp_target_q  <= ImportPulse;
      imp_chain_q   <= '0;
      imp_bank_q    <= 1'b0;
      imp_mirror_q  <= 1'b0;
      imp_reason_q  <= ImportAccepted;
      imp_refused_q <= 1'b0;
    end else begin
      if (import_write) imp_reason_q <= import_result;

      if (import_write && (import_result != ImportAccepted)) begin
        imp_refused_q <= 1'b1;
      end else if (refused_clear) begin
        imp_refused_q <= 1'b0;
      end

      if (import_accept) begin
        imp_busy_q   <= 1'b1;
        imp_target_q <= import_target;
        imp_chain_q  <= import_chain;
        imp_bank_q   <= import_bank;
        imp_mirror_q <= import_mirror;
        if (import_target == ImportPulse) pulse_valid_q[import_chain][import_bank] <= 1'b0;
        if (import_target == ImportLut) lut_valid_q[import_chain][import_bank] <= 1'b0;
        if (import_mirror) lut_valid_q[import_chain+1'b1][import_bank] <= 1'b0;

        // A wide pulse bank that reads valid in both halves starts over in both, so it
        // reads valid again only once both halves have been imported
        if ((import_target == ImportPulse) && wide_pair[import_chain] &&
            pulse_valid_q[import_other][import_bank] &&
            pulse_valid_q[import_chain][import_bank]) begin
          pulse_valid_q[import_other][import_bank] <= 1'b0;
        end
      end else if (imp_busy_q && (imp_done || imp_error)) begin
        imp_busy_q <= 1'b0;
        if (imp_done && !imp_error) begin
          if (imp_target_q == ImportPulse) pulse_valid_q[imp_chain_q][imp_bank_q] <= 1'b1;
          if (imp_target_q == ImportLut) lut_valid_q[imp_chain_q][imp_bank_q] <= 1'b1;
          if (imp_mirror_q) lut_valid_q[imp_chain_q+1'b1][imp_bank_q] <= 1'b1;
        end
      end

      // Updates of the coefficient manager, never into a bank being imported
      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (write_begin[ch][b]) lut_valid_q[ch][b] <= 1'b0;
          else if (write_end[ch][b]) lut_valid_q[ch][b] <= 1'b1;
        end
      end

      // A change of mode leaves nothing valid in either half, whichever way it goes
      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        if (mode_clear[ch]) begin
          pulse_valid_q[ch] <= '0;
          lut_valid_q[ch]   <= '0;
        end
      end
    end
  end

  assign imp_busy = imp_busy_q;
  assign imp_reason = imp_reason_q;
  assign imp_refused = imp_refused_q;
  assign pulse_valid = pulse_valid_q;
  assign lut_valid = lut_valid_q;

  // Bank and chain of the import in flight
  always_comb begin
    pulse_importing = '0;
    lut_importing   = '0;
    table_importing = '0;
    if (imp_busy_q) begin
      if (imp_target_q == ImportPulse) pulse_importing[imp_chain_q][imp_bank_q] = 1'b1;
      if (imp_target_q == ImportLut) lut_importing[imp_chain_q][imp_bank_q] = 1'b1;
      if (imp_target_q != ImportPulse) table_importing[imp_chain_q] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // A bank being imported is never read by the committed configuration
  for (genvar ch = 0; ch < NumChains; ch++) begin : g_bank_check
    a_pulse_not_in_use :
    assert property (@(posedge clk) disable iff (!rst_n)
      (imp_busy_q && (imp_target_q == ImportPulse) && (imp_chain_q == ch)) |->
        !(cfg.chain[ch].enable && (cfg.chain[ch].cfr.stages != '0) &&
          (cfg.chain[ch].cfr.pulse_bank == imp_bank_q)));

    a_lut_not_in_use :
    assert property (@(posedge clk) disable iff (!rst_n)
      (imp_busy_q && (imp_target_q == ImportLut) && (imp_chain_q == ch)) |->
        !(cfg.chain[ch].enable && !cfg.chain[ch].dpd.bypass &&
          (cfg.chain[ch].dpd.lut_bank == imp_bank_q)));

    // No chain starts adapting during a LUT or coefficient import of its own
    a_table_import_stays_unadapted :
    assert property (@(posedge clk) disable iff (!rst_n)
      (imp_busy_q && (imp_target_q != ImportPulse) && (imp_chain_q == ch)) |->
        !(cfg.chain[ch].adapt.enable || pending_adapt[ch] || lut_bank_own[ch]));

    // The manager never updates a bank that an import is writing
    a_update_not_imported :
    assert property (@(posedge clk) disable iff (!rst_n)
      (imp_busy_q && (imp_target_q == ImportLut) && (imp_chain_q == ch)) |->
        !lut_write_begin[ch][imp_bank_q]);
  end

  // A pulse import starts only into a bank that no configuration selects, and the bank
  // reads invalid until the import ends, so a commit that selects it meanwhile is refused
  a_pulse_import_unselected :
  assert property (@(posedge clk) disable iff (!rst_n)
    import_accept && (import_target == ImportPulse) |->
      !bank_use.pulse_selected[import_chain][import_bank]);

  a_pulse_import_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
    imp_busy_q && (imp_target_q == ImportPulse) |-> !pulse_valid_q[imp_chain_q][imp_bank_q]);

  // No configuration selects a bank under import while it is written, so the CFR stages
  // and the predistorter, which hold their selected bank busy, never hold the import
  a_pulse_import_stays_unselected :
  assert property (@(posedge clk) disable iff (!rst_n)
    imp_busy_q && (imp_target_q == ImportPulse) |->
      !bank_use.pulse_selected[imp_chain_q][imp_bank_q]);

  a_lut_import_stays_unselected :
  assert property (@(posedge clk) disable iff (!rst_n)
    imp_busy_q && (imp_target_q == ImportLut) |-> !bank_use.lut_selected[imp_chain_q][imp_bank_q]);

  a_coef_import_not_adapting :
  assert property (@(posedge clk) disable iff (!rst_n)
    import_accept && (import_target != ImportPulse) |-> !adapting[import_chain]);

  // The partner of a wide pair takes LUT entries only through its lead
  a_no_partner_table_import :
  assert property (@(posedge clk) disable iff (!rst_n)
    import_accept && (import_target != ImportPulse) |-> !wide_partner[import_chain]);

  // A mode change is accepted only with no import of the pair in flight
  a_mode_change_without_import :
  assert property (@(posedge clk) disable iff (!rst_n) imp_busy_q |-> !mode_clear[imp_chain_q]);
`endif

endmodule
