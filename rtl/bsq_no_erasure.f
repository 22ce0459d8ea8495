+define+BSQ_NO_ERASURE
-f rtl/bsq_files.f
