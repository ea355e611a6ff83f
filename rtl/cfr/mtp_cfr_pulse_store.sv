// Pulse store of one CFR stage: both pulse banks, each in its own single-port
// RAM, so the stage can read the active bank every clock while an import writes
// the other one. A row write is held back while the stage reports its bank busy
// or reads that bank in the same clock. The read row shows one clock after the
// read and holds until the next access of that bank. A fill reads row 0 of the
// other bank beside a read, for the stage's row-0 copy.
module mtp_cfr_pulse_store
  import mtp_pkg::*;
(
    input  logic                                  clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Stage read port
    input  logic                                  rd_valid,
    input  logic                                  rd_bank,
    input  logic          [$clog2(PulseRows)-1:0] rd_row,
    output logic          [        PulseRowW-1:0] rd_data,
    // Row-0 fill, never of the bank read in the same clock
    input  logic                                  fill_valid,
    input  logic                                  fill_bank,
    output logic          [        PulseRowW-1:0] fill_data,
    input  logic          [                  1:0] bank_busy,
    // Import write port
    input  logic                                  wr_valid,
    output logic                                  wr_ready,
    // The chain field is decoded before the store
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_pulse_wr_t                         wr
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Banks = 2;
  localparam int unsigned RamDepth = 64;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  logic wr_fire;
  logic [Banks-1:0] ram_en;
  logic [Banks-1:0] ram_we;
  logic [RamAddrW-1:0] ram_addr[Banks];
  logic [PulseRowW-1:0] ram_rdata[Banks];
  logic last_bank_q;
  logic fill_bank_q;
  logic accept_q;
  logic [Banks-1:0] rd_hit;
  logic [Banks-1:0] fill_hit;

  // Write admission
  // Writes are taken from the second clock out of reset, so rst_n stays out of the ready logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  assign wr_ready = accept_q && !bank_busy[wr.bank] && !(rd_valid && rd_bank == wr.bank) &&
      !(fill_valid && fill_bank == wr.bank);
  assign wr_fire = wr_valid && wr_ready;

  // Bank RAMs, 32 of the 64 rows used
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign rd_hit[b]   = rd_valid && rd_bank == b[0];
    assign fill_hit[b] = fill_valid && fill_bank == b[0];
    assign ram_we[b]   = wr_fire && wr.bank == b[0];
    assign ram_en[b]   = ram_we[b] || rd_hit[b] || fill_hit[b];
    assign ram_addr[b] = ram_we[b] ? RamAddrW'(wr.row) : rd_hit[b] ? RamAddrW'(rd_row) : '0;

    mtp_ram_sp #(
        .Width(PulseRowW),
        .Depth(RamDepth)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[b]),
        .we   (ram_we[b]),
        .addr (ram_addr[b]),
        .wdata(wr.data),
        .rdata(ram_rdata[b])
    );
  end

  // Read row select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_bank_q <= 1'b0;
      fill_bank_q <= 1'b0;
    end else begin
      if (rd_valid) begin
        last_bank_q <= rd_bank;
      end
      if (fill_valid) begin
        fill_bank_q <= fill_bank;
      end
    end
  end

  assign rd_data   = ram_rdata[last_bank_q];
  assign fill_data = ram_rdata[fill_bank_q];

`ifndef SYNTHESIS
  for (genvar b = 0; b < Banks; b++) begin : g_check
    a_no_write_busy_bank :
    assert property (@(posedge clk) disable iff (!rst_n) ram_we[b] |-> !bank_busy[b]);

    // A bank macro serves one access per clock
    a_one_access_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {ram_we[b], rd_hit[b], fill_hit[b]}
    ));
  end

  // The stage reads only a bank it reports busy, so an import can never change a row in play
  a_read_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> bank_busy[rd_bank]);

  a_fill_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> bank_busy[fill_bank]);

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !$isunknown({rd_bank, rd_row}));
`endif

endmodule
