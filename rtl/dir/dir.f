rtl/dir/glc_dir.v
