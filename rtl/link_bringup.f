+define+UT_CFG_LINK_BRINGUP
-f rtl/ut_dma.f
