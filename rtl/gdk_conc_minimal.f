+define+GDK_BUILD_MINIMAL
-f rtl/gdk_conc_default.f
