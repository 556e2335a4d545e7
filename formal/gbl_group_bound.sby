[tasks]
remove
add
swap
fill
scan
cover
scan_cover

[options]
remove: mode prove
remove: depth 2
add: mode prove
add: depth 2
swap: mode prove
swap: depth 2
fill: mode prove
fill: depth 2
scan: mode prove
scan: depth 2
cover: mode cover
cover: depth 40
scan_cover: mode cover
scan_cover: depth 24

[engines]
remove: smtbmc bitwuzla
add: smtbmc bitwuzla
swap: smtbmc bitwuzla
fill: smtbmc bitwuzla
scan: smtbmc bitwuzla
cover: smtbmc bitwuzla
scan_cover: smtbmc bitwuzla

[script]
remove: read_slang -f rtl/gbl_formal.f gbl_group_bound_fv.sv -G Mode=3 --top gbl_group_bound_fv
add: read_slang -f rtl/gbl_formal.f gbl_group_bound_fv.sv -G Mode=2 --top gbl_group_bound_fv
swap: read_slang -f rtl/gbl_formal.f gbl_group_bound_fv.sv -G Mode=1 --top gbl_group_bound_fv
fill: read_slang -f rtl/gbl_formal.f gbl_group_bound_fv.sv -G Mode=0 --top gbl_group_bound_fv
scan: read_slang -f rtl/gbl_formal.f gbl_group_bound_fv.sv -G Mode=4 --top gbl_group_bound_fv
cover: read_slang -f rtl/gbl_formal.f gbl_group_bound_fv.sv -G Mode=3 --top gbl_group_bound_fv
scan_cover: read_slang -f rtl/gbl_formal.f gbl_group_bound_fv.sv -G Mode=4 --top gbl_group_bound_fv
prep -top gbl_group_bound_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_group_bound_fv.sv
