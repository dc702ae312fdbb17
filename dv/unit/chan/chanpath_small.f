+define+SGI_SMALL
-F chanpath.f
