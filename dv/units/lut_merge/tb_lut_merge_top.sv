// Testbench top of mtp_lut_wr_merge with four chains whose ready depends on the bank written
module tb_lut_merge_top
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [               NumChains-1:0] import_valid,
    output logic [               NumChains-1:0] import_ready,
    input  logic [   $bits(mtp_lut_wr_t)-1:0] import_wr,
    input  logic                                manager_valid,
    output logic                                manager_ready,
    input  logic [   $bits(mtp_lut_wr_t)-1:0] manager_wr,
    output logic [               NumChains-1:0] lut_wr_valid,
    output logic [               NumChains-1:0] lut_wr_ready,
    output logic [   $bits(mtp_lut_wr_t)-1:0] lut_wr,
    input  logic [               NumChains-1:0] chain_ready,
    input  logic [NumChains-1:0][          1:0] bank_busy
);

  mtp_lut_wr_t bus;

  // Like the predistorter, a chain holds ready low while the bank named on the bus is in use
  always_comb begin
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      lut_wr_ready[ch] = chain_ready[ch] && !bank_busy[ch][bus.bank];
    end
  end

  assign lut_wr = bus;

  mtp_lut_wr_merge #(
      .NumChains(NumChains)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .import_valid (import_valid),
      .import_ready (import_ready),
      .import_wr    (import_wr),
      .manager_valid(manager_valid),
      .manager_ready(manager_ready),
      .manager_wr   (manager_wr),
      .lut_wr_valid (lut_wr_valid),
      .lut_wr_ready (lut_wr_ready),
      .lut_wr       (bus)
  );

endmodule
