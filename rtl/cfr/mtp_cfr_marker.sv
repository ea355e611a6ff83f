// Commit marker position through a fixed delay, kept as a down-counter
module mtp_cfr_marker #(
    parameter int unsigned Depth = 200
) (
    input  logic clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic marker_in,
    output logic marker_out
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  localparam logic [CountW-1:0] LastCount = 1;

  logic [CountW-1:0] count_q;

  if (Depth < 1) begin : g_depth_check
    $error("mtp_cfr_marker: Depth must be at least 1");
  end

  // Clocks left until the marker leaves, zero when none is in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (marker_in) begin
      count_q <= CountW'(Depth);
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign marker_out = count_q == LastCount;

`ifndef SYNTHESIS
  // The commit protocol keeps at most one marker in the whole transmit path
  a_single_marker :
  assert property (@(posedge clk) disable iff (!rst_n) marker_in |-> count_q == '0);

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) marker_in |-> ##Depth marker_out);
`endif

endmodule
