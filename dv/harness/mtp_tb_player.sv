// Carrier stream player of the top-level testbench
module mtp_tb_player #(
    parameter int unsigned Depth     = 65536,
    parameter int unsigned FileNameW = 2048
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [         31:0] cycle,
    input  logic [FileNameW-1:0] file_name,
    input  logic                 load_samples,
    input  logic                 load_gaps,
    input  logic                 start,
    input  logic                 repeat_samples,
    input  logic [         31:0] count,
    output logic [         31:0] tdata,
    output logic                 tvalid,
    input  logic                 tready,
    output logic                 busy,
    output logic [         31:0] accepted,
    output logic [         31:0] first_cycle
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic [31:0] samples       [Depth];
  logic        gaps          [Depth];
  logic [31:0] loaded_length;
  logic [31:0] length;
  logic [31:0] index;
  logic [31:0] next_index;
  logic        active;
  logic        skipping;
  logic        looping;

  // The loaded length outlives a design reset, like the memories.
  initial loaded_length = '0;

  // Memory loads
  always @(posedge clk) begin
    if (load_samples) loaded_length <= count;
    if (load_samples) $readmemh(file_name, samples);
    if (load_gaps) $readmemh(file_name, gaps);
  end

  assign next_index = index + 32'd1;

  // A gap bit of one holds tvalid low through one tready cycle before that
  // sample, which gives exactly one missed transfer opportunity per bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      skipping    <= 1'b0;
      looping     <= 1'b0;
      index       <= '0;
      length      <= '0;
      accepted    <= '0;
      first_cycle <= '1;
    end else if (start) begin
      active      <= loaded_length != 0;
      skipping    <= gaps[0];
      looping     <= repeat_samples;
      index       <= '0;
      length      <= loaded_length;
      accepted    <= '0;
      first_cycle <= '1;
    end else if (active) begin
      if (tvalid && tready) begin
        index    <= next_index;
        accepted <= accepted + 32'd1;
        if (accepted == 0) first_cycle <= cycle;
        if (next_index == length && looping) begin
          index    <= '0;
          skipping <= gaps[0];
        end else if (next_index == length) begin
          active   <= 1'b0;
          skipping <= 1'b0;
        end else begin
          skipping <= gaps[next_index[AddrW-1:0]];
        end
      end else if (skipping && tready) begin
        skipping <= 1'b0;
      end
    end
  end

  assign tvalid = active && !skipping;
  assign tdata  = samples[index[AddrW-1:0]];
  assign busy   = active;

endmodule
