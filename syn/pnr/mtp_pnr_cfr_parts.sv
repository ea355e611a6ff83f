// Layout top for the CFR peak engine, clipper and one pulse store, side by side
module mtp_pnr_cfr_parts
  import mtp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Peak engine
    input  mtp_iq_t        peak_sample,
    input  logic           peak_enable,
    input  logic    [15:0] peak_threshold,
    input  logic    [ 2:0] peak_win_half,
    input  logic           peak_wide,
    input  logic           peak_bank_in,
    input  logic    [ 6:0] peak_length_in,
    output logic           peak,
    output logic           peak_lane,
    output logic           peak_bank,
    output logic    [ 6:0] peak_length,
    output logic           peak_decided_wide,
    output mtp_iq_t        peak_scale,
    output logic    [31:0] peak_power_out,
    input  logic    [31:0] peak_power_in,
    output mtp_iq_t        peak_scale_out,
    input  mtp_iq_t        peak_scale_in,

    // Clipper
    input  mtp_tx_sample_t clip_din,
    input  mtp_cfr_cfg_t   clip_cfg,
    output mtp_tx_sample_t clip_dout,
    output logic           clip_event,

    // Pulse store
    input  logic                                  store_rd_valid,
    input  logic                                  store_rd_bank,
    input  logic          [$clog2(PulseRows)-1:0] store_rd_row,
    output logic          [        PulseRowW-1:0] store_rd_data,
    input  logic                                  store_fill_valid,
    input  logic                                  store_fill_bank,
    output logic          [        PulseRowW-1:0] store_fill_data,
    input  logic          [                  1:0] store_bank_busy,
    input  logic                                  store_wr_valid,
    output logic                                  store_wr_ready,
    input  mtp_pulse_wr_t                         store_wr
);

  mtp_cfr_peak #(
      .Latency(32),
      .Partner(1'b1)
  ) u_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample      (peak_sample),
      .enable      (peak_enable),
      .wide        (peak_wide),
      .threshold   (peak_threshold),
      .win_half    (peak_win_half),
      .bank        (peak_bank_in),
      .length      (peak_length_in),
      .peak        (peak),
      .peak_lane   (peak_lane),
      .peak_bank   (peak_bank),
      .peak_length (peak_length),
      .decided_wide(peak_decided_wide),
      .scale       (peak_scale),
      .power_out   (peak_power_out),
      .power_in    (peak_power_in),
      .scale_out   (peak_scale_out),
      .scale_in    (peak_scale_in)
  );

  mtp_cfr_clip #(
      .Depth(LatCfrClip)
  ) u_clip (
      .clk       (clk),
      .rst_n     (rst_n),
      .din       (clip_din),
      .cfr_cfg   (clip_cfg),
      .dout      (clip_dout),
      .clip_event(clip_event)
  );

  mtp_cfr_pulse_store u_pulse_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (store_rd_valid),
      .rd_bank   (store_rd_bank),
      .rd_row    (store_rd_row),
      .rd_data   (store_rd_data),
      .fill_valid(store_fill_valid),
      .fill_bank (store_fill_bank),
      .fill_data (store_fill_data),
      .bank_busy (store_bank_busy),
      .wr_valid  (store_wr_valid),
      .wr_ready  (store_wr_ready),
      .wr        (store_wr)
  );

endmodule
