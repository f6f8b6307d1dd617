+define+WB_ONE_THREAD
-f rtl/wb_common.f
