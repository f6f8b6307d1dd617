+define+WB_NO_FP
-f rtl/wb_common.f
