rtl/demap/msl_demap_set_min.v
rtl/demap/msl_demap_llr.v
rtl/demap/msl_demap.v
