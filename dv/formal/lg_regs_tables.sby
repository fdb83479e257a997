# lg_regs_tables at full size (64 tables, two slots each)
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I . --top lg_regs_tables_formal lg_ram_1r1w.v lg_regs_tables.v lg_regs_tables_formal.sv
prep -top lg_regs_tables_formal

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_ram_1r1w.v
../../rtl/lg_regs_tables.v
lg_regs_tables_formal.sv
