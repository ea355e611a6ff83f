// Adaptation job scheduler. Each chain has an interval timer in units of 16 clocks,
// and due chains are served in round robin by starting a capture on the observation
// path. A capture that kept its slot becomes a job for the coefficient manager through
// a queue of one, and the chain stays busy until the manager ends that job. The job
// carries a flag for any abort cause its chain met after the capture started. The
// partner of a wide pair adapts as part of its lead, so it is never enabled here.
module mtp_cfg_sched
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4,
    parameter type job_t = mtp_job_t
) (
    input logic clk,
    // The disable iff of the assertions samples rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only the chain enables, the adaptation fields and the capture length are used
    /* verilator lint_off UNUSEDSIGNAL */
    input mtp_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CapLenW-1:0] eff_len,

    // Software requests
    input logic                 job_request,
    input logic [ChainIdxW-1:0] job_request_chain,
    input logic                 sw_cap_write,
    input logic                 sw_cap_start,
    input logic [ChainIdxW-1:0] sw_cap_chain,

    // Chain state
    input logic [NumChains-1:0] frozen,
    input logic [NumChains-1:0] hold,
    input logic [NumChains-1:0] pa_fault,
    input logic [NumChains-1:0] tx_change,

    // Observation path and capture memory
    output logic                 cap_start,
    output logic [ChainIdxW-1:0] cap_chain,
    input  logic                 cap_busy,
    input  logic                 cap_done,
    input  logic                 cap_fail,
    input  logic                 cap_discard,
    input  logic [ CapSlotW-1:0] cap_slot,
    input  logic [ CapSlots-1:0] slot_free,

    // Coefficient manager
    output logic                 job_valid,
    input  logic                 job_ready,
    output job_t                 job,
    output logic                 job_abort,
    input  logic                 job_end_valid,
    input  logic [ChainIdxW-1:0] job_end_chain,

    output logic [NumChains-1:0] adapt_enable,
    output logic [NumChains-1:0] in_flight,
    output logic                 queued,
    output logic [         31:0] cycles
);

  localparam int unsigned TickW = 4;
  localparam int unsigned TimerW = 24;
  localparam int unsigned OrderSumW = 6;
  localparam logic [OrderSumW-1:0] MaxOrderSum = OrderSumW'(MaxCoefs);

  typedef logic [TimerW-1:0] timer_t;

  logic [TickW-1:0] tick_count_q;
  logic tick;
  timer_t [NumChains-1:0] timer_q;
  logic [NumChains-1:0] enable_q;
  logic [NumChains-1:0] request_q;
  logic [NumChains-1:0] flight_q;
  logic [NumChains-1:0] orders_ok;
  logic [NumChains-1:0] ready_chain;
  logic [NumChains-1:0] due;
  logic [MaxChains-1:0] due_all;
  logic [MaxChains-1:0] request_all;
  logic [ChainIdxW-1:0] last_q;
  logic [ChainIdxW-1:0] pick;
  logic pick_found;
  logic start_now;
  logic start_q;
  logic [ChainIdxW-1:0] start_chain_q;
  logic own_q;
  logic [ChainIdxW-1:0] own_chain_q;
  logic own_software_q;
  logic queue_valid_q;
  job_t queue_q;
  logic [31:0] now_q;
  logic [NumChains-1:0][31:0] stamp_q;
  logic [31:0] cycles_q;
  logic [CapLenW-1:0] len_wanted;
  logic slot_available;
  logic own_end;
  logic own_kept;
  logic [MaxChains-1:0] abort_cause_all;
  logic job_tracked;
  logic abort_seen;
  logic abort_q;

  // Chain eligibility
  always_comb begin
    for (int unsigned ch = 0; ch < NumChains; ch++) begin
      logic [OrderSumW-1:0] sum;
      sum = '0;
      for (int unsigned b = 0; b < DpdBranches; b++) begin
        sum = sum + OrderSumW'(cfg.chain[ch].adapt.order[b]);
      end
      orders_ok[ch] = (sum != '0) && (sum <= MaxOrderSum);
      adapt_enable[ch] = cfg.chain[ch].enable && cfg.chain[ch].adapt.enable &&
          !(((ch % 2) == 1) && (ch < 2 * mtp_cfg_reg_pkg::pair_count(NumChains)) &&
          cfg.chain[ch].wide);
      // The timer is loaded in the clock after the enable rises, so that clock is not due
      ready_chain[ch] = adapt_enable[ch] && enable_q[ch] && !frozen[ch] && !pa_fault[ch] &&
          !flight_q[ch] && orders_ok[ch];
      due[ch] = ready_chain[ch] && (request_q[ch] || (!hold[ch] && (timer_q[ch] == '0)));
    end
  end

  // Round robin from the chain after the last one served
  always_comb begin
    due_all = '0;
    request_all = '0;
    due_all[NumChains-1:0] = due;
    request_all[NumChains-1:0] = request_q;
  end

  always_comb begin
    pick = last_q;
    pick_found = 1'b0;
    for (int unsigned step = 1; step <= NumChains; step++) begin
      logic [ChainIdxW:0] index;
      index = (ChainIdxW + 1)'(last_q) + (ChainIdxW + 1)'(step);
      if (index >= (ChainIdxW + 1)'(NumChains)) index = index - (ChainIdxW + 1)'(NumChains);
      if (!pick_found && due_all[index[ChainIdxW-1:0]]) begin
        pick = index[ChainIdxW-1:0];
        pick_found = 1'b1;
      end
    end
  end

  // Capture start conditions
  assign len_wanted = (cfg.obs.cap_len == 2'd3) ? 2'd2 : cfg.obs.cap_len;
  assign slot_available = |slot_free;
  assign start_now = pick_found && !cap_busy && !own_q && !start_q && !sw_cap_write &&
      !sw_cap_start && !queue_valid_q && slot_available && (eff_len == len_wanted);

  // Outcome of our own capture, a failure without done means no slot was found
  assign own_end = own_q && (cap_done || cap_fail);
  assign own_kept = own_q && cap_done;

  // Interval prescaler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  assign tick = (tick_count_q == '1);

  // Timers and software requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q   <= '0;
      enable_q  <= '0;
      request_q <= '0;
    end else begin
      enable_q <= adapt_enable;
      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        if ((adapt_enable[ch] && !enable_q[ch]) ||
            (job_end_valid && (job_end_chain == ChainIdxW'(ch)))) begin
          timer_q[ch] <= cfg.chain[ch].adapt.interval;
        end else if (tick && (timer_q[ch] != '0)) begin
          timer_q[ch] <= timer_q[ch] - 1'b1;
        end

        if (!adapt_enable[ch] || frozen[ch]) begin
          request_q[ch] <= 1'b0;
        end else if (job_request && (job_request_chain == ChainIdxW'(ch))) begin
          request_q[ch] <= 1'b1;
        end else if (own_kept && (own_chain_q == ChainIdxW'(ch))) begin
          request_q[ch] <= 1'b0;
        end
      end
    end
  end

  // Capture start, one clock after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q        <= 1'b0;
      start_chain_q  <= '0;
      last_q         <= ChainIdxW'(NumChains - 1);
      own_q          <= 1'b0;
      own_chain_q    <= '0;
      own_software_q <= 1'b0;
      flight_q       <= '0;
    end else begin
      start_q <= start_now;
      if (start_now) begin
        start_chain_q  <= pick;
        last_q         <= pick;
        own_q          <= 1'b1;
        own_chain_q    <= pick;
        own_software_q <= request_all[pick];
      end else if (own_end) begin
        own_q <= 1'b0;
      end

      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        if (start_now && (pick == ChainIdxW'(ch))) begin
          flight_q[ch] <= 1'b1;
        end else if ((own_end && !cap_done && (own_chain_q == ChainIdxW'(ch))) ||
                     (job_end_valid && (job_end_chain == ChainIdxW'(ch)))) begin
          flight_q[ch] <= 1'b0;
        end
      end
    end
  end

  // The scheduler would win a start in the same clock as software, but it never meets one
  // because it decides nothing while a CAP_START write is on the bus or its pulse is out
  assign cap_start = start_q || sw_cap_start;
  assign cap_chain = start_q ? start_chain_q : sw_cap_chain;

  // Queue of one captured job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= 1'b0;
    end else if (own_kept) begin
      queue_valid_q <= 1'b1;
    end else if (job_ready) begin
      queue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (own_kept) begin
      queue_q.chain    <= own_chain_q;
      queue_q.slot     <= cap_slot;
      queue_q.cap_len  <= eff_len;
      queue_q.software <= own_software_q;
      queue_q.cap_fail <= cap_fail;
    end
  end

  assign in_flight = flight_q;
  assign job_valid = queue_valid_q;
  assign job = queue_q;
  assign queued = queue_valid_q;

  // Abort causes met by the capture or the queued job
  always_comb begin
    abort_cause_all = '0;
    abort_cause_all[NumChains-1:0] = tx_change | pa_fault | ~adapt_enable;
  end

  // At most one of the two exists, and both belong to own_chain_q. A discard restarts the
  // capture after the marker, so the causes before it no longer touch the samples we keep.
  assign job_tracked = own_q || queue_valid_q;
  assign abort_seen = job_tracked && abort_cause_all[own_chain_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (abort_seen) begin
      abort_q <= 1'b1;
    end else if (start_q || (own_q && cap_discard)) begin
      abort_q <= 1'b0;
    end
  end

  assign job_abort = abort_q;

  // Job length from its capture start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q    <= '0;
      stamp_q  <= '0;
      cycles_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        if (start_q && (start_chain_q == ChainIdxW'(ch))) stamp_q[ch] <= now_q;
      end
      for (int unsigned ch = 0; ch < NumChains; ch++) begin
        if (job_end_valid && (job_end_chain == ChainIdxW'(ch))) cycles_q <= now_q - stamp_q[ch];
      end
    end
  end

  assign cycles = cycles_q;

`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  // The queue is empty whenever a capture is started, so a kept capture always finds room
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) own_kept |-> !queue_valid_q);

  a_one_own_capture :
  assert property (@(posedge clk) disable iff (!rst_n) start_now |-> !own_q && !cap_busy);

  a_no_start_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_q && sw_cap_start));

  // A cause on the job's chain reaches the manager with the job, however long it waits
  a_abort_seen :
  assert property (@(posedge clk) disable iff (!rst_n) abort_seen |=> job_abort);

  a_abort_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_abort && !job_ready |=> job_abort);

  for (genvar ch = 0; ch < NumChains; ch++) begin : g_check
    a_end_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && (job_end_chain == ChainIdxW'(ch)) |-> flight_q[ch]);

    a_start_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_now && (pick == ChainIdxW'(ch)) |-> !flight_q[ch]);
  end

  a_end_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_end_valid |-> (32'(job_end_chain) < NumChains));
`endif

endmodule
