dma/mtp_dma_burst.sv
dma/mtp_dma_export.sv
dma/mtp_dma_import.sv
dma/mtp_dma.sv
