// Testbench wrapper of mtp_adapt_nmse with the sums and results as plain ports
module tb_nmse_top
  import mtp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         req_valid,
    output logic                         req_ready,
    input  logic signed [      AccW-1:0] syu_re,
    input  logic signed [      AccW-1:0] syu_im,
    input  logic        [      AccW-1:0] suu,
    input  logic        [      AccW-1:0] syy,
    input  logic        [TermCountW-1:0] count,
    input  logic        [          31:0] filler,
    input  logic        [          31:0] noise_power,
    input  logic                         abort_in,
    output logic                         done,
    output logic                         aborted,
    output logic        [          31:0] nmse,
    output logic        [          31:0] sigma,
    output logic        [          31:0] gain_re,
    output logic        [          31:0] gain_im
);

  mtp_align_result_t req;
  mtp_nmse_result_t  result;

  // Fields other than the sums come from a random filler word, which the task must ignore
  always_comb begin
    req = {10{filler}};
    req.syu_re = syu_re;
    req.syu_im = syu_im;
    req.suu = suu;
    req.syy = syy;
    req.count = count;
  end

  mtp_adapt_nmse u_nmse (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .noise_power(noise_power),
      .abort      (abort_in),
      .done       (done),
      .result     (result)
  );

  assign aborted = result.aborted;
  assign nmse = result.nmse;
  assign sigma = result.sigma;
  assign gain_re = result.gain.re;
  assign gain_im = result.gain.im;

endmodule
