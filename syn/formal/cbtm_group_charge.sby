[tasks]
prove
owed

[options]
prove: mode prove
prove: depth 7
owed: mode bmc
owed: depth 40
timeout 900

[engines]
prove: smtbmc bitwuzla
owed: abc bmc3

[script]
prove: read_slang -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_charge_formal -G OWED=0 cbtm_pkg.sv cbtm_ram_1r1w.sv cbtm_group_charge.sv cbtm_group_charge_formal.sv
owed: read_slang -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_charge_formal -G OWED=1 cbtm_pkg.sv cbtm_ram_1r1w.sv cbtm_group_charge.sv cbtm_group_charge_formal.sv
prep -top cbtm_group_charge_formal

[files]
rtl/cbtm_pkg.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_group_charge.sv
syn/formal/cbtm_group_charge_formal.sv
