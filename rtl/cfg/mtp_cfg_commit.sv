// A modulo-3 phase counter started by reset gives the carrier strobe, and a 32-bit
// counter numbers the strobes. An accepted commit parks the shadow snapshot in the
// pending struct, which moves into cfg on the next strobe with no marker in flight.
// That strobe carries the marker, which then stays in flight for LatTotal + 8 clocks.
// The coefficient manager may write a chain's LUT bank back into cfg and the pending
// struct at any time, which is the only change of cfg away from a marker. Both structs
// keep every chain's own fields, and cfg shows the partner of a wide pair the lead's.
module mtp_cfg_commit
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    input logic rst_n,

    input logic     take,
    input mtp_cfg_t snapshot,

    // LUT bank driven and written back by the coefficient manager
    input logic [MaxChains-1:0] lut_owned,
    input logic [MaxChains-1:0] lut_owned_bank,
    input logic [MaxChains-1:0] lut_writeback,

    output mtp_cfg_t                      cfg,
    output logic                          strobe,
    output logic                          marker,
    output logic                          pending,
    output logic                          busy,
    output logic          [         31:0] strobe_count,
    output logic          [         31:0] stamp,
    output mtp_bank_use_t                 bank_use,
    output logic          [MaxChains-1:0] tx_change,
    output logic          [MaxChains-1:0] pending_adapt,
    output logic          [MaxChains-1:0] pending_wide,

    // Clocks of flight left and each chain's wide bit before the last marker
    output logic [mtp_cfg_reg_pkg::FlightW-1:0] flight,
    output logic [               MaxChains-1:0] wide_before
);

  localparam int unsigned StrobePeriod = 3;
  localparam int unsigned StrobePhaseW = 2;
  localparam logic [StrobePhaseW-1:0] PhaseStrobe = '0;
  localparam logic [StrobePhaseW-1:0] PhaseLast = StrobePhaseW'(StrobePeriod - 1);

  // The launch cycle counts, so a marker keeps the counter busy for LatTotal + 9 clocks
  localparam int unsigned FlightClocks = mtp_cfg_reg_pkg::FlightClocks;
  localparam int unsigned FlightW = mtp_cfg_reg_pkg::FlightW;
  localparam logic [FlightW-1:0] FlightLast = FlightW'(1'b1);

  logic [StrobePhaseW-1:0] phase_q;
  logic [31:0] strobe_count_q;
  logic [31:0] stamp_q;
  logic [FlightW-1:0] flight_q;
  logic marker_q;
  logic pending_q;
  mtp_cfg_t pending_cfg_q;
  mtp_cfg_t cfg_q;
  // The view of the pending struct feeds the bank use and the transmit comparison only
  /* verilator lint_off UNUSEDSIGNAL */
  mtp_cfg_t pending_view;
  /* verilator lint_on UNUSEDSIGNAL */
  mtp_cfg_t cfg_view;
  logic [MaxChains-1:0] draining_pulse_q;
  logic [MaxChains-1:0] draining_lut_q;
  logic [MaxChains-1:0] wide_before_q;
  logic launch;
  logic [MaxChains-1:0] tx_change_q;

  // Settings whose change invalidates a chain's adaptation
  typedef struct packed {
    mtp_carrier_cfg_t [CarriersPerChain-1:0] carrier;
    mtp_cfr_cfg_t                            cfr;
    logic [GainW-1:0]                        out_gain;
  } tx_settings_t;

  // Only the carrier, CFR and output gain fields are compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tx_settings_t tx_settings(mtp_chain_cfg_t chain);
    tx_settings_t settings;
    settings.carrier  = chain.carrier;
    settings.cfr      = chain.cfr;
    settings.out_gain = chain.out.gain;
    return settings;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Strobe phase and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PhaseStrobe;
      strobe_count_q <= '0;
    end else begin
      phase_q        <= (phase_q == PhaseLast) ? PhaseStrobe : phase_q + 1'b1;
      strobe_count_q <= strobe_count_q + 32'(phase_q == PhaseStrobe);
    end
  end

  // What the units see of each copy
  assign pending_view = mtp_cfg_reg_pkg::follow_lead(pending_cfg_q, NumChains);
  assign cfg_view = mtp_cfg_reg_pkg::follow_lead(cfg_q, NumChains);

  // Launch decided one clock ahead, so cfg is already new when marker is high
  assign launch = pending_q && (phase_q == PhaseLast) && (flight_q <= FlightLast);

  // Pending struct, contents without reset. A write-back also wins over a take, so the
  // pending struct never keeps a bank the manager has just handed back.
  always_ff @(posedge clk) begin
    if (take) pending_cfg_q <= snapshot;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      if (lut_writeback[ch]) pending_cfg_q.chain[ch].dpd.lut_bank <= lut_owned_bank[ch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (take) begin
      pending_q <= 1'b1;
    end else if (launch) begin
      pending_q <= 1'b0;
    end
  end

  // Committed struct and marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q            <= mtp_cfg_reg_pkg::CfgReset;
      marker_q         <= 1'b0;
      flight_q         <= '0;
      stamp_q          <= '0;
      draining_pulse_q <= '0;
      draining_lut_q   <= '0;
      wide_before_q    <= '0;
      tx_change_q      <= '0;
    end else begin
      marker_q <= launch;
      for (int unsigned ch = 0; ch < MaxChains; ch++) begin
        tx_change_q[ch] <= launch && (ch < NumChains) &&
            (tx_settings(pending_view.chain[ch]) != tx_settings(cfg_view.chain[ch]));
      end
      if (launch) begin
        cfg_q    <= pending_cfg_q;
        flight_q <= FlightW'(FlightClocks);
        stamp_q  <= strobe_count_q;
        for (int unsigned ch = 0; ch < MaxChains; ch++) begin
          draining_pulse_q[ch] <= cfg_view.chain[ch].cfr.pulse_bank;
          draining_lut_q[ch]   <= cfg_view.chain[ch].dpd.lut_bank;
          wide_before_q[ch]    <= cfg_q.chain[ch].wide;
        end
      end else if (flight_q != '0) begin
        flight_q <= flight_q - 1'b1;
      end

      // A write-back wins over a launch in the same clock, which carries the stale bank
      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        if (lut_writeback[ch]) cfg_q.chain[ch].dpd.lut_bank <= lut_owned_bank[ch];
      end
    end
  end

  // Bank use of the mapped chains. The partner of a wide pair reads the lead's bank
  // select from the manager.
  always_comb begin
    bank_use = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      logic [ChainIdxW-1:0] owner;
      owner = ChainIdxW'(((ch % 2) == 1 && cfg_q.chain[ch].wide) ? ch - 1 : ch);
      for (int unsigned b = 0; b < 2; b++) begin
        bank_use.pulse_selected[ch][b] =
            (cfg_view.chain[ch].cfr.pulse_bank == 1'(b)) ||
            (pending_q && (pending_view.chain[ch].cfr.pulse_bank == 1'(b)));
        bank_use.lut_selected[ch][b] =
            (cfg_view.chain[ch].dpd.lut_bank == 1'(b)) ||
            (pending_q && (pending_view.chain[ch].dpd.lut_bank == 1'(b))) ||
            (lut_owned[owner] && (lut_owned_bank[owner] == 1'(b)));
        bank_use.pulse_draining[ch][b] = busy && (draining_pulse_q[ch] == 1'(b));
        bank_use.lut_draining[ch][b] = busy && (draining_lut_q[ch] == 1'(b));
      end
    end
  end

  assign cfg = cfg_view;
  assign strobe = (phase_q == PhaseStrobe);
  assign marker = marker_q;
  assign pending = pending_q;
  assign busy = (flight_q != '0);
  assign flight = flight_q;
  assign wide_before = wide_before_q;
  assign strobe_count = strobe_count_q;
  assign stamp = stamp_q;
  assign tx_change = tx_change_q;

  always_comb begin
    pending_adapt = '0;
    pending_wide  = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      pending_adapt[ch] = pending_q && pending_view.chain[ch].adapt.enable;
      pending_wide[ch]  = pending_q && pending_cfg_q.chain[ch].wide;
    end
  end

`ifndef SYNTHESIS
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q <= PhaseLast);

  a_marker_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> strobe);

  a_marker_after_flight :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> $past(flight_q <= FlightLast));

  a_cfg_changes_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n) !marker && !$past(
      |lut_writeback
  ) |-> $stable(
      cfg
  ));

  a_tx_change_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n) (|tx_change) |-> marker);

  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !pending_q);

  for (genvar ch = 0; ch < NumChains; ch++) begin : g_writeback_check
    a_pending_takes_writeback :
    assert property (@(posedge clk) disable iff (!rst_n)
      lut_writeback[ch] |=> pending_cfg_q.chain[ch].dpd.lut_bank == $past(lut_owned_bank[ch]));
  end
`endif

endmodule
