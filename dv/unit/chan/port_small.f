+define+SGI_SMALL
-F port.f
