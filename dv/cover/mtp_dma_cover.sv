// Cover points of the AXI error responses
module mtp_dma_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       bvalid,
    input logic       bready,
    input logic [1:0] bresp,
    input logic       rvalid,
    input logic       rready,
    input logic [1:0] rresp
);

  c_axi_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp == 2'b10);

  c_axi_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp == 2'b11);

  c_axi_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp == 2'b10);

  c_axi_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp == 2'b11);

endmodule

bind mtp_dma mtp_dma_cover u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .bresp (m_axi_bresp),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rresp (m_axi_rresp)
);
