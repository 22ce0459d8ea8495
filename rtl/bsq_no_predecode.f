+define+BSQ_NO_PREDECODE
-f rtl/bsq_files.f
