+define+SGI_SMALL
-F fetch_ecc_d.f
