[tasks]
int
fp

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
int: read_slang -D FORMAL -G FP_FILE=0 --top fv_fl_conserve spk_pkg.sv spk_freelist_file.sv spk_formal_reset.sv fv_fl_conserve.sv
fp: read_slang -D FORMAL -G FP_FILE=1 --top fv_fl_conserve spk_pkg.sv spk_freelist_file.sv spk_formal_reset.sv fv_fl_conserve.sv
prep -top fv_fl_conserve

[files]
../../rtl/spk_pkg.sv
../../rtl/spk_freelist_file.sv
spk_formal_reset.sv
fv_fl_conserve.sv
