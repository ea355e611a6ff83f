// Every transmit event of a mapped chain feeds a 16-bit saturating counter, and a
// write to the counter clears it to the increment of that same cycle, so no event
// is lost. A wide pair counts both halves on its lead, and each event follows a mode
// change only once the marker has reached the unit that raises it. Interrupt sources
// latch in a raw register, are cleared by writing 1 to the status view, and drive irq
// through the enable mask.
module mtp_cfg_events
  import mtp_pkg::*;
  import mtp_cfg_reg_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    input logic rst_n,

    input mtp_event_t                 events,
    input logic       [MaxChains-1:0] partner,
    input logic       [MaxChains-1:0] partner_before,
    input logic       [  FlightW-1:0] flight,
    input logic                       cap_done,
    input logic                       cap_fail,
    input logic                       exp_done,
    input logic                       exp_error,
    input logic                       imp_done,
    input logic                       imp_error,
    input logic       [MaxChains-1:0] pa_fault_set,
    input logic                       job_done,
    input logic                       job_reject,
    input logic       [MaxChains-1:0] freeze_set,

    // Counter clear, one chain and counter per write
    input logic                       clear,
    input logic       [ChainIdxW-1:0] clear_chain,
    input event_idx_t                 clear_index,

    // Interrupt register writes
    input logic                  irq_status_write,
    input logic                  irq_enable_write,
    input logic [  ApbDataW-1:0] irq_wdata,
    input logic [ApbDataW/8-1:0] irq_strb,

    input  logic       [ ChainIdxW-1:0] read_chain,
    input  event_idx_t                  read_index,
    output logic       [          15:0] read_count,
    output logic       [IrqSources-1:0] irq_raw,
    output logic       [IrqSources-1:0] irq_enable,
    output logic                        irq
);

  localparam int unsigned CountW = 16;
  localparam logic [CountW:0] CountMax = {1'b0, {CountW{1'b1}}};
  // Two halves of up to 2 each
  localparam int unsigned IncrementW = 3;

  typedef logic [CountW-1:0] count_t;

  logic [MaxChains-1:0][EventsPerChain-1:0][1:0] own;
  logic [NumChains-1:0][EventsPerChain-1:0][IncrementW-1:0] increment;
  logic [MaxChains-1:0][CarriersPerChain-1:0] underflow;
  logic [EventsPerChain-1:0][MaxChains-1:0] counted_partner;
  count_t [NumChains-1:0][EventsPerChain-1:0] count_q;
  logic [IrqSources-1:0] raw_q;
  logic [IrqSources-1:0] enable_q;
  logic [IrqSources-1:0] raw_set;
  logic [IrqSources-1:0] raw_clear;
  logic [IrqSources-1:0] enable_next;

  // Increments of each chain's own events
  always_comb begin
    own = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      own[ch][EventUnderflow0] = {1'b0, events.underflow[ch][0]};
      own[ch][EventUnderflow1] = {1'b0, events.underflow[ch][1]};
      own[ch][EventSumSat] = {1'b0, events.sum_sat[ch]};
      own[ch][EventCfrMiss0] = {1'b0, events.cfr_miss[ch][0]};
      own[ch][EventCfrMiss1] = {1'b0, events.cfr_miss[ch][1]};
      own[ch][EventCfrMiss2] = {1'b0, events.cfr_miss[ch][2]};
      own[ch][EventClip] = {1'b0, events.clip[ch]};
      own[ch][EventHbSat] = {1'b0, events.hb_sat[ch]};
      own[ch][EventDpdSat] = events.dpd_sat[ch];
      own[ch][EventOutSat] = events.out_sat[ch];
    end
  end

  // Mode of the samples behind each event. The flight counter starts at FlightClocks in
  // the marker clock, so an event whose unit the marker has not reached yet still
  // belongs to the mode before it.
  always_comb begin
    for (int unsigned e = 0; e < EventsPerChain; e++) begin
      if (32'(flight) > FlightClocks - EventOffset[e]) counted_partner[e] = partner_before;
      else counted_partner[e] = partner;
    end
  end

  // The lead of a wide pair adds its partner's, and the partner counts nothing
  always_comb begin
    underflow = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      for (int unsigned e = 0; e < EventsPerChain; e++) begin
        increment[ch][e] = IncrementW'(own[ch][e]);
        if (counted_partner[e][ch]) increment[ch][e] = '0;
        else if ((ch % 2 == 0) && counted_partner[e][ch+1]) begin
          increment[ch][e] = IncrementW'(own[ch][e]) + IncrementW'(own[ch+1][e]);
        end
      end
      underflow[ch][0] = increment[ch][EventUnderflow0] != '0;
      underflow[ch][1] = increment[ch][EventUnderflow1] != '0;
    end
  end

  // Saturating counters
  for (genvar ch = 0; ch < NumChains; ch++) begin : g_chain
    for (genvar e = 0; e < EventsPerChain; e++) begin : g_event
      logic [CountW:0] sum;
      logic cleared;

      assign sum = {1'b0, count_q[ch][e]} + (CountW + 1)'(increment[ch][e]);
      assign cleared = clear && (clear_chain == ch) && (clear_index == e);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[ch][e] <= '0;
        end else if (cleared) begin
          count_q[ch][e] <= count_t'(increment[ch][e]);
        end else if (sum > CountMax) begin
          count_q[ch][e] <= '1;
        end else begin
          count_q[ch][e] <= sum[CountW-1:0];
        end
      end
    end
  end

  // Counter read
  always_comb begin
    read_count = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      if ((32'(read_chain) == ch) && (32'(read_index) < EventsPerChain)) begin
        read_count = count_q[ch][read_index];
      end
    end
  end

  // Interrupt sources
  always_comb begin
    raw_set = '0;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      for (int unsigned c = 0; c < CarriersPerChain; c++) begin
        raw_set[IrqUnderflow+ch*CarriersPerChain+c] = underflow[ch][c];
      end
    end
    raw_set[IrqCapDone]  = cap_done;
    raw_set[IrqCapFail]  = cap_fail;
    raw_set[IrqExpDone]  = exp_done;
    raw_set[IrqExpError] = exp_error;
    raw_set[IrqImpDone]  = imp_done;
    raw_set[IrqImpError] = imp_error;
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      raw_set[IrqPaFault+ch] = pa_fault_set[ch];
      raw_set[IrqFreeze+ch]  = freeze_set[ch];
    end
    raw_set[IrqJobDone]   = job_done;
    raw_set[IrqJobReject] = job_reject;
  end

  always_comb begin
    raw_clear   = '0;
    enable_next = enable_q;
    for (int unsigned b = 0; b < IrqSources; b++) begin
      if (irq_strb[b/8]) begin
        raw_clear[b] = irq_status_write && irq_wdata[b];
        if (irq_enable_write) enable_next[b] = irq_wdata[b];
      end
    end
  end

  // A source that fires in the cycle of its clear stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_q    <= '0;
      enable_q <= '0;
    end else begin
      raw_q    <= (raw_q & ~raw_clear) | raw_set;
      enable_q <= enable_next;
    end
  end

  assign irq_raw = raw_q;
  assign irq_enable = enable_q;
  assign irq = |(raw_q & enable_q);

`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NumChains; ch++) begin : g_check
    for (genvar e = 0; e < EventsPerChain; e++) begin : g_event
      // A counter never wraps
      a_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[ch][e] == '1) && !(clear && (clear_chain == ch) && (clear_index == e))
        |=> (count_q[ch][e] == '1));
    end
  end

  a_raw_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) (!irq_status_write) |=> ((raw_q & $past(
      raw_q
  )) == $past(
      raw_q
  )));
`endif

endmodule
