[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_clus_release igz_pkg.sv igz_clus_park.sv igz_clus_release.sv fv_clus_release.sv
prep -top fv_clus_release
memory_map
opt -fast

[files]
rtl/igz_pkg.sv
rtl/igz_clus_park.sv
rtl/igz_clus_release.sv
dv/formal/clus_release/fv_clus_release.sv
