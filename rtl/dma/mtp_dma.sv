// AXI4 manager with an export engine on AW, W and B and an import engine on AR and R
module mtp_dma
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4,
    parameter type req_t = mtp_cap_req_t,
    parameter type rsp_t = mtp_cap_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // AXI4 manager
    output logic          [   AxiIdW-1:0] m_axi_awid,
    output logic          [ AxiAddrW-1:0] m_axi_awaddr,
    output logic          [  AxiLenW-1:0] m_axi_awlen,
    output logic          [          2:0] m_axi_awsize,
    output logic          [          1:0] m_axi_awburst,
    output logic          [          3:0] m_axi_awcache,
    output logic          [          2:0] m_axi_awprot,
    output logic                          m_axi_awvalid,
    input  logic                          m_axi_awready,
    output logic          [ AxiDataW-1:0] m_axi_wdata,
    output logic          [ AxiStrbW-1:0] m_axi_wstrb,
    output logic                          m_axi_wlast,
    output logic                          m_axi_wvalid,
    input  logic                          m_axi_wready,
    input  logic          [   AxiIdW-1:0] m_axi_bid,
    input  logic          [          1:0] m_axi_bresp,
    input  logic                          m_axi_bvalid,
    output logic                          m_axi_bready,
    output logic          [   AxiIdW-1:0] m_axi_arid,
    output logic          [ AxiAddrW-1:0] m_axi_araddr,
    output logic          [  AxiLenW-1:0] m_axi_arlen,
    output logic          [          2:0] m_axi_arsize,
    output logic          [          1:0] m_axi_arburst,
    output logic          [          3:0] m_axi_arcache,
    output logic          [          2:0] m_axi_arprot,
    output logic                          m_axi_arvalid,
    input  logic                          m_axi_arready,
    input  logic          [   AxiIdW-1:0] m_axi_rid,
    input  logic          [ AxiDataW-1:0] m_axi_rdata,
    input  logic          [          1:0] m_axi_rresp,
    input  logic                          m_axi_rlast,
    input  logic                          m_axi_rvalid,
    output logic                          m_axi_rready,
    // Commands and status
    // The capture and slot fields of the command belong to the capture unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_cmd_t                      cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          exp_busy,
    output logic                          exp_done,
    output logic                          exp_error,
    output logic                          exp_refused,
    output logic                          imp_busy,
    output logic                          imp_done,
    output logic                          imp_error,
    // Capture memory
    input  logic          [  CapLenW-1:0] eff_len,
    output logic                          exp_req_valid,
    input  logic                          exp_req_ready,
    output req_t                          exp_req,
    input  logic                          exp_rsp_valid,
    input  rsp_t                          exp_rsp,
    output logic                          exp_acquire_valid,
    output logic          [ CapSlotW-1:0] exp_acquire_slot,
    input  logic                          exp_acquire_ok,
    output logic                          exp_release_valid,
    output logic          [ CapSlotW-1:0] exp_release_slot,
    // LUT write port
    output logic          [NumChains-1:0] lut_wr_valid,
    input  logic          [NumChains-1:0] lut_wr_ready,
    output mtp_lut_wr_t                   lut_wr,
    // Pulse write port
    output logic          [NumChains-1:0] pulse_wr_valid,
    input  logic          [NumChains-1:0] pulse_wr_ready,
    output mtp_pulse_wr_t                 pulse_wr,
    // Coefficient write port
    output logic                          coef_wr_valid,
    input  logic                          coef_wr_ready,
    output mtp_coef_wr_t                  coef_wr
);

  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b000;

  mtp_axi_ax_t aw;
  mtp_axi_w_t  w;
  mtp_axi_b_t  b;
  mtp_axi_ax_t ar;
  mtp_axi_r_t  r;

  // Write channels
  mtp_dma_export #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_export (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (cmd.exp_start),
      .start_slot   (cmd.exp_slot),
      .start_ref    (cmd.exp_ref),
      .start_fb     (cmd.exp_fb),
      .start_addr   (cmd.exp_addr),
      .eff_len      (eff_len),
      .busy         (exp_busy),
      .done         (exp_done),
      .error        (exp_error),
      .refused      (exp_refused),
      .req_valid    (exp_req_valid),
      .req_ready    (exp_req_ready),
      .req          (exp_req),
      .rsp_valid    (exp_rsp_valid),
      .rsp          (exp_rsp),
      .acquire_valid(exp_acquire_valid),
      .acquire_slot (exp_acquire_slot),
      .acquire_ok   (exp_acquire_ok),
      .release_valid(exp_release_valid),
      .release_slot (exp_release_slot),
      .aw           (aw),
      .aw_valid     (m_axi_awvalid),
      .aw_ready     (m_axi_awready),
      .w            (w),
      .w_valid      (m_axi_wvalid),
      .w_ready      (m_axi_wready),
      .b            (b),
      .b_valid      (m_axi_bvalid),
      .b_ready      (m_axi_bready)
  );

  assign m_axi_awid = aw.id;
  assign m_axi_awaddr = aw.addr;
  assign m_axi_awlen = aw.len;
  assign m_axi_awsize = aw.size;
  assign m_axi_awburst = aw.burst;
  assign m_axi_awcache = AxiCache;
  assign m_axi_awprot = AxiProt;
  assign m_axi_wdata = w.data;
  assign m_axi_wstrb = w.strb;
  assign m_axi_wlast = w.last;
  assign b.id = m_axi_bid;
  assign b.resp = m_axi_bresp;

  // Read channels
  mtp_dma_import #(
      .NumChains(NumChains)
  ) u_import (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (cmd.imp_start),
      .start_target  (cmd.imp_target),
      .start_chain   (cmd.imp_chain),
      .start_bank    (cmd.imp_bank),
      .start_addr    (cmd.imp_addr),
      .busy          (imp_busy),
      .done          (imp_done),
      .error         (imp_error),
      .ar            (ar),
      .ar_valid      (m_axi_arvalid),
      .ar_ready      (m_axi_arready),
      .r             (r),
      .r_valid       (m_axi_rvalid),
      .r_ready       (m_axi_rready),
      .lut_wr_valid  (lut_wr_valid),
      .lut_wr_ready  (lut_wr_ready),
      .lut_wr        (lut_wr),
      .pulse_wr_valid(pulse_wr_valid),
      .pulse_wr_ready(pulse_wr_ready),
      .pulse_wr      (pulse_wr),
      .coef_wr_valid (coef_wr_valid),
      .coef_wr_ready (coef_wr_ready),
      .coef_wr       (coef_wr)
  );

  assign m_axi_arid = ar.id;
  assign m_axi_araddr = ar.addr;
  assign m_axi_arlen = ar.len;
  assign m_axi_arsize = ar.size;
  assign m_axi_arburst = ar.burst;
  assign m_axi_arcache = AxiCache;
  assign m_axi_arprot = AxiProt;
  assign r.id = m_axi_rid;
  assign r.data = m_axi_rdata;
  assign r.resp = m_axi_rresp;
  assign r.last = m_axi_rlast;

endmodule
