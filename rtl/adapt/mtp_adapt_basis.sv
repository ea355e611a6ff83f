// Basis generator of the adaptation engine. Every stream beat goes through the
// shared magnitude and a chain of power stages, so each beat leaves with mc and
// q_1 .. q_7. The last four beats are kept as a history, and three phi units
// then form the coefficients three at a time from the history entries that
// each slot's delays select. Beats come at least ceil(M / 3) clocks apart, so
// the history holds still while one beat's groups are formed.
module mtp_adapt_basis
  import mtp_pkg::*;
(
    input  logic              clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              setup,
    input  mtp_basis_cfg_t    basis,
    output logic              setup_done,
    input  logic              flush,
    input  logic              in_valid,
    input  mtp_align_stream_t in_beat,
    output logic              out_valid,
    output mtp_iq_t           out_phi   [MaxCoefs],
    output mtp_iq_t           out_u,
    output mtp_iq_t           out_y,
    output logic              out_term,
    output logic              out_last
);

  localparam int unsigned Powers = 7;
  localparam int unsigned PowerW = 15;
  localparam int unsigned PowerIdxW = 3;
  localparam int unsigned TapW = 2;
  localparam int unsigned Taps = 4;
  localparam int unsigned PhiUnits = 3;
  localparam int unsigned Groups = (MaxCoefs + PhiUnits - 1) / PhiUnits;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned UnitW = $clog2(PhiUnits);
  localparam int unsigned BranchIdxW = $clog2(DpdBranches);
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned PowerStages = 2 * (Powers - 1);
  localparam logic [15:0] MagLimit = 16'd32767;
  localparam logic [ProductW-1:0] RoundBias = 1 << 14;
  localparam int unsigned RoundShift = 15;

  typedef logic [PowerW-1:0] power_t;

  typedef struct packed {
    logic    term;
    logic    last;
    mtp_iq_t u;
    mtp_iq_t y;
  } beat_t;

  typedef struct packed {
    logic [TapW-1:0]      delay;
    logic [TapW-1:0]      envelope;
    logic [PowerIdxW-1:0] power;
  } slot_t;

  // Slot table walk
  // Slot s = 3g + r of the coefficient order is held as group g, unit r.
  slot_t slot_q[Groups][PhiUnits];
  logic walking_q;
  logic [BranchIdxW-1:0] walk_branch_q;
  logic [PowerIdxW-1:0] walk_power_q;
  logic [GroupW:0] walk_group_q;
  logic [UnitW-1:0] walk_unit_q;
  logic [GroupW:0] groups_q;
  logic walk_take;
  logic walk_cross;
  slot_t walk_entry;

  assign walk_take  = walk_power_q < basis.order[walk_branch_q];
  assign walk_cross = walk_branch_q >= BranchIdxW'(DpdMemBranches);

  always_comb begin
    if (walk_cross) begin
      walk_entry.delay    = basis.cross_d[walk_branch_q[TapW-1:0]];
      walk_entry.envelope = basis.cross_e[walk_branch_q[TapW-1:0]];
      walk_entry.power    = walk_power_q + 1'b1;
    end else begin
      walk_entry.delay    = walk_branch_q[TapW-1:0];
      walk_entry.envelope = walk_branch_q[TapW-1:0];
      walk_entry.power    = walk_power_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      walk_branch_q <= '0;
      walk_power_q <= '0;
      walk_group_q <= '0;
      walk_unit_q <= '0;
      groups_q <= '0;
    end else if (setup) begin
      walking_q <= 1'b1;
      walk_branch_q <= '0;
      walk_power_q <= '0;
      walk_group_q <= '0;
      walk_unit_q <= '0;
      groups_q <= '0;
    end else if (walking_q) begin
      if (walk_take) begin
        walk_power_q <= walk_power_q + 1'b1;
        groups_q <= walk_group_q + 1'b1;
        if (walk_unit_q == UnitW'(PhiUnits - 1)) begin
          walk_unit_q  <= '0;
          walk_group_q <= walk_group_q + 1'b1;
        end else begin
          walk_unit_q <= walk_unit_q + 1'b1;
        end
      end else begin
        walk_power_q  <= '0;
        walk_branch_q <= walk_branch_q + 1'b1;
        if (walk_branch_q == BranchIdxW'(DpdBranches - 1)) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  // Slots past M keep whatever they held, because the Gram never selects them.
  always_ff @(posedge clk) begin
    if (walking_q && !setup && walk_take && walk_group_q < (GroupW + 1)'(Groups)) begin
      slot_q[walk_group_q[GroupW-1:0]][walk_unit_q] <= walk_entry;
    end
  end

  assign setup_done = !walking_q && !setup;

  // Magnitude
  logic [15:0] mag;
  logic mag_valid;
  beat_t mag_beat;

  mtp_mag u_mag (
      .clk   (clk),
      .sample(in_beat.u),
      .mag   (mag)
  );

  // Valids in the magnitude shadow are cleared by a flush, unlike a delay line.
  logic [MagLatency-1:0] mag_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_q <= '0;
    end else if (flush) begin
      mag_valid_q <= '0;
    end else begin
      mag_valid_q <= {mag_valid_q[MagLatency-2:0], in_valid};
    end
  end

  assign mag_valid = mag_valid_q[MagLatency-1];

  beat_t in_fields;

  assign in_fields = '{term: in_beat.term, last: in_beat.last, u: in_beat.u, y: in_beat.y};

  mtp_delay #(
      .data_t(beat_t),
      .Depth (MagLatency),
      .Reset (1'b0)
  ) u_mag_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (in_fields),
      .q    (mag_beat)
  );

  // Power chain
  // Stage 0 holds mc = q_1, and each power k >= 2 takes a multiply stage and
  // then a rounding stage.
  logic stage_valid_q[PowerStages+1];
  beat_t stage_beat_q[PowerStages+1];
  power_t stage_power_q[PowerStages+1][Powers];
  logic [ProductW-1:0] stage_product_q[PowerStages+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s <= PowerStages; s++) begin
        stage_valid_q[s] <= 1'b0;
      end
    end else begin
      stage_valid_q[0] <= mag_valid && !flush;
      for (int s = 1; s <= PowerStages; s++) begin
        stage_valid_q[s] <= stage_valid_q[s-1] && !flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_beat_q[0] <= mag_beat;
    stage_power_q[0][0] <= (mag > MagLimit) ? MagLimit[PowerW-1:0] : mag[PowerW-1:0];
    for (int k = 1; k < Powers; k++) begin
      stage_power_q[0][k] <= '0;
    end
    stage_product_q[0] <= '0;

    for (int s = 1; s <= PowerStages; s++) begin
      stage_beat_q[s]  <= stage_beat_q[s-1];
      stage_power_q[s] <= stage_power_q[s-1];
      if (s % 2 == 1) begin
        stage_product_q[s] <= ProductW'({1'b0, stage_power_q[s-1][s/2]}) *
            ProductW'({1'b0, stage_power_q[s-1][0]});
      end else begin
        stage_product_q[s] <= stage_product_q[s-1];
        stage_power_q[s][s/2] <= PowerW'((stage_product_q[s-1] + RoundBias) >> RoundShift);
      end
    end
  end

  // History of the last four beats
  mtp_iq_t hist_u_q[Taps];
  power_t hist_power_q[Taps][Powers];
  mtp_iq_t hist_y_q;
  logic hist_term_q;
  logic hist_last_q;
  logic hist_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= 1'b0;
    end else begin
      hist_valid_q <= stage_valid_q[PowerStages] && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      for (int t = 0; t < Taps; t++) begin
        hist_u_q[t] <= '0;
        for (int k = 0; k < Powers; k++) begin
          hist_power_q[t][k] <= '0;
        end
      end
    end else if (stage_valid_q[PowerStages]) begin
      hist_u_q[0] <= stage_beat_q[PowerStages].u;
      hist_power_q[0] <= stage_power_q[PowerStages];
      for (int t = 1; t < Taps; t++) begin
        hist_u_q[t] <= hist_u_q[t-1];
        hist_power_q[t] <= hist_power_q[t-1];
      end
      hist_y_q <= stage_beat_q[PowerStages].y;
      hist_term_q <= stage_beat_q[PowerStages].term;
      hist_last_q <= stage_beat_q[PowerStages].last;
    end
  end

  // Group sequence
  logic group_busy_q;
  logic [GroupW-1:0] group_count_q;
  logic [GroupW-1:0] group_sel;
  logic group_issue;
  logic group_final;

  assign group_sel   = hist_valid_q ? '0 : group_count_q;
  assign group_issue = hist_valid_q || group_busy_q;
  assign group_final = (GroupW + 1)'(group_sel) == groups_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_busy_q  <= 1'b0;
      group_count_q <= '0;
    end else if (flush) begin
      group_busy_q  <= 1'b0;
      group_count_q <= '0;
    end else if (group_issue) begin
      group_busy_q  <= !group_final;
      group_count_q <= group_sel + 1'b1;
    end
  end

  // Phi units: select, multiply, round
  logic select_valid_q;
  logic select_final_q;
  logic [GroupW-1:0] select_group_q;
  logic product_valid_q;
  logic product_final_q;
  logic [GroupW-1:0] product_group_q;
  mtp_iq_t phi_q[Groups][PhiUnits];
  mtp_iq_t phi_next[PhiUnits];
  logic out_valid_q;
  mtp_iq_t out_u_q;
  mtp_iq_t out_y_q;
  logic out_term_q;
  logic out_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_final_q <= 1'b0;
      product_valid_q <= 1'b0;
      product_final_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (flush) begin
      select_valid_q <= 1'b0;
      select_final_q <= 1'b0;
      product_valid_q <= 1'b0;
      product_final_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      select_valid_q <= group_issue;
      select_final_q <= group_issue && group_final;
      product_valid_q <= select_valid_q;
      product_final_q <= select_final_q;
      out_valid_q <= product_valid_q && product_final_q;
    end
  end

  always_ff @(posedge clk) begin
    select_group_q  <= group_sel;
    product_group_q <= select_group_q;
  end

  // The side fields ride with the final group, because the history can move
  // on before the last phi is written.
  mtp_iq_t select_u_q;
  mtp_iq_t select_y_q;
  logic select_term_q;
  logic select_last_q;
  mtp_iq_t product_u_q;
  mtp_iq_t product_y_q;
  logic product_term_q;
  logic product_last_q;

  always_ff @(posedge clk) begin
    select_u_q <= hist_u_q[0];
    select_y_q <= hist_y_q;
    select_term_q <= hist_term_q;
    select_last_q <= hist_last_q;
    product_u_q <= select_u_q;
    product_y_q <= select_y_q;
    product_term_q <= select_term_q;
    product_last_q <= select_last_q;
    if (product_valid_q && product_final_q) begin
      out_u_q <= product_u_q;
      out_y_q <= product_y_q;
      out_term_q <= product_term_q;
      out_last_q <= product_last_q;
    end
  end

  for (genvar r = 0; r < PhiUnits; r++) begin : g_unit
    slot_t slot;
    mtp_iq_t tap_q;
    power_t power_q;
    logic unit_q;
    logic signed [ProductW-1:0] product_i_q;
    logic signed [ProductW-1:0] product_q_q;
    mtp_iq_t tap2_q;
    logic unit2_q;
    // The low bits of the rounded products are dropped by the shift.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [ProductW-1:0] rounded_i;
    logic signed [ProductW-1:0] rounded_q;
    /* verilator lint_on UNUSEDSIGNAL */

    assign slot = slot_q[group_sel][r];
    assign rounded_i = product_i_q + $signed(RoundBias);
    assign rounded_q = product_q_q + $signed(RoundBias);

    // k = 0 has q_0 = 32768, which needs 17 bits, so its phi bypasses the multiply.
    always_ff @(posedge clk) begin
      tap_q <= hist_u_q[slot.delay];
      unit_q <= slot.power == '0;
      power_q <= (slot.power == '0) ? '0 : hist_power_q[slot.envelope][slot.power-1'b1];

      product_i_q <= tap_q.i * $signed({1'b0, power_q});
      product_q_q <= tap_q.q * $signed({1'b0, power_q});
      tap2_q <= tap_q;
      unit2_q <= unit_q;
    end

    always_comb begin
      if (unit2_q) begin
        phi_next[r] = tap2_q;
      end else begin
        phi_next[r].i = SampleW'(rounded_i >>> RoundShift);
        phi_next[r].q = SampleW'(rounded_q >>> RoundShift);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      phi_q[product_group_q] <= phi_next;
    end
  end

  for (genvar c = 0; c < MaxCoefs; c++) begin : g_phi
    assign out_phi[c] = phi_q[c/PhiUnits][c%PhiUnits];
  end

  assign out_valid = out_valid_q;
  assign out_u     = out_u_q;
  assign out_y     = out_y_q;
  assign out_term  = out_term_q;
  assign out_last  = out_last_q;

`ifndef SYNTHESIS
  a_walk_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking_q && walk_take |-> walk_group_q < (GroupW + 1)'(Groups));

  a_no_beat_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> setup_done);

  a_history_still :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q[PowerStages] |-> !group_busy_q || group_final);

  a_groups_present :
  assert property (@(posedge clk) disable iff (!rst_n) hist_valid_q |-> groups_q != '0);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> !out_valid && !hist_valid_q && !group_busy_q && mag_valid_q == '0);
`endif

endmodule
