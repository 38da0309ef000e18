-F ../sq_sched/tb.f
