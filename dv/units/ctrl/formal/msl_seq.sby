[tasks]
prove

[options]
prove: mode prove
prove: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top msl_seq_formal -I . msl_seq.v msl_seq_formal.sv
prep -top msl_seq_formal

[files]
../../../../rtl/ctrl/msl_seq.v
../../../../rtl/include/msl_defs.vh
../../../../rtl/include/p32/msl_cfg.vh
msl_seq_formal.sv
msl_seq_ports.svh
msl_seq_dut.svh
