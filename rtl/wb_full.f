-f rtl/wb_common.f
