+define+BSQ_NO_STATS
-f rtl/bsq_files.f
