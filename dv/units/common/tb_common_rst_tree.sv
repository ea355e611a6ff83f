// Test wrapper with the reset synchronizer and a reset tree behind it
module tb_common_rst_tree (
    input  logic       clk,
    input  logic       rst_n,
    output logic       release_n,
    output logic [2:0] unit_rst_n,
    output logic [5:0] chain_rst_n
);

  mtp_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(release_n)
  );

  mtp_rst_tree #(
      .Units      (3),
      .Chains     (2),
      .ChainLeaves(3)
  ) u_rst_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .release_n  (release_n),
      .unit_rst_n (unit_rst_n),
      .chain_rst_n(chain_rst_n)
  );

endmodule
