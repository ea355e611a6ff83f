// Port recorder of the top-level testbench
module mtp_tb_recorder #(
    parameter int unsigned Width     = 66,
    parameter int unsigned Depth     = 65536,
    parameter int unsigned FileNameW = 2048
) (
    input  logic                 clk,
    input  logic [         31:0] cycle,
    input  logic [FileNameW-1:0] file_name,
    input  logic                 start,
    input  logic                 on_trigger,
    input  logic [         31:0] count,
    input  logic                 dump,
    input  logic                 trigger,
    input  logic [    Width-1:0] data,
    output logic                 busy,
    output logic [         31:0] recorded,
    output logic [         31:0] first_cycle
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic [Width-1:0] memory [Depth];
  logic [     31:0] length;
  logic             armed;
  logic             active;
  logic             take;

  // The recorder keeps running through a design reset, so its control state
  // starts from initial values instead of rst_n.
  initial begin
    armed       = 1'b0;
    active      = 1'b0;
    length      = '0;
    recorded    = '0;
    first_cycle = '1;
  end

  assign take = active || (armed && trigger);

  always @(posedge clk) begin
    if (start) begin
      armed       <= on_trigger && count != 0;
      active      <= !on_trigger && count != 0;
      length      <= count;
      recorded    <= '0;
      first_cycle <= '1;
    end else if (take) begin
      memory[recorded[AddrW-1:0]] <= data;
      if (recorded == 0) first_cycle <= cycle;
      recorded <= recorded + 32'd1;
      armed    <= 1'b0;
      active   <= recorded + 32'd1 != length;
    end
  end

  // Dump
  always @(posedge clk) begin
    if (dump && recorded != 0) $writememh(file_name, memory, 0, recorded[AddrW-1:0] - 1'b1);
  end

  assign busy = armed || active;

endmodule
