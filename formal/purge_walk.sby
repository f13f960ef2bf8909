[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DOB_CFG_FORMAL -I . --top ob_purge_props ob_daisy.v ob_plane_pick.v ob_rebuild.v ob_purge_props.sv
prep -top ob_purge_props
memory_map
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/ob_defs.vh
../rtl/ob_daisy.v
../rtl/ob_plane_pick.v
../rtl/ob_rebuild.v
ob_purge_props.sv
