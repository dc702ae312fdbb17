+define+SGI_SMALL
-F sched.f
