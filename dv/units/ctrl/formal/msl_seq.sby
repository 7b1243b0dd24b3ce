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
read_slang --top msl_seq_formal -I . msl_seq.v msl_seq_formal.sv
prep -top msl_seq_formal

[files]
../../../../rtl/ctrl/msl_seq.v
../../../../rtl/include/msl_defs.vh
p32: ../../../../rtl/include/p32/msl_cfg.vh
small: ../../../../rtl/include/small/msl_cfg.vh
large: ../../../../rtl/include/large/msl_cfg.vh
msl_seq_formal.sv
msl_seq_ports.svh
msl_seq_dut.svh
