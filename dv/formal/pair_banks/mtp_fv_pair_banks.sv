// Formal harness of the bank checks of a wide pair in the register file at two chains
module mtp_fv_pair_banks
  import mtp_pkg::*;
  import mtp_cfg_reg_pkg::*;
(
    input logic                               clk,
    input logic                               take,
    input mtp_cfg_t                           snapshot,
    input logic                               import_write,
    input mtp_import_target_e                 import_target,
    input logic               [ChainIdxW-1:0] import_chain,
    input logic                               import_bank,
    input logic                               refused_clear,
    input logic                               imp_done,
    input logic                               imp_error,
    input logic               [          1:0] lut_owned,
    input logic               [          1:0] lut_owned_bank,
    input logic               [          1:0] lut_writeback
);

  localparam int unsigned NumChains = 2;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Register file
  mtp_cfg_t                           cfg;
  logic                               pending;
  mtp_bank_use_t                      bank_use;
  logic          [MaxChains-1:0]      pending_adapt;
  logic          [MaxChains-1:0]      pending_wide;
  logic          [MaxChains-1:0]      mode_clear;
  logic          [MaxChains-1:0]      owned_all;
  logic          [MaxChains-1:0]      owned_bank_all;
  logic          [MaxChains-1:0]      writeback_all;
  logic                               import_accept;
  logic                               imp_busy;
  logic          [MaxChains-1:0][1:0] pulse_valid;
  logic          [MaxChains-1:0][1:0] lut_valid;
  logic          [MaxChains-1:0][1:0] pulse_importing;
  logic          [MaxChains-1:0][1:0] lut_importing;
  logic          [MaxChains-1:0]      table_importing;

  always_comb begin
    owned_all = '0;
    owned_bank_all = '0;
    writeback_all = '0;
    owned_all[1:0] = lut_owned;
    owned_bank_all[1:0] = lut_owned_bank;
    writeback_all[1:0] = lut_writeback;
  end

  mtp_cfg_commit #(
      .NumChains(NumChains)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .snapshot      (snapshot),
      .lut_owned     (owned_all),
      .lut_owned_bank(owned_bank_all),
      .lut_writeback (writeback_all),
      .cfg           (cfg),
      .strobe        (),
      .marker        (),
      .pending       (pending),
      .busy          (),
      .strobe_count  (),
      .stamp         (),
      .bank_use      (bank_use),
      .tx_change     (),
      .pending_adapt (pending_adapt),
      .pending_wide  (pending_wide),
      .flight        (),
      .wide_before   ()
  );

  mtp_cfg_banks #(
      .NumChains(NumChains)
  ) u_banks (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .bank_use       (bank_use),
      .pending_adapt  (pending_adapt),
      .pending        (pending),
      .pending_wide   (pending_wide),
      .mode_clear     (mode_clear),
      .import_write   (import_write),
      .import_target  (import_target),
      .import_chain   (import_chain),
      .import_bank    (import_bank),
      .refused_clear  (refused_clear),
      .import_result  (),
      .import_accept  (import_accept),
      .imp_done       (imp_done),
      .imp_error      (imp_error),
      .lut_bank_own   (lut_owned),
      .job_busy       (1'b0),
      .job_chain      ('0),
      .lut_write_begin('0),
      .lut_write_end  ('0),
      .imp_busy       (imp_busy),
      .imp_reason     (),
      .imp_refused    (),
      .pulse_valid    (pulse_valid),
      .lut_valid      (lut_valid),
      .pulse_importing(pulse_importing),
      .lut_importing  (lut_importing),
      .table_importing(table_importing)
  );

  // Slices as the specification assigns them
  // The harness builds its own view of the pair from the raw structs, so that the
  // properties do not lean on the register file's own copy of the lead's slice.
  function automatic mtp_chain_cfg_t slice(mtp_cfg_t raw, int unsigned ch);
    return (ch == 1 && raw.chain[0].wide) ? raw.chain[0] : raw.chain[ch];
  endfunction

  function automatic logic reads_pulse(mtp_chain_cfg_t chain);
    return chain.enable && chain.cfr.stages != '0;
  endfunction

  function automatic logic reads_lut(mtp_chain_cfg_t chain);
    return chain.enable && !chain.dpd.bypass;
  endfunction

  logic wide;
  logic pair_adapting;
  logic [1:0] mode_change;
  logic [1:0] mode_busy;

  assign wide = u_commit.cfg_q.chain[0].wide;
  assign pair_adapting = wide || (pending && u_commit.pending_cfg_q.chain[0].wide);

  // Commit rules
  // PAIR_CTRL sets both wide bits of a pair. A mode change needs both chains disabled
  // before and after, and no job, owned select or import on either of them.
  for (genvar c = 0; c < 2; c++) begin : g_mode
    assign mode_change[c] = snapshot.chain[c].wide != u_commit.cfg_q.chain[c].wide;
    assign mode_busy[c] = slice(u_commit.cfg_q, c).enable || slice(snapshot, c).enable ||
        lut_owned[c] || (imp_busy && u_banks.imp_chain_q == ChainIdxW'(c));
  end

  always_comb begin
    mode_clear = '0;
    mode_clear[1:0] = take ? mode_change : '0;
  end

  always_comb begin
    if (rst_n) begin
      assume (!take || !pending);
      assume (!take || !import_write);
      assume (snapshot.chain[0].wide == snapshot.chain[1].wide);
      assume (!take || mode_change == '0 || mode_busy == '0);
      assume (!take || !(snapshot.chain[0].wide && snapshot.chain[0].adapt.enable));
      for (int c = 0; c < 2; c++) begin
        assume (!take || !reads_pulse(slice(snapshot, c)) ||
            pulse_valid[c][slice(snapshot, c).cfr.pulse_bank]);
        assume (!take || !pulse_importing[c][slice(snapshot, c).cfr.pulse_bank]);
        assume (!take || !(reads_lut(slice(snapshot, c)) || (slice(snapshot, c).adapt.enable &&
            !slice(u_commit.cfg_q, c).adapt.enable)) ||
            lut_valid[c][slice(snapshot, c).dpd.lut_bank]);
        assume (!take || !lut_importing[c][slice(snapshot, c).dpd.lut_bank]);
        assume (!take || !(table_importing[c] && slice(snapshot, c).adapt.enable));
      end
    end
  end

  // Manager rules
  // The manager takes a chain only while it adapts with no table import of its own, never
  // takes the partner of a pair that is or becomes wide, and writes a select back only
  // while it holds it.
  logic [1:0] owned_q = '0;

  always_ff @(posedge clk) begin
    owned_q <= rst_n ? lut_owned : '0;
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < 2; c++) begin
        assume (!lut_owned[c] || owned_q[c] || (slice(u_commit.cfg_q, c).adapt.enable &&
            !table_importing[c]));
        assume (!lut_writeback[c] || lut_owned[c]);
      end
      assume (!lut_owned[1] || owned_q[1] || !pair_adapting);
    end
  end

  // Live bank selects of each half
  // The partner of a wide pair plays the lead's banks, and its owned select is the
  // lead's, as the top level connects them.
  logic [1:0] pulse_sel;
  logic [1:0] lut_sel;
  logic [1:0] own;
  logic [1:0] own_bank;
  logic [1:0][1:0] pulse_used;
  logic [1:0][1:0] lut_used;

  always_comb begin
    own = lut_owned;
    own_bank = lut_owned_bank;
    if (wide) begin
      own[1] = lut_owned[0];
      own_bank[1] = lut_owned_bank[0];
    end
    for (int c = 0; c < 2; c++) begin
      pulse_sel[c] = slice(u_commit.cfg_q, c).cfr.pulse_bank;
      lut_sel[c] = own[c] ? own_bank[c] : slice(u_commit.cfg_q, c).dpd.lut_bank;
      for (int b = 0; b < 2; b++) begin
        pulse_used[c][b] = pulse_sel[c] == 1'(b) ||
            (pending && slice(u_commit.pending_cfg_q, c).cfr.pulse_bank == 1'(b));
        lut_used[c][b] = slice(u_commit.cfg_q, c).dpd.lut_bank == 1'(b) ||
            (own[c] && own_bank[c] == 1'(b)) ||
            (pending && slice(u_commit.pending_cfg_q, c).dpd.lut_bank == 1'(b));
      end
    end
  end

  // Import in flight
  logic pulse_import;
  logic lut_import;
  logic table_import;
  logic [ChainIdxW-1:0] imp_chain;
  logic imp_bank;

  assign pulse_import = imp_busy && u_banks.imp_target_q == ImportPulse;
  assign lut_import = imp_busy && u_banks.imp_target_q == ImportLut;
  assign table_import = imp_busy && u_banks.imp_target_q != ImportPulse;
  assign imp_chain = u_banks.imp_chain_q;
  assign imp_bank = u_banks.imp_bank_q;

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      pair_same_banks :
      assert (!wide || (cfg.chain[1].wide && cfg.chain[1].cfr.pulse_bank == pulse_sel[0] &&
          cfg.chain[0].cfr.pulse_bank == pulse_sel[0] &&
          cfg.chain[1].dpd.lut_bank == cfg.chain[0].dpd.lut_bank));
      pair_same_select : assert (!wide || (pulse_sel[1] == pulse_sel[0] && lut_sel[1] == lut_sel[0]));
      pair_same_slice : assert (!wide || cfg.chain[1] == cfg.chain[0]);
      partner_not_owned : assert (!pair_adapting || !lut_owned[1]);
      import_chain_mapped : assert (!imp_busy || 32'(imp_chain) < NumChains);
      pulse_import_unused : assert (!pulse_import || !pulse_used[imp_chain[0]][imp_bank]);
      pulse_import_invalid : assert (!pulse_import || !pulse_valid[imp_chain[0]][imp_bank]);
      lut_import_unused : assert (!lut_import || !lut_used[imp_chain[0]][imp_bank]);
      lut_import_invalid : assert (!lut_import || !lut_valid[imp_chain[0]][imp_bank]);
      table_import_not_partner : assert (!table_import || !(imp_chain[0] && pair_adapting));
      lut_import_both_halves :
      assert (!(lut_import && imp_chain == '0 && wide) ||
          (u_banks.imp_mirror_q && !lut_valid[1][imp_bank] && !lut_used[1][imp_bank]));
      wide_pulse_cover : cover (pulse_import && wide && imp_chain == 1);
      wide_lut_cover : cover (lut_import && wide && u_banks.imp_mirror_q);
    end
  end

endmodule
