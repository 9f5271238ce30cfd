rtl/top/ut_dma_top.sv
