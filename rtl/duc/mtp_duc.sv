// Carrier upconverter of one chain.
// Each active carrier is sampled on the strobe, interpolated by three, mixed to its
// offset and scaled, and the two carriers are summed into one composite sample per
// clock. In the 400 MHz mode each half of the pair computes one lane of the wide
// stream from the lead's carrier samples, and the partner keeps its tready low. The
// commit marker travels with composite sample 3*k0, and the total depth is LatDuc
// clocks in every mode.
module mtp_duc
  import mtp_pkg::*;
#(
    parameter bit Partner = 1'b0
) (
    input  logic                                        clk,
    // The assertions sample rst_n, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Low with rst_n and released on the same clock, from its own reset leaf, so the port
    // logic uses this copy and rst_n drives reset pins only
    input  logic                                        out_of_reset,
    input  logic                                        strobe,
    input  logic                                        marker,
    // Only the chain enable, the wide bit and the carrier slices are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_chain_cfg_t                              chain_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [CarriersPerChain-1:0][31:0] car_tdata,
    input  logic           [CarriersPerChain-1:0]       car_tvalid,
    output logic           [CarriersPerChain-1:0]       car_tready,
    output mtp_tx_sample_t                              composite,
    output logic           [CarriersPerChain-1:0]       underflow_event,
    output logic                                        sum_sat_event
);

  localparam int unsigned CarrierLatency = 13;
  localparam int unsigned PadDepth = LatDuc - CarrierLatency - 2;
  localparam int unsigned SumW = SampleW + 1;

  typedef logic signed [SumW-1:0] sum_t;

  typedef struct packed {
    sum_t q;
    sum_t i;
  } sum_iq_t;

  if (PadDepth < 1) begin : g_pad_check
    $error("mtp_duc: LatDuc %0d is shorter than the pipeline", LatDuc);
  end

  mtp_carrier_cfg_t [CarriersPerChain-1:0] carrier_cfg;
  logic             [CarriersPerChain-1:0] active_q;
  logic             [CarriersPerChain-1:0] active_now;
  logic                                    wide_q;
  logic                                    wide_now;
  logic                                    follower;
  logic             [CarriersPerChain-1:0] take;
  mtp_iq_t          [CarriersPerChain-1:0] carrier_in;
  mtp_iq_t          [CarriersPerChain-1:0] carrier_out;
  logic             [          LatDuc-1:1] marker_q;
  sum_iq_t                                 carrier_sum;
  mtp_iq_t                                 total;
  mtp_iq_t                                 total_q;
  logic                                    total_sat_q;
  mtp_iq_t                                 pad_q       [PadDepth];
  logic             [        PadDepth-1:0] pad_sat_q;

  // Carrier activity, with the chain enable folded into each carrier enable
  always_comb begin
    for (int unsigned c = 0; c < CarriersPerChain; c++) begin
      carrier_cfg[c] = chain_cfg.carrier[c];
      carrier_cfg[c].enable = chain_cfg.enable && chain_cfg.carrier[c].enable;
      active_now[c] = marker ? carrier_cfg[c].enable : active_q[c];
    end
  end

  assign wide_now = marker ? chain_cfg.wide : wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      wide_q   <= 1'b0;
    end else if (marker) begin
      for (int unsigned c = 0; c < CarriersPerChain; c++) begin
        active_q[c] <= carrier_cfg[c].enable;
      end
      wide_q <= chain_cfg.wide;
    end
  end

  // Carrier ports. The partner of a wide pair sees the lead's transfers and takes the
  // same samples, but keeps its own tready low and leaves underflows to the lead.
  assign follower = Partner && wide_now;

  always_comb begin
    for (int unsigned c = 0; c < CarriersPerChain; c++) begin
      take[c] = out_of_reset && strobe && active_now[c] && car_tvalid[c];
      car_tready[c] = out_of_reset && strobe && active_now[c] && !follower;
      carrier_in[c] = take[c] ? mtp_iq_t'(car_tdata[c]) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underflow_event <= '0;
    end else begin
      underflow_event <= (strobe && !follower) ? (active_now & ~car_tvalid) : '0;
    end
  end

  // Carriers
  for (genvar c = 0; c < CarriersPerChain; c++) begin : g_carrier
    mtp_duc_carrier #(
        .Latency(CarrierLatency),
        .Partner(Partner)
    ) u_carrier (
        .clk   (clk),
        .rst_n (rst_n),
        .strobe(strobe),
        .marker(marker),
        .cfg   (carrier_cfg[c]),
        .wide  (chain_cfg.wide),
        .x     (carrier_in[c]),
        .g     (carrier_out[c])
    );
  end

  // Sum
  assign carrier_sum.i = sum_t'(carrier_out[0].i) + sum_t'(carrier_out[1].i);
  assign carrier_sum.q = sum_t'(carrier_out[0].q) + sum_t'(carrier_out[1].q);

  function automatic mtp_rail_t sat_rail(sum_t value);
    if (value > sum_t'(32767)) begin
      return 16'sd32767;
    end else if (value < sum_t'(-32768)) begin
      return -16'sd32768;
    end
    return mtp_rail_t'(value);
  endfunction

  assign total.i = sat_rail(carrier_sum.i);
  assign total.q = sat_rail(carrier_sum.q);

  // Padding to LatDuc, reset so that nothing reaches the output before sample 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
      total_sat_q <= 1'b0;
      pad_q <= '{default: '0};
      pad_sat_q <= '0;
      marker_q <= '0;
      composite <= '0;
      sum_sat_event <= 1'b0;
    end else begin
      total_q <= total;
      total_sat_q <= (carrier_sum.i != sum_t'(total.i)) || (carrier_sum.q != sum_t'(total.q));
      pad_q[0] <= total_q;
      pad_sat_q[0] <= total_sat_q;
      for (int unsigned i = 1; i < PadDepth; i++) begin
        pad_q[i] <= pad_q[i-1];
        pad_sat_q[i] <= pad_sat_q[i-1];
      end
      marker_q <= {marker_q[LatDuc-2:1], marker};
      composite.s <= pad_q[PadDepth-1];
      composite.marker <= marker_q[LatDuc-1];
      sum_sat_event <= pad_sat_q[PadDepth-1];
    end
  end

`ifndef SYNTHESIS
  a_tready_on_strobe :
  assert property (@(posedge clk) car_tready != '0 |-> strobe && rst_n);

  a_marker_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> strobe);

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> ##LatDuc composite.marker);

  // A one-bit history of this depth is cheap in simulation
  /* verilator lint_off TICKCOUNT */
  a_marker_origin :
  assert property (@(posedge clk) disable iff (!rst_n) composite.marker |-> $past(marker, LatDuc));
  /* verilator lint_on TICKCOUNT */

  a_underflow_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) underflow_event != '0 |-> $past(strobe));

  a_partner_silent :
  assert property (@(posedge clk) disable iff (!rst_n) follower |-> car_tready == '0);

  a_partner_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) follower |=> underflow_event == '0);
`endif

endmodule
