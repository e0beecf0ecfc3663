# unbounded: k-induction over 10 steps proves every property in every reachable state, and the
# cover task reaches each cover point within 35 cycles
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 35

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL orw_pkg.sv orw_simt_pkg.sv orw_pick_lowest.sv orw_pick_rotate.sv orw_simt_arb.sv orw_simt_pred.sv orw_simt_brx.sv orw_simt_slot.sv orw_simt_exec.sv orw_simt_pcs.sv orw_simt_select.sv orw_simt_state.sv orw_simt.sv orw_simt_props.sv orw_simt_formal.sv --top orw_simt_formal
cover: read_slang -D FORMAL -D SIMT_COVER orw_pkg.sv orw_simt_pkg.sv orw_pick_lowest.sv orw_pick_rotate.sv orw_simt_arb.sv orw_simt_pred.sv orw_simt_brx.sv orw_simt_slot.sv orw_simt_exec.sv orw_simt_pcs.sv orw_simt_select.sv orw_simt_state.sv orw_simt.sv orw_simt_props.sv orw_simt_formal.sv --top orw_simt_formal
prep -top orw_simt_formal

[files]
rtl/orw_pkg.sv
rtl/orw_simt_pkg.sv
rtl/orw_pick_lowest.sv
rtl/orw_pick_rotate.sv
rtl/orw_simt_arb.sv
rtl/orw_simt_pred.sv
rtl/orw_simt_brx.sv
rtl/orw_simt_slot.sv
rtl/orw_simt_exec.sv
rtl/orw_simt_pcs.sv
rtl/orw_simt_select.sv
rtl/orw_simt_state.sv
rtl/orw_simt.sv
rtl/chk/orw_simt_props.sv
formal/orw_simt_formal.sv
