// Cover points of the interrupt sources, any chain or carrier of each
module mtp_cfg_events_cover
  import mtp_pkg::*;
  import mtp_cfg_reg_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [IrqSources-1:0] raw_set
);

  c_irq_underflow :
  cover property (@(posedge clk) disable iff (!rst_n)
      raw_set[IrqUnderflow+:MaxChains*CarriersPerChain] != '0);

  c_irq_cap_done :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqCapDone]);

  c_irq_cap_fail :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqCapFail]);

  c_irq_exp_done :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqExpDone]);

  c_irq_exp_error :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqExpError]);

  c_irq_imp_done :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqImpDone]);

  c_irq_imp_error :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqImpError]);

  c_irq_pa_fault :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqPaFault+:MaxChains] != '0);

  c_irq_job_done :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqJobDone]);

  c_irq_job_reject :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqJobReject]);

  c_irq_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) raw_set[IrqFreeze+:MaxChains] != '0);

endmodule

bind mtp_cfg_events mtp_cfg_events_cover u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .raw_set(raw_set)
);
