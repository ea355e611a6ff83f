// Cover points of the CFR stage counts, misses and pulse bank swaps
module mtp_cfr_cover
  import mtp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input mtp_tx_sample_t                 din,
    input mtp_chain_cfg_t                 chain_cfg,
    input logic           [CfrStages-1:0] miss_event,
    input logic                           clip_event,
    input logic                           pulse_wr_valid,
    input mtp_pulse_wr_t                  pulse_wr
);

  localparam int unsigned AgeW = $clog2(LatCfr + 1);
  localparam logic [AgeW-1:0] Drained = AgeW'(LatCfr);

  // Bank in force, taken with the marker like the stages take it, and the bank that the
  // last swap left, which stays in use until the swap has passed the whole CFR
  logic bank_q;
  logic old_bank_q;
  logic [AgeW-1:0] since_swap_q;
  logic swap;

  assign swap = din.marker && chain_cfg.cfr.pulse_bank != bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q       <= 1'b0;
      old_bank_q   <= 1'b0;
      since_swap_q <= Drained;
    end else begin
      if (din.marker) bank_q <= chain_cfg.cfr.pulse_bank;
      if (swap) begin
        old_bank_q   <= bank_q;
        since_swap_q <= '0;
      end else if (since_swap_q != Drained) begin
        since_swap_q <= since_swap_q + 1'b1;
      end
    end
  end

  c_cfr_stages_0 :
  cover property (@(posedge clk) disable iff (!rst_n) din.marker && chain_cfg.cfr.stages == 2'd0);

  c_cfr_stages_1 :
  cover property (@(posedge clk) disable iff (!rst_n) din.marker && chain_cfg.cfr.stages == 2'd1);

  c_cfr_stages_2 :
  cover property (@(posedge clk) disable iff (!rst_n) din.marker && chain_cfg.cfr.stages == 2'd2);

  c_cfr_stages_3 :
  cover property (@(posedge clk) disable iff (!rst_n) din.marker && chain_cfg.cfr.stages == 2'd3);

  c_cfr_miss_to_clipper :
  cover property (@(posedge clk) disable iff (!rst_n) miss_event != '0 && chain_cfg.cfr.clip_enable);

  c_cfr_clip :
  cover property (@(posedge clk) disable iff (!rst_n) clip_event);

  c_cfr_pulse_swap_under_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      since_swap_q != Drained && pulse_wr_valid && pulse_wr.bank == old_bank_q);

endmodule

bind mtp_cfr mtp_cfr_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .din           (din),
    .chain_cfg     (chain_cfg),
    .miss_event    (miss_event),
    .clip_event    (clip_event),
    .pulse_wr_valid(pulse_wr_valid),
    .pulse_wr      (pulse_wr)
);
