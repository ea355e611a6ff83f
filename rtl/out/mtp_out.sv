// Output stage of one chain. Each rail of the sample pair is scaled by the
// output gain in Q2.14, rounded and saturated to 16 bits on its way to the DAC
// port. The gain and the chain enable are loaded when the commit marker arrives,
// and the enable then travels with each pair to the DAC port. A disabled chain
// drives zero with dac_valid low.
module mtp_out
  import mtp_pkg::*;
(
    input  logic                  clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_tx_pair_t          din,
    // Only the chain enable and the output slice are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_chain_cfg_t        chain_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [63:0] dac_data,
    output logic                  dac_valid,
    output logic           [ 1:0] out_sat_event
);

  localparam int unsigned Rails = 4;
  localparam int unsigned ProductW = 32;
  localparam int unsigned GainFracBits = 14;
  localparam int unsigned ScaleStages = 4;
  localparam int unsigned TailDepth = LatOut - ScaleStages;

  typedef logic signed [SampleW-1:0] rail_t;
  typedef logic signed [SampleW:0] factor_t;
  typedef logic signed [ProductW-1:0] product_t;

  localparam product_t RoundHalf = product_t'(1 << (GainFracBits - 1));
  localparam rail_t RailMax = rail_t'(2 ** (SampleW - 1) - 1);
  localparam rail_t RailMin = rail_t'(-(2 ** (SampleW - 1)));

  typedef struct packed {
    logic       valid;
    logic [1:0] sat;
    mtp_pair_t  pair;
  } dac_word_t;

  if (LatOut < ScaleStages) begin : g_depth_check
    $error("mtp_out: LatOut is shorter than the scaling pipeline");
  end

  // Held configuration
  // The ramp, the power detectors and PA protection will read the rest of the
  // output slice. Until they are built only the gain is used.
  /* verilator lint_off UNUSEDSIGNAL */
  mtp_out_cfg_t out_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cfg_q <= '0;
      enable_q  <= 1'b0;
    end else if (din.marker) begin
      out_cfg_q <= chain_cfg.out;
      enable_q  <= chain_cfg.enable;
    end
  end

  // Input register
  rail_t x_q[Rails];

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < Rails; r++) begin
      x_q[r] <= $signed(din.p[r*SampleW+:SampleW]);
    end
  end

  // Gain product
  // The product of a 16-bit rail and an unsigned 16-bit gain, rounding
  // constant included, always fits in 32 signed bits.
  product_t product_q       [Rails];
  logic     product_valid_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < Rails; r++) begin
      product_q[r] <= product_t'(factor_t'(x_q[r]) * $signed({1'b0, out_cfg_q.gain}));
    end
  end

  // Rounding
  product_t rounded_q       [Rails];
  logic     rounded_valid_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < Rails; r++) begin
      rounded_q[r] <= product_q[r] + RoundHalf;
    end
  end

  // Saturation
  product_t  scaled   [Rails];
  rail_t     limited  [Rails];
  logic      rail_sat [Rails];
  dac_word_t scaled_q;

  always_comb begin
    for (int unsigned r = 0; r < Rails; r++) begin
      scaled[r] = rounded_q[r] >>> GainFracBits;
      if (scaled[r] > product_t'(RailMax)) begin
        limited[r]  = RailMax;
        rail_sat[r] = 1'b1;
      end else if (scaled[r] < product_t'(RailMin)) begin
        limited[r]  = RailMin;
        rail_sat[r] = 1'b1;
      end else begin
        limited[r]  = rail_t'(scaled[r]);
        rail_sat[r] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
      rounded_valid_q <= 1'b0;
      scaled_q        <= '0;
    end else begin
      product_valid_q <= enable_q;
      rounded_valid_q <= product_valid_q;
      scaled_q.valid  <= rounded_valid_q;
      scaled_q.sat    <= '0;
      scaled_q.pair   <= '0;
      if (rounded_valid_q) begin
        scaled_q.sat  <= {rail_sat[3] | rail_sat[2], rail_sat[1] | rail_sat[0]};
        scaled_q.pair <= {limited[3], limited[2], limited[1], limited[0]};
      end
    end
  end

  // Alignment to the output latency
  dac_word_t dac_word;

  mtp_delay #(
      .data_t(dac_word_t),
      .Depth (TailDepth),
      .Reset (1'b1)
  ) u_tail (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (scaled_q),
      .q    (dac_word)
  );

  assign dac_data      = dac_word.pair;
  assign dac_valid     = dac_word.valid;
  assign out_sat_event = dac_word.sat;

`ifndef SYNTHESIS
  a_marker_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
      din.marker && chain_cfg.enable |-> ##LatOut dac_valid);

  a_marker_disables :
  assert property (@(posedge clk) disable iff (!rst_n)
      din.marker && !chain_cfg.enable |-> ##LatOut !dac_valid);

  a_valid_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_q |-> ##(LatOut-1) !dac_valid);

  a_zero_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !dac_valid |-> dac_data == '0);

  a_no_event_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !dac_valid |-> out_sat_event == '0);

  // The commit protocol keeps at most one marker in the whole transmit path
  a_single_marker :
  assert property (@(posedge clk) disable iff (!rst_n) din.marker |=> !din.marker [* (LatOut - 1)]);
`endif

endmodule
