// Triangle store of the solver, one complex single per word, in banks of the
// 128-word register-file macro so that it maps at any size.
module mtp_adapt_solve_mem #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 384
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data
);

  localparam int unsigned BankDepth = 128;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned Banks = (Depth + BankDepth - 1) / BankDepth;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned BankW = AddrW - BankAddrW;

  logic [Width-1:0] bank_data [Banks];
  logic [BankW-1:0] rd_bank_q;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    mtp_ram_1r1w #(
        .Width(Width),
        .Depth(BankDepth)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en && 32'(wr_addr[AddrW-1:BankAddrW]) == b),
        .wr_addr(wr_addr[BankAddrW-1:0]),
        .wr_data(wr_data),
        .rd_en  (rd_en && 32'(rd_addr[AddrW-1:BankAddrW]) == b),
        .rd_addr(rd_addr[BankAddrW-1:0]),
        .rd_data(bank_data[b])
    );
  end

  // The bank select only steers read data, so it needs no reset
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_bank_q <= rd_addr[AddrW-1:BankAddrW];
    end
  end

  assign rd_data = bank_data[rd_bank_q];

`ifndef SYNTHESIS
  a_wr_in_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < Depth);

  a_rd_in_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < Depth);
`endif

endmodule
