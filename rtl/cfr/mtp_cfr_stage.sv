// One CFR cancellation stage. The main path is a delay line of exactly Depth
// clocks in a 1R1W RAM that holds two samples per word. We write a word on every
// odd clock and read one on every even clock, then unpack it over two clocks,
// so each sample spends the same time in the stage. The stage takes its
// configuration slice when the commit marker reaches its input and holds it for
// the peak engine, which is not built yet.
module mtp_cfr_stage
  import mtp_pkg::*;
#(
    parameter int unsigned Index = 0,
    parameter int unsigned Depth = LatCfrStage
) (
    input  logic           clk,
    input  logic           rst_n,
    input  mtp_tx_sample_t din,
    // Only the stage count and this stage's own slice are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_cfr_cfg_t   cfr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtp_tx_sample_t dout,
    output logic           miss_event
);

  localparam int unsigned RamWords = 128;
  localparam int unsigned AddrW = $clog2(RamWords);

  // A sample taken on an even clock is read back Depth - 2 clocks later, from
  // the word written one clock after it. By then that word is ReadLag words
  // behind the write address.
  localparam int unsigned ReadLag = Depth / 2 - 1;

  if (Depth % 2 != 0 || Depth < 4 || ReadLag >= RamWords) begin : g_depth_check
    $error("mtp_cfr_stage: Depth must be even, at least 4 and fit the delay RAM");
  end

  // Held configuration
  // The peak engine will read these registers. Until it is built they have no load.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               enable_q;
  mtp_cfr_stage_cfg_t stage_cfg_q;
  logic               pulse_bank_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      stage_cfg_q  <= '0;
      pulse_bank_q <= 1'b0;
    end else if (din.marker) begin
      enable_q     <= 32'(cfr_cfg.stages) > Index;
      stage_cfg_q  <= cfr_cfg.stage[Index];
      pulse_bank_q <= cfr_cfg.pulse_bank;
    end
  end

  // Word phase and write address
  logic             odd_q;
  logic [AddrW-1:0] wr_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q     <= 1'b0;
      wr_addr_q <= '0;
    end else begin
      odd_q <= !odd_q;
      if (odd_q) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
    end
  end

  // Main-path delay RAM
  mtp_iq_t   early_q;
  mtp_pair_t wr_word;
  mtp_pair_t rd_word;
  mtp_iq_t   delayed_q;

  assign wr_word.s0 = early_q;
  assign wr_word.s1 = din.s;

  mtp_ram_1r1w #(
      .Width(64),
      .Depth(RamWords)
  ) u_delay_ram (
      .clk    (clk),
      .wr_en  (odd_q),
      .wr_addr(wr_addr_q),
      .wr_data(wr_word),
      .rd_en  (!odd_q),
      .rd_addr(wr_addr_q - AddrW'(ReadLag)),
      .rd_data(rd_word)
  );

  always_ff @(posedge clk) begin
    if (!odd_q) begin
      early_q <= din.s;
    end
    delayed_q <= odd_q ? rd_word.s0 : rd_word.s1;
  end

  // Marker
  logic marker_out;

  mtp_cfr_marker #(
      .Depth(Depth)
  ) u_marker (
      .clk       (clk),
      .rst_n     (rst_n),
      .marker_in (din.marker),
      .marker_out(marker_out)
  );

  // Fill after reset
  // The RAM holds no samples from before reset, so the stage passes zeros until the
  // first sample taken after reset reaches its output.
  localparam int unsigned FillW = $clog2(Depth + 1);

  logic [FillW-1:0] fill_q;
  logic             filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (!filled) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign filled      = fill_q == FillW'(Depth);

  assign dout.marker = marker_out;
  assign dout.s      = filled ? delayed_q : '0;

  // Without the peak engine no peak is qualified, so none can miss a generator.
  assign miss_event  = 1'b0;

endmodule
