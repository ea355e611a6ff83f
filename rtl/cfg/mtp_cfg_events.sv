// Every transmit event of a mapped chain feeds a 16-bit saturating counter, and a
// write to the counter clears it to the increment of that same cycle, so no event
// is lost. Interrupt sources latch in a raw register, are cleared by writing 1 to
// the status view, and drive irq through the enable mask.
module mtp_cfg_events
  import mtp_pkg::*;
  import mtp_cfg_reg_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    input logic rst_n,

    input mtp_event_t                 events,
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

  typedef logic [CountW-1:0] count_t;

  logic [NumChains-1:0][EventsPerChain-1:0][1:0] increment;
  count_t [NumChains-1:0][EventsPerChain-1:0] count_q;
  logic [IrqSources-1:0] raw_q;
  logic [IrqSources-1:0] enable_q;
  logic [IrqSources-1:0] raw_set;
  logic [IrqSources-1:0] raw_clear;
  logic [IrqSources-1:0] enable_next;

  // Increments per chain
  always_comb begin
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      increment[ch] = '0;
      increment[ch][EventUnderflow0] = {1'b0, events.underflow[ch][0]};
      increment[ch][EventUnderflow1] = {1'b0, events.underflow[ch][1]};
      increment[ch][EventSumSat] = {1'b0, events.sum_sat[ch]};
      increment[ch][EventCfrMiss0] = {1'b0, events.cfr_miss[ch][0]};
      increment[ch][EventCfrMiss1] = {1'b0, events.cfr_miss[ch][1]};
      increment[ch][EventCfrMiss2] = {1'b0, events.cfr_miss[ch][2]};
      increment[ch][EventClip] = {1'b0, events.clip[ch]};
      increment[ch][EventHbSat] = {1'b0, events.hb_sat[ch]};
      increment[ch][EventDpdSat] = events.dpd_sat[ch];
      increment[ch][EventOutSat] = events.out_sat[ch];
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
        raw_set[IrqUnderflow+ch*CarriersPerChain+c] = events.underflow[ch][c];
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
