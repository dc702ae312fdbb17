+define+SGI_SMALL
-F fetch.f
