+define+WH_CONFIG_BRINGUP_MIN
-f rtl/core.f
