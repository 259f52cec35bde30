# Proofs of the switching element's interval, arbitration and recovery properties: one
# property file for every variant. fs*: reset in the first cycle, then free; rec_*: no reset,
# arbitrary power-up contents, checked from the first delayed frame start on. cov_*: the
# properties' premises are reachable. Paths are relative to the repository root.
# Tasks are listed longest first (sby starts them in list order), so the longest proof is not
# the last to start when cores are scarce: fs5 and rec_fs5 take about 3 to 4 CPU minutes each,
# the other proofs under 2, a cover task a few seconds.
[tasks]
fs5 prove p_front
rec_fs5 prove rec p_front
fs0_fwd prove p_fwd0
rec_fs0_fwd prove rec p_fwd0
fs0 prove p_orig
rec_fs0 prove rec p_orig
rec_fs8 prove rec p_back
fs8 prove p_back
cov_fs8 cover p_back
cov_fs5 cover p_front
cov_rec_fs5 cover rec p_front
cov_fs0 cover p_orig
cov_fs0_fwd cover p_fwd0

[options]
prove: mode prove
cover: mode cover
cover: depth 32
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[file params.f]
p_orig: -G FS_DELAY=0 -G NIBBLE_SEL=0 -G STRIP_ROUTE=1 -G ROUTE_SWAP_EN=0
p_front: -G FS_DELAY=5 -G NIBBLE_SEL=0 -G STRIP_ROUTE=0 -G ROUTE_SWAP_EN=1
p_back: -G FS_DELAY=8 -G NIBBLE_SEL=1 -G STRIP_ROUTE=1 -G ROUTE_SWAP_EN=0
p_fwd0: -G FS_DELAY=0 -G NIBBLE_SEL=0 -G STRIP_ROUTE=0 -G ROUTE_SWAP_EN=0
rec: -G RECOVERY=1
~rec: -G RECOVERY=0

[script]
read_slang -f rtl/element.f -f params.f ucs_element_props.sv --top ucs_element_props
prep -top ucs_element_props

[files]
rtl rtl
formal/ucs_element_props.sv
