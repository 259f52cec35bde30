# Equivalence of the front element with route_swap tied low (gold, swap logic built) and the
# front element built without the swap logic (gate). Paths are relative to the repository
# root. opt_dff and opt, on both sides, turn the gold swap input flop (D tied low, reset low)
# into the constant it is after the first clock edge; its power-up value before that edge is
# not part of the check. Only the sby strategy (k-induction) decides: eqy's sat strategy
# treats unmatched gold state as free and proved a non-equivalent probe equivalent.
[gold]
read_slang -f rtl/element.f formal/ucs_swap_tieoff_wrap.sv --top ucs_swap_tieoff_wrap -G ROUTE_SWAP_EN=1
prep -flatten -top ucs_swap_tieoff_wrap
opt_dff
opt

[gate]
read_slang -f rtl/element.f formal/ucs_swap_tieoff_wrap.sv --top ucs_swap_tieoff_wrap -G ROUTE_SWAP_EN=0
prep -flatten -top ucs_swap_tieoff_wrap
opt_dff
opt

[strategy sby]
use sby
depth 10
engine smtbmc yices
