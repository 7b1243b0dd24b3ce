[tasks]
p32

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top msl_demap_formal -I . msl_demap.v msl_demap_llr_cut.v msl_demap_formal.sv
prep -top msl_demap_formal

[files]
../../../../rtl/demap/msl_demap.v
../../../../rtl/include/msl_defs.vh
../../../../rtl/include/p32/msl_cfg.vh
msl_demap_llr_cut.v
msl_demap_formal.sv
