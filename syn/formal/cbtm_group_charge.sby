[tasks]
prove

[options]
mode prove
depth 7
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_charge_formal -G OWED=0 cbtm_pkg.sv cbtm_ram_1r1w.sv cbtm_group_charge.sv cbtm_group_charge_formal.sv
prep -top cbtm_group_charge_formal

[files]
rtl/cbtm_pkg.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_group_charge.sv
syn/formal/cbtm_group_charge_formal.sv
