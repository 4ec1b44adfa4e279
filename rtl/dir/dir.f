rtl/dir/glc_dir.v
rtl/dir/glc_dir_entry.v
