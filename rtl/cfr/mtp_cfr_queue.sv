// Peak queue of one CFR stage. A decided peak waits here, first in first out,
// until the clock in which it is due, Lead clocks before its first row plays.
// The head then takes the lowest-numbered free generator, or leaves as a miss
// when none is free or when it was due earlier. A peak that meets a full queue
// with no head leaving is a miss at once.
module mtp_cfr_queue
  import mtp_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input  logic                        clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        push,
    input  logic                        push_lane,
    input  logic                        push_bank,
    input  logic    [   PulseHalfW-1:0] push_length,
    input  mtp_iq_t                     push_scale,
    input  logic    [CfrGenerators-1:0] gen_free,
    output logic    [CfrGenerators-1:0] alloc,
    output logic                        alloc_lane,
    output logic                        alloc_bank,
    output logic    [   PulseHalfW-1:0] alloc_length,
    output mtp_iq_t                     alloc_scale,
    output logic                        miss,
    output logic    [              1:0] bank_held
);

  localparam int unsigned Generators = CfrGenerators;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned WaitW = PulseHalfW;

  typedef struct packed {
    logic                  lane;
    logic                  bank;
    logic [PulseHalfW-1:0] length;
    mtp_iq_t               scale;
  } entry_t;

  // Incoming entry
  // The wait is the first index, 8 * ((127 - L) >> 3), at most 120 clocks.
  entry_t             incoming;
  logic   [WaitW-1:0] wait_in;

  assign wait_in         = (WaitW'(PulseCentre) - push_length) & ~WaitW'(7);
  assign incoming.lane   = push_lane;
  assign incoming.bank   = push_bank;
  assign incoming.length = push_length;
  assign incoming.scale  = push_scale;

  // Storage
  // Each entry counts down to the clock in which it is due, and an entry still
  // waiting behind the head after that clock is marked late.
  entry_t              mem_q      [Depth];
  logic   [ WaitW-1:0] wait_q     [Depth];
  logic   [ Depth-1:0] late_q;
  logic   [  PtrW-1:0] rd_ptr_q;
  logic   [  PtrW-1:0] wr_ptr_q;
  logic   [CountW-1:0] count_q;
  logic   [ Depth-1:0] valid_q;

  // Head
  entry_t              head;
  logic                head_valid;
  logic                due;
  logic                late;
  logic                leave;
  logic                bypass;
  logic                accept;
  logic                store;

  assign head       = count_q != '0 ? mem_q[rd_ptr_q] : incoming;
  assign head_valid = count_q != '0 || push;
  assign late       = count_q != '0 && late_q[rd_ptr_q];
  assign due        = head_valid && !late && (count_q != '0 ? wait_q[rd_ptr_q] : wait_in) == '0;
  assign leave      = due || late;
  assign bypass     = count_q == '0 && push && leave;
  assign accept     = push && (32'(count_q) < Depth || leave);
  assign store      = accept && !bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      valid_q  <= '0;
      late_q   <= '0;
      for (int k = 0; k < Depth; k++) begin
        wait_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < Depth; k++) begin
        if (wait_q[k] != '0) begin
          wait_q[k] <= wait_q[k] - 1'b1;
        end else begin
          late_q[k] <= 1'b1;
        end
      end
      if (leave && !bypass) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        if (!(store && wr_ptr_q == rd_ptr_q)) begin
          valid_q[rd_ptr_q] <= 1'b0;
        end
      end
      if (store) begin
        wr_ptr_q          <= wr_ptr_q + 1'b1;
        valid_q[wr_ptr_q] <= 1'b1;
        wait_q[wr_ptr_q]  <= wait_in == '0 ? '0 : wait_in - 1'b1;
        late_q[wr_ptr_q]  <= wait_in == '0;
      end
      count_q <= count_q + CountW'(store) - CountW'(leave && !bypass);
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      mem_q[wr_ptr_q] <= incoming;
    end
  end

  // Allocation
  logic [Generators-1:0] lower_free;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int g = 0; g < Generators; g++) begin
      lower_free[g] = seen;
      seen = seen || gen_free[g];
    end
  end

  assign alloc        = due ? gen_free & ~lower_free : '0;
  assign alloc_lane   = head.lane;
  assign alloc_bank   = head.bank;
  assign alloc_length = head.length;
  assign alloc_scale  = head.scale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss <= 1'b0;
    end else begin
      miss <= (push && !accept) || late || (due && gen_free == '0);
    end
  end

  // Banks of the waiting peaks
  always_comb begin
    bank_held = '0;
    for (int k = 0; k < Depth; k++) begin
      if (valid_q[k]) begin
        bank_held[mem_q[k].bank] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth);

  a_count_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(valid_q) == 32'(count_q));

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc));

  // A late entry is never the one that has just joined
  a_late_stored :
  assert property (@(posedge clk) disable iff (!rst_n) late |-> count_q != '0);
`endif

endmodule
