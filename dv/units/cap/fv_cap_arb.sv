// Formal harness of the capture arbiter with free readers, configuration and writer pushes.
// The arbiter is read with SYNTHESIS defined because Yosys takes only single-expression
// properties, so its concurrent assertions are restated here in that form.
module fv_cap_arb
  import mtp_pkg::*;
(
    input logic         clk,
    input mtp_arb_cfg_t arb_cfg,
    input logic         ref_push_request,
    input logic         fb_push_request,
    input logic         adapt_valid,
    input logic         exp_valid
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned LevelW = $clog2(FifoDepth + 1);
  localparam logic [LevelW-1:0] UrgentLevel = 3'd3;
  localparam logic [LevelW-1:0] FullLevel = 3'd4;

  logic rst_n = 1'b0;
  logic [1:0] ref_cooldown = '0;
  logic [1:0] fb_cooldown = '0;
  logic [LevelW-1:0] ref_level = '0;
  logic [LevelW-1:0] fb_level = '0;
  logic ref_push;
  logic fb_push;
  logic [CapRequesters-1:0] grant;
  logic ref_waiting = 1'b0;
  logic fb_waiting = 1'b0;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Writers push at most once in four cycles
  assign ref_push = rst_n && ref_push_request && ref_cooldown == '0;
  assign fb_push  = rst_n && fb_push_request && fb_cooldown == '0;

  always_ff @(posedge clk) begin
    if (ref_push) begin
      ref_cooldown <= 2'd3;
    end else if (ref_cooldown != '0) begin
      ref_cooldown <= ref_cooldown - 1'b1;
    end
    if (fb_push) begin
      fb_cooldown <= 2'd3;
    end else if (fb_cooldown != '0) begin
      fb_cooldown <= fb_cooldown - 1'b1;
    end
  end

  // FIFO levels
  always_ff @(posedge clk) begin
    if (rst_n) begin
      ref_level <= ref_level + LevelW'(ref_push) - LevelW'(grant[ReqRef]);
      fb_level  <= fb_level + LevelW'(fb_push) - LevelW'(grant[ReqFb]);
    end
  end

  mtp_cap_arb #(
      .FifoDepth(FifoDepth),
      .WarnFree (1)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_cfg    (arb_cfg),
      .ref_level  (ref_level),
      .fb_level   (fb_level),
      .ref_push   (ref_push),
      .fb_push    (fb_push),
      .adapt_valid(adapt_valid),
      .exp_valid  (exp_valid),
      .grant      (grant)
  );

  // Urgent writers left waiting in the previous cycle
  always_ff @(posedge clk) begin
    ref_waiting <= rst_n && ref_level >= UrgentLevel && !grant[ReqRef];
    fb_waiting  <= rst_n && fb_level >= UrgentLevel && !grant[ReqFb];
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      one_grant : assert ((grant & (grant - 1'b1)) == '0);
      ref_requested : assert (!grant[ReqRef] || ref_level != '0);
      fb_requested : assert (!grant[ReqFb] || fb_level != '0);
      adapt_requested : assert (!grant[ReqAdapt] || adapt_valid);
      exp_requested : assert (!grant[ReqExport] || exp_valid);
      ref_bound : assert (ref_level <= UrgentLevel);
      fb_bound : assert (fb_level <= UrgentLevel);
      ref_room : assert (!ref_push || ref_level < FullLevel);
      fb_room : assert (!fb_push || fb_level < FullLevel);
      ref_deadline : assert (!ref_waiting || grant[ReqRef]);
      fb_deadline : assert (!fb_waiting || grant[ReqFb]);
    end
  end

endmodule
