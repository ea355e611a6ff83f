// Unit test wrapper of the CFR clipper with flat ports
module tb_cfr_clip_top
  import mtp_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               din_marker,
    input  logic [SampleW-1:0] din_i,
    input  logic [SampleW-1:0] din_q,
    input  logic               clip_enable,
    input  logic [SampleW-1:0] clip_threshold,
    output logic               dout_marker,
    output logic [SampleW-1:0] dout_i,
    output logic [SampleW-1:0] dout_q,
    output logic               clip_event
);

  mtp_tx_sample_t din;
  mtp_tx_sample_t dout;
  mtp_cfr_cfg_t   cfr_cfg;

  always_comb begin
    cfr_cfg                = '0;
    cfr_cfg.clip_enable    = clip_enable;
    cfr_cfg.clip_threshold = clip_threshold;
    din.marker             = din_marker;
    din.s.i                = din_i;
    din.s.q                = din_q;
  end

  mtp_cfr_clip u_clip (
      .clk       (clk),
      .rst_n     (rst_n),
      .din       (din),
      .cfr_cfg   (cfr_cfg),
      .dout      (dout),
      .clip_event(clip_event)
  );

  assign dout_marker = dout.marker;
  assign dout_i      = dout.s.i;
  assign dout_q      = dout.s.q;

endmodule
