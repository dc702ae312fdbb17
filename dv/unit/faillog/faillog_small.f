+define+SGI_SMALL
-F faillog.f
