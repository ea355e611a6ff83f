// Capture memory arbiter for the two writers and the two readers.
// A writer whose FIFO level has reached the warning line is urgent and is
// granted ahead of everything, the fuller writer first and the reference writer
// on a tie. Otherwise the requesters that are within their grant budget for the
// current window share the memory in a weighted round robin driven by credits.
module mtp_cap_arb
  import mtp_pkg::*;
#(
    parameter int unsigned FifoDepth = 4,
    parameter int unsigned WarnFree = 1,
    localparam int unsigned LevelW = $clog2(FifoDepth + 1)
) (
    input  logic                             clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_arb_cfg_t                     arb_cfg,
    input  logic         [       LevelW-1:0] ref_level,
    input  logic         [       LevelW-1:0] fb_level,
    input  logic                             ref_push,
    input  logic                             fb_push,
    input  logic                             adapt_valid,
    input  logic                             exp_valid,
    output logic         [CapRequesters-1:0] grant
);

  localparam int unsigned PtrW = $clog2(CapRequesters);
  localparam int unsigned PushGap = 4;
  localparam int unsigned QuietW = $clog2(PushGap + 1);
  localparam logic [QuietW-1:0] QuietCycles = QuietW'(PushGap);
  localparam logic [ArbWindowW-1:0] WindowMin = ArbWindowW'(256);
  localparam logic [ArbWindowW-1:0] WindowMax = ArbWindowW'(4096);
  localparam logic [LevelW-1:0] UrgentLevel = LevelW'(FifoDepth - WarnFree);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(FifoDepth);

  logic [ArbWindowW-1:0] win_count_q;
  logic [CapRequesters-1:0][ArbBudgetW-1:0] used_q;
  logic [CapRequesters-1:0][ArbWeightW-1:0] credit_q;
  logic [PtrW-1:0] ptr_q;
  logic [QuietW-1:0] ref_quiet_q;
  logic [QuietW-1:0] fb_quiet_q;

  logic [ArbWindowW-1:0] window_len;
  logic window_last;
  logic [CapRequesters-1:0] req;
  logic ref_urgent;
  logic fb_urgent;
  logic any_urgent;
  logic ref_tail;
  logic fb_tail;
  logic [CapRequesters-1:0] urgent_grant;
  logic [CapRequesters-1:0] blocked;
  logic [CapRequesters-1:0] candidate;
  logic [CapRequesters-1:0] with_credit;
  logic [CapRequesters-1:0] pool;
  logic new_round;
  logic [PtrW-1:0] winner;
  logic rr_grant;
  logic [CapRequesters-1:0][ArbWeightW-1:0] weight_eff;

  // Window length
  always_comb begin
    if (arb_cfg.window < WindowMin) begin
      window_len = WindowMin;
    end else if (arb_cfg.window > WindowMax) begin
      window_len = WindowMax;
    end else begin
      window_len = arb_cfg.window;
    end
  end

  assign window_last = win_count_q >= window_len - 1'b1;

  // Requests
  assign req[ReqRef] = ref_level != '0;
  assign req[ReqFb] = fb_level != '0;
  assign req[ReqAdapt] = adapt_valid;
  assign req[ReqExport] = exp_valid;

  // Deadline first
  assign ref_urgent = ref_level >= UrgentLevel;
  assign fb_urgent = fb_level >= UrgentLevel;
  assign any_urgent = ref_urgent || fb_urgent;

  always_comb begin
    urgent_grant = '0;
    if (ref_urgent && (!fb_urgent || ref_level >= fb_level)) begin
      urgent_grant[ReqRef] = 1'b1;
    end else if (fb_urgent) begin
      urgent_grant[ReqFb] = 1'b1;
    end
  end

  // Writer tails
  // A writer that has not pushed for PushGap cycles has stopped or slowed below full rate.
  // Its budget is waived then, because a budget of 0 would otherwise strand its last words.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_quiet_q <= QuietCycles;
      fb_quiet_q  <= QuietCycles;
    end else begin
      if (ref_push) begin
        ref_quiet_q <= '0;
      end else if (ref_quiet_q != QuietCycles) begin
        ref_quiet_q <= ref_quiet_q + 1'b1;
      end
      if (fb_push) begin
        fb_quiet_q <= '0;
      end else if (fb_quiet_q != QuietCycles) begin
        fb_quiet_q <= fb_quiet_q + 1'b1;
      end
    end
  end

  assign ref_tail = ref_quiet_q == QuietCycles;
  assign fb_tail  = fb_quiet_q == QuietCycles;

  // Bandwidth regulator
  always_comb begin
    for (int unsigned r = 0; r < CapRequesters; r++) begin
      blocked[r] = used_q[r] >= arb_cfg.budget[r];
    end
    if (ref_tail) begin
      blocked[ReqRef] = 1'b0;
    end
    if (fb_tail) begin
      blocked[ReqFb] = 1'b0;
    end
  end

  assign candidate = req & ~blocked;

  always_comb begin
    for (int unsigned r = 0; r < CapRequesters; r++) begin
      weight_eff[r] = (arb_cfg.weight[r] == '0) ? ArbWeightW'(1) : arb_cfg.weight[r];
      with_credit[r] = candidate[r] && (credit_q[r] != '0);
    end
  end

  // Weighted round robin
  assign new_round = with_credit == '0;
  assign pool = new_round ? candidate : with_credit;
  assign rr_grant = !any_urgent && (candidate != '0);

  always_comb begin
    logic found;
    logic [PtrW-1:0] index;
    found  = 1'b0;
    winner = ptr_q;
    for (int unsigned offset = 0; offset < CapRequesters; offset++) begin
      index = ptr_q + PtrW'(offset);
      if (!found && pool[index]) begin
        found  = 1'b1;
        winner = index;
      end
    end
  end

  always_comb begin
    grant = '0;
    if (any_urgent) begin
      grant = urgent_grant;
    end else if (rr_grant) begin
      grant[winner] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      ptr_q <= '0;
    end else if (rr_grant) begin
      if (new_round) begin
        credit_q <= weight_eff;
        credit_q[winner] <= weight_eff[winner] - 1'b1;
      end else begin
        credit_q[winner] <= credit_q[winner] - 1'b1;
      end
      ptr_q <= winner + 1'b1;
    end
  end

  // Window and grant counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= '0;
      used_q <= '0;
    end else if (window_last) begin
      win_count_q <= '0;
      used_q <= '0;
    end else begin
      win_count_q <= win_count_q + 1'b1;
      for (int unsigned r = 0; r < CapRequesters; r++) begin
        if (grant[r]) begin
          used_q[r] <= used_q[r] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_ref_urgent_served :
  assert property (@(posedge clk) disable iff (!rst_n) ref_urgent && !grant[ReqRef] |=> grant[ReqRef]);

  a_fb_urgent_served :
  assert property (@(posedge clk) disable iff (!rst_n) fb_urgent && !grant[ReqFb] |=> grant[ReqFb]);

  a_ref_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ref_level <= UrgentLevel);

  a_fb_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fb_level <= UrgentLevel);

  a_ref_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ref_push |-> ref_level < FullLevel);

  a_fb_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fb_push |-> fb_level < FullLevel);

  a_ref_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) grant[ReqRef] && blocked[ReqRef] |-> ref_urgent);

  a_fb_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) grant[ReqFb] && blocked[ReqFb] |-> fb_urgent);

  a_adapt_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant[ReqAdapt] && blocked[ReqAdapt]));

  a_exp_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant[ReqExport] && blocked[ReqExport]));

  // Grant progress
  // A reader that keeps requesting within its budget is granted by its 50th cycle, and a
  // writer with words in its FIFO by its 115th.
  localparam int unsigned ReaderBound = 50;
  localparam int unsigned WriterBound = 115;
  localparam int unsigned WaitW = $clog2(WriterBound);

  logic [CapRequesters-1:0] waiting;
  logic [CapRequesters-1:0][WaitW-1:0] wait_q;

  always_comb begin
    for (int unsigned r = 0; r < CapRequesters; r++) begin
      waiting[r] = req[r] && !grant[r];
    end
    waiting[ReqAdapt]  = waiting[ReqAdapt] && !blocked[ReqAdapt];
    waiting[ReqExport] = waiting[ReqExport] && !blocked[ReqExport];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned r = 0; r < CapRequesters; r++) begin
        wait_q[r] <= waiting[r] ? wait_q[r] + 1'b1 : '0;
      end
    end
  end

  for (genvar r = 0; r < CapRequesters; r++) begin : g_progress
    localparam int unsigned Bound = (r == ReqRef || r == ReqFb) ? WriterBound : ReaderBound;

    a_granted_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) waiting[r] |-> wait_q[r] < WaitW'(Bound - 1));
  end
`endif

endmodule
