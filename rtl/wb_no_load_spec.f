+define+WB_NO_LOAD_SPEC
-f rtl/wb_common.f
