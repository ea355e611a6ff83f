// Merges the LUT writes of the AXI import and of the coefficient manager onto the
// one LUT write bus of the chains, one transfer per clock. Priority alternates in
// every clock in which both sources are valid, so neither can starve the other
// even while the chain holds one of them off.
module mtp_lut_wr_merge
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4,
    parameter type wr_t = mtp_lut_wr_t
) (
    input logic clk,
    // The disable iff of the assertions samples rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Import, one valid per chain
    input  logic [NumChains-1:0] import_valid,
    output logic [NumChains-1:0] import_ready,
    input  wr_t                  import_wr,

    // Coefficient manager, chain in the payload
    input  logic manager_valid,
    output logic manager_ready,
    input  wr_t  manager_wr,

    // Chains
    output logic [NumChains-1:0] lut_wr_valid,
    input  logic [NumChains-1:0] lut_wr_ready,
    output wr_t                  lut_wr
);

  logic import_any;
  logic manager_first_q;
  logic grant_manager;
  logic bus_ready;

  assign import_any = |import_valid;
  assign grant_manager = manager_valid && (!import_any || manager_first_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      manager_first_q <= 1'b0;
    end else if (import_any && manager_valid) begin
      manager_first_q <= !manager_first_q;
    end
  end

  assign lut_wr = grant_manager ? manager_wr : import_wr;

  always_comb begin
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      lut_wr_valid[ch] = grant_manager ? (32'(manager_wr.chain) == ch) : import_valid[ch];
    end
  end

  // Ready is built apart from valid, so the chains' ready, which depends on the
  // payload, never appears to loop back into the grant
  always_comb begin
    bus_ready = 1'b0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      if (grant_manager ? (32'(manager_wr.chain) == ch) : import_valid[ch]) begin
        bus_ready |= lut_wr_ready[ch];
      end
    end
  end

  assign manager_ready = grant_manager && bus_ready;

  always_comb begin
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      import_ready[ch] = !grant_manager && lut_wr_ready[ch];
    end
  end

`ifndef SYNTHESIS
  a_one_chain :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lut_wr_valid));

  a_one_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(manager_ready && manager_valid && |(import_valid & import_ready)));

  a_manager_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    manager_valid && manager_ready |-> lut_wr == manager_wr);

  for (genvar ch = 0; ch < NumChains; ch++) begin : g_chain_check
    a_manager_chain :
    assert property (@(posedge clk) disable iff (!rst_n)
      manager_valid && manager_ready && 32'(manager_wr.chain) == ch |-> lut_wr_valid[ch]
      && lut_wr_ready[ch]);

    a_import_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
      import_valid[ch] && import_ready[ch] |-> lut_wr == import_wr && lut_wr_valid[ch]
      && lut_wr_ready[ch]);
  end

  // A manager write passed over while both wait is granted in the next clock
  a_manager_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    manager_valid && import_any && !grant_manager
    |=> !(manager_valid && import_any) || grant_manager);

  a_manager_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
    manager_valid |-> (32'(manager_wr.chain) < NumChains));
`endif

endmodule
