// The 16 correlator lanes with their operand selection. In a coarse pass the
// feedback of each step meets the reference of the same step delayed by the
// lane number, so lane k sees lag 16q + k. In a fine pass every lane takes the
// delayed feedback and its own interpolated reference, and in the final pass
// lanes 0 to 2 form the three sums and the term count runs. Only a fine pass
// sums the energy of each lane's interpolated reference.
module mtp_align_corr
  import mtp_pkg::*;
  import mtp_align_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  mtp_align_mode_e                  mode,
    input  logic                             clear,
    input  logic            [ CorrLanes-1:0] lane_active,
    input  logic                             step,
    input  logic                             step_ref,
    input  mtp_iq_t                          step_u,
    input  mtp_align_fb_t                    step_fb,
    input  logic                             fine_valid,
    input  mtp_align_fb_t                    fine_fb,
    input  mtp_iq_t                          fine_ua    [CorrLanes],
    output logic signed     [      AccW-1:0] acc_re     [CorrLanes],
    output logic signed     [      AccW-1:0] acc_im     [CorrLanes],
    output logic            [   EnergyW-1:0] energy     [CorrLanes],
    output logic            [TermCountW-1:0] count,
    output logic                             pass_done
);

  localparam int unsigned DoneDepth = 4;
  localparam int unsigned LaneSyu = 0;
  localparam int unsigned LaneSuu = 1;
  localparam int unsigned LaneSyy = 2;

  // Coarse reference delay line, entry j holds the reference of j + 1 steps ago
  mtp_iq_t delay_q[CorrLanes-1];
  logic [CorrLanes-2:0] delay_valid_q;

  always_ff @(posedge clk) begin
    if (step) begin
      delay_q[0] <= step_u;
      for (int j = 1; j < CorrLanes - 1; j++) begin
        delay_q[j] <= delay_q[j-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else if (clear) begin
      delay_valid_q <= '0;
    end else if (step) begin
      delay_valid_q <= {delay_valid_q[CorrLanes-3:0], step_ref};
    end
  end

  // Lane operands
  logic [CorrLanes-1:0] enable;
  mtp_iq_t a[CorrLanes];
  mtp_iq_t b[CorrLanes];
  logic coarse;
  logic fine;
  logic final_pass;

  assign coarse = mode == ModeCoarse;
  assign fine = mode == ModeFine;
  assign final_pass = mode == ModeFinal;

  for (genvar k = 0; k < CorrLanes; k++) begin : g_operand
    logic ref_valid;
    mtp_iq_t ref_sample;

    if (k == 0) begin : g_now
      assign ref_valid  = step_ref;
      assign ref_sample = step_u;
    end else begin : g_delayed
      assign ref_valid  = delay_valid_q[k-1];
      assign ref_sample = delay_q[k-1];
    end

    always_comb begin
      a[k] = fine_fb.y;
      b[k] = fine_ua[k];
      enable[k] = 1'b0;
      if (coarse) begin
        a[k] = step_fb.y;
        b[k] = ref_sample;
        enable[k] = step && step_fb.term && ref_valid && lane_active[k];
      end else if (fine) begin
        enable[k] = fine_valid && fine_fb.term && lane_active[k];
      end else if (final_pass) begin
        if (k == LaneSuu) begin
          a[k] = fine_ua[0];
          b[k] = fine_ua[0];
        end else if (k == LaneSyy) begin
          b[k] = fine_fb.y;
        end else if (k == LaneSyu) begin
          b[k] = fine_ua[0];
        end
        enable[k] = fine_valid && fine_fb.term && (k <= LaneSyy);
      end
    end

    mtp_align_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear),
        .enable       (enable[k]),
        .energy_enable(fine),
        .a            (a[k]),
        .b            (b[k]),
        .acc_re       (acc_re[k]),
        .acc_im       (acc_im[k]),
        .energy       (energy[k])
    );
  end

  // Term count of the final pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= '0;
    end else if (final_pass && enable[LaneSyu]) begin
      count <= count + 1'b1;
    end
  end

  // End of the pass, once the last products have left the accumulators
  logic last_in;
  logic last_q;

  assign last_in = coarse ? (step && step_fb.last) : ((fine || final_pass) && fine_valid && fine_fb.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 1'b0;
    end else begin
      last_q <= last_in;
    end
  end

  mtp_delay #(
      .data_t(logic),
      .Depth (DoneDepth),
      .Reset (1'b1)
  ) u_done (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (last_q),
      .q    (pass_done)
  );

`ifndef SYNTHESIS
  a_no_step_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !step && !fine_valid);

  a_final_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_pass && enable[LaneSyu] |-> count != '1);
`endif

endmodule
