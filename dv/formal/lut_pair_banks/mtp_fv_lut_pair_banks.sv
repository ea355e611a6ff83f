// Formal harness of the LUT banks of a wide pair: two linked predistorters and the pair wiring
module mtp_fv_lut_pair_banks
  import mtp_pkg::*;
  import mtp_dpd_pkg::*;
#(
    // Clocks from a marker of the register file to the predistorter input
    parameter int unsigned MarkerLead = 4
) (
    input logic                 clk,
    input logic                 take,
    input mtp_cfg_t             snapshot,
    input logic           [1:0] lut_owned,
    input logic           [1:0] lut_owned_bank,
    input logic           [1:0] lut_writeback,
    input logic           [1:0] lut_wr_valid,
    input mtp_lut_wr_t          lut_wr,
    input mtp_tx_sample_t [1:0] composite_in
);

  localparam int unsigned NumChains = 2;
  localparam int unsigned ReadStage = MagLatency + 1 + BranchBankLead;
  localparam int unsigned ActDepth = MagLatency + 1 + BranchDepth + 5;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Committed configuration. A commit changes it only when no marker is in flight, and
  // its marker reaches the predistorters MarkerLead clocks later. A write-back copies the
  // owned select into the lut_bank field in the next clock. The halves see the slices
  // through the register file's own view of a wide pair.
  localparam int unsigned FlightClocks = MarkerLead + LatHb + LatDpd + 2;
  localparam int unsigned FlightW = $clog2(FlightClocks + 1);

  mtp_cfg_t cfg_raw_q = '0;
  mtp_cfg_t cfg;
  logic [FlightW-1:0] flight_q = '0;
  logic [MarkerLead:1] marker_q = '0;
  logic commit_taken;

  assign commit_taken = take && flight_q == '0;
  assign cfg = mtp_cfg_reg_pkg::follow_lead(cfg_raw_q, NumChains);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_raw_q <= '0;
      flight_q <= '0;
      marker_q <= '0;
    end else begin
      marker_q <= {marker_q[MarkerLead-1:1], commit_taken};
      if (commit_taken) begin
        cfg_raw_q <= snapshot;
        flight_q <= FlightW'(FlightClocks);
      end else if (flight_q != '0) begin
        flight_q <= flight_q - 1'b1;
      end
      for (int c = 0; c < 2; c++) begin
        if (lut_writeback[c]) begin
          cfg_raw_q.chain[c].dpd.lut_bank <= lut_owned_bank[c];
        end
      end
    end
  end

  // Commit and manager rules
  // PAIR_CTRL sets both wide bits of a pair, and a mode change needs both chains disabled
  // before and after and nothing owned. The manager never holds the partner of a wide
  // pair, takes a chain only while it is enabled and adapts, and writes a select back
  // only while it holds it.
  logic wide;
  logic [1:0] mode_change;
  logic [1:0] owned_q = '0;

  always_ff @(posedge clk) begin
    owned_q <= rst_n ? lut_owned : '0;
  end

  assign wide = cfg_raw_q.chain[0].wide;

  for (genvar c = 0; c < 2; c++) begin : g_mode
    assign mode_change[c] = snapshot.chain[c].wide != cfg_raw_q.chain[c].wide;
  end

  always_comb begin
    if (rst_n) begin
      assume (snapshot.chain[0].wide == snapshot.chain[1].wide);
      assume (!take || mode_change == '0 || (!cfg.chain[0].enable && !cfg.chain[1].enable &&
          !snapshot.chain[0].enable && !(snapshot.chain[1].enable && !snapshot.chain[0].wide) &&
          lut_owned == '0));
      assume (!wide || !lut_owned[1]);
      for (int c = 0; c < 2; c++) begin
        assume (!lut_owned[c] || owned_q[c] || (cfg.chain[c].enable && cfg.chain[c].adapt.enable));
        assume (!lut_writeback[c] || lut_owned[c]);
      end
    end
  end

  // Top-level pair wiring
  // Every LUT write of a wide chain enters both halves in the same clock, and the partner
  // takes the lead's owned select, as the top level connects them. The register file
  // refuses table imports to a wide partner and the manager never adapts one, so the
  // partner's own write port stays idle.
  logic [1:0] chain_valid;
  logic [1:0] chain_ready;
  logic [1:0] chain_own;
  logic [1:0] chain_sel;

  always_comb begin
    if (wide) begin
      chain_valid[0] = lut_wr_valid[0] && chain_ready[1];
      chain_valid[1] = lut_wr_valid[0] && chain_ready[0];
      chain_own[1] = lut_owned[0];
      chain_sel[1] = lut_owned_bank[0];
    end else begin
      chain_valid = lut_wr_valid;
      chain_own[1] = lut_owned[1];
      chain_sel[1] = lut_owned_bank[1];
    end
    chain_own[0] = lut_owned[0];
    chain_sel[0] = lut_owned_bank[0];
  end

  always_comb begin
    if (rst_n) begin
      assume (!wide || !lut_wr_valid[1]);
    end
  end

  // Predistorters, links crossed
  mtp_dpd_link_t [1:0] link_out;

  for (genvar c = 0; c < 2; c++) begin : g_chain
    mtp_tx_sample_t composite;

    always_comb begin
      composite = composite_in[c];
      composite.marker = marker_q[MarkerLead];
    end

    mtp_dpd #(
        .Partner(c == 1)
    ) u_dpd (
        .clk          (clk),
        .rst_n        (rst_n),
        .out_of_reset (rst_n),
        .composite    (composite),
        .chain_cfg    (cfg.chain[c]),
        .pair         (),
        .ref_pair     (),
        .lut_wr_valid (chain_valid[c]),
        .lut_wr_ready (chain_ready[c]),
        .lut_wr       (lut_wr),
        .lut_bank_own (chain_own[c]),
        .lut_bank_sel (chain_sel[c]),
        .link_out     (link_out[c]),
        .link_in      (link_out[1-c]),
        .hb_sat_event (),
        .dpd_sat_event()
    );
  end

  // Properties
  // Both halves take the mode with the same marker, so at every stage they agree on it,
  // and a wide stage carries the same bank in both halves.
  for (genvar p = 0; p < ActDepth; p++) begin : g_stage_check
    logic wide_stage;

    assign wide_stage = g_chain[0].u_dpd.stage_wide[p];

    always_comb begin
      if (rst_n) begin
        pair_same_mode : assert (g_chain[1].u_dpd.stage_wide[p] == wide_stage);
        pair_same_bank : assert (!wide_stage ||
            g_chain[1].u_dpd.stage_cfg[p].lut_bank == g_chain[0].u_dpd.stage_cfg[p].lut_bank);
      end
    end
  end

  // A write that lands in either half misses the bank of every pair in both halves from
  // entry up to the read stage
  for (genvar c = 0; c < 2; c++) begin : g_write_check
    for (genvar p = 0; p <= ReadStage; p++) begin : g_stage
      always_comb begin
        if (rst_n) begin
          pair_write_unused : assert (!(g_chain[c].u_dpd.wr_valid_q && g_chain[0].u_dpd.stage_wide[p]) ||
              (g_chain[c].u_dpd.wr_bank_q != g_chain[0].u_dpd.stage_cfg[p].lut_bank &&
               g_chain[c].u_dpd.wr_bank_q != g_chain[1].u_dpd.stage_cfg[p].lut_bank));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      pair_write_both : assert (!(wide && (chain_valid[0] && chain_ready[0])) ||
          (chain_valid[1] && chain_ready[1]));
      pair_write_cover : cover (g_chain[0].u_dpd.wr_valid_q && g_chain[1].u_dpd.wr_valid_q &&
          g_chain[0].u_dpd.stage_wide[ReadStage]);
    end
  end

endmodule
