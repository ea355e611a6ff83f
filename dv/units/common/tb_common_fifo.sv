// Test wrapper giving mtp_fifo a 16-bit entry type
module tb_common_fifo #(
    parameter int unsigned Depth = 5
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic [                   15:0] in_data,
    output logic                           out_valid,
    input  logic                           out_ready,
    output logic [                   15:0] out_data,
    output logic [$clog2(Depth + 1) - 1:0] count
);

  mtp_fifo #(
      .data_t(logic [15:0]),
      .Depth (Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
