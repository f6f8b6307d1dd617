+define+WB_ONE_THREAD
+define+WB_NO_FP
+define+WB_REDUCED
-f rtl/wb_common.f
