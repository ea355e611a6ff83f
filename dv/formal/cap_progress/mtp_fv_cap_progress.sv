// Grant progress of the capture arbiter inside the capture memory, with a free environment.
module mtp_fv_cap_progress
  import mtp_pkg::*;
#(
    localparam int unsigned Writers = 2
) (
    input logic                        clk,
    input mtp_arb_cfg_t                arb_cfg,
    input logic         [ CapLenW-1:0] cap_len,
    input logic                        ref_push_valid,
    input mtp_cap_req_t                ref_push,
    input logic                        fb_push_valid,
    input mtp_cap_req_t                fb_push,
    input logic                        adapt_req_valid,
    input mtp_cap_req_t                adapt_req,
    input logic                        exp_req_valid,
    input mtp_cap_req_t                exp_req,
    input logic                        alloc_valid,
    input logic                        cap_end_valid,
    input logic         [CapSlotW-1:0] cap_end_slot,
    input logic                        cap_end_keep,
    input logic                        hold_release_valid,
    input logic         [CapSlotW-1:0] hold_release_slot,
    input logic                        exp_acquire_valid,
    input logic         [CapSlotW-1:0] exp_acquire_slot,
    input logic                        exp_release_valid,
    input logic         [CapSlotW-1:0] exp_release_slot
);

  localparam int unsigned LevelW = 3;
  localparam int unsigned GapW = 2;
  localparam logic [LevelW-1:0] UrgentLevel = 3'd3;
  localparam int unsigned ReaderBound = 50;
  localparam int unsigned WriterBound = 115;
  localparam int unsigned QuietW = 3;
  localparam int unsigned Readers = 2;
  localparam int unsigned PtrW = 2;
  localparam int unsigned CountW = 8;
  localparam int unsigned SumW = 10;

  logic                        rst_n = 1'b0;

  logic                        adapt_req_ready;
  logic                        adapt_rsp_valid;
  mtp_cap_rsp_t                adapt_rsp;
  logic                        exp_req_ready;
  logic                        exp_rsp_valid;
  mtp_cap_rsp_t                exp_rsp;
  logic         [  LevelW-1:0] ref_level;
  logic         [  LevelW-1:0] fb_level;
  logic                        alloc_ok;
  logic         [CapSlotW-1:0] alloc_slot;
  logic                        exp_acquire_ok;
  logic         [CapSlots-1:0] slot_free;
  logic         [ CapLenW-1:0] eff_len;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  mtp_cap u_cap (
      .clk               (clk),
      .rst_n             (rst_n),
      .arb_cfg           (arb_cfg),
      .cap_len           (cap_len),
      .ref_push_valid    (ref_push_valid),
      .ref_push          (ref_push),
      .fb_push_valid     (fb_push_valid),
      .fb_push           (fb_push),
      .ref_level         (ref_level),
      .fb_level          (fb_level),
      .adapt_req_valid   (adapt_req_valid),
      .adapt_req_ready   (adapt_req_ready),
      .adapt_req         (adapt_req),
      .adapt_rsp_valid   (adapt_rsp_valid),
      .adapt_rsp         (adapt_rsp),
      .exp_req_valid     (exp_req_valid),
      .exp_req_ready     (exp_req_ready),
      .exp_req           (exp_req),
      .exp_rsp_valid     (exp_rsp_valid),
      .exp_rsp           (exp_rsp),
      .alloc_valid       (alloc_valid),
      .alloc_ok          (alloc_ok),
      .alloc_slot        (alloc_slot),
      .cap_end_valid     (cap_end_valid),
      .cap_end_slot      (cap_end_slot),
      .cap_end_keep      (cap_end_keep),
      .hold_release_valid(hold_release_valid),
      .hold_release_slot (hold_release_slot),
      .exp_acquire_valid (exp_acquire_valid),
      .exp_acquire_slot  (exp_acquire_slot),
      .exp_acquire_ok    (exp_acquire_ok),
      .exp_release_valid (exp_release_valid),
      .exp_release_slot  (exp_release_slot),
      .slot_free         (slot_free),
      .eff_len           (eff_len)
  );

  // Writer signals by index
  logic [      Writers-1:0]             push;
  logic [      Writers-1:0][LevelW-1:0] level;
  logic [      Writers-1:0]             writer_grant;
  logic [CapRequesters-1:0]             grant;

  assign push         = {fb_push_valid, ref_push_valid};
  assign level        = {fb_level, ref_level};
  assign grant        = u_cap.grant;
  assign writer_grant = {grant[ReqFb], grant[ReqRef]};

  // Push spacing
  // The other interface rules do not reach the arbiter. Leaving them out only adds behaviour.
  logic [Writers-1:0][GapW-1:0] push_gap_q = '0;

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < Writers; w++) begin
      if (push[w]) begin
        push_gap_q[w] <= 2'd3;
      end else if (push_gap_q[w] != '0) begin
        push_gap_q[w] <= push_gap_q[w] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < Writers; w++) begin
      assume (!push[w] || (rst_n && push_gap_q[w] == '0));
    end
  end

  // Level and deadline lemmas
  logic [Writers-1:0] urgent_wait_q = '0;

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < Writers; w++) begin
      urgent_wait_q[w] <= rst_n && level[w] >= UrgentLevel && !writer_grant[w];
    end
  end

  for (genvar w = 0; w < Writers; w++) begin : g_writer
    always_ff @(posedge clk) begin
      if (rst_n) begin
        lemma_level : assert (level[w] <= UrgentLevel);
        lemma_deadline : assert (!urgent_wait_q[w] || writer_grant[w]);
      end
    end
  end

  // Arbiter state read by the lemmas
  logic [CapRequesters-1:0][ArbWeightW-1:0] credit;
  logic [CapRequesters-1:0] blocked;
  logic [PtrW-1:0] ptr;
  logic new_round;
  logic [Readers-1:0] reader_valid;

  assign credit       = u_cap.u_arb.credit_q;
  assign blocked      = u_cap.u_arb.blocked;
  assign ptr          = u_cap.u_arb.ptr_q;
  assign new_round    = u_cap.u_arb.new_round && u_cap.u_arb.rr_grant;
  assign reader_valid = {exp_req_valid, adapt_req_valid};

  // Reader waits
  // Every cycle of a wait grants someone else. The lemmas split those grants into writer
  // grants, which the words pushed limit, and grants to the other reader, which its credit
  // at the start of the wait and the pointer limit. Together they give a wait of at most
  // 49 cycles, so a reader within budget is granted by its 50th cycle of requesting.
  for (genvar i = 0; i < Readers; i++) begin : g_reader
    localparam int unsigned Self = ReqAdapt + i;
    localparam int unsigned Other = ReqAdapt + 1 - i;

    logic waiting;
    logic own_credit;
    logic [PtrW-1:0] self_distance;
    logic [PtrW-1:0] other_distance;
    logic [SumW-1:0] grant_sum;
    logic [SumW-1:0] push_sum;

    logic [CountW-1:0] wait_q = '0;
    logic [Writers-1:0][CountW-1:0] writer_grants_q = '0;
    logic [Writers-1:0][CountW-1:0] pushes_q = '0;
    logic [Writers-1:0][LevelW-1:0] start_level_q = '0;
    logic [ArbWeightW-1:0] start_credit_q = '0;
    logic [CountW-1:0] before_q = '0;
    logic [CountW-1:0] renew_q = '0;
    logic [CountW-1:0] after_q = '0;
    logic had_credit_q = 1'b0;
    logic other_behind_q = 1'b0;

    assign waiting = rst_n && reader_valid[i] && !blocked[Self] && !grant[Self];
    assign own_credit = credit[Self] != '0;
    assign self_distance = PtrW'(Self) - ptr;
    assign other_distance = PtrW'(Other) - ptr;
    assign grant_sum = SumW'(writer_grants_q[0]) + SumW'(writer_grants_q[1]) + SumW'(before_q)
        + SumW'(renew_q) + SumW'(after_q);
    assign push_sum = SumW'(pushes_q[0]) + SumW'(pushes_q[1]);

    // Grants to the other reader are counted before we hold credit, in a new round, and
    // after, because each kind has its own limit.
    always_ff @(posedge clk) begin
      if (!waiting) begin
        wait_q <= '0;
        writer_grants_q <= '0;
        pushes_q <= '0;
        start_level_q <= '0;
        start_credit_q <= '0;
        before_q <= '0;
        renew_q <= '0;
        after_q <= '0;
        had_credit_q <= 1'b0;
        other_behind_q <= 1'b0;
      end else begin
        wait_q <= wait_q + 1'b1;
        if (wait_q == '0) begin
          start_level_q  <= level;
          start_credit_q <= credit[Other];
        end
        for (int unsigned w = 0; w < Writers; w++) begin
          writer_grants_q[w] <= writer_grants_q[w] + CountW'(writer_grant[w]);
          pushes_q[w] <= pushes_q[w] + CountW'(push[w]);
        end
        if (grant[Other]) begin
          if (new_round) begin
            renew_q <= renew_q + 1'b1;
          end else if (own_credit) begin
            after_q <= after_q + 1'b1;
          end else begin
            before_q <= before_q + 1'b1;
          end
        end
        if (own_credit || new_round) begin
          had_credit_q <= 1'b1;
        end
        if (grant[Other] && (own_credit || new_round)) begin
          other_behind_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        lemma_every_cycle : assert (grant_sum == SumW'(wait_q));
        lemma_writer_ref :
        assert (wait_q == '0 || writer_grants_q[0] + CountW'(level[0])
            == CountW'(start_level_q[0]) + pushes_q[0]);
        lemma_writer_fb :
        assert (wait_q == '0 || writer_grants_q[1] + CountW'(level[1])
            == CountW'(start_level_q[1]) + pushes_q[1]);
        lemma_start_level :
        assert (start_level_q[0] <= UrgentLevel && start_level_q[1] <= UrgentLevel);
        lemma_push_ref : assert (SumW'(pushes_q[0]) * 4 <= SumW'(wait_q) + SumW'(push_gap_q[0]));
        lemma_push_fb : assert (SumW'(pushes_q[1]) * 4 <= SumW'(wait_q) + SumW'(push_gap_q[1]));
        lemma_before :
        assert (wait_q == '0 || had_credit_q
            || before_q + CountW'(credit[Other]) == CountW'(start_credit_q));
        lemma_before_bound : assert (before_q <= CountW'(start_credit_q));
        lemma_keep_credit : assert (!had_credit_q || own_credit);
        lemma_no_credit_yet : assert (had_credit_q || (renew_q == '0 && after_q == '0));
        lemma_one_renew : assert (renew_q <= 1);
        lemma_one_after : assert (after_q <= 1 && (after_q == '0 || other_behind_q));
        lemma_behind : assert (!other_behind_q || (had_credit_q && other_distance > self_distance));
        reader_granted_in_time : assert (!waiting || wait_q < CountW'(ReaderBound - 1));
      end
    end
  end

  // Writer waits
  // A waiting writer is either not a candidate, which only the four cycles after each of
  // its pushes allow, or loses to someone else. The other writer is limited by its words,
  // a reader by its credit until we hold credit, and after that by the pointer, which can
  // pass us again only in a cycle where we are not a candidate.
  logic [Writers-1:0][QuietW-1:0] quiet;

  assign quiet[0] = u_cap.u_arb.ref_quiet_q;
  assign quiet[1] = u_cap.u_arb.fb_quiet_q;

  for (genvar w = 0; w < Writers; w++) begin : g_writer_wait
    localparam int unsigned Self = w;
    localparam int unsigned Peer = 1 - w;

    logic waiting;
    logic own_credit;
    logic candidate;
    logic [PtrW-1:0] self_distance;
    logic [SumW-1:0] grant_sum;

    logic [CountW-1:0] wait_q = '0;
    logic [CountW-1:0] idle_q = '0;
    logic [CountW-1:0] peer_grants_q = '0;
    logic [CountW-1:0] peer_turns_q = '0;
    logic [Writers-1:0][CountW-1:0] pushes_q = '0;
    logic [Writers-1:0][LevelW-1:0] start_level_q = '0;
    logic [Readers-1:0][ArbWeightW-1:0] start_credit_q = '0;
    logic [Readers-1:0][CountW-1:0] before_q = '0;
    logic [CountW-1:0] renew_q = '0;
    logic [CountW-1:0] after_q = '0;
    logic had_credit_q = 1'b0;

    assign waiting = rst_n && level[Self] != '0 && !grant[Self];
    assign own_credit = credit[Self] != '0;
    assign candidate = !blocked[Self];
    assign self_distance = PtrW'(Self) - ptr;
    assign grant_sum = SumW'(idle_q) + SumW'(peer_turns_q) + SumW'(before_q[0])
        + SumW'(before_q[1]) + SumW'(renew_q) + SumW'(after_q);

    always_ff @(posedge clk) begin
      if (!waiting) begin
        wait_q <= '0;
        idle_q <= '0;
        peer_grants_q <= '0;
        peer_turns_q <= '0;
        pushes_q <= '0;
        start_level_q <= '0;
        start_credit_q <= '0;
        before_q <= '0;
        renew_q <= '0;
        after_q <= '0;
        had_credit_q <= 1'b0;
      end else begin
        wait_q <= wait_q + 1'b1;
        if (wait_q == '0) begin
          start_level_q  <= level;
          start_credit_q <= {credit[ReqExport], credit[ReqAdapt]};
        end
        for (int unsigned v = 0; v < Writers; v++) begin
          pushes_q[v] <= pushes_q[v] + CountW'(push[v]);
        end
        peer_grants_q <= peer_grants_q + CountW'(writer_grant[Peer]);
        if (!candidate) begin
          idle_q <= idle_q + 1'b1;
        end else if (writer_grant[Peer]) begin
          peer_turns_q <= peer_turns_q + 1'b1;
        end else if (new_round) begin
          renew_q <= renew_q + 1'b1;
        end else if (own_credit) begin
          after_q <= after_q + 1'b1;
        end else begin
          for (int unsigned i = 0; i < Readers; i++) begin
            if (grant[ReqAdapt+i]) begin
              before_q[i] <= before_q[i] + 1'b1;
            end
          end
        end
        if (own_credit || new_round) begin
          had_credit_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        lemma_every_cycle : assert (grant_sum == SumW'(wait_q));
        lemma_quiet : assert (quiet[Self] <= QuietW'(4));
        lemma_own_level :
        assert (wait_q == '0
            || SumW'(level[Self]) == SumW'(start_level_q[Self]) + SumW'(pushes_q[Self]));
        lemma_peer_level :
        assert (wait_q == '0 || SumW'(peer_grants_q) + SumW'(level[Peer])
            == SumW'(start_level_q[Peer]) + SumW'(pushes_q[Peer]));
        lemma_start_level :
        assert (start_level_q[0] <= UrgentLevel && start_level_q[1] <= UrgentLevel);
        lemma_peer_turns : assert (peer_turns_q <= peer_grants_q);
        lemma_peer_push :
        assert (SumW'(pushes_q[Peer]) * 4 <= SumW'(wait_q) + SumW'(push_gap_q[Peer]));
        lemma_idle :
        assert (SumW'(idle_q) + 4 - SumW'(quiet[Self]) <= (SumW'(pushes_q[Self]) + 1) * 4);
        lemma_before_adapt : assert (before_q[0] <= CountW'(start_credit_q[0]));
        lemma_before_export : assert (before_q[1] <= CountW'(start_credit_q[1]));
        lemma_before_credit :
        assert (wait_q == '0 || had_credit_q
            || (before_q[0] + CountW'(credit[ReqAdapt]) <= CountW'(start_credit_q[0])
            && before_q[1] + CountW'(credit[ReqExport]) <= CountW'(start_credit_q[1])));
        lemma_keep_credit : assert (!had_credit_q || own_credit);
        lemma_no_credit_yet : assert (had_credit_q || (renew_q == '0 && after_q == '0));
        lemma_one_renew : assert (renew_q <= 1);
        lemma_pointer : assert (SumW'(after_q) + SumW'(self_distance) <= 3 + 3 * SumW'(idle_q));
        writer_granted_in_time : assert (!waiting || wait_q < CountW'(WriterBound - 1));
      end
    end
  end

endmodule
