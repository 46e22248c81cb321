[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_arb_order spk_pkg.sv spk_arb.sv spk_formal_reset.sv fv_arb_order.sv
prep -top fv_arb_order

[files]
../../rtl/spk_pkg.sv
../../rtl/spk_arb.sv
spk_formal_reset.sv
fv_arb_order.sv
