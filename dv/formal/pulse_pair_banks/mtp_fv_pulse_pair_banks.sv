// Formal harness of the pulse banks of a wide pair: register file at two chains, two linked CFR stages
module mtp_fv_pulse_pair_banks
  import mtp_pkg::*;
  import mtp_cfg_reg_pkg::*;
(
    input logic                               clk,
    input mtp_iq_t            [          1:0] sample,
    input logic                               take,
    input mtp_cfg_t                           snapshot,
    input logic                               import_write,
    input mtp_import_target_e                 import_target,
    input logic               [ChainIdxW-1:0] import_chain,
    input logic                               import_bank,
    input logic                               refused_clear,
    input logic                               imp_done,
    input logic                               imp_error,
    input logic                               pulse_wr_valid,
    input mtp_pulse_wr_t                      pulse_wr,
    input logic               [          3:0] stage_delay
);

  localparam int unsigned NumChains = 2;
  localparam int unsigned Generators = CfrGenerators;
  localparam int unsigned QueueDepth = 2;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Register file
  mtp_cfg_t                           cfg;
  logic                               commit_marker;
  logic                               pending;
  mtp_bank_use_t                      bank_use;
  logic          [MaxChains-1:0]      pending_adapt;
  logic          [MaxChains-1:0]      pending_wide;
  logic          [MaxChains-1:0]      mode_clear;
  logic                               imp_busy;
  logic          [MaxChains-1:0][1:0] pulse_valid;
  logic          [MaxChains-1:0][1:0] pulse_importing;

  mtp_cfg_commit #(
      .NumChains(NumChains)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .snapshot      (snapshot),
      .lut_owned     ('0),
      .lut_owned_bank('0),
      .lut_writeback ('0),
      .cfg           (cfg),
      .strobe        (),
      .marker        (commit_marker),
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
      .import_accept  (),
      .imp_done       (imp_done),
      .imp_error      (imp_error),
      .lut_bank_own   ('0),
      .job_busy       (1'b0),
      .job_chain      ('0),
      .lut_write_begin('0),
      .lut_write_end  ('0),
      .imp_busy       (imp_busy),
      .imp_reason     (),
      .imp_refused    (),
      .pulse_valid    (pulse_valid),
      .lut_valid      (),
      .pulse_importing(pulse_importing),
      .lut_importing  (),
      .table_importing()
  );

  // Commit rules
  // The harness keeps its own view of the pair, so that the rules do not lean on the
  // register file's copy of the lead's slice.
  function automatic mtp_chain_cfg_t slice(mtp_cfg_t raw, int unsigned ch);
    return (ch == 1 && raw.chain[0].wide) ? raw.chain[0] : raw.chain[ch];
  endfunction

  function automatic logic reads_pulse(mtp_chain_cfg_t chain);
    return chain.enable && chain.cfr.stages != '0;
  endfunction

  logic [1:0] mode_change;
  logic [1:0] mode_busy;

  for (genvar c = 0; c < 2; c++) begin : g_mode
    assign mode_change[c] = snapshot.chain[c].wide != u_commit.cfg_q.chain[c].wide;
    assign mode_busy[c] = slice(u_commit.cfg_q, c).enable || slice(snapshot, c).enable ||
        (imp_busy && u_banks.imp_chain_q == ChainIdxW'(c));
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
      for (int c = 0; c < 2; c++) begin
        assume (!take || !reads_pulse(slice(snapshot, c)) ||
            pulse_valid[c][slice(snapshot, c).cfr.pulse_bank]);
        assume (!take || !pulse_importing[c][slice(snapshot, c).cfr.pulse_bank]);
      end
    end
  end

  // Stage marker
  // The marker travels down both halves in lockstep and reaches the stages after a
  // fixed delay of the transmit path, free here between 1 and 15 clocks.
  logic [3:0] since_marker_q = '0;
  logic       marker_travel_q = 1'b0;
  logic       stage_marker;
  logic [3:0] stage_delay_q = '0;

  always_ff @(posedge clk) begin
    stage_delay_q <= stage_delay;
  end

  always_comb begin
    assume (stage_delay != '0);
    if (rst_n) begin
      assume (stage_delay == stage_delay_q);
    end
  end

  assign stage_marker = marker_travel_q && since_marker_q == stage_delay;

  always_ff @(posedge clk) begin
    if (!rst_n || commit_marker) begin
      since_marker_q  <= 4'd1;
      marker_travel_q <= rst_n;
    end else if (marker_travel_q) begin
      since_marker_q  <= since_marker_q + 1'b1;
      marker_travel_q <= !stage_marker;
    end
  end

  // Import rows come only from the import in flight, into its own chain and bank
  always_comb begin
    if (rst_n) begin
      assume (!pulse_wr_valid || (imp_busy && u_banks.imp_target_q == ImportPulse &&
          pulse_wr.bank == u_banks.imp_bank_q));
    end
  end

  // Stages and pulse stores, links crossed
  mtp_cfr_pkg::mtp_cfr_stage_link_t [1:0] link_out;
  logic [1:0][1:0] written;
  logic [1:0] pulse_bank;
  logic [1:0] wide_q;

  for (genvar c = 0; c < 2; c++) begin : g_half
    mtp_tx_sample_t                 din;
    logic                           pulse_rd_valid;
    logic                           pulse_rd_bank;
    logic           [          4:0] pulse_rd_row;
    logic           [PulseRowW-1:0] pulse_rd_data;
    logic                           fill_valid;
    logic                           fill_bank;
    logic           [PulseRowW-1:0] fill_data;
    logic           [          1:0] pulse_bank_busy;
    logic                           wr_valid;

    assign din.marker = stage_marker;
    assign din.s = sample[c];
    assign wr_valid = pulse_wr_valid && u_banks.imp_chain_q == ChainIdxW'(c);

    mtp_cfr_stage #(
        .Index     (0),
        .Partner   (c == 1),
        .QueueDepth(QueueDepth)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .din            (din),
        .cfr_cfg        (cfg.chain[c].cfr),
        .wide           (cfg.chain[c].wide),
        .dout           (),
        .miss_event     (),
        .pulse_rd_valid (pulse_rd_valid),
        .pulse_rd_bank  (pulse_rd_bank),
        .pulse_rd_row   (pulse_rd_row),
        .pulse_rd_data  (pulse_rd_data),
        .fill_valid     (fill_valid),
        .fill_bank      (fill_bank),
        .fill_data      (fill_data),
        .pulse_bank_busy(pulse_bank_busy),
        .link_out       (link_out[c]),
        .link_in        (link_out[1-c])
    );

    mtp_cfr_pulse_store u_store (
        .clk       (clk),
        .rst_n     (rst_n),
        .rd_valid  (pulse_rd_valid),
        .rd_bank   (pulse_rd_bank),
        .rd_row    (pulse_rd_row),
        .rd_data   (pulse_rd_data),
        .fill_valid(fill_valid),
        .fill_bank (fill_bank),
        .fill_data (fill_data),
        .bank_busy (pulse_bank_busy),
        .wr_valid  (wr_valid),
        .wr_ready  (),
        .wr        (pulse_wr)
    );

    for (genvar b = 0; b < 2; b++) begin : g_written
      assign written[c][b] = u_store.ram_we[b];
    end

    assign pulse_bank[c] = u_stage.pulse_bank_q;
    assign wide_q[c] = u_stage.wide_q;
  end

  // Power comparisons
  // They are cut to free values in both halves, and in a wide pair both halves see the
  // same four powers, so their results, the lane tie-break included, are taken equal.
  always_comb begin
    if (rst_n && wide_q == 2'b11) begin
      assume (g_half[0].u_stage.u_peak.wide_above_q == g_half[1].u_stage.u_peak.wide_above_q);
      assume (g_half[0].u_stage.u_peak.lane1_larger_q ==
          g_half[1].u_stage.u_peak.lane1_larger_q);
      for (int l = 0; l < 2; l++) begin
        assume (g_half[0].u_stage.u_peak.wide_left_ok_q[l] ==
            g_half[1].u_stage.u_peak.wide_left_ok_q[l]);
        assume (g_half[0].u_stage.u_peak.wide_right_ok_q[l] ==
            g_half[1].u_stage.u_peak.wide_right_ok_q[l]);
      end
    end
  end

  // History for the lockstep of allocations
  logic [1:0] wide_1_q = '0;
  logic [1:0] wide_2_q = '0;

  always_ff @(posedge clk) begin
    wide_1_q <= rst_n ? wide_q : '0;
    wide_2_q <= rst_n ? wide_1_q : '0;
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      pair_same_mode : assert (wide_q[1] == wide_q[0]);
      pair_same_bank : assert (wide_q != 2'b11 || pulse_bank[1] == pulse_bank[0]);
      pair_lockstep : assert (!(&wide_q && &wide_1_q && &wide_2_q) ||
          link_out[1].alloc == link_out[0].alloc);
      // The stage lets go of a bank under import only when a marker arrives, so a bank
      // that a half applies with no marker on its way would hold the import for good
      pair_import_not_applied :
      assert (!(imp_busy && u_banks.imp_target_q == ImportPulse) || marker_travel_q ||
          commit_marker || pulse_bank[u_banks.imp_chain_q[0]] != u_banks.imp_bank_q);
      pair_alloc_cover : cover (wide_q == 2'b11 && link_out[0].alloc != '0);
      pair_write_cover : cover (wide_q == 2'b11 && written[1] != '0);
    end
  end

  // Both halves latch the bank of a wide pulse when the generator pair is allocated
  for (genvar g = 0; g < Generators; g++) begin : g_alloc_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        pair_alloc_bank :
        assert (!(wide_q == 2'b11 && link_out[0].alloc[g] && link_out[1].alloc[g]) ||
            g_half[0].u_stage.g_gen[g].u_gen.pend_bank_q ==
            g_half[1].u_stage.g_gen[g].u_gen.pend_bank_q);
      end
    end
  end

  // A write into a half's bank misses the bank that half applies, the banks its
  // generators hold, and, in a wide pair, the bank the other half applies
  for (genvar c = 0; c < 2; c++) begin : g_write_check
    for (genvar b = 0; b < 2; b++) begin : g_bank
      always_ff @(posedge clk) begin
        if (rst_n) begin
          pair_write_not_applied :
          assert (!written[c][b] || (pulse_bank[c] != 1'(b) &&
              !(wide_q == 2'b11 && pulse_bank[1-c] == 1'(b))));
          pair_write_not_read : assert (!written[c][b] || !(g_half[c].pulse_rd_valid &&
              g_half[c].pulse_rd_bank == 1'(b)));
          pair_write_not_filled : assert (!written[c][b] || !(g_half[c].fill_valid &&
              g_half[c].fill_bank == 1'(b)));
        end
      end
    end

    for (genvar g = 0; g < Generators; g++) begin : g_gen
      always_ff @(posedge clk) begin
        if (rst_n) begin
          pair_write_not_held : assert ((written[c] & g_half[c].u_stage.gen_bank_use[g]) == '0);
        end
      end
    end
  end

endmodule
