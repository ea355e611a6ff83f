// Layout top for the top level's own logic: reset synchronizer, reset tree and LUT write merge
module mtp_pnr_top_logic
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4,
    localparam int unsigned Units = 8,
    localparam int unsigned ChainLeaves = 6,
    localparam int unsigned TopLeaf = 7
) (
    input logic clk,
    input logic rst_n,

    // Reset leaves
    output logic [    Units-1:0]                  unit_rst_n,
    output logic [NumChains-1:0][ChainLeaves-1:0] chain_rst_n,

    // LUT write merge
    input  logic        [NumChains-1:0] import_valid,
    output logic        [NumChains-1:0] import_ready,
    input  mtp_lut_wr_t                 import_wr,
    input  logic                        manager_valid,
    output logic                        manager_ready,
    input  mtp_lut_wr_t                 manager_wr,
    output logic        [NumChains-1:0] lut_wr_valid,
    input  logic        [NumChains-1:0] lut_wr_ready,
    output mtp_lut_wr_t                 lut_wr
);

  logic rst_sync_n;

  // Reset
  mtp_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  mtp_rst_tree #(
      .Units      (Units),
      .Chains     (NumChains),
      .ChainLeaves(ChainLeaves)
  ) u_rst_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .release_n  (rst_sync_n),
      .unit_rst_n (unit_rst_n),
      .chain_rst_n(chain_rst_n)
  );

  // LUT writes, reset from the top level's own leaf as in mtp_dfe
  mtp_lut_wr_merge #(
      .NumChains(NumChains)
  ) u_lut_wr_merge (
      .clk          (clk),
      .rst_n        (unit_rst_n[TopLeaf]),
      .import_valid (import_valid),
      .import_ready (import_ready),
      .import_wr    (import_wr),
      .manager_valid(manager_valid),
      .manager_ready(manager_ready),
      .manager_wr   (manager_wr),
      .lut_wr_valid (lut_wr_valid),
      .lut_wr_ready (lut_wr_ready),
      .lut_wr       (lut_wr)
  );

endmodule
