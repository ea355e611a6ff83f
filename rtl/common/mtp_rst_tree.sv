// Registered reset distribution behind the reset synchronizer
//
// Every flop of the tree is cleared by the block reset itself, so an assertion reaches
// every leaf at once. The release enters from the synchronizer and passes one branch
// flop and one leaf flop, so every leaf rises on the same clock, the second after the
// synchronizer output. Each shared unit has a branch with one leaf, and each chain a
// branch with one leaf per chain unit.
module mtp_rst_tree #(
    parameter int unsigned Units = 1,
    parameter int unsigned Chains = 1,
    parameter int unsigned ChainLeaves = 1
) (
    input logic clk,
    input logic rst_n,
    input logic release_n,

    output logic [ Units-1:0]                  unit_rst_n,
    output logic [Chains-1:0][ChainLeaves-1:0] chain_rst_n
);

  logic [Units-1:0] unit_branch_q;
  logic [Chains-1:0] chain_branch_q;
  // Some leaves feed port logic as data, and the assertions sample them all
  /* verilator lint_off SYNCASYNCNET */
  logic [Units-1:0] unit_leaf_q;
  logic [Chains-1:0][ChainLeaves-1:0] chain_leaf_q;
  /* verilator lint_on SYNCASYNCNET */

  // Shared units
  for (genvar u = 0; u < Units; u++) begin : g_unit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unit_branch_q[u] <= 1'b0;
        unit_leaf_q[u]   <= 1'b0;
      end else begin
        unit_branch_q[u] <= release_n;
        unit_leaf_q[u]   <= unit_branch_q[u];
      end
    end
  end

  // Chains
  for (genvar c = 0; c < Chains; c++) begin : g_chain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_branch_q[c] <= 1'b0;
      end else begin
        chain_branch_q[c] <= release_n;
      end
    end

    for (genvar l = 0; l < ChainLeaves; l++) begin : g_leaf
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chain_leaf_q[c][l] <= 1'b0;
        end else begin
          chain_leaf_q[c][l] <= chain_branch_q[c];
        end
      end
    end
  end

  assign unit_rst_n  = unit_leaf_q;
  assign chain_rst_n = chain_leaf_q;

`ifndef SYNTHESIS
  a_leaves_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    (unit_rst_n == '0 || unit_rst_n == '1) && (chain_rst_n == '0 || chain_rst_n == '1)
    && (unit_rst_n[0] == chain_rst_n[0][0]));

  a_release_delay :
  assert property (@(posedge clk) disable iff (!rst_n) unit_rst_n[0] |-> $past(release_n, 2));
`endif

endmodule
