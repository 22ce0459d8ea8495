-f rtl/bsq_files.f
