rtl/dma/fa_dma_prd.sv
rtl/dma/fa_dma_plan.sv
rtl/dma/fa_dma_wr_in.sv
rtl/dma/fa_dma_wr.sv
rtl/dma/fa_dma_rd.sv
rtl/dma/fa_dma_wcpl.sv
rtl/dma/fa_dma.sv
