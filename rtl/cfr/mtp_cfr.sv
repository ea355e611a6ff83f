// Crest-factor reduction of one chain. The composite stream runs through three
// cascaded cancellation stages and the hard clipper, each with its fixed depth
// whether enabled or not. Every stage reads its own copy of the two pulse banks,
// so an import writes a row into all three copies in the same clock, and only
// when all three stores can take it. In a wide pair each stage trades powers,
// scales and cross-lane pulse sums with the same stage of the other half.
module mtp_cfr
  import mtp_pkg::*;
  import mtp_cfr_pkg::*;
#(
    parameter bit Partner = 1'b0
) (
    input  logic                           clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_tx_sample_t                 din,
    // Only the CFR slice and the wide bit are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_chain_cfg_t                 chain_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtp_tx_sample_t                 dout,
    output logic           [CfrStages-1:0] miss_event,
    output logic                           clip_event,
    output logic                           clip_wide,
    // Pulse import, one row for all stage copies
    input  logic                           pulse_wr_valid,
    output logic                           pulse_wr_ready,
    input  mtp_pulse_wr_t                  pulse_wr,
    // Other half of a wide pair, tied to zero without one
    output mtp_cfr_link_t                  link_out,
    input  mtp_cfr_link_t                  link_in
);

  mtp_tx_sample_t                 stage_io    [CfrStages+1];
  logic           [CfrStages-1:0] store_ready;

  assign stage_io[0]    = din;
  assign pulse_wr_ready = &store_ready;

  // Cancellation stages and their pulse stores
  for (genvar s = 0; s < CfrStages; s++) begin : g_stage
    logic                         pulse_rd_valid;
    logic                         pulse_rd_bank;
    logic [$clog2(PulseRows)-1:0] pulse_rd_row;
    logic [        PulseRowW-1:0] pulse_rd_data;
    logic                         fill_valid;
    logic                         fill_bank;
    logic [        PulseRowW-1:0] fill_data;
    logic [                  1:0] pulse_bank_busy;

    mtp_cfr_stage #(
        .Index  (s),
        .Depth  (LatCfrStage),
        .Partner(Partner)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .din            (stage_io[s]),
        .cfr_cfg        (chain_cfg.cfr),
        .wide           (chain_cfg.wide),
        .dout           (stage_io[s+1]),
        .miss_event     (miss_event[s]),
        .pulse_rd_valid (pulse_rd_valid),
        .pulse_rd_bank  (pulse_rd_bank),
        .pulse_rd_row   (pulse_rd_row),
        .pulse_rd_data  (pulse_rd_data),
        .fill_valid     (fill_valid),
        .fill_bank      (fill_bank),
        .fill_data      (fill_data),
        .pulse_bank_busy(pulse_bank_busy),
        .link_out       (link_out.stage[s]),
        .link_in        (link_in.stage[s])
    );

    mtp_cfr_pulse_store u_pulse_store (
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
        .wr_valid  (pulse_wr_valid && pulse_wr_ready),
        .wr_ready  (store_ready[s]),
        .wr        (pulse_wr)
    );
  end

  // Hard clipper
  mtp_cfr_clip #(
      .Depth(LatCfrClip)
  ) u_clip (
      .clk       (clk),
      .rst_n     (rst_n),
      .din       (stage_io[CfrStages]),
      .cfr_cfg   (chain_cfg.cfr),
      .dout      (dout),
      .clip_event(clip_event)
  );

  // Mode of the clipped sample
  // Markers are far more than the clipper depth apart, so the mode taken at the
  // clipper input is still the one of the sample at its output.
  logic clip_in_wide_q;
  logic clip_out_wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_in_wide_q  <= 1'b0;
      clip_out_wide_q <= 1'b0;
    end else begin
      if (stage_io[CfrStages].marker) begin
        clip_in_wide_q <= chain_cfg.wide;
      end
      if (dout.marker) begin
        clip_out_wide_q <= clip_in_wide_q;
      end
    end
  end

  assign clip_wide = dout.marker ? clip_in_wide_q : clip_out_wide_q;

`ifndef SYNTHESIS
  a_pulse_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_wr_valid && !pulse_wr_ready |=> pulse_wr_valid && $stable(
      pulse_wr
  ));

  // The commit protocol keeps at most one marker in the whole transmit path
  a_single_marker :
  assert property (@(posedge clk) disable iff (!rst_n) din.marker |=> !din.marker [* (LatCfr - 1)]);

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) din.marker |-> ##LatCfr dout.marker);

  // A one-bit history of this depth is cheap in simulation
  /* verilator lint_off TICKCOUNT */
  a_no_stray_marker :
  assert property (@(posedge clk) disable iff (!rst_n) dout.marker |-> $past(din.marker, LatCfr));
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
