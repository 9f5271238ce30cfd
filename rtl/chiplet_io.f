-f rtl/ut_dma.f
