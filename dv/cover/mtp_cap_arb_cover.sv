// Cover points of the arbiter stages and window lengths
module mtp_cap_arb_cover
  import mtp_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          any_urgent,
    input logic                                          rr_grant,
    input logic         [CapRequesters-1:0]              grant,
    input logic         [CapRequesters-1:0][ArbBudgetW-1:0] used_q,
    input mtp_arb_cfg_t                                  arb_cfg,
    input logic                                          window_last,
    input logic         [   ArbWindowW-1:0]              window_len
);

  // A writer granted at or over its budget was let through by the tail waiver
  logic ref_waived;
  logic fb_waived;

  assign ref_waived = rr_grant && grant[ReqRef] && used_q[ReqRef] >= arb_cfg.budget[ReqRef];
  assign fb_waived  = rr_grant && grant[ReqFb] && used_q[ReqFb] >= arb_cfg.budget[ReqFb];

  c_arb_deadline_ref :
  cover property (@(posedge clk) disable iff (!rst_n) any_urgent && grant[ReqRef]);

  c_arb_deadline_fb :
  cover property (@(posedge clk) disable iff (!rst_n) any_urgent && grant[ReqFb]);

  c_arb_tail_ref :
  cover property (@(posedge clk) disable iff (!rst_n) ref_waived);

  c_arb_tail_fb :
  cover property (@(posedge clk) disable iff (!rst_n) fb_waived);

  c_arb_round_robin_ref :
  cover property (@(posedge clk) disable iff (!rst_n) rr_grant && grant[ReqRef] && !ref_waived);

  c_arb_round_robin_fb :
  cover property (@(posedge clk) disable iff (!rst_n) rr_grant && grant[ReqFb] && !fb_waived);

  c_arb_round_robin_adapt :
  cover property (@(posedge clk) disable iff (!rst_n) rr_grant && grant[ReqAdapt]);

  c_arb_round_robin_export :
  cover property (@(posedge clk) disable iff (!rst_n) rr_grant && grant[ReqExport]);

  c_arb_window_256 :
  cover property (@(posedge clk) disable iff (!rst_n) window_last && window_len == 13'd256);

  c_arb_window_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) window_last && window_len == 13'd4096);

endmodule

bind mtp_cap_arb mtp_cap_arb_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .any_urgent (any_urgent),
    .rr_grant   (rr_grant),
    .grant      (grant),
    .used_q     (used_q),
    .arb_cfg    (arb_cfg),
    .window_last(window_last),
    .window_len (window_len)
);
