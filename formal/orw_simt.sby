# unbounded: k-induction over 8 steps proves every property in every reachable state, and the
# cover task reaches a spill, a fill, a pop after each and a poisoned answer to each within 50 cycles
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 8
cover: depth 50

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL orw_pkg.sv orw_simt_pkg.sv orw_ram_sp.sv orw_pick_lowest.sv orw_pick_rotate.sv orw_simt_arb.sv orw_simt_brx.sv orw_simt_pred.sv orw_simt_spill.sv orw_simt_slot.sv orw_simt_step.sv orw_simt.sv orw_simt_props.sv orw_simt_formal.sv --top orw_simt_formal
cover: read_slang -D FORMAL -D STACK_COVER orw_pkg.sv orw_simt_pkg.sv orw_ram_sp.sv orw_pick_lowest.sv orw_pick_rotate.sv orw_simt_arb.sv orw_simt_brx.sv orw_simt_pred.sv orw_simt_spill.sv orw_simt_slot.sv orw_simt_step.sv orw_simt.sv orw_simt_props.sv orw_simt_formal.sv --top orw_simt_formal
prep -top orw_simt_formal

[files]
rtl/orw_pkg.sv
rtl/orw_simt_pkg.sv
rtl/ram/orw_ram_sp.sv
rtl/orw_pick_lowest.sv
rtl/orw_pick_rotate.sv
rtl/orw_simt_arb.sv
rtl/orw_simt_brx.sv
rtl/orw_simt_pred.sv
rtl/orw_simt_spill.sv
rtl/orw_simt_slot.sv
rtl/orw_simt_step.sv
rtl/orw_simt.sv
rtl/chk/orw_simt_props.sv
formal/orw_simt_formal.sv
