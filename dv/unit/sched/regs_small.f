+define+SGI_SMALL
-F regs.f
