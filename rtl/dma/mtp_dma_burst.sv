// Splits a transfer into INCR bursts that end on 256-byte host boundaries
module mtp_dma_burst
  import mtp_pkg::*;
#(
    parameter int unsigned BeatsW = 13
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    // Bits [3:0] of the start address are ignored, so every burst is beat aligned.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxiAddrW-1:0] start_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  BeatsW-1:0] start_beats,
    input  logic                take,
    output logic                valid,
    output logic [AxiAddrW-1:0] addr,
    output logic [ AxiLenW-1:0] len
);

  localparam int unsigned BeatW = 4;
  localparam int unsigned RowW = 8;
  localparam int unsigned CountW = BeatW + 1;
  localparam logic [CountW-1:0] MaxBeats = CountW'(16);

  logic [AxiAddrW-1:BeatW] addr_q;
  logic [BeatsW-1:0] left_q;
  logic [CountW-1:0] to_boundary;
  logic [CountW-1:0] beats;

  assign to_boundary = MaxBeats - CountW'(addr_q[RowW-1:BeatW]);
  assign beats = (left_q < BeatsW'(to_boundary)) ? CountW'(left_q) : to_boundary;

  assign valid = left_q != '0;
  assign addr = {addr_q, BeatW'(0)};
  assign len = AxiLenW'(beats - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q <= '0;
      left_q <= '0;
    end else if (start) begin
      addr_q <= start_addr[AxiAddrW-1:BeatW];
      left_q <= start_beats;
    end else if (take && valid) begin
      // Every burst but the last ends on a row boundary, so the next one starts at row + 1.
      addr_q <= {addr_q[AxiAddrW-1:RowW] + 1'b1, (RowW - BeatW)'(0)};
      left_q <= left_q - BeatsW'(beats);
    end
  end

endmodule
