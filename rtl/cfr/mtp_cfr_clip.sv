// CFR hard clipper position, a flop delay that holds the clipper settings
module mtp_cfr_clip
  import mtp_pkg::*;
#(
    parameter int unsigned Depth = LatCfrClip
) (
    input  logic           clk,
    input  logic           rst_n,
    input  mtp_tx_sample_t din,
    // Only the clipper fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_cfr_cfg_t   cfr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtp_tx_sample_t dout,
    output logic           clip_event
);

  // Held configuration
  // The clipper arithmetic will read these registers. Until it is built they have no load.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               clip_enable_q;
  logic [SampleW-1:0] clip_threshold_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_enable_q    <= 1'b0;
      clip_threshold_q <= '0;
    end else if (din.marker) begin
      clip_enable_q    <= cfr_cfg.clip_enable;
      clip_threshold_q <= cfr_cfg.clip_threshold;
    end
  end

  // Data delay
  mtp_delay #(
      .data_t(mtp_iq_t),
      .Depth (Depth),
      .Reset (1'b1)
  ) u_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (din.s),
      .q    (dout.s)
  );

  // Marker
  mtp_cfr_marker #(
      .Depth(Depth)
  ) u_marker (
      .clk       (clk),
      .rst_n     (rst_n),
      .marker_in (din.marker),
      .marker_out(dout.marker)
  );

  // The clipper passes every sample unchanged in this release, so it never clips.
  assign clip_event = 1'b0;

endmodule
