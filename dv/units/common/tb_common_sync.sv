// Test wrapper with a 4-bit mtp_sync2 and an mtp_rst_sync
module tb_common_sync (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [3:0] d,
    output logic [3:0] q,
    output logic       rst_n_out
);

  mtp_sync2 #(
      .Width     (4),
      .ResetValue(4'b1010)
  ) u_sync2 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  mtp_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_out)
  );

endmodule
