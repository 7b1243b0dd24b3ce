[tasks]
p32
small
large

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top msl_regs_formal -I . msl_regs.v msl_regs_formal.sv
prep -top msl_regs_formal

[files]
../../../../rtl/ctrl/msl_regs.v
../../../../rtl/include/msl_defs.vh
p32: ../../../../rtl/include/p32/msl_cfg.vh
small: ../../../../rtl/include/small/msl_cfg.vh
large: ../../../../rtl/include/large/msl_cfg.vh
msl_regs_formal.sv
