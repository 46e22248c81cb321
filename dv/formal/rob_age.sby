[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_rob_age spk_pkg.sv fv_rob_age.sv
prep -top fv_rob_age

[files]
../../rtl/spk_pkg.sv
fv_rob_age.sv
