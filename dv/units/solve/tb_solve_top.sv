// Testbench wrapper of mtp_adapt_solve with the complex fields as plain ports
module tb_solve_top
  import mtp_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                ld_valid,
    input  logic [         1:0] ld_kind,
    input  logic [CoefIdxW-1:0] ld_row,
    input  logic [CoefIdxW-1:0] ld_col,
    input  logic [        31:0] ld_re,
    input  logic [        31:0] ld_im,
    input  logic                start,
    input  logic [  CoefIdxW:0] size,
    input  logic [        31:0] pivot_threshold,
    input  logic [        31:0] lambda,
    input  logic [        31:0] gain_re,
    input  logic [        31:0] gain_im,
    input  logic                abort_in,
    output logic                delta_valid,
    input  logic                delta_ready,
    output logic                delta_last,
    output logic [CoefIdxW-1:0] delta_index,
    output logic [        31:0] delta_re,
    output logic [        31:0] delta_im,
    output logic                done,
    output logic                aborted,
    output logic [         2:0] cause,
    output logic                busy
);

  mtp_delta_t delta;
  mtp_solve_result_t result;

  mtp_adapt_solve u_solve (
      .clk            (clk),
      .rst_n          (rst_n),
      .ld_valid       (ld_valid),
      .ld_kind        (ld_kind),
      .ld_row         (ld_row),
      .ld_col         (ld_col),
      .ld_data        ({ld_im, ld_re}),
      .start          (start),
      .size           (size),
      .pivot_threshold(pivot_threshold),
      .lambda         (lambda),
      .gain           ({gain_im, gain_re}),
      .abort          (abort_in),
      .delta_valid    (delta_valid),
      .delta_ready    (delta_ready),
      .delta          (delta),
      .done           (done),
      .result         (result),
      .busy           (busy)
  );

  assign delta_last = delta.last;
  assign delta_index = delta.index;
  assign delta_re = delta.value.re;
  assign delta_im = delta.value.im;
  assign aborted = result.aborted;
  assign cause = result.cause;

endmodule
