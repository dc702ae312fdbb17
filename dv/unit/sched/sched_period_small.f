+define+SGI_SMALL
-F sched_period.f
