+define+SGI_SMALL
-F sgi.f
