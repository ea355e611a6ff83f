// Metope-DFE top level
//
// Four transmit chains (or one in the reduced build) run on one clock with no
// backpressure. Each chain's two carriers are upconverted, summed, crest-reduced,
// interpolated to two samples per clock, predistorted and driven to the DAC port.
// We capture the reference and feedback of one chain at a time for adaptation
// and export, under the APB4 register file and the AXI4 manager.
module mtp_dfe
  import mtp_pkg::*;
#(
  parameter int unsigned NumChains = 4
) (
  input  logic                                           clk,
  input  logic                                           rst_n,

  // Carrier inputs, port index chain * 2 + carrier
  input  logic [NumChains*CarriersPerChain-1:0][31:0]    car_tdata,
  input  logic [NumChains*CarriersPerChain-1:0]          car_tvalid,
  output logic [NumChains*CarriersPerChain-1:0]          car_tready,

  // DAC ports
  output logic [NumChains-1:0][63:0]                     dac_data,
  output logic [NumChains-1:0]                           dac_valid,

  // Observation receiver
  input  logic [4*FeedbackW-1:0]                         fb_data,
  input  logic                                           fb_valid,
  output logic [ChainIdxW-1:0]                           obs_sel,

  // APB4 subordinate
  input  logic [ApbAddrW-1:0]                            paddr,
  input  logic                                           psel,
  input  logic                                           penable,
  input  logic                                           pwrite,
  input  logic [ApbDataW-1:0]                            pwdata,
  input  logic [ApbDataW/8-1:0]                          pstrb,
  input  logic [2:0]                                     pprot,
  output logic                                           pready,
  output logic [ApbDataW-1:0]                            prdata,
  output logic                                           pslverr,

  // AXI4 manager, write channels
  output logic [AxiIdW-1:0]                              m_axi_awid,
  output logic [AxiAddrW-1:0]                            m_axi_awaddr,
  output logic [AxiLenW-1:0]                             m_axi_awlen,
  output logic [2:0]                                     m_axi_awsize,
  output logic [1:0]                                     m_axi_awburst,
  output logic [3:0]                                     m_axi_awcache,
  output logic [2:0]                                     m_axi_awprot,
  output logic                                           m_axi_awvalid,
  input  logic                                           m_axi_awready,
  output logic [AxiDataW-1:0]                            m_axi_wdata,
  output logic [AxiStrbW-1:0]                            m_axi_wstrb,
  output logic                                           m_axi_wlast,
  output logic                                           m_axi_wvalid,
  input  logic                                           m_axi_wready,
  input  logic [AxiIdW-1:0]                              m_axi_bid,
  input  logic [1:0]                                     m_axi_bresp,
  input  logic                                           m_axi_bvalid,
  output logic                                           m_axi_bready,

  // AXI4 manager, read channels
  output logic [AxiIdW-1:0]                              m_axi_arid,
  output logic [AxiAddrW-1:0]                            m_axi_araddr,
  output logic [AxiLenW-1:0]                             m_axi_arlen,
  output logic [2:0]                                     m_axi_arsize,
  output logic [1:0]                                     m_axi_arburst,
  output logic [3:0]                                     m_axi_arcache,
  output logic [2:0]                                     m_axi_arprot,
  output logic                                           m_axi_arvalid,
  input  logic                                           m_axi_arready,
  input  logic [AxiIdW-1:0]                              m_axi_rid,
  input  logic [AxiDataW-1:0]                            m_axi_rdata,
  input  logic [1:0]                                     m_axi_rresp,
  input  logic                                           m_axi_rlast,
  input  logic                                           m_axi_rvalid,
  output logic                                           m_axi_rready,

  // PA control
  output logic [NumChains-1:0]                           pa_en,
  output logic [NumChains-1:0][15:0]                     pa_ramp,
  input  logic [NumChains-1:0]                           pa_fault,

  output logic                                           irq
);

  // Idle values of outputs whose units have not landed
  assign car_tready = '0;
  assign dac_data = '0;
  assign dac_valid = '0;
  assign obs_sel = '0;
  assign pready = 1'b0;
  assign prdata = '0;
  assign pslverr = 1'b0;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = 1'b0;
  assign pa_en = '0;
  assign pa_ramp = '0;
  assign irq = 1'b0;

endmodule
