// Testbench wrapper of the floating-point units, all fed from one operand stream
module tb_fp_top
  import mtp_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [       31:0] a,
    input  logic [       31:0] b,
    input  logic               sub,
    input  logic [   AccW-1:0] int_a,
    input  logic [        5:0] scale,
    output logic               add_valid,
    output logic [       31:0] add_result,
    output logic               mul_valid,
    output logic [       31:0] mul_result,
    output logic               rsqrt_valid,
    output logic [       31:0] rsqrt_result,
    output logic               i2f_valid,
    output logic [       31:0] i2f_result,
    output logic               f2i_valid,
    output logic [SampleW-1:0] f2i_result
);

  mtp_fp_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .sub      (sub),
      .out_valid(add_valid),
      .result   (add_result)
  );

  mtp_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .out_valid(mul_valid),
      .result   (mul_result)
  );

  mtp_fp_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .out_valid(rsqrt_valid),
      .result   (rsqrt_result)
  );

  mtp_fp_i2f u_i2f (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (int_a),
      .scale    (scale),
      .out_valid(i2f_valid),
      .result   (i2f_result)
  );

  mtp_fp_f2i16 u_f2i (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .out_valid(f2i_valid),
      .result   (f2i_result)
  );

endmodule
