// Unit test wrapper: the AXI manager with a real capture memory and flat ports
module tb_dma_top
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Capture memory side
    input  mtp_arb_cfg_t                 arb_cfg,
    input  logic         [  CapLenW-1:0] cap_len,
    input  logic                         ref_push_valid,
    input  logic         [ CapAddrW-1:0] ref_push_addr,
    input  logic         [ CapWordW-1:0] ref_push_data,
    input  logic                         fb_push_valid,
    input  logic         [ CapAddrW-1:0] fb_push_addr,
    input  logic         [ CapWordW-1:0] fb_push_data,
    input  logic                         adapt_load,
    input  logic                         alloc_valid,
    output logic                         alloc_ok,
    output logic         [ CapSlotW-1:0] alloc_slot,
    input  logic                         cap_end_valid,
    input  logic         [ CapSlotW-1:0] cap_end_slot,
    input  logic                         hold_release_valid,
    input  logic         [ CapSlotW-1:0] hold_release_slot,
    output logic         [          3:0] slot_free,
    output logic         [  CapLenW-1:0] eff_len,
    output logic                         exp_req_valid,
    output logic                         exp_req_ready,
    output logic         [ CapAddrW-1:0] exp_req_addr,
    output logic                         exp_acquire_valid,
    output logic                         exp_acquire_ok,
    output logic                         exp_release_valid,
    output logic         [ CapSlotW-1:0] exp_release_slot,
    // Commands and status
    input  logic                         exp_start,
    input  logic         [ CapSlotW-1:0] exp_slot,
    input  logic                         exp_ref,
    input  logic                         exp_fb,
    input  logic         [ AxiAddrW-1:0] exp_addr,
    input  logic                         imp_start,
    input  logic         [          1:0] imp_target,
    input  logic         [ChainIdxW-1:0] imp_chain,
    input  logic                         imp_bank,
    input  logic         [ AxiAddrW-1:0] imp_addr,
    output logic                         exp_busy,
    output logic                         exp_done,
    output logic                         exp_error,
    output logic                         exp_refused,
    output logic                         imp_busy,
    output logic                         imp_done,
    output logic                         imp_error,
    // AXI4
    output logic         [   AxiIdW-1:0] m_axi_awid,
    output logic         [ AxiAddrW-1:0] m_axi_awaddr,
    output logic         [  AxiLenW-1:0] m_axi_awlen,
    output logic         [          2:0] m_axi_awsize,
    output logic         [          1:0] m_axi_awburst,
    output logic         [          3:0] m_axi_awcache,
    output logic         [          2:0] m_axi_awprot,
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic         [ AxiDataW-1:0] m_axi_wdata,
    output logic         [ AxiStrbW-1:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    input  logic         [   AxiIdW-1:0] m_axi_bid,
    input  logic         [          1:0] m_axi_bresp,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready,
    output logic         [   AxiIdW-1:0] m_axi_arid,
    output logic         [ AxiAddrW-1:0] m_axi_araddr,
    output logic         [  AxiLenW-1:0] m_axi_arlen,
    output logic         [          2:0] m_axi_arsize,
    output logic         [          1:0] m_axi_arburst,
    output logic         [          3:0] m_axi_arcache,
    output logic         [          2:0] m_axi_arprot,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    input  logic         [   AxiIdW-1:0] m_axi_rid,
    input  logic         [ AxiDataW-1:0] m_axi_rdata,
    input  logic         [          1:0] m_axi_rresp,
    input  logic                         m_axi_rlast,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready,
    // LUT sink
    output logic         [NumChains-1:0] lut_wr_valid,
    input  logic         [NumChains-1:0] lut_wr_ready,
    output logic         [ChainIdxW-1:0] lut_wr_chain,
    output logic                         lut_wr_bank,
    output logic         [          2:0] lut_wr_branch,
    output logic         [  LutIdxW-1:0] lut_wr_entry,
    output logic         [         31:0] lut_wr_gain,
    // Pulse sink
    output logic         [NumChains-1:0] pulse_wr_valid,
    input  logic         [NumChains-1:0] pulse_wr_ready,
    output logic         [ChainIdxW-1:0] pulse_wr_chain,
    output logic                         pulse_wr_bank,
    output logic         [          4:0] pulse_wr_row,
    output logic         [PulseRowW-1:0] pulse_wr_data,
    output logic                         coef_wr_valid,
    input  logic                         coef_wr_ready,
    output logic         [ChainIdxW-1:0] coef_wr_chain,
    output logic         [ CoefIdxW-1:0] coef_wr_index,
    output logic         [      FpW-1:0] coef_wr_re,
    output logic         [      FpW-1:0] coef_wr_im
);

  mtp_cmd_t cmd;
  mtp_cap_req_t ref_push;
  mtp_cap_req_t fb_push;
  mtp_cap_req_t adapt_req;
  mtp_cap_req_t exp_req;
  mtp_cap_rsp_t exp_rsp;
  mtp_lut_wr_t lut_wr;
  mtp_pulse_wr_t pulse_wr;
  mtp_coef_wr_t coef_wr;
  logic exp_rsp_valid;
  logic [CapSlotW-1:0] exp_acquire_slot;
  logic [2:0] ref_level;
  logic [2:0] fb_level;
  logic adapt_req_ready;
  logic adapt_rsp_valid;
  mtp_cap_rsp_t adapt_rsp;

  always_comb begin
    cmd = '0;
    cmd.exp_start = exp_start;
    cmd.exp_slot = exp_slot;
    cmd.exp_ref = exp_ref;
    cmd.exp_fb = exp_fb;
    cmd.exp_addr = exp_addr;
    cmd.imp_start = imp_start;
    cmd.imp_target = mtp_import_target_e'(imp_target);
    cmd.imp_chain = imp_chain;
    cmd.imp_bank = imp_bank;
    cmd.imp_addr = imp_addr;
  end

  assign ref_push = '{write: 1'b1, addr: ref_push_addr, wdata: ref_push_data};
  assign fb_push = '{write: 1'b1, addr: fb_push_addr, wdata: fb_push_data};
  assign adapt_req = '{write: 1'b0, addr: '0, wdata: '0};
  assign exp_req_addr = exp_req.addr;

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
      .adapt_req_valid   (adapt_load),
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
      .cap_end_keep      (1'b1),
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

  mtp_dma #(
      .NumChains(NumChains)
  ) u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .cmd              (cmd),
      .exp_busy         (exp_busy),
      .exp_done         (exp_done),
      .exp_error        (exp_error),
      .exp_refused      (exp_refused),
      .imp_busy         (imp_busy),
      .imp_done         (imp_done),
      .imp_error        (imp_error),
      .eff_len          (eff_len),
      .exp_req_valid    (exp_req_valid),
      .exp_req_ready    (exp_req_ready),
      .exp_req          (exp_req),
      .exp_rsp_valid    (exp_rsp_valid),
      .exp_rsp          (exp_rsp),
      .exp_acquire_valid(exp_acquire_valid),
      .exp_acquire_slot (exp_acquire_slot),
      .exp_acquire_ok   (exp_acquire_ok),
      .exp_release_valid(exp_release_valid),
      .exp_release_slot (exp_release_slot),
      .lut_wr_valid     (lut_wr_valid),
      .lut_wr_ready     (lut_wr_ready),
      .lut_wr           (lut_wr),
      .pulse_wr_valid   (pulse_wr_valid),
      .pulse_wr_ready   (pulse_wr_ready),
      .pulse_wr         (pulse_wr),
      .coef_wr_valid    (coef_wr_valid),
      .coef_wr_ready    (coef_wr_ready),
      .coef_wr          (coef_wr)
  );

  assign coef_wr_chain = coef_wr.chain;
  assign coef_wr_index = coef_wr.index;
  assign coef_wr_re = coef_wr.value.re;
  assign coef_wr_im = coef_wr.value.im;

  assign lut_wr_chain = lut_wr.chain;
  assign lut_wr_bank = lut_wr.bank;
  assign lut_wr_branch = lut_wr.branch;
  assign lut_wr_entry = lut_wr.entry;
  assign lut_wr_gain = lut_wr.gain;

  assign pulse_wr_chain = pulse_wr.chain;
  assign pulse_wr_bank = pulse_wr.bank;
  assign pulse_wr_row = pulse_wr.row;
  assign pulse_wr_data = pulse_wr.data;

endmodule
