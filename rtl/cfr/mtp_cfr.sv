// Crest-factor reduction of one chain. The composite stream runs through three
// cascaded cancellation stages and the hard clipper position, each with its
// fixed depth whether enabled or not. In this release the stages and the
// clipper only delay the samples and hold their configuration, loaded when the
// commit marker reaches each of them.
module mtp_cfr
  import mtp_pkg::*;
(
    input  logic                           clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_tx_sample_t                 din,
    // Only the CFR slice is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_chain_cfg_t                 chain_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtp_tx_sample_t                 dout,
    output logic           [CfrStages-1:0] miss_event,
    output logic                           clip_event
);

  mtp_tx_sample_t stage_io[CfrStages+1];

  assign stage_io[0] = din;

  // Cancellation stages
  for (genvar s = 0; s < CfrStages; s++) begin : g_stage
    mtp_cfr_stage #(
        .Index(s),
        .Depth(LatCfrStage)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .din       (stage_io[s]),
        .cfr_cfg   (chain_cfg.cfr),
        .dout      (stage_io[s+1]),
        .miss_event(miss_event[s])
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

`ifndef SYNTHESIS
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
