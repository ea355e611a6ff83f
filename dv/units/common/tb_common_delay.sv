// Test wrapper with three mtp_delay settings on one input
module tb_common_delay (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [7:0] d,
    output logic [7:0] q_wire,
    output logic [7:0] q_reset,
    output logic [7:0] q_plain
);

  mtp_delay #(
      .data_t(logic [7:0]),
      .Depth (0),
      .Reset (1'b0)
  ) u_wire (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q_wire)
  );

  mtp_delay #(
      .data_t(logic [7:0]),
      .Depth (3),
      .Reset (1'b1)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q_reset)
  );

  mtp_delay #(
      .data_t(logic [7:0]),
      .Depth (5),
      .Reset (1'b0)
  ) u_plain (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q_plain)
  );

endmodule
