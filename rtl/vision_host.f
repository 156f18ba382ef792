-f rtl/core.f
