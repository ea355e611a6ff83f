// 1R1W RAM wrapper, read data one clock later, old word on a same-address write.
// Simulation uses a behavioural array. With SYNTHESIS defined, arrays above
// 4,096 bits map to the ASAP7 fakeregfile macro of the same size, with a flop
// copy of the last word read so that rd_data holds between reads.
module mtp_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 128
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data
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
      if (wr_en) begin
        words[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= words[rd_addr];
      end
    end

  end else begin : g_macro
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] held_rdata_q;
    logic read_done_q;

    if (Width == 64 && Depth == 128) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({Width{1'b1}}),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(macro_rdata)
      );
    end else begin : g_no_macro
      $error("mtp_ram_1r1w: no ASAP7 macro for this Width and Depth");
    end

    // Hold the last read word
    // read_done_q has no reset because it only selects between two words
    // that are both undefined until the first read.
    always_ff @(posedge clk) begin
      read_done_q  <= rd_en;
      held_rdata_q <= rd_data;
    end

    assign rd_data = read_done_q ? macro_rdata : held_rdata_q;
  end

`ifndef SYNTHESIS
  a_wr_addr_in_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < Depth);

  a_rd_addr_in_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < Depth);
`endif

endmodule
