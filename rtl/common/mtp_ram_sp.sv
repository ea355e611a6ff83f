// Single-port RAM wrapper, one access a clock, read data one clock later.
// Simulation uses a behavioural array. With SYNTHESIS defined, arrays above
// 4,096 bits map to the ASAP7 fakeram macro of the same size, with a flop copy
// of the last word read so that rdata holds across writes and idle cycles.
module mtp_ram_sp #(
    parameter int unsigned Width = 256,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

`ifdef SYNTHESIS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = Width * Depth > FlopLimitBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] words[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          words[addr] <= wdata;
        end else begin
          rdata <= words[addr];
        end
      end
    end

  end else begin : g_macro
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] held_rdata_q;
    logic read_done_q;

    if (Width == 256 && Depth == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (macro_rdata)
      );
    end else if (Width == 256 && Depth == 64) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (macro_rdata)
      );
    end else begin : g_no_macro
      $error("mtp_ram_sp: no ASAP7 macro for this Width and Depth");
    end

    // Hold the last read word
    // read_done_q has no reset because it only selects between two words
    // that are both undefined until the first read.
    always_ff @(posedge clk) begin
      read_done_q  <= en && !we;
      held_rdata_q <= rdata;
    end

    assign rdata = read_done_q ? macro_rdata : held_rdata_q;
  end

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk) en |-> 32'(addr) < Depth);
`endif

endmodule
