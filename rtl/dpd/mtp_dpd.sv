// Half-band interpolator and LUT predistorter of one chain. Each lane of the
// interpolated pair has its own magnitude unit, and eight branches multiply
// delayed samples by gains interpolated from their LUTs before a rounded sum.
// The configuration slice is loaded when the commit marker reaches the
// actuator and then travels with each pair, so a pair uses one bank throughout.
// While the coefficient manager owns the bank select, its select replaces the
// configured bank two clocks later, with no marker. In wide mode the chain is
// one half of a pair, and the filter and sample windows take the other lanes
// from the other half over the link.
module mtp_dpd
  import mtp_pkg::*;
  import mtp_dpd_pkg::*;
#(
    parameter bit Partner = 1'b0
) (
    input  logic                 clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Low with rst_n and released on the same clock, from its own reset leaf, so the port
    // logic uses this copy and rst_n drives reset pins only
    input  logic                 out_of_reset,
    input  mtp_tx_sample_t       composite,
    // Only the dpd and wide fields of the chain configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_chain_cfg_t       chain_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtp_tx_pair_t         pair,
    output mtp_tx_pair_t         ref_pair,
    input  logic                 lut_wr_valid,
    output logic                 lut_wr_ready,
    // The chain field of a write was decoded before it got here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_lut_wr_t          lut_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    // Left open, the bank select is the configured one
    input  logic                 lut_bank_own = 1'b0,
    input  logic                 lut_bank_sel = 1'b0,
    // Other half of a wide pair, left open where there is none
    output mtp_dpd_link_t        link_out,
    input  mtp_dpd_link_t        link_in = '0,
    output logic                 hb_sat_event,
    output logic           [1:0] dpd_sat_event
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned Window = 5;
  localparam int unsigned EnvStage = MagLatency + 1;
  localparam int unsigned ReadStage = EnvStage + BranchBankLead;
  localparam int unsigned SampleStage = EnvStage + BranchSampleLead;
  localparam int unsigned TermStage = EnvStage + BranchDepth;
  localparam int unsigned SumDepth = 5;
  localparam int unsigned ActDepth = TermStage + SumDepth;
  localparam int unsigned PadDepth = LatDpd - ActDepth;
  localparam int unsigned SumW = TermW + 3;
  localparam int unsigned OutShift = 4;
  localparam logic signed [SumW-1:0] OutBias = SumW'(1 << (OutShift - 1));
  localparam mtp_dpd_cfg_t CfgReset = '{bypass: 1'b1, default: '0};

  typedef logic signed [SumW-1:0] sum_t;

  // Envelope delay e_b and sample delay d_b of each branch
  function automatic logic [1:0] branch_delay(logic [DpdMemBranches-1:0][1:0] delays,
                                              int unsigned b);
    return (b < DpdMemBranches) ? 2'(b) : delays[b-DpdMemBranches];
  endfunction

  function automatic mtp_dpd_env_t lut_address(logic [15:0] magnitude);
    mtp_dpd_env_t env;
    logic [14:0] clipped;
    clipped  = magnitude[15] ? '1 : magnitude[14:0];
    env.idx  = clipped[FracW+LutIdxW-1:FracW];
    env.frac = clipped[FracW-1:0];
    return env;
  endfunction

  // Half-band interpolator
  mtp_iq_t link_composite_q;
  mtp_pair_t hb_early;
  mtp_tx_pair_t hb_pair;
  logic hb_wide;
  logic marker_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_composite_q <= '0;
    end else begin
      link_composite_q <= composite.s;
    end
  end

  mtp_dpd_hb #(
      .Partner(Partner)
  ) u_hb (
      .clk           (clk),
      .rst_n         (rst_n),
      .composite     (composite),
      .wide_cfg      (chain_cfg.wide),
      .other         (link_in.composite),
      .early         (hb_early),
      .pair          (hb_pair),
      .pair_wide     (hb_wide),
      .sat_event     (hb_sat_event),
      .marker_pending(marker_pending)
  );

  // Reference tap for the observation path
  assign ref_pair = hb_pair;

  // Configuration, loaded with the marker
  mtp_dpd_cfg_t cfg_q;
  mtp_dpd_cfg_t cfg_now;

  logic own_q;
  logic own_bank_q;
  logic own_early_q;
  logic own_bank_early_q;

  // The owned select passes two registers, so a pair that carries a newly selected
  // bank enters at least two clocks after the manager's last write to that bank
  // has landed, as the write hazard rule below requires
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_early_q      <= 1'b0;
      own_bank_early_q <= 1'b0;
      own_q            <= 1'b0;
      own_bank_q       <= 1'b0;
    end else begin
      own_early_q      <= lut_bank_own;
      own_bank_early_q <= lut_bank_sel;
      own_q            <= own_early_q;
      own_bank_q       <= own_bank_early_q;
    end
  end

  always_comb begin
    cfg_now = hb_pair.marker ? chain_cfg.dpd : cfg_q;
    if (own_q) cfg_now.lut_bank = own_bank_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CfgReset;
    end else begin
      cfg_q <= cfg_now;
    end
  end

  mtp_dpd_cfg_t stage_cfg[ActDepth];

  assign stage_cfg[0] = cfg_now;

  for (genvar p = 1; p < ActDepth; p++) begin : g_cfg_pipe
    mtp_dpd_cfg_t cfg_pipe_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_pipe_q <= CfgReset;
      end else begin
        cfg_pipe_q <= stage_cfg[p-1];
      end
    end

    assign stage_cfg[p] = cfg_pipe_q;
  end

  // Mode of each stage, loaded with the marker below
  logic [ActDepth-1:0] stage_wide;

  // Magnitude per lane, one clock ahead of the pair, so the link can carry the
  // addresses to the other half before its window takes them
  logic [15:0] mag[Lanes];

  mtp_mag u_mag0 (
      .clk   (clk),
      .sample(hb_early.s0),
      .mag   (mag[0])
  );

  mtp_mag u_mag1 (
      .clk   (clk),
      .sample(hb_early.s1),
      .mag   (mag[1])
  );

  // Envelope window, newest first: m[2n+1], m[2n], m[2n-1], m[2n-2], m[2n-3].
  // In wide mode entries 2 and 3 hold the other half's pair, of the clock before in the
  // lead and of the same clock in the partner, and entry 4 our own s1 of the clock before.
  mtp_dpd_env_t env_early_q[Lanes];
  mtp_dpd_env_t env_cur_q[Lanes];
  mtp_dpd_env_t env_prev_q[Lanes];
  mtp_dpd_env_t env_other_cur_q[Lanes];
  mtp_dpd_env_t env_other_prev_q[Lanes];
  mtp_dpd_env_t env_prev2_q;
  mtp_dpd_env_t env_other[Lanes];
  mtp_dpd_env_t env_window[Window];

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      env_early_q[l] <= lut_address(mag[l]);
      env_cur_q[l] <= env_early_q[l];
      env_prev_q[l] <= env_cur_q[l];
      env_other_cur_q[l] <= link_in.env[l];
      env_other_prev_q[l] <= env_other_cur_q[l];
    end
    env_prev2_q <= env_prev_q[1];
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_env_other
    assign env_other[l] = Partner ? env_other_cur_q[l] : env_other_prev_q[l];
  end

  always_comb begin
    if (stage_wide[EnvStage]) begin
      env_window = '{env_cur_q[1], env_cur_q[0], env_other[1], env_other[0], env_prev_q[1]};
    end else begin
      env_window = '{env_cur_q[1], env_cur_q[0], env_prev_q[1], env_prev_q[0], env_prev2_q};
    end
  end

  // Sample window, in the same order
  mtp_pair_t sample_early;
  mtp_pair_t sample_cur_q;
  mtp_pair_t sample_prev_q;
  mtp_pair_t sample_other_cur_q;
  mtp_pair_t sample_other_prev_q;
  mtp_iq_t   sample_prev2_q;
  mtp_pair_t sample_other;
  mtp_iq_t   sample_window       [Window];

  mtp_delay #(
      .data_t(mtp_pair_t),
      .Depth (SampleStage),
      .Reset (1'b0)
  ) u_sample_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (hb_early),
      .q    (sample_early)
  );

  always_ff @(posedge clk) begin
    sample_cur_q        <= sample_early;
    sample_prev_q       <= sample_cur_q;
    sample_prev2_q      <= sample_prev_q.s1;
    sample_other_cur_q  <= link_in.sample;
    sample_other_prev_q <= sample_other_cur_q;
  end

  assign sample_other = Partner ? sample_other_cur_q : sample_other_prev_q;

  always_comb begin
    if (stage_wide[SampleStage]) begin
      sample_window = '{
          sample_cur_q.s1,
          sample_cur_q.s0,
          sample_other.s1,
          sample_other.s0,
          sample_prev_q.s1
      };
    end else begin
      sample_window = '{
          sample_cur_q.s1,
          sample_cur_q.s0,
          sample_prev_q.s1,
          sample_prev_q.s0,
          sample_prev2_q
      };
    end
  end

  // LUT write port
  logic [1:0] bank_busy;
  logic wr_fire;

  // Bank of every pair up to the output
  logic [LatDpd:1] bank_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pipe_q <= '0;
    end else begin
      bank_pipe_q <= {bank_pipe_q[LatDpd-1:1], cfg_now.lut_bank};
    end
  end

  // A bank is busy while it is selected, while a marker in the interpolator may
  // select it, or while any pair in the actuator carries it. Pairs past the
  // read stage no longer need it, but we keep them to hold the simpler rule.
  always_comb begin
    bank_busy = '0;
    bank_busy[cfg_q.lut_bank] = 1'b1;
    if (marker_pending) begin
      bank_busy[chain_cfg.dpd.lut_bank] = 1'b1;
    end
    if (lut_bank_own) begin
      bank_busy[lut_bank_sel] = 1'b1;
    end
    if (own_early_q) begin
      bank_busy[own_bank_early_q] = 1'b1;
    end
    if (own_q) begin
      bank_busy[own_bank_q] = 1'b1;
    end
    for (int unsigned p = 1; p <= LatDpd; p++) begin
      bank_busy[bank_pipe_q[p]] = 1'b1;
    end
  end

  // The port takes nothing in reset, and from the first clock after it any free bank
  assign lut_wr_ready = out_of_reset && !bank_busy[lut_wr.bank];
  assign wr_fire = lut_wr_valid && lut_wr_ready;

  // The accepted write is registered to keep the port off the LUT enable
  // fanout. The busy rule above still covers every pair that can read the
  // bank after the write lands one clock later.
  logic wr_valid_q;
  logic wr_bank_q;
  logic [$clog2(DpdBranches)-1:0] wr_branch_q;
  logic [LutIdxW-1:0] wr_entry_q;
  mtp_iq_t wr_gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire) begin
      wr_bank_q   <= lut_wr.bank;
      wr_branch_q <= lut_wr.branch;
      wr_entry_q  <= lut_wr.entry;
      wr_gain_q   <= lut_wr.gain;
    end
  end

  // Mode, loaded with the marker like the slice
  logic wide_now;
  logic wide_q;
  logic [ActDepth-1:1] wide_pipe_q;

  assign wide_now   = hb_pair.marker ? chain_cfg.wide : wide_q;
  assign stage_wide = {wide_pipe_q, wide_now};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_q      <= 1'b0;
      wide_pipe_q <= '0;
    end else begin
      wide_q      <= wide_now;
      wide_pipe_q <= stage_wide[ActDepth-2:0];
    end
  end

  // Bypass path
  mtp_pair_t bypass_pair;

  mtp_delay #(
      .data_t(mtp_pair_t),
      .Depth (ActDepth - 1 - SampleStage),
      .Reset (1'b0)
  ) u_bypass_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sample_cur_q),
      .q    (bypass_pair)
  );

  // Link to the other half, from flops only
  assign link_out.composite = link_composite_q;
  assign link_out.sample = sample_early;
  for (genvar l = 0; l < Lanes; l++) begin : g_link_env
    assign link_out.env[l] = env_early_q[l];
  end

  // Branches
  mtp_dpd_term_t term[DpdBranches][Lanes];
  logic [1:0] term_bank[DpdBranches];

  for (genvar b = 0; b < DpdBranches; b++) begin : g_branch
    mtp_dpd_env_t env_sel[Lanes];
    mtp_iq_t sample_sel[Lanes];
    logic [1:0] env_d;
    logic [1:0] sample_d;

    assign env_d = branch_delay(stage_cfg[EnvStage].cross_e, b);
    assign sample_d = branch_delay(stage_cfg[SampleStage].cross_d, b);

    // Lane l of delay k is entry 1 - l + k of the window
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      assign env_sel[l] = env_window[1-l+int'(env_d)];
      assign sample_sel[l] = sample_window[1-l+int'(sample_d)];
    end

    mtp_dpd_branch u_branch (
        .clk      (clk),
        .rst_n    (rst_n),
        .wr_en    (wr_valid_q && (wr_branch_q == b)),
        .wr_bank  (wr_bank_q),
        .wr_entry (wr_entry_q),
        .wr_gain  (wr_gain_q),
        .env      (env_sel),
        .bank     (stage_cfg[ReadStage].lut_bank),
        .sample   (sample_sel),
        .term     (term[b]),
        .term_bank(term_bank[b])
    );
  end

  // Branch sum, round and saturate
  mtp_iq_t bypass_lane[Lanes];
  mtp_iq_t out_lane_q[Lanes];
  logic [Lanes-1:0] out_sat_q;
  mtp_pair_t out_pair;

  assign bypass_lane = '{bypass_pair.s0, bypass_pair.s1};

  for (genvar l = 0; l < Lanes; l++) begin : g_sum
    sum_t level1_i_q[4];
    sum_t level1_q_q[4];
    sum_t level2_i_q[2];
    sum_t level2_q_q[2];
    sum_t level3_i_q;
    sum_t level3_q_q;
    sum_t rounded_i_q;
    sum_t rounded_q_q;
    sum_t masked_i[DpdBranches];
    sum_t masked_q[DpdBranches];
    mtp_iq_t result;
    logic sat_i;
    logic sat_q;

    for (genvar b = 0; b < DpdBranches; b++) begin : g_mask
      assign masked_i[b] = stage_cfg[TermStage].branch_en[b] ? sum_t'(term[b][l].i) : sum_t'(0);
      assign masked_q[b] = stage_cfg[TermStage].branch_en[b] ? sum_t'(term[b][l].q) : sum_t'(0);
    end

    always_ff @(posedge clk) begin
      for (int k = 0; k < 4; k++) begin
        level1_i_q[k] <= masked_i[2*k] + masked_i[2*k+1];
        level1_q_q[k] <= masked_q[2*k] + masked_q[2*k+1];
      end
      for (int k = 0; k < 2; k++) begin
        level2_i_q[k] <= level1_i_q[2*k] + level1_i_q[2*k+1];
        level2_q_q[k] <= level1_q_q[2*k] + level1_q_q[2*k+1];
      end
      level3_i_q  <= level2_i_q[0] + level2_i_q[1];
      level3_q_q  <= level2_q_q[0] + level2_q_q[1];
      rounded_i_q <= level3_i_q + OutBias;
      rounded_q_q <= level3_q_q + OutBias;
    end

    // The shifted sum fits 16 bits when its bits above bit 15 all equal the sign
    assign sat_i = (rounded_i_q[SumW-1:OutShift+SampleW-1] != '0)
        && (rounded_i_q[SumW-1:OutShift+SampleW-1] != '1);
    assign sat_q = (rounded_q_q[SumW-1:OutShift+SampleW-1] != '0)
        && (rounded_q_q[SumW-1:OutShift+SampleW-1] != '1);

    always_comb begin
      result.i = $signed(rounded_i_q[OutShift+SampleW-1:OutShift]);
      result.q = $signed(rounded_q_q[OutShift+SampleW-1:OutShift]);
      if (sat_i) begin
        result.i = rounded_i_q[SumW-1] ? 16'sh8000 : 16'sh7fff;
      end
      if (sat_q) begin
        result.q = rounded_q_q[SumW-1] ? 16'sh8000 : 16'sh7fff;
      end
    end

    always_ff @(posedge clk) begin
      out_lane_q[l] <= stage_cfg[ActDepth-1].bypass ? bypass_lane[l] : result;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_sat_q[l] <= 1'b0;
      end else begin
        out_sat_q[l] <= !stage_cfg[ActDepth-1].bypass && (sat_i || sat_q);
      end
    end
  end

  // Output padding
  logic [1:0] sat_count;

  mtp_delay #(
      .data_t(mtp_pair_t),
      .Depth (PadDepth),
      .Reset (1'b0)
  ) u_out_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({out_lane_q[1], out_lane_q[0]}),
      .q    (out_pair)
  );

  mtp_delay #(
      .data_t(logic [1:0]),
      .Depth (PadDepth),
      .Reset (1'b1)
  ) u_sat_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (2'(out_sat_q[0]) + 2'(out_sat_q[1])),
      .q    (sat_count)
  );

  mtp_delay #(
      .data_t(logic),
      .Depth (LatDpd),
      .Reset (1'b1)
  ) u_marker_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (hb_pair.marker),
      .q    (pair.marker)
  );

  assign pair.p = out_pair;
  assign dpd_sat_event = sat_count;

`ifndef SYNTHESIS
  initial begin
    assert (LatDpd >= ActDepth)
    else $error("mtp_dpd: LatDpd too small for the actuator pipeline");
  end

  logic read_bank;

  assign read_bank = stage_cfg[ReadStage].lut_bank;

  // Every branch and lane of a pair read the bank the pair carries
  for (genvar b = 0; b < DpdBranches; b++) begin : g_bank_check
    a_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_bank[b] == {2{stage_cfg[TermStage].lut_bank}});
  end

  // A landing write never hits the bank of the entering pair or of the pair
  // being read, nor a bank that any pair reads in the next ReadStage + 1 clocks
  a_write_not_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid_q |-> wr_bank_q != cfg_now.lut_bank && wr_bank_q != read_bank);

  // Write history, cleared by reset so that no check looks back across it
  logic [ReadStage+1:1] wr_fire_hist_q;
  logic [ReadStage+1:1] wr_bank_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fire_hist_q <= '0;
      wr_bank_hist_q <= '0;
    end else begin
      wr_fire_hist_q <= {wr_fire_hist_q[ReadStage:1], wr_valid_q};
      wr_bank_hist_q <= {wr_bank_hist_q[ReadStage:1], wr_bank_q};
    end
  end

  for (genvar k = 1; k <= ReadStage + 1; k++) begin : g_write_hazard
    a_write_not_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_fire_hist_q[k] |-> read_bank != wr_bank_hist_q[k]);
  end

  // A landing write misses the bank of every pair from entry up to the read stage
  for (genvar p = 0; p <= ReadStage; p++) begin : g_write_readable
    a_write_not_readable :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid_q |-> wr_bank_q != stage_cfg[p].lut_bank);
  end

  a_take_not_on_air :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire |-> lut_wr.bank != cfg_now.lut_bank
      && !(lut_bank_own && lut_wr.bank == lut_bank_sel));

  // Owned select history, cleared by reset like the write history
  logic [2:1] own_hist_q;
  logic [2:1] sel_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_hist_q <= '0;
      sel_hist_q <= '0;
    end else begin
      own_hist_q <= {own_hist_q[1], lut_bank_own};
      sel_hist_q <= {sel_hist_q[1], lut_bank_sel};
    end
  end

  a_owned_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_hist_q[2] |-> cfg_now.lut_bank == sel_hist_q[2]);

  // The filter loads the mode when the marker enters it and the actuator when it leaves, so
  // both see the same mode for every pair while chain_cfg holds still between the two
  a_same_mode :
  assert property (@(posedge clk) disable iff (!rst_n) wide_now == hb_wide);

  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n |-> !lut_wr_ready);

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      composite.marker |-> ##(LatHb + LatDpd) pair.marker);

  // The deep $past only costs simulation speed.
  /* verilator lint_off TICKCOUNT */
  a_marker_source :
  assert property (@(posedge clk) disable iff (!rst_n) pair.marker |-> $past(
      composite.marker, LatHb + LatDpd
  ));
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
